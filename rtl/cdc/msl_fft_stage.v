// FFT stage

module msl_fft_stage (
    clk,
    stage_in,
    stage_out
);

  parameter integer LOG2N = 9;
  parameter integer STAGE = 0;
  parameter integer SHIFT = 1;

  localparam integer N = 1 << LOG2N;
  localparam integer HALF = 1 << STAGE;
  localparam integer W_DATA = 16;
  localparam integer W_CPLX = 2 * W_DATA;
  localparam integer TABLE_LOG2 = 9;

  `include "msl_fft_twiddle.vh"

  input wire clk;
  input wire [N*W_CPLX-1:0] stage_in;
  output wire [N*W_CPLX-1:0] stage_out;

  genvar bfly;

  // Butterflies of this stage
  generate
    for (bfly = 0; bfly < N / 2; bfly = bfly + 1) begin : g_bfly
      localparam integer OFFSET = bfly & (HALF - 1);
      localparam integer TOP = ((bfly >> STAGE) << (STAGE + 1)) + OFFSET;
      localparam integer BOT = TOP + HALF;
      localparam [W_CPLX-1:0] TWIDDLE = fft_twiddle(OFFSET << (TABLE_LOG2 - 1 - STAGE));

      msl_fft_bfly #(
          .SHIFT(SHIFT)
      ) u_bfly (
          .clk   (clk),
          .a_re  (stage_in[TOP*W_CPLX+:W_DATA]),
          .a_im  (stage_in[TOP*W_CPLX+W_DATA+:W_DATA]),
          .b_re  (stage_in[BOT*W_CPLX+:W_DATA]),
          .b_im  (stage_in[BOT*W_CPLX+W_DATA+:W_DATA]),
          .tw_re (TWIDDLE[W_DATA-1:0]),
          .tw_im (TWIDDLE[W_CPLX-1:W_DATA]),
          .top_re(stage_out[TOP*W_CPLX+:W_DATA]),
          .top_im(stage_out[TOP*W_CPLX+W_DATA+:W_DATA]),
          .bot_re(stage_out[BOT*W_CPLX+:W_DATA]),
          .bot_im(stage_out[BOT*W_CPLX+W_DATA+:W_DATA])
      );
    end
  endgenerate

endmodule
