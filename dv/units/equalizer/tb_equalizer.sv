// Equalizer unit testbench

module tb_equalizer;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  localparam int T = EQ_TAPS;
  localparam int C = (EQ_TAPS - 1) / 2;
  localparam int WATCHDOG = 200000;
  localparam int MAX_REPORTS = 10;
  localparam int R_CMA_QPSK = 32768;

  // Scenario codes
  localparam int SC_SPIKE = 0;
  localparam int SC_SNAP = 1;
  localparam int SC_CMA = 2;
  localparam int SC_DD = 3;
  localparam int SC_RANDOM = 4;
  localparam int SC_RINGS = 5;
  localparam int SC_PIN = 6;
  localparam int SC_GAIN = 7;

  // Tap gain at a format change, [old][new]
  localparam int FORMAT_GAIN[4][4] = '{
      '{16384, 18318, 19429, 23463},
      '{14654, 16384, 17378, 20986},
      '{13816, 15447, 16384, 19786},
      '{11441, 12791, 13567, 16384}
  };
  localparam int GAIN_FORMATS[9] = '{0, 2, 3, 1, 1, 0, 0, 3, 2};
  localparam int ERR_DELAY = L_FRQ + L_CPR_ERR;
  localparam real PIN_BIAS = 0.02617993877991494;
  localparam real QUARTER = 1.5707963267948966;
  localparam int MAX_EDGE = 64;

  bit clk = 0;
  logic rst_n;
  logic [W_SMP_BUS-1:0] cdc_x;
  logic [W_SMP_BUS-1:0] cdc_y;
  logic [W_TAG-1:0] cdc_tag;
  logic [W_CFG-1:0] reg_stg_cfg;
  logic [1:0] seq_eq_mode;
  logic seq_eq_init;
  logic seq_eq_swap;
  logic [W_ERR_BUS-1:0] cpr_err_x;
  logic [W_ERR_BUS-1:0] cpr_err_y;
  logic cpr_err_valid;
  logic reg_eq_snap;
  logic [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  wire [31:0] eq_tap_rdata;
  wire [W_SYM_BUS-1:0] eq_x;
  wire [W_SYM_BUS-1:0] eq_y;
  wire [W_TAG-1:0] eq_tag;

  msl_equalizer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cdc_x          (cdc_x),
      .cdc_y          (cdc_y),
      .cdc_tag        (cdc_tag),
      .reg_stg_cfg    (reg_stg_cfg),
      .seq_eq_mode    (seq_eq_mode),
      .seq_eq_init    (seq_eq_init),
      .seq_eq_swap    (seq_eq_swap),
      .cpr_err_x      (cpr_err_x),
      .cpr_err_y      (cpr_err_y),
      .cpr_err_valid  (cpr_err_valid),
      .reg_eq_snap    (reg_eq_snap),
      .reg_eq_tap_addr(reg_eq_tap_addr),
      .eq_tap_rdata   (eq_tap_rdata),
      .eq_x           (eq_x),
      .eq_y           (eq_y),
      .eq_tag         (eq_tag)
  );

  always #5 clk = ~clk;

  chandle model;
  int scenario;
  int cma_mu;
  int seed;
  int cycles;
  int cycle;
  int errors;
  int rail_count;
  int checks;
  int since_commit = 8;
  int since_stage = 2;
  bit pre_last = 1'b0;
  string failure;

  // Stimulus and model values of the current cycle
  int in_x[2*S];
  int in_y[2*S];
  int err_x[2*G];
  int err_y[2*G];
  int exp_x[2*P];
  int exp_y[2*P];
  int exp_tag;
  int exp_rdata;

  // Transmit state of the 2x2 channel
  int tx_x_re[P+1];
  int tx_x_im[P+1];
  int tx_y_re[P+1];
  int tx_y_im[P+1];
  real mix_angle;
  real mix_phase;
  int block_index;

  // Convergence measure
  real disp_early;
  real disp_late;
  int disp_early_count;
  int disp_late_count;

  // Cross-correlation of the two outputs, lags -3 to 3 symbols
  real xcorr_re[7];
  real xcorr_im[7];
  real power_x;
  real power_y;

  // Symbols closest to each RDE threshold, per format
  int edge_re[4][MAX_EDGE];
  int edge_im[4][MAX_EDGE];
  int edge_count[4];
  int ring_fmt;
  int resets;

  // Directed checks outside the model
  int spike_checks;
  int snap_checks;
  int gain_checks;
  int gain_fmt;
  int gain_tap;
  bit gain_swapped;

  // Gradient-group outputs waiting for their decision error, and the output phase track
  int out_hist_x[$];
  int out_hist_y[$];
  real phase_track;
  real phase_last;
  real phase_sum[2];
  int phase_seen;

  function automatic int sext(logic [31:0] value, int bits);
    return int'(value << (32 - bits)) >>> (32 - bits);
  endfunction

  function automatic int clip(int value, int bits);
    int top = (1 << (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int noise(int span);
    return $urandom_range(0, 2 * span) - span;
  endfunction

  function automatic int qpsk(int amplitude);
    return $urandom_range(0, 1) ? amplitude : -amplitude;
  endfunction

  // Draw one block of the mixed 2x2 signal at two samples per symbol
  task automatic draw_mixed_block();
    real ca;
    real sa;
    real cp;
    real sp;
    ca = $cos(mix_angle);
    sa = $sin(mix_angle);
    cp = $cos(mix_phase);
    sp = $sin(mix_phase);
    tx_x_re[0] = tx_x_re[P];
    tx_x_im[0] = tx_x_im[P];
    tx_y_re[0] = tx_y_re[P];
    tx_y_im[0] = tx_y_im[P];
    for (int m = 1; m <= P; m++) begin
      tx_x_re[m] = qpsk(120);
      tx_x_im[m] = qpsk(120);
      tx_y_re[m] = qpsk(120);
      tx_y_im[m] = qpsk(120);
    end
    for (int n = 0; n < S; n++) begin
      real sxr, sxi, syr, syi, yr, yi;
      int m = n >> 1;
      if (n[0] == 0) begin
        sxr = tx_x_re[m];
        sxi = tx_x_im[m];
        syr = tx_y_re[m];
        syi = tx_y_im[m];
      end else begin
        sxr = 0.5 * (tx_x_re[m] + tx_x_re[m+1]);
        sxi = 0.5 * (tx_x_im[m] + tx_x_im[m+1]);
        syr = 0.5 * (tx_y_re[m] + tx_y_re[m+1]);
        syi = 0.5 * (tx_y_im[m] + tx_y_im[m+1]);
      end
      // x = ca sx + sa e^{j phase} sy, y = -sa e^{-j phase} sx + ca sy
      yr = sa * (cp * syr - sp * syi);
      yi = sa * (cp * syi + sp * syr);
      in_x[2*n] = clip(int'(ca * sxr + yr) + noise(2), W_SMP);
      in_x[2*n+1] = clip(int'(ca * sxi + yi) + noise(2), W_SMP);
      yr = -sa * (cp * sxr + sp * sxi);
      yi = -sa * (cp * sxi - sp * sxr);
      in_y[2*n] = clip(int'(ca * syr + yr) + noise(2), W_SMP);
      in_y[2*n+1] = clip(int'(ca * syi + yi) + noise(2), W_SMP);
    end
  endtask

  task automatic draw_random_block(int span);
    for (int k = 0; k < 2 * S; k++) begin
      in_x[k] = clip(noise(span), W_SMP);
      in_y[k] = clip(noise(span), W_SMP);
    end
  endtask

  task automatic draw_errors(int span);
    for (int k = 0; k < 2 * G; k++) begin
      err_x[k] = clip(noise(span), W_ERR);
      err_y[k] = clip(noise(span), W_ERR);
    end
  endtask

  // Quarter-turn phase of a block of QPSK outputs, from their fourth power
  function automatic real qpsk_phase(int base);
    real sum_re = 0.0;
    real sum_im = 0.0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < G; k++) begin
        real zr, zi, ar, ai;
        zr = real'(pol ? out_hist_y[base+2*k] : out_hist_x[base+2*k]);
        zi = real'(pol ? out_hist_y[base+2*k+1] : out_hist_x[base+2*k+1]);
        ar = zr * zr - zi * zi;
        ai = 2.0 * zr * zi;
        sum_re += ar * ar - ai * ai;
        sum_im += 2.0 * ar * ai;
      end
    end
    return ($atan2(-sum_im, -sum_re)) / 4.0;
  endfunction

  // Decision errors as a phase recovery with a fixed bias would form them
  task automatic biased_errors();
    real phase;
    phase = qpsk_phase(0) + PIN_BIAS;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < G; k++) begin
        real zr, zi, ur, ui, er, ei;
        zr = real'(pol ? out_hist_y[2*k] : out_hist_x[2*k]);
        zi = real'(pol ? out_hist_y[2*k+1] : out_hist_x[2*k+1]);
        ur = zr * $cos(phase) + zi * $sin(phase);
        ui = zi * $cos(phase) - zr * $sin(phase);
        ur = ur - ((ur < 0.0) ? -128.0 : 128.0);
        ui = ui - ((ui < 0.0) ? -128.0 : 128.0);
        er = ur * $cos(phase) - ui * $sin(phase);
        ei = ur * $sin(phase) + ui * $cos(phase);
        if (pol == 0) begin
          err_x[2*k] = clip(int'(er), W_ERR);
          err_x[2*k+1] = clip(int'(ei), W_ERR);
        end else begin
          err_y[2*k] = clip(int'(er), W_ERR);
          err_y[2*k+1] = clip(int'(ei), W_ERR);
        end
      end
    end
  endtask

  // Keep the gradient group of this cycle's outputs
  task automatic record_outputs();
    for (int k = 0; k < 2 * G; k++) begin
      out_hist_x.push_back(sext(32'(eq_x[k*W_SYM+:W_SYM]), W_SYM));
      out_hist_y.push_back(sext(32'(eq_y[k*W_SYM+:W_SYM]), W_SYM));
    end
    if (out_hist_x.size() > 2 * G * ERR_DELAY) begin
      for (int k = 0; k < 2 * G; k++) begin
        void'(out_hist_x.pop_front());
        void'(out_hist_y.pop_front());
      end
    end
  endtask

  // Follow the output phase across quarter-turn wraps
  task automatic track_phase();
    real now;
    real step;
    now  = qpsk_phase(2 * G * (ERR_DELAY - 1));
    step = now - phase_last;
    step = step - QUARTER * $floor(step / QUARTER + 0.5);
    phase_track += step;
    phase_last = now;
    phase_seen++;
  endtask

  task automatic set_cfg_field(int lsb, int width, int value);
    for (int b = 0; b < width; b++) reg_stg_cfg[lsb+b] = value[b];
  endtask

  // Pack the current stimulus onto the ports
  task automatic drive_ports();
    for (int k = 0; k < 2 * S; k++) begin
      cdc_x[k*W_SMP+:W_SMP] = in_x[k][W_SMP-1:0];
      cdc_y[k*W_SMP+:W_SMP] = in_y[k][W_SMP-1:0];
    end
    for (int k = 0; k < 2 * G; k++) begin
      cpr_err_x[k*W_ERR+:W_ERR] = err_x[k][W_ERR-1:0];
      cpr_err_y[k*W_ERR+:W_ERR] = err_y[k][W_ERR-1:0];
    end
  endtask

  task automatic report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("cycle %0d: %s", cycle, what);
    if (failure == "") failure = what;
  endtask

  // Compare every output with the model
  task automatic compare_outputs();
    checks++;
    for (int k = 0; k < 2 * P; k++) begin
      if (eq_x[k*W_SYM+:W_SYM] == {1'b0, {(W_SYM - 1) {1'b1}}} ||
          eq_x[k*W_SYM+:W_SYM] == {1'b1, {(W_SYM - 1) {1'b0}}}) begin
        rail_count++;
      end
    end
    if (eq_tag !== exp_tag[W_TAG-1:0]) begin
      report($sformatf("eq_tag %h, model %h", eq_tag, exp_tag[W_TAG-1:0]));
    end
    if (eq_tap_rdata !== exp_rdata) begin
      report($sformatf("eq_tap_rdata %h, model %h (addr %0d)", eq_tap_rdata, exp_rdata,
                       reg_eq_tap_addr));
    end
    for (int k = 0; k < 2 * P; k++) begin
      int got_x = sext(32'(eq_x[k*W_SYM+:W_SYM]), W_SYM);
      int got_y = sext(32'(eq_y[k*W_SYM+:W_SYM]), W_SYM);
      if (got_x !== exp_x[k]) begin
        report($sformatf("eq_x word %0d is %0d, model %0d", k, got_x, exp_x[k]));
      end
      if (got_y !== exp_y[k]) begin
        report($sformatf("eq_y word %0d is %0d, model %0d", k, got_y, exp_y[k]));
      end
    end
  endtask

  // Centre-spike taps pass input sample 2k - (C - 1) straight through
  int spike_hist_x[$];
  int spike_hist_y[$];

  task automatic check_spike_passthrough();
    int base;
    if (spike_hist_x.size() < (L_EQ + 1) * 2 * S) return;
    base = spike_hist_x.size() - (L_EQ + 1) * 2 * S;
    for (int k = 0; k < P; k++) begin
      int n = 2 * k - (C - 1);
      for (int part = 0; part < 2; part++) begin
        int want_x = spike_hist_x[base+2*n+part];
        int want_y = spike_hist_y[base+2*n+part];
        if (sext(32'(eq_x[(2*k+part)*W_SYM+:W_SYM]), W_SYM) != want_x) begin
          report($sformatf("spike lane %0d part %0d x is not input sample %0d", k, part, n));
        end
        if (sext(32'(eq_y[(2*k+part)*W_SYM+:W_SYM]), W_SYM) != want_y) begin
          report($sformatf("spike lane %0d part %0d y is not input sample %0d", k, part, n));
        end
      end
    end
    spike_checks++;
  endtask

  // Radius dispersion of the gradient group, relative to the QPSK radius
  function automatic real radius_dispersion();
    real sum = 0.0;
    for (int k = 0; k < G; k++) begin
      int xr = sext(32'(eq_x[(2*k)*W_SYM+:W_SYM]), W_SYM);
      int xi = sext(32'(eq_x[(2*k+1)*W_SYM+:W_SYM]), W_SYM);
      int yr = sext(32'(eq_y[(2*k)*W_SYM+:W_SYM]), W_SYM);
      int yi = sext(32'(eq_y[(2*k+1)*W_SYM+:W_SYM]), W_SYM);
      sum += (magnitude(xr * xr + xi * xi - R_CMA_QPSK) + magnitude(yr * yr + yi * yi - R_CMA_QPSK)) /
          real'(R_CMA_QPSK);
    end
    return sum / (2 * G);
  endfunction

  // Find the integer symbols just below and just above each RDE threshold
  task automatic find_edges();
    int thresholds[4][8];
    int counts[4];
    counts[0] = 0;
    counts[1] = 2;
    counts[2] = 4;
    counts[3] = 8;
    thresholds[1][0] = 24576;
    thresholds[1][1] = 57344;
    thresholds[2][0] = 13824;
    thresholds[2][1] = 32256;
    thresholds[2][2] = 50688;
    thresholds[2][3] = 69120;
    thresholds[3][0] = 9600;
    thresholds[3][1] = 22400;
    thresholds[3][2] = 35200;
    thresholds[3][3] = 48000;
    thresholds[3][4] = 67200;
    thresholds[3][5] = 86400;
    thresholds[3][6] = 105600;
    thresholds[3][7] = 137600;
    for (int fmt = 1; fmt < 4; fmt++) begin
      edge_count[fmt] = 0;
      for (int i = 0; i < counts[fmt]; i++) begin
        int thr = thresholds[fmt][i];
        int below = -1;
        int above = 1 << 30;
        int below_re = 0, below_im = 0, above_re = 0, above_im = 0;
        for (int a = 0; a < 512; a++) begin
          for (int b = a; b < 512; b++) begin
            int r2 = a * a + b * b;
            if (r2 < thr && r2 > below) begin
              below = r2;
              below_re = a;
              below_im = b;
            end
            if (r2 >= thr && r2 < above) begin
              above = r2;
              above_re = a;
              above_im = b;
            end
          end
        end
        edge_re[fmt][edge_count[fmt]] = below_re;
        edge_im[fmt][edge_count[fmt]] = below_im;
        edge_re[fmt][edge_count[fmt]+1] = above_re;
        edge_im[fmt][edge_count[fmt]+1] = above_im;
        edge_count[fmt] += 2;
        $display("format %0d threshold %0d: nearest symbols at %0d and %0d", fmt, thr, below,
                 above);
      end
    end
  endtask

  task automatic draw_edge_block(int fmt);
    for (int n = 0; n < S; n++) begin
      int pick = $urandom_range(0, edge_count[fmt] - 1);
      int re = edge_re[fmt][pick];
      int im = edge_im[fmt][pick];
      if ($urandom_range(0, 1)) begin
        int swap = re;
        re = im;
        im = swap;
      end
      in_x[2*n] = $urandom_range(0, 1) ? re : -re;
      in_x[2*n+1] = $urandom_range(0, 1) ? im : -im;
      pick = $urandom_range(0, edge_count[fmt] - 1);
      in_y[2*n] = $urandom_range(0, 1) ? edge_re[fmt][pick] : -edge_re[fmt][pick];
      in_y[2*n+1] = $urandom_range(0, 1) ? edge_im[fmt][pick] : -edge_im[fmt][pick];
    end
  endtask

  // Accumulate output power and cross-correlation within the block
  task automatic accumulate_xcorr();
    for (int k = 0; k < P; k++) begin
      int xr = sext(32'(eq_x[(2*k)*W_SYM+:W_SYM]), W_SYM);
      int xi = sext(32'(eq_x[(2*k+1)*W_SYM+:W_SYM]), W_SYM);
      power_x += real'(xr * xr + xi * xi);
      for (int lag = -3; lag <= 3; lag++) begin
        if (k + lag >= 0 && k + lag < P) begin
          int yr = sext(32'(eq_y[(2*(k+lag))*W_SYM+:W_SYM]), W_SYM);
          int yi = sext(32'(eq_y[(2*(k+lag)+1)*W_SYM+:W_SYM]), W_SYM);
          xcorr_re[lag+3] += real'(xr * yr + xi * yi);
          xcorr_im[lag+3] += real'(xi * yr - xr * yi);
        end
      end
    end
    for (int k = 0; k < P; k++) begin
      int yr = sext(32'(eq_y[(2*k)*W_SYM+:W_SYM]), W_SYM);
      int yi = sext(32'(eq_y[(2*k+1)*W_SYM+:W_SYM]), W_SYM);
      power_y += real'(yr * yr + yi * yi);
    end
  endtask

  // Per-cycle stimulus of each scenario
  task automatic stimulus();
    bit commit = 0;
    rst_n = 1;
    seq_eq_init = 0;
    seq_eq_swap = 0;
    reg_eq_snap = 0;
    cpr_err_valid = 0;
    for (int k = 0; k < 2 * G; k++) begin
      err_x[k] = 0;
      err_y[k] = 0;
    end
    cdc_tag = '0;
    cdc_tag[TAG_VALID] = 1'b1;
    cdc_tag[TAG_BIDX_LSB+:W_BIDX] = W_BIDX'(block_index);
    reg_eq_tap_addr = W_EQ_TAPADDR'(cycle % (4 * T));

    case (scenario)
      SC_SPIKE: begin
        // Hold the start taps, swap twice
        draw_random_block(400);
        seq_eq_mode = EQ_MODE_HOLD;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 150 || cycle == 300) seq_eq_swap = 1;
        if (cycle == 200) cdc_tag[TAG_VALID] = 1'b0;
      end
      SC_SNAP: begin
        // Adapt on noise and read the snapshot while taps move
        draw_mixed_block();
        seq_eq_mode = (cycle < 5) ? EQ_MODE_HOLD : EQ_MODE_CMA;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 3) begin
          set_cfg_field(CFG_EQ_MU_CMA_LSB, 4, 2);
          commit = 1;
        end
        if (cycle == 4 || (cycle > 100 && cycle % (4 * T + 3) == 0)) reg_eq_snap = 1;
      end
      SC_CMA: begin
        // Separate a rotated polarization pair
        draw_mixed_block();
        seq_eq_mode = (cycle < 5) ? EQ_MODE_HOLD : EQ_MODE_CMA;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 3) begin
          set_cfg_field(CFG_EQ_MU_CMA_LSB, 4, cma_mu);
          commit = 1;
        end
        if (cycle % 500 == 0) reg_eq_snap = 1;
      end
      SC_DD: begin
        // Inject decision errors through the carrier recovery port
        draw_mixed_block();
        seq_eq_mode = (cycle < 5) ? EQ_MODE_HOLD : EQ_MODE_DD;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 3 || cycle == 400) begin
          set_cfg_field(CFG_EQ_MU_DD_LSB, 4, (cycle == 3) ? 3 : 7);
          commit = 1;
        end
        draw_errors((cycle < 600) ? 300 : 2047);
        cpr_err_valid = ($urandom_range(0, 7) != 0);
        if (cycle % 97 == 0) reg_eq_snap = 1;
      end
      SC_PIN: begin
        // Decision errors with a constant phase bias, which the pin must hold off the taps
        draw_mixed_block();
        seq_eq_mode = (cycle < 5) ? EQ_MODE_HOLD : EQ_MODE_DD;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 3) begin
          set_cfg_field(CFG_EQ_MU_DD_LSB, 4, 8);
          commit = 1;
        end
        if (out_hist_x.size() == 2 * G * ERR_DELAY) begin
          biased_errors();
          cpr_err_valid = 1;
        end
      end
      SC_GAIN: begin
        // Change format in HOLD, then in DD while updates are in flight
        draw_random_block(200);
        seq_eq_mode = (cycle < 600) ? EQ_MODE_HOLD : EQ_MODE_DD;
        if (cycle == 2) seq_eq_init = 1;
        if (cycle == 303) seq_eq_swap = 1;
        if (cycle % 100 == 3 && cycle < 900) begin
          int next;
          next = GAIN_FORMATS[cycle/100];
          if (cycle < 600 && next != gain_fmt) begin
            gain_tap = (gain_tap * FORMAT_GAIN[gain_fmt][next]) >>> 14;
          end
          if (cycle == 303) gain_swapped = 1;
          gain_fmt = next;
          commit = 1;
        end
        if (cycle % 100 == 1 && cycle < 900) begin
          set_cfg_field(CFG_FMT_LSB, 2, GAIN_FORMATS[cycle/100]);
          set_cfg_field(CFG_EQ_MU_DD_LSB, 4, 6);
        end
        if (cycle % 100 == 30 && cycle < 600) reg_eq_snap = 1;
        if (cycle % 100 > 30 && cycle % 100 <= 30 + 4 * T) begin
          reg_eq_tap_addr = W_EQ_TAPADDR'(cycle % 100 - 31);
        end
        draw_errors(300);
        cpr_err_valid = 1;
      end
      SC_RINGS: begin
        // Feed symbols next to the RDE thresholds, restarting the taps often
        if (cycle == 1 || cycle == 698 || cycle == 1398) begin
          set_cfg_field(CFG_FMT_LSB, 2, (cycle == 1) ? 1 : ((cycle == 698) ? 2 : 3));
          set_cfg_field(CFG_EQ_MU_RDE_LSB, 4, 2);
        end
        if (cycle == 3 || cycle == 700 || cycle == 1400) begin
          ring_fmt = (cycle == 3) ? 1 : ((cycle == 700) ? 2 : 3);
          commit = 1;
        end
        draw_edge_block((ring_fmt == 0) ? 1 : ring_fmt);
        seq_eq_mode = (cycle < 5) ? EQ_MODE_HOLD : EQ_MODE_RDE;
        if (cycle % 64 == 2) seq_eq_init = 1;
        reg_eq_snap = 1;
      end
      default: begin
        // Everything at random, with resets in traffic
        if ($urandom_range(0, 3) == 0) draw_random_block(511);
        else draw_mixed_block();
        draw_errors($urandom_range(0, 1) ? 2047 : 200);
        cpr_err_valid = $urandom_range(0, 1);
        if ($urandom_range(0, 49) == 0) seq_eq_mode = 2'($urandom_range(0, 3));
        seq_eq_init = ($urandom_range(0, 299) == 0);
        seq_eq_swap = ($urandom_range(0, 299) == 0);
        reg_eq_snap = ($urandom_range(0, 9) == 0);
        reg_eq_tap_addr = W_EQ_TAPADDR'($urandom_range(0, (1 << W_EQ_TAPADDR) - 1));
        cdc_tag[TAG_VALID] = ($urandom_range(0, 15) != 0);
        for (int b = TAG_SFS; b < TAG_BIDX_LSB; b++) cdc_tag[b] = ($urandom_range(0, 7) == 0);
        if (!pre_last && $urandom_range(0, 99) == 0) begin
          set_cfg_field(CFG_FMT_LSB, 2, $urandom_range(0, 3));
          set_cfg_field(CFG_EQ_MU_CMA_LSB, 4, $urandom_range(0, 15));
          set_cfg_field(CFG_EQ_MU_RDE_LSB, 4, $urandom_range(0, 15));
          set_cfg_field(CFG_EQ_MU_DD_LSB, 4, $urandom_range(0, 15));
          since_stage = 0;
        end
        if ($urandom_range(0, 1499) == 0) begin
          rst_n = 0;
          resets++;
          since_stage = 0;
        end
        if (since_commit < 8 || since_stage < 2 || !rst_n) cdc_tag[TAG_PRE] = 1'b0;
        since_commit = cdc_tag[TAG_PRE] ? 0 : since_commit + 1;
        since_stage++;
        commit = cdc_tag[TAG_PRE];
      end
    endcase

    // Send each commit block one cycle after its TAG_PRE block, as the control unit does
    if (scenario == SC_RANDOM) begin
      cdc_tag[TAG_COMMIT] = pre_last && rst_n;
    end else begin
      cdc_tag[TAG_PRE] = commit;
      cdc_tag[TAG_COMMIT] = pre_last;
    end
    pre_last = commit && rst_n;
    block_index++;
  endtask

  initial begin
    string name;
    int mode_count[4];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mu=%d", cma_mu)) cma_mu = 9;
    if (!$value$plusargs("scenario=%s", name)) name = "spike";
    case (name)
      "spike": scenario = SC_SPIKE;
      "snap": scenario = SC_SNAP;
      "cma": scenario = SC_CMA;
      "dd": scenario = SC_DD;
      "random": scenario = SC_RANDOM;
      "rings": scenario = SC_RINGS;
      "pin": scenario = SC_PIN;
      "gain": scenario = SC_GAIN;
      default: $fatal(1, "unknown scenario %s", name);
    endcase
    cycles = (scenario == SC_CMA || scenario == SC_RANDOM) ? 6000 :
        ((scenario == SC_RINGS) ? 2100 : ((scenario == SC_PIN) ? 3000 : 1500));
    ring_fmt = 0;
    gain_fmt = 0;
    gain_tap = 16384;
    gain_swapped = 0;
    gain_checks = 0;
    resets = 0;
    phase_track = 0.0;
    phase_last = 0.0;
    phase_sum[0] = 0.0;
    phase_sum[1] = 0.0;
    phase_seen = 0;
    if (scenario == SC_RINGS) find_edges();
    void'($urandom(seed));
    mix_angle = (scenario == SC_CMA || scenario == SC_SNAP) ? 0.6 : 0.3;
    mix_phase = 0.4;
    $display("tb_equalizer: P=%0d taps=%0d scenario %s seed %0d, %0d cycles", P, T, name, seed,
             cycles);

    model = msl_equalizer_model_new(P);
    msl_equalizer_model_set_err_latency(model, L_FRQ + L_CPR_ERR);
    reg_stg_cfg = '0;
    seq_eq_mode = EQ_MODE_HOLD;
    block_index = 0;
    for (int m = 0; m <= P; m++) begin
      tx_x_re[m] = 0;
      tx_x_im[m] = 0;
      tx_y_re[m] = 0;
      tx_y_im[m] = 0;
    end

    // Reset for a few cycles from random state
    for (cycle = 0; cycle < 3; cycle++) begin
      @(negedge clk);
      draw_random_block(511);
      rst_n = 0;
      seq_eq_init = 0;
      seq_eq_swap = 0;
      reg_eq_snap = 0;
      cpr_err_valid = 0;
      cdc_tag = '0;
      reg_eq_tap_addr = '0;
      drive_ports();
      msl_equalizer_model_step(model, 0, in_x, in_y, 0, reg_stg_cfg, 0, 0, 0, err_x, err_y, 0, 0,
                               0, exp_rdata, exp_x, exp_y, exp_tag);
      #1 compare_outputs();
    end

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      stimulus();
      drive_ports();
      msl_equalizer_model_step(model, int'(rst_n), in_x, in_y, int'(cdc_tag), reg_stg_cfg,
                               int'(seq_eq_mode), int'(seq_eq_init), int'(seq_eq_swap), err_x,
                               err_y, int'(cpr_err_valid), int'(reg_eq_snap),
                               int'(reg_eq_tap_addr), exp_rdata, exp_x, exp_y, exp_tag);
      mode_count[seq_eq_mode]++;
      #1 compare_outputs();

      // Spike pass-through while the start taps hold
      if (scenario == SC_SPIKE) begin
        for (int k = 0; k < 2 * S; k++) begin
          spike_hist_x.push_back(in_x[k]);
          spike_hist_y.push_back(in_y[k]);
        end
        if (cycle >= 2 + L_EQ + 2 && cycle < 150 + L_EQ) check_spike_passthrough();
        if (spike_hist_x.size() > 4 * 2 * S * (L_EQ + 2)) begin
          for (int k = 0; k < 2 * S; k++) begin
            void'(spike_hist_x.pop_front());
            void'(spike_hist_y.pop_front());
          end
        end
      end

      // Snapshot right after the start holds the spike, once reads leave reset
      if (scenario == SC_SNAP && cycle >= L_EQ && cycle < L_EQ + 4 * T) begin
        int addr;
        int want;
        addr = (cycle - 1) % (4 * T);
        want = ((addr == C) || (addr == 3 * T + C)) ? 32'h0000_4000 : 0;
        if (eq_tap_rdata != want) report($sformatf("start snapshot word %0d is %h", addr,
                                                   eq_tap_rdata));
        snap_checks++;
      end

      // Radius dispersion before and after adaptation
      if (scenario == SC_CMA && cycle >= 100 && cycle < 300) begin
        disp_early += radius_dispersion();
        disp_early_count++;
      end
      if (scenario == SC_CMA && cycle >= cycles - 500) begin
        disp_late += radius_dispersion();
        disp_late_count++;
        accumulate_xcorr();
      end

      // Output phase under biased decisions
      if (scenario == SC_PIN) begin
        record_outputs();
        if (cycle > 2 * ERR_DELAY) track_phase();
        if (cycle >= cycles / 2) phase_sum[(4*cycle)/cycles-2] += phase_track;
        if (cycle % 500 == 0) $display("cycle %0d: output phase %f degrees", cycle,
                                       phase_track * 57.29577951308232);
      end

      // Centre taps scaled by the gain of each format change
      if (scenario == SC_GAIN && cycle % 100 > 31 && cycle % 100 <= 31 + 4 * T && cycle < 600)
      begin
        int addr;
        int want;
        bit centre;
        addr = cycle % 100 - 32;
        centre = gain_swapped ? (addr == T + C || addr == 2 * T + C) : (addr == C || addr == 3 * T + C);
        want = centre ? (gain_tap & 16'hffff) : 0;
        if (eq_tap_rdata != want) begin
          report($sformatf("snapshot word %0d is %h, %h after the format gains", addr, eq_tap_rdata,
                           want));
        end
        if (centre) begin
          gain_checks++;
          if (addr == C || addr == T + C) begin
            $display("cycle %0d: format %0d, centre tap %0d", cycle, gain_fmt, gain_tap);
          end
        end
      end

      if (cycle % 1000 == 0) $display("cycle %0d: %0d checks, %0d errors", cycle, checks, errors);
    end

    $display("modes HOLD %0d CMA %0d RDE %0d DD %0d", mode_count[0], mode_count[1],
             mode_count[2], mode_count[3]);
    $display("%0d output words at the rails, %0d resets in traffic", rail_count, resets);
    if (scenario == SC_SPIKE) begin
      $display("spike pass-through checked on %0d blocks", spike_checks);
      if (spike_checks < 100) report("too few spike pass-through checks");
    end
    if (scenario == SC_SNAP) begin
      $display("start snapshot checked on %0d words", snap_checks);
      if (snap_checks != 4 * T) report("start snapshot not fully read");
    end
    if (scenario == SC_CMA) begin
      disp_early /= disp_early_count;
      disp_late /= disp_late_count;
      $display("radius dispersion %f early, %f late", disp_early, disp_late);
      if (!(disp_late < 0.5 * disp_early)) report("CMA did not reduce the radius dispersion");
      for (int lag = 0; lag < 7; lag++) begin
        real coeff;
        coeff = $sqrt((xcorr_re[lag] ** 2 + xcorr_im[lag] ** 2) / (power_x * power_y));
        $display("output cross-correlation at lag %0d: %f", lag - 3, coeff);
        if (!(coeff < 0.2)) report("both outputs carry the same polarization");
      end
    end

    if (scenario == SC_GAIN) begin
      $display("scaled centre taps checked on %0d words", gain_checks);
      if (gain_checks != 12) report("scaled centre taps not fully read");
    end

    if (scenario == SC_PIN) begin
      real turn;
      turn = (phase_sum[1] - phase_sum[0]) / (cycles / 4) * 57.29577951308232;
      $display("mean output phase of the last quarter %f degrees from the third quarter", turn);
      if (phase_seen < cycles / 2) report("output phase not followed");
      if (!(turn < 3.0 && turn > -3.0)) report("common tap phase still turns under biased decisions");
    end

    $display("%0d cycles compared with the model, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", failure);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $fatal(1, "watchdog");
  end

endmodule
