rtl/freq/msl_sine_rom.v
rtl/freq/msl_sincos.v
rtl/freq/msl_rotate.v
rtl/freq/msl_add_tree.v
rtl/freq/msl_cordic.v
rtl/freq/msl_freq_lane.v
rtl/freq/msl_freq_quartic.v
rtl/freq/msl_freq_pair.v
rtl/freq/msl_freq_sum.v
rtl/freq/msl_freq_track.v
rtl/freq/msl_freq_sat.v
rtl/freq/msl_freq_level.v
rtl/freq/msl_freq.v
