// Commit chain checker

module msl_commit_chain_chk (
    clk,
    rst_n,
    seq_tag,
    seq_ing_apply,
    seq_tim_apply,
    reg_stg_cfg,
    tim_tag,
    cdc_tag,
    eq_tag,
    frq_tag,
    cpr_tag,
    frm_tag,
    ing_skew,
    ing_dc_shift,
    ing_gs_shift,
    tim_kp,
    tim_ki,
    cdc_bank_sel,
    eq_fmt,
    eq_mu_cma,
    eq_mu_rde,
    eq_mu_dd,
    frq_kc,
    frq_kp,
    frq_ki,
    frq_format,
    cpr_format,
    cpr_size,
    dmp_format
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam int W_FIELDS = 128;

  input logic clk;
  input logic rst_n;
  input logic [W_TAG-1:0] seq_tag;
  input logic seq_ing_apply;
  input logic seq_tim_apply;
  input logic [W_CFG-1:0] reg_stg_cfg;
  input logic [W_TAG-1:0] tim_tag;
  input logic [W_TAG-1:0] cdc_tag;
  input logic [W_TAG-1:0] eq_tag;
  input logic [W_TAG-1:0] frq_tag;
  input logic [W_TAG-1:0] cpr_tag;
  input logic [W_TAG-1:0] frm_tag;
  input logic [4*W_SKEW-1:0] ing_skew;
  input logic [W_SHIFT-1:0] ing_dc_shift;
  input logic [W_SHIFT-1:0] ing_gs_shift;
  input logic [W_GAIN-1:0] tim_kp;
  input logic [W_GAIN-1:0] tim_ki;
  input logic cdc_bank_sel;
  input logic [1:0] eq_fmt;
  input logic [3:0] eq_mu_cma;
  input logic [3:0] eq_mu_rde;
  input logic [3:0] eq_mu_dd;
  input logic [W_GAIN-1:0] frq_kc;
  input logic [W_GAIN-1:0] frq_kp;
  input logic [W_GAIN-1:0] frq_ki;
  input logic [1:0] frq_format;
  input logic [1:0] cpr_format;
  input logic [W_CPR_A-1:0] cpr_size;
  input logic [1:0] dmp_format;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  int since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < L_CDC + 1) since_reset <= since_reset + 1;
  end

  // Record the staged fields of each epoch as its commit block leaves the timer
  // Epoch 0 is the reset set of the staging registers, which every unit holds until its first
  // apply or commit. It is sampled on every clock in reset, not only at the reset edge, because
  // the register file takes its reset value on that same edge.
  logic [W_FIELDS-1:0] epoch_cfg[2];
  logic [1:0] known;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= 2'b01;
      epoch_cfg[0] <= reg_stg_cfg[W_FIELDS-1:0];
      epoch_cfg[1] <= '0;
    end else if (seq_tag[TAG_COMMIT]) begin
      known[seq_tag[TAG_EPOCH]] <= 1'b1;
      epoch_cfg[seq_tag[TAG_EPOCH]] <= reg_stg_cfg[W_FIELDS-1:0];
    end
  end

  // Note the apply pulses ahead of the commit block
  logic ing_applied;
  logic tim_applied;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_applied <= 1'b0;
      tim_applied <= 1'b0;
    end else begin
      if (seq_ing_apply) ing_applied <= 1'b1;
      else if (seq_tag[TAG_COMMIT]) ing_applied <= 1'b0;
      if (seq_tim_apply) tim_applied <= 1'b1;
      else if (seq_tag[TAG_COMMIT]) tim_applied <= 1'b0;
    end
  end

  // Tag of the block each unit took last
  logic [W_TAG-1:0] cdc_tag_q;
  logic [W_TAG-1:0] eq_tag_q;
  logic [W_TAG-1:0] frq_tag_q;
  logic [W_TAG-1:0] frm_tag_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdc_tag_q <= '0;
      eq_tag_q <= '0;
      frq_tag_q <= '0;
      frm_tag_q <= '0;
    end else begin
      cdc_tag_q <= cdc_tag;
      eq_tag_q <= eq_tag;
      frq_tag_q <= frq_tag;
      frm_tag_q <= frm_tag;
    end
  end

  wire [W_FIELDS-1:0] now_cfg = epoch_cfg[seq_tag[TAG_EPOCH]];
  wire [W_FIELDS-1:0] ing_cfg = ing_applied ? reg_stg_cfg[W_FIELDS-1:0] : now_cfg;
  wire [W_FIELDS-1:0] tim_cfg = tim_applied ? reg_stg_cfg[W_FIELDS-1:0] : now_cfg;
  wire [W_FIELDS-1:0] cdc_cfg = epoch_cfg[tim_tag[TAG_EPOCH]];
  wire [W_FIELDS-1:0] eq_cfg = epoch_cfg[cdc_tag_q[TAG_EPOCH]];
  wire [W_FIELDS-1:0] frq_cfg = epoch_cfg[eq_tag_q[TAG_EPOCH]];
  wire [W_FIELDS-1:0] cpr_cfg = epoch_cfg[frq_tag_q[TAG_EPOCH]];
  wire [W_FIELDS-1:0] dmp_cfg = epoch_cfg[frm_tag_q[TAG_EPOCH]];

  // Ingest and interpolator switch with their apply pulses
  a_ingest_epoch :
  assert property (@(posedge clk) disable iff (checks_off) (ing_applied || known[seq_tag[TAG_EPOCH]]) |->
      ing_skew == ing_cfg[CFG_ING_SKEW_LSB+:4*W_SKEW] && ing_dc_shift == ing_cfg[CFG_ING_DC_SHIFT_LSB+:W_SHIFT] &&
      ing_gs_shift == ing_cfg[CFG_ING_GS_SHIFT_LSB+:W_SHIFT])
  else $error("ingest settings are not those of the commit on its way");

  a_timing_epoch :
  assert property (@(posedge clk) disable iff (checks_off) (tim_applied || known[seq_tag[TAG_EPOCH]]) |->
      tim_kp == tim_cfg[CFG_TIM_KP_LSB+:W_GAIN] && tim_ki == tim_cfg[CFG_TIM_KI_LSB+:W_GAIN])
  else $error("interpolator loop gains are not those of the commit on its way");

  // Dispersion bank one block ahead of the commit block
  a_bank_epoch :
  assert property (@(posedge clk) disable iff (checks_off) known[tim_tag[TAG_EPOCH]] |->
      cdc_bank_sel == cdc_cfg[CFG_CD_BANK_LSB])
  else $error("bank select differs from the epoch of the block on the dispersion input");

  // Equalizer, frequency, phase and demapper settings with the commit block
  a_equalizer_epoch :
  assert property (@(posedge clk) disable iff (checks_off) known[cdc_tag_q[TAG_EPOCH]] |->
      eq_fmt == eq_cfg[CFG_FMT_LSB+:2] && eq_mu_cma == eq_cfg[CFG_EQ_MU_CMA_LSB+:4] &&
      eq_mu_rde == eq_cfg[CFG_EQ_MU_RDE_LSB+:4] && eq_mu_dd == eq_cfg[CFG_EQ_MU_DD_LSB+:4])
  else $error("equalizer settings differ from the epoch of its last input block");

  a_freq_epoch :
  assert property (@(posedge clk) disable iff (checks_off) known[eq_tag_q[TAG_EPOCH]] |->
      frq_kc == frq_cfg[CFG_FRQ_KC_LSB+:W_GAIN] && frq_kp == frq_cfg[CFG_FRQ_KP_LSB+:W_GAIN] &&
      frq_ki == frq_cfg[CFG_FRQ_KI_LSB+:W_GAIN] && frq_format == frq_cfg[CFG_FMT_LSB+:2])
  else $error("frequency settings differ from the epoch of its last input block");

  a_phase_epoch :
  assert property (@(posedge clk) disable iff (checks_off) known[frq_tag_q[TAG_EPOCH]] |->
      cpr_format == cpr_cfg[CFG_FMT_LSB+:2] && cpr_size == cpr_cfg[CFG_CPR_A_LSB+:W_CPR_A])
  else $error("phase recovery settings differ from the epoch of its last input block");

  a_demap_epoch :
  assert property (@(posedge clk) disable iff (checks_off) known[frm_tag_q[TAG_EPOCH]] |->
      dmp_format == dmp_cfg[CFG_FMT_LSB+:2])
  else $error("demapper format differs from the epoch of its last input block");

  // Tags reach every unit at the latencies of the specification
  a_tag_timing :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < 1) tim_tag == $past(seq_tag));

  a_tag_dispersion :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < L_CDC + 1) cdc_tag == $past(tim_tag, L_CDC));

  a_tag_equalizer :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < L_EQ) eq_tag == $past(cdc_tag, L_EQ));

  a_tag_freq :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < L_FRQ) frq_tag == $past(eq_tag, L_FRQ));

  a_tag_phase :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < L_CPR) cpr_tag == $past(frq_tag, L_CPR));

  a_tag_frame :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < L_FRM) frm_tag == $past(cpr_tag, L_FRM));

  c_demap_commit :
  cover property (@(posedge clk) disable iff (checks_off) known[frm_tag_q[TAG_EPOCH]] && frm_tag_q[TAG_COMMIT]);

