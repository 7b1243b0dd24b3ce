// PCPE covariance terms of one symbol

module msl_cpr_cov (
    clk,
    sym_re,
    sym_im,
    mask_s1,
    mask_s2,
    limit_s2,
    shift_s2,
    zmask_s3,
    term_p,
    term_q
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_LIFT = CPR_W + 1;
  localparam integer W_Z = 2 * CPR_W;
  localparam integer W_PROD = 2 * W_Z;
  localparam integer W_TERM = 23;
  localparam integer SH = 4 * CPR_W - 24;

  input wire clk;
  // The estimator drops the symbol LSBs below CPR_W, and the products keep their used bits only
  /* verilator lint_off UNUSEDSIGNAL */
  input [W_SYM-1:0] sym_re;
  wire signed [W_SYM-1:0] sym_re;
  input [W_SYM-1:0] sym_im;
  wire signed [W_SYM-1:0] sym_im;
  input wire [CPR_W-1:0] mask_s1;
  input wire [CPR_W-1:0] mask_s2;
  input wire [CPR_W-1:0] limit_s2;
  input wire [1:0] shift_s2;
  input wire [W_Z-1:0] zmask_s3;
  output [W_TERM-1:0] term_p;
  reg signed [W_TERM-1:0] term_p;
  output [W_TERM-1:0] term_q;
  reg signed [W_TERM-1:0] term_q;

  localparam [CPR_W-1:0] MOST_NEGATIVE = {1'b1, {(CPR_W - 1) {1'b0}}};

  wire [CPR_W-1:0] low_bit;
  reg [CPR_W-1:0] cut_re;
  reg [CPR_W-1:0] cut_im;
  reg [CPR_W-1:0] abs_re;
  reg [CPR_W-1:0] abs_im;
  wire signed [CPR_W-1:0] re_s1;
  wire signed [CPR_W-1:0] im_s1;
  wire [CPR_W-1:0] abs_re_s1;
  wire [CPR_W-1:0] abs_im_s1;
  reg [CPR_W-1:0] mag_re_first;
  reg [CPR_W-1:0] mag_im_first;
  reg inner;
  reg signed [W_LIFT-1:0] lift_re;
  reg signed [W_LIFT-1:0] lift_im;
  reg [W_LIFT:0] lift_sum;
  reg [W_LIFT:0] lift_diff;
  wire signed [W_LIFT-1:0] re_s2;
  wire signed [W_LIFT-1:0] im_s2;
  wire signed [W_LIFT:0] sum_s2;
  wire signed [W_LIFT:0] diff_s2;
  reg signed [2*W_LIFT+1:0] square_diff;
  reg signed [2*W_LIFT-1:0] product_uv;
  reg [W_Z-1:0] z_re;
  reg [W_Z-1:0] z_im;
  wire signed [W_Z-1:0] z_re_s3;
  wire signed [W_Z-1:0] z_im_s3;
  reg signed [W_PROD-1:0] re_re_s4;
  reg signed [W_PROD-1:0] im_im_s4;
  reg signed [W_PROD-1:0] re_im_s4;
  wire signed [W_PROD:0] var_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cut to the estimator width and mask
  assign low_bit = mask_s1 & ~(mask_s1 << 1);

  always @(*) begin
    cut_re = sym_re[W_SYM-1-:CPR_W] & mask_s1;
    cut_im = sym_im[W_SYM-1-:CPR_W] & mask_s1;
    if (cut_re == MOST_NEGATIVE) cut_re = cut_re | low_bit;
    if (cut_im == MOST_NEGATIVE) cut_im = cut_im | low_bit;
    abs_re = cut_re[CPR_W-1] ? -cut_re : cut_re;
    abs_im = cut_im[CPR_W-1] ? -cut_im : cut_im;
  end

  msl_cpr_gated_reg #(
      .W(CPR_W)
  ) u_re_s1 (
      .clk (clk),
      .mask(mask_s1),
      .d   (cut_re),
      .q   (re_s1)
  );

  msl_cpr_gated_reg #(
      .W(CPR_W)
  ) u_im_s1 (
      .clk (clk),
      .mask(mask_s1),
      .d   (cut_im),
      .q   (im_s1)
  );

  msl_cpr_gated_reg #(
      .W(CPR_W)
  ) u_abs_re_s1 (
      .clk (clk),
      .mask(mask_s1),
      .d   (abs_re),
      .q   (abs_re_s1)
  );

  msl_cpr_gated_reg #(
      .W(CPR_W)
  ) u_abs_im_s1 (
      .clk (clk),
      .mask(mask_s1),
      .d   (abs_im),
      .q   (abs_im_s1)
  );

  // Scale the inner ring
  always @(*) begin
    mag_re_first = abs_re_s1 + {1'b0, abs_im_s1[CPR_W-1:1]};
    mag_im_first = abs_im_s1 + {1'b0, abs_re_s1[CPR_W-1:1]};
    inner = (mag_re_first < limit_s2) && (mag_im_first < limit_s2);
    lift_re = {re_s1[CPR_W-1], re_s1};
    lift_im = {im_s1[CPR_W-1], im_s1};
    if (inner) begin
      lift_re = lift_re <<< shift_s2;
      lift_im = lift_im <<< shift_s2;
    end
    lift_sum  = {lift_re[W_LIFT-1], lift_re} + {lift_im[W_LIFT-1], lift_im};
    lift_diff = {lift_re[W_LIFT-1], lift_re} - {lift_im[W_LIFT-1], lift_im};
  end

  msl_cpr_gated_reg #(
      .W(W_LIFT)
  ) u_re_s2 (
      .clk (clk),
      .mask({1'b1, mask_s2}),
      .d   (lift_re),
      .q   (re_s2)
  );

  msl_cpr_gated_reg #(
      .W(W_LIFT)
  ) u_im_s2 (
      .clk (clk),
      .mask({1'b1, mask_s2}),
      .d   (lift_im),
      .q   (im_s2)
  );

  msl_cpr_gated_reg #(
      .W(W_LIFT + 1)
  ) u_sum_s2 (
      .clk (clk),
      .mask({2'b11, mask_s2}),
      .d   (lift_sum),
      .q   (sum_s2)
  );

  msl_cpr_gated_reg #(
      .W(W_LIFT + 1)
  ) u_diff_s2 (
      .clk (clk),
      .mask({2'b11, mask_s2}),
      .d   (lift_diff),
      .q   (diff_s2)
  );

  // Square the symbol
  always @(*) begin
    square_diff = sum_s2 * diff_s2;
    product_uv = re_s2 * im_s2;
    z_re = square_diff[W_Z+1:2] & zmask_s3;
    z_im = product_uv[W_Z:1] & zmask_s3;
  end

  msl_cpr_gated_reg #(
      .W(W_Z)
  ) u_z_re_s3 (
      .clk (clk),
      .mask(zmask_s3),
      .d   (z_re),
      .q   (z_re_s3)
  );

  msl_cpr_gated_reg #(
      .W(W_Z)
  ) u_z_im_s3 (
      .clk (clk),
      .mask(zmask_s3),
      .d   (z_im),
      .q   (z_im_s3)
  );

  // Form the covariance products
  always @(posedge clk) begin
    re_re_s4 <= z_re_s3 * z_re_s3;
    im_im_s4 <= z_im_s3 * z_im_s3;
    re_im_s4 <= z_re_s3 * z_im_s3;
  end

  assign var_diff = re_re_s4 - im_im_s4;

  always @(posedge clk) begin
    term_p <= var_diff[SH+W_TERM-1:SH];
    term_q <= re_im_s4[SH-1+W_TERM-1:SH-1];
  end

endmodule
