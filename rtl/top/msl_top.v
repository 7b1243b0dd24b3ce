// Marsala-DSP receiver top level

module msl_top (
    clk,
    rst_n,
    apb_rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    adc_valid,
    synth_freq_corr,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_rst_n;
  input wire [W_ADC_BUS-1:0] adc_xi;
  input wire [W_ADC_BUS-1:0] adc_xq;
  input wire [W_ADC_BUS-1:0] adc_yi;
  input wire [W_ADC_BUS-1:0] adc_yq;
  input wire adc_valid;
  output wire [W_FCORR-1:0] synth_freq_corr;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [W_TDATA-1:0] m_axis_tdata;
  output wire [W_TUSER-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [W_PADDR-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Reset wrappers
  wire core_rst_n;
  wire core_iso;
  wire bus_rst_n;
  wire bus_iso;

  msl_reset_sync u_core_reset (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n),
      .iso_out  (core_iso)
  );

  msl_reset_sync u_bus_reset (
      .clk      (clk),
      .rst_in_n (apb_rst_n),
      .rst_out_n(bus_rst_n),
      .iso_out  (bus_iso)
  );

  // Settings and control
  wire [       W_CFG-1:0] reg_stg_cfg;
  wire                    seq_ing_apply;
  wire                    seq_tim_apply;
  wire [       W_TAG-1:0] seq_tag;
  wire                    seq_tim_loop_en;
  wire [      W_TDLY-1:0] seq_delay_adj;
  wire                    seq_delay_adj_en;
  wire [      W_TDLY-1:0] reg_tim_delay;
  wire [       W_TPH-1:0] reg_tim_phase;
  wire                    reg_tim_load;
  wire                    reg_cd_wr_en;
  wire                    reg_cd_wr_bank;
  wire [   LOG2_NFFT-1:0] reg_cd_wr_addr;
  wire [    2*W_COEF-1:0] reg_cd_wr_data;
  wire [             1:0] seq_eq_mode;
  wire                    seq_eq_init;
  wire                    seq_eq_swap;
  wire                    reg_eq_snap;
  wire [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  wire [             1:0] seq_frq_mode;
  wire                    seq_frm_search;
  wire [             3:0] reg_frm_loss_n;
  wire                    seq_llr_en;

  // Ingest
  wire [   W_SMP_BUS-1:0] ing_x;
  wire [   W_SMP_BUS-1:0] ing_y;
  wire                    ing_valid;
  wire [             3:0] ing_sat;

  msl_ingest u_ingest (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .adc_xi       (adc_xi),
      .adc_xq       (adc_xq),
      .adc_yi       (adc_yi),
      .adc_yq       (adc_yq),
      .adc_valid    (adc_valid),
      .reg_stg_cfg  (reg_stg_cfg),
      .seq_ing_apply(seq_ing_apply),
      .ing_x        (ing_x),
      .ing_y        (ing_y),
      .ing_valid    (ing_valid),
      .ing_sat      (ing_sat)
  );

  // Timing recovery
  wire [W_SMP_BUS-1:0] tim_x;
  wire [W_SMP_BUS-1:0] tim_y;
  wire [    W_TAG-1:0] tim_tag;
  wire                 tim_range_err;
  wire [ W_STATUS-1:0] tim_status;
  wire [    W_TED-1:0] cdc_ted;
  wire                 cdc_ted_valid;

  msl_timing u_timing (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ing_x           (ing_x),
      .ing_y           (ing_y),
      .ing_valid       (ing_valid),
      .reg_stg_cfg     (reg_stg_cfg),
      .seq_tim_apply   (seq_tim_apply),
      .seq_tag         (seq_tag),
      .seq_tim_loop_en (seq_tim_loop_en),
      .seq_delay_adj   (seq_delay_adj),
      .seq_delay_adj_en(seq_delay_adj_en),
      .reg_tim_delay   (reg_tim_delay),
      .reg_tim_phase   (reg_tim_phase),
      .reg_tim_load    (reg_tim_load),
      .cdc_ted         (cdc_ted),
      .cdc_ted_valid   (cdc_ted_valid),
      .tim_x           (tim_x),
      .tim_y           (tim_y),
      .tim_tag         (tim_tag),
      .tim_freq_corr   (synth_freq_corr),
      .tim_range_err   (tim_range_err),
      .tim_status      (tim_status)
  );

  // Dispersion compensation
  wire [W_SMP_BUS-1:0] cdc_x;
  wire [W_SMP_BUS-1:0] cdc_y;
  wire [    W_TAG-1:0] cdc_tag;
  wire                 cdc_bank_active;

  msl_cdc u_cdc (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .tim_x          (tim_x),
      .tim_y          (tim_y),
      .tim_tag        (tim_tag),
      .reg_stg_cfg    (reg_stg_cfg),
      .reg_cd_wr_en   (reg_cd_wr_en),
      .reg_cd_wr_bank (reg_cd_wr_bank),
      .reg_cd_wr_addr (reg_cd_wr_addr),
      .reg_cd_wr_data (reg_cd_wr_data),
      .cdc_x          (cdc_x),
      .cdc_y          (cdc_y),
      .cdc_tag        (cdc_tag),
      .cdc_ted        (cdc_ted),
      .cdc_ted_valid  (cdc_ted_valid),
      .cdc_bank_active(cdc_bank_active)
  );

  // Butterfly equalizer
  wire [W_SYM_BUS-1:0] eq_x;
  wire [W_SYM_BUS-1:0] eq_y;
  wire [    W_TAG-1:0] eq_tag;
  wire [         31:0] eq_tap_rdata;
  wire [W_ERR_BUS-1:0] cpr_err_x;
  wire [W_ERR_BUS-1:0] cpr_err_y;
  wire                 cpr_err_valid;

  msl_equalizer u_equalizer (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cdc_x          (cdc_x),
      .cdc_y          (cdc_y),
      .cdc_tag        (cdc_tag),
      .reg_stg_cfg    (reg_stg_cfg),
      .seq_eq_mode    (seq_eq_mode),
      .seq_eq_init    (seq_eq_init),
      .seq_eq_swap    (seq_eq_swap),
      .cpr_err_x      (cpr_err_x),
      .cpr_err_y      (cpr_err_y),
      .cpr_err_valid  (cpr_err_valid),
      .reg_eq_snap    (reg_eq_snap),
      .reg_eq_tap_addr(reg_eq_tap_addr),
      .eq_tap_rdata   (eq_tap_rdata),
      .eq_x           (eq_x),
      .eq_y           (eq_y),
      .eq_tag         (eq_tag)
  );

  // Saturation flags aligned with the frequency input
  wire ing_sat_eq;

  msl_freq_sat u_freq_sat (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .ing_sat   (ing_sat),
      .ing_sat_eq(ing_sat_eq)
  );

  // Frequency offset
  wire [W_SYM_BUS-1:0] frq_x;
  wire [W_SYM_BUS-1:0] frq_y;
  wire [    W_TAG-1:0] frq_tag;
  wire [ W_PH_BUS-1:0] frq_ph;
  wire [ W_STATUS-1:0] frq_est;

  msl_freq u_freq (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .eq_x        (eq_x),
      .eq_y        (eq_y),
      .eq_tag      (eq_tag),
      .ing_sat_eq  (ing_sat_eq),
      .reg_stg_cfg (reg_stg_cfg),
      .seq_frq_mode(seq_frq_mode),
      .frq_x       (frq_x),
      .frq_y       (frq_y),
      .frq_tag     (frq_tag),
      .frq_ph      (frq_ph),
      .frq_est     (frq_est)
  );

  // Carrier phase recovery
  wire [W_SYM_BUS-1:0] cpr_x;
  wire [W_SYM_BUS-1:0] cpr_y;
  wire [    W_TAG-1:0] cpr_tag;
  wire [    W_EVM-1:0] cpr_evm_err_x;
  wire [    W_EVM-1:0] cpr_evm_err_y;
  wire [    W_EVM-1:0] cpr_evm_ref_x;
  wire [    W_EVM-1:0] cpr_evm_ref_y;
  wire                 cpr_evm_valid;
  wire [     W_PH-1:0] cpr_phase_x;
  wire [     W_PH-1:0] cpr_phase_y;

  msl_cpr u_cpr (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .frq_x        (frq_x),
      .frq_y        (frq_y),
      .frq_tag      (frq_tag),
      .frq_ph       (frq_ph),
      .reg_stg_cfg  (reg_stg_cfg),
      .cpr_x        (cpr_x),
      .cpr_y        (cpr_y),
      .cpr_tag      (cpr_tag),
      .cpr_err_x    (cpr_err_x),
      .cpr_err_y    (cpr_err_y),
      .cpr_err_valid(cpr_err_valid),
      .cpr_evm_err_x(cpr_evm_err_x),
      .cpr_evm_err_y(cpr_evm_err_y),
      .cpr_evm_ref_x(cpr_evm_ref_x),
      .cpr_evm_ref_y(cpr_evm_ref_y),
      .cpr_evm_valid(cpr_evm_valid),
      .cpr_phase_x  (cpr_phase_x),
      .cpr_phase_y  (cpr_phase_y)
  );

  // Frame sync and slip correction
  wire [W_SYM_BUS-1:0] frm_x;
  wire [W_SYM_BUS-1:0] frm_y;
  wire [    W_TAG-1:0] frm_tag;
  wire                 frm_found;
  wire [   W_LANE-1:0] frm_offset;
  wire [   W_BIDX-1:0] frm_sf_bidx;
  wire                 frm_swap;
  wire                 frm_locked;
  wire                 frm_lost;
  wire [   W_SLIP-1:0] frm_slip_count;
  wire                 frm_align_step;
  wire                 frm_align_dir;
  wire [   W_PERR-1:0] frm_pilot_err;
  wire                 frm_pilot_valid;
  wire [W_PEVM_CORR-1:0] frm_pevm_corr_x;
  wire [W_PEVM_CORR-1:0] frm_pevm_corr_y;
  wire [ W_PEVM_POW-1:0] frm_pevm_pow_x;
  wire [ W_PEVM_POW-1:0] frm_pevm_pow_y;
  wire                 frm_pevm_valid;

  msl_frame u_frame (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cpr_x          (cpr_x),
      .cpr_y          (cpr_y),
      .cpr_tag        (cpr_tag),
      .seq_frm_search (seq_frm_search),
      .reg_frm_loss_n (reg_frm_loss_n),
      .frm_x          (frm_x),
      .frm_y          (frm_y),
      .frm_tag        (frm_tag),
      .frm_found      (frm_found),
      .frm_offset     (frm_offset),
      .frm_sf_bidx    (frm_sf_bidx),
      .frm_swap       (frm_swap),
      .frm_locked     (frm_locked),
      .frm_lost       (frm_lost),
      .frm_slip_count (frm_slip_count),
      .frm_align_step (frm_align_step),
      .frm_align_dir  (frm_align_dir),
      .frm_pilot_err  (frm_pilot_err),
      .frm_pilot_valid(frm_pilot_valid),
      .frm_pevm_corr_x(frm_pevm_corr_x),
      .frm_pevm_corr_y(frm_pevm_corr_y),
      .frm_pevm_pow_x (frm_pevm_pow_x),
      .frm_pevm_pow_y (frm_pevm_pow_y),
      .frm_pevm_valid (frm_pevm_valid)
  );

  // Soft demapper and AXI4-Stream output
  wire dmp_drop;

  msl_demap u_demap (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .frm_x        (frm_x),
      .frm_y        (frm_y),
      .frm_tag      (frm_tag),
      .reg_stg_cfg  (reg_stg_cfg),
      .seq_llr_en   (seq_llr_en),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .dmp_drop     (dmp_drop)
  );

  // Control plane
  msl_ctrl u_ctrl (
      .clk             (clk),
      .core_rst_n      (core_rst_n),
      .core_iso        (core_iso),
      .bus_rst_n       (bus_rst_n),
      .bus_iso         (bus_iso),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .reg_stg_cfg     (reg_stg_cfg),
      .seq_ing_apply   (seq_ing_apply),
      .seq_tim_apply   (seq_tim_apply),
      .seq_tag         (seq_tag),
      .seq_tim_loop_en (seq_tim_loop_en),
      .seq_delay_adj   (seq_delay_adj),
      .seq_delay_adj_en(seq_delay_adj_en),
      .reg_tim_delay   (reg_tim_delay),
      .reg_tim_phase   (reg_tim_phase),
      .reg_tim_load    (reg_tim_load),
      .reg_cd_wr_en    (reg_cd_wr_en),
      .reg_cd_wr_bank  (reg_cd_wr_bank),
      .reg_cd_wr_addr  (reg_cd_wr_addr),
      .reg_cd_wr_data  (reg_cd_wr_data),
      .seq_eq_mode     (seq_eq_mode),
      .seq_eq_init     (seq_eq_init),
      .seq_eq_swap     (seq_eq_swap),
      .reg_eq_snap     (reg_eq_snap),
      .reg_eq_tap_addr (reg_eq_tap_addr),
      .seq_frq_mode    (seq_frq_mode),
      .seq_frm_search  (seq_frm_search),
      .reg_frm_loss_n  (reg_frm_loss_n),
      .seq_llr_en      (seq_llr_en),
      .ing_valid       (ing_valid),
      .ing_sat         (ing_sat),
      .tim_range_err   (tim_range_err),
      .tim_status      (tim_status),
      .cdc_bank_active (cdc_bank_active),
      .eq_tap_rdata    (eq_tap_rdata),
      .frq_est         (frq_est),
      .cpr_evm_err_x   (cpr_evm_err_x),
      .cpr_evm_err_y   (cpr_evm_err_y),
      .cpr_evm_ref_x   (cpr_evm_ref_x),
      .cpr_evm_ref_y   (cpr_evm_ref_y),
      .cpr_evm_valid   (cpr_evm_valid),
      .cpr_phase_x     (cpr_phase_x),
      .cpr_phase_y     (cpr_phase_y),
      .frm_found       (frm_found),
      .frm_offset      (frm_offset),
      .frm_sf_bidx     (frm_sf_bidx),
      .frm_swap        (frm_swap),
      .frm_locked      (frm_locked),
      .frm_lost        (frm_lost),
      .frm_slip_count  (frm_slip_count),
      .frm_align_step  (frm_align_step),
      .frm_align_dir   (frm_align_dir),
      .frm_pilot_err   (frm_pilot_err),
      .frm_pilot_valid (frm_pilot_valid),
      .frm_pevm_corr_x (frm_pevm_corr_x),
      .frm_pevm_corr_y (frm_pevm_corr_y),
      .frm_pevm_pow_x  (frm_pevm_pow_x),
      .frm_pevm_pow_y  (frm_pevm_pow_y),
      .frm_pevm_valid  (frm_pevm_valid),
      .dmp_drop        (dmp_drop)
  );

endmodule
