// Max-log LLRs of one symbol

module msl_demap_llr (
    clk,
    dmp_re_s1,
    dmp_im_s1,
    dmp_fmt_c2,
    dmp_fmt_c3,
    dmp_member_c4,
    dmp_scale_c7,
    dmp_llr
);

  /* verilator no_inline_module */

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer POINTS = FMT_SUPPORT[3] ? 64 : 32;
  localparam integer SETS = 2 * LLR_SLOTS;
  localparam integer COORDS = 8;
  localparam integer W_MET = 16;
  localparam integer W_DELTA = W_MET + 1;
  localparam integer W_PROD = W_DELTA + W_DMP_SCALE;
  localparam integer ROUND_SHIFT = 10;
  localparam integer LLR_MAX = 7;

  input wire clk;
  input wire [W_SYM-1:0] dmp_re_s1;
  input wire [W_SYM-1:0] dmp_im_s1;
  input wire [1:0] dmp_fmt_c2;
  input wire [1:0] dmp_fmt_c3;
  input wire [SETS*POINTS-1:0] dmp_member_c4;
  input wire [W_DMP_SCALE-1:0] dmp_scale_c7;
  output reg [LLR_SLOTS*W_LLR-1:0] dmp_llr;

  // Grid unit times c*c for |c| = 1, 3, 5, 7
  function automatic signed [W_MET-1:0] grid_energy;
    input [1:0] fmt;
    input integer magnitude;
    integer grid;
    /* verilator lint_off UNUSEDSIGNAL */  // grid energies stay below 2^11
    integer energy;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (fmt)
        FMT_QPSK:  grid = GRID_QPSK;
        FMT_QAM16: grid = GRID_QAM16;
        FMT_QAM32: grid = GRID_QAM32;
        default:   grid = GRID_QAM64;
      endcase
      energy = grid * magnitude * magnitude;
      grid_energy = energy[W_MET-1:0];
    end
  endfunction

  // Coordinate index (c + 7) / 2 of point n, axis 0 for u and 1 for v
  function automatic integer coord_index;
    input integer fmt;
    input integer point_index;
    input integer axis;
    integer row;
    integer column;
    integer side;
    begin
      side = (fmt == 0) ? 2 : (fmt == 1) ? 4 : 8;
      row = point_index / side;
      column = point_index % side;
      if (fmt == 2) begin
        if (point_index < 4) begin
          row = 0;
          column = point_index + 1;
        end else if (point_index < 28) begin
          row = (point_index - 4) / 6 + 1;
          column = (point_index - 4) % 6;
        end else begin
          row = 5;
          column = point_index - 27;
        end
        side = 6;
      end
      coord_index = ((axis == 0) ? column : row) + (8 - side) / 2;
    end
  endfunction

  // Products 2y, 6y, 10y and 14y
  reg signed  [W_MET-1:0] prod_re_s2[0:COORDS/2-1];
  reg signed  [W_MET-1:0] prod_im_s2[0:COORDS/2-1];
  wire signed [W_MET-1:0] re_ext;
  wire signed [W_MET-1:0] im_ext;

  assign re_ext = {{(W_MET - W_SYM) {dmp_re_s1[W_SYM-1]}}, dmp_re_s1};
  assign im_ext = {{(W_MET - W_SYM) {dmp_im_s1[W_SYM-1]}}, dmp_im_s1};

  always @(posedge clk) begin
    prod_re_s2[0] <= re_ext <<< 1;
    prod_re_s2[1] <= (re_ext <<< 2) + (re_ext <<< 1);
    prod_re_s2[2] <= (re_ext <<< 3) + (re_ext <<< 1);
    prod_re_s2[3] <= (re_ext <<< 4) - (re_ext <<< 1);
    prod_im_s2[0] <= im_ext <<< 1;
    prod_im_s2[1] <= (im_ext <<< 2) + (im_ext <<< 1);
    prod_im_s2[2] <= (im_ext <<< 3) + (im_ext <<< 1);
    prod_im_s2[3] <= (im_ext <<< 4) - (im_ext <<< 1);
  end

  // Axis terms G*c*c - 2*c*y for c = -7 to 7
  reg signed [W_MET-1:0] term_re_s3[0:COORDS-1];
  reg signed [W_MET-1:0] term_im_s3[0:COORDS-1];
  integer coord;

  always @(posedge clk) begin
    for (coord = 0; coord < COORDS / 2; coord = coord + 1) begin
      term_re_s3[COORDS/2+coord]   <= grid_energy(dmp_fmt_c2, 2 * coord + 1) - prod_re_s2[coord];
      term_re_s3[COORDS/2-1-coord] <= grid_energy(dmp_fmt_c2, 2 * coord + 1) + prod_re_s2[coord];
      term_im_s3[COORDS/2+coord]   <= grid_energy(dmp_fmt_c2, 2 * coord + 1) - prod_im_s2[coord];
      term_im_s3[COORDS/2-1-coord] <= grid_energy(dmp_fmt_c2, 2 * coord + 1) + prod_im_s2[coord];
    end
  end

  // Point metrics
  reg [POINTS*W_MET-1:0] metric_s4;
  integer point;

  always @(posedge clk) begin
    for (point = 0; point < POINTS; point = point + 1) begin
      case (dmp_fmt_c3)
        FMT_QPSK:
        metric_s4[point*W_MET+:W_MET] <= term_re_s3[coord_index(
            0, point%4, 0
        )] + term_im_s3[coord_index(
            0, point%4, 1
        )];
        FMT_QAM16:
        metric_s4[point*W_MET+:W_MET] <= term_re_s3[coord_index(
            1, point%16, 0
        )] + term_im_s3[coord_index(
            1, point%16, 1
        )];
        FMT_QAM32:
        metric_s4[point*W_MET+:W_MET] <= term_re_s3[coord_index(
            2, point%32, 0
        )] + term_im_s3[coord_index(
            2, point%32, 1
        )];
        default:
        metric_s4[point*W_MET+:W_MET] <= term_re_s3[coord_index(
            3, point, 0
        )] + term_im_s3[coord_index(
            3, point, 1
        )];
      endcase
    end
  end

  // Set minimums
  wire [SETS*W_MET-1:0] min_s6;

  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      msl_demap_set_min #(
          .POINTS(POINTS),
          .W_MET (W_MET)
      ) u_set_min (
          .clk          (clk),
          .dmp_metric_s4(metric_s4),
          .dmp_member_c4(dmp_member_c4[set*POINTS+:POINTS]),
          .dmp_min_s6   (min_s6[set*W_MET+:W_MET])
      );
    end
  endgenerate

  // Difference, scale, round half up and saturate
  localparam integer W_ROUNDED = W_PROD - ROUND_SHIFT + 1;
  localparam signed [W_PROD:0] HALF = 1 <<< (ROUND_SHIFT - 1);
  localparam integer LLR_MIN = -LLR_MAX;
  localparam signed [W_ROUNDED-1:0] UPPER = LLR_MAX[W_ROUNDED-1:0];
  localparam signed [W_ROUNDED-1:0] LOWER = LLR_MIN[W_ROUNDED-1:0];

  reg signed [W_DELTA-1:0] delta_s7[0:LLR_SLOTS-1];
  reg signed [W_PROD-1:0] prod_s8[0:LLR_SLOTS-1];
  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
  reg signed [W_PROD:0] biased;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [W_ROUNDED-1:0] rounded;
  reg [LLR_SLOTS*W_LLR-1:0] llr_next;
  integer slot_next;
  integer slot_reg;

  always @(posedge clk) begin
    for (slot_reg = 0; slot_reg < LLR_SLOTS; slot_reg = slot_reg + 1) begin
      delta_s7[slot_reg] <= {min_s6[(2*slot_reg+2)*W_MET-1], min_s6[(2*slot_reg+1)*W_MET+:W_MET]} -
          {min_s6[(2*slot_reg+1)*W_MET-1], min_s6[2*slot_reg*W_MET+:W_MET]};
      prod_s8[slot_reg] <= delta_s7[slot_reg] * $signed({1'b0, dmp_scale_c7});
    end
  end

  always @* begin
    biased  = {W_PROD + 1{1'b0}};
    rounded = {W_ROUNDED{1'b0}};
    for (slot_next = 0; slot_next < LLR_SLOTS; slot_next = slot_next + 1) begin
      biased  = {prod_s8[slot_next][W_PROD-1], prod_s8[slot_next]} + HALF;
      rounded = biased[W_PROD:ROUND_SHIFT];
      if (rounded > UPPER) llr_next[slot_next*W_LLR+:W_LLR] = UPPER[W_LLR-1:0];
      else if (rounded < LOWER) llr_next[slot_next*W_LLR+:W_LLR] = LOWER[W_LLR-1:0];
      else llr_next[slot_next*W_LLR+:W_LLR] = rounded[W_LLR-1:0];
    end
  end

  always @(posedge clk) dmp_llr <= llr_next;

endmodule
