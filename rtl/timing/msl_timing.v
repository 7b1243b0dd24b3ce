// Timing recovery: NCO and Farrow interpolator

module msl_timing (
    clk,
    rst_n,
    ing_x,
    ing_y,
    ing_valid,
    reg_stg_cfg,
    seq_tim_apply,
    seq_tag,
    seq_tim_loop_en,
    seq_delay_adj,
    seq_delay_adj_en,
    reg_tim_delay,
    reg_tim_phase,
    reg_tim_load,
    cdc_ted,
    cdc_ted_valid,
    tim_x,
    tim_y,
    tim_tag,
    tim_freq_corr,
    tim_range_err,
    tim_status
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer LANES = 4;
  localparam integer W_LANE_BUS = S * W_SMP;
  localparam integer W_FINE = 8;
  localparam integer W_TFRAC = W_TPH + W_FINE;
  localparam integer W_T = W_TDLY + W_TFRAC;
  localparam integer W_TS = W_TDLY + W_TPH;
  localparam integer W_SHIFT_SEL = 9;
  localparam integer W_WEIGHT = 15;
  localparam integer W_STATUS_D = 10;
  localparam integer SHIFT_TOP = S + 31;
  localparam integer WEIGHT_DELAY = 3;

  input wire clk;
  input wire rst_n;
  input wire [W_SMP_BUS-1:0] ing_x;
  input wire [W_SMP_BUS-1:0] ing_y;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ing_valid;  // block validity travels in the tag
  input wire [W_CFG-1:0] reg_stg_cfg;  // only the loop gain fields are used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_tim_apply;
  input wire [W_TAG-1:0] seq_tag;
  input wire seq_tim_loop_en;
  input wire [W_TDLY-1:0] seq_delay_adj;
  input wire seq_delay_adj_en;
  input wire [W_TDLY-1:0] reg_tim_delay;
  input wire [W_TPH-1:0] reg_tim_phase;
  input wire reg_tim_load;
  input wire [W_TED-1:0] cdc_ted;
  input wire cdc_ted_valid;
  output wire [W_SMP_BUS-1:0] tim_x;
  output wire [W_SMP_BUS-1:0] tim_y;
  output reg [W_TAG-1:0] tim_tag;
  output wire [W_FCORR-1:0] tim_freq_corr;
  output wire tim_range_err;
  output wire [W_STATUS-1:0] tim_status;

  integer stage;
  genvar lane;
  genvar n;

  // Load the active loop gains
  reg [W_GAIN-1:0] tim_kp;
  reg [W_GAIN-1:0] tim_ki;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_kp <= CFG_TIM_KP_RESET;
      tim_ki <= CFG_TIM_KI_RESET;
    end else if (seq_tim_apply) begin
      tim_kp <= reg_stg_cfg[CFG_TIM_KP_LSB+:W_GAIN];
      tim_ki <= reg_stg_cfg[CFG_TIM_KI_LSB+:W_GAIN];
    end
  end

  // Run the NCO and loop filter
  wire signed [W_T-1:0] tim_nco;

  msl_tim_nco u_nco (
      .clk             (clk),
      .rst_n           (rst_n),
      .cdc_ted         (cdc_ted),
      .cdc_ted_valid   (cdc_ted_valid),
      .seq_tim_loop_en (seq_tim_loop_en),
      .seq_delay_adj   (seq_delay_adj),
      .seq_delay_adj_en(seq_delay_adj_en),
      .reg_tim_delay   (reg_tim_delay),
      .reg_tim_phase   (reg_tim_phase),
      .reg_tim_load    (reg_tim_load),
      .gain_kp         (tim_kp),
      .gain_ki         (tim_ki),
      .nco_value       (tim_nco),
      .freq_corr       (tim_freq_corr),
      .range_err       (tim_range_err)
  );

  // Register the window shift and phase of the block for broadcast
  localparam integer W_DELAY_EXT = W_SHIFT_SEL + 2;
  wire signed [W_DELAY_EXT-1:0] nco_delay = {
    {(W_DELAY_EXT - W_TDLY) {tim_nco[W_T-1]}}, tim_nco[W_T-1:W_TFRAC]
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_DELAY_EXT-1:0] shift_sum = SHIFT_TOP[W_DELAY_EXT-1:0] - nco_delay;  // never negative
  /* verilator lint_on UNUSEDSIGNAL */
  reg [W_SHIFT_SEL-1:0] tim_shift_s2;
  reg [2:0] tim_shift_mid_s3;
  reg [2:0] tim_shift_low_s3;
  reg [2:0] tim_shift_low_s4;
  reg [5:0] tim_frac_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_shift_s2     <= SHIFT_TOP[W_SHIFT_SEL-1:0];
      tim_shift_mid_s3 <= 3'd0;
      tim_shift_low_s3 <= 3'd0;
      tim_shift_low_s4 <= 3'd0;
      tim_frac_s2      <= 6'd0;
    end else begin
      tim_shift_s2     <= shift_sum[W_SHIFT_SEL-1:0];
      tim_shift_mid_s3 <= tim_shift_s2[5:3];
      tim_shift_low_s3 <= tim_shift_s2[2:0];
      tim_shift_low_s4 <= tim_shift_low_s3;
      tim_frac_s2      <= tim_nco[W_TFRAC-1-:6];
    end
  end

  // Compute the weights, delayed to the multiply stage
  wire signed [W_WEIGHT-1:0] weight0_s3;
  wire signed [W_WEIGHT-1:0] weight1_s3;
  wire signed [W_WEIGHT-1:0] weight2_s3;
  reg signed  [W_WEIGHT-1:0] weight0_pipe[1:WEIGHT_DELAY];
  reg signed  [W_WEIGHT-1:0] weight1_pipe[1:WEIGHT_DELAY];
  reg signed  [W_WEIGHT-1:0] weight2_pipe[1:WEIGHT_DELAY];

  msl_farrow_weights u_weights (
      .clk    (clk),
      .frac   (tim_frac_s2),
      .weight0(weight0_s3),
      .weight1(weight1_s3),
      .weight2(weight2_s3)
  );

  always @(posedge clk) begin
    weight0_pipe[1] <= weight0_s3;
    weight1_pipe[1] <= weight1_s3;
    weight2_pipe[1] <= weight2_s3;
    for (stage = 2; stage <= WEIGHT_DELAY; stage = stage + 1) begin
      weight0_pipe[stage] <= weight0_pipe[stage-1];
      weight1_pipe[stage] <= weight1_pipe[stage-1];
      weight2_pipe[stage] <= weight2_pipe[stage-1];
    end
  end

  // Split into real lanes X re, X im, Y re, Y im
  wire [LANES*W_LANE_BUS-1:0] lane_in;
  wire [LANES*W_LANE_BUS-1:0] lane_out;

  generate
    for (n = 0; n < S; n = n + 1) begin : g_unpack
      assign lane_in[0*W_LANE_BUS+n*W_SMP+:W_SMP] = ing_x[(2*n)*W_SMP+:W_SMP];
      assign lane_in[1*W_LANE_BUS+n*W_SMP+:W_SMP] = ing_x[(2*n+1)*W_SMP+:W_SMP];
      assign lane_in[2*W_LANE_BUS+n*W_SMP+:W_SMP] = ing_y[(2*n)*W_SMP+:W_SMP];
      assign lane_in[3*W_LANE_BUS+n*W_SMP+:W_SMP] = ing_y[(2*n+1)*W_SMP+:W_SMP];
      assign tim_x[(2*n)*W_SMP+:W_SMP] = lane_out[0*W_LANE_BUS+n*W_SMP+:W_SMP];
      assign tim_x[(2*n+1)*W_SMP+:W_SMP] = lane_out[1*W_LANE_BUS+n*W_SMP+:W_SMP];
      assign tim_y[(2*n)*W_SMP+:W_SMP] = lane_out[2*W_LANE_BUS+n*W_SMP+:W_SMP];
      assign tim_y[(2*n+1)*W_SMP+:W_SMP] = lane_out[3*W_LANE_BUS+n*W_SMP+:W_SMP];
    end
  endgenerate

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      msl_tim_lane u_lane (
          .clk       (clk),
          .lane_in   (lane_in[lane*W_LANE_BUS+:W_LANE_BUS]),
          .shift_high(tim_shift_s2[8:6]),
          .shift_mid (tim_shift_mid_s3),
          .shift_low (tim_shift_low_s4),
          .weight0   (weight0_pipe[WEIGHT_DELAY]),
          .weight1   (weight1_pipe[WEIGHT_DELAY]),
          .weight2   (weight2_pipe[WEIGHT_DELAY]),
          .lane_out  (lane_out[lane*W_LANE_BUS+:W_LANE_BUS])
      );
    end
  endgenerate

  // Register the tag and status
  reg signed [W_TS-1:0] status_nco;
  reg status_loop_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_tag        <= {W_TAG{1'b0}};
      status_nco     <= {W_TS{1'b0}};
      status_loop_en <= 1'b0;
    end else begin
      tim_tag        <= seq_tag;
      status_nco     <= tim_nco[W_T-1:W_FINE];
      status_loop_en <= seq_tim_loop_en;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_DELAY_EXT-1:0] status_delay = {
    {(W_DELAY_EXT - W_TDLY) {status_nco[W_TS-1]}}, status_nco[W_TS-1:W_TPH]
  };  // sign-extended past the status field
  /* verilator lint_on UNUSEDSIGNAL */

  assign tim_status = {
    4'b0000, status_loop_en, tim_range_err, status_delay[W_STATUS_D-1:0], status_nco[W_TPH-1:0]
  };

endmodule
