// Timing NCO and loop filter

module msl_tim_nco (
    clk,
    rst_n,
    cdc_ted,
    cdc_ted_valid,
    seq_tim_loop_en,
    seq_delay_adj,
    seq_delay_adj_en,
    reg_tim_delay,
    reg_tim_phase,
    reg_tim_load,
    gain_kp,
    gain_ki,
    nco_value,
    freq_corr,
    range_err
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_FINE = 8;
  localparam integer W_TFRAC = W_TPH + W_FINE;
  localparam integer W_T = W_TDLY + W_TFRAC;
  localparam integer W_FEXT = 12;
  localparam integer W_FACC = W_FCORR + W_FEXT;
  localparam integer W_STEP = W_TED + W_FINE + 1;
  localparam integer W_STEPI = W_TED + W_FEXT + 1;
  localparam integer W_INC = W_T + 2;
  localparam integer W_NSUM = W_INC + 1;
  localparam integer W_FSUM = W_FACC + 2;
  localparam integer D_MIN = -32;
  localparam integer D_MAX = S + 31;
  localparam signed [W_TDLY-1:0] D_LOW = D_MIN[W_TDLY-1:0];
  localparam signed [W_TDLY-1:0] D_HIGH = D_MAX[W_TDLY-1:0];
  localparam signed [W_T-1:0] T_MIN_RAW = {D_LOW, {W_TFRAC{1'b0}}};
  localparam signed [W_T-1:0] T_MAX_RAW = {D_HIGH, {W_TFRAC{1'b1}}};
  localparam signed [W_NSUM-1:0] T_MIN = {{(W_NSUM - W_T) {1'b1}}, T_MIN_RAW};
  localparam signed [W_NSUM-1:0] T_MAX = {{(W_NSUM - W_T) {1'b0}}, T_MAX_RAW};
  localparam signed [W_NSUM-1:0] NEG_T_MIN = -T_MIN;
  localparam signed [W_NSUM-1:0] T_ONE = 1;
  localparam signed [W_NSUM-1:0] NEG_T_ABOVE = -T_MAX - T_ONE;
  localparam signed [W_FSUM-1:0] F_MAX = {3'b000, {(W_FACC - 1) {1'b1}}};
  localparam signed [W_FSUM-1:0] F_MIN = {3'b111, {(W_FACC - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [W_TED-1:0] cdc_ted;
  input wire cdc_ted_valid;
  input wire seq_tim_loop_en;
  input wire [W_TDLY-1:0] seq_delay_adj;
  input wire seq_delay_adj_en;
  input wire [W_TDLY-1:0] reg_tim_delay;
  input wire [W_TPH-1:0] reg_tim_phase;
  input wire reg_tim_load;
  input wire [W_GAIN-1:0] gain_kp;
  input wire [W_GAIN-1:0] gain_ki;
  output reg signed [W_T-1:0] nco_value;
  output wire [W_FCORR-1:0] freq_corr;
  output reg range_err;

  // Register the events
  reg signed [W_TED-1:0] ted_s1;
  reg ted_valid_s1;
  reg signed [W_TDLY-1:0] adj_s1;
  reg load_s1;
  reg signed [W_TDLY-1:0] load_delay_s1;
  reg [W_TPH-1:0] load_phase_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_s1        <= {W_TED{1'b0}};
      ted_valid_s1  <= 1'b0;
      adj_s1        <= {W_TDLY{1'b0}};
      load_s1       <= 1'b0;
      load_delay_s1 <= {W_TDLY{1'b0}};
      load_phase_s1 <= {W_TPH{1'b0}};
    end else begin
      ted_s1        <= cdc_ted;
      ted_valid_s1  <= cdc_ted_valid & seq_tim_loop_en;
      adj_s1        <= seq_delay_adj_en ? seq_delay_adj : {W_TDLY{1'b0}};
      load_s1       <= reg_tim_load;
      load_delay_s1 <= reg_tim_delay;
      load_phase_s1 <= reg_tim_phase;
    end
  end

  // Scale the error by both gain shifts, rounding half up
  localparam integer W_WIDE = 40;
  wire signed [W_WIDE-1:0] ted_fine = {
    {(W_WIDE - W_TED - W_FINE) {ted_s1[W_TED-1]}}, ted_s1, {W_FINE{1'b0}}
  };
  wire signed [W_WIDE-1:0] ted_ext = {
    {(W_WIDE - W_TED - W_FEXT) {ted_s1[W_TED-1]}}, ted_s1, {W_FEXT{1'b0}}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_WIDE-1:0] floor_p = ted_fine >>> gain_kp;  // top bits repeat the sign
  wire signed [W_WIDE-1:0] floor_i = ted_ext >>> gain_ki;  // top bits repeat the sign
  wire [W_WIDE-1:0] half_p = (gain_kp == 0) ? {W_WIDE{1'b0}} : (ted_fine >> (gain_kp - 1'b1));
  wire [W_WIDE-1:0] half_i = (gain_ki == 0) ? {W_WIDE{1'b0}} : (ted_ext >> (gain_ki - 1'b1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W_STEP-1:0] step_p = floor_p[W_STEP-1:0] + {{(W_STEP - 1) {1'b0}}, half_p[0]};
  wire signed [W_STEPI-1:0] step_i = floor_i[W_STEPI-1:0] + {{(W_STEPI - 1) {1'b0}}, half_i[0]};

  reg signed [W_STEP-1:0] step_p_s2;
  reg signed [W_STEPI-1:0] step_i_s2;
  reg signed [W_TDLY-1:0] adj_s2;
  reg load_s2;
  reg signed [W_T-1:0] load_value_s2;
  reg load_clamp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_p_s2     <= {W_STEP{1'b0}};
      step_i_s2     <= {W_STEPI{1'b0}};
      adj_s2        <= {W_TDLY{1'b0}};
      load_s2       <= 1'b0;
      load_value_s2 <= {W_T{1'b0}};
      load_clamp_s2 <= 1'b0;
    end else begin
      step_p_s2 <= ted_valid_s1 ? step_p : {W_STEP{1'b0}};
      step_i_s2 <= ted_valid_s1 ? step_i : {W_STEPI{1'b0}};
      adj_s2    <= adj_s1;
      load_s2   <= load_s1;
      if (load_delay_s1 < D_LOW || load_delay_s1 > D_HIGH) begin
        load_value_s2 <= {{W_TDLY{1'b0}}, load_phase_s1, {W_FINE{1'b0}}};
        load_clamp_s2 <= 1'b1;
      end else begin
        load_value_s2 <= {load_delay_s1, load_phase_s1, {W_FINE{1'b0}}};
        load_clamp_s2 <= 1'b0;
      end
    end
  end

  // Combine the adjustment and the proportional step, which removes delay
  reg signed [W_INC-1:0] inc_s3;
  reg load_s3;
  reg signed [W_T-1:0] load_value_s3;
  reg load_clamp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_s3        <= {W_INC{1'b0}};
      load_s3       <= 1'b0;
      load_value_s3 <= {W_T{1'b0}};
      load_clamp_s3 <= 1'b0;
    end else begin
      inc_s3 <= {{(W_INC - W_T) {adj_s2[W_TDLY-1]}}, adj_s2, {W_TFRAC{1'b0}}} -
          {{(W_INC - W_STEP) {step_p_s2[W_STEP-1]}}, step_p_s2};
      load_s3 <= load_s2;
      load_value_s3 <= load_value_s2;
      load_clamp_s3 <= load_clamp_s2;
    end
  end

  // Accumulate the integral path with extra fraction bits, saturating
  reg signed [W_FACC-1:0] freq_acc;
  wire signed [W_FSUM-1:0] freq_next = {{(W_FSUM - W_FACC) {freq_acc[W_FACC-1]}}, freq_acc} -
      {{(W_FSUM - W_STEPI) {step_i_s2[W_STEPI-1]}}, step_i_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freq_acc <= {W_FACC{1'b0}};
    else if (freq_next > F_MAX) freq_acc <= F_MAX[W_FACC-1:0];
    else if (freq_next < F_MIN) freq_acc <= F_MIN[W_FACC-1:0];
    else freq_acc <= freq_next[W_FACC-1:0];
  end

  assign freq_corr = freq_acc[W_FACC-1:W_FEXT];

  // Update the NCO, with the limit checks on their own adders beside the sum. An update past
  // either limit restarts the integer delay at zero and keeps the fraction, so that the
  // relock that follows the range error can align again without clamping.
  wire signed [W_NSUM-1:0] nco_wide = {{(W_NSUM - W_T) {nco_value[W_T-1]}}, nco_value};
  wire signed [W_NSUM-1:0] inc_wide = {inc_s3[W_INC-1], inc_s3};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W_NSUM-1:0] nco_sum = nco_wide + inc_wide;  // top bits only matter when clamped
  wire signed [W_NSUM-1:0] below_min = nco_wide + inc_wide + NEG_T_MIN;  // sign bit only
  wire signed [W_NSUM-1:0] above_max = nco_wide + inc_wide + NEG_T_ABOVE;  // sign bit only
  /* verilator lint_on UNUSEDSIGNAL */
  wire under = below_min[W_NSUM-1];
  wire over = ~above_max[W_NSUM-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_value <= {W_T{1'b0}};
      range_err <= 1'b0;
    end else if (load_s3) begin
      nco_value <= load_value_s3;
      range_err <= load_clamp_s3;
    end else begin
      if (under || over) nco_value <= {{W_TDLY{1'b0}}, nco_sum[W_TFRAC-1:0]};
      else nco_value <= nco_sum[W_T-1:0];
      range_err <= under | over;
    end
  end

endmodule
