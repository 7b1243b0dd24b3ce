// Acquisition sequencer, superframe timer and commit controller

module msl_seq (
    clk,
    rst_n,
    reg_cmd_start,
    reg_cmd_stop,
    reg_cmd_apply,
    reg_cmd_cancel,
    reg_cmd_arm,
    reg_cmd_arm_sf,
    reg_step_cfg,
    reg_stg_cd_bank,
    ing_valid,
    tim_range_err,
    cdc_bank_active,
    frm_found,
    frm_offset,
    frm_sf_bidx,
    frm_swap,
    frm_locked,
    frm_lost,
    frm_align_step,
    frm_align_dir,
    seq_tag,
    seq_ing_apply,
    seq_tim_apply,
    seq_tim_loop_en,
    seq_delay_adj,
    seq_delay_adj_en,
    seq_eq_mode,
    seq_eq_init,
    seq_eq_swap,
    seq_frq_mode,
    seq_frm_search,
    seq_llr_en,
    seq_refuse_start,
    seq_refuse_apply,
    seq_refuse_cancel,
    seq_refuse_arm,
    seq_stage,
    seq_pending,
    seq_staged,
    seq_travel,
    seq_first_lock,
    seq_refuse_code,
    seq_arm_sf,
    seq_sf,
    seq_state,
    seq_step_cycles,
    seq_cap_offset,
    seq_cap_swap,
    seq_cap_bidx,
    seq_evt_commit_done,
    seq_evt_refused,
    seq_evt_cancelled,
    seq_evt_locked,
    seq_evt_lock_lost,
    seq_evt_timeout,
    seq_evt_align
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer STEPS = 8;
  localparam integer W_STEP = 4;
  localparam integer W_CNT = 16;
  localparam integer W_BI = $clog2(BLOCKS_PER_SF);
  localparam integer DP_BIDX = BLOCKS_PER_SF / 2;
  localparam integer K_FRM = L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM;
  localparam integer L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;
  localparam integer ALIGN_MIN = L_TIM + 2;
  localparam integer W_CMT = W_BI + 1;
  localparam integer W_TRAVEL = $clog2(L_PIPE + 1);
  localparam integer W_VLD = L_TIM - 1;

  // Steps
  localparam [W_STEP-1:0] ST_IDLE = 4'd0;
  localparam [W_STEP-1:0] ST_CD = 4'd1;
  localparam [W_STEP-1:0] ST_TIM = 4'd2;
  localparam [W_STEP-1:0] ST_CMA = 4'd3;
  localparam [W_STEP-1:0] ST_RDE = 4'd4;
  localparam [W_STEP-1:0] ST_FRQ = 4'd5;
  localparam [W_STEP-1:0] ST_FRAME = 4'd6;
  localparam [W_STEP-1:0] ST_ALIGN = 4'd7;
  localparam [W_STEP-1:0] ST_TRACK = 4'd8;
  localparam [W_STEP-1:0] ST_LOCKED = 4'd9;

  // Arm refusal codes
  localparam [2:0] REFUSE_NONE = 3'd0;
  localparam [2:0] REFUSE_NO_LOCK = 3'd1;
  localparam [2:0] REFUSE_BUSY = 3'd2;
  localparam [2:0] REFUSE_RANGE = 3'd3;
  localparam [2:0] REFUSE_LATE = 3'd4;
  localparam [2:0] REFUSE_LOSS = 3'd5;

  localparam integer CMT_FROM_DP_I = BLOCKS_PER_SF - DP_BIDX - 1;
  localparam integer CMT_TIM_APPLY_I = L_TIM + 2;
  localparam integer CMT_ING_APPLY_I = L_TIM + L_ING + 2;
  localparam integer TRAVEL_LOAD_I = L_PIPE - 1;
  localparam integer FOUND_ADD_I = (K_FRM + 2) % BLOCKS_PER_SF;
  localparam integer DELAY_STEP_I = 2;
  localparam integer BIDX_LAST_I = BLOCKS_PER_SF - 1;
  localparam [W_CMT-1:0] CMT_FROM_DP = CMT_FROM_DP_I[W_CMT-1:0];
  localparam [W_CMT-1:0] CMT_TIM_APPLY = CMT_TIM_APPLY_I[W_CMT-1:0];
  localparam [W_CMT-1:0] CMT_ING_APPLY = CMT_ING_APPLY_I[W_CMT-1:0];
  localparam [W_TRAVEL-1:0] TRAVEL_LOAD = TRAVEL_LOAD_I[W_TRAVEL-1:0];
  localparam [W_TDLY-1:0] DELAY_BLOCK = S[W_TDLY-1:0];
  localparam [W_TDLY-1:0] DELAY_STEP = DELAY_STEP_I[W_TDLY-1:0];
  localparam [W_BI-1:0] FOUND_ADD = FOUND_ADD_I[W_BI-1:0];
  localparam [W_BI-1:0] BIDX_LAST = BIDX_LAST_I[W_BI-1:0];
  localparam [W_BI-1:0] BIDX_DP = DP_BIDX[W_BI-1:0];
  localparam [W_CNT-1:0] ALIGN_CYCLES = ALIGN_MIN[W_CNT-1:0];

  input wire clk;
  input wire rst_n;
  input wire reg_cmd_start;
  input wire reg_cmd_stop;
  input wire reg_cmd_apply;
  input wire reg_cmd_cancel;
  input wire reg_cmd_arm;
  input wire [W_SF-1:0] reg_cmd_arm_sf;
  input wire [STEPS*32-1:0] reg_step_cfg;
  input wire reg_stg_cd_bank;
  input wire ing_valid;
  input wire tim_range_err;
  input wire cdc_bank_active;
  input wire frm_found;
  input wire [W_LANE-1:0] frm_offset;
  input wire [W_BIDX-1:0] frm_sf_bidx;
  input wire frm_swap;
  input wire frm_locked;
  input wire frm_lost;
  input wire frm_align_step;
  input wire frm_align_dir;
  output wire [W_TAG-1:0] seq_tag;
  output wire seq_ing_apply;
  output wire seq_tim_apply;
  output wire seq_tim_loop_en;
  output wire [W_TDLY-1:0] seq_delay_adj;
  output wire seq_delay_adj_en;
  output wire [1:0] seq_eq_mode;
  output wire seq_eq_init;
  output wire seq_eq_swap;
  output wire [1:0] seq_frq_mode;
  output wire seq_frm_search;
  output wire seq_llr_en;
  output wire seq_refuse_start;
  output wire seq_refuse_apply;
  output wire seq_refuse_cancel;
  output wire seq_refuse_arm;
  output wire seq_stage;
  output wire seq_pending;
  output wire seq_staged;
  output wire seq_travel;
  output wire seq_first_lock;
  output wire [2:0] seq_refuse_code;
  output wire [W_SF-1:0] seq_arm_sf;
  output wire [W_SF-1:0] seq_sf;
  output wire [W_STEP-1:0] seq_state;
  output wire [W_CNT-1:0] seq_step_cycles;
  output wire [W_LANE-1:0] seq_cap_offset;
  output wire seq_cap_swap;
  output wire [W_BIDX-1:0] seq_cap_bidx;
  output wire seq_evt_commit_done;
  output wire seq_evt_refused;
  output wire seq_evt_cancelled;
  output wire seq_evt_locked;
  output wire seq_evt_lock_lost;
  output wire seq_evt_timeout;
  output wire seq_evt_align;

  // Step state
  reg [W_STEP-1:0] state_q;
  reg [W_CNT-1:0] step_cnt_q;
  reg tim_loop_en_q;
  reg [1:0] eq_mode_q;
  reg eq_init_q;
  reg eq_swap_q;
  reg [1:0] frq_mode_q;
  reg frm_search_q;
  reg llr_en_q;
  reg [W_TDLY-1:0] delay_adj_q;
  reg delay_adj_en_q;
  reg [W_LANE-1:0] cap_offset_q;
  reg cap_swap_q;
  reg [W_BIDX-1:0] cap_bidx_q;
  reg first_lock_q;

  // Timer and tag state
  reg [W_SF-1:0] sf_q;
  reg [W_BI-1:0] bidx_q;
  reg sfs_q;
  reg aligned_q;
  reg epoch_q;
  reg pre_q;
  reg commit_q;
  reg [W_VLD-1:0] valid_q;

  // Commit state
  reg pend_q;
  reg [W_SF-1:0] pend_sf_prev_q;
  reg [W_SF-1:0] arm_sf_q;
  reg staged_q;
  reg [W_CMT-1:0] cmt_cnt_q;
  reg travel_q;
  reg [W_TRAVEL-1:0] travel_cnt_q;
  reg [2:0] refuse_q;
  reg ing_apply_q;
  reg tim_apply_q;

  // Events
  reg evt_commit_done_q;
  reg evt_refused_q;
  reg evt_cancelled_q;
  reg evt_locked_q;
  reg evt_lock_lost_q;
  reg evt_timeout_q;
  reg evt_align_q;

  // Settings of the current step
  wire [2:0] step_sel = state_q[2:0] - 3'd1;
  wire timed_step = (state_q != ST_IDLE) && (state_q != ST_LOCKED);
  wire [31:0] step_word = timed_step ? reg_step_cfg[{step_sel, 5'd0}+:32] : 32'd0;
  wire [W_CNT-1:0] dwell = step_word[15:0];
  wire [W_CNT-1:0] timeout = step_word[31:16];

  // Advance condition and timeout return
  reg step_cond;
  reg [W_STEP-1:0] timeout_ret;
  always @(*) begin
    step_cond   = 1'b1;
    timeout_ret = ST_CMA;
    case (state_q)
      ST_CD: begin
        step_cond   = (cdc_bank_active == reg_stg_cd_bank);
        timeout_ret = ST_CD;
      end
      ST_TIM:   timeout_ret = ST_CD;
      ST_FRAME: step_cond = frm_found;
      ST_ALIGN: begin
        step_cond   = (step_cnt_q >= ALIGN_CYCLES);
        timeout_ret = ST_FRAME;
      end
      ST_TRACK: begin
        step_cond   = frm_locked;
        timeout_ret = ST_FRAME;
      end
      default:  ;
    endcase
  end

  // Next step
  wire loss_signal = ~ing_valid & (state_q != ST_IDLE);
  wire loss_range = tim_range_err & (state_q >= ST_TIM);
  wire loss_frame = frm_lost & (state_q >= ST_ALIGN);
  wire [W_STEP-1:0] loss_ret = loss_signal ? ST_CD : (loss_range ? ST_TIM : ST_FRAME);

  reg [W_STEP-1:0] state_next;
  reg restart;
  reg advance;
  reg loss_counted;
  reg timed_out;
  reg align_step;
  always @(*) begin
    state_next = state_q;
    restart = 1'b0;
    advance = 1'b0;
    loss_counted = 1'b0;
    timed_out = 1'b0;
    align_step = 1'b0;
    if (reg_cmd_stop) begin
      state_next = ST_IDLE;
    end else if (loss_signal || loss_range || loss_frame) begin
      state_next = loss_ret;
      restart = (loss_ret == state_q);
      loss_counted = (loss_ret != state_q);
    end else if (frm_align_step && state_q >= ST_TRACK) begin
      state_next = ST_TRACK;
      restart = 1'b1;
      align_step = 1'b1;
    end else if (state_q == ST_IDLE) begin
      if (reg_cmd_start) state_next = ST_CD;
    end else if (timed_step && step_cnt_q >= dwell && step_cond) begin
      state_next = state_q + 1'b1;
      advance = 1'b1;
    end else if (timed_step && step_cnt_q >= timeout) begin
      state_next = timeout_ret;
      restart = 1'b1;
      timed_out = 1'b1;
    end
  end

  wire new_step = (state_next != state_q) | restart;
  wire enter_cma = (state_next == ST_CMA) & new_step;
  wire enter_locked = (state_next == ST_LOCKED) & (state_q != ST_LOCKED);
  wire frame_found = advance & (state_q == ST_FRAME);

  // Timer position and re-phase
  wire bidx_wrap = (bidx_q == BIDX_LAST);
  wire [W_BI-1:0] bidx_inc = bidx_q + 1'b1;
  wire offset_nz = (frm_offset != {W_LANE{1'b0}});
  wire [W_BI-1:0] found_bidx = frm_sf_bidx[W_BI-1:0] + FOUND_ADD - {{(W_BI - 1) {1'b0}}, offset_nz};
  wire rephase = frame_found & (offset_nz | (found_bidx != bidx_inc));
  wire [W_BI-1:0] bidx_next = rephase ? found_bidx : bidx_inc;
  wire [W_SF-1:0] sf_next = sf_q + {{(W_SF - 1) {1'b0}}, (rephase | bidx_wrap)};

  // Commit requests
  wire busy = pend_q | staged_q | travel_q;
  wire auto_cancel = loss_counted | timed_out | rephase | reg_cmd_stop;
  wire [W_SF-1:0] arm_ahead = reg_cmd_arm_sf - sf_q;
  wire arm_in_range = (arm_ahead != {W_SF{1'b0}}) & ~arm_ahead[W_SF-1];
  wire arm_late = (arm_ahead == {{(W_SF - 1) {1'b0}}, 1'b1}) & (bidx_q >= BIDX_DP);

  reg [2:0] refuse_code;
  always @(*) begin
    if (!first_lock_q) refuse_code = REFUSE_NO_LOCK;
    else if (busy) refuse_code = REFUSE_BUSY;
    else if (!arm_in_range) refuse_code = REFUSE_RANGE;
    else if (arm_late) refuse_code = REFUSE_LATE;
    else if (loss_counted || timed_out || rephase) refuse_code = REFUSE_LOSS;
    else refuse_code = REFUSE_NONE;
  end

  wire dp_hit = pend_q & (sf_q == pend_sf_prev_q) & (bidx_q == BIDX_DP);
  wire arm_ok = reg_cmd_arm & (refuse_code == REFUSE_NONE);
  wire cancel_ok = reg_cmd_cancel & pend_q & ~dp_hit;
  wire apply_ok = reg_cmd_apply & ~first_lock_q & ~busy;
  wire stage = dp_hit | apply_ok;

  // Commit countdown
  reg staged_next;
  reg [W_CMT-1:0] cmt_cnt_next;
  always @(*) begin
    staged_next  = staged_q;
    cmt_cnt_next = cmt_cnt_q;
    if (stage) begin
      staged_next  = 1'b1;
      cmt_cnt_next = dp_hit ? CMT_FROM_DP : {{(W_CMT - 1) {1'b0}}, 1'b1};
    end else if (staged_q) begin
      if (cmt_cnt_q == {W_CMT{1'b0}}) staged_next = 1'b0;
      else cmt_cnt_next = cmt_cnt_q - 1'b1;
    end
  end

  wire commit_next = staged_next & (cmt_cnt_next == {W_CMT{1'b0}});
  wire commit_end = staged_q & (cmt_cnt_q == {W_CMT{1'b0}});

  // Steps and unit modes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_cnt_q <= {W_CNT{1'b0}};
      tim_loop_en_q <= 1'b0;
      eq_mode_q <= EQ_MODE_HOLD;
      eq_init_q <= 1'b0;
      eq_swap_q <= 1'b0;
      frq_mode_q <= FRQ_MODE_HOLD;
      frm_search_q <= 1'b0;
      llr_en_q <= 1'b0;
      first_lock_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (new_step) step_cnt_q <= {W_CNT{1'b0}};
      else if (step_cnt_q != {W_CNT{1'b1}}) step_cnt_q <= step_cnt_q + 1'b1;

      tim_loop_en_q <= (state_next >= ST_TIM);
      frm_search_q <= (state_next == ST_FRAME);
      llr_en_q <= (state_next == ST_LOCKED);
      eq_init_q <= enter_cma;
      if (enter_locked) first_lock_q <= 1'b1;

      case (state_next)
        ST_CMA: eq_mode_q <= EQ_MODE_CMA;
        ST_RDE, ST_FRQ, ST_FRAME, ST_ALIGN: eq_mode_q <= EQ_MODE_RDE;
        ST_TRACK, ST_LOCKED: eq_mode_q <= EQ_MODE_DD;
        default: eq_mode_q <= EQ_MODE_HOLD;
      endcase

      case (state_next)
        ST_FRQ, ST_FRAME, ST_ALIGN: frq_mode_q <= FRQ_MODE_COARSE;
        ST_TRACK, ST_LOCKED: frq_mode_q <= FRQ_MODE_TRACK;
        default: frq_mode_q <= FRQ_MODE_HOLD;
      endcase

      eq_swap_q <= frame_found & frm_swap;
    end
  end

  // Delay moves and the captured frame position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_adj_q <= {W_TDLY{1'b0}};
      delay_adj_en_q <= 1'b0;
      cap_offset_q <= {W_LANE{1'b0}};
      cap_swap_q <= 1'b0;
      cap_bidx_q <= {W_BIDX{1'b0}};
    end else begin
      delay_adj_en_q <= (frame_found & offset_nz) | align_step;
      if (frame_found && offset_nz) begin
        delay_adj_q <= DELAY_BLOCK - {{(W_TDLY - W_LANE - 1) {1'b0}}, frm_offset, 1'b0};
      end else if (align_step) begin
        delay_adj_q <= frm_align_dir ? -DELAY_STEP : DELAY_STEP;
      end
      if (frame_found) begin
        cap_offset_q <= frm_offset;
        cap_swap_q   <= frm_swap;
        cap_bidx_q   <= frm_sf_bidx;
      end
    end
  end

  // Superframe timer and block tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_q <= {W_SF{1'b0}};
      bidx_q <= {W_BI{1'b0}};
      sfs_q <= 1'b1;
      aligned_q <= 1'b0;
      epoch_q <= 1'b0;
      pre_q <= 1'b0;
      commit_q <= 1'b0;
      valid_q <= {W_VLD{1'b0}};
    end else begin
      sf_q   <= sf_next;
      bidx_q <= bidx_next;
      sfs_q  <= (bidx_next == {W_BI{1'b0}});
      if (state_next < ST_TRACK) aligned_q <= 1'b0;
      else if (state_q == ST_ALIGN) aligned_q <= 1'b1;
      epoch_q <= epoch_q ^ commit_next;
      pre_q <= staged_next & (cmt_cnt_next == {{(W_CMT - 1) {1'b0}}, 1'b1});
      commit_q <= commit_next;
      valid_q <= {valid_q[W_VLD-2:0], ing_valid};
    end
  end

  // Commit controller
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_sf_prev_q <= {W_SF{1'b0}};
      arm_sf_q <= {W_SF{1'b0}};
      staged_q <= 1'b0;
      cmt_cnt_q <= {W_CMT{1'b0}};
      travel_q <= 1'b0;
      travel_cnt_q <= {W_TRAVEL{1'b0}};
      refuse_q <= REFUSE_NONE;
      ing_apply_q <= 1'b0;
      tim_apply_q <= 1'b0;
    end else begin
      if (dp_hit) begin
        pend_q <= 1'b0;
      end else if (pend_q && (cancel_ok || auto_cancel)) begin
        pend_q <= 1'b0;
      end else if (arm_ok) begin
        pend_q <= 1'b1;
        pend_sf_prev_q <= reg_cmd_arm_sf - 1'b1;
        arm_sf_q <= reg_cmd_arm_sf;
      end
      if (reg_cmd_arm && !arm_ok) refuse_q <= refuse_code;

      staged_q <= staged_next;
      cmt_cnt_q <= cmt_cnt_next;
      tim_apply_q <= (staged_next & (cmt_cnt_next == CMT_TIM_APPLY)) | apply_ok;
      ing_apply_q <= (staged_next & (cmt_cnt_next == CMT_ING_APPLY)) | apply_ok;

      if (commit_end) begin
        travel_q <= 1'b1;
        travel_cnt_q <= TRAVEL_LOAD;
      end else if (travel_q) begin
        if (travel_cnt_q == {W_TRAVEL{1'b0}}) travel_q <= 1'b0;
        else travel_cnt_q <= travel_cnt_q - 1'b1;
      end
    end
  end

  // Event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_commit_done_q <= 1'b0;
      evt_refused_q <= 1'b0;
      evt_cancelled_q <= 1'b0;
      evt_locked_q <= 1'b0;
      evt_lock_lost_q <= 1'b0;
      evt_timeout_q <= 1'b0;
      evt_align_q <= 1'b0;
    end else begin
      evt_commit_done_q <= travel_q & (travel_cnt_q == {W_TRAVEL{1'b0}});
      evt_refused_q <= reg_cmd_arm & ~arm_ok;
      evt_cancelled_q <= pend_q & ~dp_hit & auto_cancel;
      evt_locked_q <= enter_locked;
      evt_lock_lost_q <= loss_counted;
      evt_timeout_q <= timed_out;
      evt_align_q <= align_step;
    end
  end

  // Tag fields
  assign seq_tag[TAG_VALID] = valid_q[W_VLD-1];
  assign seq_tag[TAG_SFS] = sfs_q;
  assign seq_tag[TAG_COMMIT] = commit_q;
  assign seq_tag[TAG_PRE] = pre_q;
  assign seq_tag[TAG_EPOCH] = epoch_q;
  assign seq_tag[TAG_ALIGNED] = aligned_q;
  assign seq_tag[TAG_BIDX_LSB+:W_BIDX] = {{(W_BIDX - W_BI) {1'b0}}, bidx_q};

  assign seq_ing_apply = ing_apply_q;
  assign seq_tim_apply = tim_apply_q;
  assign seq_tim_loop_en = tim_loop_en_q;
  assign seq_delay_adj = delay_adj_q;
  assign seq_delay_adj_en = delay_adj_en_q;
  assign seq_eq_mode = eq_mode_q;
  assign seq_eq_init = eq_init_q;
  assign seq_eq_swap = eq_swap_q;
  assign seq_frq_mode = frq_mode_q;
  assign seq_frm_search = frm_search_q;
  assign seq_llr_en = llr_en_q;
  assign seq_refuse_start = (state_q != ST_IDLE) | reg_cmd_stop;
  assign seq_refuse_apply = first_lock_q | busy;
  assign seq_refuse_cancel = ~pend_q | dp_hit;
  assign seq_refuse_arm = (refuse_code != REFUSE_NONE);
  assign seq_stage = stage;
  assign seq_pending = pend_q;
  assign seq_staged = staged_q;
  assign seq_travel = travel_q;
  assign seq_first_lock = first_lock_q;
  assign seq_refuse_code = refuse_q;
  assign seq_arm_sf = arm_sf_q;
  assign seq_sf = sf_q;
  assign seq_state = state_q;
  assign seq_step_cycles = step_cnt_q;
  assign seq_cap_offset = cap_offset_q;
  assign seq_cap_swap = cap_swap_q;
  assign seq_cap_bidx = cap_bidx_q;
  assign seq_evt_commit_done = evt_commit_done_q;
  assign seq_evt_refused = evt_refused_q;
  assign seq_evt_cancelled = evt_cancelled_q;
  assign seq_evt_locked = evt_locked_q;
  assign seq_evt_lock_lost = evt_lock_lost_q;
  assign seq_evt_timeout = evt_timeout_q;
  assign seq_evt_align = evt_align_q;

endmodule
