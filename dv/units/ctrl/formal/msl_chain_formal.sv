// Formal harness for the commit chain

module msl_chain_formal (
    input logic clk,
    input logic rst_n,
    input logic apb_rst_n,
    input logic [511:0] adc_xi,
    input logic [511:0] adc_xq,
    input logic [511:0] adc_yi,
    input logic [511:0] adc_yq,
    input logic adc_valid,
    input logic m_axis_tready,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;
  localparam integer W_FIELDS = 128;
  localparam integer AT_CDC = 1;
  localparam integer AT_EQ = AT_CDC + L_CDC;
  localparam integer AT_FRQ = AT_EQ + L_EQ;
  localparam integer AT_CPR = AT_FRQ + L_FRQ;
  localparam integer AT_FRM = AT_CPR + L_CPR;
  localparam integer AT_DMP = AT_FRM + L_FRM;
  localparam integer BANK_DELAY = 3 * LOG2_NFFT - 1;
  localparam integer FRQ_DEPTH = 15;
  localparam integer CPR_DEPTH = L_CPR + 8;
  localparam integer DMP_STAGES = 9;
  localparam integer W_COMMIT = $clog2(BLOCKS_PER_SF) + 1;
  localparam integer W_TRAVEL = $clog2(L_PIPE + 1);
  localparam integer ING_APPLY = L_TIM + L_ING + 2;
  localparam integer TIM_APPLY = L_TIM + 2;

  msl_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_rst_n      (apb_rst_n),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .adc_valid      (adc_valid),
      .synth_freq_corr(),
      .m_axis_tvalid  (),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (),
      .m_axis_tuser   (),
      .m_axis_tlast   (),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (),
      .pready         (),
      .pslverr        (),
      .irq            ()
  );

  // Hold reset for the synchronizer at the start, then leave it free
  logic [2:0] start = '0;
  always @(posedge clk) if (start != 3'd7) start <= start + 1'b1;
  always @(*) if (start < 3'd5) assume (!rst_n);

  // Check from the first core reset on, outside reset
  wire core_rst_n = u_top.core_rst_n;
  logic seen_reset = 1'b0;
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) seen_reset <= 1'b1;
    else seen_reset <= seen_reset;
  end
  wire check = seen_reset && core_rst_n;

  // Sequencer state that the invariants name
  wire [W_TAG-1:0] seq_tag = u_top.seq_tag;
  wire [W_FIELDS-1:0] staging = u_top.reg_stg_cfg[W_FIELDS-1:0];
  wire staged = u_top.u_ctrl.u_seq.staged_q;
  wire travel = u_top.u_ctrl.u_seq.travel_q;
  wire pending = u_top.u_ctrl.u_seq.pend_q;
  wire [W_COMMIT-1:0] commit_count = u_top.u_ctrl.u_seq.cmt_cnt_q;
  wire [W_TRAVEL-1:0] travel_count = u_top.u_ctrl.u_seq.travel_cnt_q;

  // Delay the timer tag as every block travels
  logic [W_TAG-1:0] line[0:L_PIPE];
  integer shift;
  always @(*) line[0] = seq_tag;
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (shift = 1; shift <= L_PIPE; shift = shift + 1) line[shift] <= '0;
    end else begin
      for (shift = 1; shift <= L_PIPE; shift = shift + 1) line[shift] <= line[shift-1];
    end
  end

  // Record the staged fields of each epoch as its commit block leaves the timer
  // Epoch 0 is the reset set of the staging registers, which every unit holds until its first
  // apply or commit.
  logic [W_FIELDS-1:0] epoch_cfg[0:1];
  logic [1:0] known;
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      known <= 2'b01;
      epoch_cfg[0] <= staging;
      epoch_cfg[1] <= '0;
    end else if (seq_tag[TAG_COMMIT]) begin
      known[seq_tag[TAG_EPOCH]] <= 1'b1;
      epoch_cfg[seq_tag[TAG_EPOCH]] <= staging;
    end
  end

  function automatic logic [W_FIELDS-1:0] setting_of(input logic [W_TAG-1:0] tag);
    setting_of = epoch_cfg[tag[TAG_EPOCH]];
  endfunction

  function automatic logic known_of(input logic [W_TAG-1:0] tag);
    known_of = known[tag[TAG_EPOCH]];
  endfunction

  // Epoch of the ingest and interpolator settings
  wire ing_new = staged && !u_top.seq_ing_apply && commit_count < ING_APPLY;
  wire tim_new = staged && !u_top.seq_tim_apply && commit_count < TIM_APPLY;
  wire [W_FIELDS-1:0] ing_cfg = ing_new ? staging : setting_of(seq_tag);
  wire [W_FIELDS-1:0] tim_cfg = tim_new ? staging : setting_of(seq_tag);
  wire ing_known = ing_new || known_of(seq_tag);
  wire tim_known = tim_new || known_of(seq_tag);

  // Settings of the other units, each from the epoch of the block it took last
  wire [W_FIELDS-1:0] cdc_cfg = setting_of(line[AT_CDC]);
  wire [W_FIELDS-1:0] eq_cfg = setting_of(line[AT_EQ+1]);
  wire [W_FIELDS-1:0] frq_cfg = setting_of(line[AT_FRQ+1]);
  wire [W_FIELDS-1:0] cpr_cfg = setting_of(line[AT_CPR+1]);
  wire [W_FIELDS-1:0] dmp_cfg = setting_of(line[AT_DMP+1]);

  always @(posedge clk) begin
    if (check) begin
      // Ingest and interpolator switch with their apply pulses
      if (ing_known) assert (u_top.u_ingest.ing_skew == ing_cfg[CFG_ING_SKEW_LSB+:4*W_SKEW]);
      if (ing_known) assert (u_top.u_ingest.ing_dc_shift == ing_cfg[CFG_ING_DC_SHIFT_LSB+:W_SHIFT]);
      if (ing_known) assert (u_top.u_ingest.ing_gs_shift == ing_cfg[CFG_ING_GS_SHIFT_LSB+:W_SHIFT]);
      if (tim_known) assert (u_top.u_timing.tim_kp == tim_cfg[CFG_TIM_KP_LSB+:W_GAIN]);
      if (tim_known) assert (u_top.u_timing.tim_ki == tim_cfg[CFG_TIM_KI_LSB+:W_GAIN]);

      // Dispersion bank one block ahead of the commit block
      if (known_of(line[AT_CDC])) assert (u_top.u_cdc.bank_sel_s1 == cdc_cfg[CFG_CD_BANK_LSB]);

      // Equalizer, frequency, phase and demapper settings with the commit block
      if (known_of(line[AT_EQ+1])) begin
        assert (u_top.u_equalizer.eq_fmt == eq_cfg[CFG_FMT_LSB+:2]);
        assert (u_top.u_equalizer.eq_mu_cma == eq_cfg[CFG_EQ_MU_CMA_LSB+:4]);
        assert (u_top.u_equalizer.eq_mu_rde == eq_cfg[CFG_EQ_MU_RDE_LSB+:4]);
        assert (u_top.u_equalizer.eq_mu_dd == eq_cfg[CFG_EQ_MU_DD_LSB+:4]);
      end
      if (known_of(line[AT_FRQ+1])) begin
        assert (u_top.u_freq.frq_kc == frq_cfg[CFG_FRQ_KC_LSB+:W_GAIN]);
        assert (u_top.u_freq.frq_kp == frq_cfg[CFG_FRQ_KP_LSB+:W_GAIN]);
        assert (u_top.u_freq.frq_ki == frq_cfg[CFG_FRQ_KI_LSB+:W_GAIN]);
        assert (u_top.u_freq.frq_format == frq_cfg[CFG_FMT_LSB+:2]);
      end
      if (known_of(line[AT_CPR+1])) begin
        assert (u_top.u_cpr.u_ctrl.active_format == cpr_cfg[CFG_FMT_LSB+:2]);
        assert (u_top.u_cpr.u_ctrl.active_size == cpr_cfg[CFG_CPR_A_LSB+:W_CPR_A]);
      end
      if (known_of(line[AT_DMP+1])) assert (u_top.u_demap.fmt_c[1] == dmp_cfg[CFG_FMT_LSB+:2]);

      // Tags reach every unit at the latencies of the specification
      assert (u_top.tim_tag == line[AT_CDC]);
      assert (u_top.cdc_tag == line[AT_EQ]);
      assert (u_top.eq_tag == line[AT_FRQ]);
      assert (u_top.frq_tag == line[AT_CPR]);
      assert (u_top.cpr_tag == line[AT_FRM]);
      assert (u_top.frm_tag == line[AT_DMP]);

      // One commit at a time, its tags tied to the commit counters
      assert ({1'b0, pending} + {1'b0, staged} + {1'b0, travel} <= 2'd1);
      assert (seq_tag[TAG_COMMIT] == (staged && commit_count == 0));
      assert (seq_tag[TAG_PRE] == (staged && commit_count == 1));
      if (u_top.seq_ing_apply) assert (staged && (commit_count == ING_APPLY || commit_count == 1));
      if (u_top.seq_tim_apply) assert (staged && (commit_count == TIM_APPLY || commit_count == 1));
      if (staged && commit_count == ING_APPLY) assert (u_top.seq_ing_apply);
      if (staged && commit_count == TIM_APPLY) assert (u_top.seq_tim_apply);
      if (travel) assert (travel_count < L_PIPE);
      if (staged) assert (commit_count < BLOCKS_PER_SF / 2);
      if (travel) assert (known_of(seq_tag));
      if (!staged && known_of(seq_tag)) assert (staging == setting_of(seq_tag));
    end
  end

  // Tie every tag register to the line, so that induction closes at a small depth
  genvar stage;
  for (stage = 1; stage <= L_PIPE; stage = stage + 1) begin : g_line
    always @(posedge clk) begin
      if (check) begin
        assert (line[stage][TAG_EPOCH] == (line[stage-1][TAG_EPOCH] ^ line[stage-1][TAG_COMMIT]));
        assert (line[stage][TAG_PRE] == line[stage-1][TAG_COMMIT]);
        assert (line[stage][TAG_COMMIT] == (travel && travel_count == L_PIPE - stage));
      end
    end
  end

  for (stage = 0; stage < L_CDC; stage = stage + 1) begin : g_cdc
    always @(posedge clk) if (check) assert (u_top.u_cdc.tag_line[stage*W_TAG+:W_TAG] == line[AT_CDC+1+stage]);
  end

  // Bank select on its way to the multipliers
  for (stage = 0; stage < BANK_DELAY; stage = stage + 1) begin : g_bank
    wire [W_FIELDS-1:0] bank_cfg = setting_of(line[AT_CDC+1+stage]);
    always @(posedge clk) begin
      if (check && known_of(line[AT_CDC+1+stage])) assert (u_top.u_cdc.sel_line[stage] == bank_cfg[CFG_CD_BANK_LSB]);
    end
  end

  for (stage = 0; stage < L_EQ; stage = stage + 1) begin : g_eq
    always @(posedge clk) if (check) assert (u_top.u_equalizer.eq_tag_pipe[stage] == line[AT_EQ+1+stage]);
  end

  for (stage = 1; stage <= FRQ_DEPTH; stage = stage + 1) begin : g_frq
    always @(posedge clk) if (check) assert (u_top.u_freq.frq_tag_pipe[stage] == line[AT_FRQ+stage]);
  end

  for (stage = 1; stage <= CPR_DEPTH; stage = stage + 1) begin : g_cpr
    wire [W_FIELDS-1:0] block_cfg = setting_of(line[AT_CPR+stage]);
    always @(posedge clk) begin
      if (check) begin
        assert (u_top.u_cpr.cpr_tag_pipe[stage] == line[AT_CPR+stage]);
        if (known_of(line[AT_CPR+stage])) begin
          assert (u_top.u_cpr.cpr_format_pipe[stage] == block_cfg[CFG_FMT_LSB+:2]);
          assert (u_top.u_cpr.cpr_size_pipe[stage] == block_cfg[CFG_CPR_A_LSB+:W_CPR_A]);
          assert (u_top.u_cpr.cpr_refine_pipe[stage] == block_cfg[CFG_FMT_LSB+1]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (check) begin
      assert (u_top.u_frame.tag_s1 == line[AT_FRM+1]);
      assert (u_top.u_frame.tag_s2 == line[AT_FRM+2]);
      assert (u_top.u_frame.tag_s3 == line[AT_FRM+3]);
      assert (u_top.u_frame.tag_s4 == line[AT_FRM+4]);
    end
  end

  for (stage = 1; stage <= DMP_STAGES; stage = stage + 1) begin : g_dmp
    always @(posedge clk) if (check) assert (u_top.u_demap.tag_s[stage] == line[AT_DMP+stage]);
  end

endmodule
