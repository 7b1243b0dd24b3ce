// Marsala-DSP reference model DPI imports

// Sample-domain units

import "DPI-C" function chandle msl_ingest_model_new(input int p);
import "DPI-C" function void msl_ingest_model_step(
    input chandle h, input int rst_n, input int adc_xi[], input int adc_xq[], input int adc_yi[],
    input int adc_yq[], input int adc_valid, input bit [743:0] reg_stg_cfg,
    input int seq_ing_apply, output int ing_x[], output int ing_y[], output int ing_valid,
    output int ing_sat);

import "DPI-C" function chandle msl_timing_model_new(input int p);
import "DPI-C" function void msl_timing_model_step(
    input chandle h, input int rst_n, input int ing_x[], input int ing_y[], input int ing_valid,
    input bit [743:0] reg_stg_cfg, input int seq_tim_apply, input int seq_tag,
    input int seq_tim_loop_en, input int seq_delay_adj, input int seq_delay_adj_en,
    input int reg_tim_delay, input int reg_tim_phase, input int reg_tim_load, input int cdc_ted,
    input int cdc_ted_valid, output int tim_x[], output int tim_y[], output int tim_tag,
    output int tim_freq_corr, output int tim_range_err, output int tim_status);

import "DPI-C" function chandle msl_cdc_model_new(input int p);
import "DPI-C" function void msl_cdc_model_step(
    input chandle h, input int rst_n, input int tim_x[], input int tim_y[], input int tim_tag,
    input bit [743:0] reg_stg_cfg, input int reg_cd_wr_en, input int reg_cd_wr_bank,
    input int reg_cd_wr_addr, input int reg_cd_wr_data, output int cdc_x[],
    output int cdc_y[], output int cdc_tag, output int cdc_ted, output int cdc_ted_valid,
    output int cdc_bank_active);

// Bit-exact cdc transforms, NFFT complex words I/Q interleaved, inverse before output rounding
import "DPI-C" function void msl_cdc_model_fft(
    input chandle h, input int inverse, input int in_values[], output int out_values[]);

import "DPI-C" function chandle msl_equalizer_model_new(input int p);
// Call once with L_FRQ + L_CPR_ERR of the build, because the model otherwise assumes 4 + 31 + 4 / SUB_BLOCKS
import "DPI-C" function void msl_equalizer_model_set_err_latency(input chandle h, input int cycles);
import "DPI-C" function void msl_equalizer_model_step(
    input chandle h, input int rst_n, input int cdc_x[], input int cdc_y[], input int cdc_tag,
    input bit [743:0] reg_stg_cfg, input int seq_eq_mode, input int seq_eq_init,
    input int seq_eq_swap, input int cpr_err_x[], input int cpr_err_y[], input int cpr_err_valid,
    input int reg_eq_snap, input int reg_eq_tap_addr, output int eq_tap_rdata, output int eq_x[],
    output int eq_y[], output int eq_tag);

import "DPI-C" function void msl_ingest_model_free(input chandle h);
import "DPI-C" function void msl_timing_model_free(input chandle h);
import "DPI-C" function void msl_cdc_model_free(input chandle h);
import "DPI-C" function void msl_equalizer_model_free(input chandle h);

// Symbol-domain units and control

import "DPI-C" function chandle msl_freq_model_new(input int p);
import "DPI-C" function void msl_freq_model_step(
    input chandle h, input int rst_n, input int eq_x[], input int eq_y[], input int eq_tag,
    input int ing_sat_eq, input bit [743:0] reg_stg_cfg, input int seq_frq_mode, output int frq_x[],
    output int frq_y[], output int frq_tag, output int frq_ph[], output int frq_est);

import "DPI-C" function chandle msl_cpr_model_new(input int p);
import "DPI-C" function void msl_cpr_model_step(
    input chandle h, input int rst_n, input int frq_x[], input int frq_y[], input int frq_tag,
    input int frq_ph[], input bit [743:0] reg_stg_cfg, output int cpr_x[], output int cpr_y[],
    output int cpr_tag, output int cpr_err_x[], output int cpr_err_y[],
    output int cpr_err_valid, output int cpr_evm_err_x, output int cpr_evm_err_y,
    output int cpr_evm_ref_x, output int cpr_evm_ref_y, output int cpr_evm_valid,
    output int cpr_phase_x, output int cpr_phase_y);

