// FFT core from the prebuilt libraries

// Replaces rtl/cdc/msl_fft_core.v in the testbench builds, which link the
// forward and inverse cores of their build from libraries compiled once per
// run, because Verilator 5.052 otherwise compiles every core flat into each
// testbench that holds it. A core that no library holds stops the simulation
// at time zero.
module msl_fft_core (
    clk,
    core_in,
    core_out
);

  parameter integer LOG2N = 9;
  parameter integer SHIFT_MASK = (1 << LOG2N) - 1;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_BUS = (1 << LOG2N) * 32;

  input wire clk;
  input wire [W_BUS-1:0] core_in;
  output wire [W_BUS-1:0] core_out;

  generate
    if (LOG2N == LOG2_NFFT && SHIFT_MASK == (1 << LOG2N) - 1) begin : g_forward
      msl_fft_lib_forward u_core (
          .clk     (clk),
          .core_in (core_in),
          .core_out(core_out)
      );
    end else if (LOG2N == LOG2_NFFT && SHIFT_MASK == 0) begin : g_inverse
      msl_fft_lib_inverse u_core (
          .clk     (clk),
          .core_in (core_in),
          .core_out(core_out)
      );
    end else begin : g_missing
      initial $fatal(1, "no FFT library for LOG2N %0d and shift mask %0h", LOG2N, SHIFT_MASK);
    end
  endgenerate

endmodule
