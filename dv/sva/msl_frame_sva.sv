// Frame unit assertions

module msl_frame_sva #(
    parameter int W_TAG = 14,
    parameter int L_FRM = 5,
    parameter int TAG_ALIGNED = 5,
    parameter int SUB_BLOCKS = 1,
    parameter int W_SLIP = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [W_TAG-1:0] cpr_tag,
    input logic [W_TAG-1:0] frm_tag,
    input logic [W_TAG-1:0] tag_s3,
    input logic [1:0] turn_x_state,
    input logic [1:0] turn_y_state,
    input logic [W_SLIP-1:0] slip_count_s4,
    input logic frm_found,
    input logic frm_locked,
    input logic frm_lost,
    input logic [W_SLIP-1:0] frm_slip_count,
    input logic frm_align_step,
    input logic [7:0] frm_pilot_err,
    input logic frm_pilot_valid,
    input logic [13:0] frm_pevm_corr_x,
    input logic [13:0] frm_pevm_corr_y,
    input logic [21:0] frm_pevm_pow_x,
    input logic [21:0] frm_pevm_pow_y,
    input logic frm_pevm_valid
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  int since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // Tags leave unchanged after the fixed latency
  a_tag_latency :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= L_FRM |-> frm_tag == $past(cpr_tag, L_FRM));

  // The correction moves only on aligned blocks
  a_turn_hold :
  assert property (@(posedge clk) disable iff (checks_off)
    !tag_s3[TAG_ALIGNED] |=> $stable(turn_x_state) && $stable(turn_y_state));

  // Every correction while locked is counted, and only those
  a_slip_counted :
  assert property (@(posedge clk) disable iff (checks_off)
    frm_locked |=> frm_slip_count == $past(slip_count_s4));

  a_slip_unlocked :
  assert property (@(posedge clk) disable iff (checks_off) !frm_locked |=> frm_slip_count == 0);

  a_slip_aligned :
  assert property (@(posedge clk) disable iff (checks_off) frm_slip_count != 0 |-> frm_pilot_valid);

  // At most one correction per sub-block and polarization
  a_slip_bound :
  assert property (@(posedge clk) disable iff (checks_off) frm_slip_count <= 2 * SUB_BLOCKS);

  // Loss and alignment steps leave the frame unlocked
  a_lost_unlocks :
  assert property (@(posedge clk) disable iff (checks_off) frm_lost |-> !frm_locked);

  a_step_unlocks :
  assert property (@(posedge clk) disable iff (checks_off) frm_align_step |-> !frm_locked);

  // Found pulses are at least one superframe apart
  a_found_pulse :
  assert property (@(posedge clk) disable iff (checks_off) frm_found |=> !frm_found);

  a_known :
  assert property (@(posedge clk) disable iff (checks_off)
    !$isunknown({frm_tag, frm_found, frm_locked, frm_lost, frm_slip_count, frm_align_step}));

  // Pilot sums follow their error-free block by three cycles and stay inside their range
  a_pevm_valid :
  assert property (@(posedge clk) disable iff (checks_off)
    since_reset >= 3 |-> frm_pevm_valid == $past(frm_pilot_valid && frm_pilot_err == 0, 3));

  a_pevm_range :
  assert property (@(posedge clk) disable iff (checks_off)
    frm_pevm_valid |-> frm_pevm_pow_x <= SUB_BLOCKS * 524288 && frm_pevm_pow_y <= SUB_BLOCKS * 524288
        && $signed(frm_pevm_corr_x) <= SUB_BLOCKS * 1024 && $signed(frm_pevm_corr_x) >= -SUB_BLOCKS * 1024
        && $signed(frm_pevm_corr_y) <= SUB_BLOCKS * 1024 && $signed(frm_pevm_corr_y) >= -SUB_BLOCKS * 1024);

  c_pevm_negative :
  cover property (@(posedge clk) disable iff (checks_off)
    frm_pevm_valid && $signed(frm_pevm_corr_x) < 0);

  c_slip : cover property (@(posedge clk) disable iff (checks_off) frm_slip_count != 0);
  c_slip_many : cover property (@(posedge clk) disable iff (checks_off) frm_slip_count > 1);
  c_step : cover property (@(posedge clk) disable iff (checks_off) frm_align_step);
  c_lost : cover property (@(posedge clk) disable iff (checks_off) frm_lost);

endmodule

bind msl_frame msl_frame_sva #(
    .W_TAG      (W_TAG),
    .L_FRM      (L_FRM),
    .TAG_ALIGNED(TAG_ALIGNED),
    .SUB_BLOCKS (SUB_BLOCKS),
    .W_SLIP     (W_SLIP)
) u_msl_frame_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cpr_tag        (cpr_tag),
    .frm_tag        (frm_tag),
    .tag_s3         (tag_s3),
    .turn_x_state   (turn_x_state),
    .turn_y_state   (turn_y_state),
    .slip_count_s4  (slip_count_s4),
    .frm_found      (frm_found),
    .frm_locked     (frm_locked),
    .frm_lost       (frm_lost),
    .frm_slip_count (frm_slip_count),
    .frm_align_step (frm_align_step),
    .frm_pilot_err  (frm_pilot_err),
    .frm_pilot_valid(frm_pilot_valid),
    .frm_pevm_corr_x(frm_pevm_corr_x),
    .frm_pevm_corr_y(frm_pevm_corr_y),
    .frm_pevm_pow_x (frm_pevm_pow_x),
    .frm_pevm_pow_y (frm_pevm_pow_y),
    .frm_pevm_valid (frm_pevm_valid)
);
