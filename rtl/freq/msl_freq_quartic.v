// Fourth power of one symbol

module msl_freq_quartic (
    clk,
    format,
    inner_high,
    middle_low,
    middle_high,
    outer_low,
    sym_re,
    sym_im,
    radius,
    quad_re,
    quad_im
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  parameter integer RINGS = 0;

  localparam integer W_Q = 16;
  localparam signed [W_Q-1:0] Q_MAX = 16'sh7fff;
  localparam signed [W_Q-1:0] Q_MIN = -16'sh8000;

  input wire clk;
  // Format and window edges of the symbol in the third stage, used only with RINGS set
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] format;
  input wire [W_FRQ_EDGE-1:0] inner_high;
  input wire [W_FRQ_EDGE-1:0] middle_low;
  input wire [W_FRQ_EDGE-1:0] middle_high;
  input wire [W_FRQ_EDGE-1:0] outer_low;
  /* verilator lint_on UNUSEDSIGNAL */
  input [W_SYM-1:0] sym_re;
  wire signed [W_SYM-1:0] sym_re;
  input [W_SYM-1:0] sym_im;
  wire signed [W_SYM-1:0] sym_im;
  output wire [W_FRQ_R2-1:0] radius;
  output [W_Q-1:0] quad_re;
  reg signed [W_Q-1:0] quad_re;
  output [W_Q-1:0] quad_im;
  reg signed [W_Q-1:0] quad_im;

  // Clamp a wide value to 16 bits
  function automatic signed [W_Q-1:0] clamp;
    input signed [33:0] value;
    begin
      if (value > 34'sd32767) clamp = Q_MAX;
      else if (value < -34'sd32768) clamp = Q_MIN;
      else clamp = value[W_Q-1:0];
    end
  endfunction

  reg signed [2*W_SYM-1:0] re_re_s1;
  reg signed [2*W_SYM-1:0] im_im_s1;
  reg signed [2*W_SYM-1:0] re_im_s1;
  reg signed [W_Q-1:0] sq_re_s2;
  reg signed [W_Q-1:0] sq_im_s2;
  reg [W_FRQ_R2-1:0] radius_s2;
  wire [W_FRQ_EDGE-1:0] radius_wide;
  reg signed [2*W_Q-1:0] sq_re_re_s3;
  reg signed [2*W_Q-1:0] sq_im_im_s3;
  reg signed [2*W_Q-1:0] sq_re_im_s3;
  reg keep_s3;
  reg [W_FRQ_SHIFT-1:0] shift_s3;
  reg signed [33:0] round_re_s3;
  reg signed [33:0] round_im_s3;
  reg ring_keep;
  reg [W_FRQ_SHIFT-1:0] ring_shift;
  wire signed [2*W_SYM:0] square_re;
  wire signed [2*W_Q:0] quad_re_wide;
  wire signed [33:0] square_re_wide;
  wire signed [33:0] square_im_wide;
  wire signed [33:0] quad_re_full;
  wire signed [33:0] quad_im_full;
  wire signed [33:0] quad_re_scaled;
  wire signed [33:0] quad_im_scaled;

  // Square
  always @(posedge clk) begin
    re_re_s1 <= sym_re * sym_re;
    im_im_s1 <= sym_im * sym_im;
    re_im_s1 <= sym_re * sym_im;
  end

  assign square_re = re_re_s1 - im_im_s1;

  assign square_re_wide = {{(34 - 2 * W_SYM - 1) {square_re[2*W_SYM]}}, square_re};
  assign square_im_wide = {{(34 - 2 * W_SYM) {re_im_s1[2*W_SYM-1]}}, re_im_s1};

  always @(posedge clk) begin
    sq_re_s2  <= clamp((square_re_wide + 34'sd4) >>> 3);
    sq_im_s2  <= clamp((square_im_wide + 34'sd2) >>> 2);
    radius_s2 <= re_re_s1[W_FRQ_R2-1:0] + im_im_s1[W_FRQ_R2-1:0];
  end

  assign radius = radius_s2;
  assign radius_wide = {{(W_FRQ_EDGE - W_FRQ_R2) {1'b0}}, radius_s2};

  // Pick the ring window and its shift
  always @(*) begin
    ring_keep  = 1'b1;
    ring_shift = FRQ_SHIFT_QPSK;
    if (RINGS != 0) begin
      case (format)
        FMT_QAM16: begin
          if (radius_wide < inner_high) ring_shift = FRQ_SHIFT_QAM16_INNER;
          else if (radius_wide >= outer_low) ring_shift = FRQ_SHIFT_QAM16_OUTER;
          else ring_keep = 1'b0;
        end
        FMT_QAM32: begin
          if (radius_wide < inner_high) ring_shift = FRQ_SHIFT_QAM32_INNER;
          else if (radius_wide >= middle_low && radius_wide < middle_high)
            ring_shift = FRQ_SHIFT_QAM32_MIDDLE;
          else ring_keep = 1'b0;
        end
        FMT_QAM64: begin
          if (radius_wide < inner_high) ring_shift = FRQ_SHIFT_QAM64_INNER;
          else if (radius_wide >= middle_low && radius_wide < middle_high)
            ring_shift = FRQ_SHIFT_QAM64_MIDDLE;
          else if (radius_wide >= outer_low) ring_shift = FRQ_SHIFT_QAM64_OUTER;
          else ring_keep = 1'b0;
        end
        default: begin
          ring_keep  = 1'b1;
          ring_shift = FRQ_SHIFT_QPSK;
        end
      endcase
    end
  end

  // Square again
  always @(posedge clk) begin
    sq_re_re_s3 <= sq_re_s2 * sq_re_s2;
    sq_im_im_s3 <= sq_im_s2 * sq_im_s2;
    sq_re_im_s3 <= sq_re_s2 * sq_im_s2;
    keep_s3     <= ring_keep;
    shift_s3    <= ring_shift;
  end

  // Register the rounding constants with the shift to keep their decode out of
  // the rounding add
  always @(posedge clk) begin
    round_re_s3 <= 34'sd1 <<< (ring_shift - 4'd1);
    round_im_s3 <= 34'sd1 <<< (ring_shift - 4'd2);
  end

  assign quad_re_wide   = sq_re_re_s3 - sq_im_im_s3;

  assign quad_re_full   = {quad_re_wide[2*W_Q], quad_re_wide};
  assign quad_im_full   = {{2{sq_re_im_s3[2*W_Q-1]}}, sq_re_im_s3};

  // Round half up at the shift of the ring
  assign quad_re_scaled = (quad_re_full + round_re_s3) >>> shift_s3;
  assign quad_im_scaled = (quad_im_full + round_im_s3) >>> (shift_s3 - 4'd1);

  always @(posedge clk) begin
    quad_re <= keep_s3 ? clamp(quad_re_scaled) : {W_Q{1'b0}};
    quad_im <= keep_s3 ? clamp(quad_im_scaled) : {W_Q{1'b0}};
  end

endmodule
