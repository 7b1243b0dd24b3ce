// FFT radix-2 butterfly

module msl_fft_bfly (
    clk,
    a_re,
    a_im,
    b_re,
    b_im,
    tw_re,
    tw_im,
    top_re,
    top_im,
    bot_re,
    bot_im
);

  parameter integer SHIFT = 1;

  localparam integer W_DATA = 16;
  localparam integer W_PROD = 2 * W_DATA;
  localparam integer W_BYTE = W_DATA / 2;
  localparam integer W_PART = W_DATA + W_BYTE;
  localparam integer W_ACC = W_PROD + 2;
  localparam integer FRAC = 14;
  localparam integer DROP = FRAC + SHIFT;
  localparam integer W_SHIFTED = W_ACC - DROP;
  localparam signed [W_ACC-1:0] ROUND = 1 <<< (DROP - 1);
  localparam signed [W_DATA-1:0] DATA_MAX = {1'b0, {(W_DATA - 1) {1'b1}}};
  localparam signed [W_DATA-1:0] DATA_MIN = {1'b1, {(W_DATA - 1) {1'b0}}};

  input wire clk;
  input wire [W_DATA-1:0] a_re;
  input wire [W_DATA-1:0] a_im;
  input wire [W_DATA-1:0] b_re;
  input wire [W_DATA-1:0] b_im;
  input wire [W_DATA-1:0] tw_re;
  input wire [W_DATA-1:0] tw_im;
  output reg signed [W_DATA-1:0] top_re;
  output reg signed [W_DATA-1:0] top_im;
  output reg signed [W_DATA-1:0] bot_re;
  output reg signed [W_DATA-1:0] bot_im;

  wire signed [W_BYTE-1:0] tw_re_high = tw_re[W_DATA-1:W_BYTE];
  wire signed [W_BYTE-1:0] tw_im_high = tw_im[W_DATA-1:W_BYTE];
  wire signed [  W_BYTE:0] tw_re_low = {1'b0, tw_re[W_BYTE-1:0]};
  wire signed [  W_BYTE:0] tw_im_low = {1'b0, tw_im[W_BYTE-1:0]};
  reg signed  [W_PART-1:0] part_rr_high_s1;
  reg signed  [W_PART-1:0] part_rr_low_s1;
  reg signed  [W_PART-1:0] part_ii_high_s1;
  reg signed  [W_PART-1:0] part_ii_low_s1;
  reg signed  [W_PART-1:0] part_ri_high_s1;
  reg signed  [W_PART-1:0] part_ri_low_s1;
  reg signed  [W_PART-1:0] part_ir_high_s1;
  reg signed  [W_PART-1:0] part_ir_low_s1;
  reg signed  [W_DATA-1:0] a_re_s1;
  reg signed  [W_DATA-1:0] a_im_s1;
  reg signed  [ W_ACC-1:0] prod_re_s2;
  reg signed  [ W_ACC-1:0] prod_im_s2;
  reg signed  [ W_ACC-1:0] base_re_s2;
  reg signed  [ W_ACC-1:0] base_im_s2;
  wire signed [ W_ACC-1:0] sum_re;
  wire signed [ W_ACC-1:0] sum_im;
  wire signed [ W_ACC-1:0] diff_re;
  wire signed [ W_ACC-1:0] diff_im;

  // Sign-extend a partial product and weight it by its twiddle byte
  function signed [W_ACC-1:0] place;
    input signed [W_PART-1:0] part;
    input high;
    begin
      if (high) place = {{(W_ACC - W_PART - W_BYTE) {part[W_PART-1]}}, part, {W_BYTE{1'b0}}};
      else place = {{(W_ACC - W_PART) {part[W_PART-1]}}, part};
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
  function signed [W_DATA-1:0] clamp;
    input signed [W_ACC-1:0] value;
    reg [W_SHIFTED-W_DATA:0] upper;
    begin
      upper = value[W_ACC-1:DROP+W_DATA-1];
      if (&upper || ~|upper) clamp = value[DROP+W_DATA-1:DROP];
      else if (upper[W_SHIFTED-W_DATA]) clamp = DATA_MIN;
      else clamp = DATA_MAX;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Form partial products per twiddle byte
  // Keep each multiply at 16x8 and add the halves in the next cycle, because a
  // whole 16x16 constant product misses 480 MHz at the slow corner.
  always @(posedge clk) begin
    part_rr_high_s1 <= $signed(b_re) * tw_re_high;
    part_rr_low_s1 <= $signed(b_re) * tw_re_low;
    part_ii_high_s1 <= $signed(b_im) * tw_im_high;
    part_ii_low_s1 <= $signed(b_im) * tw_im_low;
    part_ri_high_s1 <= $signed(b_re) * tw_im_high;
    part_ri_low_s1 <= $signed(b_re) * tw_im_low;
    part_ir_high_s1 <= $signed(b_im) * tw_re_high;
    part_ir_low_s1 <= $signed(b_im) * tw_re_low;
    a_re_s1 <= a_re;
    a_im_s1 <= a_im;
  end

  // Combine the twiddle product, align and round the through path
  always @(posedge clk) begin
    prod_re_s2 <= place(part_rr_high_s1, 1'b1) + place(part_rr_low_s1, 1'b0)
        - place(part_ii_high_s1, 1'b1) - place(part_ii_low_s1, 1'b0);
    prod_im_s2 <= place(part_ri_high_s1, 1'b1) + place(part_ri_low_s1, 1'b0)
        + place(part_ir_high_s1, 1'b1) + place(part_ir_low_s1, 1'b0);
    base_re_s2 <= {{(W_ACC - W_DATA - FRAC) {a_re_s1[W_DATA-1]}}, a_re_s1, {FRAC{1'b0}}} + ROUND;
    base_im_s2 <= {{(W_ACC - W_DATA - FRAC) {a_im_s1[W_DATA-1]}}, a_im_s1, {FRAC{1'b0}}} + ROUND;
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
