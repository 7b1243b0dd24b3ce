// Symbol level and ring window edges

module msl_freq_level (
    clk,
    rst_n,
    format,
    symbols,
    block_valid,
    ring_format,
    inner_high,
    middle_low,
    middle_high,
    outer_low
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_FMT = 2;
  localparam integer W_POWER_IN = W_FRQ_R2 + 1;
  localparam integer W_POWER = 26;
  localparam integer W_LEVEL = 29;
  localparam integer W_LEVEL_COUNT = 4;
  localparam integer W_PRODUCT = W_LEVEL + 7;
  localparam integer LEVEL_DELAY = 3;
  localparam integer FORMAT_DELAY = 6;

  input wire clk;
  input wire rst_n;
  input wire [W_FMT-1:0] format;
  // Lanes 0 to G-1 of both polarizations, x first
  input wire [2*G*2*W_SYM-1:0] symbols;
  input wire block_valid;
  output wire [W_FMT-1:0] ring_format;
  output reg [W_FRQ_EDGE-1:0] inner_high;
  output reg [W_FRQ_EDGE-1:0] middle_low;
  output reg [W_FRQ_EDGE-1:0] middle_high;
  output reg [W_FRQ_EDGE-1:0] outer_low;

  // Edge of a ring window, the level times a constant in 1/32 of the mean symbol power
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [W_FRQ_EDGE-1:0] level_edge;
    input [W_LEVEL-1:0] value;
    input integer multiple;
    reg [W_PRODUCT-1:0] product;
    begin
      product = {{(W_PRODUCT - W_LEVEL) {1'b0}}, value} * multiple[6:0];
      level_edge = product[FRQ_LEVEL_SHIFT+:W_FRQ_EDGE];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [W_FMT-1:0] format_pipe[1:FORMAT_DELAY];
  wire [2*G*W_POWER_IN-1:0] power_terms;
  wire signed [W_POWER-1:0] block_power;
  wire [W_LEVEL-1:0] block_power_wide;
  reg [W_LEVEL-1:0] level_acc;
  reg [W_LEVEL_COUNT-1:0] level_count;
  reg [W_LEVEL-1:0] level;
  reg [W_LEVEL-1:0] level_pipe[1:LEVEL_DELAY];
  reg [W_FRQ_EDGE-1:0] qam16_inner;
  reg [W_FRQ_EDGE-1:0] qam16_outer;
  reg [W_FRQ_EDGE-1:0] qam32_inner;
  reg [W_FRQ_EDGE-1:0] qam32_low;
  reg [W_FRQ_EDGE-1:0] qam32_high;
  reg [W_FRQ_EDGE-1:0] qam64_inner;
  reg [W_FRQ_EDGE-1:0] qam64_low;
  reg [W_FRQ_EDGE-1:0] qam64_high;
  reg [W_FRQ_EDGE-1:0] qam64_outer;
  integer stage;

  genvar lane;

  // Radius of every input symbol
  generate
    for (lane = 0; lane < 2 * G; lane = lane + 1) begin : g_radius
      wire signed [W_SYM-1:0] sym_re;
      wire signed [W_SYM-1:0] sym_im;
      reg signed [2*W_SYM-1:0] re_re_s1;
      reg signed [2*W_SYM-1:0] im_im_s1;
      reg [W_FRQ_R2-1:0] radius_s2;

      assign sym_re = symbols[2*lane*W_SYM+:W_SYM];
      assign sym_im = symbols[(2*lane+1)*W_SYM+:W_SYM];

      always @(posedge clk) begin
        re_re_s1  <= sym_re * sym_re;
        im_im_s1  <= sym_im * sym_im;
        radius_s2 <= re_re_s1[W_FRQ_R2-1:0] + im_im_s1[W_FRQ_R2-1:0];
      end

      assign power_terms[lane*W_POWER_IN+:W_POWER_IN] = {1'b0, radius_s2};
    end
  endgenerate

  // Sum the block power
  msl_add_tree #(
      .N    (2 * G),
      .W_IN (W_POWER_IN),
      .W_OUT(W_POWER)
  ) u_power_tree (
      .clk  (clk),
      .terms(power_terms),
      .total(block_power)
  );

  // The block power is never negative
  assign block_power_wide = {{(W_LEVEL - W_POWER) {1'b0}}, block_power};

  // Sum the level over 16 valid blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_acc <= {W_LEVEL{1'b0}};
      level_count <= {W_LEVEL_COUNT{1'b0}};
      level <= {W_LEVEL{1'b0}};
    end else if (block_valid) begin
      if (&level_count) begin
        level <= level_acc + block_power_wide;
        level_acc <= {W_LEVEL{1'b0}};
      end else begin
        level_acc <= level_acc + block_power_wide;
      end
      level_count <= level_count + 1'b1;
    end
  end

  // Delay the level and the format to the output block at the ring windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= LEVEL_DELAY; stage = stage + 1) level_pipe[stage] <= {W_LEVEL{1'b0}};
      for (stage = 1; stage <= FORMAT_DELAY; stage = stage + 1) format_pipe[stage] <= {W_FMT{1'b0}};
    end else begin
      level_pipe[1]  <= level;
      format_pipe[1] <= format;
      for (stage = 2; stage <= LEVEL_DELAY; stage = stage + 1) begin
        level_pipe[stage] <= level_pipe[stage-1];
      end
      for (stage = 2; stage <= FORMAT_DELAY; stage = stage + 1) begin
        format_pipe[stage] <= format_pipe[stage-1];
      end
    end
  end

  assign ring_format = format_pipe[FORMAT_DELAY];

  // Scale the window edges of every format to the level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qam16_inner <= {W_FRQ_EDGE{1'b0}};
      qam16_outer <= {W_FRQ_EDGE{1'b0}};
      qam32_inner <= {W_FRQ_EDGE{1'b0}};
      qam32_low   <= {W_FRQ_EDGE{1'b0}};
      qam32_high  <= {W_FRQ_EDGE{1'b0}};
      qam64_inner <= {W_FRQ_EDGE{1'b0}};
      qam64_low   <= {W_FRQ_EDGE{1'b0}};
      qam64_high  <= {W_FRQ_EDGE{1'b0}};
      qam64_outer <= {W_FRQ_EDGE{1'b0}};
    end else begin
      qam16_inner <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM16_INNER_HIGH);
      qam16_outer <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM16_OUTER_LOW);
      qam32_inner <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM32_INNER_HIGH);
      qam32_low   <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM32_MIDDLE_LOW);
      qam32_high  <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM32_MIDDLE_HIGH);
      qam64_inner <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM64_INNER_HIGH);
      qam64_low   <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM64_MIDDLE_LOW);
      qam64_high  <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM64_MIDDLE_HIGH);
      qam64_outer <= level_edge(level_pipe[LEVEL_DELAY], FRQ_QAM64_OUTER_LOW);
    end
  end

  // Select the edges of the format one stage ahead of the ring windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inner_high  <= {W_FRQ_EDGE{1'b0}};
      middle_low  <= {W_FRQ_EDGE{1'b0}};
      middle_high <= {W_FRQ_EDGE{1'b0}};
      outer_low   <= {W_FRQ_EDGE{1'b0}};
    end else begin
      case (format_pipe[FORMAT_DELAY-1])
        FMT_QAM16: begin
          inner_high  <= qam16_inner;
          middle_low  <= {W_FRQ_EDGE{1'b0}};
          middle_high <= {W_FRQ_EDGE{1'b0}};
          outer_low   <= qam16_outer;
        end
        FMT_QAM32: begin
          inner_high  <= qam32_inner;
          middle_low  <= qam32_low;
          middle_high <= qam32_high;
          outer_low   <= {W_FRQ_EDGE{1'b0}};
        end
        FMT_QAM64: begin
          inner_high  <= qam64_inner;
          middle_low  <= qam64_low;
          middle_high <= qam64_high;
          outer_low   <= qam64_outer;
        end
        default: begin
          inner_high  <= {W_FRQ_EDGE{1'b0}};
          middle_low  <= {W_FRQ_EDGE{1'b0}};
          middle_high <= {W_FRQ_EDGE{1'b0}};
          outer_low   <= {W_FRQ_EDGE{1'b0}};
        end
      endcase
    end
  end

endmodule
