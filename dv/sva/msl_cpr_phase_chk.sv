// Carrier phase continuity checker

module msl_cpr_phase_chk #(
    parameter int SUB_BLOCKS = 1,
    parameter int W_TAG = 14,
    parameter int TAG_VALID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [W_TAG-1:0] cpr_tag,
    input logic [15:0] cpr_phase_x,
    input logic [15:0] cpr_phase_y
);

  // Unwrapping keeps every sub-block within pi/4 of the one before it
  localparam int STEP_MAX = 8192;

  // Phase of the unwrap state after reset, r' = 0 and Q = 0
  localparam logic [15:0] RESET_PHASE = 16'd8192;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  logic [15:0] last_x;
  logic [15:0] last_y;

  // Step from the last valid block, as a signed 16-bit turn. Only sub-block 0 reaches the ports,
  // so the bound grows with the sub-blocks per block and is tight only at P = 32.
  wire signed [15:0] step_x = cpr_phase_x - last_x;
  wire signed [15:0] step_y = cpr_phase_y - last_y;
  wire signed [31:0] step_low = -STEP_MAX * SUB_BLOCKS;
  wire signed [31:0] step_high = (STEP_MAX - 1) * SUB_BLOCKS;

  // Remember the phase of every valid block, which is what the unwrap state holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_x <= RESET_PHASE;
      last_y <= RESET_PHASE;
    end else if (cpr_tag[TAG_VALID]) begin
      last_x <= cpr_phase_x;
      last_y <= cpr_phase_y;
    end
  end

  // Valid blocks never jump, across blocks, epochs and invalid gaps alike
  a_phase_continuous_x :
  assert property (@(posedge clk) disable iff (checks_off)
      cpr_tag[TAG_VALID] |-> 32'(step_x) >= step_low && 32'(step_x) <= step_high)
  else $error("X carrier phase steps by %0d from %0h to %0h", step_x, last_x, cpr_phase_x);

  a_phase_continuous_y :
  assert property (@(posedge clk) disable iff (checks_off)
      cpr_tag[TAG_VALID] |-> 32'(step_y) >= step_low && 32'(step_y) <= step_high)
  else $error("Y carrier phase steps by %0d from %0h to %0h", step_y, last_y, cpr_phase_y);

  c_phase_moves :
  cover property (@(posedge clk) disable iff (checks_off) cpr_tag[TAG_VALID] && step_x != 0);

endmodule

bind msl_cpr msl_cpr_phase_chk #(
    .SUB_BLOCKS(SUB_BLOCKS),
    .W_TAG     (W_TAG),
    .TAG_VALID (TAG_VALID)
) u_msl_cpr_phase_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cpr_tag    (cpr_tag),
    .cpr_phase_x(cpr_phase_x),
    .cpr_phase_y(cpr_phase_y)
);
