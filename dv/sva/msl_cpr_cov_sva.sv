// Covariance input checker

module msl_cpr_cov_sva #(
    parameter int CPR_W = 9
) (
    input logic clk,
    input logic [CPR_W:0] re_s2,
    input logic [CPR_W:0] im_s2
);

  localparam logic [CPR_W:0] MOST_NEGATIVE = {1'b1, {CPR_W{1'b0}}};

  int unsigned cycles = 0;

  // Count edges until the first symbol has reached the lifted registers
  always_ff @(posedge clk) if (cycles < 4) cycles <= cycles + 1;

  // Lifted parts stay in the symmetric range, which the squares and products rely on
  a_lift_symmetric :
  assert property (@(posedge clk) cycles >= 3 |-> re_s2 != MOST_NEGATIVE && im_s2 != MOST_NEGATIVE);

endmodule

bind msl_cpr_cov msl_cpr_cov_sva #(
    .CPR_W(CPR_W)
) u_msl_cpr_cov_sva (
    .clk  (clk),
    .re_s2(re_s2),
    .im_s2(im_s2)
);
