// Decision of one lane

module msl_cpr_decide (
    clk,
    enable,
    format,
    sym_re,
    sym_im,
    dec_re,
    dec_im
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  parameter integer SCALED = 1;
  parameter integer W_DEC = W_SYM;

  input wire clk;
  input wire enable;
  input wire [1:0] format;
  input [W_SYM-1:0] sym_re;
  wire signed [W_SYM-1:0] sym_re;
  input [W_SYM-1:0] sym_im;
  wire signed [W_SYM-1:0] sym_im;
  output [W_DEC-1:0] dec_re;
  reg signed [W_DEC-1:0] dec_re;
  output [W_DEC-1:0] dec_im;
  reg signed [W_DEC-1:0] dec_im;

  // Odd grid level of one part, ties to the upper point
  // Function results keep only their low bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic signed [3:0] level;
    input signed [W_SYM-1:0] value;
    input [1:0] fmt;
    integer grid;
    integer top;
    integer index;
    integer count;
    integer result;
    integer signed_value;
    begin
      signed_value = {{(32 - W_SYM) {value[W_SYM-1]}}, value};
      case (fmt)
        FMT_QPSK: begin
          grid = GRID_QPSK;
          top  = 1;
        end
        FMT_QAM16: begin
          grid = GRID_QAM16;
          top  = 3;
        end
        FMT_QAM32: begin
          grid = GRID_QAM32;
          top  = 5;
        end
        default: begin
          grid = GRID_QAM64;
          top  = 7;
        end
      endcase
      count = 0;
      for (index = -3; index <= 3; index = index + 1) begin
        if ((2 * index + 1 <= top) && (2 * index - 1 >= -top) && (signed_value >= 2 * grid * index))
          count = count + 1;
      end
      result = 2 * count - top;
      level  = result[3:0];
    end
  endfunction

  // Grid value of an odd level, or the level itself
  function automatic signed [W_DEC-1:0] grid_value;
    input signed [3:0] lvl;
    input [1:0] fmt;
    integer grid;
    integer result;
    begin
      case (fmt)
        FMT_QPSK:  grid = GRID_QPSK;
        FMT_QAM16: grid = GRID_QAM16;
        FMT_QAM32: grid = GRID_QAM32;
        default:   grid = GRID_QAM64;
      endcase
      if (SCALED == 0) grid = 1;
      result = lvl * grid;
      grid_value = result[W_DEC-1:0];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [3:0] level_re;
  reg signed [3:0] level_im;
  reg signed [W_SYM:0] sum;
  reg signed [W_SYM:0] diff;
  reg wider_re;

  // Decide, moving a 32QAM corner to the nearer neighbour
  always @(*) begin
    level_re = level(sym_re, format);
    level_im = level(sym_im, format);
    sum = sym_re + sym_im;
    diff = sym_re - sym_im;
    wider_re = (!sum[W_SYM] && !diff[W_SYM]) || ((sum[W_SYM] || sum == 0) && (diff[W_SYM] || diff == 0));
    if (format == FMT_QAM32 && (level_re == 4'sd5 || level_re == -4'sd5) &&
        (level_im == 4'sd5 || level_im == -4'sd5)) begin
      if (wider_re) level_im = level_im[3] ? -4'sd3 : 4'sd3;
      else level_re = level_re[3] ? -4'sd3 : 4'sd3;
    end
  end

  // Gate with the enable before the register
  always @(posedge clk) begin
    dec_re <= grid_value(level_re, format) & {W_DEC{enable}};
    dec_im <= grid_value(level_im, format) & {W_DEC{enable}};
  end

endmodule
