// CPR checker

module msl_cpr_sva (
    input logic clk,
    input logic rst_n,
    input logic [13:0] frq_tag,
    input logic [13:0] cpr_tag,
    input logic cpr_err_valid,
    input logic cpr_evm_valid
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam int EVM_LATENCY = L_CPR + 8;

  int unsigned since_reset;

  // Count cycles since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // Tags leave unchanged after the stated latencies
  a_tag_latency :
  assert property (@(posedge clk) disable iff (checks_off) since_reset > L_CPR |-> cpr_tag == $past(
      frq_tag, L_CPR
  ));
  a_err_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      since_reset > L_CPR_ERR |-> cpr_err_valid == $past(
      frq_tag[TAG_VALID], L_CPR_ERR
  ));
  a_evm_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      since_reset > EVM_LATENCY |-> cpr_evm_valid == $past(
      frq_tag[TAG_VALID], EVM_LATENCY
  ));

  // Control outputs are never unknown
  a_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {cpr_tag, cpr_err_valid, cpr_evm_valid}
  ));

endmodule

bind msl_cpr msl_cpr_sva u_msl_cpr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .frq_tag      (frq_tag),
    .cpr_tag      (cpr_tag),
    .cpr_err_valid(cpr_err_valid),
    .cpr_evm_valid(cpr_evm_valid)
);

// Refinement pass checker

module msl_cpr_refine_sva #(
    parameter int SUB_BLOCKS = 1,
    parameter int W_PH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic correct_enable,
    input logic [SUB_BLOCKS*W_PH-1:0] correction
);

  localparam int STEP_MAX = 8191;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // The enable of the block in the correction register, known one cycle after reset
  logic enable_known;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_known <= 1'b0;
    else enable_known <= 1'b1;
  end

  for (genvar sub = 0; sub < SUB_BLOCKS; sub++) begin : g_sub
    logic signed [W_PH-1:0] value;
    assign value = correction[sub*W_PH+:W_PH];

    // A pass moves the estimator phase by less than an eighth of a turn
    a_correction_range :
    assert property (@(posedge clk) disable iff (checks_off || !enable_known)
        32'(value) >= -STEP_MAX && 32'(value) <= STEP_MAX)
    else $error("correction of sub-block %0d is %0d", sub, value);

    // QPSK and 16QAM blocks leave the pass untouched
    a_correction_off :
    assert property (@(posedge clk) disable iff (checks_off || !enable_known)
        !$past(correct_enable) |-> value == '0)
    else $error("correction of sub-block %0d is %0d with the pass off", sub, value);
  end

  c_correction_moves :
  cover property (@(posedge clk) disable iff (checks_off) enable_known && correction[W_PH-1:0] != '0);

endmodule

bind msl_cpr_refine msl_cpr_refine_sva #(
    .SUB_BLOCKS(SUB_BLOCKS),
    .W_PH      (W_PH)
) u_msl_cpr_refine_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .correct_enable(correct_enable),
    .correction    (correction)
);
