// Decision, error and EVM terms of one lane

module msl_cpr_slicer (
    clk,
    sym_re,
    sym_im,
    format,
    cosine,
    sine,
    err_re,
    err_im,
    err_power,
    ref_power
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_DIFF = W_SYM + 1;
  localparam integer W_POWER = 2 * W_DIFF + 1;

  input wire clk;
  input [W_SYM-1:0] sym_re;
  wire signed [W_SYM-1:0] sym_re;
  input [W_SYM-1:0] sym_im;
  wire signed [W_SYM-1:0] sym_im;
  input wire [1:0] format;
  input [15:0] cosine;
  wire signed [15:0] cosine;
  input [15:0] sine;
  wire signed [15:0] sine;
  output [W_ERR-1:0] err_re;
  wire signed [W_ERR-1:0] err_re;
  output [W_ERR-1:0] err_im;
  wire signed [W_ERR-1:0] err_im;
  output reg [W_POWER-1:0] err_power;
  output reg [W_POWER-1:0] ref_power;

  wire signed [W_SYM-1:0] dec_re_s1;
  wire signed [W_SYM-1:0] dec_im_s1;
  reg signed [W_SYM-1:0] sym_re_s1;
  reg signed [W_SYM-1:0] sym_im_s1;
  reg signed [W_DIFF-1:0] e_re_s2;
  reg signed [W_DIFF-1:0] e_im_s2;
  reg signed [W_SYM-1:0] dec_re_s2;
  reg signed [W_SYM-1:0] dec_im_s2;
  reg [2*W_DIFF-1:0] e_re_sq_s3;
  reg [2*W_DIFF-1:0] e_im_sq_s3;
  reg [2*W_DIFF-1:0] d_re_sq_s3;
  reg [2*W_DIFF-1:0] d_im_sq_s3;

  // Decide on the grid of the format
  msl_cpr_decide #(
      .SCALED(1),
      .W_DEC (W_SYM)
  ) u_decide (
      .clk   (clk),
      .enable(1'b1),
      .format(format),
      .sym_re(sym_re),
      .sym_im(sym_im),
      .dec_re(dec_re_s1),
      .dec_im(dec_im_s1)
  );

  always @(posedge clk) begin
    sym_re_s1 <= sym_re;
    sym_im_s1 <= sym_im;
  end

  // Error in the derotated frame
  always @(posedge clk) begin
    e_re_s2   <= sym_re_s1 - dec_re_s1;
    e_im_s2   <= sym_im_s1 - dec_im_s1;
    dec_re_s2 <= dec_re_s1;
    dec_im_s2 <= dec_im_s1;
  end

  // Rotate back into the equalizer frame
  msl_rotate #(
      .W_IN (W_DIFF),
      .W_OUT(W_ERR),
      .CONJ (0)
  ) u_rotate (
      .clk   (clk),
      .in_re (e_re_s2),
      .in_im (e_im_s2),
      .cosine(cosine),
      .sine  (sine),
      .out_re(err_re),
      .out_im(err_im)
  );

  // Error and decision power
  always @(posedge clk) begin
    e_re_sq_s3 <= e_re_s2 * e_re_s2;
    e_im_sq_s3 <= e_im_s2 * e_im_s2;
    d_re_sq_s3 <= dec_re_s2 * dec_re_s2;
    d_im_sq_s3 <= dec_im_s2 * dec_im_s2;
  end

  always @(posedge clk) begin
    err_power <= e_re_sq_s3 + e_im_sq_s3;
    ref_power <= d_re_sq_s3 + d_im_sq_s3;
  end

endmodule
