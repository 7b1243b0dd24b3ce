// Dispersion compensation checker

module msl_cdc_sva (
    clk,
    rst_n,
    tim_tag,
    cfg_bank,
    cdc_tag,
    cdc_ted_valid,
    cdc_bank_active,
    bank_sel_s1,
    sel_line
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  parameter int LATENCY = 59;
  parameter int TED_LAT = 41;
  parameter int SEL_DELAY = 26;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [W_TAG-1:0] tim_tag;
  input logic cfg_bank;
  input logic [W_TAG-1:0] cdc_tag;
  input logic cdc_ted_valid;
  input logic cdc_bank_active;
  input logic bank_sel_s1;
  input logic [SEL_DELAY-1:0] sel_line;

  localparam int BANK_LAT = SEL_DELAY + 2;

  int unsigned since_reset;

  // Count cycles since reset so delayed samples come from this reset epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // Pipeline depth matches the published latency
  initial begin
    a_latency :
    assert (LATENCY == L_CDC)
    else $error("msl_cdc pipeline depth %0d differs from L_CDC %0d", LATENCY, L_CDC);
  end

  // Tags leave unchanged after L_CDC cycles
  a_tag_delay :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= LATENCY |-> cdc_tag == $past(tim_tag, LATENCY));

  // Detector valid follows the tag of its block
  a_ted_valid :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= TED_LAT |-> cdc_ted_valid == $past(tim_tag[TAG_VALID], TED_LAT));

  // The bank changes only for a block that carried TAG_PRE
  a_bank_change :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= BANK_LAT && cdc_bank_active != $past(cdc_bank_active)
      |-> $past(tim_tag[TAG_PRE], BANK_LAT));

  // A TAG_PRE block uses the staged select
  a_bank_value :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= BANK_LAT && $past(tim_tag[TAG_PRE], BANK_LAT)
      |-> cdc_bank_active == $past(cfg_bank, BANK_LAT));

  // The broadcast select and the reported bank stay in step
  a_bank_broadcast :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= 1 |-> cdc_bank_active == $past(sel_line[SEL_DELAY-1]));

  // Control outputs are never unknown
  a_known :
  assert property (@(posedge clk) disable iff (checks_off)
    !$isunknown({cdc_tag, cdc_ted_valid, cdc_bank_active, bank_sel_s1}));

  // Swaps are seen
  c_swap :
  cover property (@(posedge clk) disable iff (checks_off)
    since_reset >= BANK_LAT && cdc_bank_active != $past(cdc_bank_active));

endmodule

bind msl_cdc msl_cdc_sva #(
    .LATENCY  (LATENCY),
    .TED_LAT  (TED_LAT),
    .SEL_DELAY(SEL_DELAY)
) u_msl_cdc_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tim_tag        (tim_tag),
    .cfg_bank       (reg_stg_cfg[CFG_CD_BANK_LSB]),
    .cdc_tag        (cdc_tag),
    .cdc_ted_valid  (cdc_ted_valid),
    .cdc_bank_active(cdc_bank_active),
    .bank_sel_s1    (bank_sel_s1),
    .sel_line       (sel_line)
);
