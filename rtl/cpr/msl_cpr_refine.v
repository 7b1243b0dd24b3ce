// Decision-directed refinement pass

module msl_cpr_refine (
    clk,
    rst_n,
    line_sym,
    line_phase,
    line_mask,
    line_enable,
    prev_sym,
    prev_phase,
    decide_format,
    decide_enable,
    product_enable,
    sum_valid,
    sum_epoch,
    sum_size,
    correct_enable,
    next_sym,
    next_phase,
    pass_sym,
    pass_phase
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer LOOKAHEAD = 4 / SUB_BLOCKS;
  localparam integer W_SUB_PH = SUB_BLOCKS * W_PH;
  localparam integer W_LEVEL = 4;
  localparam integer W_PROD = 13;
  localparam integer W_SUB = 18;
  localparam integer W_WIN = 21;
  localparam integer W_ANG = 18;
  localparam integer N_IT = 10;
  localparam integer ANGLE_DELAY = N_IT + 1;
  localparam integer STAGE_ANGLE = 23 + LOOKAHEAD;
  localparam integer STAGE_NEXT = 26 + LOOKAHEAD;
  localparam integer LINE_DEPTH = 32;
  localparam integer W_LINE_ADDR = 5;
  localparam integer LINE_DELAY = STAGE_NEXT - 1;
  localparam integer PRIOR_DELAY = 6;
  localparam signed [W_PH-1:0] STEP_MAX = 16'sd8127;

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] line_sym;
  input wire [W_SUB_PH-1:0] line_phase;
  input wire [CPR_W-1:0] line_mask;
  input wire line_enable;
  input wire [W_SYM_BUS-1:0] prev_sym;
  input wire [W_SUB_PH-1:0] prev_phase;
  input wire [1:0] decide_format;
  input wire decide_enable;
  input wire product_enable;
  input wire sum_valid;
  input wire sum_epoch;
  input wire [W_CPR_A-1:0] sum_size;
  input wire correct_enable;
  output wire [W_SYM_BUS-1:0] next_sym;
  output wire [W_SUB_PH-1:0] next_phase;
  output wire [W_SYM_BUS-1:0] pass_sym;
  output wire [W_SUB_PH-1:0] pass_phase;

  localparam [CPR_W-1:0] MOST_NEGATIVE = {1'b1, {(CPR_W - 1) {1'b0}}};

  wire [CPR_W-1:0] cut_mask;
  wire [CPR_W-1:0] low_bit;
  wire [2*P*CPR_W-1:0] cut_s1;
  reg [2*P*CPR_W-1:0] cut_s2;
  reg [2*P*CPR_W-1:0] cut_s3;
  wire [2*P*W_LEVEL-1:0] levels;
  wire [P*W_PROD-1:0] prod_re;
  wire [P*W_PROD-1:0] prod_im;
  wire [SUB_BLOCKS*W_SUB-1:0] sub_re;
  wire [SUB_BLOCKS*W_SUB-1:0] sub_im;
  wire [SUB_BLOCKS*W_WIN-1:0] win_re;
  wire [SUB_BLOCKS*W_WIN-1:0] win_im;
  // The correction is taken in 2^-16 turn, so the two angle LSBs go unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUB_BLOCKS*W_ANG-1:0] angle;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [W_SUB_PH-1:0] phase_pipe[1:STAGE_NEXT];
  reg [SUB_BLOCKS-1:0] empty_pipe[1:ANGLE_DELAY];
  reg [W_SUB_PH-1:0] prior_pipe[1:PRIOR_DELAY];
  reg [W_SUB_PH-1:0] correction;
  reg [W_SUB_PH-1:0] base_phase;
  reg [W_SUB_PH-1:0] sum_phase;
  reg [W_SUB_PH-1:0] rotate_phase;
  reg [W_SUB_PH-1:0] out_phase_s1;
  reg [W_SUB_PH-1:0] out_phase_s2;
  reg [SUB_BLOCKS*16-1:0] cosine;
  reg [SUB_BLOCKS*16-1:0] sine;
  reg [W_LINE_ADDR-1:0] line_wr_addr;
  wire [W_LINE_ADDR-1:0] line_rd_addr;
  wire [SUB_BLOCKS-1:0] empty;
  integer empty_stage;
  integer phase_stage;
  integer prior_stage;

  genvar lane;
  genvar sub;

  // Cut and mask the estimator input, gated off with the pass
  assign cut_mask = line_mask & {CPR_W{line_enable}};
  assign low_bit  = cut_mask & ~(cut_mask << 1);

  generate
    for (lane = 0; lane < 2 * P; lane = lane + 1) begin : g_cut
      wire [CPR_W-1:0] masked;
      wire [CPR_W-1:0] cut;

      assign masked = line_sym[lane*W_SYM+W_SYM-1-:CPR_W] & cut_mask;
      assign cut = (masked == MOST_NEGATIVE) ? (masked | low_bit) : masked;

      msl_cpr_gated_reg #(
          .W(CPR_W)
      ) u_cut (
          .clk (clk),
          .mask(cut_mask),
          .d   (cut),
          .q   (cut_s1[lane*CPR_W+:CPR_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    cut_s2 <= cut_s1;
    cut_s3 <= cut_s2;
  end

  // Decide the symbols of the phase before and correlate
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      msl_cpr_decide #(
          .SCALED(0),
          .W_DEC (W_LEVEL)
      ) u_decide (
          .clk   (clk),
          .enable(decide_enable),
          .format(decide_format),
          .sym_re(prev_sym[2*lane*W_SYM+:W_SYM]),
          .sym_im(prev_sym[(2*lane+1)*W_SYM+:W_SYM]),
          .dec_re(levels[2*lane*W_LEVEL+:W_LEVEL]),
          .dec_im(levels[(2*lane+1)*W_LEVEL+:W_LEVEL])
      );

      msl_cpr_product u_product (
          .clk     (clk),
          .enable  (product_enable),
          .t_re    (cut_s3[2*lane*CPR_W+:CPR_W]),
          .t_im    (cut_s3[(2*lane+1)*CPR_W+:CPR_W]),
          .level_re(levels[2*lane*W_LEVEL+:W_LEVEL]),
          .level_im(levels[(2*lane+1)*W_LEVEL+:W_LEVEL]),
          .prod_re (prod_re[lane*W_PROD+:W_PROD]),
          .prod_im (prod_im[lane*W_PROD+:W_PROD])
      );
    end
  endgenerate

  // Sub-block sums
  generate
    for (sub = 0; sub < SUB_BLOCKS; sub = sub + 1) begin : g_sub
      msl_add_tree #(
          .N    (SUB_LEN),
          .W_IN (W_PROD),
          .W_OUT(W_SUB)
      ) u_sum_re (
          .clk  (clk),
          .terms(prod_re[sub*SUB_LEN*W_PROD+:SUB_LEN*W_PROD]),
          .total(sub_re[sub*W_SUB+:W_SUB])
      );

      msl_add_tree #(
          .N    (SUB_LEN),
          .W_IN (W_PROD),
          .W_OUT(W_SUB)
      ) u_sum_im (
          .clk  (clk),
          .terms(prod_im[sub*SUB_LEN*W_PROD+:SUB_LEN*W_PROD]),
          .total(sub_im[sub*W_SUB+:W_SUB])
      );
    end
  endgenerate

  // Carry the phase of the decisions to one cycle ahead of their sums
  always @(posedge clk) begin
    prior_pipe[1] <= prev_phase;
    for (prior_stage = 2; prior_stage <= PRIOR_DELAY; prior_stage = prior_stage + 1) begin
      prior_pipe[prior_stage] <= prior_pipe[prior_stage-1];
    end
  end

  // Window sums over the estimator window, less the members a quarter quadrant away
  msl_cpr_window #(
      .W_SUB    (W_SUB),
      .W_WIN    (W_WIN),
      .PHASE_CUT(1)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .sub_p     (sub_re),
      .sub_q     (sub_im),
      .blk_valid (sum_valid),
      .blk_epoch (sum_epoch),
      .blk_size  (sum_size),
      .next_phase(prior_pipe[PRIOR_DELAY]),
      .win_p     (win_re),
      .win_q     (win_im)
  );

  // Correlation angle, and a flag for an empty window
  generate
    for (sub = 0; sub < SUB_BLOCKS; sub = sub + 1) begin : g_angle
      assign empty[sub] = (win_re[sub*W_WIN+:W_WIN] == {W_WIN{1'b0}}) &&
          (win_im[sub*W_WIN+:W_WIN] == {W_WIN{1'b0}});

      msl_cordic #(
          .W_IN(W_WIN),
          .N_IT(N_IT)
      ) u_cordic (
          .clk  (clk),
          .in_x (win_re[sub*W_WIN+:W_WIN]),
          .in_y (win_im[sub*W_WIN+:W_WIN]),
          .angle(angle[sub*W_ANG+:W_ANG])
      );
    end
  endgenerate

  always @(posedge clk) begin
    empty_pipe[1] <= empty;
    for (empty_stage = 2; empty_stage <= ANGLE_DELAY; empty_stage = empty_stage + 1) begin
      empty_pipe[empty_stage] <= empty_pipe[empty_stage-1];
    end
  end

  // Carry the estimator phase along the pass
  always @(posedge clk) begin
    phase_pipe[1] <= line_phase;
    for (phase_stage = 2; phase_stage <= STAGE_NEXT; phase_stage = phase_stage + 1) begin
      phase_pipe[phase_stage] <= phase_pipe[phase_stage-1];
    end
  end

  assign next_phase = phase_pipe[STAGE_NEXT];

  // Limit the correction to an eighth of a turn from the estimator phase
  generate
    for (sub = 0; sub < SUB_BLOCKS; sub = sub + 1) begin : g_correct
      wire [W_PH-1:0] estimate;
      wire signed [W_PH-1:0] error;
      wire signed [15:0] table_cos;
      wire signed [15:0] table_sin;

      assign estimate = phase_pipe[STAGE_ANGLE][sub*W_PH+:W_PH];
      assign error = angle[sub*W_ANG+2+:W_PH] - estimate;

      always @(posedge clk) begin
        if (!correct_enable || empty_pipe[ANGLE_DELAY][sub])
          correction[sub*W_PH+:W_PH] <= {W_PH{1'b0}};
        else if (error > STEP_MAX) correction[sub*W_PH+:W_PH] <= STEP_MAX;
        else if (error < -STEP_MAX) correction[sub*W_PH+:W_PH] <= -STEP_MAX;
        else correction[sub*W_PH+:W_PH] <= error;
        base_phase[sub*W_PH+:W_PH] <= estimate;
      end

      // Add the correction, then read the phasor
      always @(posedge clk) begin
        sum_phase[sub*W_PH+:W_PH] <= base_phase[sub*W_PH+:W_PH] + correction[sub*W_PH+:W_PH];
      end

      msl_sincos u_sincos (
          .phase (sum_phase[sub*W_PH+6+:10]),
          .cosine(table_cos),
          .sine  (table_sin)
      );

      always @(posedge clk) begin
        rotate_phase[sub*W_PH+:W_PH] <= sum_phase[sub*W_PH+:W_PH];
        cosine[sub*16+:16] <= table_cos;
        sine[sub*16+:16] <= table_sin;
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_phase_s1 <= rotate_phase;
    out_phase_s2 <= out_phase_s1;
  end

  assign pass_phase = out_phase_s2;

  // Input symbol delay line, read for the derotation and the next pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_wr_addr <= {W_LINE_ADDR{1'b0}};
    else line_wr_addr <= line_wr_addr + 1'b1;
  end

  assign line_rd_addr = line_wr_addr - LINE_DELAY[W_LINE_ADDR-1:0];

  msl_ram_1r1w #(
      .WIDTH(W_SYM_BUS),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(line_wr_addr),
      .wr_data(line_sym),
      .rd_en  (1'b1),
      .rd_addr(line_rd_addr),
      .rd_data(next_sym)
  );

  // Derotate the input symbols by the pass phase
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_derotate
      localparam integer SUB = lane / SUB_LEN;

      msl_rotate #(
          .W_IN (W_SYM),
          .W_OUT(W_SYM),
          .CONJ (1)
      ) u_rotate (
          .clk   (clk),
          .in_re (next_sym[2*lane*W_SYM+:W_SYM]),
          .in_im (next_sym[(2*lane+1)*W_SYM+:W_SYM]),
          .cosine(cosine[SUB*16+:16]),
          .sine  (sine[SUB*16+:16]),
          .out_re(pass_sym[2*lane*W_SYM+:W_SYM]),
          .out_im(pass_sym[(2*lane+1)*W_SYM+:W_SYM])
      );
    end
  endgenerate

endmodule