import "DPI-C" function chandle msl_frame_model_new(input int p);
import "DPI-C" function void msl_frame_model_step(
    input chandle h, input int rst_n, input int cpr_x[], input int cpr_y[], input int cpr_tag,
    input int seq_frm_search, input int reg_frm_loss_n, output int frm_x[], output int frm_y[],
    output int frm_tag, output int frm_found, output int frm_offset, output int frm_sf_bidx,
    output int frm_swap, output int frm_locked, output int frm_lost, output int frm_slip_count,
    output int frm_align_step, output int frm_align_dir, output int frm_pilot_err,
    output int frm_pilot_valid);

// TDATA and TUSER travel as 32-bit words, word w holding bits [32w+31:32w]
import "DPI-C" function chandle msl_demap_model_new(input int p);
import "DPI-C" function void msl_demap_model_step(
    input chandle h, input int rst_n, input int frm_x[], input int frm_y[], input int frm_tag,
    input bit [743:0] reg_stg_cfg, input int seq_llr_en, input int m_axis_tready,
    output int m_axis_tvalid, output int m_axis_tdata[], output int m_axis_tuser[],
    output int m_axis_tlast, output int dmp_drop);

import "DPI-C" function chandle msl_ctrl_model_new(input int p);
import "DPI-C" function void msl_ctrl_model_pevm(input chandle h, input int corr_x, input int corr_y,
                                                input int pow_x, input int pow_y, input int valid);
import "DPI-C" function void msl_ctrl_model_step(
    input chandle h, input int core_rst_n, input int core_iso, input int bus_rst_n,
    input int bus_iso, input int psel, input int penable, input int pwrite, input int paddr,
    input int pwdata, input int pstrb, input int pprot, input int ing_valid, input int ing_sat,
    input int tim_range_err, input int tim_status, input int cdc_bank_active,
    input int eq_tap_rdata, input int frq_est, input int cpr_evm_err_x, input int cpr_evm_err_y,
    input int cpr_evm_ref_x, input int cpr_evm_ref_y, input int cpr_evm_valid,
    input int cpr_phase_x, input int cpr_phase_y, input int frm_found, input int frm_offset,
    input int frm_sf_bidx, input int frm_swap, input int frm_locked, input int frm_lost,
    input int frm_slip_count, input int frm_align_step, input int frm_align_dir,
    input int frm_pilot_err, input int frm_pilot_valid, input int dmp_drop,
    output int prdata, output int pready, output int pslverr, output int irq,
    output bit [743:0] reg_stg_cfg, output int seq_ing_apply, output int seq_tim_apply,
    output int seq_tag, output int seq_tim_loop_en, output int seq_delay_adj,
    output int seq_delay_adj_en, output int reg_tim_delay, output int reg_tim_phase,
    output int reg_tim_load, output int reg_cd_wr_en, output int reg_cd_wr_bank,
    output int reg_cd_wr_addr, output int reg_cd_wr_data, output int seq_eq_mode,
    output int seq_eq_init, output int seq_eq_swap, output int reg_eq_snap,
    output int reg_eq_tap_addr, output int seq_frq_mode, output int seq_frm_search,
    output int reg_frm_loss_n, output int seq_llr_en);

import "DPI-C" function chandle msl_reset_sync_model_new();
import "DPI-C" function void msl_reset_sync_model_step(
    input chandle h, input int rst_in_n, output int rst_out_n, output int iso_out);

// Chained receiver, top-level ports only
import "DPI-C" function chandle msl_rx_model_new(input int p);
import "DPI-C" function void msl_rx_model_step(
    input chandle h, input int rst_n, input int apb_rst_n, input int adc_xi[],
    input int adc_xq[], input int adc_yi[], input int adc_yq[], input int adc_valid,
    input int m_axis_tready, input int psel, input int penable, input int pwrite,
    input int paddr, input int pwdata, input int pstrb, input int pprot,
    output int synth_freq_corr, output int m_axis_tvalid, output int m_axis_tdata[],
    output int m_axis_tuser[], output int m_axis_tlast, output int prdata, output int pready,
    output int pslverr, output int irq);

// Frequency loop state of the chain after the last step
import "DPI-C" function int msl_rx_model_freq_loop(input chandle h, output int values[]);

// Unit boundary values of the chain in the cycle of the last step
import "DPI-C" function int msl_rx_model_probe(input chandle h, input int field,
                                               output int values[]);
