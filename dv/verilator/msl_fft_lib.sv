// FFT core library top

module msl_fft_lib #(
    parameter bit INVERSE = 1'b0
) (
    clk,
    core_in,
    core_out
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_BUS = NFFT * 32;

  input wire clk;
  input wire [W_BUS-1:0] core_in;
  output wire [W_BUS-1:0] core_out;

  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(INVERSE ? 0 : (1 << LOG2_NFFT) - 1)
  ) u_core (
      .clk     (clk),
      .core_in (core_in),
      .core_out(core_out)
  );

endmodule
