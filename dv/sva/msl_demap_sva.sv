// Demapper stream assertions

module msl_demap_sva #(
    parameter int W_TDATA = 3072,
    parameter int W_TUSER = 268,
    parameter int W_TAG = 14,
    parameter int L_DMP = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [W_TAG-1:0] frm_tag,
    input logic seq_llr_en,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [W_TDATA-1:0] m_axis_tdata,
    input logic [W_TUSER-1:0] m_axis_tuser,
    input logic m_axis_tlast,
    input logic dmp_drop,
    input logic gap_pending
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  localparam int TAG_VALID = 0;
  localparam int TAG_ALIGNED = 5;

  wire held = m_axis_tvalid && !m_axis_tready;
  wire gap_bit = m_axis_tuser[W_TUSER-1];

  // A held beat stays valid and unchanged
  a_hold_stable :
  assert property (@(posedge clk) disable iff (checks_off)
    held |=> m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser) &&
        $stable(m_axis_tlast));

  // Drops only happen behind a held beat
  a_drop_when_held :
  assert property (@(posedge clk) disable iff (checks_off) dmp_drop |-> $past(held));

  // A drop leaves a gap for the next beat
  a_drop_sets_gap :
  assert property (@(posedge clk) disable iff (checks_off) dmp_drop |-> gap_pending);

  // The first beat after a drop carries the gap flag
  a_gap_flag :
  assert property (@(posedge clk) disable iff (checks_off)
    gap_pending && !held ##1 m_axis_tvalid |-> gap_bit);

  // Enabled blocks that meet no stall keep the fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (checks_off)
    seq_llr_en && frm_tag[TAG_VALID] && frm_tag[TAG_ALIGNED] ##(L_DMP - 1) !held
      |=> m_axis_tvalid);

  // Without an enabled block nothing new is presented
  a_no_spurious :
  assert property (@(posedge clk) disable iff (checks_off)
    !(seq_llr_en && frm_tag[TAG_VALID] && frm_tag[TAG_ALIGNED]) ##(L_DMP - 1) !held
      |=> !m_axis_tvalid);

  a_known :
  assert property (@(posedge clk) disable iff (checks_off)
    !$isunknown({m_axis_tvalid, m_axis_tlast, dmp_drop}));

  c_held : cover property (@(posedge clk) disable iff (checks_off) held ##1 held);
  c_drop_at_last : cover property (@(posedge clk) disable iff (checks_off) held && m_axis_tlast && dmp_drop);
  c_gap : cover property (@(posedge clk) disable iff (checks_off) m_axis_tvalid && gap_bit);

endmodule

bind msl_demap msl_demap_sva #(
    .W_TDATA(W_TDATA),
    .W_TUSER(W_TUSER),
    .W_TAG  (W_TAG),
    .L_DMP  (L_DMP)
) u_msl_demap_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .frm_tag      (frm_tag),
    .seq_llr_en   (seq_llr_en),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .dmp_drop     (dmp_drop),
    .gap_pending  (gap_pending)
);
