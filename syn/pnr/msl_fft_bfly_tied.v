// Butterfly with a tied twiddle, for layout

module msl_fft_bfly_tied (
    clk,
    a_re,
    a_im,
    b_re,
    b_im,
    top_re,
    top_im,
    bot_re,
    bot_im
);

  parameter integer SHIFT = 1;
  parameter [15:0] TW_RE = 16'h4000;
  parameter [15:0] TW_IM = 16'h0000;

  localparam integer W_DATA = 16;

  input wire clk;
  input wire [W_DATA-1:0] a_re;
  input wire [W_DATA-1:0] a_im;
  input wire [W_DATA-1:0] b_re;
  input wire [W_DATA-1:0] b_im;
  output wire [W_DATA-1:0] top_re;
  output wire [W_DATA-1:0] top_im;
  output wire [W_DATA-1:0] bot_re;
  output wire [W_DATA-1:0] bot_im;

  msl_fft_bfly #(
      .SHIFT(SHIFT)
  ) u_bfly (
      .clk   (clk),
      .a_re  (a_re),
      .a_im  (a_im),
      .b_re  (b_re),
      .b_im  (b_im),
      .tw_re (TW_RE),
      .tw_im (TW_IM),
      .top_re(top_re),
      .top_im(top_im),
      .bot_re(bot_re),
      .bot_im(bot_im)
  );

endmodule
