// Register file checker

module msl_regs_sva #(
    parameter int W_CFG = 744
) (
    input logic clk,
    input logic rst_n,
    input logic core_iso,
    input logic bus_req,
    input logic seq_stage,
    input logic seq_pending,
    input logic cd_locked,
    input logic cd_wr_en_q,
    input logic [W_CFG-1:0] shd_cfg,
    input logic [W_CFG-1:0] stg_cfg
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // Commit atomicity: the staging set changes only on a stage event
  a_staging_atomic :
  assert property (@(posedge clk) disable iff (checks_off)
      !seq_stage |=> $stable(stg_cfg));

  // Staging copies the whole shadow set
  a_staging_copy :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_stage |=> stg_cfg == $past(shd_cfg));

  // Shadows are locked while a commit is pending
  a_shadow_locked :
  assert property (@(posedge clk) disable iff (checks_off)
      seq_pending |=> $stable(shd_cfg));

  // No bank write while bank writes are refused
  a_bank_locked :
  assert property (@(posedge clk) disable iff (checks_off)
      cd_locked |=> !cd_wr_en_q);

  // Isolation blocks every register change from the bus
  a_iso_no_write :
  assert property (@(posedge clk) disable iff (checks_off)
      core_iso && !seq_stage |=> $stable(shd_cfg));

endmodule

bind msl_regs msl_regs_sva #(
    .W_CFG(W_CFG)
) u_msl_regs_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .core_iso   (core_iso),
    .bus_req    (bus_req),
    .seq_stage  (seq_stage),
    .seq_pending(seq_pending),
    .cd_locked  (cd_locked),
    .cd_wr_en_q (cd_wr_en_q),
    .shd_cfg    (shd_cfg),
    .stg_cfg    (stg_cfg)
);
