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

  localparam int STEP_MAX = 8127;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire  checks_off = !rst_n || !seen_reset;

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
    assert property (@(posedge clk) disable iff (checks_off || !enable_known) !$past(
        correct_enable
    ) |-> value == '0)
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

// Window sum checker

module msl_cpr_window_sva #(
    parameter int SUB_BLOCKS = 1,
    parameter int W_PH = 16,
    parameter int W_SUB = 18,
    parameter int W_WIN = 21,
    parameter int W_CPR_A = 4,
    parameter int PHASE_CUT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [(7+SUB_BLOCKS)*W_SUB-1:0] flat_p,
    input logic [(7+SUB_BLOCKS)*W_SUB-1:0] flat_q,
    input logic [7+SUB_BLOCKS-1:0] flat_valid,
    input logic [7+SUB_BLOCKS-1:0] flat_epoch,
    input logic [(7+SUB_BLOCKS)*W_CPR_A-1:0] flat_size,
    input logic [SUB_BLOCKS*W_PH-1:0] next_phase,
    input logic [SUB_BLOCKS*W_WIN-1:0] win_p,
    input logic [SUB_BLOCKS*W_WIN-1:0] win_q
);

  localparam int BACK = 3;
  localparam int HIST = 7;
  localparam int FLAT = HIST + SUB_BLOCKS;
  localparam int TREE_LATENCY = 3;
  localparam int PHASE_LIMIT = 4096;

  // Start once every history slot holds a block seen here, because data flops start random
  int unsigned since_start = 0;
  always @(posedge clk) if (since_start < 64) since_start <= since_start + 1;
  wire checks_off = !rst_n || since_start < 16;

  logic [W_PH-1:0] phase[FLAT];
  logic [SUB_BLOCKS*W_WIN-1:0] expect_p;
  logic [SUB_BLOCKS*W_WIN-1:0] expect_q;
  bit member_cut;

  // Phase of every flat slot, kept apart from the design
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HIST; slot++) phase[slot] <= phase[slot+SUB_BLOCKS];
    for (int sub = 0; sub < SUB_BLOCKS; sub++) phase[HIST+sub] <= next_phase[sub*W_PH+:W_PH];
  end

  // Sum every window as the specification states it
  always_comb begin
    member_cut = 1'b0;
    for (int centre = 0; centre < SUB_BLOCKS; centre++) begin
      int mid;
      int size;
      longint sum_p;
      longint sum_q;
      mid = BACK + centre;
      size = int'(flat_size[mid*W_CPR_A+:W_CPR_A]);
      sum_p = 0;
      sum_q = 0;
      for (int distance = -BACK; distance <= 4; distance++) begin
        int pos;
        bit in_range;
        bit same;
        bit near;
        int apart;
        pos = mid + distance;
        in_range = distance < 0 ? -distance <= size / 2 : distance <= (size + 1) / 2;
        same = flat_valid[pos] == flat_valid[mid] && flat_epoch[pos] == flat_epoch[mid];
        apart = int'($signed(phase[pos] - phase[mid]));
        near = PHASE_CUT == 0 || (apart > -PHASE_LIMIT && apart < PHASE_LIMIT);
        if (in_range && same && !near) member_cut = 1'b1;
        if (in_range && same && near) begin
          sum_p += longint'($signed(flat_p[pos*W_SUB+:W_SUB]));
          sum_q += longint'($signed(flat_q[pos*W_SUB+:W_SUB]));
        end
      end
      expect_p[centre*W_WIN+:W_WIN] = W_WIN'(sum_p);
      expect_q[centre*W_WIN+:W_WIN] = W_WIN'(sum_q);
    end
  end

  // A member cut for its phase, its epoch or its distance adds nothing
  a_window_sum :
  assert property (@(posedge clk) disable iff (checks_off)
      $past(!checks_off, TREE_LATENCY) |-> win_p == $past(expect_p, TREE_LATENCY)
      && win_q == $past(expect_q, TREE_LATENCY))
  else $error("window sums %h %h, expected %h %h", win_p, win_q,
              $past(expect_p, TREE_LATENCY), $past(expect_q, TREE_LATENCY));

  c_phase_cut :
  cover property (@(posedge clk) disable iff (checks_off) member_cut);

endmodule

bind msl_cpr_window msl_cpr_window_sva #(
    .SUB_BLOCKS(SUB_BLOCKS),
    .W_PH      (W_PH),
    .W_SUB     (W_SUB),
    .W_WIN     (W_WIN),
    .W_CPR_A   (W_CPR_A),
    .PHASE_CUT (PHASE_CUT)
) u_msl_cpr_window_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flat_p    (flat_p),
    .flat_q    (flat_q),
    .flat_valid(flat_valid),
    .flat_epoch(flat_epoch),
    .flat_size (flat_size),
    .next_phase(next_phase),
    .win_p     (win_p),
    .win_q     (win_q)
);
