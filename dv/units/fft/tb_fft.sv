// FFT core testbench

module tb_fft;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  localparam integer W_DATA = 16;
  localparam integer W_CPLX = 2 * W_DATA;
  localparam integer W_BUS = NFFT * W_CPLX;
  localparam integer CORE_LAT = 3 * LOG2_NFFT;
  localparam integer RANDOM_VECTORS = 160;
  localparam integer MAX_VECTORS = 512;
  localparam integer WATCHDOG = 20000;

  // Vector kinds in the dump file
  localparam integer CHECK_FULL = 0;
  localparam integer CHECK_CLIP = 1;
  localparam integer CHECK_MODEL = 2;

  bit clk = 0;
  logic [W_BUS-1:0] fwd_in;
  logic [W_BUS-1:0] inv_in;
  wire [W_BUS-1:0] fwd_out;
  wire [W_BUS-1:0] inv_out;

  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK((1 << LOG2_NFFT) - 1)
  ) u_forward (
      .clk     (clk),
      .core_in (fwd_in),
      .core_out(fwd_out)
  );

  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(0)
  ) u_inverse (
      .clk     (clk),
      .core_in (inv_in),
      .core_out(inv_out)
  );

  always #1 clk = ~clk;

  chandle model;
  int fwd_vec[MAX_VECTORS][2*NFFT];
  int inv_vec[MAX_VECTORS][2*NFFT];
  int fwd_kind[MAX_VECTORS];
  int inv_kind[MAX_VECTORS];
  int fwd_count;
  int inv_count;
  int errors;
  int dump;
  int seed;
  int cycle;

  function automatic int clip(int value, int bits);
    int top = (1 << (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int gauss(int sigma);
    int sum = 0;
    for (int i = 0; i < 12; i++) sum += $urandom_range(0, 4095);
    return ((sum - 6 * 4095) * sigma) / 4095;
  endfunction

  // Forward stimulus, samples of 10 bits
  task automatic add_forward(input int values[2*NFFT], input int kind);
    fwd_vec[fwd_count] = values;
    fwd_kind[fwd_count] = kind;
    fwd_count++;
  endtask

  // Inverse stimulus, spectra of 16 bits
  task automatic add_inverse(input int values[2*NFFT], input int kind);
    inv_vec[inv_count] = values;
    inv_kind[inv_count] = kind;
    inv_count++;
  endtask

  task automatic build_vectors();
    int values[2*NFFT];
    int spectrum[2*NFFT];
    real angle;
    int tones[5];
    int spectrum_sigma;

    // Impulses
    foreach (values[i]) values[i] = 0;
    values[0] = 511;
    add_forward(values, CHECK_FULL);
    foreach (values[i]) values[i] = 0;
    values[3] = -512;
    values[2] = -512;
    add_forward(values, CHECK_FULL);
    foreach (values[i]) values[i] = 0;
    values[2*NFFT-1] = 300;
    add_forward(values, CHECK_FULL);

    // Tones at full scale
    tones = '{0, 1, NFFT / 4, NFFT / 2 - 1, NFFT - 3};
    foreach (tones[t]) begin
      for (int n = 0; n < NFFT; n++) begin
        angle = 2.0 * 3.141592653589793 * tones[t] * n / NFFT;
        values[2*n] = clip(int'($rtoi($floor(511.0 * $cos(angle) + 0.5))), 10);
        values[2*n+1] = clip(int'($rtoi($floor(511.0 * $sin(angle) + 0.5))), 10);
      end
      add_forward(values, CHECK_FULL);
    end

    // Full-scale constants and alternation
    foreach (values[i]) values[i] = -512;
    add_forward(values, CHECK_FULL);
    foreach (values[i]) values[i] = 511;
    add_forward(values, CHECK_FULL);
    for (int n = 0; n < NFFT; n++) begin
      values[2*n] = (n % 2 == 0) ? 511 : -512;
      values[2*n+1] = (n % 2 == 0) ? -512 : 511;
    end
    add_forward(values, CHECK_FULL);

    // Random full-scale signs, uniform and Gaussian
    for (int v = 0; v < 8; v++) begin
      foreach (values[i]) values[i] = $urandom_range(0, 1) ? 511 : -512;
      add_forward(values, CHECK_FULL);
    end
    for (int v = 0; v < RANDOM_VECTORS / 2; v++) begin
      foreach (values[i]) values[i] = $urandom_range(0, 1023) - 512;
      add_forward(values, CHECK_FULL);
    end
    for (int v = 0; v < RANDOM_VECTORS / 2; v++) begin
      foreach (values[i]) values[i] = clip(gauss(100), 10);
      add_forward(values, CHECK_FULL);
    end

    // Inverse of every forward result, as the filter sees it
    for (int v = 0; v < fwd_count; v++) begin
      msl_cdc_model_fft(model, 0, fwd_vec[v], spectrum);
      add_inverse(spectrum, CHECK_FULL);
    end

    // Single bins
    foreach (tones[t]) begin
      foreach (values[i]) values[i] = 0;
      values[2*tones[t]] = 16384;
      values[2*tones[t]+1] = -9000;
      add_inverse(values, CHECK_FULL);
    end

    // Random spectra of moderate level. The rms of the inverse output is sigma times the square
    // root of N, so sigma stays at or below 6,400 / sqrt(N) to keep Gaussian peaks within range.
    spectrum_sigma = int'($floor(6400.0 / $sqrt(real'(NFFT))));
    if (spectrum_sigma > 400) spectrum_sigma = 400;
    for (int v = 0; v < RANDOM_VECTORS / 2; v++) begin
      foreach (values[i]) values[i] = gauss(spectrum_sigma);
      add_inverse(values, CHECK_FULL);
    end

    // Saturating spectra
    foreach (values[i]) values[i] = 32767;
    add_inverse(values, CHECK_CLIP);
    foreach (values[i]) values[i] = -32768;
    add_inverse(values, CHECK_CLIP);
    for (int v = 0; v < 16; v++) begin
      foreach (values[i]) values[i] = $urandom_range(0, 65535) - 32768;
      add_inverse(values, CHECK_MODEL);
    end
  endtask

  // Pack a vector onto a core input, the inverse one swapped
  function automatic logic [W_BUS-1:0] pack(input int values[2*NFFT], input bit swap, input int scale);
    logic [W_BUS-1:0] bus;
    for (int k = 0; k < NFFT; k++) begin
      logic [W_DATA-1:0] re = W_DATA'(values[2*k] * scale);
      logic [W_DATA-1:0] im = W_DATA'(values[2*k+1] * scale);
      bus[k*W_CPLX+:W_CPLX] = swap ? {re, im} : {im, re};
    end
    return bus;
  endfunction

  function automatic void unpack(input logic [W_BUS-1:0] bus, input bit swap, output int values[2*NFFT]);
    for (int k = 0; k < NFFT; k++) begin
      int re = int'($signed(bus[k*W_CPLX+:W_DATA]));
      int im = int'($signed(bus[k*W_CPLX+W_DATA+:W_DATA]));
      values[2*k] = swap ? im : re;
      values[2*k+1] = swap ? re : im;
    end
  endfunction

  task automatic write_line(input string kind, input int check, input int stimulus[2*NFFT], input int result[2*NFFT]);
    $fwrite(dump, "%s %0d", kind, check);
    foreach (stimulus[i]) $fwrite(dump, " %0d", stimulus[i]);
    foreach (result[i]) $fwrite(dump, " %0d", result[i]);
    $fwrite(dump, "\n");
  endtask

  // Compare one output vector with the model
  task automatic check(input string kind, input int index, input int stimulus[2*NFFT], input logic [W_BUS-1:0] bus, input bit inverse);
    int result[2*NFFT];
    int expect_values[2*NFFT];
    int mismatches = 0;
    unpack(bus, inverse, result);
    msl_cdc_model_fft(model, int'(inverse), stimulus, expect_values);
    foreach (result[i]) begin
      if (result[i] != expect_values[i]) begin
        if (mismatches < 4)
          $display("%s vector %0d word %0d: model %0d, rtl %0d", kind, index, i, expect_values[i], result[i]);
        mismatches++;
      end
    end
    if (mismatches != 0) errors++;
    write_line(kind, inverse ? inv_kind[index] : fwd_kind[index], stimulus, result);
  endtask

  initial begin
    int vectors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_fft: N = %0d, core latency %0d cycles, seed %0d", NFFT, CORE_LAT, seed);
    model = msl_cdc_model_new(P);
    build_vectors();
    $display("tb_fft: %0d forward and %0d inverse vectors", fwd_count, inv_count);
    dump = $fopen("fft_vectors.txt", "w");
    $fwrite(dump, "# N %0d\n", NFFT);
    vectors = (fwd_count > inv_count) ? fwd_count : inv_count;
    fwd_in = '0;
    inv_in = '0;
    for (cycle = 0; cycle < vectors + CORE_LAT; cycle++) begin
      @(negedge clk);
      if (cycle >= CORE_LAT) begin
        automatic int index = cycle - CORE_LAT;
        if (index < fwd_count) check("F", index, fwd_vec[index], fwd_out, 1'b0);
        if (index < inv_count) check("I", index, inv_vec[index], inv_out, 1'b1);
        if (index % 50 == 0) $display("tb_fft: checked vector %0d, %0d mismatching so far", index, errors);
      end
      fwd_in = (cycle < fwd_count) ? pack(fwd_vec[cycle], 1'b0, 32) : '0;
      inv_in = (cycle < inv_count) ? pack(inv_vec[cycle], 1'b1, 1) : '0;
    end
    $fclose(dump);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d vectors differ from the model", errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