endmodule

bind msl_top msl_commit_chain_chk u_msl_commit_chain_chk (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .seq_tag      (seq_tag),
    .seq_ing_apply(seq_ing_apply),
    .seq_tim_apply(seq_tim_apply),
    .reg_stg_cfg  (reg_stg_cfg),
    .tim_tag      (tim_tag),
    .cdc_tag      (cdc_tag),
    .eq_tag       (eq_tag),
    .frq_tag      (frq_tag),
    .cpr_tag      (cpr_tag),
    .frm_tag      (frm_tag),
    .ing_skew     (u_ingest.ing_skew),
    .ing_dc_shift (u_ingest.ing_dc_shift),
    .ing_gs_shift (u_ingest.ing_gs_shift),
    .tim_kp       (u_timing.tim_kp),
    .tim_ki       (u_timing.tim_ki),
    .cdc_bank_sel (u_cdc.bank_sel_s1),
    .eq_fmt       (u_equalizer.eq_fmt),
    .eq_mu_cma    (u_equalizer.eq_mu_cma),
    .eq_mu_rde    (u_equalizer.eq_mu_rde),
    .eq_mu_dd     (u_equalizer.eq_mu_dd),
    .frq_kc       (u_freq.frq_kc),
    .frq_kp       (u_freq.frq_kp),
    .frq_ki       (u_freq.frq_ki),
    .frq_format   (u_freq.frq_format),
    .cpr_format   (u_cpr.u_ctrl.active_format),
    .cpr_size     (u_cpr.u_ctrl.active_size),
    .dmp_format   (u_demap.fmt_c[1])
);
