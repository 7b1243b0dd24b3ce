`verilator_config

// Compile each FFT, FFT stage, PCPE estimator and repeated lane once, as its own
// hierarchical block. Unit tops stay inlined. Verilator also applies a bind to the
// stub of a hierarchical block, where the checker's internal signals are undriven,
// so a module that a checker binds to is never a hierarchical block itself.
hier_block -module "msl_fft_core"
hier_block -module "msl_fft_stage"
hier_block -module "msl_cdc_cmul"
hier_block -module "msl_eq_grad"
hier_block -module "msl_demap_llr"
hier_block -module "msl_cpr_est"
hier_block -module "msl_cpr_slicer"
hier_block -module "msl_freq_lane"
hier_block -module "msl_tim_lane"
