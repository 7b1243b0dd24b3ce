// Equalizer output lane

module msl_eq_lane (
    clk,
    rst_n,
    out_en,
    taps,
    win_x,
    win_y,
    lane_x,
    lane_y
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer T = EQ_TAPS;
  localparam integer TERMS = 2 * T;
  localparam integer W_PROD = W_SMP + W_TAP;
  localparam integer W_ACC = 32;
  localparam integer FRAC = W_TAP - 2;
  localparam integer W_TAP_BUS = 4 * T * 2 * W_TAP;
  localparam integer W_WIN = T * 2 * W_SMP;

  input wire clk;
  input wire rst_n;
  input wire out_en;
  input wire [W_TAP_BUS-1:0] taps;
  input wire [W_WIN-1:0] win_x;
  input wire [W_WIN-1:0] win_y;
  output reg [2*W_SYM-1:0] lane_x;
  output reg [2*W_SYM-1:0] lane_y;

  // Keep one copy of the lane in the simulation model
  /* verilator no_inline_module */

  genvar row;
  genvar term;

  generate
    for (row = 0; row < 2; row = row + 1) begin : g_row
      wire [TERMS*W_PROD-1:0] prod_rr_s1;
      wire [TERMS*W_PROD-1:0] prod_ii_s1;
      wire [TERMS*W_PROD-1:0] prod_ri_s1;
      wire [TERMS*W_PROD-1:0] prod_ir_s1;
      wire [W_ACC-1:0] sum_rr;
      wire [W_ACC-1:0] sum_ii;
      wire [W_ACC-1:0] sum_ri;
      wire [W_ACC-1:0] sum_ir;
      reg signed [W_ACC-1:0] acc_re_s7;
      reg signed [W_ACC-1:0] acc_im_s7;
      /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
      wire signed [W_ACC-1:0] round_re;
      wire signed [W_ACC-1:0] round_im;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [W_ACC-FRAC-1:0] scaled_re;
      wire signed [W_ACC-FRAC-1:0] scaled_im;
      reg [W_SYM-1:0] sym_re;
      reg [W_SYM-1:0] sym_im;

      // Multiply taps by samples
      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam integer FIR = 2 * row + ((term >= T) ? 1 : 0);
        localparam integer TAP = (term >= T) ? term - T : term;
        localparam integer WIN = T - 1 - TAP;

        wire [2*W_SMP-1:0] smp;

        if (term < T) begin : g_from_x
          assign smp = win_x[(2*WIN)*W_SMP+:2*W_SMP];
        end else begin : g_from_y
          assign smp = win_y[(2*WIN)*W_SMP+:2*W_SMP];
        end

        msl_eq_cmul #(
            .W_A(W_TAP),
            .W_B(W_SMP)
        ) u_cmul (
            .clk    (clk),
            .a      (taps[(FIR*T+TAP)*2*W_TAP+:2*W_TAP]),
            .b      (smp),
            .prod_rr(prod_rr_s1[term*W_PROD+:W_PROD]),
            .prod_ii(prod_ii_s1[term*W_PROD+:W_PROD]),
            .prod_ri(prod_ri_s1[term*W_PROD+:W_PROD]),
            .prod_ir(prod_ir_s1[term*W_PROD+:W_PROD])
        );
      end

      // Sum the products
      msl_eq_adder_tree #(
          .N    (TERMS),
          .W_IN (W_PROD),
          .W_OUT(W_ACC)
      ) u_tree_rr (
          .clk  (clk),
          .terms(prod_rr_s1),
          .sum  (sum_rr)
      );

      msl_eq_adder_tree #(
          .N    (TERMS),
          .W_IN (W_PROD),
          .W_OUT(W_ACC)
      ) u_tree_ii (
          .clk  (clk),
          .terms(prod_ii_s1),
          .sum  (sum_ii)
      );

      msl_eq_adder_tree #(
          .N    (TERMS),
          .W_IN (W_PROD),
          .W_OUT(W_ACC)
      ) u_tree_ri (
          .clk  (clk),
          .terms(prod_ri_s1),
          .sum  (sum_ri)
      );

      msl_eq_adder_tree #(
          .N    (TERMS),
          .W_IN (W_PROD),
          .W_OUT(W_ACC)
      ) u_tree_ir (
          .clk  (clk),
          .terms(prod_ir_s1),
          .sum  (sum_ir)
      );

      // Combine the trees
      always @(posedge clk) begin
        acc_re_s7 <= $signed(sum_rr - sum_ii);
        acc_im_s7 <= $signed(sum_ri + sum_ir);
      end

      // Round half up and saturate
      assign round_re  = acc_re_s7 + (1 <<< (FRAC - 1));
      assign round_im  = acc_im_s7 + (1 <<< (FRAC - 1));
      assign scaled_re = $signed(round_re[W_ACC-1:FRAC]);
      assign scaled_im = $signed(round_im[W_ACC-1:FRAC]);

      always @(*) begin
        if (scaled_re[W_ACC-FRAC-1:W_SYM-1] != {(W_ACC - FRAC - W_SYM + 1) {scaled_re[W_ACC-FRAC-1]}}) begin
          sym_re = {scaled_re[W_ACC-FRAC-1], {(W_SYM - 1) {~scaled_re[W_ACC-FRAC-1]}}};
        end else begin
          sym_re = scaled_re[W_SYM-1:0];
        end
        if (scaled_im[W_ACC-FRAC-1:W_SYM-1] != {(W_ACC - FRAC - W_SYM + 1) {scaled_im[W_ACC-FRAC-1]}}) begin
          sym_im = {scaled_im[W_ACC-FRAC-1], {(W_SYM - 1) {~scaled_im[W_ACC-FRAC-1]}}};
        end else begin
          sym_im = scaled_im[W_SYM-1:0];
        end
      end
    end
  endgenerate

  // Register the lane outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_x <= {(2 * W_SYM) {1'b0}};
      lane_y <= {(2 * W_SYM) {1'b0}};
    end else if (out_en) begin
      lane_x <= {g_row[0].sym_im, g_row[0].sym_re};
      lane_y <= {g_row[1].sym_im, g_row[1].sym_re};
    end else begin
      lane_x <= {(2 * W_SYM) {1'b0}};
      lane_y <= {(2 * W_SYM) {1'b0}};
    end
  end

endmodule
