// Marsala-DSP top-level testbench

module tb_top;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"
  `include "msl_channel.svh"

  import "DPI-C" function int tb_reg(input string name);
  import "DPI-C" function chandle tb_ber_new(input int p);
  import "DPI-C" function void tb_ber_tx(input chandle h, input longint cycle,
                                         input int bits_x[], input int bits_y[],
                                         input int info[]);
  import "DPI-C" function int tb_ber_beat(input chandle h, input longint cycle, input int held,
                                          input int tdata[], input int tuser[]);
  import "DPI-C" function longint tb_ber_rx(input chandle h, input longint cycle,
                                            input int tdata[], input int tuser[]);
  import "DPI-C" function void tb_ber_delay(input chandle h, input int samples);
  import "DPI-C" function void tb_ber_restart(input chandle h);
  import "DPI-C" function void tb_ber_report(input chandle h, output longint bits,
                                             output longint errors, output int latency_min,
                                             output int latency_max, output int latency_count);
  import "DPI-C" function longint tb_ber_value(input chandle h, input string name);
  import "DPI-C" function int tb_ber_skip(input chandle h, input longint tx_sf, input int pols,
                                          input int first, input int last);

  localparam int TDATA_WORDS = W_TDATA / 32;
  localparam int TUSER_WORDS = (W_TUSER + 31) / 32;
  localparam int CFG_WORDS = (W_CFG + 31) / 32;
  localparam int REPORT_LIMIT = 10;
  localparam int PROBE_MAX = 4 * S + 64;

  // Unit boundary fields, numbered as the chained model probes them
  localparam int F_ING_X = 0;
  localparam int F_TIM_X = 3;
  localparam int F_CDC_X = 6;
  localparam int F_EQ_X = 9;
  localparam int F_FRQ_X = 12;
  localparam int F_CPR_X = 15;
  localparam int F_CPR_CTRL = 17;
  localparam int F_CPR_ERR = 18;
  localparam int F_CPR_EVM = 19;
  localparam int F_FRM_X = 20;
  localparam int F_SEQ = 23;
  localparam int F_STG_CFG = 24;
  localparam int F_DMP_DROP = 25;
  localparam int FIELDS = 26;

  // DUT ports
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 apb_rst_n = 1'b0;
  logic [W_ADC_BUS-1:0] adc_xi = '0;
  logic [W_ADC_BUS-1:0] adc_xq = '0;
  logic [W_ADC_BUS-1:0] adc_yi = '0;
  logic [W_ADC_BUS-1:0] adc_yq = '0;
  logic                 adc_valid = 1'b0;
  logic [  W_FCORR-1:0] synth_freq_corr;
  logic                 m_axis_tvalid;
  logic                 m_axis_tready = 1'b1;
  logic [  W_TDATA-1:0] m_axis_tdata;
  logic [  W_TUSER-1:0] m_axis_tuser;
  logic                 m_axis_tlast;
  logic                 psel = 1'b0;
  logic                 penable = 1'b0;
  logic                 pwrite = 1'b0;
  logic [  W_PADDR-1:0] paddr = '0;
  logic [         31:0] pwdata = '0;
  logic [          3:0] pstrb = '0;
  logic [          2:0] pprot = '0;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;

  msl_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_rst_n      (apb_rst_n),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .adc_valid      (adc_valid),
      .synth_freq_corr(synth_freq_corr),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  // 480 MHz clock
  always #1 clk = ~clk;

  // Run settings
  string  test_name;
  int     seed;
  int     sf_offset;
  int     superframes;
  longint max_cycles;
  int     use_probes;

  // Environment
  chandle model;
  chandle channel;
  chandle ber;
  longint cycle = 0;
  bit     compare_on = 1'b0;
  bit     probe_on = 1'b0;
  bit     history_unknown = 1'b0;
  bit     channel_on = 1'b0;
  bit     done = 1'b0;

  // Results
  int     mismatches = 0;
  int     apb_mismatches = 0;
  int     probe_first[FIELDS];
  int     probe_count[FIELDS];
  longint beats = 0;
  longint beats_checked = 0;
  longint first_beat_cycle = -1;
  longint drops_seen = 0;
  longint gaps_seen = 0;
  longint held_violations = 0;
  longint gap_errors = 0;
  int     expect_gap = 0;
  int     last_bidx = -1;
  longint input_stalls = 0;

  // Sink backpressure plan: cycles with TREADY low
  int     stall_left = 0;
  bit     stall_at_last = 1'b0;

  // Expected outputs of the chained model
  int     exp_freq_corr, exp_tvalid, exp_tlast, exp_prdata, exp_pready, exp_pslverr, exp_irq;
  int     exp_tdata[TDATA_WORDS];
  int     exp_tuser[TUSER_WORDS];

  // Previous cycle of the stream, for the hold rule
  logic                 prev_tvalid = 1'b0;
  logic                 prev_tready = 1'b1;
  logic [  W_TDATA-1:0] prev_tdata;
  logic [  W_TUSER-1:0] prev_tuser;
  logic                 prev_tlast;

  // Report and stop, exactly one verdict line
  task automatic finish(input bit passed, input string reason);
    if (done) return;
    done = 1'b1;
    if (passed) $display("TEST PASSED");
    else $display("TEST FAILED: %s", reason);
    $finish;
  endtask

  // Bus conversions
  function automatic void adc_pack(input int values[S], output logic [W_ADC_BUS-1:0] bus);
    for (int k = 0; k < S; k++) bus[k*W_ADC+:W_ADC] = values[k][W_ADC-1:0];
  endfunction

  function automatic void adc_unpack(input logic [W_ADC_BUS-1:0] bus, output int values[S]);
    for (int k = 0; k < S; k++) values[k] = $signed(bus[k*W_ADC+:W_ADC]);
  endfunction

  function automatic void tdata_words_of(input logic [W_TDATA-1:0] bus,
                                         output int values[TDATA_WORDS]);
    for (int k = 0; k < TDATA_WORDS; k++) values[k] = bus[k*32+:32];
  endfunction

  function automatic void tuser_words_of(input logic [W_TUSER-1:0] bus,
                                         output int values[TUSER_WORDS]);
    logic [32*TUSER_WORDS-1:0] wide;
    wide = (32 * TUSER_WORDS)'(bus);
    for (int k = 0; k < TUSER_WORDS; k++) values[k] = wide[k*32+:32];
  endfunction

  // Complex lanes of a bus at most W_SMP_BUS wide, 10-bit or 12-bit parts
  function automatic void lanes_of(input logic [W_SMP_BUS-1:0] bus, input int count,
                                   input int width, ref int values[$]);
    for (int k = 0; k < count; k++) begin
      if (width == W_ERR) values.push_back(int'($signed(bus[k*W_ERR+:W_ERR])));
      else values.push_back(int'($signed(bus[k*W_SYM+:W_SYM])));
    end
  endfunction

  // Control field that carries the tag of a data field
  function automatic int tag_field(input int field);
    case (field)
      0, 1: return 2;
      3, 4: return 5;
      6, 7: return 8;
      9, 10: return 11;
      12, 13: return 14;
      15, 16: return 17;
      20, 21: return 22;
      default: return -1;
    endcase
  endfunction

  // DUT values of one unit boundary field, read from the instance ports
  function automatic void dut_field(input int field, output int values[PROBE_MAX],
                                    output int count);
    int v[$];
    case (field)
      0: lanes_of(W_SMP_BUS'(u_dut.ing_x), 2 * S, W_SMP, v);
      1: lanes_of(W_SMP_BUS'(u_dut.ing_y), 2 * S, W_SMP, v);
      2: v = '{int'(u_dut.ing_valid), int'(u_dut.ing_sat)};
      3: lanes_of(W_SMP_BUS'(u_dut.tim_x), 2 * S, W_SMP, v);
      4: lanes_of(W_SMP_BUS'(u_dut.tim_y), 2 * S, W_SMP, v);
      5:
      v = '{
          int'(u_dut.tim_tag),
          int'(u_dut.synth_freq_corr),
          int'(u_dut.tim_range_err),
          int'(u_dut.tim_status)
      };
      6: lanes_of(W_SMP_BUS'(u_dut.cdc_x), 2 * S, W_SMP, v);
      7: lanes_of(W_SMP_BUS'(u_dut.cdc_y), 2 * S, W_SMP, v);
      8:
      v = '{
          int'(u_dut.cdc_tag),
          int'(u_dut.cdc_ted),
          int'(u_dut.cdc_ted_valid),
          int'(u_dut.cdc_bank_active)
      };
      9: lanes_of(W_SMP_BUS'(u_dut.eq_x), 2 * P, W_SYM, v);
      10: lanes_of(W_SMP_BUS'(u_dut.eq_y), 2 * P, W_SYM, v);
      11: v = '{int'(u_dut.eq_tag), int'(u_dut.eq_tap_rdata)};
      12: lanes_of(W_SMP_BUS'(u_dut.frq_x), 2 * P, W_SYM, v);
      13: lanes_of(W_SMP_BUS'(u_dut.frq_y), 2 * P, W_SYM, v);
      14: begin
        v = '{int'(u_dut.frq_tag), int'(u_dut.frq_est)};
        for (int k = 0; k < G; k++) v.push_back(int'(u_dut.frq_ph[k*W_PH+:W_PH]));
      end
      15: lanes_of(W_SMP_BUS'(u_dut.cpr_x), 2 * P, W_SYM, v);
      16: lanes_of(W_SMP_BUS'(u_dut.cpr_y), 2 * P, W_SYM, v);
      17:
      v = '{int'(u_dut.cpr_tag), int'(u_dut.cpr_phase_x), int'(u_dut.cpr_phase_y)};
      18: begin
        v.push_back(int'(u_dut.cpr_err_valid));
        lanes_of(W_SMP_BUS'(u_dut.cpr_err_x), 2 * G, W_ERR, v);
        lanes_of(W_SMP_BUS'(u_dut.cpr_err_y), 2 * G, W_ERR, v);
      end
      19:
      v = '{
          int'(u_dut.cpr_evm_valid),
          int'(u_dut.cpr_evm_err_x),
          int'(u_dut.cpr_evm_err_y),
          int'(u_dut.cpr_evm_ref_x),
          int'(u_dut.cpr_evm_ref_y)
      };
      20: lanes_of(W_SMP_BUS'(u_dut.frm_x), 2 * P, W_SYM, v);
      21: lanes_of(W_SMP_BUS'(u_dut.frm_y), 2 * P, W_SYM, v);
      22:
      v = '{
          int'(u_dut.frm_tag),
          int'(u_dut.frm_found),
          int'(u_dut.frm_offset),
          int'(u_dut.frm_sf_bidx),
          int'(u_dut.frm_swap),
          int'(u_dut.frm_locked),
          int'(u_dut.frm_lost),
          int'(u_dut.frm_slip_count),
          int'(u_dut.frm_align_step),
          int'(u_dut.frm_align_dir),
          int'(u_dut.frm_pilot_err),
          int'(u_dut.frm_pilot_valid)
      };
      23:
      v = '{
          int'(u_dut.seq_ing_apply),
          int'(u_dut.seq_tim_apply),
          int'(u_dut.seq_tag),
          int'(u_dut.seq_tim_loop_en),
          int'(u_dut.seq_delay_adj),
          int'(u_dut.seq_delay_adj_en),
          int'(u_dut.reg_tim_delay),
          int'(u_dut.reg_tim_phase),
          int'(u_dut.reg_tim_load),
          int'(u_dut.reg_cd_wr_en),
          int'(u_dut.reg_cd_wr_bank),
          int'(u_dut.reg_cd_wr_addr),
          int'(u_dut.reg_cd_wr_data),
          int'(u_dut.seq_eq_mode),
          int'(u_dut.seq_eq_init),
          int'(u_dut.seq_eq_swap),
          int'(u_dut.reg_eq_snap),
          int'(u_dut.reg_eq_tap_addr),
          int'(u_dut.seq_frq_mode),
          int'(u_dut.seq_frm_search),
          int'(u_dut.reg_frm_loss_n),
          int'(u_dut.seq_llr_en)
      };
      24: for (int k = 0; k < CFG_WORDS; k++) v.push_back(int'(u_dut.reg_stg_cfg >> (32 * k)));
      25: v = '{int'(u_dut.dmp_drop)};
      default: ;
    endcase
    count = v.size();
    for (int k = 0; k < count && k < PROBE_MAX; k++) values[k] = v[k];
  endfunction

  function automatic string field_name(input int field);
    string names[FIELDS] = '{
        "ing_x", "ing_y", "ingest control", "tim_x", "tim_y", "timing control",
        "cdc_x", "cdc_y", "cdc control", "eq_x", "eq_y", "equalizer control",
        "frq_x", "frq_y", "freq control", "cpr_x", "cpr_y", "cpr tag and phase",
        "cpr_err", "cpr_evm", "frm_x", "frm_y", "frame control", "sequencer outputs",
        "reg_stg_cfg", "dmp_drop"
    };
    return names[field];
  endfunction

  // Compare one unit boundary with the chain, skipping data of blocks without TAG_VALID
  task automatic probe_compare(input int field);
    int expect_values[PROBE_MAX];
    int seen[PROBE_MAX];
    int count, seen_count;
    bit gated;
    int tag_values[PROBE_MAX];
    count = msl_rx_model_probe(model, field, expect_values);
    dut_field(field, seen, seen_count);
    gated = 1'b0;
    if (tag_field(field) >= 0) begin
      void'(msl_rx_model_probe(model, tag_field(field), tag_values));
      if (field <= 1) gated = tag_values[0] == 0;
      else gated = (tag_values[0] & (1 << TAG_VALID)) == 0;
    end else if (field == F_CDC_X + 2) begin
      if (expect_values[2] == 0) begin
        expect_values[1] = 0;
        seen[1] = 0;
      end
    end else if (field == F_CPR_CTRL) begin
      if ((expect_values[0] & (1 << TAG_VALID)) == 0) count = 1;
    end else if (field == F_CPR_ERR || field == F_CPR_EVM) begin
      if (expect_values[0] == 0) count = 1;
    end
    if (gated) return;
    for (int k = 0; k < count; k++) begin
      if (k >= seen_count || seen[k] != expect_values[k]) begin
        probe_count[field]++;
        if (probe_first[field] < 0) begin
          probe_first[field] = int'(cycle);
          $display("[%0d] unit boundary %s first differs at entry %0d: model %0d, RTL %0d",
                   cycle, field_name(field), k, expect_values[k], k < seen_count ? seen[k] : 0);
        end
        break;
      end
    end
  endtask

  // Cycle process: chained model, comparisons, sink and channel
  always @(posedge clk) begin
    int xi[S], xq[S], yi[S], yq[S];
    int tdata_words[TDATA_WORDS], tuser_words[TUSER_WORDS];
    bit accepted;

    cycle = cycle + 1;
    if (cycle > max_cycles) finish(1'b0, $sformatf("watchdog after %0d cycles", cycle));

    // Chained model, same inputs as the DUT sees at this edge
    adc_unpack(adc_xi, xi);
    adc_unpack(adc_xq, xq);
    adc_unpack(adc_yi, yi);
    adc_unpack(adc_yq, yq);
    if (model != null)
      msl_rx_model_step(
          model, int'(rst_n), int'(apb_rst_n), xi, xq, yi, yq, int'(adc_valid),
          int'(m_axis_tready), int'(psel), int'(penable), int'(pwrite), int'(paddr),
          int'(pwdata), int'(pstrb), int'(pprot), exp_freq_corr, exp_tvalid, exp_tdata,
          exp_tuser, exp_tlast, exp_prdata, exp_pready, exp_pslverr, exp_irq);

    // Unit boundaries carry unspecified history for a while after a core reset, so a core
    // reset stops their comparison until the next APPLY_NOW
    if (!rst_n) history_unknown = 1'b1;

    // Top-level outputs against the model
    tdata_words_of(m_axis_tdata, tdata_words);
    tuser_words_of(m_axis_tuser, tuser_words);
    if (compare_on && model != null) begin
      bit bad;
      bad = int'(m_axis_tvalid) != exp_tvalid;
      if (m_axis_tvalid && exp_tvalid) begin
        if (int'(m_axis_tlast) != exp_tlast) bad = 1'b1;
        foreach (tdata_words[k]) if (tdata_words[k] != exp_tdata[k]) bad = 1'b1;
        foreach (tuser_words[k]) if (tuser_words[k] != exp_tuser[k]) bad = 1'b1;
      end
      if (int'(synth_freq_corr) != exp_freq_corr || int'(irq) != exp_irq) bad = 1'b1;
      if (bad) begin
        mismatches++;
        if (mismatches <= REPORT_LIMIT)
          $display("[%0d] output mismatch: tvalid %0d/%0d tlast %0d/%0d freq_corr %0d/%0d irq %0d/%0d (model/RTL)",
                   cycle, exp_tvalid, m_axis_tvalid, exp_tlast, m_axis_tlast, exp_freq_corr,
                   synth_freq_corr, exp_irq, irq);
      end
      if (int'(pready) != exp_pready ||
          (pready && (int'(pslverr) != exp_pslverr || int'(prdata) != exp_prdata))) begin
        apb_mismatches++;
        if (apb_mismatches <= REPORT_LIMIT)
          $display("[%0d] APB mismatch: pready %0d/%0d pslverr %0d/%0d prdata %h/%h (model/RTL)",
                   cycle, exp_pready, pready, exp_pslverr, pslverr, exp_prdata, prdata);
      end
      if (use_probes && probe_on && !history_unknown)
        for (int f = 0; f < FIELDS; f++) probe_compare(f);
    end

    // Stream rules: a held beat stays unchanged outside the core reset, the gap flag follows a drop
    if (compare_on && u_dut.core_rst_n && prev_tvalid && !prev_tready) begin
      if (!m_axis_tvalid || m_axis_tdata != prev_tdata || m_axis_tuser != prev_tuser ||
          m_axis_tlast != prev_tlast) begin
        held_violations++;
        if (held_violations <= REPORT_LIMIT)
          $display("[%0d] held beat changed while TREADY was low", cycle);
      end
    end
    if (compare_on && u_dut.dmp_drop) begin
      drops_seen++;
      expect_gap = 1;
    end
    // A stream that stopped, at a loss of lock or a reset, may restart at any block index
    if (compare_on && !m_axis_tvalid) last_bidx = -1;

    // Flops start random, so the stream is judged only once the reset has been applied
    accepted = compare_on && m_axis_tvalid && m_axis_tready;
    if (accepted) begin
      int bidx;
      bit gap;
      beats++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      bidx = int'(m_axis_tuser[TUSER_BIDX_LSB+:W_BIDX]);
      gap = m_axis_tuser[TUSER_GAP];
      if (gap) gaps_seen++;
      if (last_bidx >= 0 && bidx != (last_bidx + 1) % BLOCKS_PER_SF && !gap) begin
        gap_errors++;
        $display("[%0d] block index jumps from %0d to %0d without the gap flag", cycle, last_bidx,
                 bidx);
      end
      if (gap && !expect_gap && last_bidx >= 0 && bidx == (last_bidx + 1) % BLOCKS_PER_SF) begin
        gap_errors++;
        $display("[%0d] gap flag set on a beat that follows its predecessor", cycle);
      end
      if (gap) expect_gap = 0;
      last_bidx = bidx;
      beats_checked += tb_ber_beat(ber, cycle, int'(prev_tvalid && !prev_tready), tdata_words,
                                   tuser_words);
    end
    prev_tvalid <= m_axis_tvalid;
    prev_tready <= m_axis_tready;
    prev_tdata  <= m_axis_tdata;
    prev_tuser  <= m_axis_tuser;
    prev_tlast  <= m_axis_tlast;

    // Sink plan for the next cycle
    if (stall_left > 0) begin
      m_axis_tready <= 1'b0;
      stall_left--;
    end else if (stall_at_last && m_axis_tvalid &&
                 int'(m_axis_tuser[TUSER_BIDX_LSB+:W_BIDX]) == BLOCKS_PER_SF - 2) begin
      m_axis_tready <= 1'b0;
      stall_at_last = 1'b0;
    end else begin
      m_axis_tready <= 1'b1;
    end

    // Next ADC block from the channel
    if (channel_on) begin
      int tx_x[2*P], tx_y[2*P], bits_x[P], bits_y[P], info[P];
      int clip_count;
      real delay_samples;
      logic [W_ADC_BUS-1:0] bus;
      msl_channel_next(channel, int'($signed(synth_freq_corr)), xi, xq, yi, yq, tx_x, tx_y,
                       bits_x, bits_y, info, clip_count, delay_samples);
      tb_ber_tx(ber, cycle + 1, bits_x, bits_y, info);
      adc_pack(xi, bus);
      adc_xi <= bus;
      adc_pack(xq, bus);
      adc_xq <= bus;
      adc_pack(yi, bus);
      adc_yi <= bus;
      adc_pack(yq, bus);
      adc_yq <= bus;
      adc_valid <= 1'b1;
    end
  end

  // No input stall: the block stream never pauses while the channel runs
  always @(posedge clk) if (channel_on && cycle > 2 && !adc_valid) input_stalls++;

  `include "tb_top_apb.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_regs.svh"
  `include "tb_top_formats.svh"
  `include "tb_top_reconfig.svh"
  `include "tb_top_slips.svh"
  `include "tb_top_acquire.svh"
  `include "tb_top_loops.svh"
  `include "tb_top_taps.svh"
  `include "tb_top_reset_commit.svh"
  `include "tb_top_live.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "e2e";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sf_offset=%d", sf_offset)) sf_offset = 0;
    if (!$value$plusargs("superframes=%d", superframes)) superframes = 2;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("probes=%d", use_probes)) use_probes = 1;
    for (int f = 0; f < FIELDS; f++) begin
      probe_first[f] = -1;
      probe_count[f] = 0;
    end
    $display("tb_top: test %s, P = %0d, seed %0d, frame offset %0d symbols", test_name, P, seed,
             sf_offset);

    model = msl_rx_model_new(P);
    if (model == null) finish(1'b0, "chained model unavailable (a unit model is missing)");
    channel = msl_channel_new(P, seed);
    ber = tb_ber_new(P);
    if (channel == null || ber == null) finish(1'b0, "channel generator unavailable");
    void'(msl_channel_set_param(channel, "start_symbol", real'(sf_offset)));

    case (test_name)
      "e2e": run_e2e();
      "reset_core", "reset_bus", "backpressure": run_phases(test_name);
      "regs": run_regs();
      "monitor": run_monitor();
      "formats": run_formats();
      "reconfig": run_reconfig();
      "slips": run_slips();
      "acquire": run_acquire();
      "loops": run_loops();
      "taps": run_taps();
      "reset_commit": run_reset_commit();
      "live_start": run_live_start();
      "live_reset_core": run_live_reset_core();
      // A comma-separated list of reset and backpressure phases shares one lock
      default:
        if (is_phase_list(test_name)) run_phases(test_name);
        else finish(1'b0, {"unknown test ", test_name});
    endcase
  end

endmodule
