[tasks]
p32

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top msl_chain_formal -I rtl/include -I rtl/include/p32 -f rtl/msl_p32.f msl_chain_formal.sv --blackboxed-module msl_ing_gs --blackboxed-module msl_ing_lane --blackboxed-module msl_farrow_weights --blackboxed-module msl_tim_lane --blackboxed-module msl_tim_nco --blackboxed-module msl_cdc_cmul --blackboxed-module msl_cdc_coef --blackboxed-module msl_cdc_round --blackboxed-module msl_cdc_ted --blackboxed-module msl_fft_core --blackboxed-module msl_eq_grad --blackboxed-module msl_eq_lane --blackboxed-module msl_eq_radius_error --blackboxed-module msl_eq_tap_bank --blackboxed-module msl_ram_1r1w --blackboxed-module msl_add_tree --blackboxed-module msl_cordic --blackboxed-module msl_freq_lane --blackboxed-module msl_freq_pair --blackboxed-module msl_freq_quartic --blackboxed-module msl_freq_sum --blackboxed-module msl_cpr_est --blackboxed-module msl_cpr_slicer --blackboxed-module msl_rotate --blackboxed-module msl_sincos --blackboxed-module msl_frame_match --blackboxed-module msl_frame_pattern --blackboxed-module msl_frame_rotate --blackboxed-module msl_demap_llr --blackboxed-module msl_monitor
hierarchy -top msl_chain_formal
cutpoint -blackbox
cutpoint w:u_top.ing_valid w:u_top.ing_sat w:u_top.tim_range_err w:u_top.cdc_bank_active w:u_top.frm_found w:u_top.frm_offset w:u_top.frm_sf_bidx w:u_top.frm_swap w:u_top.frm_locked w:u_top.frm_lost w:u_top.frm_align_step w:u_top.frm_align_dir
prep -top msl_chain_formal

[files]
msl_chain_formal.sv
rtl ../../../../rtl
