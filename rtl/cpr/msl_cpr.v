// Multi-format carrier phase recovery

module msl_cpr (
    clk,
    rst_n,
    frq_x,
    frq_y,
    frq_tag,
    frq_ph,
    reg_stg_cfg,
    cpr_x,
    cpr_y,
    cpr_tag,
    cpr_err_x,
    cpr_err_y,
    cpr_err_valid,
    cpr_evm_err_x,
    cpr_evm_err_y,
    cpr_evm_ref_x,
    cpr_evm_ref_y,
    cpr_evm_valid,
    cpr_phase_x,
    cpr_phase_y
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer LOOKAHEAD = 4 / SUB_BLOCKS;
  localparam integer STAGE_SUM = 10;
  localparam integer STAGE_ANGLE = 24 + LOOKAHEAD;
  localparam integer STAGE_PHASE = 25 + LOOKAHEAD;
  localparam integer STAGE_PCPE = 27 + LOOKAHEAD;
  localparam integer L_REF = 26 + LOOKAHEAD;
  localparam integer PASSES = 2;
  localparam integer STAGE_OUT = L_CPR;
  localparam integer STAGE_ERR = L_CPR_ERR;
  localparam integer STAGE_EVM = L_CPR + 8;
  localparam integer DEPTH = STAGE_EVM;
  localparam integer W_SUB_PH = SUB_BLOCKS * W_PH;
  localparam integer W_Z = 2 * CPR_W;
  localparam integer W_POWER = 2 * W_SYM + 3;
  localparam integer W_EVM_SUM = W_POWER + 4;
  localparam integer W_LINE = 2 * W_SYM_BUS + W_PH_BUS;
  localparam integer LINE_DEPTH = 32;
  localparam integer W_LINE_ADDR = 5;
  localparam integer LINE_DELAY = STAGE_PHASE - 1;

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] frq_x;
  input wire [W_SYM_BUS-1:0] frq_y;
  input wire [W_TAG-1:0] frq_tag;
  input wire [W_PH_BUS-1:0] frq_ph;
  input wire [W_CFG-1:0] reg_stg_cfg;
  output wire [W_SYM_BUS-1:0] cpr_x;
  output wire [W_SYM_BUS-1:0] cpr_y;
  output wire [W_TAG-1:0] cpr_tag;
  output wire [W_ERR_BUS-1:0] cpr_err_x;
  output wire [W_ERR_BUS-1:0] cpr_err_y;
  output wire cpr_err_valid;
  output wire [W_EVM-1:0] cpr_evm_err_x;
  output wire [W_EVM-1:0] cpr_evm_err_y;
  output wire [W_EVM-1:0] cpr_evm_ref_x;
  output wire [W_EVM-1:0] cpr_evm_ref_y;
  output wire cpr_evm_valid;
  output wire [W_PH-1:0] cpr_phase_x;
  output wire [W_PH-1:0] cpr_phase_y;

  wire [1:0] cpr_blk_format;
  wire [W_CPR_A-1:0] cpr_blk_size;
  wire cpr_blk_refine;
  wire [CPR_W-1:0] cpr_mask_s1;
  wire [CPR_W-1:0] cpr_mask_s2;
  wire [CPR_W-1:0] cpr_limit_s2;
  wire [1:0] cpr_shift_s2;
  wire [W_Z-1:0] cpr_zmask_s3;
  reg [W_TAG-1:0] cpr_tag_pipe[1:DEPTH];
  reg [1:0] cpr_format_pipe[1:DEPTH];
  reg [W_CPR_A-1:0] cpr_size_pipe[1:DEPTH];
  reg [CPR_W-1:0] cpr_mask_pipe[1:DEPTH];
  reg cpr_refine_pipe[1:DEPTH];
  wire [W_SYM_BUS-1:0] cpr_pcpe_x;
  wire [W_SYM_BUS-1:0] cpr_pcpe_y;
  reg [W_LINE_ADDR-1:0] cpr_line_wr_addr;
  wire [W_LINE_ADDR-1:0] cpr_line_rd_addr;
  wire [W_LINE-1:0] cpr_line_out;
  wire [W_SYM_BUS-1:0] cpr_line_x;
  wire [W_SYM_BUS-1:0] cpr_line_y;
  wire [W_PH_BUS-1:0] cpr_line_ph;
  // Only sub-block 0 of the last pass phase leaves the unit, and the error phasor uses the top 10
  // bits of theta. The last pass leaves its line outputs unread, and the error and EVM lanes each
  // read half of a slicer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*(PASSES+1)*W_SYM_BUS-1:0] cpr_line_chain;
  wire [2*(PASSES+1)*W_SUB_PH-1:0] cpr_phase_chain;
  wire [2*(PASSES+1)*W_SYM_BUS-1:0] cpr_pass_chain;
  wire [2*PASSES*W_SUB_PH-1:0] cpr_pass_phase;
  wire [G*W_ERR*2-1:0] cpr_evm_unused_x;
  wire [G*W_ERR*2-1:0] cpr_evm_unused_y;
  wire [2*G*W_POWER-1:0] cpr_err_unused_x;
  wire [2*G*W_POWER-1:0] cpr_err_unused_y;
  wire [SUB_BLOCKS*W_PH-1:0] cpr_sub_phase_x;
  wire [SUB_BLOCKS*W_PH-1:0] cpr_sub_phase_y;
  wire [SUB_BLOCKS*16-1:0] cpr_cos_x;
  wire [SUB_BLOCKS*16-1:0] cpr_sin_x;
  wire [SUB_BLOCKS*16-1:0] cpr_cos_y;
  wire [SUB_BLOCKS*16-1:0] cpr_sin_y;
  reg [W_SUB_PH-1:0] cpr_phase_x_s1;
  reg [W_SUB_PH-1:0] cpr_phase_y_s1;
  reg [W_SUB_PH-1:0] cpr_phase_x_s2;
  reg [W_SUB_PH-1:0] cpr_phase_y_s2;
  wire [2*PASSES*W_SUB_PH-1:0] cpr_prior_phase;
  reg [W_PH_BUS-1:0] cpr_ph_s1;
  reg [W_PH_BUS-1:0] cpr_ph_s2;
  reg [W_PH_BUS-1:0] cpr_theta_x_s3;
  reg [W_PH_BUS-1:0] cpr_theta_y_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [G*32-1:0] cpr_err_phasor_x_s4;
  reg [G*32-1:0] cpr_err_phasor_y_s4;
  wire [G*W_POWER-1:0] cpr_err_power_x;
  wire [G*W_POWER-1:0] cpr_err_power_y;
  wire [G*W_POWER-1:0] cpr_ref_power_x;
  wire [G*W_POWER-1:0] cpr_ref_power_y;
  wire [W_EVM_SUM-1:0] cpr_evm_err_x_sum;
  wire [W_EVM_SUM-1:0] cpr_evm_err_y_sum;
  wire [W_EVM_SUM-1:0] cpr_evm_ref_x_sum;
  wire [W_EVM_SUM-1:0] cpr_evm_ref_y_sum;
  integer stage;

  // Format control and masks
  msl_cpr_ctrl u_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tag     (frq_tag),
      .reg_stg_cfg(reg_stg_cfg),
      .blk_format (cpr_blk_format),
      .blk_size   (cpr_blk_size),
      .blk_refine (cpr_blk_refine),
      .mask_s1    (cpr_mask_s1),
      .mask_s2    (cpr_mask_s2),
      .limit_s2   (cpr_limit_s2),
      .shift_s2   (cpr_shift_s2),
      .zmask_s3   (cpr_zmask_s3)
  );

  // Tag and setting of each block along the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= DEPTH; stage = stage + 1) begin
        cpr_tag_pipe[stage] <= {W_TAG{1'b0}};
        cpr_format_pipe[stage] <= FMT_QPSK;
        cpr_size_pipe[stage] <= {W_CPR_A{1'b0}};
        cpr_mask_pipe[stage] <= {CPR_W{1'b0}};
        cpr_refine_pipe[stage] <= 1'b0;
      end
    end else begin
      cpr_tag_pipe[1] <= frq_tag;
      cpr_format_pipe[1] <= cpr_blk_format;
      cpr_size_pipe[1] <= cpr_blk_size;
      cpr_mask_pipe[1] <= cpr_mask_s1;
      cpr_refine_pipe[1] <= cpr_blk_refine;
      for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
        cpr_tag_pipe[stage] <= cpr_tag_pipe[stage-1];
        cpr_format_pipe[stage] <= cpr_format_pipe[stage-1];
        cpr_size_pipe[stage] <= cpr_size_pipe[stage-1];
        cpr_mask_pipe[stage] <= cpr_mask_pipe[stage-1];
        cpr_refine_pipe[stage] <= cpr_refine_pipe[stage-1];
      end
    end
  end

  // Symbol delay line, sized for the widest window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpr_line_wr_addr <= {W_LINE_ADDR{1'b0}};
    else cpr_line_wr_addr <= cpr_line_wr_addr + 1'b1;
  end

  assign cpr_line_rd_addr = cpr_line_wr_addr - LINE_DELAY[W_LINE_ADDR-1:0];

  msl_ram_1r1w #(
      .WIDTH(W_LINE),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(cpr_line_wr_addr),
      .wr_data({frq_ph, frq_y, frq_x}),
      .rd_en  (1'b1),
      .rd_addr(cpr_line_rd_addr),
      .rd_data(cpr_line_out)
  );

  assign cpr_line_x  = cpr_line_out[0+:W_SYM_BUS];
  assign cpr_line_y  = cpr_line_out[W_SYM_BUS+:W_SYM_BUS];
  assign cpr_line_ph = cpr_line_out[2*W_SYM_BUS+:W_PH_BUS];

  // Phase estimate per polarization
  msl_cpr_est u_est_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .sym         (frq_x),
      .mask_s1     (cpr_mask_s1),
      .mask_s2     (cpr_mask_s2),
      .limit_s2    (cpr_limit_s2),
      .shift_s2    (cpr_shift_s2),
      .zmask_s3    (cpr_zmask_s3),
      .sum_valid   (cpr_tag_pipe[STAGE_SUM][TAG_VALID]),
      .sum_epoch   (cpr_tag_pipe[STAGE_SUM][TAG_EPOCH]),
      .sum_size    (cpr_size_pipe[STAGE_SUM]),
      .unwrap_valid(cpr_tag_pipe[STAGE_ANGLE][TAG_VALID]),
      .phase       (cpr_sub_phase_x),
      .cosine      (cpr_cos_x),
      .sine        (cpr_sin_x)
  );

  msl_cpr_est u_est_y (
      .clk         (clk),
      .rst_n       (rst_n),
      .sym         (frq_y),
      .mask_s1     (cpr_mask_s1),
      .mask_s2     (cpr_mask_s2),
      .limit_s2    (cpr_limit_s2),
      .shift_s2    (cpr_shift_s2),
      .zmask_s3    (cpr_zmask_s3),
      .sum_valid   (cpr_tag_pipe[STAGE_SUM][TAG_VALID]),
      .sum_epoch   (cpr_tag_pipe[STAGE_SUM][TAG_EPOCH]),
      .sum_size    (cpr_size_pipe[STAGE_SUM]),
      .unwrap_valid(cpr_tag_pipe[STAGE_ANGLE][TAG_VALID]),
      .phase       (cpr_sub_phase_y),
      .cosine      (cpr_cos_y),
      .sine        (cpr_sin_y)
  );

  genvar lane;

  // Derotate every symbol by its sub-block phase
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_derotate
      localparam integer SUB = lane / SUB_LEN;

      msl_rotate #(
          .W_IN (W_SYM),
          .W_OUT(W_SYM),
          .CONJ (1)
      ) u_rotate_x (
          .clk   (clk),
          .in_re (cpr_line_x[2*lane*W_SYM+:W_SYM]),
          .in_im (cpr_line_x[(2*lane+1)*W_SYM+:W_SYM]),
          .cosine(cpr_cos_x[SUB*16+:16]),
          .sine  (cpr_sin_x[SUB*16+:16]),
          .out_re(cpr_pcpe_x[2*lane*W_SYM+:W_SYM]),
          .out_im(cpr_pcpe_x[(2*lane+1)*W_SYM+:W_SYM])
      );

      msl_rotate #(
          .W_IN (W_SYM),
          .W_OUT(W_SYM),
          .CONJ (1)
      ) u_rotate_y (
          .clk   (clk),
          .in_re (cpr_line_y[2*lane*W_SYM+:W_SYM]),
          .in_im (cpr_line_y[(2*lane+1)*W_SYM+:W_SYM]),
          .cosine(cpr_cos_y[SUB*16+:16]),
          .sine  (cpr_sin_y[SUB*16+:16]),
          .out_re(cpr_pcpe_y[2*lane*W_SYM+:W_SYM]),
          .out_im(cpr_pcpe_y[(2*lane+1)*W_SYM+:W_SYM])
      );
    end
  endgenerate

  // Refinement passes, each fed by the estimator stage or the pass before
  assign cpr_line_chain[0+:W_SYM_BUS] = cpr_line_x;
  assign cpr_line_chain[(PASSES+1)*W_SYM_BUS+:W_SYM_BUS] = cpr_line_y;
  assign cpr_phase_chain[0+:W_SUB_PH] = cpr_sub_phase_x;
  assign cpr_phase_chain[(PASSES+1)*W_SUB_PH+:W_SUB_PH] = cpr_sub_phase_y;
  assign cpr_pass_chain[0+:W_SYM_BUS] = cpr_pcpe_x;
  assign cpr_pass_chain[(PASSES+1)*W_SYM_BUS+:W_SYM_BUS] = cpr_pcpe_y;
  assign cpr_prior_phase[0+:W_SUB_PH] = cpr_phase_x_s2;
  assign cpr_prior_phase[PASSES*W_SUB_PH+:W_SUB_PH] = cpr_phase_y_s2;
  assign cpr_prior_phase[W_SUB_PH+:W_SUB_PH] = cpr_pass_phase[0+:W_SUB_PH];
  assign cpr_prior_phase[(PASSES+1)*W_SUB_PH+:W_SUB_PH] = cpr_pass_phase[PASSES*W_SUB_PH+:W_SUB_PH];

  genvar pol;
  genvar pass;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      for (pass = 0; pass < PASSES; pass = pass + 1) begin : g_pass
        localparam integer FIRST = STAGE_PCPE + pass * L_REF;
        localparam integer LINK = pol * (PASSES + 1) + pass;

        msl_cpr_refine u_refine (
            .clk           (clk),
            .rst_n         (rst_n),
            .line_sym      (cpr_line_chain[LINK*W_SYM_BUS+:W_SYM_BUS]),
            .line_phase    (cpr_phase_chain[LINK*W_SUB_PH+:W_SUB_PH]),
            .line_mask     (cpr_mask_pipe[FIRST-2]),
            .line_enable   (cpr_refine_pipe[FIRST-2]),
            .prev_sym      (cpr_pass_chain[LINK*W_SYM_BUS+:W_SYM_BUS]),
            .prev_phase    (cpr_prior_phase[(pol*PASSES+pass)*W_SUB_PH+:W_SUB_PH]),
            .decide_format (cpr_format_pipe[FIRST]),
            .decide_enable (cpr_refine_pipe[FIRST]),
            .product_enable(cpr_refine_pipe[FIRST+1]),
            .sum_valid     (cpr_tag_pipe[FIRST+7][TAG_VALID]),
            .sum_epoch     (cpr_tag_pipe[FIRST+7][TAG_EPOCH]),
            .sum_size      (cpr_size_pipe[FIRST+7]),
            .correct_enable(cpr_refine_pipe[FIRST+21+LOOKAHEAD]),
            .next_sym      (cpr_line_chain[(LINK+1)*W_SYM_BUS+:W_SYM_BUS]),
            .next_phase    (cpr_phase_chain[(LINK+1)*W_SUB_PH+:W_SUB_PH]),
            .pass_sym      (cpr_pass_chain[(LINK+1)*W_SYM_BUS+:W_SYM_BUS]),
            .pass_phase    (cpr_pass_phase[(pol*PASSES+pass)*W_SUB_PH+:W_SUB_PH])
        );
      end
    end
  endgenerate

  assign cpr_x   = cpr_pass_chain[PASSES*W_SYM_BUS+:W_SYM_BUS];
  assign cpr_y   = cpr_pass_chain[(2*PASSES+1)*W_SYM_BUS+:W_SYM_BUS];
  assign cpr_tag = cpr_tag_pipe[STAGE_OUT];

  // Estimator phase of the derotated symbols, for the first pass and the error path
  always @(posedge clk) begin
    cpr_phase_x_s1 <= cpr_sub_phase_x;
    cpr_phase_y_s1 <= cpr_sub_phase_y;
    cpr_phase_x_s2 <= cpr_phase_x_s1;
    cpr_phase_y_s2 <= cpr_phase_y_s1;
    cpr_ph_s1 <= cpr_line_ph;
    cpr_ph_s2 <= cpr_ph_s1;
  end

  assign cpr_phase_x = cpr_pass_phase[(PASSES-1)*W_SUB_PH+:W_PH];
  assign cpr_phase_y = cpr_pass_phase[(2*PASSES-1)*W_SUB_PH+:W_PH];

  // Total phase of each error lane and its phasor
  generate
    for (lane = 0; lane < G; lane = lane + 1) begin : g_theta
      wire signed [15:0] cos_x;
      wire signed [15:0] sin_x;
      wire signed [15:0] cos_y;
      wire signed [15:0] sin_y;

      always @(posedge clk) begin
        cpr_theta_x_s3[lane*W_PH+:W_PH] <= cpr_ph_s2[lane*W_PH+:W_PH] + cpr_phase_x_s2[W_PH-1:0];
        cpr_theta_y_s3[lane*W_PH+:W_PH] <= cpr_ph_s2[lane*W_PH+:W_PH] + cpr_phase_y_s2[W_PH-1:0];
      end

      msl_sincos u_sincos_x (
          .phase (cpr_theta_x_s3[lane*W_PH+6+:10]),
          .cosine(cos_x),
          .sine  (sin_x)
      );

      msl_sincos u_sincos_y (
          .phase (cpr_theta_y_s3[lane*W_PH+6+:10]),
          .cosine(cos_y),
          .sine  (sin_y)
      );

      always @(posedge clk) begin
        cpr_err_phasor_x_s4[lane*32+:32] <= {sin_x, cos_x};
        cpr_err_phasor_y_s4[lane*32+:32] <= {sin_y, cos_y};
      end
    end
  endgenerate

  // Decisions and error of the estimator stage
  generate
    for (lane = 0; lane < G; lane = lane + 1) begin : g_slice
      msl_cpr_slicer u_slicer_x (
          .clk      (clk),
          .sym_re   (cpr_pcpe_x[2*lane*W_SYM+:W_SYM]),
          .sym_im   (cpr_pcpe_x[(2*lane+1)*W_SYM+:W_SYM]),
          .format   (cpr_format_pipe[STAGE_PCPE]),
          .cosine   (cpr_err_phasor_x_s4[lane*32+:16]),
          .sine     (cpr_err_phasor_x_s4[lane*32+16+:16]),
          .err_re   (cpr_err_x[2*lane*W_ERR+:W_ERR]),
          .err_im   (cpr_err_x[(2*lane+1)*W_ERR+:W_ERR]),
          .err_power(cpr_err_unused_x[2*lane*W_POWER+:W_POWER]),
          .ref_power(cpr_err_unused_x[(2*lane+1)*W_POWER+:W_POWER])
      );

      msl_cpr_slicer u_slicer_y (
          .clk      (clk),
          .sym_re   (cpr_pcpe_y[2*lane*W_SYM+:W_SYM]),
          .sym_im   (cpr_pcpe_y[(2*lane+1)*W_SYM+:W_SYM]),
          .format   (cpr_format_pipe[STAGE_PCPE]),
          .cosine   (cpr_err_phasor_y_s4[lane*32+:16]),
          .sine     (cpr_err_phasor_y_s4[lane*32+16+:16]),
          .err_re   (cpr_err_y[2*lane*W_ERR+:W_ERR]),
          .err_im   (cpr_err_y[(2*lane+1)*W_ERR+:W_ERR]),
          .err_power(cpr_err_unused_y[2*lane*W_POWER+:W_POWER]),
          .ref_power(cpr_err_unused_y[(2*lane+1)*W_POWER+:W_POWER])
      );
    end
  endgenerate

  // Decisions and EVM terms of the output
  generate
    for (lane = 0; lane < G; lane = lane + 1) begin : g_evm
      msl_cpr_slicer u_slicer_x (
          .clk      (clk),
          .sym_re   (cpr_x[2*lane*W_SYM+:W_SYM]),
          .sym_im   (cpr_x[(2*lane+1)*W_SYM+:W_SYM]),
          .format   (cpr_format_pipe[STAGE_OUT]),
          .cosine   (16'sd0),
          .sine     (16'sd0),
          .err_re   (cpr_evm_unused_x[2*lane*W_ERR+:W_ERR]),
          .err_im   (cpr_evm_unused_x[(2*lane+1)*W_ERR+:W_ERR]),
          .err_power(cpr_err_power_x[lane*W_POWER+:W_POWER]),
          .ref_power(cpr_ref_power_x[lane*W_POWER+:W_POWER])
      );

      msl_cpr_slicer u_slicer_y (
          .clk      (clk),
          .sym_re   (cpr_y[2*lane*W_SYM+:W_SYM]),
          .sym_im   (cpr_y[(2*lane+1)*W_SYM+:W_SYM]),
          .format   (cpr_format_pipe[STAGE_OUT]),
          .cosine   (16'sd0),
          .sine     (16'sd0),
          .err_re   (cpr_evm_unused_y[2*lane*W_ERR+:W_ERR]),
          .err_im   (cpr_evm_unused_y[(2*lane+1)*W_ERR+:W_ERR]),
          .err_power(cpr_err_power_y[lane*W_POWER+:W_POWER]),
          .ref_power(cpr_ref_power_y[lane*W_POWER+:W_POWER])
      );
    end
  endgenerate

  assign cpr_err_valid = cpr_tag_pipe[STAGE_ERR][TAG_VALID];

  // EVM sums over the gradient group
  msl_add_tree #(
      .N    (G),
      .W_IN (W_POWER),
      .W_OUT(W_EVM_SUM)
  ) u_evm_err_x (
      .clk  (clk),
      .terms(cpr_err_power_x),
      .total(cpr_evm_err_x_sum)
  );

  msl_add_tree #(
      .N    (G),
      .W_IN (W_POWER),
      .W_OUT(W_EVM_SUM)
  ) u_evm_err_y (
      .clk  (clk),
      .terms(cpr_err_power_y),
      .total(cpr_evm_err_y_sum)
  );

  msl_add_tree #(
      .N    (G),
      .W_IN (W_POWER),
      .W_OUT(W_EVM_SUM)
  ) u_evm_ref_x (
      .clk  (clk),
      .terms(cpr_ref_power_x),
      .total(cpr_evm_ref_x_sum)
  );

  msl_add_tree #(
      .N    (G),
      .W_IN (W_POWER),
      .W_OUT(W_EVM_SUM)
  ) u_evm_ref_y (
      .clk  (clk),
      .terms(cpr_ref_power_y),
      .total(cpr_evm_ref_y_sum)
  );

  assign cpr_evm_err_x = {{(W_EVM - W_EVM_SUM) {1'b0}}, cpr_evm_err_x_sum};
  assign cpr_evm_err_y = {{(W_EVM - W_EVM_SUM) {1'b0}}, cpr_evm_err_y_sum};
  assign cpr_evm_ref_x = {{(W_EVM - W_EVM_SUM) {1'b0}}, cpr_evm_ref_x_sum};
  assign cpr_evm_ref_y = {{(W_EVM - W_EVM_SUM) {1'b0}}, cpr_evm_ref_y_sum};
  assign cpr_evm_valid = cpr_tag_pipe[STAGE_EVM][TAG_VALID];

endmodule
