// Godard timing error detector

module msl_cdc_ted (
    clk,
    rolloff_x,
    rolloff_y,
    ted
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_CPLX = 32;
  localparam integer W_TERM = 33;
  localparam integer W_SUM = 40;
  localparam integer HALF_WIDTH = (P + 9) / 10 + 11;
  localparam integer PAIRS = 2 * HALF_WIDTH + 1;
  localparam integer W_BAND = 2 * PAIRS * W_CPLX;
  localparam integer TERMS = 2 * PAIRS;
  localparam integer LEVELS = $clog2(TERMS);
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer FRAC = 10;
  localparam signed [W_SUM-1:0] ROUND = 1 <<< (FRAC - 1);
  localparam signed [W_TED-1:0] TED_MAX = {1'b0, {(W_TED - 1) {1'b1}}};
  localparam signed [W_TED-1:0] TED_MIN = {1'b1, {(W_TED - 1) {1'b0}}};

  input wire clk;
  input wire [W_BAND-1:0] rolloff_x;
  input wire [W_BAND-1:0] rolloff_y;
  output reg signed [W_TED-1:0] ted;

  wire [2*W_BAND-1:0] bands = {rolloff_y, rolloff_x};
  wire [(2*LEAVES-1)*W_SUM-1:0] node;

  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
  function signed [W_TED-1:0] clamp;
    input signed [W_SUM-1:0] value;
    reg signed [W_SUM-1:0] rounded;
    reg [W_SUM-FRAC-W_TED:0] upper;
    begin
      rounded = value + ROUND;
      upper   = rounded[W_SUM-1:FRAC+W_TED-1];
      if (&upper || ~|upper) clamp = rounded[FRAC+W_TED-1:FRAC];
      else if (upper[W_SUM-FRAC-W_TED]) clamp = TED_MIN;
      else clamp = TED_MAX;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar pair;
  genvar leaf;
  genvar level;
  genvar index;

  // Bin pair terms, x then y polarization
  generate
    for (pair = 0; pair < TERMS; pair = pair + 1) begin : g_term
      localparam integer POL_Y = (pair >= PAIRS) ? 1 : 0;
      localparam integer OFFSET = pair - POL_Y * PAIRS;
      localparam integer LOWER = POL_Y * W_BAND + OFFSET * W_CPLX;
      localparam integer UPPER = POL_Y * W_BAND + (PAIRS + OFFSET) * W_CPLX;
      wire signed [W_TERM-1:0] term;

      msl_cdc_ted_term u_term (
          .clk      (clk),
          .lower_bin(bands[LOWER+:W_CPLX]),
          .upper_bin(bands[UPPER+:W_CPLX]),
          .term     (term)
      );

      assign node[(LEAVES-1+pair)*W_SUM+:W_SUM] = {{(W_SUM - W_TERM) {term[W_TERM-1]}}, term};
    end

    for (leaf = TERMS; leaf < LEAVES; leaf = leaf + 1) begin : g_pad
      assign node[(LEAVES-1+leaf)*W_SUM+:W_SUM] = {W_SUM{1'b0}};
    end
  endgenerate

  // Adder tree, one level per cycle, node 0 is the root
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (index = (1 << level) - 1; index < (2 << level) - 1; index = index + 1) begin : g_node
        reg signed [W_SUM-1:0] sum;

        always @(posedge clk) begin
          sum <= $signed(node[(2*index+1)*W_SUM+:W_SUM]) + $signed(node[(2*index+2)*W_SUM+:W_SUM]);
        end

        assign node[index*W_SUM+:W_SUM] = sum;
      end
    end
  endgenerate

  // Scale to the output word
  always @(posedge clk) begin
    ted <= clamp(node[W_SUM-1:0]);
  end

endmodule
