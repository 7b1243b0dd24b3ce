`verilator_config

// Compile each PCPE estimator and repeated lane once, as its own hierarchical
// block. Unit tops stay inlined. Verilator also applies a bind to the stub of a
// hierarchical block, where the checker's internal signals are undriven, so a
// module that a checker binds to is never a hierarchical block itself. The FFT
// cores are linked from their own libraries instead (msl_fft_core_stub.sv),
// because Verilator 5.052 builds a parameterized hierarchical block but still
// compiles its instances flat in the parent.
hier_block -module "msl_cdc_cmul"
hier_block -module "msl_eq_grad"
hier_block -module "msl_demap_llr"
hier_block -module "msl_cpr_est"
hier_block -module "msl_cpr_slicer"
hier_block -module "msl_freq_lane"
hier_block -module "msl_tim_lane"
hier_block -module "msl_cpr_product"
