// Dispersion compensation

module msl_cdc (
    clk,
    rst_n,
    tim_x,
    tim_y,
    tim_tag,
    reg_stg_cfg,
    reg_cd_wr_en,
    reg_cd_wr_bank,
    reg_cd_wr_addr,
    reg_cd_wr_data,
    cdc_x,
    cdc_y,
    cdc_tag,
    cdc_ted,
    cdc_ted_valid,
    cdc_bank_active
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_DATA = 16;
  localparam integer W_CPLX = 2 * W_DATA;
  localparam integer W_SPEC = NFFT * W_CPLX;
  localparam integer PRESCALE = 5;
  localparam integer FFT_LAT = 3 * LOG2_NFFT;
  localparam integer CMUL_LAT = 3;
  localparam integer LATENCY = 1 + FFT_LAT + CMUL_LAT + FFT_LAT + 1;
  localparam integer HALF_WIDTH = (P + 9) / 10 + 11;
  localparam integer TED_PAIRS = 2 * HALF_WIDTH + 1;
  localparam integer W_BAND = 2 * TED_PAIRS * W_CPLX;
  localparam integer TED_LAT = 1 + FFT_LAT + CMUL_LAT + 3 + $clog2(4 * HALF_WIDTH + 2);
  localparam integer SEL_DELAY = FFT_LAT - 1;
  localparam integer FFT_SHIFTS = (1 << LOG2_NFFT) - 1;
  localparam integer IFFT_SHIFTS = 0;

  input wire clk;
  input wire rst_n;
  input wire [W_SMP_BUS-1:0] tim_x;
  input wire [W_SMP_BUS-1:0] tim_y;
  input wire [W_TAG-1:0] tim_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bank select field is used here
  input wire [W_CFG-1:0] reg_stg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_cd_wr_en;
  input wire reg_cd_wr_bank;
  input wire [LOG2_NFFT-1:0] reg_cd_wr_addr;
  input wire [2*W_COEF-1:0] reg_cd_wr_data;
  output wire [W_SMP_BUS-1:0] cdc_x;
  output wire [W_SMP_BUS-1:0] cdc_y;
  output wire [W_TAG-1:0] cdc_tag;
  output wire [W_TED-1:0] cdc_ted;
  output wire cdc_ted_valid;
  output reg cdc_bank_active;

  reg [W_SMP_BUS-1:0] cur_x_s1;
  reg [W_SMP_BUS-1:0] cur_y_s1;
  reg [W_SMP_BUS-1:0] hist_x_s1;
  reg [W_SMP_BUS-1:0] hist_y_s1;
  reg [LATENCY*W_TAG-1:0] tag_line;
  reg bank_sel_s1;
  reg [SEL_DELAY-1:0] sel_line;
  reg wr_en_s1;
  reg wr_bank_s1;
  reg [LOG2_NFFT-1:0] wr_addr_s1;
  reg [2*W_COEF-1:0] wr_data_s1;
  wire [W_SPEC-1:0] fft_in_x;
  wire [W_SPEC-1:0] fft_in_y;
  wire [W_SPEC-1:0] fft_out_x;
  wire [W_SPEC-1:0] fft_out_y;
  wire [W_SPEC-1:0] coef;
  wire [W_SPEC-1:0] spec_x;
  wire [W_SPEC-1:0] spec_y;
  wire [W_BAND-1:0] rolloff_x;
  wire [W_BAND-1:0] rolloff_y;
  wire [W_SPEC-1:0] ifft_in_x;
  wire [W_SPEC-1:0] ifft_in_y;
  /* verilator lint_off UNUSEDSIGNAL */  // the first S inverse outputs are the overlap-save wrap
  wire [W_SPEC-1:0] ifft_out_x;
  wire [W_SPEC-1:0] ifft_out_y;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  genvar bin;
  genvar pair;

  // Register the block, zero when invalid, and keep the previous one
  always @(posedge clk) begin
    cur_x_s1  <= tim_x & {W_SMP_BUS{tim_tag[TAG_VALID]}};
    cur_y_s1  <= tim_y & {W_SMP_BUS{tim_tag[TAG_VALID]}};
    hist_x_s1 <= cur_x_s1;
    hist_y_s1 <= cur_y_s1;
  end

  // Delay tags with their blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_line <= {(LATENCY * W_TAG) {1'b0}};
    else tag_line <= {tag_line[(LATENCY-1)*W_TAG-1:0], tim_tag};
  end

  assign cdc_tag = tag_line[(LATENCY-1)*W_TAG+:W_TAG];
  assign cdc_ted_valid = tag_line[(TED_LAT-1)*W_TAG+TAG_VALID];

  // Load the bank select one block ahead of the commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_sel_s1 <= 1'b0;
    else if (tim_tag[TAG_PRE]) bank_sel_s1 <= reg_stg_cfg[CFG_CD_BANK_LSB];
  end

  // Carry the select to the coefficient read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_line <= {SEL_DELAY{1'b0}};
      cdc_bank_active <= 1'b0;
    end else begin
      sel_line <= {sel_line[SEL_DELAY-2:0], bank_sel_s1};
      cdc_bank_active <= sel_line[SEL_DELAY-1];
    end
  end

  // Register coefficient writes before the fan-out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_s1   <= 1'b0;
      wr_bank_s1 <= 1'b0;
      wr_addr_s1 <= {LOG2_NFFT{1'b0}};
      wr_data_s1 <= {(2 * W_COEF) {1'b0}};
    end else begin
      wr_en_s1   <= reg_cd_wr_en;
      wr_bank_s1 <= reg_cd_wr_bank;
      wr_addr_s1 <= reg_cd_wr_addr;
      wr_data_s1 <= reg_cd_wr_data;
    end
  end

  // Assemble the overlap-save input with five fraction bits
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane_in
      assign fft_in_x[lane*W_CPLX+:W_CPLX] = {
        hist_x_s1[(2*lane+2)*W_SMP-1],
        hist_x_s1[(2*lane+1)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}},
        hist_x_s1[(2*lane+1)*W_SMP-1],
        hist_x_s1[(2*lane)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}}
      };
      assign fft_in_y[lane*W_CPLX+:W_CPLX] = {
        hist_y_s1[(2*lane+2)*W_SMP-1],
        hist_y_s1[(2*lane+1)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}},
        hist_y_s1[(2*lane+1)*W_SMP-1],
        hist_y_s1[(2*lane)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}}
      };
      assign fft_in_x[(S+lane)*W_CPLX+:W_CPLX] = {
        cur_x_s1[(2*lane+2)*W_SMP-1],
        cur_x_s1[(2*lane+1)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}},
        cur_x_s1[(2*lane+1)*W_SMP-1],
        cur_x_s1[(2*lane)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}}
      };
      assign fft_in_y[(S+lane)*W_CPLX+:W_CPLX] = {
        cur_y_s1[(2*lane+2)*W_SMP-1],
        cur_y_s1[(2*lane+1)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}},
        cur_y_s1[(2*lane+1)*W_SMP-1],
        cur_y_s1[(2*lane)*W_SMP+:W_SMP],
        {PRESCALE{1'b0}}
      };
    end
  endgenerate

  // Forward transforms
  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(FFT_SHIFTS)
  ) u_fft_x (
      .clk     (clk),
      .core_in (fft_in_x),
      .core_out(fft_out_x)
  );

  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(FFT_SHIFTS)
  ) u_fft_y (
      .clk     (clk),
      .core_in (fft_in_y),
      .core_out(fft_out_y)
  );

  // Coefficient banks and multipliers
  generate
    for (bin = 0; bin < NFFT; bin = bin + 1) begin : g_bin
      msl_cdc_coef u_coef (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_en   (wr_en_s1 && (wr_addr_s1 == bin)),
          .wr_bank (wr_bank_s1),
          .wr_data (wr_data_s1),
          .bank_sel(sel_line[SEL_DELAY-1]),
          .coef    (coef[bin*W_CPLX+:W_CPLX])
      );

      msl_cdc_cmul u_cmul_x (
          .clk    (clk),
          .bin_in (fft_out_x[bin*W_CPLX+:W_CPLX]),
          .coef   (coef[bin*W_CPLX+:W_CPLX]),
          .bin_out(spec_x[bin*W_CPLX+:W_CPLX])
      );

      msl_cdc_cmul u_cmul_y (
          .clk    (clk),
          .bin_in (fft_out_y[bin*W_CPLX+:W_CPLX]),
          .coef   (coef[bin*W_CPLX+:W_CPLX]),
          .bin_out(spec_y[bin*W_CPLX+:W_CPLX])
      );

      // Swap real and imaginary parts so the forward core inverts
      assign ifft_in_x[bin*W_CPLX+:W_CPLX] = {
        spec_x[bin*W_CPLX+:W_DATA], spec_x[bin*W_CPLX+W_DATA+:W_DATA]
      };
      assign ifft_in_y[bin*W_CPLX+:W_CPLX] = {
        spec_y[bin*W_CPLX+:W_DATA], spec_y[bin*W_CPLX+W_DATA+:W_DATA]
      };
    end
  endgenerate

  // Pick the roll-off bins around -fs/4 and +fs/4
  generate
    for (pair = 0; pair < TED_PAIRS; pair = pair + 1) begin : g_rolloff
      localparam integer LOWER = 3 * NFFT / 4 - HALF_WIDTH + pair;
      localparam integer UPPER = NFFT / 4 - HALF_WIDTH + pair;

      assign rolloff_x[pair*W_CPLX+:W_CPLX] = spec_x[LOWER*W_CPLX+:W_CPLX];
      assign rolloff_x[(TED_PAIRS+pair)*W_CPLX+:W_CPLX] = spec_x[UPPER*W_CPLX+:W_CPLX];
      assign rolloff_y[pair*W_CPLX+:W_CPLX] = spec_y[LOWER*W_CPLX+:W_CPLX];
      assign rolloff_y[(TED_PAIRS+pair)*W_CPLX+:W_CPLX] = spec_y[UPPER*W_CPLX+:W_CPLX];
    end
  endgenerate

  // Timing error detector
  msl_cdc_ted u_ted (
      .clk      (clk),
      .rolloff_x(rolloff_x),
      .rolloff_y(rolloff_y),
      .ted      (cdc_ted)
  );

  // Inverse transforms
  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(IFFT_SHIFTS)
  ) u_ifft_x (
      .clk     (clk),
      .core_in (ifft_in_x),
      .core_out(ifft_out_x)
  );

  msl_fft_core #(
      .LOG2N     (LOG2_NFFT),
      .SHIFT_MASK(IFFT_SHIFTS)
  ) u_ifft_y (
      .clk     (clk),
      .core_in (ifft_in_y),
      .core_out(ifft_out_y)
  );

  // Keep the last S samples, swapped back
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane_out
      msl_cdc_round u_round_x (
          .clk      (clk),
          .value_re (ifft_out_x[(S+lane)*W_CPLX+W_DATA+:W_DATA]),
          .value_im (ifft_out_x[(S+lane)*W_CPLX+:W_DATA]),
          .sample_re(cdc_x[(2*lane)*W_SMP+:W_SMP]),
          .sample_im(cdc_x[(2*lane+1)*W_SMP+:W_SMP])
      );

      msl_cdc_round u_round_y (
          .clk      (clk),
          .value_re (ifft_out_y[(S+lane)*W_CPLX+W_DATA+:W_DATA]),
          .value_im (ifft_out_y[(S+lane)*W_CPLX+:W_DATA]),
          .sample_re(cdc_y[(2*lane)*W_SMP+:W_SMP]),
          .sample_im(cdc_y[(2*lane+1)*W_SMP+:W_SMP])
      );
    end
  endgenerate

endmodule
