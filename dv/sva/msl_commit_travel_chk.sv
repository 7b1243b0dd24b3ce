// Commit travel checker

module msl_commit_travel_chk (
    clk,
    rst_n,
    seq_ing_apply,
    seq_tag,
    reg_stg_cfg
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam int L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;

  input logic clk;
  input logic rst_n;
  input logic seq_ing_apply;
  input logic [W_TAG-1:0] seq_tag;
  input logic [W_CFG-1:0] reg_stg_cfg;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire  checks_off = !rst_n || !seen_reset;

  // Follow one commit from its ingest apply pulse to the end of its travel
  logic staged;
  int   travel_left;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged <= 1'b0;
      travel_left <= 0;
    end else if (seq_ing_apply) begin
      staged <= 1'b1;
    end else if (seq_tag[TAG_COMMIT]) begin
      staged <= 1'b0;
      travel_left <= L_PIPE;
    end else if (travel_left > 0) begin
      travel_left <= travel_left - 1;
    end
  end
  wire travelling = staged || travel_left > 0;

  // Every unit loads the same staging set for one commit
  a_staging_held :
  assert property (@(posedge clk) disable iff (checks_off) travelling |-> $stable(reg_stg_cfg))
  else $error("staging set changed while a commit was on its way through the units");

  // One commit is on its way at a time
  a_one_commit :
  assert property (@(posedge clk) disable iff (checks_off) travelling |-> !seq_ing_apply);

  // The commit block leaves only after the apply pulses of its own commit
  a_commit_after_apply :
  assert property (@(posedge clk) disable iff (checks_off) seq_tag[TAG_COMMIT] |-> staged);

  c_commit_travels :
  cover property (@(posedge clk) disable iff (checks_off) travel_left == 1);

endmodule

bind msl_ctrl msl_commit_travel_chk u_msl_commit_travel_chk (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .seq_ing_apply(seq_ing_apply),
    .seq_tag      (seq_tag),
    .reg_stg_cfg  (reg_stg_cfg)
);
