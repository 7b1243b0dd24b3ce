rtl/cpr/msl_cpr_gated_reg.v
rtl/cpr/msl_cpr_cov.v
rtl/cpr/msl_cpr_ctrl.v
rtl/cpr/msl_cpr_window.v
rtl/cpr/msl_cpr_unwrap.v
rtl/cpr/msl_cpr_est.v
rtl/cpr/msl_cpr_decide.v
rtl/cpr/msl_cpr_slicer.v
rtl/cpr/msl_cpr_product.v
rtl/cpr/msl_cpr_refine.v
rtl/cpr/msl_cpr.v
