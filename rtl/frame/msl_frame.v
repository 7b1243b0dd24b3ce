// Frame sync and slip correction

module msl_frame (
    clk,
    rst_n,
    cpr_x,
    cpr_y,
    cpr_tag,
    seq_frm_search,
    reg_frm_loss_n,
    frm_x,
    frm_y,
    frm_tag,
    frm_found,
    frm_offset,
    frm_sf_bidx,
    frm_swap,
    frm_locked,
    frm_lost,
    frm_slip_count,
    frm_align_step,
    frm_align_dir,
    frm_pilot_err,
    frm_pilot_valid,
    frm_pevm_corr_x,
    frm_pevm_corr_y,
    frm_pevm_pow_x,
    frm_pevm_pow_y,
    frm_pevm_valid
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] cpr_x;
  input wire [W_SYM_BUS-1:0] cpr_y;
  input wire [W_TAG-1:0] cpr_tag;
  input wire seq_frm_search;
  input wire [3:0] reg_frm_loss_n;
  output wire [W_SYM_BUS-1:0] frm_x;
  output wire [W_SYM_BUS-1:0] frm_y;
  output reg [W_TAG-1:0] frm_tag;
  output reg frm_found;
  output reg [W_LANE-1:0] frm_offset;
  output reg [W_BIDX-1:0] frm_sf_bidx;
  output reg frm_swap;
  output reg frm_locked;
  output reg frm_lost;
  output reg [W_SLIP-1:0] frm_slip_count;
  output reg frm_align_step;
  output reg frm_align_dir;
  output reg [W_PERR-1:0] frm_pilot_err;
  output reg frm_pilot_valid;
  output wire [W_PEVM_CORR-1:0] frm_pevm_corr_x;
  output wire [W_PEVM_CORR-1:0] frm_pevm_corr_y;
  output wire [W_PEVM_POW-1:0] frm_pevm_pow_x;
  output wire [W_PEVM_POW-1:0] frm_pevm_pow_y;
  output wire frm_pevm_valid;

  localparam integer WORD_BITS = 2 * SYNC_LEN;
  localparam integer HIST_SYMS = SYNC_LEN - 1;
  localparam integer HIST_BITS = 2 * HIST_SYMS;
  localparam integer WIN_BITS = 2 * P + HIST_BITS;
  localparam integer PILOTS = SF_LEN / SUB_LEN;
  localparam integer W_PILOT = $clog2(PILOTS);
  localparam integer W_BLK = $clog2(BLOCKS_PER_SF);
  localparam integer OFFSETS = 3;
  localparam integer W_MATCH = $clog2(2 * PILOTS);
  localparam integer W_BLOCK_MATCH = $clog2(2 * SUB_BLOCKS + 1);
  localparam integer SYNC_END_LANE = (SYNC_LEN - 1) % P;
  localparam integer SYNC_END_BIDX = (SYNC_LEN - 1) / P;
  localparam integer LAST_BLOCK = BLOCKS_PER_SF - 1;
  localparam integer BACK_BIAS_VALUE = P + SYNC_LEN - 2;
  localparam integer END_SHIFT_VALUE = SYNC_LEN - 1;
  localparam [W_MATCH-1:0] ALIGN_MIN = PILOTS[W_MATCH-1:0];
  localparam [W_BIDX-1:0] LAST_BIDX = LAST_BLOCK[W_BIDX-1:0];
  localparam [W_BIDX-1:0] SYNC_BIDX = SYNC_END_BIDX[W_BIDX-1:0];
  localparam [W_LANE+1:0] BACK_BIAS = BACK_BIAS_VALUE[W_LANE+1:0];
  localparam [W_LANE-1:0] END_LANE_SHIFT = END_SHIFT_VALUE[W_LANE-1:0];

  // Sequence tables
  wire [WORD_BITS-1:0] sync_x;
  wire [WORD_BITS-1:0] sync_y;
  wire [ 2*PILOTS-1:0] pilots_x;
  wire [ 2*PILOTS-1:0] pilots_y;

  msl_frame_pattern u_pattern (
      .frm_sync_x  (sync_x),
      .frm_sync_y  (sync_y),
      .frm_pilots_x(pilots_x),
      .frm_pilots_y(pilots_y)
  );

  // Input stage
  reg [W_SYM_BUS-1:0] x_s1;
  reg [W_SYM_BUS-1:0] y_s1;
  reg [W_TAG-1:0] tag_s1;
  reg search_s1;
  reg [2*SUB_BLOCKS-1:0] ref_x_s1;
  reg [2*SUB_BLOCKS-1:0] ref_y_s1;
  reg [HIST_BITS-1:0] hist_x;
  reg [HIST_BITS-1:0] hist_y;
  wire [2*P-1:0] sign_x_s1;
  wire [2*P-1:0] sign_y_s1;
  wire [WIN_BITS-1:0] window_x;
  wire [WIN_BITS-1:0] window_y;
  wire [W_BLK-1:0] in_block;

  assign in_block = cpr_tag[TAG_BIDX_LSB+:W_BLK];

  integer sub_error;
  integer sub_match;
  integer sub_vote;
  integer sub_quad;
  integer sub_ref;
  reg [W_PILOT-1:0] pilot_index;
  reg [2*SUB_BLOCKS-1:0] ref_x;
  reg [2*SUB_BLOCKS-1:0] ref_y;

  // Look up the pilots of the arriving block
  always @* begin
    pilot_index = {W_PILOT{1'b0}};
    for (sub_ref = 0; sub_ref < SUB_BLOCKS; sub_ref = sub_ref + 1) begin
      pilot_index = in_block * SUB_BLOCKS[W_PILOT-1:0] + sub_ref[W_PILOT-1:0];
      ref_x[2*sub_ref+:2] = pilots_x[2*pilot_index+:2];
      ref_y[2*sub_ref+:2] = pilots_y[2*pilot_index+:2];
    end
  end

  always @(posedge clk) begin
    x_s1 <= cpr_x;
    y_s1 <= cpr_y;
    ref_x_s1 <= ref_x;
    ref_y_s1 <= ref_y;
  end

  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_sign
      assign sign_x_s1[2*lane]   = x_s1[(2*lane+1)*W_SYM-1];
      assign sign_x_s1[2*lane+1] = x_s1[(2*lane+2)*W_SYM-1];
      assign sign_y_s1[2*lane]   = y_s1[(2*lane+1)*W_SYM-1];
      assign sign_y_s1[2*lane+1] = y_s1[(2*lane+2)*W_SYM-1];
    end
  endgenerate

  // Oldest symbol at the bottom of the window
  assign window_x = {sign_x_s1, hist_x};
  assign window_y = {sign_y_s1, hist_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= {W_TAG{1'b0}};
      search_s1 <= 1'b0;
      hist_x <= {HIST_BITS{1'b0}};
      hist_y <= {HIST_BITS{1'b0}};
    end else begin
      tag_s1 <= cpr_tag;
      search_s1 <= seq_frm_search;
      hist_x <= window_x[WIN_BITS-1-:HIST_BITS];
      hist_y <= window_y[WIN_BITS-1-:HIST_BITS];
    end
  end

  // Sync correlators, one per end lane
  wire [P-1:0] found_xx;
  wire [P-1:0] found_yy;
  wire [P-1:0] found_xy;
  wire [P-1:0] found_yx;

  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_corr
      msl_frame_match u_match_xx (
          .clk      (clk),
          .frm_data (window_x[2*lane+:WORD_BITS]),
          .frm_word (sync_x),
          .frm_found(found_xx[lane])
      );
      msl_frame_match u_match_yy (
          .clk      (clk),
          .frm_data (window_y[2*lane+:WORD_BITS]),
          .frm_word (sync_y),
          .frm_found(found_yy[lane])
      );
      msl_frame_match u_match_xy (
          .clk      (clk),
          .frm_data (window_y[2*lane+:WORD_BITS]),
          .frm_word (sync_x),
          .frm_found(found_xy[lane])
      );
      msl_frame_match u_match_yx (
          .clk      (clk),
          .frm_data (window_x[2*lane+:WORD_BITS]),
          .frm_word (sync_y),
          .frm_found(found_yx[lane])
      );
    end
  endgenerate

  // Raw pilot quadrants at lane offsets -1, 0 and +1
  function automatic [1:0] quadrant;
    input [1:0] signs;
    begin
      quadrant = {signs[1], signs[0] ^ signs[1]};
    end
  endfunction

  reg [W_SYM_BUS-1:0] x_s2;
  reg [W_SYM_BUS-1:0] y_s2;
  reg [W_TAG-1:0] tag_s2;
  reg search_s2;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_x_s2;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_y_s2;

  integer offset_match;
  integer offset_quad;
  always @(posedge clk) begin
    x_s2 <= x_s1;
    y_s2 <= y_s1;
    for (sub_quad = 0; sub_quad < SUB_BLOCKS; sub_quad = sub_quad + 1) begin
      for (offset_quad = 0; offset_quad < OFFSETS; offset_quad = offset_quad + 1) begin
        quad_x_s2[2*(OFFSETS*sub_quad+offset_quad)+:2] <= quadrant(
            window_x[2*(HIST_SYMS-1+SUB_LEN*sub_quad+offset_quad)+:2]
        ) - quadrant(
            ref_x_s1[2*sub_quad+:2]
        );
        quad_y_s2[2*(OFFSETS*sub_quad+offset_quad)+:2] <= quadrant(
            window_y[2*(HIST_SYMS-1+SUB_LEN*sub_quad+offset_quad)+:2]
        ) - quadrant(
            ref_y_s1[2*sub_quad+:2]
        );
      end
    end
  end

  // Lane hits and the lowest hit lane
  reg [W_SYM_BUS-1:0] x_s3;
  reg [W_SYM_BUS-1:0] y_s3;
  reg [W_TAG-1:0] tag_s3;
  reg search_s3;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_x_s3;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_y_s3;
  wire [P-1:0] hit_norm;
  wire [P-1:0] hit_swap;
  wire [P-1:0] hit_any;
  wire [P-1:0] hit_first;
  reg [W_LANE-1:0] hit_lane;

  assign hit_norm = found_xx & found_yy;
  assign hit_swap = found_xy & found_yx & ~hit_norm;
  assign hit_any  = hit_norm | hit_swap;

  // Mark the lanes above a hit with a prefix OR, which is log-depth where a
  // subtraction across all lanes is a carry chain
  wire [P-1:0] hit_below[0:W_LANE];
  genvar level;

  assign hit_below[0] = {hit_any[P-2:0], 1'b0};

  generate
    for (level = 0; level < W_LANE; level = level + 1) begin : g_prefix
      assign hit_below[level+1] = hit_below[level] | (hit_below[level] << (1 << level));
    end
  endgenerate

  assign hit_first = hit_any & ~hit_below[W_LANE];

  integer bit_index;
  integer first_lane;
  always @* begin
    hit_lane = {W_LANE{1'b0}};
    for (bit_index = 0; bit_index < W_LANE; bit_index = bit_index + 1) begin
      for (first_lane = 0; first_lane < P; first_lane = first_lane + 1) begin
        if (first_lane[bit_index])
          hit_lane[bit_index] = hit_lane[bit_index] | hit_first[first_lane];
      end
    end
  end

  always @(posedge clk) begin
    x_s3 <= x_s2;
    y_s3 <= y_s2;
    quad_x_s3 <= quad_x_s2;
    quad_y_s3 <= quad_y_s2;
  end

  reg hit_s4;
  reg hit_swap_s4;
  reg [W_LANE-1:0] hit_lane_s4;
  reg check_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s2 <= {W_TAG{1'b0}};
      search_s2 <= 1'b0;
      tag_s3 <= {W_TAG{1'b0}};
      search_s3 <= 1'b0;
      hit_s4 <= 1'b0;
      hit_swap_s4 <= 1'b0;
      hit_lane_s4 <= {W_LANE{1'b0}};
      check_s4 <= 1'b0;
    end else begin
      tag_s2 <= tag_s1;
      search_s2 <= search_s1;
      tag_s3 <= tag_s2;
      search_s3 <= search_s2;
      hit_s4 <= |hit_any;
      hit_swap_s4 <= |(hit_first & hit_swap);
      hit_lane_s4 <= hit_lane;
      check_s4 <= hit_norm[SYNC_END_LANE];
    end
  end

  // Majority vote over neighbouring pilots
  wire aligned_s2;
  wire aligned_s3;
  wire aligned_s4;
  reg [W_TAG-1:0] tag_s4;
  reg search_s4;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_x_s4;
  reg [2*OFFSETS*SUB_BLOCKS-1:0] quad_y_s4;
  reg [W_SYM_BUS-1:0] x_s4;
  reg [W_SYM_BUS-1:0] y_s4;
  reg [2*SUB_BLOCKS-1:0] turn_x_s4;
  reg [2*SUB_BLOCKS-1:0] turn_y_s4;
  reg [1:0] turn_x_state;
  reg [1:0] turn_y_state;
  reg [W_SLIP-1:0] slip_count_s4;
  reg [2*SUB_BLOCKS-1:0] turn_x_next;
  reg [2*SUB_BLOCKS-1:0] turn_y_next;
  reg [1:0] turn_x_last;
  reg [1:0] turn_y_last;
  reg [W_SLIP-1:0] slip_count_next;

  assign aligned_s2 = tag_s2[TAG_ALIGNED];
  assign aligned_s3 = tag_s3[TAG_ALIGNED];
  assign aligned_s4 = tag_s4[TAG_ALIGNED];

  function automatic [1:0] vote;
    input prior_ok;
    input [1:0] prior;
    input [1:0] current;
    input later_ok;
    input [1:0] later;
    input [1:0] held;
    begin
      if ((prior_ok && prior == current) || (later_ok && later == current)) vote = current;
      else if (prior_ok && later_ok && prior == later) vote = prior;
      else vote = held;
    end
  endfunction

  // Offset 0 of sub-block s sits at quad bits 2*(3s+1)
  function automatic [1:0] pilot_quad;
    input [2*OFFSETS*SUB_BLOCKS-1:0] quads;
    input integer sub_block;
    begin
      pilot_quad = quads[2*(OFFSETS*sub_block+1)+:2];
    end
  endfunction

  always @* begin
    turn_x_last = turn_x_state;
    turn_y_last = turn_y_state;
    slip_count_next = {W_SLIP{1'b0}};
    turn_x_next = {2 * SUB_BLOCKS{1'b0}};
    turn_y_next = {2 * SUB_BLOCKS{1'b0}};
    for (sub_vote = 0; sub_vote < SUB_BLOCKS; sub_vote = sub_vote + 1) begin
      turn_x_next[2*sub_vote+:2] = vote(
        (sub_vote == 0) ? aligned_s4 : 1'b1,
        (sub_vote == 0) ? pilot_quad(
          quad_x_s4, SUB_BLOCKS - 1
        ) : pilot_quad(
          quad_x_s3, sub_vote - 1
        ),
        pilot_quad(
          quad_x_s3, sub_vote
        ),
        (sub_vote == SUB_BLOCKS - 1) ? aligned_s2 : 1'b1,
        (sub_vote == SUB_BLOCKS - 1) ? pilot_quad(
          quad_x_s2, 0
        ) : pilot_quad(
          quad_x_s3, sub_vote + 1
        ),
        turn_x_last
      );
      turn_y_next[2*sub_vote+:2] = vote(
        (sub_vote == 0) ? aligned_s4 : 1'b1,
        (sub_vote == 0) ? pilot_quad(
          quad_y_s4, SUB_BLOCKS - 1
        ) : pilot_quad(
          quad_y_s3, sub_vote - 1
        ),
        pilot_quad(
          quad_y_s3, sub_vote
        ),
        (sub_vote == SUB_BLOCKS - 1) ? aligned_s2 : 1'b1,
        (sub_vote == SUB_BLOCKS - 1) ? pilot_quad(
          quad_y_s2, 0
        ) : pilot_quad(
          quad_y_s3, sub_vote + 1
        ),
        turn_y_last
      );

      // Count X and Y corrections separately
      if (turn_x_next[2*sub_vote+:2] != turn_x_last) slip_count_next = slip_count_next + 1'b1;
      if (turn_y_next[2*sub_vote+:2] != turn_y_last) slip_count_next = slip_count_next + 1'b1;
      turn_x_last = turn_x_next[2*sub_vote+:2];
      turn_y_last = turn_y_next[2*sub_vote+:2];
    end
  end

  // Alignment matches against the previous pilot
  reg [OFFSETS*W_BLOCK_MATCH-1:0] match_next;
  reg [OFFSETS*W_BLOCK_MATCH-1:0] match_s4;
  reg [1:0] quad_now;
  reg [1:0] quad_before;
  wire first_block_s3;

  assign first_block_s3 = (tag_s3[TAG_BIDX_LSB+:W_BIDX] == {W_BIDX{1'b0}});

  always @* begin
    match_next = {OFFSETS * W_BLOCK_MATCH{1'b0}};
    quad_now = 2'd0;
    quad_before = 2'd0;
    for (offset_match = 0; offset_match < OFFSETS; offset_match = offset_match + 1) begin
      for (sub_match = 0; sub_match < SUB_BLOCKS; sub_match = sub_match + 1) begin
        if (sub_match != 0 || !first_block_s3) begin
          quad_now = quad_x_s3[2*(OFFSETS*sub_match+offset_match)+:2];
          quad_before = (sub_match == 0) ? quad_x_s4[2*(OFFSETS*(SUB_BLOCKS-1)+offset_match)+:2] :
              quad_x_s3[2*(OFFSETS*(sub_match-1)+offset_match)+:2];
          if (quad_now == quad_before)
            match_next[offset_match*W_BLOCK_MATCH+:W_BLOCK_MATCH] =
                match_next[offset_match*W_BLOCK_MATCH+:W_BLOCK_MATCH] + 1'b1;
          quad_now = quad_y_s3[2*(OFFSETS*sub_match+offset_match)+:2];
          quad_before = (sub_match == 0) ? quad_y_s4[2*(OFFSETS*(SUB_BLOCKS-1)+offset_match)+:2] :
              quad_y_s3[2*(OFFSETS*(sub_match-1)+offset_match)+:2];
          if (quad_now == quad_before)
            match_next[offset_match*W_BLOCK_MATCH+:W_BLOCK_MATCH] =
                match_next[offset_match*W_BLOCK_MATCH+:W_BLOCK_MATCH] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    x_s4 <= x_s3;
    y_s4 <= y_s3;
    quad_x_s4 <= quad_x_s3;
    quad_y_s4 <= quad_y_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s4 <= {W_TAG{1'b0}};
      search_s4 <= 1'b0;
      turn_x_s4 <= {2 * SUB_BLOCKS{1'b0}};
      turn_y_s4 <= {2 * SUB_BLOCKS{1'b0}};
      turn_x_state <= 2'd0;
      turn_y_state <= 2'd0;
      slip_count_s4 <= {W_SLIP{1'b0}};
      match_s4 <= {OFFSETS * W_BLOCK_MATCH{1'b0}};
    end else begin
      tag_s4 <= tag_s3;
      search_s4 <= search_s3;
      match_s4 <= aligned_s3 ? match_next : {OFFSETS * W_BLOCK_MATCH{1'b0}};
      if (aligned_s3) begin
        turn_x_s4 <= turn_x_next;
        turn_y_s4 <= turn_y_next;
        turn_x_state <= turn_x_last;
        turn_y_state <= turn_y_last;
        slip_count_s4 <= slip_count_next;
      end else begin
        turn_x_s4 <= {2 * SUB_BLOCKS{1'b0}};
        turn_y_s4 <= {2 * SUB_BLOCKS{1'b0}};
        slip_count_s4 <= {W_SLIP{1'b0}};
      end
    end
  end

  // Rotate every lane by its sub-block turn
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_rotate
      msl_frame_rotate u_rotate_x (
          .clk       (clk),
          .frm_turn  (turn_x_s4[2*(lane/SUB_LEN)+:2]),
          .frm_in_re (x_s4[2*lane*W_SYM+:W_SYM]),
          .frm_in_im (x_s4[(2*lane+1)*W_SYM+:W_SYM]),
          .frm_out_re(frm_x[2*lane*W_SYM+:W_SYM]),
          .frm_out_im(frm_x[(2*lane+1)*W_SYM+:W_SYM])
      );
      msl_frame_rotate u_rotate_y (
          .clk       (clk),
          .frm_turn  (turn_y_s4[2*(lane/SUB_LEN)+:2]),
          .frm_in_re (y_s4[2*lane*W_SYM+:W_SYM]),
          .frm_in_im (y_s4[(2*lane+1)*W_SYM+:W_SYM]),
          .frm_out_re(frm_y[2*lane*W_SYM+:W_SYM]),
          .frm_out_im(frm_y[(2*lane+1)*W_SYM+:W_SYM])
      );
    end
  endgenerate

  // Pilot bit errors later correction
  reg [W_PERR-1:0] pilot_err_next;
  reg [1:0] residue;

  always @* begin
    pilot_err_next = {W_PERR{1'b0}};
    for (sub_error = 0; sub_error < SUB_BLOCKS; sub_error = sub_error + 1) begin
      residue = pilot_quad(quad_x_s4, sub_error) - turn_x_s4[2*sub_error+:2];
      pilot_err_next = pilot_err_next + {{(W_PERR - 2) {1'b0}}, (residue == 2'd2), (residue[0])};
      residue = pilot_quad(quad_y_s4, sub_error) - turn_y_s4[2*sub_error+:2];
      pilot_err_next = pilot_err_next + {{(W_PERR - 2) {1'b0}}, (residue == 2'd2), (residue[0])};
    end
  end

  // Alignment totals over one superframe
  reg [W_MATCH-1:0] total_minus;
  reg [W_MATCH-1:0] total_zero;
  reg [W_MATCH-1:0] total_plus;
  reg [W_MATCH-1:0] sum_minus;
  reg [W_MATCH-1:0] sum_zero;
  reg [W_MATCH-1:0] sum_plus;
  reg sf_complete;
  wire [W_BIDX-1:0] bidx_s4;
  wire first_block_s4;
  wire win_plus;
  wire win_minus;
  wire align_eval;
  wire align_now;

  assign bidx_s4 = tag_s4[TAG_BIDX_LSB+:W_BIDX];
  assign first_block_s4 = (bidx_s4 == {W_BIDX{1'b0}});

  always @* begin
    sum_minus = (first_block_s4 ? {W_MATCH{1'b0}} : total_minus) +
        {{(W_MATCH - W_BLOCK_MATCH) {1'b0}}, match_s4[0+:W_BLOCK_MATCH]};
    sum_zero = (first_block_s4 ? {W_MATCH{1'b0}} : total_zero) +
        {{(W_MATCH - W_BLOCK_MATCH) {1'b0}}, match_s4[W_BLOCK_MATCH+:W_BLOCK_MATCH]};
    sum_plus = (first_block_s4 ? {W_MATCH{1'b0}} : total_plus) +
        {{(W_MATCH - W_BLOCK_MATCH) {1'b0}}, match_s4[2*W_BLOCK_MATCH+:W_BLOCK_MATCH]};
  end

  assign align_eval = aligned_s4 && (bidx_s4 == LAST_BIDX) && sf_complete && frm_locked && !search_s4;
  assign win_plus = (sum_plus > sum_zero) && (sum_plus >= sum_minus) && (sum_plus >= ALIGN_MIN);
  assign win_minus = (sum_minus > sum_zero) && (sum_minus > sum_plus) && (sum_minus >= ALIGN_MIN);
  assign align_now = align_eval && (win_plus || win_minus);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_minus <= {W_MATCH{1'b0}};
      total_zero  <= {W_MATCH{1'b0}};
      total_plus  <= {W_MATCH{1'b0}};
      sf_complete <= 1'b0;
    end else if (aligned_s4) begin
      total_minus <= sum_minus;
      total_zero  <= sum_zero;
      total_plus  <= sum_plus;
      if (first_block_s4) sf_complete <= 1'b1;
    end else begin
      sf_complete <= 1'b0;
    end
  end

  // Search record, lock and loss of frame
  reg pending;
  reg [W_LANE-1:0] record_lane;
  reg record_swap;
  reg [W_BIDX-1:0] countdown;
  reg [3:0] misses;
  wire [W_LANE-1:0] hit_offset;
  // The block count is 0 to 2, so only its two low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W_LANE+1:0] hit_back;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] loss_limit;
  wire repeat_hit;
  wire sync_check;

  assign hit_offset = hit_lane_s4 - END_LANE_SHIFT;
  assign hit_back   = (BACK_BIAS - {2'b00, hit_lane_s4}) >> W_LANE;
  assign repeat_hit = hit_s4 && (hit_lane_s4 == record_lane) && (hit_swap_s4 == record_swap);
  assign loss_limit = (reg_frm_loss_n == 4'd0) ? 4'd1 : reg_frm_loss_n;
  assign sync_check = !search_s4 && aligned_s4 && (bidx_s4 == SYNC_BIDX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      record_lane <= {W_LANE{1'b0}};
      record_swap <= 1'b0;
      countdown <= {W_BIDX{1'b0}};
      misses <= 4'd0;
      frm_found <= 1'b0;
      frm_offset <= {W_LANE{1'b0}};
      frm_sf_bidx <= {W_BIDX{1'b0}};
      frm_swap <= 1'b0;
      frm_locked <= 1'b0;
      frm_lost <= 1'b0;
    end else begin
      frm_found  <= 1'b0;
      frm_lost   <= 1'b0;

      if (search_s4) begin
        frm_locked <= 1'b0;
        misses <= 4'd0;
        if (pending && countdown == {W_BIDX{1'b0}}) begin
          countdown   <= LAST_BIDX;
          record_lane <= hit_lane_s4;
          record_swap <= hit_swap_s4;
          if (repeat_hit) begin
            frm_found <= 1'b1;
            frm_offset <= hit_offset;
            frm_sf_bidx <= {{(W_BIDX - 2) {1'b0}}, hit_back[1:0]};
            frm_swap <= hit_swap_s4;
          end else if (!hit_s4) begin
            pending <= 1'b0;
          end
        end else if (pending) begin
          countdown <= countdown - 1'b1;
        end else if (hit_s4) begin
          pending <= 1'b1;
          record_lane <= hit_lane_s4;
          record_swap <= hit_swap_s4;
          countdown <= LAST_BIDX;
        end
      end else begin
        pending <= 1'b0;
        if (align_now) begin
          frm_locked <= 1'b0;
        end else if (sync_check && check_s4) begin
          frm_locked <= 1'b1;
          misses <= 4'd0;
        end else if (sync_check) begin
          if (misses + 4'd1 >= loss_limit) begin
            frm_lost <= 1'b1;
            frm_locked <= 1'b0;
            misses <= 4'd0;
          end else begin
            misses <= misses + 4'd1;
          end
        end
      end
    end
  end

  // Per-block outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_tag <= {W_TAG{1'b0}};
      frm_slip_count <= {W_SLIP{1'b0}};
      frm_align_step <= 1'b0;
      frm_align_dir <= 1'b0;
      frm_pilot_err <= {W_PERR{1'b0}};
      frm_pilot_valid <= 1'b0;
    end else begin
      frm_tag <= tag_s4;
      frm_slip_count <= frm_locked ? slip_count_s4 : {W_SLIP{1'b0}};
      frm_align_step <= align_now;
      if (align_now) frm_align_dir <= win_plus;
      frm_pilot_err   <= aligned_s4 ? pilot_err_next : {W_PERR{1'b0}};
      frm_pilot_valid <= aligned_s4;
    end
  end

  // Carry the pilot signs to the output block
  reg [2*SUB_BLOCKS-1:0] ref_x_s2;
  reg [2*SUB_BLOCKS-1:0] ref_y_s2;
  reg [2*SUB_BLOCKS-1:0] ref_x_s3;
  reg [2*SUB_BLOCKS-1:0] ref_y_s3;
  reg [2*SUB_BLOCKS-1:0] ref_x_s4;
  reg [2*SUB_BLOCKS-1:0] ref_y_s4;
  reg [2*SUB_BLOCKS-1:0] ref_x_s5;
  reg [2*SUB_BLOCKS-1:0] ref_y_s5;

  always @(posedge clk) begin
    ref_x_s2 <= ref_x_s1;
    ref_y_s2 <= ref_y_s1;
    ref_x_s3 <= ref_x_s2;
    ref_y_s3 <= ref_y_s2;
    ref_x_s4 <= ref_x_s3;
    ref_y_s4 <= ref_y_s3;
    ref_x_s5 <= ref_x_s4;
    ref_y_s5 <= ref_y_s4;
  end

  // Pilot lanes before and after correction
  wire [SUB_BLOCKS*2*W_SYM-1:0] pilot_raw_x;
  wire [SUB_BLOCKS*2*W_SYM-1:0] pilot_raw_y;
  wire [SUB_BLOCKS*2*W_SYM-1:0] pilot_fixed_x;
  wire [SUB_BLOCKS*2*W_SYM-1:0] pilot_fixed_y;
  reg pevm_valid_s6;
  reg pevm_valid_s7;
  reg pevm_valid_s8;

  genvar sub_pilot;
  generate
    for (sub_pilot = 0; sub_pilot < SUB_BLOCKS; sub_pilot = sub_pilot + 1) begin : g_pilot
      assign pilot_raw_x[2*sub_pilot*W_SYM+:2*W_SYM] = x_s4[2*SUB_LEN*sub_pilot*W_SYM+:2*W_SYM];
      assign pilot_raw_y[2*sub_pilot*W_SYM+:2*W_SYM] = y_s4[2*SUB_LEN*sub_pilot*W_SYM+:2*W_SYM];
      assign pilot_fixed_x[2*sub_pilot*W_SYM+:2*W_SYM] = frm_x[2*SUB_LEN*sub_pilot*W_SYM+:2*W_SYM];
      assign pilot_fixed_y[2*sub_pilot*W_SYM+:2*W_SYM] = frm_y[2*SUB_LEN*sub_pilot*W_SYM+:2*W_SYM];
    end
  endgenerate

  // Pilot sums for the monitor, blocks with a pilot bit error left out
  msl_frame_pevm u_pevm_x (
      .clk          (clk),
      .frm_raw      (pilot_raw_x),
      .frm_fixed    (pilot_fixed_x),
      .frm_ref      (ref_x_s5),
      .frm_pevm_corr(frm_pevm_corr_x),
      .frm_pevm_pow (frm_pevm_pow_x)
  );

  msl_frame_pevm u_pevm_y (
      .clk          (clk),
      .frm_raw      (pilot_raw_y),
      .frm_fixed    (pilot_fixed_y),
      .frm_ref      (ref_y_s5),
      .frm_pevm_corr(frm_pevm_corr_y),
      .frm_pevm_pow (frm_pevm_pow_y)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pevm_valid_s6 <= 1'b0;
      pevm_valid_s7 <= 1'b0;
      pevm_valid_s8 <= 1'b0;
    end else begin
      pevm_valid_s6 <= frm_pilot_valid && (frm_pilot_err == {W_PERR{1'b0}});
      pevm_valid_s7 <= pevm_valid_s6;
      pevm_valid_s8 <= pevm_valid_s7;
    end
  end

  assign frm_pevm_valid = pevm_valid_s8;

endmodule
