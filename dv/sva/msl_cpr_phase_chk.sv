// Carrier phase continuity checker

module msl_cpr_phase_chk #(
    parameter int SUB_BLOCKS = 1,
    parameter int W_PH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic blk_valid,
    input logic [SUB_BLOCKS*W_PH-1:0] phase
);

  // Unwrapping keeps every sub-block within pi/4 of the one before it
  localparam int STEP_MAX = 8192;

  // Phase of the unwrap state after reset, r' = 0 and Q = 0
  localparam logic [W_PH-1:0] RESET_PHASE = 16'd8192;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // The phase register holds the block that was valid at the input one cycle earlier
  logic phase_valid;
  logic [W_PH-1:0] last_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
      last_phase  <= RESET_PHASE;
    end else begin
      phase_valid <= blk_valid;
      if (phase_valid) last_phase <= phase[(SUB_BLOCKS-1)*W_PH+:W_PH];
    end
  end

  // Step of every sub-block from the one before, sub-block 0 from the last valid block
  for (genvar sub = 0; sub < SUB_BLOCKS; sub++) begin : g_sub
    localparam int BEFORE = sub == 0 ? 0 : sub - 1;
    logic [W_PH-1:0] previous;
    logic signed [W_PH-1:0] step;
    assign previous = sub == 0 ? last_phase : phase[BEFORE*W_PH+:W_PH];
    assign step = phase[sub*W_PH+:W_PH] - previous;

    // Valid blocks never jump, across blocks, epochs and invalid gaps alike
    a_phase_continuous :
    assert property (@(posedge clk) disable iff (checks_off)
        phase_valid |-> 32'(step) >= -STEP_MAX && 32'(step) < STEP_MAX)
    else
      $error(
          "carrier phase of sub-block %0d steps by %0d from %0h to %0h",
          sub,
          step,
          previous,
          phase[sub*W_PH+:W_PH]
      );
  end

  c_phase_moves :
  cover property (@(posedge clk) disable iff (checks_off) phase_valid && phase[W_PH-1:0] != last_phase);

endmodule

bind msl_cpr_unwrap msl_cpr_phase_chk #(
    .SUB_BLOCKS(SUB_BLOCKS),
    .W_PH      (W_PH)
) u_msl_cpr_phase_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .blk_valid(blk_valid),
    .phase    (phase)
);
