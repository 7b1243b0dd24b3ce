// PCPE window sums

module msl_cpr_window (
    clk,
    rst_n,
    sub_p,
    sub_q,
    blk_valid,
    blk_epoch,
    blk_size,
    next_phase,
    win_p,
    win_q
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  parameter integer W_SUB = 28;
  parameter integer W_WIN = 31;
  parameter integer PHASE_CUT = 0;

  localparam integer BACK = 3;
  localparam integer AHEAD = 4;
  localparam integer SPAN = BACK + AHEAD + 1;
  localparam integer HIST = SPAN - 1;
  localparam integer FLAT = HIST + SUB_BLOCKS;
  localparam integer W_SUB_PH = SUB_BLOCKS * W_PH;

  input wire clk;
  input wire rst_n;
  input wire [SUB_BLOCKS*W_SUB-1:0] sub_p;
  input wire [SUB_BLOCKS*W_SUB-1:0] sub_q;
  input wire blk_valid;
  input wire blk_epoch;
  input wire [W_CPR_A-1:0] blk_size;
  // The phase of the block one cycle ahead of its sums, read only with the phase cut
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [W_SUB_PH-1:0] next_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SUB_BLOCKS*W_WIN-1:0] win_p;
  output wire [SUB_BLOCKS*W_WIN-1:0] win_q;

  reg [HIST*W_SUB-1:0] hist_p;
  reg [HIST*W_SUB-1:0] hist_q;
  reg [HIST-1:0] hist_valid;
  reg [HIST-1:0] hist_epoch;
  reg [HIST*W_CPR_A-1:0] hist_size;
  wire [FLAT*W_SUB-1:0] flat_p;
  wire [FLAT*W_SUB-1:0] flat_q;
  wire [FLAT-1:0] flat_valid;
  wire [FLAT-1:0] flat_epoch;
  // Only the centre sub-blocks read their window size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLAT*W_CPR_A-1:0] flat_size;
  /* verilator lint_on UNUSEDSIGNAL */

  // Line up the history and the newest block, oldest first
  assign flat_p = {sub_p, hist_p};
  assign flat_q = {sub_q, hist_q};
  assign flat_valid = {{SUB_BLOCKS{blk_valid}}, hist_valid};
  assign flat_epoch = {{SUB_BLOCKS{blk_epoch}}, hist_epoch};
  assign flat_size = {{SUB_BLOCKS{blk_size}}, hist_size};

  always @(posedge clk) begin
    hist_p <= flat_p[FLAT*W_SUB-1-:HIST*W_SUB];
    hist_q <= flat_q[FLAT*W_SUB-1-:HIST*W_SUB];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= {HIST{1'b0}};
      hist_epoch <= {HIST{1'b0}};
      hist_size  <= {(HIST * W_CPR_A) {1'b0}};
    end else begin
      hist_valid <= flat_valid[FLAT-1-:HIST];
      hist_epoch <= flat_epoch[FLAT-1-:HIST];
      hist_size  <= flat_size[FLAT*W_CPR_A-1-:HIST*W_CPR_A];
    end
  end

  genvar centre;
  genvar offset;

  // Cut window members by phase. The phase history runs one block ahead of the sums so that
  // the cut is registered and its subtract stays off the first adder stage.
  wire [SUB_BLOCKS*SPAN-1:0] phase_near;

  generate
    if (PHASE_CUT != 0) begin : g_phase
      reg [HIST*W_PH-1:0] hist_phase;
      wire [FLAT*W_PH-1:0] flat_phase;
      reg [SUB_BLOCKS*SPAN-1:0] near_s1;

      assign flat_phase = {next_phase, hist_phase};

      always @(posedge clk) begin
        hist_phase <= flat_phase[FLAT*W_PH-1-:HIST*W_PH];
      end

      for (centre = 0; centre < SUB_BLOCKS; centre = centre + 1) begin : g_cut_centre
        localparam integer MID = BACK + centre;

        for (offset = 0; offset < SPAN; offset = offset + 1) begin : g_offset
          localparam integer POS = MID - BACK + offset;
          wire [W_PH-1:0] distance;

          // Keep a member less than a quarter of a quadrant from the centre
          assign distance = flat_phase[POS*W_PH+:W_PH] - flat_phase[MID*W_PH+:W_PH];

          always @(posedge clk) begin
            near_s1[centre*SPAN+offset] <= (distance[W_PH-1:W_PH-4] == 4'h0) ||
                ((distance[W_PH-1:W_PH-4] == 4'hf) && (distance[W_PH-5:0] != {(W_PH - 4) {1'b0}}));
          end
        end
      end

      assign phase_near = near_s1;
    end else begin : g_no_phase
      assign phase_near = {(SUB_BLOCKS * SPAN) {1'b1}};
    end
  endgenerate

  // Sum the window of every centre sub-block
  generate
    for (centre = 0; centre < SUB_BLOCKS; centre = centre + 1) begin : g_centre
      localparam integer MID = BACK + centre;
      wire [W_CPR_A-1:0] size;
      wire [W_CPR_A-1:0] reach_back;
      wire [W_CPR_A:0] reach_ahead;
      wire [SPAN*W_SUB-1:0] terms_p;
      wire [SPAN*W_SUB-1:0] terms_q;

      assign size = flat_size[MID*W_CPR_A+:W_CPR_A];
      assign reach_back = size >> 1;
      assign reach_ahead = ({1'b0, size} + 1'b1) >> 1;

      for (offset = 0; offset < SPAN; offset = offset + 1) begin : g_offset
        localparam integer POS = MID - BACK + offset;
        wire in_range;
        wire same_epoch;
        wire near;
        wire keep;

        if (offset < BACK) begin : g_back
          assign in_range = (BACK - offset) <= reach_back;
        end else if (offset > BACK) begin : g_ahead
          assign in_range = (offset - BACK) <= reach_ahead;
        end else begin : g_mid
          assign in_range = 1'b1;
        end

        assign same_epoch = (flat_epoch[POS] == flat_epoch[MID]) && (flat_valid[POS] == flat_valid[MID]);
        assign near = phase_near[centre*SPAN+offset];
        assign keep = in_range && same_epoch && near;
        assign terms_p[offset*W_SUB+:W_SUB] = flat_p[POS*W_SUB+:W_SUB] & {W_SUB{keep}};
        assign terms_q[offset*W_SUB+:W_SUB] = flat_q[POS*W_SUB+:W_SUB] & {W_SUB{keep}};
      end

      msl_add_tree #(
          .N    (SPAN),
          .W_IN (W_SUB),
          .W_OUT(W_WIN)
      ) u_tree_p (
          .clk  (clk),
          .terms(terms_p),
          .total(win_p[centre*W_WIN+:W_WIN])
      );

      msl_add_tree #(
          .N    (SPAN),
          .W_IN (W_SUB),
          .W_OUT(W_WIN)
      ) u_tree_q (
          .clk  (clk),
          .terms(terms_q),
          .total(win_q[centre*W_WIN+:W_WIN])
      );
    end
  endgenerate

endmodule
