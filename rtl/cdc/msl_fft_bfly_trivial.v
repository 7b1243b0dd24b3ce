// FFT butterfly with a twiddle of 1 or -j

module msl_fft_bfly_trivial (
    clk,
    a_re,
    a_im,
    b_re,
    b_im,
    top_re,
    top_im,
    bot_re,
    bot_im
);

  parameter integer SHIFT = 1;
  parameter integer ROTATE = 0;

  localparam integer W_DATA = 16;
  localparam integer W_SUM = W_DATA + 2;
  localparam integer W_SHIFTED = W_SUM - SHIFT;
  localparam signed [W_SUM-1:0] ROUND = SHIFT[W_SUM-1:0];
  localparam signed [W_DATA-1:0] DATA_MAX = {1'b0, {(W_DATA - 1) {1'b1}}};
  localparam signed [W_DATA-1:0] DATA_MIN = {1'b1, {(W_DATA - 1) {1'b0}}};

  input wire clk;
  input wire [W_DATA-1:0] a_re;
  input wire [W_DATA-1:0] a_im;
  input wire [W_DATA-1:0] b_re;
  input wire [W_DATA-1:0] b_im;
  output reg signed [W_DATA-1:0] top_re;
  output reg signed [W_DATA-1:0] top_im;
  output reg signed [W_DATA-1:0] bot_re;
  output reg signed [W_DATA-1:0] bot_im;

  reg signed  [W_DATA-1:0] a_re_s1;
  reg signed  [W_DATA-1:0] a_im_s1;
  reg signed  [W_DATA-1:0] b_re_s1;
  reg signed  [W_DATA-1:0] b_im_s1;
  reg signed  [ W_SUM-1:0] base_re_s2;
  reg signed  [ W_SUM-1:0] base_im_s2;
  reg signed  [ W_SUM-1:0] prod_re_s2;
  reg signed  [ W_SUM-1:0] prod_im_s2;
  wire signed [ W_SUM-1:0] sum_re;
  wire signed [ W_SUM-1:0] sum_im;
  wire signed [ W_SUM-1:0] diff_re;
  wire signed [ W_SUM-1:0] diff_im;

  // The general butterfly rounds at bit FRAC + SHIFT - 1 of an operand whose
  // lower FRAC bits are zero, so only the shift bit is left to round here.
  /* verilator lint_off UNUSEDSIGNAL */  // the shifted-out bit drops
  function signed [W_DATA-1:0] clamp;
    input signed [W_SUM-1:0] value;
    reg [W_SHIFTED-W_DATA:0] upper;
    begin
      upper = value[W_SUM-1:SHIFT+W_DATA-1];
      if (&upper || ~|upper) clamp = value[SHIFT+W_DATA-1:SHIFT];
      else if (upper[W_SHIFTED-W_DATA]) clamp = DATA_MIN;
      else clamp = DATA_MAX;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the inputs
  always @(posedge clk) begin
    a_re_s1 <= a_re;
    a_im_s1 <= a_im;
    b_re_s1 <= b_re;
    b_im_s1 <= b_im;
  end

  // Rotate by -j if asked, add the rounding bit to the through path
  always @(posedge clk) begin
    if (ROTATE != 0) begin
      prod_re_s2 <= {{2{b_im_s1[W_DATA-1]}}, b_im_s1};
      prod_im_s2 <= -{{2{b_re_s1[W_DATA-1]}}, b_re_s1};
    end else begin
      prod_re_s2 <= {{2{b_re_s1[W_DATA-1]}}, b_re_s1};
      prod_im_s2 <= {{2{b_im_s1[W_DATA-1]}}, b_im_s1};
    end
    base_re_s2 <= {{2{a_re_s1[W_DATA-1]}}, a_re_s1} + ROUND;
    base_im_s2 <= {{2{a_im_s1[W_DATA-1]}}, a_im_s1} + ROUND;
  end

  // Add, shift and saturate
  assign sum_re  = base_re_s2 + prod_re_s2;
  assign sum_im  = base_im_s2 + prod_im_s2;
  assign diff_re = base_re_s2 - prod_re_s2;
  assign diff_im = base_im_s2 - prod_im_s2;

  always @(posedge clk) begin
    top_re <= clamp(sum_re);
    top_im <= clamp(sum_im);
    bot_re <= clamp(diff_re);
    bot_im <= clamp(diff_im);
  end

endmodule
