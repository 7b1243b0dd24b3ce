// Input symbol times a conjugate decision

module msl_cpr_product (
    clk,
    enable,
    t_re,
    t_im,
    level_re,
    level_im,
    prod_re,
    prod_im
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_LEVEL = 4;
  localparam integer W_PART = 12;
  localparam integer W_PROD = 13;

  input wire clk;
  input wire enable;
  input [CPR_W-1:0] t_re;
  wire signed [CPR_W-1:0] t_re;
  input [CPR_W-1:0] t_im;
  wire signed [CPR_W-1:0] t_im;
  input [W_LEVEL-1:0] level_re;
  wire signed [W_LEVEL-1:0] level_re;
  input [W_LEVEL-1:0] level_im;
  wire signed [W_LEVEL-1:0] level_im;
  output [W_PROD-1:0] prod_re;
  wire signed [W_PROD-1:0] prod_re;
  output [W_PROD-1:0] prod_im;
  wire signed [W_PROD-1:0] prod_im;

  // Odd level times a part by shift and add, |level| <= 7
  function automatic signed [W_PART-1:0] times_level;
    input signed [CPR_W-1:0] part;
    input signed [W_LEVEL-1:0] lvl;
    reg signed [W_PART-1:0] wide;
    reg signed [W_PART-1:0] magnitude;
    // An odd level below 8 needs only bits 1 and 2 of its size
    /* verilator lint_off UNUSEDSIGNAL */
    reg [W_LEVEL-1:0] size;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide = {{(W_PART - CPR_W) {part[CPR_W-1]}}, part};
      size = lvl[W_LEVEL-1] ? -lvl : lvl;
      magnitude = wide + (size[1] ? wide <<< 1 : {W_PART{1'b0}}) + (size[2] ? wide <<< 2 : {W_PART{1'b0}});
      times_level = lvl[W_LEVEL-1] ? -magnitude : magnitude;
    end
  endfunction

  reg signed [W_PROD-1:0] real_part;
  reg signed [W_PROD-1:0] imag_part;
  reg signed [W_PART-1:0] re_re;
  reg signed [W_PART-1:0] im_im;
  reg signed [W_PART-1:0] im_re;
  reg signed [W_PART-1:0] re_im;

  // Form t conj(n)
  always @(*) begin
    re_re = times_level(t_re, level_re);
    im_im = times_level(t_im, level_im);
    im_re = times_level(t_im, level_re);
    re_im = times_level(t_re, level_im);
    real_part = {re_re[W_PART-1], re_re} + {im_im[W_PART-1], im_im};
    imag_part = {im_re[W_PART-1], im_re} - {re_im[W_PART-1], re_im};
  end

  // Load only while the pass is enabled, or to clear a held one
  msl_cpr_gated_reg #(
      .W(W_PROD)
  ) u_re (
      .clk (clk),
      .mask({W_PROD{enable}}),
      .d   (real_part),
      .q   (prod_re)
  );

  msl_cpr_gated_reg #(
      .W(W_PROD)
  ) u_im (
      .clk (clk),
      .mask({W_PROD{enable}}),
      .d   (imag_part),
      .q   (prod_im)
  );

endmodule
