// Performance monitor

module msl_monitor (
    clk,
    rst_n,
    reg_cnt_clear,
    reg_mon_interval,
    reg_mon_restart,
    ing_sat,
    dmp_drop,
    frm_slip_count,
    frm_pilot_err,
    frm_pilot_valid,
    cpr_evm_err_x,
    cpr_evm_err_y,
    cpr_evm_ref_x,
    cpr_evm_ref_y,
    cpr_evm_valid,
    frm_pevm_corr_x,
    frm_pevm_corr_y,
    frm_pevm_pow_x,
    frm_pevm_pow_y,
    frm_pevm_valid,
    seq_evt_lock_lost,
    seq_evt_locked,
    seq_evt_align,
    seq_evt_timeout,
    mon_rd_bus,
    mon_evt_slip,
    mon_evt_evm,
    mon_evt_drop,
    mon_evt_sat
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer MON_WORDS = 28;
  localparam integer W_INTERVAL = 24;
  localparam integer LANES = 4;
  localparam integer EVM_SUMS = 4;
  localparam integer W_SUM = 48;

  // Word positions in the readback bus
  localparam integer WORD_SAT = 0;
  localparam integer WORD_DROP = 4;
  localparam integer WORD_LOCK_LOSS = 5;
  localparam integer WORD_RELOCK = 6;
  localparam integer WORD_SLIP = 7;
  localparam integer WORD_ALIGN = 8;
  localparam integer WORD_TIMEOUT = 9;
  localparam integer WORD_PILOT_ERR = 10;
  localparam integer WORD_PILOT_CNT = 11;
  localparam integer WORD_EVM_COUNT = 12;
  localparam integer WORD_EVM = 13;
  localparam integer WORD_PEVM_NUM = 21;
  localparam integer WORD_PEVM_CORR = 22;
  localparam integer WORD_PEVM_POW = 25;
  localparam integer PEVM_SUMS = 4;
  localparam [31:0] PILOTS_PER_BLOCK = SUB_BLOCKS;

  input wire clk;
  input wire rst_n;
  input wire reg_cnt_clear;
  input wire [W_INTERVAL-1:0] reg_mon_interval;
  input wire reg_mon_restart;
  input wire [LANES-1:0] ing_sat;
  input wire dmp_drop;
  input wire [W_SLIP-1:0] frm_slip_count;
  input wire [W_PERR-1:0] frm_pilot_err;
  input wire frm_pilot_valid;
  input wire [W_EVM-1:0] cpr_evm_err_x;
  input wire [W_EVM-1:0] cpr_evm_err_y;
  input wire [W_EVM-1:0] cpr_evm_ref_x;
  input wire [W_EVM-1:0] cpr_evm_ref_y;
  input wire cpr_evm_valid;
  input wire [W_PEVM_CORR-1:0] frm_pevm_corr_x;
  input wire [W_PEVM_CORR-1:0] frm_pevm_corr_y;
  input wire [W_PEVM_POW-1:0] frm_pevm_pow_x;
  input wire [W_PEVM_POW-1:0] frm_pevm_pow_y;
  input wire frm_pevm_valid;
  input wire seq_evt_lock_lost;
  input wire seq_evt_locked;
  input wire seq_evt_align;
  input wire seq_evt_timeout;
  output wire [MON_WORDS*32-1:0] mon_rd_bus;
  output wire mon_evt_slip;
  output wire mon_evt_evm;
  output wire mon_evt_drop;
  output wire mon_evt_sat;

  reg [LANES-1:0] sat_s1;
  reg drop_s1;
  reg [W_SLIP-1:0] slip_count_s1;
  reg [W_PERR-1:0] pilot_err_s1;
  reg pilot_valid_s1;
  reg [EVM_SUMS*W_EVM-1:0] evm_s1;
  reg evm_valid_s1;
  reg [PEVM_SUMS*32-1:0] pevm_s1;
  reg pevm_valid_s1;
  reg [31:0] pevm_num_q;
  reg [31:0] pevm_num_result;
  reg [W_INTERVAL-1:0] interval_cnt_q;
  reg fresh_q;
  reg capture_q;
  reg locked_seen_q;

  // Register the inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_s1 <= {LANES{1'b0}};
      drop_s1 <= 1'b0;
      slip_count_s1 <= {W_SLIP{1'b0}};
      pilot_err_s1 <= {W_PERR{1'b0}};
      pilot_valid_s1 <= 1'b0;
      evm_s1 <= {EVM_SUMS * W_EVM{1'b0}};
      evm_valid_s1 <= 1'b0;
      pevm_s1 <= {PEVM_SUMS * 32{1'b0}};
      pevm_valid_s1 <= 1'b0;
    end else begin
      sat_s1 <= ing_sat;
      drop_s1 <= dmp_drop;
      slip_count_s1 <= frm_slip_count;
      pilot_err_s1 <= frm_pilot_err;
      pilot_valid_s1 <= frm_pilot_valid;
      evm_s1 <= {cpr_evm_ref_y, cpr_evm_ref_x, cpr_evm_err_y, cpr_evm_err_x};
      evm_valid_s1 <= cpr_evm_valid;
      pevm_s1 <= {
        {(32 - W_PEVM_POW) {1'b0}},
        frm_pevm_pow_y,
        {(32 - W_PEVM_POW) {1'b0}},
        frm_pevm_pow_x,
        {(32 - W_PEVM_CORR) {frm_pevm_corr_y[W_PEVM_CORR-1]}},
        frm_pevm_corr_y,
        {(32 - W_PEVM_CORR) {frm_pevm_corr_x[W_PEVM_CORR-1]}},
        frm_pevm_corr_x
      };
      pevm_valid_s1 <= frm_pevm_valid;
    end
  end

  // Event counters
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sat
      msl_mon_counter u_sat (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(reg_cnt_clear),
          .inc  (sat_s1[lane]),
          .count(mon_rd_bus[(WORD_SAT+lane)*32+:32])
      );
    end
  endgenerate

  msl_mon_counter u_drop (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (drop_s1),
      .count(mon_rd_bus[WORD_DROP*32+:32])
  );

  msl_mon_counter u_lock_loss (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (seq_evt_lock_lost),
      .count(mon_rd_bus[WORD_LOCK_LOSS*32+:32])
  );

  // Count entries into the locked step after the first since the last clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) locked_seen_q <= 1'b0;
    else if (reg_cnt_clear) locked_seen_q <= 1'b0;
    else if (seq_evt_locked) locked_seen_q <= 1'b1;
  end

  msl_mon_counter u_relock (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (seq_evt_locked & locked_seen_q),
      .count(mon_rd_bus[WORD_RELOCK*32+:32])
  );

  msl_mon_counter #(
      .W_INC(W_SLIP)
  ) u_slip (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (slip_count_s1),
      .count(mon_rd_bus[WORD_SLIP*32+:32])
  );

  msl_mon_counter u_align (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (seq_evt_align),
      .count(mon_rd_bus[WORD_ALIGN*32+:32])
  );

  msl_mon_counter u_timeout (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (seq_evt_timeout),
      .count(mon_rd_bus[WORD_TIMEOUT*32+:32])
  );

  msl_mon_counter #(
      .W_INC(W_PERR)
  ) u_pilot_err (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (pilot_valid_s1 ? pilot_err_s1 : {W_PERR{1'b0}}),
      .count(mon_rd_bus[WORD_PILOT_ERR*32+:32])
  );

  msl_mon_counter u_pilot_cnt (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (pilot_valid_s1),
      .count(mon_rd_bus[WORD_PILOT_CNT*32+:32])
  );

  // EVM interval control
  wire restart = reg_cnt_clear | reg_mon_restart;
  wire evm_run = (reg_mon_interval != {W_INTERVAL{1'b0}});
  wire evm_add = evm_valid_s1 & evm_run & ~restart;
  wire interval_last = evm_add & (interval_cnt_q + 1'b1 == reg_mon_interval);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_cnt_q <= {W_INTERVAL{1'b0}};
      fresh_q <= 1'b1;
      capture_q <= 1'b0;
    end else begin
      capture_q <= interval_last;
      fresh_q   <= restart;
      if (restart || interval_last) interval_cnt_q <= {W_INTERVAL{1'b0}};
      else if (evm_add) interval_cnt_q <= interval_cnt_q + 1'b1;
    end
  end

  wire capture = capture_q & ~restart;
  wire fresh = fresh_q | capture_q;

  msl_mon_counter u_evm_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_cnt_clear),
      .inc  (capture),
      .count(mon_rd_bus[WORD_EVM_COUNT*32+:32])
  );

  // EVM sums, low word then high word for each
  genvar sum;
  generate
    for (sum = 0; sum < EVM_SUMS; sum = sum + 1) begin : g_evm
      wire [W_SUM-1:0] result;

      msl_mon_accum u_accum (
          .clk    (clk),
          .rst_n  (rst_n),
          .fresh  (fresh),
          .add_en (evm_add),
          .value  (evm_s1[sum*W_EVM+:W_EVM]),
          .capture(capture),
          .result (result)
      );

      assign mon_rd_bus[(WORD_EVM+2*sum)*32+:32]   = result[31:0];
      assign mon_rd_bus[(WORD_EVM+2*sum+1)*32+:32] = {16'd0, result[W_SUM-1:32]};
    end
  endgenerate

  // Pilot sums over the same interval, X then Y for each
  wire pevm_add = evm_add & pevm_valid_s1;
  wire [PEVM_SUMS*48-1:0] pevm_result;

  generate
    for (sum = 0; sum < PEVM_SUMS; sum = sum + 1) begin : g_pevm
      msl_mon_accum #(
          .SIGNED((sum < 2) ? 1 : 0)
      ) u_accum (
          .clk    (clk),
          .rst_n  (rst_n),
          .fresh  (fresh),
          .add_en (pevm_add),
          .value  (pevm_s1[sum*32+:32]),
          .capture(capture),
          .result (pevm_result[sum*48+:48])
      );
    end
  endgenerate

  // Count the pilots of each polarization
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pevm_num_q <= 32'd0;
      pevm_num_result <= 32'd0;
    end else begin
      pevm_num_q <= (fresh ? 32'd0 : pevm_num_q) + (pevm_add ? PILOTS_PER_BLOCK : 32'd0);
      if (capture) pevm_num_result <= pevm_num_q;
    end
  end

  assign mon_rd_bus[WORD_PEVM_NUM*32+:32] = pevm_num_result;
  assign mon_rd_bus[WORD_PEVM_CORR*32+:32] = pevm_result[0*48+:32];
  assign mon_rd_bus[(WORD_PEVM_CORR+1)*32+:32] = pevm_result[1*48+:32];
  assign mon_rd_bus[(WORD_PEVM_CORR+2)*32+:32] = {pevm_result[1*48+32+:16], pevm_result[0*48+32+:16]};
  assign mon_rd_bus[WORD_PEVM_POW*32+:32] = pevm_result[2*48+:32];
  assign mon_rd_bus[(WORD_PEVM_POW+1)*32+:32] = pevm_result[3*48+:32];
  assign mon_rd_bus[(WORD_PEVM_POW+2)*32+:32] = {pevm_result[3*48+32+:16], pevm_result[2*48+32+:16]};

  assign mon_evt_slip = |slip_count_s1;
  assign mon_evt_evm  = capture;
  assign mon_evt_drop = drop_s1;
  assign mon_evt_sat  = |sat_s1;

endmodule
