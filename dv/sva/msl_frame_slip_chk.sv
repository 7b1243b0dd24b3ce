// Frame slip checker

module msl_frame_slip_chk #(
    parameter int P = 32,
    parameter int W_SYM = 10,
    parameter int W_TAG = 14,
    parameter int L_FRM = 5,
    parameter int TAG_ALIGNED = 5,
    parameter int W_SLIP = 2
) (
    input logic clk,
    input logic rst_n,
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
  localparam int UNKNOWN = -1;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire                  checks_off = !rst_n || !seen_reset;

  logic [2*P*W_SYM-1:0] delay_x                            [L_FRM];
  logic [2*P*W_SYM-1:0] delay_y                            [L_FRM];
  logic [    W_TAG-1:0] delay_tag                          [L_FRM];
  int                   since_reset;
  int                   quadrant                           [    2];
  bit                   locked_before;

  // Results of the block leaving in the previous cycle
  bit                   not_quadrant;
  bit                   rotated_unaligned;
  bit                   count_known;
  int                   corrections;
  int                   expect_count;
  logic [   W_SLIP-1:0] seen_count;
  int                   bad_sub;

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

  // Recover the quadrant correction of every sub-block and count its changes
  always @(posedge clk) begin
    logic [3:0] fits;
    bit aligned, known;
    int changes;

    if (!rst_n) begin
      since_reset <= 0;
      quadrant[0] <= 0;
      quadrant[1] <= 0;
      locked_before <= 1'b0;
      not_quadrant <= 1'b0;
      rotated_unaligned <= 1'b0;
      count_known <= 1'b0;
    end else begin
      not_quadrant <= 1'b0;
      rotated_unaligned <= 1'b0;
      count_known <= 1'b0;
      if (since_reset >= L_FRM) begin
        aligned = delay_tag[L_FRM-1][TAG_ALIGNED];
        known   = 1'b1;
        changes = 0;
        for (int pol = 0; pol < 2; pol++) begin
          int state;
          state = quadrant[pol];
          for (int sub = 0; sub < SUB_BLOCKS; sub++) begin
            fits = pol == 0 ? rotations(delay_x[L_FRM-1], frm_x, sub) :
                rotations(delay_y[L_FRM-1], frm_y, sub);
            if (fits == 4'b0000) begin
              not_quadrant <= 1'b1;
              bad_sub <= sub;
            end
            if (!aligned) begin
              if (!fits[0]) begin
                rotated_unaligned <= 1'b1;
                bad_sub <= sub;
              end
            end else if ($countones(fits) == 1) begin
              int c;
              c = fits[1] ? 1 : (fits[2] ? 2 : (fits[3] ? 3 : 0));
              if (state == UNKNOWN) known = 1'b0;
              else if (c != state) changes++;
              state = c;
            end else begin
              known = 1'b0;
              state = UNKNOWN;
            end
          end
          quadrant[pol] <= state;
        end
        count_known  <= known;
        corrections  <= changes;
        expect_count <= aligned && locked_before ? changes : 0;
        seen_count   <= frm_slip_count;
      end
      locked_before <= frm_locked;
      if (since_reset < L_FRM) since_reset <= since_reset + 1;
    end

    // Input blocks wait L_FRM cycles for their output
    delay_x[0]   <= cpr_x;
    delay_y[0]   <= cpr_y;
    delay_tag[0] <= cpr_tag;
    for (int k = 1; k < L_FRM; k++) begin
      delay_x[k]   <= delay_x[k-1];
      delay_y[k]   <= delay_y[k-1];
      delay_tag[k] <= delay_tag[k-1];
    end
  end

  // Symbols turn only by whole quadrants, one turn per sub-block
  a_quadrant_turn :
  assert property (@(posedge clk) disable iff (checks_off) !not_quadrant)
  else $error("frame output sub-block %0d is not its input turned by a multiple of pi/2", bad_sub);

  // Blocks outside the aligned stream leave unturned
  a_unaligned_unturned :
  assert property (@(posedge clk) disable iff (checks_off) !rotated_unaligned)
  else $error("frame turned sub-block %0d of a block without TAG_ALIGNED", bad_sub);

  // Every change of the correction is a counted slip while locked
  a_slip_counted :
  assert property (@(posedge clk) disable iff (checks_off) count_known |-> seen_count == expect_count)
  else $error("frame slip count %0d, but %0d quadrant changes seen", seen_count, corrections);

  c_counted_slip :
  cover property (@(posedge clk) disable iff (checks_off) count_known && expect_count != 0);

endmodule

bind msl_frame msl_frame_slip_chk #(
    .P          (P),
    .W_SYM      (W_SYM),
    .W_TAG      (W_TAG),
    .L_FRM      (L_FRM),
    .TAG_ALIGNED(TAG_ALIGNED),
    .W_SLIP     (W_SLIP)
) u_msl_frame_slip_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cpr_x         (cpr_x),
    .cpr_y         (cpr_y),
    .cpr_tag       (cpr_tag),
    .frm_x         (frm_x),
    .frm_y         (frm_y),
    .frm_locked    (frm_locked),
    .frm_slip_count(frm_slip_count)
);
