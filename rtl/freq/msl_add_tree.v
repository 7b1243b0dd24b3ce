// Pipelined adder tree

module msl_add_tree (
    clk,
    terms,
    total
);

  parameter integer N = 32;
  parameter integer W_IN = 20;
  parameter integer W_OUT = 25;
  // Levels added in the last register stage (1 to LEVELS), for a latency of LEVELS - LAST_LEVELS + 1
  parameter integer LAST_LEVELS = 1;

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam integer NODES = 1 << LEVELS;
  // Levels of one two-input add per stage
  localparam integer PAIR_LEVELS = (LAST_LEVELS > 1) ? LEVELS - LAST_LEVELS : LEVELS;
  localparam integer LAST_NODES = 1 << LAST_LEVELS;

  input wire clk;
  input wire [N*W_IN-1:0] terms;
  output [W_OUT-1:0] total;
  wire signed [W_OUT-1:0] total;

  wire [NODES*W_OUT-1:0] leaves;

  genvar node;
  genvar level;

  // Sign-extend and pad the leaves
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_leaf
      if (node < N) begin : g_term
        assign leaves[node*W_OUT+:W_OUT] = {
          {(W_OUT - W_IN) {terms[node*W_IN+W_IN-1]}}, terms[node*W_IN+:W_IN]
        };
      end else begin : g_pad
        assign leaves[node*W_OUT+:W_OUT] = {W_OUT{1'b0}};
      end
    end
  endgenerate

  // Add one level per stage, then the last levels in one stage
  generate
    for (level = 0; level < PAIR_LEVELS; level = level + 1) begin : g_level
      localparam integer WIDTH = NODES >> (level + 1);
      wire [2*WIDTH*W_OUT-1:0] inputs;
      reg  [  WIDTH*W_OUT-1:0] sums;

      if (level == 0) begin : g_first
        assign inputs = leaves;
      end else begin : g_next
        assign inputs = g_level[level-1].sums;
      end

      for (node = 0; node < WIDTH; node = node + 1) begin : g_node
        always @(posedge clk) begin
          sums[node*W_OUT+:W_OUT] <= inputs[2*node*W_OUT+:W_OUT] + inputs[(2*node+1)*W_OUT+:W_OUT];
        end
      end
    end

    if (LAST_LEVELS <= 1) begin : g_last_pair
      assign total = g_level[LEVELS-1].sums[W_OUT-1:0];
    end else begin : g_last_wide
      wire    [LAST_NODES*W_OUT-1:0] inputs;
      reg     [           W_OUT-1:0] wide_sum;
      reg     [           W_OUT-1:0] sums;
      integer                        term;

      if (PAIR_LEVELS == 0) begin : g_first
        assign inputs = leaves;
      end else begin : g_next
        assign inputs = g_level[PAIR_LEVELS-1].sums;
      end

      always @(*) begin
        wide_sum = {W_OUT{1'b0}};
        for (term = 0; term < LAST_NODES; term = term + 1) begin
          wide_sum = wide_sum + inputs[term*W_OUT+:W_OUT];
        end
      end

      always @(posedge clk) sums <= wide_sum;

      assign total = sums;
    end
  endgenerate

endmodule
