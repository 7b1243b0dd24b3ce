// Pilot correlation and power sums

module msl_frame_pevm (
    clk,
    frm_raw,
    frm_fixed,
    frm_ref,
    frm_pevm_corr,
    frm_pevm_pow
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer TREE_TERMS = 4;
  localparam integer W_SQUARE = 2 * W_SYM - 1;
  localparam integer W_POW_TERM = W_SQUARE + 2;
  localparam integer W_CORR_TERM = W_SYM + 2;
  localparam integer W_PILOTS = SUB_BLOCKS * 2 * W_SYM;

  input wire clk;
  input wire [W_PILOTS-1:0] frm_raw;
  input wire [W_PILOTS-1:0] frm_fixed;
  input wire [2*SUB_BLOCKS-1:0] frm_ref;
  output wire [W_PEVM_CORR-1:0] frm_pevm_corr;
  output wire [W_PEVM_POW-1:0] frm_pevm_pow;

  reg [TREE_TERMS*W_POW_TERM-1:0] pow_s2;
  reg [TREE_TERMS*W_CORR_TERM-1:0] corr_s2;
  wire [TREE_TERMS*W_POW_TERM-1:0] pow_next;
  wire [TREE_TERMS*W_CORR_TERM-1:0] corr_next;

  genvar sub;
  generate
    for (sub = 0; sub < TREE_TERMS; sub = sub + 1) begin : g_pilot
      if (sub < SUB_BLOCKS) begin : g_used
        wire signed [W_SYM-1:0] raw_re = frm_raw[2*sub*W_SYM+:W_SYM];
        wire signed [W_SYM-1:0] raw_im = frm_raw[(2*sub+1)*W_SYM+:W_SYM];
        wire signed [W_SYM-1:0] fixed_re = frm_fixed[2*sub*W_SYM+:W_SYM];
        wire signed [W_SYM-1:0] fixed_im = frm_fixed[(2*sub+1)*W_SYM+:W_SYM];
        wire [W_SQUARE-1:0] product_re = raw_re * raw_re;
        wire [W_SQUARE-1:0] product_im = raw_im * raw_im;
        wire signed [W_SYM:0] wide_re = {fixed_re[W_SYM-1], fixed_re};
        wire signed [W_SYM:0] wide_im = {fixed_im[W_SYM-1], fixed_im};
        wire signed [W_SYM:0] signed_re = frm_ref[2*sub] ? -wide_re : wide_re;
        wire signed [W_SYM:0] signed_im = frm_ref[2*sub+1] ? -wide_im : wide_im;
        reg [W_SQUARE-1:0] square_re_s1;
        reg [W_SQUARE-1:0] square_im_s1;

        // Square the pilot as it arrived
        always @(posedge clk) begin
          square_re_s1 <= product_re;
          square_im_s1 <= product_im;
        end

        // Power and correlation against the pilot signs
        assign pow_next[sub*W_POW_TERM+:W_POW_TERM] =
            {2'b00, square_re_s1} + {2'b00, square_im_s1};
        assign corr_next[sub*W_CORR_TERM+:W_CORR_TERM] =
            {signed_re[W_SYM], signed_re} + {signed_im[W_SYM], signed_im};
      end else begin : g_pad
        assign pow_next[sub*W_POW_TERM+:W_POW_TERM] = {W_POW_TERM{1'b0}};
        assign corr_next[sub*W_CORR_TERM+:W_CORR_TERM] = {W_CORR_TERM{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    pow_s2  <= pow_next;
    corr_s2 <= corr_next;
  end

  // Sum over the sub-blocks in two levels for every build
  msl_add_tree #(
      .N    (TREE_TERMS),
      .W_IN (W_POW_TERM),
      .W_OUT(W_PEVM_POW)
  ) u_pow (
      .clk  (clk),
      .terms(pow_s2),
      .total(frm_pevm_pow)
  );

  msl_add_tree #(
      .N    (TREE_TERMS),
      .W_IN (W_CORR_TERM),
      .W_OUT(W_PEVM_CORR)
  ) u_corr (
      .clk  (clk),
      .terms(corr_s2),
      .total(frm_pevm_corr)
  );

endmodule
