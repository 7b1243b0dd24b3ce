// Receiver phase continuity and slip count checker

module msl_phase_slip_chk #(
    parameter int P = 32,
    parameter int W_SYM = 10,
    parameter int W_PH = 16,
    parameter int W_TAG = 14,
    parameter int L_FRM = 5,
    parameter int PHASE_LEAD = 2,
    parameter int TAG_VALID = 0,
    parameter int TAG_ALIGNED = 5,
    parameter int W_SLIP = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [(P/32)*W_PH-1:0] sub_phase_x,
    input logic [(P/32)*W_PH-1:0] sub_phase_y,
    input logic [W_PH-1:0] cpr_phase_x,
    input logic [W_PH-1:0] cpr_phase_y,
    input logic refine_on,
    input logic [2*P*W_SYM-1:0] cpr_x,
    input logic [2*P*W_SYM-1:0] cpr_y,
    input logic [W_TAG-1:0] cpr_tag,
    input logic [2*P*W_SYM-1:0] frm_x,
    input logic [2*P*W_SYM-1:0] frm_y,
    input logic frm_locked,
    input logic [W_SLIP-1:0] frm_slip_count
);

  localparam int SUB_LEN = 32;
  localparam int SUB_BLOCKS = P / SUB_LEN;
  localparam int LINE = PHASE_LEAD + L_FRM;
  localparam int STEP_MAX = 8192;
  localparam int CORRECTION_MAX = 8127;
  localparam int QUARTER = 16384;
  localparam logic [W_PH-1:0] RESET_PHASE = 16'd8192;
  localparam int UNKNOWN = -1;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  logic [(P/32)*W_PH-1:0] phase_line_x[LINE];
  logic [(P/32)*W_PH-1:0] phase_line_y[LINE];
  logic [2*P*W_SYM-1:0] delay_x[L_FRM];
  logic [2*P*W_SYM-1:0] delay_y[L_FRM];
  logic [W_TAG-1:0] delay_tag[L_FRM];
  int since_reset;
  logic [W_PH-1:0] last_phase[2];
  int last_turn[2];
  bit locked_before;

  // Results of the block leaving in the previous cycle
  bit count_known;
  int excursions;
  int expect_count;
  logic [W_SLIP-1:0] seen_count;

  // The refinement moves the reported phase by at most an eighth of a turn, and not at all when off
  function automatic bit reported(input logic [W_PH-1:0] followed, input logic [W_PH-1:0] phase,
                                  input bit refined);
    logic signed [W_PH-1:0] correction;
    correction = phase - followed;
    return refined ? (int'(correction) >= -CORRECTION_MAX && int'(correction) <= CORRECTION_MAX) :
        correction == '0;
  endfunction

  function automatic int negate(input int value);
    return value == -512 ? 511 : -value;
  endfunction

  // Set bit c when every symbol of the sub-block leaves multiplied by j^(-c)
  function automatic logic [3:0] rotations(input logic [2*P*W_SYM-1:0] in_bus,
                                           input logic [2*P*W_SYM-1:0] out_bus, input int sub);
    logic [3:0] fits;
    fits = 4'b1111;
    for (int lane = sub * SUB_LEN; lane < (sub + 1) * SUB_LEN; lane++) begin
      int in_re, in_im, out_re, out_im;
      in_re  = int'($signed(in_bus[2*lane*W_SYM+:W_SYM]));
      in_im  = int'($signed(in_bus[(2*lane+1)*W_SYM+:W_SYM]));
      out_re = int'($signed(out_bus[2*lane*W_SYM+:W_SYM]));
      out_im = int'($signed(out_bus[(2*lane+1)*W_SYM+:W_SYM]));
      if (out_re != in_re || out_im != in_im) fits[0] = 1'b0;
      if (out_re != in_im || out_im != negate(in_re)) fits[1] = 1'b0;
      if (out_re != negate(in_re) || out_im != negate(in_im)) fits[2] = 1'b0;
      if (out_re != negate(in_im) || out_im != in_re) fits[3] = 1'b0;
    end
    return fits;
  endfunction

  // Follow the estimator phase that every output sub-block carries, plus the frame turn. Slips are
  // counted on the estimator phase, because the refinement never changes the quadrant.
  always @(posedge clk) begin
    bit valid, aligned, known;
    int changes;

    if (!rst_n) begin
      since_reset <= 0;
      for (int pol = 0; pol < 2; pol++) begin
        last_phase[pol] <= RESET_PHASE;
        last_turn[pol]  <= 0;
      end
      locked_before <= 1'b0;
      count_known   <= 1'b0;
    end else begin
      count_known <= 1'b0;
      if (since_reset >= LINE) begin
        valid   = delay_tag[L_FRM-1][TAG_VALID];
        aligned = delay_tag[L_FRM-1][TAG_ALIGNED];
        known   = valid && aligned;
        changes = 0;
        for (int pol = 0; pol < 2; pol++) begin
          logic [W_PH-1:0] phase_now, phase_before;
          int turn_before;
          phase_before = last_phase[pol];
          turn_before  = last_turn[pol];
          for (int sub = 0; sub < SUB_BLOCKS; sub++) begin
            logic [3:0] fits;
            logic [W_PH-1:0] step;
            int turn;
            phase_now = pol == 0 ? phase_line_x[LINE-1][sub*W_PH+:W_PH] :
                phase_line_y[LINE-1][sub*W_PH+:W_PH];
            step = valid ? phase_now - phase_before : '0;
            if (aligned) begin
              fits = pol == 0 ? rotations(delay_x[L_FRM-1], frm_x, sub) :
                  rotations(delay_y[L_FRM-1], frm_y, sub);
              turn = $countones(fits) == 1 ? (fits[1] ? 1 : (fits[2] ? 2 : (fits[3] ? 3 : 0))) :
                  UNKNOWN;
              if (turn == UNKNOWN || turn_before == UNKNOWN) known = 1'b0;
              else begin
                // A turn change of c quarters moves the output phase by c quarters
                step = step + W_PH'((turn - turn_before) * QUARTER);
                if ($signed(step) < -STEP_MAX || $signed(step) >= STEP_MAX) changes++;
              end
              turn_before = turn;
            end
            if (valid) phase_before = phase_now;
          end
          last_phase[pol] <= phase_before;
          last_turn[pol]  <= turn_before;
        end
        count_known  <= known;
        excursions   <= changes;
        expect_count <= locked_before ? changes : 0;
        seen_count   <= frm_slip_count;
      end
      locked_before <= frm_locked;
      if (since_reset < LINE) since_reset <= since_reset + 1;
    end

    // Carry the CPR phases and the frame inputs to the frame output
    phase_line_x[0] <= sub_phase_x;
    phase_line_y[0] <= sub_phase_y;
    for (int k = 1; k < LINE; k++) begin
      phase_line_x[k] <= phase_line_x[k-1];
      phase_line_y[k] <= phase_line_y[k-1];
    end
    delay_x[0]   <= cpr_x;
    delay_y[0]   <= cpr_y;
    delay_tag[0] <= cpr_tag;
    for (int k = 1; k < L_FRM; k++) begin
      delay_x[k]   <= delay_x[k-1];
      delay_y[k]   <= delay_y[k-1];
      delay_tag[k] <= delay_tag[k-1];
    end
  end

  // The phases followed here are the estimator phases of the CPR output block
  wire reported_x = reported(phase_line_x[PHASE_LEAD-1][W_PH-1:0], cpr_phase_x, refine_on);
  wire reported_y = reported(phase_line_y[PHASE_LEAD-1][W_PH-1:0], cpr_phase_y, refine_on);

  a_phase_aligned :
  assert property (@(posedge clk) disable iff (checks_off || since_reset < LINE)
      cpr_tag[TAG_VALID] |-> reported_x && reported_y)
  else $error("sub-block phases are not aligned with the CPR output block");

  // Every phase step over pi/4 on the output is a slip counted in frm_slip_count
  a_phase_slip_counted :
  assert property (@(posedge clk) disable iff (checks_off) count_known |-> seen_count == expect_count)
  else $error("frame slip count %0d, but the output phase jumps %0d times", seen_count, excursions);

  c_counted_jump :
  cover property (@(posedge clk) disable iff (checks_off) count_known && expect_count != 0);

endmodule

bind msl_top msl_phase_slip_chk #(
    .P          (P),
    .W_SYM      (W_SYM),
    .W_PH       (W_PH),
    .W_TAG      (W_TAG),
    .L_FRM      (L_FRM),
    .PHASE_LEAD (2),
    .TAG_VALID  (TAG_VALID),
    .TAG_ALIGNED(TAG_ALIGNED),
    .W_SLIP     (W_SLIP)
) u_msl_phase_slip_chk (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .sub_phase_x   (u_cpr.g_pol[0].g_pass[1].u_refine.next_phase),
    .sub_phase_y   (u_cpr.g_pol[1].g_pass[1].u_refine.next_phase),
    .cpr_phase_x   (cpr_phase_x),
    .cpr_phase_y   (cpr_phase_y),
    .refine_on     (u_cpr.cpr_refine_pipe[L_CPR]),
    .cpr_x         (cpr_x),
    .cpr_y         (cpr_y),
    .cpr_tag       (cpr_tag),
    .frm_x         (frm_x),
    .frm_y         (frm_y),
    .frm_locked    (frm_locked),
    .frm_slip_count(frm_slip_count)
);
