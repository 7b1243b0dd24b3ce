// Ingest ADC lane

module msl_ing_lane (
    clk,
    rst_n,
    adc_lane,
    adc_valid,
    skew,
    dc_shift,
    lane_sat,
    lane_out
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_LANE_BUS = S * W_ADC;
  localparam integer HIST = 18;
  localparam integer W_INT = 4;
  localparam integer W_FRAC = 6;
  localparam integer W_WEIGHT = 15;
  localparam integer W_FIR = W_ADC + 1 + W_WEIGHT + 2;
  localparam integer W_BSUM = W_ADC + $clog2(S);
  localparam integer W_ACC = 26;
  localparam integer W_DCQ = W_ACC - 3;
  localparam integer W_DIFF = W_FIR + 1;
  localparam integer SUM_STAGES = 4;
  localparam integer SUM_SCALE = 16 - $clog2(S);
  localparam integer OUT_SHIFT = 12;
  localparam signed [W_ADC-1:0] CODE_MIN = -128;
  localparam signed [W_ADC-1:0] CODE_MAX = 127;
  localparam signed [W_SMP-1:0] SMP_MAX = 511;
  localparam signed [W_SMP-1:0] SMP_MIN = -512;

  input wire clk;
  input wire rst_n;
  input wire [W_LANE_BUS-1:0] adc_lane;
  input wire adc_valid;
  input wire [W_SKEW-1:0] skew;
  input wire [W_SHIFT-1:0] dc_shift;
  output reg lane_sat;
  output reg [S*W_SMP-1:0] lane_out;

  integer n_sat;

  // Register the codes, zero on loss of signal
  reg [W_LANE_BUS-1:0] code_s1;
  reg [HIST*W_ADC-1:0] hist_s0;
  reg [HIST*W_ADC-1:0] hist_s1;
  reg valid_s1;
  wire [W_LANE_BUS-1:0] code_in = adc_valid ? adc_lane : {W_LANE_BUS{1'b0}};

  always @(posedge clk) begin
    code_s1 <= code_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_s0  <= {HIST * W_ADC{1'b0}};
      hist_s1  <= {HIST * W_ADC{1'b0}};
      valid_s1 <= 1'b0;
    end else begin
      hist_s0  <= code_in[W_LANE_BUS-1-:HIST*W_ADC];
      hist_s1  <= hist_s0;
      valid_s1 <= adc_valid;
    end
  end

  // Flag a saturated code in the block
  reg sat_any;
  always @(*) begin
    sat_any = 1'b0;
    for (n_sat = 0; n_sat < S; n_sat = n_sat + 1) begin
      if ((code_s1[n_sat*W_ADC+:W_ADC] == CODE_MIN) || (code_s1[n_sat*W_ADC+:W_ADC] == CODE_MAX))
        sat_any = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_sat <= 1'b0;
    else lane_sat <= sat_any & valid_s1;
  end

  // Select the integer skew
  localparam integer W_WINDOW = (S + HIST) * W_ADC;
  wire [W_WINDOW-1:0] window = {code_s1, hist_s1};
  wire [W_INT-1:0] skew_int = skew[W_SKEW-1:W_FRAC];
  localparam integer DROP_MAX = HIST - 3;
  wire [W_INT-1:0] drop = DROP_MAX[W_INT-1:0] - skew_int;
  /* verilator lint_off UNUSEDSIGNAL */  // the top samples are never a tap
  reg [W_WINDOW-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [(S+3)*W_ADC-1:0] tap_s2;
  integer level;

  // Shift the whole window once, one level per bit of the drop, so that each
  // tap is a fixed slice and synthesis builds no shifter per tap
  always @(*) begin
    aligned = window;
    for (level = 0; level < W_INT; level = level + 1) begin
      if (drop[level]) aligned = aligned >> ((1 << level) * W_ADC);
    end
  end

  always @(posedge clk) begin
    tap_s2 <= aligned[(S+3)*W_ADC-1:0];
  end

  // Compute the fractional skew weights
  wire signed [W_WEIGHT-1:0] weight0_s2;
  wire signed [W_WEIGHT-1:0] weight1_s2;
  wire signed [W_WEIGHT-1:0] weight2_s2;
  reg signed  [W_WEIGHT-1:0] weight0_s3;
  reg signed  [W_WEIGHT-1:0] weight1_s3;
  reg signed  [W_WEIGHT-1:0] weight2_s3;

  msl_farrow_weights u_weights (
      .clk    (clk),
      .frac   (skew[W_FRAC-1:0]),
      .weight0(weight0_s2),
      .weight1(weight1_s2),
      .weight2(weight2_s2)
  );

  always @(posedge clk) begin
    weight0_s3 <= weight0_s2;
    weight1_s3 <= weight1_s2;
    weight2_s3 <= weight2_s2;
  end

  // Filter every sample
  wire [S*W_FIR-1:0] fir_s5;
  genvar k;
  generate
    for (k = 0; k < S; k = k + 1) begin : g_tap
      msl_farrow_tap #(
          .W_IN(W_ADC)
      ) u_tap (
          .clk    (clk),
          .tap0   (tap_s2[(k+3)*W_ADC+:W_ADC]),
          .tap1   (tap_s2[(k+2)*W_ADC+:W_ADC]),
          .tap2   (tap_s2[(k+1)*W_ADC+:W_ADC]),
          .tap3   (tap_s2[k*W_ADC+:W_ADC]),
          .weight0(weight0_s3),
          .weight1(weight1_s3),
          .weight2(weight2_s3),
          .sum_out(fir_s5[k*W_FIR+:W_FIR])
      );
    end
  endgenerate

  // Sum the codes of the block
  wire signed [W_BSUM-1:0] block_sum_s5;

  msl_ing_sum #(
      .N     (S),
      .W_IN  (W_ADC),
      .STAGES(SUM_STAGES)
  ) u_block_sum (
      .clk    (clk),
      .terms  (code_s1),
      .sum_out(block_sum_s5)
  );

  // Carry the estimator controls with the block
  reg [SUM_STAGES:0] update_pipe;
  reg [W_SHIFT-1:0] shift_pipe[1:SUM_STAGES+1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pipe <= {(SUM_STAGES + 1) {1'b0}};
      for (stage = 1; stage <= SUM_STAGES + 1; stage = stage + 1)
      shift_pipe[stage] <= CFG_ING_DC_SHIFT_RESET;
    end else begin
      update_pipe   <= {update_pipe[SUM_STAGES-1:0], valid_s1 & ~sat_any};
      shift_pipe[1] <= dc_shift;
      for (stage = 2; stage <= SUM_STAGES + 1; stage = stage + 1)
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
  end

  // Scale the block sum to the accumulator
  wire signed [W_ACC-1:0] block_mean_s5 = {
    {(W_ACC - W_BSUM - SUM_SCALE) {block_sum_s5[W_BSUM-1]}}, block_sum_s5, {SUM_SCALE{1'b0}}
  };
  reg signed [W_ACC-1:0] leak_in_s6;
  wire [W_SHIFT-1:0] shift_s5 = shift_pipe[SUM_STAGES];
  wire [W_SHIFT-1:0] shift_s6 = shift_pipe[SUM_STAGES+1];
  wire update_s6 = update_pipe[SUM_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) leak_in_s6 <= {W_ACC{1'b0}};
    else leak_in_s6 <= block_mean_s5 >>> shift_s5;
  end

  // Update the leaky DC accumulator, three terms through one carry-save adder
  reg signed  [W_ACC-1:0] dc_acc;
  reg signed  [W_DCQ-1:0] dc_quant;
  wire signed [W_ACC-1:0] dc_leak = dc_acc >>> shift_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc   <= {W_ACC{1'b0}};
      dc_quant <= {W_DCQ{1'b0}};
    end else begin
      if (update_s6) dc_acc <= dc_acc + leak_in_s6 - dc_leak;
      dc_quant <= dc_acc[W_ACC-1:3];
    end
  end

  // Subtract the DC estimate, round half up and saturate
  localparam signed [W_DIFF-1:0] HALF = 1 <<< (OUT_SHIFT - 1);
  localparam integer W_ROUND = W_DIFF - OUT_SHIFT;
  localparam signed [W_ROUND-1:0] ROUND_MAX = 511;
  localparam signed [W_ROUND-1:0] ROUND_MIN = -512;
  reg [S*W_DIFF-1:0] diff_s6;
  wire [S*W_DIFF-1:0] diff_next;
  wire [S*W_SMP-1:0] lane_round;
  wire signed [W_DIFF-1:0] dc_wide = {{(W_DIFF - W_DCQ) {dc_quant[W_DCQ-1]}}, dc_quant};

  generate
    for (k = 0; k < S; k = k + 1) begin : g_out
      wire signed [  W_FIR-1:0] fir_k = fir_s5[k*W_FIR+:W_FIR];
      wire signed [ W_DIFF-1:0] diff_k = diff_s6[k*W_DIFF+:W_DIFF];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ W_DIFF-1:0] half_k = diff_k + HALF;  // low bits fall away in the rounding
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [W_ROUND-1:0] round_k = half_k[W_DIFF-1:OUT_SHIFT];
      assign diff_next[k*W_DIFF+:W_DIFF] = {fir_k[W_FIR-1], fir_k} - dc_wide;
      assign lane_round[k*W_SMP+:W_SMP] = (round_k > ROUND_MAX) ? SMP_MAX :
          (round_k < ROUND_MIN) ? SMP_MIN : round_k[W_SMP-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    diff_s6  <= diff_next;
    lane_out <= lane_round;
  end

endmodule
