// Formal harness for the commit timing

module msl_commit_formal (
`include "msl_seq_ports.svh"
);

`include "msl_seq_dut.svh"

  localparam integer DP_BIDX = BLOCKS_PER_SF / 2;
  localparam integer W_BI = $clog2(BLOCKS_PER_SF);
  localparam integer L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;
  localparam integer W_POS = W_SF + W_BI;
  localparam integer W_AGE = 10;
  localparam [W_AGE-1:0] DP_TO_COMMIT = BLOCKS_PER_SF - DP_BIDX;
  localparam [W_AGE-1:0] APPLY_TO_COMMIT = 2;
  localparam [W_AGE-1:0] TRAVEL_END = L_PIPE;
  localparam integer K_FRM = L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM;
  localparam integer FOUND_ADD = (K_FRM + 2) % BLOCKS_PER_SF;

  // Timer position as one number
  wire [W_BI-1:0] bidx = seq_tag[TAG_BIDX_LSB+:W_BI];
  wire [W_POS-1:0] position = {seq_sf, bidx};
  wire [W_SF-1:0] arm_ahead = reg_cmd_arm_sf - seq_sf;
  wire arm_accept = u_seq.arm_ok;

  // Record the armed superframe
  logic [W_SF-1:0] target = '0;
  always @(posedge clk) if (arm_accept) target <= reg_cmd_arm_sf;
  wire [W_POS-1:0] decision = {target - 1'b1, DP_BIDX[W_BI-1:0]};
  wire [W_POS-1:0] to_decision = decision - position;

  // Follow a staged commit from its stage event to the end of travel
  logic active = 1'b0;
  logic from_dp = 1'b0;
  logic moved = 1'b0;
  logic [W_AGE-1:0] age = '0;
  logic [W_SF-1:0] commit_sf = '0;
  wire [W_AGE-1:0] to_commit = from_dp ? DP_TO_COMMIT : APPLY_TO_COMMIT;
  wire [W_AGE-1:0] to_done = to_commit + TRAVEL_END + 1'b1;

  always @(posedge clk) begin
    if (init) begin
      active <= 1'b0;
      age <= '0;
    end else if (seq_stage) begin
      active <= 1'b1;
      from_dp <= seq_pending;
      moved <= u_seq.rephase;
      commit_sf <= target;
      age <= 10'd1;
    end else if (active) begin
      if (age == to_done) active <= 1'b0;
      moved <= moved || u_seq.rephase;
      age <= age + 1'b1;
    end
  end

  // Note why a pending commit may end
  logic was_pending = 1'b0;
  logic had_reason = 1'b0;
  logic had_cancel = 1'b0;
  logic had_accept = 1'b0;
  logic [W_SF-1:0] last_arm_sf = '0;
  always @(posedge clk) begin
    was_pending <= seq_pending;
    had_accept <= arm_accept;
    last_arm_sf <= seq_arm_sf;
    had_cancel <= seq_pending && !seq_stage && (reg_cmd_cancel || reg_cmd_stop || u_seq.loss_counted ||
        u_seq.timed_out || u_seq.rephase);
    had_reason <= seq_stage || reg_cmd_cancel || reg_cmd_stop || u_seq.loss_counted ||
        u_seq.timed_out || u_seq.rephase;
  end

  // Previous tag, the index a found frame names and the valid delay line
  logic [W_BI-1:0] last_bidx = '0;
  logic [W_SF-1:0] last_sf = '0;
  logic last_epoch = 1'b0;
  logic [3:0] last_state = '0;
  logic [W_BI-1:0] found_bidx = '0;
  logic found_offset = 1'b0;
  logic [L_TIM-2:0] valid_line = '0;
  logic running = 1'b0;
  always @(posedge clk) begin
    running <= !init;
    last_bidx <= bidx;
    last_sf <= seq_sf;
    last_epoch <= seq_tag[TAG_EPOCH];
    last_state <= seq_state;
    found_offset <= frm_offset != '0;
    found_bidx <= frm_sf_bidx[W_BI-1:0] + FOUND_ADD[W_BI-1:0] - (frm_offset != '0);
    valid_line <= init ? '0 : {valid_line[L_TIM-3:0], ing_valid};
  end
  wire found = last_state == 4'd6 && seq_state == 4'd7;
  wire rephased = found && (found_offset || found_bidx != last_bidx + 1'b1);

  always @(posedge clk) begin
    if (rst_n && running) begin
      // Block tags advance one block per cycle, moved only by a re-phase
      if (!rephased) assert (bidx == last_bidx + 1'b1);
      if (!rephased) assert (seq_sf == last_sf + (last_bidx == BLOCKS_PER_SF - 1));
      if (rephased) assert (bidx == found_bidx && seq_sf == last_sf + 1'b1);
      assert (seq_tag[TAG_SFS] == (bidx == '0));
      assert (seq_tag[TAG_EPOCH] == (last_epoch ^ seq_tag[TAG_COMMIT]));
      assert (seq_tag[TAG_VALID] == valid_line[L_TIM-2]);

      // Tie the valid line to the design, so that induction closes at this depth
      assert (u_seq.valid_q == valid_line);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init) begin
      // An accepted arm names a decision point still ahead
      if (arm_accept) assert (arm_ahead != '0 && !arm_ahead[W_SF-1]);
      if (arm_accept && arm_ahead == 32'd1) assert (bidx < DP_BIDX);

      // A pending commit keeps its target and its decision point ahead
      if (seq_pending) assert (seq_arm_sf == target);
      if (seq_pending) assert (!to_decision[W_POS-1]);
      if (seq_pending) assert (!active);

      // Staging only at the decision point or by apply-now, never on a busy commit
      if (seq_stage && seq_pending) assert (position == decision);
      if (seq_stage && !seq_pending) assert (u_seq.apply_ok && !seq_staged && !seq_travel);
      if (seq_stage) assert (!active || age == to_done);

      // Only an accepted arm starts a commit, and a refused one changes nothing
      if (!was_pending && seq_pending) assert (had_accept);
      if (seq_arm_sf != last_arm_sf) assert (had_accept);

      // A pending commit ends only by staging or by a cancel reason
      if (was_pending && !seq_pending) assert (had_reason);
      if (had_cancel) assert (!seq_pending && !seq_staged);

      // Staged commits run to completion with fixed timing
      if (seq_staged || seq_travel) assert (active);
      if (active) assert (age != 10'd0 && age <= to_done);
      if (active && age <= to_commit && age != 10'd0) assert (seq_staged);
      if (seq_tag[TAG_COMMIT]) assert (active && age == to_commit);
      if (active && age == to_commit) assert (seq_tag[TAG_COMMIT]);
      if (active && age > to_commit && age <= to_commit + TRAVEL_END) assert (seq_travel);
      if (seq_evt_commit_done) assert (active && age == to_done);
      if (active && age == to_done) assert (seq_evt_commit_done);

      // Without a re-phase the commit block is the first block of the target
      if (seq_staged && from_dp && !moved)
        assert (position == decision + {{(W_POS - W_AGE) {1'b0}}, age});
      if (seq_tag[TAG_COMMIT] && from_dp && !moved) assert (bidx == '0 && seq_sf == commit_sf);
      if (active && from_dp) assert (commit_sf == target);

      // Tie the harness count to the design counters, so that induction closes at this depth
      if (seq_pending) assert (u_seq.pend_sf_prev_q == target - 1'b1);
      if (seq_staged && from_dp) assert (age + u_seq.cmt_cnt_q == DP_TO_COMMIT);
      if (seq_staged && !from_dp) assert (age + u_seq.cmt_cnt_q == APPLY_TO_COMMIT);
      if (seq_travel) assert (age + u_seq.travel_cnt_q == to_commit + TRAVEL_END);
    end
  end

endmodule
