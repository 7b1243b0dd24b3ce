// Register file cover points

module msl_regs_cov #(
    parameter int W_WORD = 10,
    parameter int W_STEP = 4,
    parameter int IRQ_BITS = 12,
    parameter logic [W_WORD-1:0] A_EQ_TAP_DATA = 10'h01E
) (
    input logic clk,
    input logic rst_n,
    input logic write,
    input logic in_cfg,
    input logic cd_data_write,
    input logic seq_pending,
    input logic bus_req,
    input logic bus_req_write,
    input logic core_iso,
    input logic [W_WORD-1:0] word_addr,
    input logic [W_STEP-1:0] seq_state,
    input logic [IRQ_BITS-1:0] irq_clear,
    input logic [IRQ_BITS-1:0] irq_set
);

  // Sample only after a reset, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire sample_on = rst_n && seen_reset;

  // Name the meeting requests
  wire shadow_write_pending = write && in_cfg && seq_pending;
  wire cd_write_pending = cd_data_write && seq_pending;
  wire tap_read_adapting = bus_req && !bus_req_write && !core_iso && word_addr == A_EQ_TAP_DATA &&
      seq_state >= 4'd3;
  wire irq_clear_with_set = |(irq_clear & irq_set);

  covergroup cg_regs_meet;
    cp_shadow_write_pending : coverpoint shadow_write_pending {bins hit = {1'b1};}
    cp_cd_write_pending : coverpoint cd_write_pending {bins hit = {1'b1};}
    cp_tap_read_adapting : coverpoint tap_read_adapting {bins hit = {1'b1};}
    cp_irq_clear_with_set : coverpoint irq_clear_with_set {bins hit = {1'b1};}
  endgroup

  cg_regs_meet meet_cov = new;

  always @(posedge clk) if (sample_on) meet_cov.sample();

endmodule

module msl_regs_apb_cov (
    input logic clk,
    input logic bus_rst_n,
    input logic bus_iso,
    input logic core_iso,
    input logic psel,
    input logic serve
);

  // Sample only after a bus reset, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge bus_rst_n) if (!bus_rst_n) seen_reset <= 1'b1;

  wire transfer_core_reset = seen_reset && bus_rst_n && serve && core_iso;
  wire transfer_bus_reset = seen_reset && psel && bus_iso;

  covergroup cg_apb_meet;
    cp_transfer_core_reset : coverpoint transfer_core_reset {bins hit = {1'b1};}
    cp_transfer_bus_reset : coverpoint transfer_bus_reset {bins hit = {1'b1};}
  endgroup

  cg_apb_meet meet_cov = new;

  always @(posedge clk) meet_cov.sample();

endmodule

module msl_mon_counter_cov #(
    parameter int W_INC = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [W_INC-1:0] inc
);

  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;

  wire clear_with_event = seen_reset && rst_n && clear && inc != '0;

  covergroup cg_counter_meet;
    cp_clear_with_event : coverpoint clear_with_event {bins hit = {1'b1};}
  endgroup

  cg_counter_meet meet_cov = new;

  always @(posedge clk) meet_cov.sample();

endmodule

bind msl_regs msl_regs_cov #(
    .W_WORD       (W_WORD),
    .W_STEP       (W_STEP),
    .IRQ_BITS     (IRQ_BITS),
    .A_EQ_TAP_DATA(A_EQ_TAP_DATA)
) u_msl_regs_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .write        (write),
    .in_cfg       (in_cfg),
    .cd_data_write(cd_data_write),
    .seq_pending  (seq_pending),
    .bus_req      (bus_req),
    .bus_req_write(bus_req_write),
    .core_iso     (core_iso),
    .word_addr    (word_addr),
    .seq_state    (seq_state),
    .irq_clear    (irq_clear),
    .irq_set      (irq_set)
);

bind msl_regs_apb msl_regs_apb_cov u_msl_regs_apb_cov (
    .clk      (clk),
    .bus_rst_n(bus_rst_n),
    .bus_iso  (bus_iso),
    .core_iso (core_iso),
    .psel     (psel),
    .serve    (serve)
);

bind msl_mon_counter msl_mon_counter_cov #(
    .W_INC(W_INC)
) u_msl_mon_counter_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .inc  (inc)
);
