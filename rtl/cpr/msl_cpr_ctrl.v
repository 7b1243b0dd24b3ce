// PCPE format control and masks

module msl_cpr_ctrl (
    clk,
    rst_n,
    in_tag,
    reg_stg_cfg,
    blk_format,
    blk_size,
    blk_refine,
    mask_s1,
    mask_s2,
    limit_s2,
    shift_s2,
    zmask_s3
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_Z = 2 * CPR_W;

  input wire clk;
  input wire rst_n;
  input wire [W_TAG-1:0] in_tag;
  // Only the format and window fields are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [W_CFG-1:0] reg_stg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [1:0] blk_format;
  output wire [W_CPR_A-1:0] blk_size;
  output wire blk_refine;
  output wire [CPR_W-1:0] mask_s1;
  output reg [CPR_W-1:0] mask_s2;
  output reg [CPR_W-1:0] limit_s2;
  output reg [1:0] shift_s2;
  output reg [W_Z-1:0] zmask_s3;

  reg [1:0] active_format;
  reg [W_CPR_A-1:0] active_size;
  reg [1:0] format_s1;

  // Effective wordlength, capped at the build width
  function automatic integer cleared_bits;
    input [1:0] fmt;
    integer width;
    begin
      case (fmt)
        FMT_QPSK:  width = 5;
        FMT_QAM16: width = 8;
        FMT_QAM32: width = 8;
        default:   width = 9;
      endcase
      cleared_bits = (width >= CPR_W) ? 0 : CPR_W - width;
    end
  endfunction

  // Inner-ring limit for a 9-bit estimator, halved per missing bit
  function automatic [CPR_W-1:0] ring_limit;
    input [1:0] fmt;
    integer limit;
    begin
      case (fmt)
        FMT_QPSK:  limit = 0;
        FMT_QAM16: limit = 64;
        FMT_QAM32: limit = 56;
        default:   limit = 48;
      endcase
      limit = limit >> (9 - CPR_W);
      ring_limit = limit[CPR_W-1:0];
    end
  endfunction

  // Take the staged setting with the commit block
  assign blk_format = in_tag[TAG_COMMIT] ? reg_stg_cfg[CFG_FMT_LSB+:2] : active_format;
  assign blk_size   = in_tag[TAG_COMMIT] ? reg_stg_cfg[CFG_CPR_A_LSB+:W_CPR_A] : active_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_format <= FMT_QPSK;
      active_size   <= {W_CPR_A{1'b0}};
      format_s1     <= FMT_QPSK;
    end else begin
      active_format <= blk_format;
      active_size   <= blk_size;
      format_s1     <= blk_format;
    end
  end

  // Refine 32QAM and 64QAM
  assign blk_refine = (blk_format == FMT_QAM32) || (blk_format == FMT_QAM64);

  // Masks for the block entering each stage
  assign mask_s1 = {CPR_W{1'b1}} << cleared_bits(blk_format);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_s2  <= {CPR_W{1'b1}};
      limit_s2 <= {CPR_W{1'b0}};
      shift_s2 <= 2'd1;
      zmask_s3 <= {W_Z{1'b1}};
    end else begin
      mask_s2 <= mask_s1;
      limit_s2 <= ring_limit(blk_format);
      shift_s2 <= (blk_format == FMT_QAM32) ? 2'd3 : 2'd1;
      zmask_s3 <= {W_Z{1'b1}} << ((cleared_bits(
          format_s1
      ) > 1) ? 2 * cleared_bits(
          format_s1
      ) - 2 : 0);
    end
  end

endmodule
