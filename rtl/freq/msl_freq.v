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
  localparam integer W_BLOCK = 26;
  localparam integer W_ACC = 36;
  localparam integer W_ANG = 18;
  localparam integer W_COUNT = 10;
  localparam integer W_FMT = 2;
  localparam [W_GAIN-1:0] MAX_KC = 5'd10;
  localparam integer N_IT = 14;
  localparam integer LOG2_P = $clog2(P);
  localparam integer SECOND_GROUP = (P / 2 < 32) ? P / 2 : 32;
  localparam integer COARSE_PAIRS = 4 * (G - 1);
  localparam integer LONG_LAG = 4;
  localparam integer TRACK_PAIRS = 2 * SUB_BLOCKS;
  localparam integer STAGE_OUT = L_FRQ;
  localparam integer STAGE_PILOT = 8;
  localparam integer STAGE_POWER = 8;
  localparam integer STAGE_TRACK = 15;
  localparam integer DEPTH = STAGE_TRACK;
  localparam integer CORDIC_DELAY = N_IT + 1;
  localparam integer STRONG_BIT = 10;
  localparam integer W_BLANK = 6;
  localparam [W_BLANK-1:0] BLANK_CYCLES = 6'd32;
  localparam [W_BLANK-1:0] ENTRY_BLANK_CYCLES = 6'd16;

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

  reg [W_GAIN-1:0] frq_kc;
  reg [W_GAIN-1:0] frq_kp;
  reg [W_GAIN-1:0] frq_ki;
  reg [W_FMT-1:0] frq_format;
  wire [W_FMT-1:0] frq_ring_format;
  wire [W_FRQ_EDGE-1:0] frq_inner_high;
  wire [W_FRQ_EDGE-1:0] frq_middle_low;
  wire [W_FRQ_EDGE-1:0] frq_middle_high;
  wire [W_FRQ_EDGE-1:0] frq_outer_low;
  // The coarse and pilot fourth powers need no radius
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*G*W_FRQ_R2-1:0] frq_coarse_radius;
  wire [2*SUB_BLOCKS*W_FRQ_R2-1:0] frq_pilot_radius;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W_FRQ_STAGE-1:0] frq_stage;
  reg [W_FRQ_STAGE-1:0] frq_stage_pipe[1:STAGE_PILOT];
  reg [W_BLANK-1:0] frq_blank;
  reg [1:0] frq_mode;
  reg [1:0] frq_mode_prev;
  wire [W_NCO-1:0] frq_word;
  reg [W_NCO-1:0] frq_word_applied;
  reg [W_NCO-1:0] frq_theta;
  reg [P*W_NCO-1:0] frq_offset;
  reg [W_TAG-1:0] frq_tag_pipe[1:DEPTH];
  reg [DEPTH:1] frq_sat_pipe;
  // Lanes past the gradient group do not report their phase or feed the level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P*W_PH-1:0] frq_lane_phase;
  wire [W_SYM_BUS-1:0] frq_tap_x;
  wire [W_SYM_BUS-1:0] frq_tap_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4*G*2*W_Q-1:0] frq_coarse_quad;
  wire [COARSE_PAIRS*2*W_DIFF-1:0] frq_coarse_diff;
  wire [2*2*SUB_BLOCKS*W_Q-1:0] frq_pilot_quad;
  wire [TRACK_PAIRS*2*W_DIFF-1:0] frq_track_diff;
  wire signed [W_BLOCK-1:0] frq_coarse_re;
  wire signed [W_BLOCK-1:0] frq_coarse_im;
  wire signed [W_BLOCK-1:0] frq_track_re;
  wire signed [W_BLOCK-1:0] frq_track_im;
  wire frq_mode_estimating;
  wire frq_coarse_entry;
  wire frq_contribute;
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
  reg [W_FRQ_STAGE*(CORDIC_DELAY+1)-1:0] frq_result_stage;
  reg [CORDIC_DELAY:0] frq_result_taint;
  wire signed [W_ANG-1:0] frq_angle;
  wire frq_result_taken;
  wire [1:0] frq_result_mode_out;
  wire [W_FRQ_STAGE-1:0] frq_result_stage_out;
  wire frq_result_current;
  wire [W_GAIN-1:0] frq_kc_loaded;
  wire [W_GAIN-1:0] frq_kc_loaded_used;
  wire [W_ACC-1:STRONG_BIT] frq_dump_magnitude;
  wire frq_dump_strong;
  integer stage;

  assign frq_kc_loaded = reg_stg_cfg[CFG_FRQ_KC_LSB+:W_GAIN];
  assign frq_kc_loaded_used = (frq_kc_loaded > MAX_KC) ? MAX_KC : frq_kc_loaded;

  // Gains and format change with the commit block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_kc <= CFG_FRQ_KC_RESET;
      frq_kp <= CFG_FRQ_KP_RESET;
      frq_ki <= CFG_FRQ_KI_RESET;
      frq_format <= {W_FMT{1'b0}};
    end else if (eq_tag[TAG_COMMIT]) begin
      frq_kc <= frq_kc_loaded;
      frq_kp <= reg_stg_cfg[CFG_FRQ_KP_LSB+:W_GAIN];
      frq_ki <= reg_stg_cfg[CFG_FRQ_KI_LSB+:W_GAIN];
      frq_format <= reg_stg_cfg[CFG_FMT_LSB+:W_FMT];
    end
  end

  // Tag and saturation pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DEPTH; stage = stage + 1) frq_tag_pipe[stage] <= {W_TAG{1'b0}};
      frq_sat_pipe <= {DEPTH{1'b0}};
      for (stage = 1; stage <= STAGE_PILOT; stage = stage + 1) frq_stage_pipe[stage] <= FRQ_STAGE_A;
    end else begin
      frq_tag_pipe[1] <= eq_tag;
      frq_sat_pipe <= {frq_sat_pipe[DEPTH-1:1], ing_sat_eq};
      frq_stage_pipe[1] <= frq_stage;
      for (stage = 2; stage <= STAGE_PILOT; stage = stage + 1) begin
        frq_stage_pipe[stage] <= frq_stage_pipe[stage-1];
      end
      for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
        frq_tag_pipe[stage] <= frq_tag_pipe[stage-1];
      end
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

  // Level of the input block and the ring window edges
  msl_freq_level u_level (
      .clk        (clk),
      .rst_n      (rst_n),
      .format     (frq_format),
      .symbols    ({frq_tap_y[0+:2*G*W_SYM], frq_tap_x[0+:2*G*W_SYM]}),
      .block_valid(frq_tag_pipe[STAGE_POWER][TAG_VALID]),
      .ring_format(frq_ring_format),
      .inner_high (frq_inner_high),
      .middle_low (frq_middle_low),
      .middle_high(frq_middle_high),
      .outer_low  (frq_outer_low)
  );

  // Coarse estimator, fourth powers of two lane groups of the output block
  generate
    for (lane = 0; lane < 4 * G; lane = lane + 1) begin : g_coarse_quad
      localparam integer SOURCE = ((lane / G) % 2) * SECOND_GROUP + lane % G;
      // One lane of the bus is read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [W_SYM_BUS-1:0] source_bus;
      /* verilator lint_on UNUSEDSIGNAL */

      assign source_bus = (lane < 2 * G) ? frq_x : frq_y;

      msl_freq_quartic #(
          .RINGS(1)
      ) u_quartic (
          .clk        (clk),
          .format     (frq_ring_format),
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

    // Pair k of a group takes lanes (k-1, k) in stage A and (k-4, k) in stage B. Stage C pairs
    // lane k of the first group with lane k of the second on the second group's pairs, and
    // lane 0 with lane 0 on the first pair of the first group.
    for (pair = 0; pair < COARSE_PAIRS; pair = pair + 1) begin : g_coarse_pair
      localparam integer POL = pair / (2 * (G - 1));
      localparam integer GROUP = (pair / (G - 1)) % 2;
      localparam integer K = pair % (G - 1) + 1;
      localparam integer BASE = POL * 2 * G;
      localparam integer LATER_A = BASE + GROUP * G + K;
      localparam integer EARLIER_B = (K >= LONG_LAG) ? LATER_A - LONG_LAG : LATER_A - 1;
      localparam integer LATER_C = (GROUP == 1) ? LATER_A : (K == 1) ? BASE + G : LATER_A;
      localparam integer EARLIER_C = (GROUP == 1) ? BASE + K : (K == 1) ? BASE : LATER_A - 1;
      localparam [0:0] USED_B = (K >= LONG_LAG);
      localparam [0:0] USED_C = (GROUP == 1) || (K == 1);
      reg [2*W_Q-1:0] later;
      reg [2*W_Q-1:0] earlier;
      reg used;
      reg [2*W_Q-1:0] later_s1;
      reg [2*W_Q-1:0] earlier_s1;
      reg used_s1;

      // Select the lanes of the stage
      always @(*) begin
        case (frq_stage_pipe[STAGE_PILOT])
          FRQ_STAGE_B: begin
            later   = frq_coarse_quad[2*LATER_A*W_Q+:2*W_Q];
            earlier = frq_coarse_quad[2*EARLIER_B*W_Q+:2*W_Q];
            used    = USED_B;
          end
          FRQ_STAGE_C: begin
            later   = frq_coarse_quad[2*LATER_C*W_Q+:2*W_Q];
            earlier = frq_coarse_quad[2*EARLIER_C*W_Q+:2*W_Q];
            used    = USED_C;
          end
          default: begin
            later   = frq_coarse_quad[2*LATER_A*W_Q+:2*W_Q];
            earlier = frq_coarse_quad[2*(LATER_A-1)*W_Q+:2*W_Q];
            used    = 1'b1;
          end
        endcase
      end

      // Register the selected lanes, because the pair products take the whole cycle. The coarse
      // sum adds its last two levels in one stage to keep its latency.
      always @(posedge clk) begin
        later_s1   <= later;
        earlier_s1 <= earlier;
        used_s1    <= used;
      end

      msl_freq_pair u_pair (
          .clk       (clk),
          .later_re  (later_s1[0+:W_Q]),
          .later_im  (later_s1[W_Q+:W_Q]),
          .earlier_re(earlier_s1[0+:W_Q]),
          .earlier_im(earlier_s1[W_Q+:W_Q]),
          .enable    (used_s1),
          .diff_re   (frq_coarse_diff[2*pair*W_DIFF+:W_DIFF]),
          .diff_im   (frq_coarse_diff[(2*pair+1)*W_DIFF+:W_DIFF])
      );
    end
  endgenerate

  msl_freq_sum #(
      .PAIRS      (COARSE_PAIRS),
      .LAST_LEVELS(2)
  ) u_coarse_sum (
      .clk   (clk),
      .pairs (frq_coarse_diff),
      .sum_re(frq_coarse_re),
      .sum_im(frq_coarse_im)
  );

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
  assign frq_coarse_entry = (frq_mode == FRQ_MODE_COARSE) && (frq_mode_prev != FRQ_MODE_COARSE);
  assign frq_contribute = frq_tag_pipe[STAGE_TRACK][TAG_VALID] &&
      (frq_mode == FRQ_MODE_COARSE || frq_tag_pipe[STAGE_TRACK][TAG_ALIGNED]);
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
      frq_blank <= {W_BLANK{1'b0}};
      frq_result_valid[0] <= 1'b0;
      frq_result_mode[1:0] <= FRQ_MODE_HOLD;
      frq_result_stage[W_FRQ_STAGE-1:0] <= FRQ_STAGE_A;
      frq_result_taint[0] <= 1'b0;
    end else begin
      frq_result_valid[0] <= 1'b0;
      if (!frq_mode_estimating) begin
        frq_acc_re <= {W_ACC{1'b0}};
        frq_acc_im <= {W_ACC{1'b0}};
        frq_count  <= {W_COUNT{1'b0}};
        frq_taint  <= 1'b0;
        // Keep the blocks of the old word out of stage A
        frq_blank  <= frq_coarse_entry ? ENTRY_BLANK_CYCLES : {W_BLANK{1'b0}};
      end else if (frq_blank != {W_BLANK{1'b0}}) begin
        frq_blank <= frq_blank - 1'b1;
      end else if (frq_contribute) begin
        if (frq_count >= frq_last_count) begin
          frq_acc_re <= {W_ACC{1'b0}};
          frq_acc_im <= {W_ACC{1'b0}};
          frq_count <= {W_COUNT{1'b0}};
          frq_taint <= 1'b0;
          frq_result_valid[0] <= 1'b1;
          frq_result_mode[1:0] <= frq_mode;
          frq_result_stage[W_FRQ_STAGE-1:0] <= frq_stage;
          frq_result_taint[0] <= frq_taint || frq_sat_pipe[STAGE_TRACK];
          // Keep the blocks of the old word out of the next coarse stage
          if (frq_mode == FRQ_MODE_COARSE) frq_blank <= BLANK_CYCLES;
        end else begin
          frq_acc_re <= frq_acc_re + frq_block_re_wide;
          frq_acc_im <= frq_acc_im + frq_block_im_wide;
          frq_count  <= frq_count + 1'b1;
          frq_taint  <= frq_taint || frq_sat_pipe[STAGE_TRACK];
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_result_valid[CORDIC_DELAY:1] <= {CORDIC_DELAY{1'b0}};
      frq_result_mode[2*CORDIC_DELAY+1:2] <= {(2 * CORDIC_DELAY) {1'b0}};
      frq_result_stage[W_FRQ_STAGE*(CORDIC_DELAY+1)-1:W_FRQ_STAGE] <=
          {(W_FRQ_STAGE * CORDIC_DELAY) {1'b0}};
      frq_result_taint[CORDIC_DELAY:1] <= {CORDIC_DELAY{1'b0}};
    end else begin
      frq_result_valid[1] <= frq_result_valid[0] && frq_dump_strong;
      frq_result_valid[CORDIC_DELAY:2] <= frq_result_valid[CORDIC_DELAY-1:1];
      frq_result_mode[2*CORDIC_DELAY+1:2] <= frq_result_mode[2*CORDIC_DELAY-1:0];
      frq_result_stage[W_FRQ_STAGE*(CORDIC_DELAY+1)-1:W_FRQ_STAGE] <=
          frq_result_stage[W_FRQ_STAGE*CORDIC_DELAY-1:0];
      frq_result_taint[CORDIC_DELAY:1] <= frq_result_taint[CORDIC_DELAY-1:0];
    end
  end

  assign frq_result_mode_out = frq_result_mode[2*CORDIC_DELAY+:2];
  assign frq_result_stage_out = frq_result_stage[W_FRQ_STAGE*CORDIC_DELAY+:W_FRQ_STAGE];

  // Take a COARSE result only in its own stage. The word clear on entry into COARSE wins over a
  // result of the same cycle, which is then dropped and leaves the stage at A.
  assign frq_result_current = (frq_result_mode_out != FRQ_MODE_COARSE) ||
      (!frq_coarse_entry && (frq_result_stage_out == frq_stage));
  assign frq_result_taken = frq_result_valid[CORDIC_DELAY] &&
      (frq_result_mode_out == frq_mode) && frq_result_current;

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
      .coarse_entry  (frq_coarse_entry),
      .result_taken  (frq_result_taken),
      .result_tainted(frq_result_taint[CORDIC_DELAY]),
      .angle         (frq_angle),
      .stage         (frq_stage),
      .word          (frq_word)
  );

  assign frq_est = {{(W_STATUS - W_NCO) {frq_word[W_NCO-1]}}, frq_word};

endmodule
