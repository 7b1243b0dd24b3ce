// Adaptive butterfly equalizer

module msl_equalizer (
    clk,
    rst_n,
    cdc_x,
    cdc_y,
    cdc_tag,
    reg_stg_cfg,
    seq_eq_mode,
    seq_eq_init,
    seq_eq_swap,
    cpr_err_x,
    cpr_err_y,
    cpr_err_valid,
    reg_eq_snap,
    reg_eq_tap_addr,
    eq_tap_rdata,
    eq_x,
    eq_y,
    eq_tag
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer T = EQ_TAPS;
  localparam integer C = (EQ_TAPS - 1) / 2;
  localparam integer W_PROD = 2 * W_TAP;
  localparam integer W_CSMP = 2 * W_SMP;
  localparam integer W_CERR = 2 * W_ERR;
  localparam integer PREV = T - 2;
  localparam integer W_EXT = (S + PREV) * W_CSMP;
  localparam integer W_WIN = T * W_CSMP;
  localparam integer HIST = 2 * G + T - 2;
  localparam integer W_HIST = HIST * W_CSMP;
  localparam integer W_TAP_BUS = 4 * T * 2 * W_TAP;
  localparam integer W_DELTA_BUS = 4 * T * 2 * 32;

  // Update loop timing
  localparam integer ERR_AT = L_EQ + L_FRQ + L_CPR_ERR;
  localparam integer RAD_LAT = 6;
  localparam integer RAD_LAG = ERR_AT - 1 - L_EQ - RAD_LAT;
  localparam integer HIST_DEPTH = 1 << $clog2(ERR_AT + 1);
  localparam integer W_HIST_ADDR = $clog2(HIST_DEPTH);
  localparam integer RAD_DEPTH = 1 << $clog2(RAD_LAG + 1);
  localparam integer W_RAD_ADDR = $clog2(RAD_DEPTH);
  localparam integer RAD_STAGE = L_EQ + 1;
  localparam integer UPD_STAGES = 8;
  localparam integer MU_STAGE = 7;

  // Tap gain at a format change, ratio of the grid rms values, 1.0 is 2^14
  localparam [W_TAP-1:0] GAIN_ONE = 16'd16384;
  localparam [W_TAP-1:0] GAIN_QPSK_QAM16 = 16'd18318;
  localparam [W_TAP-1:0] GAIN_QPSK_QAM32 = 16'd19429;
  localparam [W_TAP-1:0] GAIN_QPSK_QAM64 = 16'd23463;
  localparam [W_TAP-1:0] GAIN_QAM16_QPSK = 16'd14654;
  localparam [W_TAP-1:0] GAIN_QAM16_QAM32 = 16'd17378;
  localparam [W_TAP-1:0] GAIN_QAM16_QAM64 = 16'd20986;
  localparam [W_TAP-1:0] GAIN_QAM32_QPSK = 16'd13816;
  localparam [W_TAP-1:0] GAIN_QAM32_QAM16 = 16'd15447;
  localparam [W_TAP-1:0] GAIN_QAM32_QAM64 = 16'd19786;
  localparam [W_TAP-1:0] GAIN_QAM64_QPSK = 16'd11441;
  localparam [W_TAP-1:0] GAIN_QAM64_QAM16 = 16'd12791;
  localparam [W_TAP-1:0] GAIN_QAM64_QAM32 = 16'd13567;

  // Largest and smallest tap that a gain scales without saturating, as {max, min}
  function [2*W_TAP-1:0] tap_limits;
    input [W_TAP-1:0] gain;
    integer divisor;
    integer high;
    integer low;
    begin
      divisor = {16'd0, gain};
      high = ((1 << 29) - 1) / divisor;
      low = -((1 << 29) / divisor);
      if (high > 32767) high = 32767;
      if (low < -32768) low = -32768;
      tap_limits = {high[W_TAP-1:0], low[W_TAP-1:0]};
    end
  endfunction

  localparam [2*W_TAP-1:0] LIMITS_ONE = tap_limits(GAIN_ONE);
  localparam [2*W_TAP-1:0] LIMITS_QPSK_QAM16 = tap_limits(GAIN_QPSK_QAM16);
  localparam [2*W_TAP-1:0] LIMITS_QPSK_QAM32 = tap_limits(GAIN_QPSK_QAM32);
  localparam [2*W_TAP-1:0] LIMITS_QPSK_QAM64 = tap_limits(GAIN_QPSK_QAM64);
  localparam [2*W_TAP-1:0] LIMITS_QAM16_QPSK = tap_limits(GAIN_QAM16_QPSK);
  localparam [2*W_TAP-1:0] LIMITS_QAM16_QAM32 = tap_limits(GAIN_QAM16_QAM32);
  localparam [2*W_TAP-1:0] LIMITS_QAM16_QAM64 = tap_limits(GAIN_QAM16_QAM64);
  localparam [2*W_TAP-1:0] LIMITS_QAM32_QPSK = tap_limits(GAIN_QAM32_QPSK);
  localparam [2*W_TAP-1:0] LIMITS_QAM32_QAM16 = tap_limits(GAIN_QAM32_QAM16);
  localparam [2*W_TAP-1:0] LIMITS_QAM32_QAM64 = tap_limits(GAIN_QAM32_QAM64);
  localparam [2*W_TAP-1:0] LIMITS_QAM64_QPSK = tap_limits(GAIN_QAM64_QPSK);
  localparam [2*W_TAP-1:0] LIMITS_QAM64_QAM16 = tap_limits(GAIN_QAM64_QAM16);
  localparam [2*W_TAP-1:0] LIMITS_QAM64_QAM32 = tap_limits(GAIN_QAM64_QAM32);

  // Per-block control word
  localparam integer CTL_UPD = 0;
  localparam integer CTL_MODE_LSB = 1;
  localparam integer CTL_FMT_LSB = 3;
  localparam integer CTL_MU_LSB = 5;
  localparam integer W_CTL = 9;

  input wire clk;
  input wire rst_n;
  input wire [W_SMP_BUS-1:0] cdc_x;
  input wire [W_SMP_BUS-1:0] cdc_y;
  input wire [W_TAG-1:0] cdc_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // only the format and step size fields are used here
  input wire [W_CFG-1:0] reg_stg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] seq_eq_mode;
  input wire seq_eq_init;
  input wire seq_eq_swap;
  input wire [W_ERR_BUS-1:0] cpr_err_x;
  input wire [W_ERR_BUS-1:0] cpr_err_y;
  input wire cpr_err_valid;
  input wire reg_eq_snap;
  input wire [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  output wire [31:0] eq_tap_rdata;
  output wire [W_SYM_BUS-1:0] eq_x;
  output wire [W_SYM_BUS-1:0] eq_y;
  output wire [W_TAG-1:0] eq_tag;

  reg [1:0] eq_fmt;
  reg [3:0] eq_mu_cma;
  reg [3:0] eq_mu_rde;
  reg [3:0] eq_mu_dd;
  wire eq_commit;
  wire eq_rescale;
  reg [W_TAP-1:0] eq_gain;
  reg [2*W_TAP-1:0] eq_gain_limits;
  wire [1:0] eq_blk_fmt;
  wire [3:0] eq_blk_mu_cma;
  wire [3:0] eq_blk_mu_rde;
  wire [3:0] eq_blk_mu_dd;
  reg [3:0] eq_blk_mu;
  wire eq_blk_upd;
  wire eq_cancel;
  reg [W_CTL-1:0] eq_ctl_pipe[0:ERR_AT-1];
  reg [W_TAG-1:0] eq_tag_pipe[0:L_EQ-1];
  reg [L_EQ-2:0] eq_fill;
  reg [PREV*W_CSMP-1:0] eq_prev_x;
  reg [PREV*W_CSMP-1:0] eq_prev_y;
  wire [W_EXT-1:0] eq_ext_x;
  wire [W_EXT-1:0] eq_ext_y;
  wire [W_TAP_BUS-1:0] eq_taps;
  reg [W_HIST_ADDR-1:0] eq_wr_ptr;
  wire [W_HIST_ADDR-1:0] eq_hist_rd_addr;
  wire [W_RAD_ADDR-1:0] eq_rad_wr_addr;
  wire [W_RAD_ADDR-1:0] eq_rad_rd_addr;
  wire [2*W_HIST-1:0] eq_hist_rd_data;
  wire [W_ERR_BUS-1:0] eq_rad_err_x;
  wire [W_ERR_BUS-1:0] eq_rad_err_y;
  wire [2*W_ERR_BUS-1:0] eq_rad_rd_data;
  wire [1:0] eq_rad_fmt;
  wire eq_rad_rde;
  wire eq_rad_pin;
  wire signed [W_TAP-1:0] eq_ctr[0:7];
  // The two low bits of each product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_PROD-1:0] eq_det_prod[0:7];
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [W_TAP-1:0] eq_ctr_t1[0:7];
  reg signed [W_PROD-3:0] eq_det_prod_t2[0:7];
  reg signed [W_PROD-2:0] eq_det_part_t3[0:3];
  wire signed [W_PROD-1:0] eq_det_re;
  wire signed [W_PROD-1:0] eq_det_im;
  reg [RAD_STAGE:3] eq_turn_pipe;
  wire [2*W_ERR_BUS-1:0] eq_cpr_err;
  wire [2*W_ERR_BUS-1:0] eq_dd_err;
  wire [W_CTL-1:0] eq_ctl_err;
  reg [2*W_ERR_BUS-1:0] eq_err_u1;
  reg [UPD_STAGES:1] eq_upd_valid;
  reg [3:0] eq_mu_pipe[1:MU_STAGE];
  wire [W_DELTA_BUS-1:0] eq_delta;

  // Active settings
  assign eq_commit = cdc_tag[TAG_COMMIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_fmt    <= 2'd0;
      eq_mu_cma <= CFG_EQ_MU_CMA_RESET;
      eq_mu_rde <= CFG_EQ_MU_RDE_RESET;
      eq_mu_dd  <= CFG_EQ_MU_DD_RESET;
    end else if (eq_commit) begin
      eq_fmt    <= reg_stg_cfg[CFG_FMT_LSB+:2];
      eq_mu_cma <= reg_stg_cfg[CFG_EQ_MU_CMA_LSB+:4];
      eq_mu_rde <= reg_stg_cfg[CFG_EQ_MU_RDE_LSB+:4];
      eq_mu_dd  <= reg_stg_cfg[CFG_EQ_MU_DD_LSB+:4];
    end
  end

  // Look up the tap gain of a format change
  // Rescale after the block before the commit block, so that the commit block is already filtered
  // with the gain of its own format. The active format is still the old one in that cycle.
  assign eq_rescale = cdc_tag[TAG_PRE] && (reg_stg_cfg[CFG_FMT_LSB+:2] != eq_fmt);

  always @(*) begin
    case ({
      eq_fmt, reg_stg_cfg[CFG_FMT_LSB+:2]
    })
      {FMT_QPSK, FMT_QAM16} : {eq_gain, eq_gain_limits} = {GAIN_QPSK_QAM16, LIMITS_QPSK_QAM16};
      {FMT_QPSK, FMT_QAM32} : {eq_gain, eq_gain_limits} = {GAIN_QPSK_QAM32, LIMITS_QPSK_QAM32};
      {FMT_QPSK, FMT_QAM64} : {eq_gain, eq_gain_limits} = {GAIN_QPSK_QAM64, LIMITS_QPSK_QAM64};
      {FMT_QAM16, FMT_QPSK} : {eq_gain, eq_gain_limits} = {GAIN_QAM16_QPSK, LIMITS_QAM16_QPSK};
      {FMT_QAM16, FMT_QAM32} : {eq_gain, eq_gain_limits} = {GAIN_QAM16_QAM32, LIMITS_QAM16_QAM32};
      {FMT_QAM16, FMT_QAM64} : {eq_gain, eq_gain_limits} = {GAIN_QAM16_QAM64, LIMITS_QAM16_QAM64};
      {FMT_QAM32, FMT_QPSK} : {eq_gain, eq_gain_limits} = {GAIN_QAM32_QPSK, LIMITS_QAM32_QPSK};
      {FMT_QAM32, FMT_QAM16} : {eq_gain, eq_gain_limits} = {GAIN_QAM32_QAM16, LIMITS_QAM32_QAM16};
      {FMT_QAM32, FMT_QAM64} : {eq_gain, eq_gain_limits} = {GAIN_QAM32_QAM64, LIMITS_QAM32_QAM64};
      {FMT_QAM64, FMT_QPSK} : {eq_gain, eq_gain_limits} = {GAIN_QAM64_QPSK, LIMITS_QAM64_QPSK};
      {FMT_QAM64, FMT_QAM16} : {eq_gain, eq_gain_limits} = {GAIN_QAM64_QAM16, LIMITS_QAM64_QAM16};
      {FMT_QAM64, FMT_QAM32} : {eq_gain, eq_gain_limits} = {GAIN_QAM64_QAM32, LIMITS_QAM64_QAM32};
      default: {eq_gain, eq_gain_limits} = {GAIN_ONE, LIMITS_ONE};
    endcase
  end

  // Capture the block controls
  assign eq_blk_fmt    = eq_commit ? reg_stg_cfg[CFG_FMT_LSB+:2] : eq_fmt;
  assign eq_blk_mu_cma = eq_commit ? reg_stg_cfg[CFG_EQ_MU_CMA_LSB+:4] : eq_mu_cma;
  assign eq_blk_mu_rde = eq_commit ? reg_stg_cfg[CFG_EQ_MU_RDE_LSB+:4] : eq_mu_rde;
  assign eq_blk_mu_dd  = eq_commit ? reg_stg_cfg[CFG_EQ_MU_DD_LSB+:4] : eq_mu_dd;

  always @(*) begin
    case (seq_eq_mode)
      EQ_MODE_CMA: eq_blk_mu = eq_blk_mu_cma;
      EQ_MODE_RDE: eq_blk_mu = eq_blk_mu_rde;
      default: eq_blk_mu = eq_blk_mu_dd;
    endcase
  end

  // Start, swap and a format change drop every update in flight, because those gradients belong
  // to the old rows or the old gain.
  assign eq_cancel  = seq_eq_init || seq_eq_swap || eq_rescale;
  assign eq_blk_upd = cdc_tag[TAG_VALID] && (seq_eq_mode != EQ_MODE_HOLD) && !eq_cancel;

  // Carry the controls with the block
  always @(posedge clk or negedge rst_n) begin : p_ctl_pipe
    integer stage;
    if (!rst_n) begin
      for (stage = 0; stage < ERR_AT; stage = stage + 1) begin
        eq_ctl_pipe[stage] <= {W_CTL{1'b0}};
      end
    end else begin
      eq_ctl_pipe[0] <= {eq_blk_mu, eq_blk_fmt, seq_eq_mode, eq_blk_upd};
      for (stage = 1; stage < ERR_AT; stage = stage + 1) begin
        eq_ctl_pipe[stage] <= eq_ctl_pipe[stage-1];
        if (eq_cancel) eq_ctl_pipe[stage][CTL_UPD] <= 1'b0;
      end
    end
  end

  // Delay the tag
  always @(posedge clk or negedge rst_n) begin : p_tag_pipe
    integer stage;
    if (!rst_n) begin
      for (stage = 0; stage < L_EQ; stage = stage + 1) begin
        eq_tag_pipe[stage] <= {W_TAG{1'b0}};
      end
      eq_fill <= {(L_EQ - 1) {1'b0}};
    end else begin
      eq_tag_pipe[0] <= cdc_tag;
      for (stage = 1; stage < L_EQ; stage = stage + 1) begin
        eq_tag_pipe[stage] <= eq_tag_pipe[stage-1];
      end
      eq_fill <= {eq_fill[L_EQ-3:0], 1'b1};
    end
  end

  assign eq_tag = eq_tag_pipe[L_EQ-1];

  // Keep the tail of the previous block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_prev_x <= {(PREV * W_CSMP) {1'b0}};
      eq_prev_y <= {(PREV * W_CSMP) {1'b0}};
    end else begin
      eq_prev_x <= cdc_x[W_SMP_BUS-1-:PREV*W_CSMP];
      eq_prev_y <= cdc_y[W_SMP_BUS-1-:PREV*W_CSMP];
    end
  end

  assign eq_ext_x = {cdc_x, eq_prev_x};
  assign eq_ext_y = {cdc_y, eq_prev_y};

  // Output lanes
  genvar lane;

  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      msl_eq_lane u_lane (
          .clk   (clk),
          .rst_n (rst_n),
          .out_en(eq_fill[L_EQ-2]),
          .taps  (eq_taps),
          .win_x (eq_ext_x[(2*lane)*W_CSMP+:W_WIN]),
          .win_y (eq_ext_y[(2*lane)*W_CSMP+:W_WIN]),
          .lane_x(eq_x[lane*2*W_SYM+:2*W_SYM]),
          .lane_y(eq_y[lane*2*W_SYM+:2*W_SYM])
      );
    end
  endgenerate

  // Pick the centre taps, real and imaginary parts of xx, xy, yx, yy
  genvar part;

  generate
    for (part = 0; part < 8; part = part + 1) begin : g_ctr
      assign eq_ctr[part] = $signed(eq_taps[(2*((part/2)*T+C)+(part%2))*W_TAP+:W_TAP]);
    end
  endgenerate

  // Copy the centre taps, because a 16x16 product needs nearly the whole cycle and the taps reach
  // it through the buffer tree that carries them to every lane. The turn pipe is a stage shorter.
  always @(posedge clk) begin : p_ctr
    integer term;
    for (term = 0; term < 8; term = term + 1) begin
      eq_ctr_t1[term] <= eq_ctr[term];
    end
  end

  // Multiply for the determinant xx yy - xy yx of the centre taps
  assign eq_det_prod[0] = eq_ctr_t1[0] * eq_ctr_t1[6];
  assign eq_det_prod[1] = eq_ctr_t1[1] * eq_ctr_t1[7];
  assign eq_det_prod[2] = eq_ctr_t1[2] * eq_ctr_t1[4];
  assign eq_det_prod[3] = eq_ctr_t1[3] * eq_ctr_t1[5];
  assign eq_det_prod[4] = eq_ctr_t1[0] * eq_ctr_t1[7];
  assign eq_det_prod[5] = eq_ctr_t1[1] * eq_ctr_t1[6];
  assign eq_det_prod[6] = eq_ctr_t1[2] * eq_ctr_t1[5];
  assign eq_det_prod[7] = eq_ctr_t1[3] * eq_ctr_t1[4];

  // Drop two bits of each product so that the adds below stay within 32 bits
  always @(posedge clk) begin : p_det_prod
    integer term;
    for (term = 0; term < 8; term = term + 1) begin
      eq_det_prod_t2[term] <= eq_det_prod[term][W_PROD-1:2];
    end
  end

  // Add the product pairs
  always @(posedge clk) begin
    eq_det_part_t3[0] <= eq_det_prod_t2[0] - eq_det_prod_t2[1];
    eq_det_part_t3[1] <= eq_det_prod_t2[2] - eq_det_prod_t2[3];
    eq_det_part_t3[2] <= eq_det_prod_t2[4] + eq_det_prod_t2[5];
    eq_det_part_t3[3] <= eq_det_prod_t2[6] + eq_det_prod_t2[7];
  end

  assign eq_det_re = eq_det_part_t3[0] - eq_det_part_t3[1];
  assign eq_det_im = eq_det_part_t3[2] - eq_det_part_t3[3];

  // Carry the pin turn of the block to the radius error stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_turn_pipe <= {(RAD_STAGE - 2) {1'b0}};
    end else begin
      eq_turn_pipe <= {eq_turn_pipe[RAD_STAGE-1:3], eq_det_re[W_PROD-1] == eq_det_im[W_PROD-1]};
    end
  end

  // Radius error of the gradient group, or the pin error in DD mode
  assign eq_rad_fmt = eq_ctl_pipe[RAD_STAGE][CTL_FMT_LSB+:2];
  assign eq_rad_rde = eq_ctl_pipe[RAD_STAGE][CTL_MODE_LSB+:2] == EQ_MODE_RDE;
  assign eq_rad_pin = eq_ctl_pipe[RAD_STAGE][CTL_MODE_LSB+:2] == EQ_MODE_DD;

  generate
    for (lane = 0; lane < G; lane = lane + 1) begin : g_rad
      msl_eq_radius_error u_rad_x (
          .clk (clk),
          .fmt (eq_rad_fmt),
          .rde (eq_rad_rde),
          .pin (eq_rad_pin),
          .turn(eq_turn_pipe[RAD_STAGE]),
          .sym (eq_x[lane*2*W_SYM+:2*W_SYM]),
          .err (eq_rad_err_x[lane*W_CERR+:W_CERR])
      );

      msl_eq_radius_error u_rad_y (
          .clk (clk),
          .fmt (eq_rad_fmt),
          .rde (eq_rad_rde),
          .pin (eq_rad_pin),
          .turn(eq_turn_pipe[RAD_STAGE]),
          .sym (eq_y[lane*2*W_SYM+:2*W_SYM]),
          .err (eq_rad_err_y[lane*W_CERR+:W_CERR])
      );
    end
  endgenerate

  // Delay lines for samples and radius errors
  // The radius error waits for the DD error timing, so a mode change never lands two updates
  // in one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) eq_wr_ptr <= {W_HIST_ADDR{1'b0}};
    else eq_wr_ptr <= eq_wr_ptr + 1'b1;
  end

  assign eq_hist_rd_addr = eq_wr_ptr - ERR_AT[W_HIST_ADDR-1:0];
  assign eq_rad_wr_addr  = eq_wr_ptr[W_RAD_ADDR-1:0];
  assign eq_rad_rd_addr  = eq_wr_ptr[W_RAD_ADDR-1:0] - RAD_LAG[W_RAD_ADDR-1:0];

  msl_ram_1r1w #(
      .WIDTH(2 * W_HIST),
      .DEPTH(HIST_DEPTH)
  ) u_hist_ram (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(eq_wr_ptr),
      .wr_data({eq_ext_y[W_HIST-1:0], eq_ext_x[W_HIST-1:0]}),
      .rd_en  (1'b1),
      .rd_addr(eq_hist_rd_addr),
      .rd_data(eq_hist_rd_data)
  );

  msl_ram_1r1w #(
      .WIDTH(2 * W_ERR_BUS),
      .DEPTH(RAD_DEPTH)
  ) u_rad_ram (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(eq_rad_wr_addr),
      .wr_data({eq_rad_err_y, eq_rad_err_x}),
      .rd_en  (1'b1),
      .rd_addr(eq_rad_rd_addr),
      .rd_data(eq_rad_rd_data)
  );

  // Add the pin error to the DD error and saturate
  assign eq_cpr_err = {cpr_err_y, cpr_err_x};

  generate
    for (part = 0; part < 4 * G; part = part + 1) begin : g_dd_err
      wire signed [W_ERR-1:0] cpr_part;
      wire signed [W_ERR-1:0] pin_part;
      wire signed [  W_ERR:0] sum;

      assign cpr_part = eq_cpr_err[part*W_ERR+:W_ERR];
      assign pin_part = eq_rad_rd_data[part*W_ERR+:W_ERR];
      assign sum = cpr_part + pin_part;
      assign eq_dd_err[part*W_ERR+:W_ERR] = (sum[W_ERR] != sum[W_ERR-1]) ?
          {sum[W_ERR], {(W_ERR - 1) {~sum[W_ERR]}}} : sum[W_ERR-1:0];
    end
  endgenerate

  // Select the error for the update
  assign eq_ctl_err = eq_ctl_pipe[ERR_AT-1];

  always @(posedge clk) begin
    if (!eq_ctl_err[CTL_UPD]) eq_err_u1 <= {(2 * W_ERR_BUS) {1'b0}};
    else if (eq_ctl_err[CTL_MODE_LSB+:2] != EQ_MODE_DD) eq_err_u1 <= eq_rad_rd_data;
    else if (cpr_err_valid) eq_err_u1 <= eq_dd_err;
    else eq_err_u1 <= {(2 * W_ERR_BUS) {1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin : p_upd_pipe
    integer stage;
    if (!rst_n) begin
      eq_upd_valid <= {UPD_STAGES{1'b0}};
      for (stage = 1; stage <= MU_STAGE; stage = stage + 1) begin
        eq_mu_pipe[stage] <= 4'd0;
      end
    end else begin
      eq_upd_valid <= {eq_upd_valid[UPD_STAGES-1:1], eq_ctl_err[CTL_UPD]} &
          {UPD_STAGES{!eq_cancel}};
      eq_mu_pipe[1] <= eq_ctl_err[CTL_MU_LSB+:4];
      for (stage = 2; stage <= MU_STAGE; stage = stage + 1) begin
        eq_mu_pipe[stage] <= eq_mu_pipe[stage-1];
      end
    end
  end

  // Tap gradients
  genvar fir;
  genvar tap;
  genvar sym;

  generate
    for (fir = 0; fir < 4; fir = fir + 1) begin : g_fir
      for (tap = 0; tap < T; tap = tap + 1) begin : g_tap
        wire [ G*W_CSMP-1:0] smp;
        wire [W_ERR_BUS-1:0] err;

        assign err = (fir < 2) ? eq_err_u1[W_ERR_BUS-1:0] : eq_err_u1[2*W_ERR_BUS-1:W_ERR_BUS];

        for (sym = 0; sym < G; sym = sym + 1) begin : g_sym
          localparam integer HIST_IDX = 2 * sym + T - 1 - tap;
          localparam integer POL = fir & 1;

          assign smp[sym*W_CSMP+:W_CSMP] = eq_hist_rd_data[POL*W_HIST+HIST_IDX*W_CSMP+:W_CSMP];
        end

        msl_eq_grad u_grad (
            .clk  (clk),
            .err  (err),
            .smp  (smp),
            .mu   (eq_mu_pipe[MU_STAGE]),
            .delta(eq_delta[(fir*T+tap)*2*32+:2*32])
        );
      end
    end
  endgenerate

  // Tap accumulators
  msl_eq_tap_bank u_tap_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (seq_eq_init),
      .swap       (seq_eq_swap),
      .rescale    (eq_rescale),
      .gain       (eq_gain),
      .gain_limits(eq_gain_limits),
      .upd_en     (eq_upd_valid[UPD_STAGES]),
      .delta      (eq_delta),
      .snap       (reg_eq_snap),
      .read_en    (eq_fill[L_EQ-2]),
      .tap_addr   (reg_eq_tap_addr),
      .taps       (eq_taps),
      .tap_rdata  (eq_tap_rdata)
  );

endmodule
