// Equalizer block tap checker

module msl_eq_block_chk #(
    parameter int P = 32,
    parameter int TAPS = 15,
    parameter int LATENCY = 8,
    parameter int W_SMP = 10,
    parameter int W_SYM = 10,
    parameter int W_TAP = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [4*P*W_SMP-1:0] cdc_x,
    input logic [4*P*W_SMP-1:0] cdc_y,
    input logic [4*TAPS*2*W_TAP-1:0] eq_taps,
    input logic [2*P*W_SYM-1:0] eq_x,
    input logic [2*P*W_SYM-1:0] eq_y
);

  localparam int S = 2 * P;
  localparam int HISTORY = TAPS - 2;
  localparam int DEPTH = LATENCY + 1;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  int  since_reset;
  int  history_re                         [    2][HISTORY];
  int  history_im                         [    2][HISTORY];
  int  expect_re                          [DEPTH][      2] [P];
  int  expect_im                          [DEPTH][      2] [P];
  int  write_slot;
  bit  block_bad;
  int  bad_lane;
  int  bad_pol;

  function automatic int smp_re(input logic [4*P*W_SMP-1:0] bus, input int n);
    return int'($signed(bus[2*n*W_SMP+:W_SMP]));
  endfunction

  function automatic int smp_im(input logic [4*P*W_SMP-1:0] bus, input int n);
    return int'($signed(bus[(2*n+1)*W_SMP+:W_SMP]));
  endfunction

  function automatic int tap_re(input int fir, input int tap);
    return int'($signed(eq_taps[(fir*TAPS+tap)*2*W_TAP+:W_TAP]));
  endfunction

  function automatic int tap_im(input int fir, input int tap);
    return int'($signed(eq_taps[(fir*TAPS+tap)*2*W_TAP+W_TAP+:W_TAP]));
  endfunction

  function automatic int round_sat(input longint sum);
    longint value;
    value = (sum + 8192) >>> 14;
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    return int'(value);
  endfunction

  // Filter each block with the taps held while it is on the input, and compare LATENCY later
  always @(posedge clk) begin
    int x_re[2][S+HISTORY], x_im[2][S+HISTORY];
    int read_slot;
    longint acc_re, acc_im;

    if (!rst_n) begin
      since_reset <= 0;
      write_slot  <= 0;
      block_bad   <= 1'b0;
      for (int pol = 0; pol < 2; pol++)
      for (int n = 0; n < HISTORY; n++) begin
        history_re[pol][n] <= 0;
        history_im[pol][n] <= 0;
      end
    end else begin

      // Gather the history and the new block
      for (int pol = 0; pol < 2; pol++) begin
        for (int n = 0; n < HISTORY; n++) begin
          x_re[pol][n] = history_re[pol][n];
          x_im[pol][n] = history_im[pol][n];
        end
        for (int n = 0; n < S; n++) begin
          x_re[pol][HISTORY+n] = smp_re(pol == 0 ? cdc_x : cdc_y, n);
          x_im[pol][HISTORY+n] = smp_im(pol == 0 ? cdc_x : cdc_y, n);
        end
        for (int n = 0; n < HISTORY; n++) begin
          history_re[pol][n] <= x_re[pol][S+n];
          history_im[pol][n] <= x_im[pol][S+n];
        end
      end

      // Butterfly of the four filters, one tap set for every lane
      for (int pol = 0; pol < 2; pol++) begin
        for (int k = 0; k < P; k++) begin
          acc_re = 0;
          acc_im = 0;
          for (int t = 0; t < TAPS; t++) begin
            int n;
            n = HISTORY + 2 * k + 1 - t;
            for (int source = 0; source < 2; source++) begin
              int fir;
              fir = 2 * pol + source;
              acc_re += longint'(tap_re(
                  fir, t
              )) * x_re[source][n] - longint'(tap_im(
                  fir, t
              )) * x_im[source][n];
              acc_im += longint'(tap_re(
                  fir, t
              )) * x_im[source][n] + longint'(tap_im(
                  fir, t
              )) * x_re[source][n];
            end
          end
          expect_re[write_slot][pol][k] <= round_sat(acc_re);
          expect_im[write_slot][pol][k] <= round_sat(acc_im);
        end
      end
      write_slot <= (write_slot + 1) % DEPTH;

      // Compare the block that entered LATENCY cycles ago
      read_slot = (write_slot + DEPTH - LATENCY) % DEPTH;
      block_bad <= 1'b0;
      if (since_reset >= LATENCY) begin
        for (int pol = 0; pol < 2; pol++) begin
          for (int k = 0; k < P; k++) begin
            logic [2*P*W_SYM-1:0] bus;
            bus = pol == 0 ? eq_x : eq_y;
            if (int'($signed(
                    bus[2*k*W_SYM+:W_SYM]
                )) != expect_re[read_slot][pol][k] || int'($signed(
                    bus[(2*k+1)*W_SYM+:W_SYM]
                )) != expect_im[read_slot][pol][k]) begin
              block_bad <= 1'b1;
              bad_lane  <= k;
              bad_pol   <= pol;
            end
          end
        end
      end
      if (since_reset < LATENCY + 1) since_reset <= since_reset + 1;
    end
  end

  // Every lane of a block is filtered with the one tap set held while the block was on the input
  a_block_one_tap_set :
  assert property (@(posedge clk) disable iff (checks_off) !block_bad)
  else
    $error(
        "equalizer output lane %0d of polarization %0d is not filtered by its block's taps",
        bad_lane,
        bad_pol
    );

endmodule

bind msl_equalizer msl_eq_block_chk #(
    .P      (P),
    .TAPS   (EQ_TAPS),
    .LATENCY(L_EQ),
    .W_SMP  (W_SMP),
    .W_SYM  (W_SYM),
    .W_TAP  (W_TAP)
) u_msl_eq_block_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .cdc_x  (cdc_x),
    .cdc_y  (cdc_y),
    .eq_taps(eq_taps),
    .eq_x   (eq_x),
    .eq_y   (eq_y)
);
