// Gram-Schmidt correction of one sample

module msl_ing_gs_sample (
    clk,
    corr_coef,
    gain_coef,
    sample_i,
    sample_q,
    i_s9,
    qo_s9,
    pol_i,
    pol_q
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_COEF_GS = 16;
  localparam integer FRAC = 14;
  localparam integer W_CPROD = W_COEF_GS + W_SMP;
  localparam integer W_QO = W_SMP + 1;
  localparam integer W_GPROD = W_COEF_GS + 1 + W_QO;
  localparam integer W_QDIFF = W_CPROD + 2;
  localparam integer W_QROUND = W_QDIFF - FRAC;
  localparam integer W_GROUND = W_GPROD - FRAC;
  localparam signed [W_QDIFF-1:0] QHALF = 1 <<< (FRAC - 1);
  localparam signed [W_GPROD-1:0] GHALF = 1 <<< (FRAC - 1);
  localparam signed [W_QROUND-1:0] QROUND_MAX = 1023;
  localparam signed [W_QROUND-1:0] QROUND_MIN = -1024;
  localparam signed [W_GROUND-1:0] GROUND_MAX = 511;
  localparam signed [W_GROUND-1:0] GROUND_MIN = -512;
  localparam signed [W_QO-1:0] QO_MAX = 1023;
  localparam signed [W_QO-1:0] QO_MIN = -1024;
  localparam signed [W_SMP-1:0] SMP_MAX = 511;
  localparam signed [W_SMP-1:0] SMP_MIN = -512;

  input wire clk;
  input wire [W_COEF_GS-1:0] corr_coef;
  input wire [W_COEF_GS-1:0] gain_coef;
  input wire [W_SMP-1:0] sample_i;
  input wire [W_SMP-1:0] sample_q;
  output reg [W_SMP-1:0] i_s9;
  output reg [W_QO-1:0] qo_s9;
  output reg [W_SMP-1:0] pol_i;
  output reg [W_SMP-1:0] pol_q;

  // Multiply I by the correlation
  reg signed [W_CPROD-1:0] cprod_s8;
  reg signed [  W_SMP-1:0] i_s8;
  reg signed [  W_SMP-1:0] q_s8;

  always @(posedge clk) begin
    cprod_s8 <= $signed(corr_coef) * $signed(sample_i);
    i_s8 <= sample_i;
    q_s8 <= sample_q;
  end

  // Remove the correlated part of Q
  /* verilator lint_off UNUSEDSIGNAL */  // low bits fall away in the rounding
  wire signed [W_QDIFF-1:0] qdiff = {{(W_QDIFF - W_SMP - FRAC) {q_s8[W_SMP-1]}}, q_s8, {FRAC{1'b0}}}
      - {{2{cprod_s8[W_CPROD-1]}}, cprod_s8} + QHALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W_QROUND-1:0] qround = qdiff[W_QDIFF-1:FRAC];

  always @(posedge clk) begin
    qo_s9 <= (qround > QROUND_MAX) ? QO_MAX : (qround < QROUND_MIN) ? QO_MIN : qround[W_QO-1:0];
    i_s9  <= i_s8;
  end

  // Apply the Q gain
  reg signed [W_GPROD-1:0] gprod_s10;
  reg signed [  W_SMP-1:0] i_s10;

  always @(posedge clk) begin
    gprod_s10 <= $signed({1'b0, gain_coef}) * $signed(qo_s9);
    i_s10 <= i_s9;
  end

  // Round and saturate the corrected Q
  /* verilator lint_off UNUSEDSIGNAL */  // low bits fall away in the rounding
  wire signed [ W_GPROD-1:0] gsum = gprod_s10 + GHALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W_GROUND-1:0] ground = gsum[W_GPROD-1:FRAC];

  always @(posedge clk) begin
    pol_i <= i_s10;
    pol_q <= (ground > GROUND_MAX) ? SMP_MAX : (ground < GROUND_MIN) ? SMP_MIN : ground[W_SMP-1:0];
  end

endmodule
