// Datapath cover points

module msl_cpr_ctrl_cov #(
    parameter int W_TAG = 14,
    parameter int W_CPR_A = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [W_TAG-1:0] in_tag,
    input logic [1:0] blk_format,
    input logic [W_CPR_A-1:0] blk_size,
    input logic [W_CPR_A-1:0] active_size
);

  localparam int TAG_VALID = 0;
  localparam int TAG_COMMIT = 2;

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  // Remember whether the window already holds sub-blocks of the old setting
  logic last_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_valid <= 1'b0;
    else last_valid <= in_tag[TAG_VALID];
  end

  wire block_on = seen_reset && rst_n && in_tag[TAG_VALID];
  wire size_change = in_tag[TAG_COMMIT] && last_valid && blk_size != active_size;
  wire window_grow = size_change && blk_size > active_size;
  wire window_shrink = size_change && blk_size < active_size;

  covergroup cg_cpr_setting;
    cp_format : coverpoint blk_format {
      bins qpsk = {2'd0};
      bins qam16 = {2'd1};
      bins qam32 = {2'd2};
      bins qam64 = {2'd3};
    }
    cp_window : coverpoint blk_size {
      bins a32 = {3'd0};
      bins a64 = {3'd1};
      bins a96 = {3'd2};
      bins a128 = {3'd3};
      bins a160 = {3'd4};
      bins a192 = {3'd5};
      bins a224 = {3'd6};
      bins a256 = {3'd7};
    }
    cx_format_window : cross cp_format, cp_window;
    cp_window_grow_mid : coverpoint window_grow {bins hit = {1'b1};}
    cp_window_shrink_mid : coverpoint window_shrink {bins hit = {1'b1};}
  endgroup

  cg_cpr_setting setting_cov = new;

  always @(posedge clk) if (block_on) setting_cov.sample();

endmodule

// The estimator is a hierarchical block, where Verilator 5.052 leaves covergroup
// counts undefined, so this corner is a cover property.
module msl_cpr_limit_cov #(
    parameter int CPR_W = 9
) (
    input logic clk,
    input logic [CPR_W-1:0] mag_re_first,
    input logic [CPR_W-1:0] mag_im_first,
    input logic [CPR_W-1:0] limit_s2,
    input logic [1:0] shift_s2
);

  int unsigned cycles = 0;
  always_ff @(posedge clk) if (cycles < 8) cycles <= cycles + 1;

  wire [CPR_W-1:0] ring_mag = (mag_re_first > mag_im_first) ? mag_re_first : mag_im_first;

  c_qam32_on_limit :
  cover property (@(posedge clk) cycles >= 8 && shift_s2 == 2'd3 && ring_mag == limit_s2);

endmodule

module msl_frame_cov #(
    parameter int W_TAG = 14,
    parameter int W_SLIP = 3,
    parameter int W_CFG = 512,
    parameter int CFG_FMT_LSB = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [W_TAG-1:0] frm_tag,
    input logic [W_SLIP-1:0] frm_slip_count,
    input logic [W_CFG-1:0] reg_stg_cfg
);

  localparam int TAG_VALID = 0;
  localparam int TAG_SFS = 1;
  localparam int TAG_COMMIT = 2;

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  // Track the superframe that starts with a format change at the frame output
  logic [1:0] format_q;
  logic switch_sf_q;
  wire [1:0] format_new = reg_stg_cfg[CFG_FMT_LSB+:2];
  wire format_switch = frm_tag[TAG_VALID] && frm_tag[TAG_COMMIT] && format_new != format_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_q <= 2'd0;
      switch_sf_q <= 1'b0;
    end else if (frm_tag[TAG_VALID]) begin
      if (frm_tag[TAG_COMMIT]) format_q <= format_new;
      if (format_switch) switch_sf_q <= 1'b1;
      else if (frm_tag[TAG_SFS]) switch_sf_q <= 1'b0;
    end
  end

  wire slip_in_switch = seen_reset && rst_n && frm_tag[TAG_VALID] && frm_slip_count != '0 &&
      (format_switch || switch_sf_q);

  covergroup cg_frame_switch;
    cp_slip_in_switch : coverpoint slip_in_switch {bins hit = {1'b1};}
  endgroup

  cg_frame_switch switch_cov = new;

  always @(posedge clk) switch_cov.sample();

endmodule

module msl_freq_cov #(
    parameter int P = 128,
    parameter int W_STATUS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] seq_frq_mode,
    input logic [W_STATUS-1:0] frq_est
);

  // The reduced build takes the edge of the small build, because 2.5 GHz is
  // past its unambiguous range.
  localparam longint SYMBOL_MHZ = 480 * ((P < 64) ? 64 : P);
  localparam longint EDGE_WORD = (64'd1 << 24) * 2500 / SYMBOL_MHZ;
  localparam longint NEAR_EDGE = EDGE_WORD * 95 / 100;

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  wire signed [W_STATUS-1:0] word = frq_est;
  wire word_on = seen_reset && rst_n && seq_frq_mode != 2'd0;
  wire edge_plus = word_on && longint'(word) >= NEAR_EDGE;
  wire edge_minus = word_on && longint'(word) <= -NEAR_EDGE;

  covergroup cg_freq_edge;
    cp_edge_plus : coverpoint edge_plus {bins hit = {1'b1};}
    cp_edge_minus : coverpoint edge_minus {bins hit = {1'b1};}
  endgroup

  cg_freq_edge edge_cov = new;

  always @(posedge clk) edge_cov.sample();

endmodule

module msl_demap_cov #(
    parameter int W_TUSER = 268
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic [W_TUSER-1:0] m_axis_tuser,
    input logic dmp_drop
);

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  logic held_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= m_axis_tvalid && !m_axis_tready;
  end

  wire on = seen_reset && rst_n;
  wire held = on && m_axis_tvalid && !m_axis_tready;
  wire held_again = held && held_q;
  wire held_last = held && m_axis_tlast;
  wire drop = on && dmp_drop;
  wire gap_beat = on && m_axis_tvalid && m_axis_tready && m_axis_tuser[W_TUSER-1];

  covergroup cg_axis;
    cp_hold : coverpoint held {bins hit = {1'b1};}
    cp_hold_burst : coverpoint held_again {bins hit = {1'b1};}
    cp_hold_last : coverpoint held_last {bins hit = {1'b1};}
    cp_drop : coverpoint drop {bins hit = {1'b1};}
    cp_gap : coverpoint gap_beat {bins hit = {1'b1};}
  endgroup

  cg_axis axis_cov = new;

  always @(posedge clk) axis_cov.sample();

endmodule

module msl_top_cov #(
    parameter int SWAP_REACH = 8,
    parameter int W_TAG = 8,
    parameter int W_CFG = 32,
    parameter int TAG_PRE = 3,
    parameter int BANK_BIT = 5,
    parameter int L_TIM = 9
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] ing_sat,
    input logic [W_TAG-1:0] tim_tag,
    input logic [W_CFG-1:0] reg_stg_cfg,
    input logic cdc_bank_active
);

  localparam int DEPTH = L_TIM + SWAP_REACH + 1;

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  // Keep the saturation flags of the blocks that left the ingest lately
  // The block that first takes the new bank carries TAG_PRE into the dispersion unit, and it
  // left the ingest L_TIM cycles before, so the history is read around that distance to judge
  // the burst by blocks and not by cycles.
  logic [DEPTH:1] sat_history;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_history <= '0;
    else sat_history <= {sat_history[DEPTH-1:1], ing_sat != 4'd0};
  end

  wire on = seen_reset && rst_n;
  wire swap = on && tim_tag[TAG_PRE] && (reg_stg_cfg[BANK_BIT] != cdc_bank_active);
  wire sat_before_swap = swap && (|sat_history[L_TIM+SWAP_REACH:L_TIM]);
  wire sat_after_swap = swap && (|sat_history[L_TIM-1:L_TIM-SWAP_REACH]);

  covergroup cg_sat_swap;
    cp_sat_before_swap : coverpoint sat_before_swap {bins hit = {1'b1};}
    cp_sat_after_swap : coverpoint sat_after_swap {bins hit = {1'b1};}
  endgroup

  cg_sat_swap sat_cov = new;

  always @(posedge clk) sat_cov.sample();

endmodule

bind msl_cpr_ctrl msl_cpr_ctrl_cov #(
    .W_TAG  (W_TAG),
    .W_CPR_A(W_CPR_A)
) u_msl_cpr_ctrl_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_tag     (in_tag),
    .blk_format (blk_format),
    .blk_size   (blk_size),
    .active_size(active_size)
);

bind msl_cpr_cov msl_cpr_limit_cov #(
    .CPR_W(CPR_W)
) u_msl_cpr_limit_cov (
    .clk         (clk),
    .mag_re_first(mag_re_first),
    .mag_im_first(mag_im_first),
    .limit_s2    (limit_s2),
    .shift_s2    (shift_s2)
);

bind msl_top msl_frame_cov #(
    .W_TAG      (W_TAG),
    .W_SLIP     (W_SLIP),
    .W_CFG      (W_CFG),
    .CFG_FMT_LSB(CFG_FMT_LSB)
) u_msl_frame_cov (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .frm_tag       (frm_tag),
    .frm_slip_count(frm_slip_count),
    .reg_stg_cfg   (reg_stg_cfg)
);

bind msl_freq msl_freq_cov #(
    .P       (P),
    .W_STATUS(W_STATUS)
) u_msl_freq_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .seq_frq_mode(seq_frq_mode),
    .frq_est     (frq_est)
);

bind msl_demap msl_demap_cov #(
    .W_TUSER(W_TUSER)
) u_msl_demap_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .dmp_drop     (dmp_drop)
);

bind msl_top msl_top_cov #(
    .W_TAG   (W_TAG),
    .W_CFG   (W_CFG),
    .TAG_PRE (TAG_PRE),
    .BANK_BIT(CFG_CD_BANK_LSB),
    .L_TIM   (L_TIM)
) u_msl_top_cov (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .ing_sat        (ing_sat),
    .tim_tag        (tim_tag),
    .reg_stg_cfg    (reg_stg_cfg),
    .cdc_bank_active(cdc_bank_active)
);
