// Trivial FFT butterfly checker

bind msl_fft_bfly_trivial msl_fft_bfly_sva #(
    .SHIFT(SHIFT),
    .W_ACC(W_SUM),
    .DROP (SHIFT)
) u_msl_fft_bfly_sva (
    .clk    (clk),
    .sum_re (sum_re),
    .sum_im (sum_im),
    .diff_re(diff_re),
    .diff_im(diff_im)
);
