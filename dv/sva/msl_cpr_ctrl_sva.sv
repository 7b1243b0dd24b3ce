// CPR control checker

module msl_cpr_ctrl_sva (
    input logic clk,
    input logic rst_n,
    input logic [13:0] in_tag,
    input logic [1:0] active_format,
    input logic [2:0] active_size
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;


  // The active setting changes only with a commit block
  a_setting_on_commit :
  assert property (@(posedge clk) disable iff (checks_off) (active_format != $past(
      active_format
  ) || active_size != $past(
      active_size
  )) |-> $past(
      in_tag[2]
  )  /* TAG_COMMIT */);

endmodule

bind msl_cpr_ctrl msl_cpr_ctrl_sva u_msl_cpr_ctrl_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_tag       (in_tag),
    .active_format(active_format),
    .active_size  (active_size)
);
