// Phase unwrap checker

module msl_cpr_unwrap_sva #(
    parameter int SUBS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SUBS*16-1:0] phase
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // Neighbouring sub-block phases are within pi/4
  for (genvar sub = 1; sub < SUBS; sub++) begin : g_step
    logic signed [15:0] step;
    assign step = phase[sub*16+:16] - phase[(sub-1)*16+:16];
    a_step_bound :
    assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
        phase
    ) |-> (step >= -16'sd8192) && (step <= 16'sd8191));
  end

endmodule

bind msl_cpr_unwrap msl_cpr_unwrap_sva #(
    .SUBS(SUB_BLOCKS)
) u_msl_cpr_unwrap_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .phase(phase)
);
