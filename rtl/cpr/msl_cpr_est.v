// PCPE phase estimate of one polarization

module msl_cpr_est (
    clk,
    rst_n,
    sym,
    mask_s1,
    mask_s2,
    limit_s2,
    shift_s2,
    zmask_s3,
    sum_valid,
    sum_epoch,
    sum_size,
    unwrap_valid,
    phase,
    cosine,
    sine
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_Z = 2 * CPR_W;
  localparam integer W_TERM = 23;
  localparam integer W_SUB = W_TERM + 5;
  localparam integer W_WIN = W_SUB + 3;
  localparam integer W_ANG = 18;
  localparam integer N_IT = 10;

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] sym;
  input wire [CPR_W-1:0] mask_s1;
  input wire [CPR_W-1:0] mask_s2;
  input wire [CPR_W-1:0] limit_s2;
  input wire [1:0] shift_s2;
  input wire [W_Z-1:0] zmask_s3;
  input wire sum_valid;
  input wire sum_epoch;
  input wire [W_CPR_A-1:0] sum_size;
  input wire unwrap_valid;
  output wire [SUB_BLOCKS*W_PH-1:0] phase;
  output wire [SUB_BLOCKS*16-1:0] cosine;
  output wire [SUB_BLOCKS*16-1:0] sine;

  wire [P*W_TERM-1:0] terms_p;
  wire [P*W_TERM-1:0] terms_q;
  wire [SUB_BLOCKS*W_SUB-1:0] sub_p;
  wire [SUB_BLOCKS*W_SUB-1:0] sub_q;
  wire [SUB_BLOCKS*W_WIN-1:0] win_p;
  wire [SUB_BLOCKS*W_WIN-1:0] win_q;
  wire [SUB_BLOCKS*W_ANG-1:0] angle;

  genvar lane;
  genvar sub;

  // Covariance terms per symbol
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      msl_cpr_cov u_cov (
          .clk     (clk),
          .sym_re  (sym[2*lane*W_SYM+:W_SYM]),
          .sym_im  (sym[(2*lane+1)*W_SYM+:W_SYM]),
          .mask_s1 (mask_s1),
          .mask_s2 (mask_s2),
          .limit_s2(limit_s2),
          .shift_s2(shift_s2),
          .zmask_s3(zmask_s3),
          .term_p  (terms_p[lane*W_TERM+:W_TERM]),
          .term_q  (terms_q[lane*W_TERM+:W_TERM])
      );
    end
  endgenerate

  // Sub-block sums
  generate
    for (sub = 0; sub < SUB_BLOCKS; sub = sub + 1) begin : g_sub
      msl_add_tree #(
          .N    (SUB_LEN),
          .W_IN (W_TERM),
          .W_OUT(W_SUB)
      ) u_sum_p (
          .clk  (clk),
          .terms(terms_p[sub*SUB_LEN*W_TERM+:SUB_LEN*W_TERM]),
          .total(sub_p[sub*W_SUB+:W_SUB])
      );

      msl_add_tree #(
          .N    (SUB_LEN),
          .W_IN (W_TERM),
          .W_OUT(W_SUB)
      ) u_sum_q (
          .clk  (clk),
          .terms(terms_q[sub*SUB_LEN*W_TERM+:SUB_LEN*W_TERM]),
          .total(sub_q[sub*W_SUB+:W_SUB])
      );
    end
  endgenerate

  // Window sums
  msl_cpr_window #(
      .W_SUB(W_SUB),
      .W_WIN(W_WIN)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .sub_p     (sub_p),
      .sub_q     (sub_q),
      .blk_valid (sum_valid),
      .blk_epoch (sum_epoch),
      .blk_size  (sum_size),
      .next_phase({(SUB_BLOCKS * W_PH) {1'b0}}),
      .win_p     (win_p),
      .win_q     (win_q)
  );

  // Principal axis angle
  generate
    for (sub = 0; sub < SUB_BLOCKS; sub = sub + 1) begin : g_axis
      msl_cordic #(
          .W_IN(W_WIN),
          .N_IT(N_IT)
      ) u_cordic (
          .clk  (clk),
          .in_x (win_p[sub*W_WIN+:W_WIN]),
          .in_y (win_q[sub*W_WIN+:W_WIN]),
          .angle(angle[sub*W_ANG+:W_ANG])
      );
    end
  endgenerate

  // Unwrap and read the phasor
  msl_cpr_unwrap u_unwrap (
      .clk      (clk),
      .rst_n    (rst_n),
      .angle    (angle),
      .blk_valid(unwrap_valid),
      .phase    (phase),
      .cosine   (cosine),
      .sine     (sine)
  );

endmodule
