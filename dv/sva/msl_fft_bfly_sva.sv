// FFT butterfly checker

module msl_fft_bfly_sva #(
    parameter int SHIFT = 1,
    parameter int W_ACC = 34,
    parameter int DROP  = 15
) (
    input logic clk,
    input logic [W_ACC-1:0] sum_re,
    input logic [W_ACC-1:0] sum_im,
    input logic [W_ACC-1:0] diff_re,
    input logic [W_ACC-1:0] diff_im
);

  localparam int W_DATA = 16;
  localparam int SETTLE = 64;

  function automatic bit fits(input logic [W_ACC-1:0] value);
    logic [W_ACC-DROP-W_DATA:0] upper = value[W_ACC-1:DROP+W_DATA-1];
    return (&upper) || !(|upper);
  endfunction

  // Halving stages never saturate: the forward input is bounded and the
  // only halving stage of the inverse has unit twiddles
  generate
    if (SHIFT == 1) begin : g_halving
      int unsigned cycles = 0;
      logic sums_fit;
      logic diffs_fit;
      logic in_range  /*verilator public_flat_rd*/;

      // Wait for the random start state to leave the pipeline
      always_ff @(posedge clk) if (cycles < SETTLE) cycles <= cycles + 1;

      // Fold the four results into one public bit. Verilator otherwise puts the
      // sums back into the property and samples all 136 bits of every butterfly
      // each cycle, a large share of a full-width run.
      assign sums_fit  = fits(sum_re) && fits(sum_im);
      assign diffs_fit = fits(diff_re) && fits(diff_im);
      assign in_range  = cycles < SETTLE || (sums_fit && diffs_fit);

      a_no_saturation :
      assert property (@(posedge clk) in_range);
    end
  endgenerate

endmodule

bind msl_fft_bfly msl_fft_bfly_sva #(
    .SHIFT(SHIFT),
    .W_ACC(W_ACC),
    .DROP (DROP)
) u_msl_fft_bfly_sva (
    .clk    (clk),
    .sum_re (sum_re),
    .sum_im (sum_im),
    .diff_re(diff_re),
    .diff_im(diff_im)
);
