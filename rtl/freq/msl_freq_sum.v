// Block sum of differential products

module msl_freq_sum (
    clk,
    pairs,
    sum_re,
    sum_im
);

  parameter integer PAIRS = 30;
  // Tree levels added in its last register stage, one less cycle for each past the first
  parameter integer LAST_LEVELS = 1;

  localparam integer W_DIFF = 20;
  localparam integer W_BLOCK = 26;
  localparam integer LEAVES = 32;
  // Past 32 pairs two products share a leaf, so the tree keeps its depth
  localparam integer PER_LEAF = (PAIRS > LEAVES) ? 2 : 1;
  localparam integer W_LEAF = W_DIFF + PER_LEAF - 1;

  input wire clk;
  input wire [PAIRS*2*W_DIFF-1:0] pairs;
  output [W_BLOCK-1:0] sum_re;
  wire signed [W_BLOCK-1:0] sum_re;
  output [W_BLOCK-1:0] sum_im;
  wire signed [W_BLOCK-1:0] sum_im;

  wire [LEAVES*PER_LEAF*2*W_DIFF-1:0] padded;
  wire [LEAVES*W_LEAF-1:0] terms_re;
  wire [LEAVES*W_LEAF-1:0] terms_im;

  genvar pair;
  genvar leaf;

  // Pad to a fixed depth
  generate
    for (pair = 0; pair < LEAVES * PER_LEAF; pair = pair + 1) begin : g_pair
      if (pair < PAIRS) begin : g_used
        assign padded[2*pair*W_DIFF+:2*W_DIFF] = pairs[2*pair*W_DIFF+:2*W_DIFF];
      end else begin : g_pad
        assign padded[2*pair*W_DIFF+:2*W_DIFF] = {(2 * W_DIFF) {1'b0}};
      end
    end
  endgenerate

  // Split the parts, adding neighbours where two share a leaf
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (PER_LEAF == 2) begin : g_shared
        wire signed [W_DIFF-1:0] first_re = padded[4*leaf*W_DIFF+:W_DIFF];
        wire signed [W_DIFF-1:0] first_im = padded[(4*leaf+1)*W_DIFF+:W_DIFF];
        wire signed [W_DIFF-1:0] second_re = padded[(4*leaf+2)*W_DIFF+:W_DIFF];
        wire signed [W_DIFF-1:0] second_im = padded[(4*leaf+3)*W_DIFF+:W_DIFF];

        assign terms_re[leaf*W_LEAF+:W_LEAF] = {first_re[W_DIFF-1], first_re} +
            {second_re[W_DIFF-1], second_re};
        assign terms_im[leaf*W_LEAF+:W_LEAF] = {first_im[W_DIFF-1], first_im} +
            {second_im[W_DIFF-1], second_im};
      end else begin : g_single
        assign terms_re[leaf*W_LEAF+:W_LEAF] = padded[2*leaf*W_DIFF+:W_DIFF];
        assign terms_im[leaf*W_LEAF+:W_LEAF] = padded[(2*leaf+1)*W_DIFF+:W_DIFF];
      end
    end
  endgenerate

  msl_add_tree #(
      .N          (LEAVES),
      .W_IN       (W_LEAF),
      .W_OUT      (W_BLOCK),
      .LAST_LEVELS(LAST_LEVELS)
  ) u_tree_re (
      .clk  (clk),
      .terms(terms_re),
      .total(sum_re)
  );

  msl_add_tree #(
      .N          (LEAVES),
      .W_IN       (W_LEAF),
      .W_OUT      (W_BLOCK),
      .LAST_LEVELS(LAST_LEVELS)
  ) u_tree_im (
      .clk  (clk),
      .terms(terms_im),
      .total(sum_im)
  );

endmodule
