// Frequency word and tracking loop

module msl_freq_track (
    clk,
    rst_n,
    commit,
    ki_loaded,
    kc_loaded,
    kc_active,
    kp,
    ki,
    format,
    mode,
    coarse_entry,
    result_taken,
    result_tainted,
    angle,
    stage,
    word
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_NCO = 24;
  localparam integer W_ANG = 18;
  localparam integer W_FMT = 2;
  localparam integer W_PULL = 4;
  localparam [W_PULL-1:0] PULL_UPDATES = 4'd8;
  localparam integer W_RES = W_ANG - 1;
  localparam [W_RES-1:0] RES_HIGH_QPSK = 17'd32767;
  localparam [W_RES-1:0] RES_HIGH_QAM16 = 17'd16383;
  localparam [W_RES-1:0] RES_HIGH_QAM32 = 17'd8191;
  localparam [W_RES-1:0] RES_HIGH_QAM64 = 17'd4095;
  localparam signed [W_NCO+1:0] WORD_MAX = (1 <<< 21) - 1;
  localparam signed [W_NCO+1:0] WORD_MIN = -(1 <<< 21);
  localparam integer W_DRIFT = 20;
  localparam integer DRIFT_FRACTION = 8;
  localparam integer W_DRIFT_STEP = W_RES + DRIFT_FRACTION;
  localparam integer W_SUM = W_NCO + 2;
  localparam [W_GAIN-1:0] MAX_DRIFT_SHIFT = 5'd31;
  localparam integer W_KC_CHANGE = 5;
  localparam integer W_DRIFT_WIDE = W_DRIFT + 11;
  localparam signed [W_DRIFT_WIDE-1:0] DRIFT_WIDE_MAX = (1 <<< (W_DRIFT - 1)) - 1;
  localparam signed [W_DRIFT_WIDE-1:0] DRIFT_WIDE_MIN = -(1 <<< (W_DRIFT - 1));
  localparam signed [W_DRIFT_STEP:0] DRIFT_MAX = (1 <<< (W_DRIFT - 1)) - 1;
  localparam signed [W_DRIFT_STEP:0] DRIFT_MIN = -(1 <<< (W_DRIFT - 1));
  localparam integer SECOND_GROUP = (P / 2 < 32) ? P / 2 : 32;
  localparam integer FINE_SHIFT = $clog2(SECOND_GROUP) - 4;

  input wire clk;
  input wire rst_n;
  input wire commit;
  input wire [W_GAIN-1:0] ki_loaded;
  // Window exponents, both already capped at 10
  input wire [W_GAIN-1:0] kc_loaded;
  input wire [W_GAIN-1:0] kc_active;
  input wire [W_GAIN-1:0] kp;
  input wire [W_GAIN-1:0] ki;
  input wire [W_FMT-1:0] format;
  input wire [1:0] mode;
  input wire coarse_entry;
  input wire result_taken;
  input wire result_tainted;
  input wire [W_ANG-1:0] angle;
  output reg [W_FRQ_STAGE-1:0] stage;
  output reg [W_NCO-1:0] word;

  // Saturate a frequency word
  function automatic [W_NCO-1:0] word_clamp;
    input signed [W_SUM-1:0] value;
    begin
      if (value > WORD_MAX) word_clamp = WORD_MAX[W_NCO-1:0];
      else if (value < WORD_MIN) word_clamp = WORD_MIN[W_NCO-1:0];
      else word_clamp = value[W_NCO-1:0];
    end
  endfunction

  // Clip a residual to the bound of a format
  function automatic [W_RES-1:0] residual_clip;
    input [W_RES-1:0] value;
    input [W_FMT-1:0] fmt;
    reg [4:0] top;
    reg fits;
    reg [W_RES-1:0] high;
    begin
      top = value[W_RES-1-:5];
      case (fmt)
        FMT_QAM16: begin
          fits = &top[4:2] || ~|top[4:2];
          high = RES_HIGH_QAM16;
        end
        FMT_QAM32: begin
          fits = &top[4:1] || ~|top[4:1];
          high = RES_HIGH_QAM32;
        end
        FMT_QAM64: begin
          fits = &top || ~|top;
          high = RES_HIGH_QAM64;
        end
        default: begin
          fits = &top[4:3] || ~|top[4:3];
          high = RES_HIGH_QPSK;
        end
      endcase
      if (fits) residual_clip = value;
      else if (value[W_RES-1]) residual_clip = ~high;
      else residual_clip = high;
    end
  endfunction

  // Drift gain 2^-(2 KI + 2), which keeps the damping of the loop for every KI
  function automatic [W_GAIN-1:0] drift_shift_for;
    input [W_GAIN-1:0] gain;
    begin
      if (gain >= 5'd15) drift_shift_for = MAX_DRIFT_SHIFT;
      else drift_shift_for = {gain[3:0], 1'b0} + 5'd2;
    end
  endfunction

  // Saturate the drift word
  function automatic [W_DRIFT-1:0] drift_clamp;
    input signed [W_DRIFT_STEP:0] value;
    begin
      if (value > DRIFT_MAX) drift_clamp = DRIFT_MAX[W_DRIFT-1:0];
      else if (value < DRIFT_MIN) drift_clamp = DRIFT_MIN[W_DRIFT-1:0];
      else drift_clamp = value[W_DRIFT-1:0];
    end
  endfunction

  reg [W_NCO-1:0] integral;
  reg [W_PULL-1:0] pull_count;
  reg [W_GAIN-1:0] drift_shift;
  reg signed [W_KC_CHANGE-1:0] kc_change;
  reg [W_KC_CHANGE-1:0] kc_magnitude;
  wire signed [W_RES-1:0] residual;
  wire signed [W_RES-1:0] residual_clipped;
  wire signed [W_RES-1:0] loop_error;
  wire signed [W_NCO:0] residual_wide;
  wire pulling;
  wire [W_FMT-1:0] clip_format;
  wire [W_GAIN-1:0] shift;
  wire signed [W_NCO:0] integral_step;
  wire signed [W_DRIFT_STEP-1:0] drift_error;
  wire signed [W_DRIFT_STEP-1:0] drift_scaled;
  reg step_valid;
  reg signed [W_NCO:0] step;
  reg signed [W_DRIFT_STEP-1:0] drift_step;
  reg signed [W_DRIFT-1:0] drift;
  reg signed [W_DRIFT-1:0] drift_updated;
  reg signed [W_DRIFT-1:0] drift_rescaled;
  reg signed [W_DRIFT_WIDE-1:0] drift_wide;
  wire signed [W_SUM-1:0] integral_sum;
  wire signed [W_DRIFT_STEP:0] drift_sum;
  wire signed [W_SUM-1:0] coarse_step;
  wire signed [W_SUM-1:0] coarse_sum;
  wire signed [W_SUM-1:0] angle_wide;
  wire [W_NCO-1:0] coarse_word;

  // Take the drift gain and the change of window length with the commit block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_change   <= {W_KC_CHANGE{1'b0}};
      drift_shift <= drift_shift_for(CFG_FRQ_KI_RESET);
    end else if (commit) begin
      kc_change   <= kc_loaded[W_KC_CHANGE-1:0] - kc_active[W_KC_CHANGE-1:0];
      drift_shift <= drift_shift_for(ki_loaded);
    end else begin
      kc_change <= {W_KC_CHANGE{1'b0}};
    end
  end

  // Form the steps of a result
  assign residual = angle[W_ANG-1:1];
  assign pulling = pull_count < PULL_UPDATES;
  assign clip_format = pulling ? FMT_QPSK : format;
  assign residual_clipped = residual_clip(residual, clip_format);
  assign loop_error = (pulling && !result_tainted) ? residual : residual_clipped;
  assign residual_wide = {{(W_NCO + 2 - W_ANG) {loop_error[W_ANG-2]}}, loop_error};
  assign shift = pulling ? kp : ki;
  assign integral_step = residual_wide >>> shift;
  assign drift_error = {loop_error, {DRIFT_FRACTION{1'b0}}};
  assign drift_scaled = drift_error >>> drift_shift;

  // Step the word by the angle over the lag of the stage
  assign angle_wide = {{(W_SUM - W_ANG) {angle[W_ANG-1]}}, angle};
  assign coarse_step = (stage == FRQ_STAGE_A) ? angle_wide <<< 4 :
      (stage == FRQ_STAGE_B) ? angle_wide <<< 2 : angle_wide >>> FINE_SHIFT;
  assign coarse_sum = {{(W_SUM - W_NCO) {word[W_NCO-1]}}, word} + coarse_step;
  assign coarse_word = word_clamp(coarse_sum);

  // Register the steps of a TRACK result. This keeps the clip and the shifts out of the cycle
  // of the three-input add, at the cost of one cycle of loop latency.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step <= {(W_NCO + 1) {1'b0}};
      drift_step <= {W_DRIFT_STEP{1'b0}};
    end else begin
      step_valid <= result_taken && (mode == FRQ_MODE_TRACK);
      step <= integral_step;
      drift_step <= pulling ? {W_DRIFT_STEP{1'b0}} : drift_scaled;
    end
  end

  assign integral_sum = {{2{integral[W_NCO-1]}}, integral} +
      {step[W_NCO], step} +
      {{(W_SUM - W_DRIFT + DRIFT_FRACTION) {drift[W_DRIFT-1]}},
       drift[W_DRIFT-1:DRIFT_FRACTION]};
  assign drift_sum = {{(W_DRIFT_STEP + 1 - W_DRIFT) {drift[W_DRIFT-1]}}, drift} +
      {drift_step[W_DRIFT_STEP-1], drift_step};

  // Update the drift word of the mode in force
  always @(*) begin
    drift_updated = drift;
    if (mode == FRQ_MODE_COARSE) begin
      if (coarse_entry || result_taken) drift_updated = {W_DRIFT{1'b0}};
    end else if (mode == FRQ_MODE_TRACK) begin
      if (step_valid) drift_updated = drift_clamp(drift_sum);
    end
  end

  // Rescale the drift word to the window length of a new KC
  always @(*) begin
    kc_magnitude = kc_change[W_KC_CHANGE-1] ? -kc_change : kc_change;
    drift_wide   = {{(W_DRIFT_WIDE - W_DRIFT) {drift_updated[W_DRIFT-1]}}, drift_updated};
    if (kc_change[W_KC_CHANGE-1]) drift_wide = drift_wide >>> kc_magnitude;
    else drift_wide = drift_wide <<< kc_magnitude;
    if (drift_wide > DRIFT_WIDE_MAX) drift_rescaled = DRIFT_MAX[W_DRIFT-1:0];
    else if (drift_wide < DRIFT_WIDE_MIN) drift_rescaled = DRIFT_MIN[W_DRIFT-1:0];
    else drift_rescaled = drift_wide[W_DRIFT-1:0];
  end

  // Loop filter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= {W_NCO{1'b0}};
      integral <= {W_NCO{1'b0}};
      drift <= {W_DRIFT{1'b0}};
    end else begin
      drift <= drift_rescaled;
      if (mode == FRQ_MODE_COARSE) begin
        // Clear the word on entry, so stage A measures the absolute offset
        if (coarse_entry) begin
          word <= {W_NCO{1'b0}};
          integral <= {W_NCO{1'b0}};
        end else if (result_taken) begin
          word <= coarse_word;
          integral <= coarse_word;
        end
      end else if (mode == FRQ_MODE_TRACK) begin
        word <= integral;
        if (step_valid) integral <= word_clamp(integral_sum);
      end
    end
  end

  // Advance the coarse stage with each result and restart it outside COARSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage <= FRQ_STAGE_A;
    else if (mode != FRQ_MODE_COARSE) stage <= FRQ_STAGE_A;
    else if (result_taken && stage != FRQ_STAGE_C) stage <= stage + 1'b1;
  end

  // Count the pull-in updates of TRACK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pull_count <= {W_PULL{1'b0}};
    else if (mode != FRQ_MODE_TRACK) pull_count <= {W_PULL{1'b0}};
    else if (result_taken && pulling) pull_count <= pull_count + 1'b1;
  end

endmodule
