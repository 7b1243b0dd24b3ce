rtl/frame/msl_frame_pattern.v
rtl/frame/msl_frame_match.v
rtl/frame/msl_frame_rotate.v
rtl/frame/msl_frame_pevm.v
rtl/frame/msl_frame.v
