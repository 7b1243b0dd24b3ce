// Gram-Schmidt orthogonalization of one polarization

module msl_ing_gs (
    clk,
    rst_n,
    lane_i,
    lane_q,
    update_en,
    gs_shift,
    pol_i,
    pol_q
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_LANE_BUS = S * W_SMP;
  localparam integer W_COEF_GS = 16;
  localparam integer W_QO = W_SMP + 1;
  localparam integer EST_LEN = SUB_LEN;
  localparam integer W_CORR_TERM = W_SMP + W_QO;
  localparam integer W_POW_TERM = 2 * W_SMP;
  localparam integer W_POW = W_POW_TERM - 1;
  localparam integer TREE_STAGES = 3;
  localparam integer W_CORR = W_CORR_TERM + $clog2(EST_LEN);
  localparam integer W_PWR = W_POW_TERM + $clog2(EST_LEN);
  localparam integer HALF_BIAS = 7;
  localparam integer W_STEP = W_COEF_GS + 3;
  localparam [W_COEF_GS-1:0] GAIN_UNITY = 16'd16384;
  localparam integer CTRL_LEN = 8;

  input wire clk;
  input wire rst_n;
  input wire [W_LANE_BUS-1:0] lane_i;
  input wire [W_LANE_BUS-1:0] lane_q;
  input wire update_en;
  input wire [W_SHIFT-1:0] gs_shift;
  output wire [W_LANE_BUS-1:0] pol_i;
  output wire [W_LANE_BUS-1:0] pol_q;

  integer n_corr;
  integer n_pow;
  integer stage;

  // Hold the coefficients and their broadcast copies
  reg signed [W_COEF_GS-1:0] corr_coef;
  reg [W_COEF_GS-1:0] gain_coef;
  reg signed [W_COEF_GS-1:0] corr_bcast;
  reg [W_COEF_GS-1:0] gain_bcast;

  // Correct every sample
  wire [W_LANE_BUS-1:0] i_s9;
  wire [S*W_QO-1:0] qo_s9;
  genvar k;

  generate
    for (k = 0; k < S; k = k + 1) begin : g_smp
      msl_ing_gs_sample u_sample (
          .clk      (clk),
          .corr_coef(corr_bcast),
          .gain_coef(gain_bcast),
          .sample_i (lane_i[k*W_SMP+:W_SMP]),
          .sample_q (lane_q[k*W_SMP+:W_SMP]),
          .i_s9     (i_s9[k*W_SMP+:W_SMP]),
          .qo_s9    (qo_s9[k*W_QO+:W_QO]),
          .pol_i    (pol_i[k*W_SMP+:W_SMP]),
          .pol_q    (pol_q[k*W_SMP+:W_SMP])
      );
    end
  endgenerate

  // Form the correlation terms of the estimation group
  reg [EST_LEN*W_CORR_TERM-1:0] corr_term_s10;
  always @(posedge clk) begin
    for (n_corr = 0; n_corr < EST_LEN; n_corr = n_corr + 1) begin
      corr_term_s10[n_corr*W_CORR_TERM+:W_CORR_TERM] <= $signed(i_s9[n_corr*W_SMP+:W_SMP]) *
          $signed(qo_s9[n_corr*W_QO+:W_QO]);
    end
  end

  wire signed [W_CORR-1:0] corr_sum_s13;
  msl_ing_sum #(
      .N     (EST_LEN),
      .W_IN  (W_CORR_TERM),
      .STAGES(TREE_STAGES)
  ) u_corr_sum (
      .clk    (clk),
      .terms  (corr_term_s10),
      .sum_out(corr_sum_s13)
  );

  // Form the power differences of the estimation group
  reg [EST_LEN*W_POW-1:0] pow_i_s12;
  reg [EST_LEN*W_POW-1:0] pow_q_s12;
  reg [EST_LEN*W_POW_TERM-1:0] pow_term_s13;

  always @(posedge clk) begin
    for (n_pow = 0; n_pow < EST_LEN; n_pow = n_pow + 1) begin
      pow_i_s12[n_pow*W_POW+:W_POW] <= $signed(
          pol_i[n_pow*W_SMP+:W_SMP]
      ) * $signed(
          pol_i[n_pow*W_SMP+:W_SMP]
      );
      pow_q_s12[n_pow*W_POW+:W_POW] <= $signed(
          pol_q[n_pow*W_SMP+:W_SMP]
      ) * $signed(
          pol_q[n_pow*W_SMP+:W_SMP]
      );
      pow_term_s13[n_pow*W_POW_TERM+:W_POW_TERM] <= $signed(
          {1'b0, pow_i_s12[n_pow*W_POW+:W_POW]}
      ) - $signed(
          {1'b0, pow_q_s12[n_pow*W_POW+:W_POW]}
      );
    end
  end

  wire signed [W_PWR-1:0] pow_sum_s16;
  msl_ing_sum #(
      .N     (EST_LEN),
      .W_IN  (W_POW_TERM),
      .STAGES(TREE_STAGES)
  ) u_pow_sum (
      .clk    (clk),
      .terms  (pow_term_s13),
      .sum_out(pow_sum_s16)
  );

  // Carry the update controls with the block
  reg [ CTRL_LEN:0] update_pipe;
  reg [W_SHIFT-1:0] shift_pipe  [0:CTRL_LEN];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pipe <= {(CTRL_LEN + 1) {1'b0}};
      for (stage = 0; stage <= CTRL_LEN; stage = stage + 1) shift_pipe[stage] <= CFG_ING_GS_SHIFT_RESET;
    end else begin
      update_pipe   <= {update_pipe[CTRL_LEN-1:0], update_en};
      shift_pipe[0] <= gs_shift;
      for (stage = 1; stage <= CTRL_LEN; stage = stage + 1)
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
  end

  // Register the steps at twice their size
  // The last bit shifted in rounds the step half up as a carry into the accumulate, because a
  // truncated step biases both loops by half an LSB per block and leaves an I/Q image.
  wire [W_SHIFT-1:0] corr_shift_s13 = shift_pipe[5];
  wire [W_SHIFT-1:0] pow_shift_s16 = shift_pipe[8];
  localparam integer W_SHIFT_AMT = W_SHIFT + 1;
  wire [W_SHIFT_AMT-1:0] corr_shift_amt = {1'b0, corr_shift_s13} + HALF_BIAS[W_SHIFT_AMT-1:0];
  wire [W_SHIFT_AMT-1:0] pow_shift_amt = {1'b0, pow_shift_s16} + HALF_BIAS[W_SHIFT_AMT-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_CORR-1:0] corr_half = corr_sum_s13 >>> corr_shift_amt;  // at least 7 top bits are sign
  wire signed [W_PWR-1:0] pow_half = pow_sum_s16 >>> pow_shift_amt;  // at least 7 top bits are sign
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [W_STEP:0] corr_half_s14;
  reg signed [W_STEP:0] pow_half_s17;
  reg corr_update_s14;
  reg pow_update_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_half_s14 <= {(W_STEP + 1) {1'b0}};
      pow_half_s17 <= {(W_STEP + 1) {1'b0}};
      corr_update_s14 <= 1'b0;
      pow_update_s17 <= 1'b0;
    end else begin
      corr_half_s14 <= corr_half[W_STEP:0];
      pow_half_s17 <= pow_half[W_STEP:0];
      corr_update_s14 <= update_pipe[5];
      pow_update_s17 <= update_pipe[8];
    end
  end

  // Accumulate the rounded steps, saturating
  wire signed [W_STEP:0] corr_step = {corr_half_s14[W_STEP], corr_half_s14[W_STEP:1]};
  wire signed [W_STEP:0] pow_step = {pow_half_s17[W_STEP], pow_half_s17[W_STEP:1]};
  wire signed [W_STEP:0] corr_carry = {{W_STEP{1'b0}}, corr_half_s14[0]};
  wire signed [W_STEP:0] pow_carry = {{W_STEP{1'b0}}, pow_half_s17[0]};
  wire signed [W_STEP:0] corr_next = {{(W_STEP + 1 - W_COEF_GS) {corr_coef[W_COEF_GS-1]}}, corr_coef} +
      corr_step + corr_carry;
  wire signed [W_STEP:0] gain_next = {{(W_STEP + 1 - W_COEF_GS) {1'b0}}, gain_coef} + pow_step + pow_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_coef  <= {W_COEF_GS{1'b0}};
      gain_coef  <= GAIN_UNITY;
      corr_bcast <= {W_COEF_GS{1'b0}};
      gain_bcast <= GAIN_UNITY;
    end else begin
      if (corr_update_s14) begin
        if (corr_next > 32767) corr_coef <= 16'sh7fff;
        else if (corr_next < -32768) corr_coef <= 16'sh8000;
        else corr_coef <= corr_next[W_COEF_GS-1:0];
      end
      if (pow_update_s17) begin
        if (gain_next > 65535) gain_coef <= 16'hffff;
        else if (gain_next < 0) gain_coef <= 16'h0000;
        else gain_coef <= gain_next[W_COEF_GS-1:0];
      end
      corr_bcast <= corr_coef;
      gain_bcast <= gain_coef;
    end
  end

endmodule
