// Tap gradient and step

module msl_eq_grad (
    clk,
    err,
    smp,
    mu,
    delta
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_PROD = W_ERR + W_SMP;
  localparam integer W_GRAD = 28;
  localparam integer W_ACC = 32;
  localparam integer MU_BASE = 12;
  localparam integer W_WIDE = W_GRAD + MU_BASE;

  input wire clk;
  input wire [G*2*W_ERR-1:0] err;
  input wire [G*2*W_SMP-1:0] smp;
  input wire [3:0] mu;
  output reg [2*W_ACC-1:0] delta;

  wire [G*W_PROD-1:0] prod_rr_s1;
  wire [G*W_PROD-1:0] prod_ii_s1;
  wire [G*W_PROD-1:0] prod_ir_s1;
  wire [G*W_PROD-1:0] prod_ri_s1;
  wire [W_GRAD-1:0] sum_rr;
  wire [W_GRAD-1:0] sum_ii;
  wire [W_GRAD-1:0] sum_ir;
  wire [W_GRAD-1:0] sum_ri;
  reg signed [W_GRAD-1:0] grad_re_s6;
  reg signed [W_GRAD-1:0] grad_im_s6;
  wire signed [W_WIDE-1:0] wide_re;
  wire signed [W_WIDE-1:0] wide_im;
  wire signed [W_WIDE-1:0] step_re;
  wire signed [W_WIDE-1:0] step_im;

  genvar sym;

  // Multiply errors by conjugate samples
  generate
    for (sym = 0; sym < G; sym = sym + 1) begin : g_sym
      msl_eq_cmul #(
          .W_A(W_ERR),
          .W_B(W_SMP)
      ) u_cmul (
          .clk    (clk),
          .a      (err[(2*sym)*W_ERR+:2*W_ERR]),
          .b      (smp[(2*sym)*W_SMP+:2*W_SMP]),
          .prod_rr(prod_rr_s1[sym*W_PROD+:W_PROD]),
          .prod_ii(prod_ii_s1[sym*W_PROD+:W_PROD]),
          .prod_ri(prod_ri_s1[sym*W_PROD+:W_PROD]),
          .prod_ir(prod_ir_s1[sym*W_PROD+:W_PROD])
      );
    end
  endgenerate

  // Sum over the symbols
  msl_eq_adder_tree #(
      .N    (G),
      .W_IN (W_PROD),
      .W_OUT(W_GRAD)
  ) u_tree_rr (
      .clk  (clk),
      .terms(prod_rr_s1),
      .sum  (sum_rr)
  );

  msl_eq_adder_tree #(
      .N    (G),
      .W_IN (W_PROD),
      .W_OUT(W_GRAD)
  ) u_tree_ii (
      .clk  (clk),
      .terms(prod_ii_s1),
      .sum  (sum_ii)
  );

  msl_eq_adder_tree #(
      .N    (G),
      .W_IN (W_PROD),
      .W_OUT(W_GRAD)
  ) u_tree_ir (
      .clk  (clk),
      .terms(prod_ir_s1),
      .sum  (sum_ir)
  );

  msl_eq_adder_tree #(
      .N    (G),
      .W_IN (W_PROD),
      .W_OUT(W_GRAD)
  ) u_tree_ri (
      .clk  (clk),
      .terms(prod_ri_s1),
      .sum  (sum_ri)
  );

  // Combine the trees
  always @(posedge clk) begin
    grad_re_s6 <= $signed(sum_rr + sum_ii);
    grad_im_s6 <= $signed(sum_ir - sum_ri);
  end

  // Scale by the step size and saturate
  assign wide_re = $signed({grad_re_s6, {MU_BASE{1'b0}}});
  assign wide_im = $signed({grad_im_s6, {MU_BASE{1'b0}}});
  assign step_re = wide_re >>> mu;
  assign step_im = wide_im >>> mu;

  always @(posedge clk) begin
    if (step_re[W_WIDE-1:W_ACC-1] != {(W_WIDE - W_ACC + 1) {step_re[W_WIDE-1]}}) begin
      delta[W_ACC-1:0] <= {step_re[W_WIDE-1], {(W_ACC - 1) {~step_re[W_WIDE-1]}}};
    end else begin
      delta[W_ACC-1:0] <= step_re[W_ACC-1:0];
    end
    if (step_im[W_WIDE-1:W_ACC-1] != {(W_WIDE - W_ACC + 1) {step_im[W_WIDE-1]}}) begin
      delta[2*W_ACC-1:W_ACC] <= {step_im[W_WIDE-1], {(W_ACC - 1) {~step_im[W_WIDE-1]}}};
    end else begin
      delta[2*W_ACC-1:W_ACC] <= step_im[W_ACC-1:0];
    end
  end

endmodule
