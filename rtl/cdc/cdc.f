+incdir+rtl/cdc
rtl/cdc/msl_fft_bfly.v
rtl/cdc/msl_fft_stage.v
rtl/cdc/msl_fft_core.v
rtl/cdc/msl_cdc_coef.v
rtl/cdc/msl_cdc_cmul.v
rtl/cdc/msl_cdc_ted_term.v
rtl/cdc/msl_cdc_ted.v
rtl/cdc/msl_cdc_round.v
rtl/cdc/msl_cdc.v
