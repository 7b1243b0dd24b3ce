// Carrier frequency offset removal

module msl_freq (
    clk,
    rst_n,
    eq_x,
    eq_y,
    eq_tag,
    ing_sat_eq,
    reg_stg_cfg,
    seq_frq_mode,
    frq_x,
    frq_y,
    frq_tag,
    frq_ph,
    frq_est
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_NCO = 24;
  localparam integer W_Q = 16;
  localparam integer W_DIFF = 20;
  localparam integer W_BLOCK = 25;
  localparam integer W_ACC = 36;
  localparam integer W_ANG = 18;
  localparam integer W_COUNT = 10;
  localparam integer W_FMT = 2;
  localparam [W_GAIN-1:0] MAX_KC = 5'd10;
  localparam integer N_IT = 14;
  localparam integer LOG2_P = $clog2(P);
  localparam integer COARSE_PAIRS = 2 * (G - 1);
  localparam integer TRACK_PAIRS = 2 * SUB_BLOCKS;
  localparam integer STAGE_OUT = L_FRQ;
  localparam integer STAGE_COARSE = 12;
  localparam integer STAGE_PILOT = 8;
  localparam integer STAGE_POWER = 8;
  localparam integer W_POWER_IN = W_FRQ_R2 + 1;
  localparam integer W_POWER = 26;
  localparam integer W_LEVEL = 29;
  localparam integer W_LEVEL_COUNT = 4;
  localparam integer W_PRODUCT = W_LEVEL + 7;
  localparam integer STAGE_TRACK = 15;
  localparam integer DEPTH = STAGE_TRACK;
  localparam integer CORDIC_DELAY = N_IT + 1;
  localparam integer STRONG_BIT = 10;

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] eq_x;
  input wire [W_SYM_BUS-1:0] eq_y;
  input wire [W_TAG-1:0] eq_tag;
  input wire ing_sat_eq;
  // Only the format and the frequency gains are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [W_CFG-1:0] reg_stg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] seq_frq_mode;
  output wire [W_SYM_BUS-1:0] frq_x;
  output wire [W_SYM_BUS-1:0] frq_y;
  output wire [W_TAG-1:0] frq_tag;
  output wire [W_PH_BUS-1:0] frq_ph;
  output wire [W_STATUS-1:0] frq_est;

  // Edge of a ring window, the level times a constant in 1/32 of the mean symbol power
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [W_FRQ_EDGE-1:0] level_edge;
    input [W_LEVEL-1:0] level;
    input integer multiple;
    reg [W_PRODUCT-1:0] product;
    begin
      product = {{(W_PRODUCT - W_LEVEL) {1'b0}}, level} * multiple[6:0];
      level_edge = product[FRQ_LEVEL_SHIFT+:W_FRQ_EDGE];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [W_GAIN-1:0] frq_kc;
  reg [W_GAIN-1:0] frq_kp;
  reg [W_GAIN-1:0] frq_ki;
  reg [W_FMT-1:0] frq_format;
  reg [W_FMT-1:0] frq_ring_format[1:3];
  wire [2*G*W_FRQ_R2-1:0] frq_coarse_radius;
  wire [2*G*W_POWER_IN-1:0] frq_power_terms;
  wire signed [W_POWER-1:0] frq_block_power;
  wire [W_LEVEL-1:0] frq_block_power_wide;
  reg [W_LEVEL-1:0] frq_level_acc;
  reg [W_LEVEL_COUNT-1:0] frq_level_count;
  reg [W_LEVEL-1:0] frq_level;
  reg [W_FRQ_EDGE-1:0] frq_level_qam16_inner;
  reg [W_FRQ_EDGE-1:0] frq_level_qam16_outer;
  reg [W_FRQ_EDGE-1:0] frq_level_qam32_inner;
  reg [W_FRQ_EDGE-1:0] frq_level_qam32_low;
  reg [W_FRQ_EDGE-1:0] frq_level_qam32_high;
  reg [W_FRQ_EDGE-1:0] frq_level_qam64_inner;
  reg [W_FRQ_EDGE-1:0] frq_level_qam64_low;
  reg [W_FRQ_EDGE-1:0] frq_level_qam64_high;
  reg [W_FRQ_EDGE-1:0] frq_level_qam64_outer;
  reg [W_FRQ_EDGE-1:0] frq_inner_high;
  reg [W_FRQ_EDGE-1:0] frq_middle_low;
  reg [W_FRQ_EDGE-1:0] frq_middle_high;
  reg [W_FRQ_EDGE-1:0] frq_outer_low;
  // Pilot fourth powers need no radius
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SUB_BLOCKS*W_FRQ_R2-1:0] frq_pilot_radius;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] frq_mode;
  reg [1:0] frq_mode_prev;
  wire [W_NCO-1:0] frq_word;
  reg [W_NCO-1:0] frq_word_applied;
  reg [W_NCO-1:0] frq_theta;
  reg [P*W_NCO-1:0] frq_offset;
  reg [W_TAG-1:0] frq_tag_pipe[1:DEPTH];
  reg [DEPTH:1] frq_sat_pipe;
  wire [W_SYM_BUS-1:0] frq_tap_x;
  wire [W_SYM_BUS-1:0] frq_tap_y;
  // Lanes past the gradient group do not report their phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P*W_PH-1:0] frq_lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*2*G*W_Q-1:0] frq_coarse_quad;
  wire [COARSE_PAIRS*2*W_DIFF-1:0] frq_coarse_diff;
  wire [2*2*SUB_BLOCKS*W_Q-1:0] frq_pilot_quad;
  wire [TRACK_PAIRS*2*W_DIFF-1:0] frq_track_diff;
  wire signed [W_BLOCK-1:0] frq_coarse_re;
  wire signed [W_BLOCK-1:0] frq_coarse_im;
  wire signed [W_BLOCK-1:0] frq_track_re;
  wire signed [W_BLOCK-1:0] frq_track_im;
  wire frq_mode_estimating;
  wire frq_contribute;
  wire frq_block_sat;
  reg frq_taint;
  wire signed [W_BLOCK-1:0] frq_block_re;
  wire signed [W_BLOCK-1:0] frq_block_im;
  wire signed [W_ACC-1:0] frq_block_re_wide;
  wire signed [W_ACC-1:0] frq_block_im_wide;
  wire [W_GAIN-1:0] frq_kc_used;
  wire [W_COUNT-1:0] frq_last_count;
  reg signed [W_ACC-1:0] frq_acc_re;
  reg signed [W_ACC-1:0] frq_acc_im;
  reg [W_COUNT-1:0] frq_count;
  reg signed [W_ACC-1:0] frq_dump_re;
  reg signed [W_ACC-1:0] frq_dump_im;
  reg [CORDIC_DELAY:0] frq_result_valid;
  reg [2*CORDIC_DELAY+1:0] frq_result_mode;
  reg [CORDIC_DELAY:0] frq_result_taint;
  wire signed [W_ANG-1:0] frq_angle;
  wire frq_result_taken;
  wire [1:0] frq_result_mode_out;
  wire [W_GAIN-1:0] frq_kc_loaded;
  wire [W_GAIN-1:0] frq_kc_loaded_used;
  wire [W_ACC-1:STRONG_BIT] frq_dump_magnitude;
  wire frq_dump_strong;
  wire frq_coarse_tainted;
  integer stage;
  integer ring_stage;

  assign frq_kc_loaded = reg_stg_cfg[CFG_FRQ_KC_LSB+:W_GAIN];
  assign frq_kc_loaded_used = (frq_kc_loaded > MAX_KC) ? MAX_KC : frq_kc_loaded;

  // Gains and format change with the commit block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_kc <= {W_GAIN{1'b0}};
      frq_kp <= {W_GAIN{1'b0}};
      frq_ki <= {W_GAIN{1'b0}};
      frq_format <= {W_FMT{1'b0}};
    end else if (eq_tag[TAG_COMMIT]) begin
      frq_kc <= frq_kc_loaded;
      frq_kp <= reg_stg_cfg[CFG_FRQ_KP_LSB+:W_GAIN];
      frq_ki <= reg_stg_cfg[CFG_FRQ_KI_LSB+:W_GAIN];
      frq_format <= reg_stg_cfg[CFG_FMT_LSB+:W_FMT];
    end
  end

  // Delay the format to the ring windows, taking it before its own block commits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ring_stage = 1; ring_stage <= 3; ring_stage = ring_stage + 1)
      frq_ring_format[ring_stage] <= {W_FMT{1'b0}};
    end else begin
      frq_ring_format[1] <= frq_format;
      for (ring_stage = 2; ring_stage <= 3; ring_stage = ring_stage + 1)
      frq_ring_format[ring_stage] <= frq_ring_format[ring_stage-1];
    end
  end

  // Tag and saturation pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DEPTH; stage = stage + 1) frq_tag_pipe[stage] <= {W_TAG{1'b0}};
      frq_sat_pipe <= {DEPTH{1'b0}};
    end else begin
      frq_tag_pipe[1] <= eq_tag;
      frq_sat_pipe <= {frq_sat_pipe[DEPTH-1:1], ing_sat_eq};
      for (stage = 2; stage <= DEPTH; stage = stage + 1)
      frq_tag_pipe[stage] <= frq_tag_pipe[stage-1];
    end
  end

  assign frq_tag = frq_tag_pipe[STAGE_OUT];

  // NCO phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_word_applied <= {W_NCO{1'b0}};
      frq_theta <= {W_NCO{1'b0}};
    end else begin
      frq_word_applied <= frq_word;
      frq_theta <= frq_theta + (frq_word_applied << LOG2_P);
    end
  end

  genvar lane;
  genvar pair;

  // Derotate every lane
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      localparam [W_NCO-1:0] LANE = lane;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) frq_offset[lane*W_NCO+:W_NCO] <= {W_NCO{1'b0}};
        else frq_offset[lane*W_NCO+:W_NCO] <= frq_word * LANE;
      end

      msl_freq_lane u_lane (
          .clk      (clk),
          .theta    (frq_theta),
          .offset   (frq_offset[lane*W_NCO+:W_NCO]),
          .x_re     (eq_x[2*lane*W_SYM+:W_SYM]),
          .x_im     (eq_x[(2*lane+1)*W_SYM+:W_SYM]),
          .y_re     (eq_y[2*lane*W_SYM+:W_SYM]),
          .y_im     (eq_y[(2*lane+1)*W_SYM+:W_SYM]),
          .tap_x_re (frq_tap_x[2*lane*W_SYM+:W_SYM]),
          .tap_x_im (frq_tap_x[(2*lane+1)*W_SYM+:W_SYM]),
          .tap_y_re (frq_tap_y[2*lane*W_SYM+:W_SYM]),
          .tap_y_im (frq_tap_y[(2*lane+1)*W_SYM+:W_SYM]),
          .out_x_re (frq_x[2*lane*W_SYM+:W_SYM]),
          .out_x_im (frq_x[(2*lane+1)*W_SYM+:W_SYM]),
          .out_y_re (frq_y[2*lane*W_SYM+:W_SYM]),
          .out_y_im (frq_y[(2*lane+1)*W_SYM+:W_SYM]),
          .out_phase(frq_lane_phase[lane*W_PH+:W_PH])
      );
    end
  endgenerate

  assign frq_ph = frq_lane_phase[W_PH_BUS-1:0];

  // Coarse estimator, fourth powers of the gradient group
  generate
    for (lane = 0; lane < 2 * G; lane = lane + 1) begin : g_coarse_quad
      localparam integer SOURCE = lane % G;
      // One lane of the bus is read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W_SYM_BUS-1:0] source_bus;
      /* verilator lint_on UNUSEDSIGNAL */

      assign source_bus = (lane < G) ? frq_tap_x : frq_tap_y;

      msl_freq_quartic #(
          .RINGS(1)
      ) u_quartic (
          .clk        (clk),
          .format     (frq_ring_format[3]),
          .inner_high (frq_inner_high),
          .middle_low (frq_middle_low),
          .middle_high(frq_middle_high),
          .outer_low  (frq_outer_low),
          .sym_re     (source_bus[2*SOURCE*W_SYM+:W_SYM]),
          .sym_im     (source_bus[(2*SOURCE+1)*W_SYM+:W_SYM]),
          .radius     (frq_coarse_radius[lane*W_FRQ_R2+:W_FRQ_R2]),
          .quad_re    (frq_coarse_quad[2*lane*W_Q+:W_Q]),
          .quad_im    (frq_coarse_quad[(2*lane+1)*W_Q+:W_Q])
      );
    end

    for (pair = 0; pair < COARSE_PAIRS; pair = pair + 1) begin : g_coarse_pair
      localparam integer LATER = (pair / (G - 1)) * G + (pair % (G - 1)) + 1;

      msl_freq_pair u_pair (
          .clk       (clk),
          .later_re  (frq_coarse_quad[2*LATER*W_Q+:W_Q]),
          .later_im  (frq_coarse_quad[(2*LATER+1)*W_Q+:W_Q]),
          .earlier_re(frq_coarse_quad[2*(LATER-1)*W_Q+:W_Q]),
          .earlier_im(frq_coarse_quad[(2*LATER-1)*W_Q+:W_Q]),
          .enable    (1'b1),
          .diff_re   (frq_coarse_diff[2*pair*W_DIFF+:W_DIFF]),
          .diff_im   (frq_coarse_diff[(2*pair+1)*W_DIFF+:W_DIFF])
      );
    end
  endgenerate

  msl_freq_sum u_coarse_sum (
      .clk   (clk),
      .pairs (frq_coarse_diff),
      .sum_re(frq_coarse_re),
      .sum_im(frq_coarse_im)
  );

  // Sum the symbol power of the coarse lanes
  generate
    for (lane = 0; lane < 2 * G; lane = lane + 1) begin : g_power
      assign frq_power_terms[lane*W_POWER_IN+:W_POWER_IN] = {
        1'b0, frq_coarse_radius[lane*W_FRQ_R2+:W_FRQ_R2]
      };
    end
  endgenerate

  msl_add_tree #(
      .N    (2 * G),
      .W_IN (W_POWER_IN),
      .W_OUT(W_POWER)
  ) u_power_tree (
      .clk  (clk),
      .terms(frq_power_terms),
      .total(frq_block_power)
  );

  // The block power is never negative
  assign frq_block_power_wide = {{(W_LEVEL - W_POWER) {1'b0}}, frq_block_power};

  // Sum the level over 16 valid blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_level_acc <= {W_LEVEL{1'b0}};
      frq_level_count <= {W_LEVEL_COUNT{1'b0}};
      frq_level <= {W_LEVEL{1'b0}};
    end else if (frq_tag_pipe[STAGE_POWER][TAG_VALID]) begin
      if (&frq_level_count) begin
        frq_level <= frq_level_acc + frq_block_power_wide;
        frq_level_acc <= {W_LEVEL{1'b0}};
      end else begin
        frq_level_acc <= frq_level_acc + frq_block_power_wide;
      end
      frq_level_count <= frq_level_count + 1'b1;
    end
  end

  // Scale the window edges of every format to the level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_level_qam16_inner <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam16_outer <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam32_inner <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam32_low   <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam32_high  <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam64_inner <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam64_low   <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam64_high  <= {W_FRQ_EDGE{1'b0}};
      frq_level_qam64_outer <= {W_FRQ_EDGE{1'b0}};
    end else begin
      frq_level_qam16_inner <= level_edge(frq_level, FRQ_QAM16_INNER_HIGH);
      frq_level_qam16_outer <= level_edge(frq_level, FRQ_QAM16_OUTER_LOW);
      frq_level_qam32_inner <= level_edge(frq_level, FRQ_QAM32_INNER_HIGH);
      frq_level_qam32_low   <= level_edge(frq_level, FRQ_QAM32_MIDDLE_LOW);
      frq_level_qam32_high  <= level_edge(frq_level, FRQ_QAM32_MIDDLE_HIGH);
      frq_level_qam64_inner <= level_edge(frq_level, FRQ_QAM64_INNER_HIGH);
      frq_level_qam64_low   <= level_edge(frq_level, FRQ_QAM64_MIDDLE_LOW);
      frq_level_qam64_high  <= level_edge(frq_level, FRQ_QAM64_MIDDLE_HIGH);
      frq_level_qam64_outer <= level_edge(frq_level, FRQ_QAM64_OUTER_LOW);
    end
  end

  // Select the edges of the format one stage ahead of the ring windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_inner_high  <= {W_FRQ_EDGE{1'b0}};
      frq_middle_low  <= {W_FRQ_EDGE{1'b0}};
      frq_middle_high <= {W_FRQ_EDGE{1'b0}};
      frq_outer_low   <= {W_FRQ_EDGE{1'b0}};
    end else begin
      case (frq_ring_format[2])
        FMT_QAM16: begin
          frq_inner_high  <= frq_level_qam16_inner;
          frq_middle_low  <= {W_FRQ_EDGE{1'b0}};
          frq_middle_high <= {W_FRQ_EDGE{1'b0}};
          frq_outer_low   <= frq_level_qam16_outer;
        end
        FMT_QAM32: begin
          frq_inner_high  <= frq_level_qam32_inner;
          frq_middle_low  <= frq_level_qam32_low;
          frq_middle_high <= frq_level_qam32_high;
          frq_outer_low   <= {W_FRQ_EDGE{1'b0}};
        end
        FMT_QAM64: begin
          frq_inner_high  <= frq_level_qam64_inner;
          frq_middle_low  <= frq_level_qam64_low;
          frq_middle_high <= frq_level_qam64_high;
          frq_outer_low   <= frq_level_qam64_outer;
        end
        default: begin
          frq_inner_high  <= {W_FRQ_EDGE{1'b0}};
          frq_middle_low  <= {W_FRQ_EDGE{1'b0}};
          frq_middle_high <= {W_FRQ_EDGE{1'b0}};
          frq_outer_low   <= {W_FRQ_EDGE{1'b0}};
        end
      endcase
    end
  end

  // Tracking estimator, fourth powers of the output pilots
  generate
    for (lane = 0; lane < 2 * SUB_BLOCKS; lane = lane + 1) begin : g_pilot_quad
      localparam integer SOURCE = (lane % SUB_BLOCKS) * SUB_LEN;
      // One lane of the bus is read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W_SYM_BUS-1:0] source_bus;
      /* verilator lint_on UNUSEDSIGNAL */

      assign source_bus = (lane < SUB_BLOCKS) ? frq_x : frq_y;

      msl_freq_quartic u_quartic (
          .clk        (clk),
          .format     (FMT_QPSK),
          .inner_high ({W_FRQ_EDGE{1'b0}}),
          .middle_low ({W_FRQ_EDGE{1'b0}}),
          .middle_high({W_FRQ_EDGE{1'b0}}),
          .outer_low  ({W_FRQ_EDGE{1'b0}}),
          .sym_re     (source_bus[2*SOURCE*W_SYM+:W_SYM]),
          .sym_im     (source_bus[(2*SOURCE+1)*W_SYM+:W_SYM]),
          .radius     (frq_pilot_radius[lane*W_FRQ_R2+:W_FRQ_R2]),
          .quad_re    (frq_pilot_quad[2*lane*W_Q+:W_Q]),
          .quad_im    (frq_pilot_quad[(2*lane+1)*W_Q+:W_Q])
      );
    end
  endgenerate

  // Pair the pilots of the tracking estimator, within the block where it holds several
  generate
    for (pair = 0; pair < TRACK_PAIRS; pair = pair + 1) begin : g_track_pair
      localparam integer LATER = pair;

      if (pair % SUB_BLOCKS != 0) begin : g_within
        msl_freq_pair u_pair (
            .clk       (clk),
            .later_re  (frq_pilot_quad[2*LATER*W_Q+:W_Q]),
            .later_im  (frq_pilot_quad[(2*LATER+1)*W_Q+:W_Q]),
            .earlier_re(frq_pilot_quad[2*(LATER-1)*W_Q+:W_Q]),
            .earlier_im(frq_pilot_quad[(2*LATER-1)*W_Q+:W_Q]),
            .enable    (1'b1),
            .diff_re   (frq_track_diff[2*pair*W_DIFF+:W_DIFF]),
            .diff_im   (frq_track_diff[(2*pair+1)*W_DIFF+:W_DIFF])
        );
      end else if (SUB_BLOCKS == 1) begin : g_cross
        reg  [2*W_Q-1:0] last_pilot;
        wire             cross_enable;

        // Keep the pilot for the next block
        always @(posedge clk) last_pilot <= frq_pilot_quad[LATER*2*W_Q+:2*W_Q];

        // Pair across the boundary after a valid aligned block
        assign cross_enable = frq_tag_pipe[STAGE_PILOT+1][TAG_VALID] &&
            frq_tag_pipe[STAGE_PILOT+1][TAG_ALIGNED];

        msl_freq_pair u_pair (
            .clk       (clk),
            .later_re  (frq_pilot_quad[2*LATER*W_Q+:W_Q]),
            .later_im  (frq_pilot_quad[(2*LATER+1)*W_Q+:W_Q]),
            .earlier_re(last_pilot[0+:W_Q]),
            .earlier_im(last_pilot[W_Q+:W_Q]),
            .enable    (cross_enable),
            .diff_re   (frq_track_diff[2*pair*W_DIFF+:W_DIFF]),
            .diff_im   (frq_track_diff[(2*pair+1)*W_DIFF+:W_DIFF])
        );
      end else begin : g_none
        assign frq_track_diff[2*pair*W_DIFF+:2*W_DIFF] = {(2 * W_DIFF) {1'b0}};
      end
    end
  endgenerate

  msl_freq_sum #(
      .PAIRS(TRACK_PAIRS)
  ) u_track_sum (
      .clk   (clk),
      .pairs (frq_track_diff),
      .sum_re(frq_track_re),
      .sum_im(frq_track_im)
  );

  // Accumulate block sums of the mode in force
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_mode <= FRQ_MODE_HOLD;
      frq_mode_prev <= FRQ_MODE_HOLD;
    end else begin
      frq_mode <= seq_frq_mode;
      frq_mode_prev <= frq_mode;
    end
  end

  assign frq_mode_estimating = (frq_mode == FRQ_MODE_COARSE || frq_mode == FRQ_MODE_TRACK) &&
      (frq_mode == frq_mode_prev);
  assign frq_contribute = (frq_mode == FRQ_MODE_COARSE) ?
      frq_tag_pipe[STAGE_COARSE][TAG_VALID] :
      (frq_tag_pipe[STAGE_TRACK][TAG_VALID] && frq_tag_pipe[STAGE_TRACK][TAG_ALIGNED]);
  assign frq_block_sat = (frq_mode == FRQ_MODE_COARSE) ?
      frq_sat_pipe[STAGE_COARSE] : frq_sat_pipe[STAGE_TRACK];
  assign frq_block_re = (frq_mode == FRQ_MODE_COARSE) ? frq_coarse_re : frq_track_re;
  assign frq_block_im = (frq_mode == FRQ_MODE_COARSE) ? frq_coarse_im : frq_track_im;
  assign frq_block_re_wide = {{(W_ACC - W_BLOCK) {frq_block_re[W_BLOCK-1]}}, frq_block_re};
  assign frq_block_im_wide = {{(W_ACC - W_BLOCK) {frq_block_im[W_BLOCK-1]}}, frq_block_im};
  assign frq_kc_used = (frq_kc > MAX_KC) ? MAX_KC : frq_kc;
  assign frq_last_count = ~({W_COUNT{1'b1}} << frq_kc_used);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_acc_re <= {W_ACC{1'b0}};
      frq_acc_im <= {W_ACC{1'b0}};
      frq_count <= {W_COUNT{1'b0}};
      frq_taint <= 1'b0;
      frq_result_valid[0] <= 1'b0;
      frq_result_mode[1:0] <= FRQ_MODE_HOLD;
      frq_result_taint[0] <= 1'b0;
    end else begin
      frq_result_valid[0] <= 1'b0;
      if (!frq_mode_estimating) begin
        frq_acc_re <= {W_ACC{1'b0}};
        frq_acc_im <= {W_ACC{1'b0}};
        frq_count  <= {W_COUNT{1'b0}};
        frq_taint  <= 1'b0;
      end else if (frq_contribute) begin
        if (frq_count >= frq_last_count) begin
          frq_acc_re <= {W_ACC{1'b0}};
          frq_acc_im <= {W_ACC{1'b0}};
          frq_count <= {W_COUNT{1'b0}};
          frq_taint <= 1'b0;
          frq_result_valid[0] <= 1'b1;
          frq_result_mode[1:0] <= frq_mode;
          frq_result_taint[0] <= frq_taint || frq_block_sat;
        end else begin
          frq_acc_re <= frq_acc_re + frq_block_re_wide;
          frq_acc_im <= frq_acc_im + frq_block_im_wide;
          frq_count  <= frq_count + 1'b1;
          frq_taint  <= frq_taint || frq_block_sat;
        end
      end
    end
  end

  always @(posedge clk) begin
    frq_dump_re <= frq_acc_re + frq_block_re_wide;
    frq_dump_im <= frq_acc_im + frq_block_im_wide;
  end

  // Angle of the dumped sum
  msl_cordic #(
      .W_IN(W_ACC),
      .N_IT(N_IT)
  ) u_cordic (
      .clk  (clk),
      .in_x (frq_dump_re),
      .in_y (frq_dump_im),
      .angle(frq_angle)
  );

  // Drop a weak sum. Below bit 10 the angle error of the CORDIC passes 160 LSB and a zero sum
  // reads as 0.277 turn, so such a window must give no result at all.
  assign frq_dump_magnitude =
      (frq_dump_re[W_ACC-1:STRONG_BIT] ^ {(W_ACC - STRONG_BIT) {frq_dump_re[W_ACC-1]}}) |
      (frq_dump_im[W_ACC-1:STRONG_BIT] ^ {(W_ACC - STRONG_BIT) {frq_dump_im[W_ACC-1]}});
  assign frq_dump_strong = |frq_dump_magnitude;

  // A tainted COARSE window gives no result, so the word keeps its value
  assign frq_coarse_tainted = frq_result_taint[0] && (frq_result_mode[1:0] == FRQ_MODE_COARSE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_result_valid[CORDIC_DELAY:1] <= {CORDIC_DELAY{1'b0}};
      frq_result_mode[2*CORDIC_DELAY+1:2] <= {(2 * CORDIC_DELAY) {1'b0}};
      frq_result_taint[CORDIC_DELAY:1] <= {CORDIC_DELAY{1'b0}};
    end else begin
      frq_result_valid[1] <= frq_result_valid[0] && frq_dump_strong && !frq_coarse_tainted;
      frq_result_valid[CORDIC_DELAY:2] <= frq_result_valid[CORDIC_DELAY-1:1];
      frq_result_mode[2*CORDIC_DELAY+1:2] <= frq_result_mode[2*CORDIC_DELAY-1:0];
      frq_result_taint[CORDIC_DELAY:1] <= frq_result_taint[CORDIC_DELAY-1:0];
    end
  end

  assign frq_result_mode_out = frq_result_mode[2*CORDIC_DELAY+:2];
  assign frq_result_taken = frq_result_valid[CORDIC_DELAY] && (frq_result_mode_out == frq_mode);

  // Loop filter and tracking steps
  msl_freq_track u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .commit        (eq_tag[TAG_COMMIT]),
      .ki_loaded     (reg_stg_cfg[CFG_FRQ_KI_LSB+:W_GAIN]),
      .kc_loaded     (frq_kc_loaded_used),
      .kc_active     (frq_kc_used),
      .kp            (frq_kp),
      .ki            (frq_ki),
      .format        (frq_format),
      .mode          (frq_mode),
      .result_taken  (frq_result_taken),
      .result_tainted(frq_result_taint[CORDIC_DELAY]),
      .angle         (frq_angle),
      .word          (frq_word)
  );

  assign frq_est = {{(W_STATUS - W_NCO) {frq_word[W_NCO-1]}}, frq_word};

endmodule
