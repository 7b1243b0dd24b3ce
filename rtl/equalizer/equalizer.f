rtl/equalizer/msl_eq_adder_tree.v
rtl/equalizer/msl_eq_cmul.v
rtl/equalizer/msl_eq_lane.v
rtl/equalizer/msl_eq_radius_error.v
rtl/equalizer/msl_eq_grad.v
rtl/equalizer/msl_eq_tap_word.v
rtl/equalizer/msl_eq_tap_pair.v
rtl/equalizer/msl_eq_tap_bank.v
rtl/equalizer/msl_equalizer.v
