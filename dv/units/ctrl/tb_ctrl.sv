// Control unit testbench

`timescale 1ns / 1ps

module tb_ctrl;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  import "DPI-C" function int msl_hdr_entries();
  import "DPI-C" function string msl_hdr_name(input int i);
  import "DPI-C" function int msl_hdr_offset(input int i);
  import "DPI-C" function int msl_hdr_kind(input int i);
  import "DPI-C" function int msl_hdr_reset(input int i);
  import "DPI-C" function int msl_hdr_mask(input int i);
  import "DPI-C" function int msl_hdr_addr(input string name);
  import "DPI-C" function int msl_hdr_const(input string name);

  localparam integer B = BLOCKS_PER_SF;
  localparam integer DP_BIDX = B / 2;
  localparam integer K_FRM = L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM;
  localparam integer L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;
  localparam integer ALIGN_MIN = L_TIM + 2;
  localparam integer CDC_DELAY = 4;
  localparam integer WATCHDOG = 400000;

  localparam integer KIND_RW = 0;
  localparam integer KIND_RO = 1;
  localparam integer KIND_WO = 2;
  localparam integer KIND_W1C = 3;
  localparam integer LIVE = -1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CD = 4'd1;
  localparam [3:0] ST_TIM = 4'd2;
  localparam [3:0] ST_CMA = 4'd3;
  localparam [3:0] ST_RDE = 4'd4;
  localparam [3:0] ST_FRQ = 4'd5;
  localparam [3:0] ST_FRAME = 4'd6;
  localparam [3:0] ST_ALIGN = 4'd7;
  localparam [3:0] ST_TRACK = 4'd8;
  localparam [3:0] ST_LOCKED = 4'd9;

  // Clock and resets
  bit clk = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  logic rst_n = 1'b0;
  logic apb_rst_n = 1'b0;
  wire core_rst_n;
  wire core_iso;
  wire bus_rst_n;
  wire bus_iso;

  msl_reset_sync u_core_reset (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n),
      .iso_out  (core_iso)
  );

  msl_reset_sync u_bus_reset (
      .clk      (clk),
      .rst_in_n (apb_rst_n),
      .rst_out_n(bus_rst_n),
      .iso_out  (bus_iso)
  );

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [W_PADDR-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // Unit status inputs
  logic ing_valid = 1'b1;
  logic [3:0] ing_sat = '0;
  logic tim_range_err = 1'b0;
  logic [W_STATUS-1:0] tim_status = 32'h1234_5678;
  logic cdc_bank_active = 1'b0;
  logic [31:0] eq_tap_rdata;
  logic [W_STATUS-1:0] frq_est = 32'h0BAD_F00D;
  logic [W_EVM-1:0] cpr_evm_err_x = '0;
  logic [W_EVM-1:0] cpr_evm_err_y = '0;
  logic [W_EVM-1:0] cpr_evm_ref_x = '0;
  logic [W_EVM-1:0] cpr_evm_ref_y = '0;
  logic cpr_evm_valid = 1'b0;
  logic [W_PEVM_CORR-1:0] frm_pevm_corr_x = '0;
  logic [W_PEVM_CORR-1:0] frm_pevm_corr_y = '0;
  logic [W_PEVM_POW-1:0] frm_pevm_pow_x = '0;
  logic [W_PEVM_POW-1:0] frm_pevm_pow_y = '0;
  logic frm_pevm_valid = 1'b0;
  logic [W_PH-1:0] cpr_phase_x = 16'h1111;
  logic [W_PH-1:0] cpr_phase_y = 16'h2222;
  logic frm_found = 1'b0;
  logic [W_LANE-1:0] frm_offset = '0;
  logic [W_BIDX-1:0] frm_sf_bidx = '0;
  logic frm_swap = 1'b0;
  logic frm_locked = 1'b0;
  logic frm_lost = 1'b0;
  logic [W_SLIP-1:0] frm_slip_count = '0;
  logic frm_align_step = 1'b0;
  logic frm_align_dir = 1'b0;
  logic [W_PERR-1:0] frm_pilot_err = '0;
  logic frm_pilot_valid = 1'b0;
  logic dmp_drop = 1'b0;

  // Outputs
  wire [W_CFG-1:0] reg_stg_cfg;
  wire seq_ing_apply;
  wire seq_tim_apply;
  wire [W_TAG-1:0] seq_tag;
  wire seq_tim_loop_en;
  wire [W_TDLY-1:0] seq_delay_adj;
  wire seq_delay_adj_en;
  wire [W_TDLY-1:0] reg_tim_delay;
  wire [W_TPH-1:0] reg_tim_phase;
  wire reg_tim_load;
  wire reg_cd_wr_en;
  wire reg_cd_wr_bank;
  wire [LOG2_NFFT-1:0] reg_cd_wr_addr;
  wire [2*W_COEF-1:0] reg_cd_wr_data;
  wire [1:0] seq_eq_mode;
  wire seq_eq_init;
  wire seq_eq_swap;
  wire reg_eq_snap;
  wire [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  wire [1:0] seq_frq_mode;
  wire seq_frm_search;
  wire [3:0] reg_frm_loss_n;
  wire seq_llr_en;

  msl_ctrl u_dut (
      .clk             (clk),
      .core_rst_n      (core_rst_n),
      .core_iso        (core_iso),
      .bus_rst_n       (bus_rst_n),
      .bus_iso         (bus_iso),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .reg_stg_cfg     (reg_stg_cfg),
      .seq_ing_apply   (seq_ing_apply),
      .seq_tim_apply   (seq_tim_apply),
      .seq_tag         (seq_tag),
      .seq_tim_loop_en (seq_tim_loop_en),
      .seq_delay_adj   (seq_delay_adj),
      .seq_delay_adj_en(seq_delay_adj_en),
      .reg_tim_delay   (reg_tim_delay),
      .reg_tim_phase   (reg_tim_phase),
      .reg_tim_load    (reg_tim_load),
      .reg_cd_wr_en    (reg_cd_wr_en),
      .reg_cd_wr_bank  (reg_cd_wr_bank),
      .reg_cd_wr_addr  (reg_cd_wr_addr),
      .reg_cd_wr_data  (reg_cd_wr_data),
      .seq_eq_mode     (seq_eq_mode),
      .seq_eq_init     (seq_eq_init),
      .seq_eq_swap     (seq_eq_swap),
      .reg_eq_snap     (reg_eq_snap),
      .reg_eq_tap_addr (reg_eq_tap_addr),
      .seq_frq_mode    (seq_frq_mode),
      .seq_frm_search  (seq_frm_search),
      .reg_frm_loss_n  (reg_frm_loss_n),
      .seq_llr_en      (seq_llr_en),
      .ing_valid       (ing_valid),
      .ing_sat         (ing_sat),
      .tim_range_err   (tim_range_err),
      .tim_status      (tim_status),
      .cdc_bank_active (cdc_bank_active),
      .eq_tap_rdata    (eq_tap_rdata),
      .frq_est         (frq_est),
      .cpr_evm_err_x   (cpr_evm_err_x),
      .cpr_evm_err_y   (cpr_evm_err_y),
      .cpr_evm_ref_x   (cpr_evm_ref_x),
      .cpr_evm_ref_y   (cpr_evm_ref_y),
      .cpr_evm_valid   (cpr_evm_valid),
      .frm_pevm_corr_x (frm_pevm_corr_x),
      .frm_pevm_corr_y (frm_pevm_corr_y),
      .frm_pevm_pow_x  (frm_pevm_pow_x),
      .frm_pevm_pow_y  (frm_pevm_pow_y),
      .frm_pevm_valid  (frm_pevm_valid),
      .cpr_phase_x     (cpr_phase_x),
      .cpr_phase_y     (cpr_phase_y),
      .frm_found       (frm_found),
      .frm_offset      (frm_offset),
      .frm_sf_bidx     (frm_sf_bidx),
      .frm_swap        (frm_swap),
      .frm_locked      (frm_locked),
      .frm_lost        (frm_lost),
      .frm_slip_count  (frm_slip_count),
      .frm_align_step  (frm_align_step),
      .frm_align_dir   (frm_align_dir),
      .frm_pilot_err   (frm_pilot_err),
      .frm_pilot_valid (frm_pilot_valid),
      .dmp_drop        (dmp_drop)
  );

  // Equalizer snapshot stand-in: the tap word depends on the address and
  // on how many snapshots were taken.
  int snap_count = 0;
  always @(posedge clk) if (reg_eq_snap) snap_count <= snap_count + 1;

  int swap_cycles = 0;
  always @(posedge clk) if (seq_eq_swap === 1'b1) swap_cycles <= swap_cycles + 1;
  assign eq_tap_rdata = {snap_count[15:0], 10'd0, reg_eq_tap_addr};

  // Dispersion unit stand-in: the bank select loads when TAG_PRE has
  // travelled CDC_DELAY cycles past the timing unit.
  logic [CDC_DELAY-1:0] pre_line = '0;
  always @(posedge clk) begin
    pre_line <= {pre_line[CDC_DELAY-2:0], seq_tag[TAG_PRE]};
    if (pre_line[CDC_DELAY-1]) cdc_bank_active <= reg_stg_cfg[CFG_CD_BANK_LSB];
  end

  int errors = 0;
  string test_name;
  int seed;

  task automatic fail(input string what);
    errors++;
    $display("[%0d] ERROR %s", cyc, what);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // Register addresses from the software header
  function automatic logic [W_PADDR-1:0] addr_of(input string name);
    int offset = msl_hdr_addr(name);
    if (offset < 0) $fatal(1, "header has no register %s", name);
    return offset[W_PADDR-1:0];
  endfunction

  function automatic logic [31:0] const_of(input string name);
    int value = msl_hdr_const(name);
    if (value < 0) $fatal(1, "header has no constant %s", name);
    return value;
  endfunction

  // -------------------------------------------------------------------
  // APB master. Signals change at the falling edge. A command takes
  // effect in the core cycle (first access cycle + 1), which the model
  // is told about through core_cmd_*.
  // -------------------------------------------------------------------
  int core_cmd_cycle = -1;
  logic core_cmd_write;
  logic [W_PADDR-1:0] core_cmd_addr;
  logic [31:0] core_cmd_data;
  logic [3:0] core_cmd_strb;
  int last_done_cycle;
  int last_core_cycle;

  task automatic apb_xfer(input logic write, input logic [W_PADDR-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
    int waited = 0;
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(negedge clk);
    penable <= 1'b1;
    core_cmd_cycle = cyc + 1;
    core_cmd_write = write;
    core_cmd_addr = addr;
    core_cmd_data = data;
    core_cmd_strb = strb;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 200) $fatal(1, "PREADY stuck low at %h", addr);
    end while (!pready);
    rdata = prdata;
    err = pslverr;
    last_done_cycle = cyc;
    last_core_cycle = core_cmd_cycle;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(input logic [W_PADDR-1:0] addr, input logic [31:0] data,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h = %h: PSLVERR %b, expected %b", addr, data, err, expect_err));
  endtask

  task automatic reg_read(input logic [W_PADDR-1:0] addr, output logic [31:0] data);
    logic err;
    apb_xfer(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("read %h: unexpected PSLVERR", addr));
  endtask

  task automatic reg_check(input logic [W_PADDR-1:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("read %h = %h, expected %h (mask %h)", addr, data, expected, mask));
  endtask

  // -------------------------------------------------------------------
  // Reference model of the sequencer, timer and commit controller,
  // written from the control unit specification. It steps once per
  // cycle, after the falling edge, and its state describes the cycle.
  // -------------------------------------------------------------------
  logic [3:0] m_state;
  int m_cnt;
  logic m_loop, m_init, m_swap, m_search, m_llr, m_adj_en, m_first;
  logic [1:0] m_eq, m_frq;
  logic [W_TDLY-1:0] m_adj;
  logic [31:0] m_sf;
  int m_bidx;
  logic m_aligned, m_epoch, m_pre, m_commit, m_ing_apply, m_tim_apply;
  logic [L_TIM-1:0] m_valid_line;
  logic m_pend, m_staged, m_travel;
  logic [31:0] m_target;
  int m_to_commit, m_travel_left;
  logic [2:0] m_refuse;
  int m_stage_cycle = -1;
  int m_commit_cycle = -1;
  int m_ing_cycle = -1;
  int m_tim_cycle = -1;
  logic m_expect_err;
  logic m_cmd_pend;
  int m_lock_loss, m_timeouts, m_aligns, m_relocks;
  bit m_locked_seen;
  int m_stages = 0;
  int m_arms = 0;
  logic [31:0] m_step_cfg[1:8];
  int m_step_bound;
  int m_step_writes = 0;
  int m_timeout_cuts = 0;
  int m_dwell_cuts = 0;
  int m_bound_hits = 0;
  bit model_on = 1'b1;
  bit model_reset_seen = 1'b0;
  int model_checks = 0;

  task automatic model_reset();
    m_state = ST_IDLE;
    m_cnt = 0;
    {m_loop, m_init, m_swap, m_search, m_llr, m_adj_en, m_first} = '0;
    m_eq = EQ_MODE_HOLD;
    m_frq = FRQ_MODE_HOLD;
    m_adj = '0;
    m_sf = 0;
    m_bidx = 0;
    {m_aligned, m_epoch, m_pre, m_commit, m_ing_apply, m_tim_apply} = '0;
    m_valid_line = '0;
    {m_pend, m_staged, m_travel} = '0;
    m_target = 0;
    m_to_commit = 0;
    m_travel_left = 0;
    m_refuse = 0;
    for (int n = 1; n <= 8; n++) m_step_cfg[n] = 32'hFFFF_0100;
    {m_lock_loss, m_timeouts, m_aligns, m_relocks} = '0;
    m_locked_seen = 1'b0;
  endtask

  function automatic int step_timeout_ret(input logic [3:0] state);
    case (state)
      ST_CD, ST_TIM: return ST_CD;
      ST_ALIGN, ST_TRACK: return ST_FRAME;
      default: return ST_CMA;
    endcase
  endfunction

  task automatic model_step();
    logic cmd_now, is_cmd, is_arm;
    logic start, stop, apply, cancel, arm, clear;
    logic [31:0] arm_sf, d;
    logic los, rng, lost, restart, adv, counted, tmo, alg, cond, rephase, dp, busy;
    logic [3:0] nxt;
    logic step_write;
    logic [31:0] step_cfg;
    int step_index;
    int dwell, timeout, ret, found, bidx_next;
    logic [2:0] code;
    logic apply_ok, cancel_ok, arm_ok, stage;
    logic staged_next;
    int to_commit_next;

    // Commands performed by the core in this cycle
    cmd_now = (core_cmd_cycle == cyc) && core_cmd_write && !core_iso;
    is_cmd = cmd_now && core_cmd_addr == addr_of("CMD");
    is_arm = cmd_now && core_cmd_addr == addr_of("COMMIT_SF") && core_cmd_strb == 4'hF;
    start = is_cmd && (core_cmd_data & const_of("CMD_START")) != 0;
    stop = is_cmd && (core_cmd_data & const_of("CMD_STOP")) != 0;
    apply = is_cmd && (core_cmd_data & const_of("CMD_APPLY_NOW")) != 0;
    cancel = is_cmd && (core_cmd_data & const_of("CMD_CANCEL")) != 0;
    clear = is_cmd && (core_cmd_data & const_of("CMD_CNT_CLEAR")) != 0;
    arm = is_arm;
    arm_sf = core_cmd_data;
    step_write = cmd_now && core_cmd_addr >= addr_of("SEQ_STEP1") &&
        core_cmd_addr <= addr_of("SEQ_STEP8");
    step_index = step_write ? (core_cmd_addr - addr_of("SEQ_STEP1")) / 4 + 1 : 0;
    step_cfg = '0;
    if (step_write)
      for (int k = 0; k < 4; k++)
        step_cfg[8*k+:8] = core_cmd_strb[k] ? core_cmd_data[8*k+:8] :
            m_step_cfg[step_index][8*k+:8];

    // Step machine
    los = !ing_valid && m_state != ST_IDLE;
    rng = tim_range_err && m_state >= ST_TIM;
    lost = frm_lost && m_state >= ST_ALIGN;
    nxt = m_state;
    {restart, adv, counted, tmo, alg} = '0;
    if (stop) begin
      nxt = ST_IDLE;
    end else if (los || rng || lost) begin
      ret = los ? ST_CD : (rng ? ST_TIM : ST_FRAME);
      nxt = ret[3:0];
      if (nxt == m_state) restart = 1'b1;
      else counted = 1'b1;
    end else if (frm_align_step && m_state >= ST_TRACK) begin
      nxt = ST_TRACK;
      restart = 1'b1;
      alg = 1'b1;
    end else if (m_state == ST_IDLE) begin
      if (start) nxt = ST_CD;
    end else if (m_state != ST_LOCKED) begin
      dwell = m_step_cfg[m_state][15:0];
      timeout = m_step_cfg[m_state][31:16];
      case (m_state)
        ST_CD: cond = (cdc_bank_active == reg_stg_cfg[CFG_CD_BANK_LSB]);
        ST_FRAME: cond = frm_found;
        ST_ALIGN: cond = (m_cnt >= ALIGN_MIN);
        ST_TRACK: cond = frm_locked;
        default: cond = 1'b1;
      endcase
      if (m_cnt >= dwell && cond) begin
        nxt = m_state + 1;
        adv = 1'b1;
      end else if (m_cnt >= timeout) begin
        ret = step_timeout_ret(m_state);
        nxt = ret[3:0];
        restart = 1'b1;
        tmo = 1'b1;
      end
    end

    // Count step writes that land on the running step
    if (step_write && step_index == m_state && nxt == m_state && !restart) begin
      m_step_writes++;
      if (step_cfg[31:16] <= m_cnt + 1) m_timeout_cuts++;
      if (step_cfg[15:0] <= m_cnt + 1) m_dwell_cuts++;
    end

    // Alignment
    rephase = 1'b0;
    bidx_next = (m_bidx + 1) % B;
    if (adv && m_state == ST_FRAME) begin
      found = (frm_sf_bidx + K_FRM + 2 - (frm_offset != 0)) % B;
      if (frm_offset != 0 || found != bidx_next) begin
        rephase = 1'b1;
        bidx_next = found;
      end
    end

    // Commit decisions
    busy = m_pend || m_staged || m_travel;
    d = arm_sf - m_sf;
    if (!m_first) code = 1;
    else if (busy) code = 2;
    else if (d == 0 || d[31]) code = 3;
    else if (d == 1 && m_bidx >= DP_BIDX) code = 4;
    else if (counted || tmo || rephase) code = 5;
    else code = 0;
    dp = m_pend && (m_sf == m_target - 1) && (m_bidx == DP_BIDX);
    arm_ok = arm && code == 0;
    cancel_ok = cancel && m_pend && !dp;
    apply_ok = apply && !m_first && !busy;
    stage = dp || apply_ok;
    if (cmd_now) begin
      m_expect_err = (arm && code != 0) || (cancel && !cancel_ok) || (apply && !apply_ok) ||
          (start && (m_state != ST_IDLE || stop));
      m_cmd_pend = m_pend;
    end
    if (stage) begin
      m_stage_cycle = cyc;
      m_stages++;
    end
    if (arm_ok) m_arms++;

    // Countdown to the commit block
    staged_next = m_staged;
    to_commit_next = m_to_commit;
    if (stage) begin
      staged_next = 1'b1;
      to_commit_next = dp ? (B - DP_BIDX - 1) : 1;
    end else if (m_staged) begin
      if (m_to_commit == 0) staged_next = 1'b0;
      else to_commit_next = m_to_commit - 1;
    end

    // Travel
    if (m_staged && m_to_commit == 0) begin
      m_travel = 1'b1;
      m_travel_left = L_PIPE - 1;
    end else if (m_travel) begin
      if (m_travel_left == 0) m_travel = 1'b0;
      else m_travel_left--;
    end

    // Pending commit
    if (dp) m_pend = 1'b0;
    else if (m_pend && (cancel_ok || counted || tmo || rephase || stop)) m_pend = 1'b0;
    else if (arm_ok) begin
      m_pend = 1'b1;
      m_target = arm_sf;
    end
    if (arm && !arm_ok) m_refuse = code;

    // Registered outputs for the next cycle
    m_ing_apply = (staged_next && to_commit_next == L_TIM + L_ING + 2) || apply_ok;
    m_tim_apply = (staged_next && to_commit_next == L_TIM + 2) || apply_ok;
    m_pre = staged_next && to_commit_next == 1;
    m_commit = staged_next && to_commit_next == 0;
    if (m_commit) m_epoch = ~m_epoch;
    m_staged = staged_next;
    m_to_commit = to_commit_next;

    // Events of the clear cycle are lost
    if (clear) begin
      {m_lock_loss, m_timeouts, m_aligns, m_relocks} = '0;
      m_locked_seen = 1'b0;
    end else begin
      if (counted) m_lock_loss++;
      if (tmo) m_timeouts++;
      if (alg) m_aligns++;
      if (nxt == ST_LOCKED && m_state != ST_LOCKED) begin
        if (m_locked_seen) m_relocks++;
        m_locked_seen = 1'b1;
      end
    end

    m_adj_en = (adv && m_state == ST_FRAME && frm_offset != 0) || alg;
    if (adv && m_state == ST_FRAME && frm_offset != 0) m_adj = S - 2 * frm_offset;
    else if (alg) m_adj = frm_align_dir ? -2 : 2;
    m_init = (nxt == ST_CMA) && (nxt != m_state || restart);
    m_swap = adv && m_state == ST_FRAME && frm_swap;
    if (nxt < ST_TRACK) m_aligned = 1'b0;
    else if (m_state == ST_ALIGN) m_aligned = 1'b1;
    if (nxt == ST_LOCKED) m_first = 1'b1;

    m_loop = nxt >= ST_TIM;
    m_search = nxt == ST_FRAME;
    m_llr = nxt == ST_LOCKED;
    case (nxt)
      ST_CMA: m_eq = EQ_MODE_CMA;
      ST_RDE, ST_FRQ, ST_FRAME, ST_ALIGN: m_eq = EQ_MODE_RDE;
      ST_TRACK, ST_LOCKED: m_eq = EQ_MODE_DD;
      default: m_eq = EQ_MODE_HOLD;
    endcase
    case (nxt)
      ST_FRQ, ST_FRAME, ST_ALIGN: m_frq = FRQ_MODE_COARSE;
      ST_TRACK, ST_LOCKED: m_frq = FRQ_MODE_TRACK;
      default: m_frq = FRQ_MODE_HOLD;
    endcase
    if (nxt != m_state || restart) m_cnt = 0;
    else if (m_cnt < 65535) m_cnt++;
    m_state = nxt;

    // Timer
    if (rephase || bidx_next == 0 && m_bidx == B - 1) m_sf = m_sf + 1;
    m_bidx = bidx_next;
    m_valid_line = {m_valid_line[L_TIM-2:0], ing_valid};

    // Load a step register after the step machine, since the write is used from the next cycle
    if (step_write) m_step_cfg[step_index] = step_cfg;
  endtask

  task automatic model_compare();
    logic [W_TAG-1:0] tag;
    int timeout;
    tag = '0;
    tag[TAG_VALID] = m_valid_line[L_TIM-2];
    tag[TAG_SFS] = (m_bidx == 0);
    tag[TAG_COMMIT] = m_commit;
    tag[TAG_PRE] = m_pre;
    tag[TAG_EPOCH] = m_epoch;
    tag[TAG_ALIGNED] = m_aligned;
    tag[TAG_BIDX_LSB+:W_BIDX] = m_bidx[W_BIDX-1:0];
    model_checks++;
    if (seq_tag !== tag) fail($sformatf("seq_tag %h, model %h", seq_tag, tag));
    if (u_dut.u_seq.seq_sf !== m_sf) fail($sformatf("sf %0d, model %0d", u_dut.u_seq.seq_sf, m_sf));
    if (seq_ing_apply !== m_ing_apply) fail("seq_ing_apply differs from the model");
    if (seq_tim_apply !== m_tim_apply) fail("seq_tim_apply differs from the model");
    if (seq_tim_loop_en !== m_loop) fail("seq_tim_loop_en differs from the model");
    if (seq_eq_mode !== m_eq) fail($sformatf("seq_eq_mode %0d, model %0d", seq_eq_mode, m_eq));
    if (seq_eq_init !== m_init) fail("seq_eq_init differs from the model");
    if (seq_eq_swap !== m_swap) fail("seq_eq_swap differs from the model");
    if (seq_frq_mode !== m_frq) fail("seq_frq_mode differs from the model");
    if (seq_frm_search !== m_search) fail("seq_frm_search differs from the model");
    if (seq_llr_en !== m_llr) fail("seq_llr_en differs from the model");
    if (seq_delay_adj_en !== m_adj_en) fail("seq_delay_adj_en differs from the model");
    if (m_adj_en && seq_delay_adj !== m_adj)
      fail($sformatf("seq_delay_adj %h, model %h", seq_delay_adj, m_adj));
    if (u_dut.u_seq.step_cnt_q !== m_cnt[15:0])
      fail($sformatf("step counter %0d, model %0d", u_dut.u_seq.step_cnt_q, m_cnt));

    // Check the step bound against the largest TIMEOUT the step has held
    if (m_state >= ST_CD && m_state <= ST_TRACK) begin
      timeout = m_step_cfg[m_state][31:16];
      if (m_cnt == 0 || timeout > m_step_bound) m_step_bound = timeout;
      if (u_dut.u_seq.step_cnt_q > m_step_bound)
        fail($sformatf("step %0d at counter %0d, past the largest TIMEOUT %0d it held", m_state,
                       u_dut.u_seq.step_cnt_q, m_step_bound));
      else if (u_dut.u_seq.step_cnt_q == m_step_bound) m_bound_hits++;
    end
  endtask

  always @(negedge clk) begin
    #1;
    if (!core_rst_n) begin
      model_reset();
      model_reset_seen = 1'b1;
    end else if (model_reset_seen && model_on) begin
      model_compare();
      model_step();
    end
  end

  // Staging set changes only in the cycle after a stage event
  logic [W_CFG-1:0] stg_prev;
  always @(negedge clk) begin
    #2;
    if (core_rst_n && model_reset_seen && reg_stg_cfg !== stg_prev && m_stage_cycle != cyc - 1)
      fail("staging set changed without a stage event");
    stg_prev = reg_stg_cfg;
  end

  // Record apply pulses and commit tags
  always @(negedge clk) begin
    if (core_rst_n) begin
      if (seq_ing_apply) m_ing_cycle = cyc;
      if (seq_tim_apply) m_tim_cycle = cyc;
      if (seq_tag[TAG_COMMIT]) m_commit_cycle = cyc;
    end
  end

  // -------------------------------------------------------------------
  // Bit-exact C model of the control unit, stepped with the same inputs
  // -------------------------------------------------------------------
  chandle cmodel;
  bit tb_started = 1'b0;
  int cmodel_checks = 0;
  int cmodel_errors = 0;

  task automatic cmodel_diff(input string name, input longint seen, input longint expected);
    if (seen != expected) begin
      cmodel_errors++;
      if (cmodel_errors <= 20)
        $display("[%0d] ERROR C model: %s is %h, model %h", cyc, name, seen, expected);
    end
  endtask

  always @(negedge clk) begin
    int o_prdata, o_pready, o_pslverr, o_irq, o_ing_apply, o_tim_apply, o_tag, o_loop;
    int o_adj, o_adj_en, o_delay, o_phase, o_load, o_cd_en, o_cd_bank, o_cd_addr, o_cd_data;
    int o_eq_mode, o_eq_init, o_eq_swap, o_snap, o_tap_addr, o_frq_mode, o_search, o_loss, o_llr;
    bit [743:0] o_cfg;
    #1;
    if (cmodel != null) begin
      msl_ctrl_model_pevm(cmodel, int'($signed(frm_pevm_corr_x)), int'($signed(frm_pevm_corr_y)),
                          int'(frm_pevm_pow_x), int'(frm_pevm_pow_y), int'(frm_pevm_valid));
      msl_ctrl_model_step(cmodel, core_rst_n, core_iso, bus_rst_n, bus_iso, psel, penable, pwrite,
                          paddr, pwdata, pstrb, pprot, ing_valid, ing_sat, tim_range_err,
                          tim_status, cdc_bank_active, eq_tap_rdata, frq_est, cpr_evm_err_x,
                          cpr_evm_err_y, cpr_evm_ref_x, cpr_evm_ref_y, cpr_evm_valid, cpr_phase_x,
                          cpr_phase_y, frm_found, frm_offset, frm_sf_bidx, frm_swap, frm_locked,
                          frm_lost, frm_slip_count, frm_align_step, frm_align_dir, frm_pilot_err,
                          frm_pilot_valid, dmp_drop, o_prdata, o_pready, o_pslverr, o_irq, o_cfg,
                          o_ing_apply, o_tim_apply, o_tag, o_loop, o_adj, o_adj_en, o_delay,
                          o_phase, o_load, o_cd_en, o_cd_bank, o_cd_addr, o_cd_data, o_eq_mode,
                          o_eq_init, o_eq_swap, o_snap, o_tap_addr, o_frq_mode, o_search, o_loss,
                          o_llr);
      if (tb_started && core_rst_n && bus_rst_n) begin
        cmodel_checks++;
        cmodel_diff("pready", pready, o_pready);
        if (pready) begin
          cmodel_diff("pslverr", pslverr, o_pslverr);
          cmodel_diff("prdata", prdata, o_prdata[31:0]);
        end
        cmodel_diff("irq", irq, o_irq);
        if (reg_stg_cfg !== o_cfg) cmodel_diff("reg_stg_cfg", 1, 0);
        cmodel_diff("seq_ing_apply", seq_ing_apply, o_ing_apply);
        cmodel_diff("seq_tim_apply", seq_tim_apply, o_tim_apply);
        cmodel_diff("seq_tag", seq_tag, o_tag[W_TAG-1:0]);
        cmodel_diff("seq_tim_loop_en", seq_tim_loop_en, o_loop);
        cmodel_diff("seq_delay_adj_en", seq_delay_adj_en, o_adj_en);
        if (seq_delay_adj_en) cmodel_diff("seq_delay_adj", seq_delay_adj, o_adj[W_TDLY-1:0]);
        cmodel_diff("reg_tim_delay", reg_tim_delay, o_delay[W_TDLY-1:0]);
        cmodel_diff("reg_tim_phase", reg_tim_phase, o_phase[W_TPH-1:0]);
        cmodel_diff("reg_tim_load", reg_tim_load, o_load);
        cmodel_diff("reg_cd_wr_en", reg_cd_wr_en, o_cd_en);
        if (reg_cd_wr_en) begin
          cmodel_diff("reg_cd_wr_bank", reg_cd_wr_bank, o_cd_bank);
          cmodel_diff("reg_cd_wr_addr", reg_cd_wr_addr, o_cd_addr[LOG2_NFFT-1:0]);
          cmodel_diff("reg_cd_wr_data", reg_cd_wr_data, o_cd_data[31:0]);
        end
        cmodel_diff("seq_eq_mode", seq_eq_mode, o_eq_mode);
        cmodel_diff("seq_eq_init", seq_eq_init, o_eq_init);
        cmodel_diff("seq_eq_swap", seq_eq_swap, o_eq_swap);
        cmodel_diff("reg_eq_snap", reg_eq_snap, o_snap);
        cmodel_diff("reg_eq_tap_addr", reg_eq_tap_addr, o_tap_addr);
        cmodel_diff("seq_frq_mode", seq_frq_mode, o_frq_mode);
        cmodel_diff("seq_frm_search", seq_frm_search, o_search);
        cmodel_diff("reg_frm_loss_n", reg_frm_loss_n, o_loss);
        cmodel_diff("seq_llr_en", seq_llr_en, o_llr);
      end
    end
  end

  // -------------------------------------------------------------------
  // Common sequences
  // -------------------------------------------------------------------
  task automatic reset_all();
    rst_n <= 1'b0;
    apb_rst_n <= 1'b0;
    repeat (6) @(negedge clk);
    rst_n <= 1'b1;
    apb_rst_n <= 1'b1;
    tb_started = 1'b1;
    repeat (6) @(negedge clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Program short dwells and a long timeout on every step
  task automatic program_steps(input int dwell, input int timeout);
    for (int n = 1; n <= 8; n++) reg_write(addr_of($sformatf("SEQ_STEP%0d", n)), {timeout[15:0], dwell[15:0]});
  endtask

  // Drive the fake frame unit through acquisition until LOCKED
  task automatic acquire(input int offset, input int sf_bidx, input logic swap);
    int guard = 0;
    while (seq_frm_search !== 1'b1) begin
      @(negedge clk);
      if (++guard > 5000) begin
        fail("sequencer never reached the frame step");
        return;
      end
    end
    wait_cycles(10);
    frm_found <= 1'b1;
    frm_offset <= offset[W_LANE-1:0];
    frm_sf_bidx <= sf_bidx[W_BIDX-1:0];
    frm_swap <= swap;
    @(negedge clk);
    frm_found <= 1'b0;
    frm_locked <= 1'b1;
    guard = 0;
    while (seq_llr_en !== 1'b1) begin
      @(negedge clk);
      if (++guard > 5000) begin
        fail("sequencer never reached the locked step");
        return;
      end
    end
  endtask

  // Wait until the tag in the current cycle shows the given position
  task automatic wait_position(input logic [31:0] sf, input int bidx);
    int guard = 0;
    while (!(u_dut.u_seq.seq_sf == sf && seq_tag[TAG_BIDX_LSB+:W_BIDX] == bidx)) begin
      @(negedge clk);
      if (++guard > 100000) begin
        fail("timer position never reached");
        return;
      end
    end
  endtask

  // Wait for the next cycle whose tag shows the given block index
  task automatic wait_bidx(input int bidx);
    int guard = 0;
    while (seq_tag[TAG_BIDX_LSB+:W_BIDX] != bidx) begin
      @(negedge clk);
      if (++guard > 2 * B) begin
        fail("block index never reached");
        return;
      end
    end
  endtask

  // -------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------

  // Every register of the software header against the RTL
  task automatic test_regs();
    int entries = msl_hdr_entries();
    bit mapped[int];
    logic [31:0] data, expected, pattern;
    logic err;
    int offset, kind, mask;
    int reset_value;
    $display("[%0d] register walk over %0d header entries", cyc, entries);

    for (int i = 0; i < entries; i++) begin
      offset = msl_hdr_offset(i);
      kind = msl_hdr_kind(i);
      reset_value = msl_hdr_reset(i);
      mask = msl_hdr_mask(i);
      mapped[offset] = 1'b1;

      // Reset value
      apb_xfer(1'b0, offset[W_PADDR-1:0], 32'd0, 4'h0, data, err);
      if (err) fail($sformatf("%s: read PSLVERR", msl_hdr_name(i)));
      if (reset_value != LIVE && data !== reset_value)
        fail($sformatf("%s: reset %h, header says %h", msl_hdr_name(i), data, reset_value));

      // The header masks cover the large build
      if (msl_hdr_name(i) == "TIM_DELAY") mask &= (1 << W_TDLY) - 1;
      if (msl_hdr_name(i) == "CD_ADDR") mask &= 32'h0001_0000 | ((1 << LOG2_NFFT) - 1);

      case (kind)
        KIND_RW: begin
          for (int k = 0; k < 3; k++) begin
            pattern = (k == 0) ? 32'hFFFF_FFFF : (k == 1) ? 32'h0 : $urandom;
            if (msl_hdr_name(i) == "CFG_MODE" && !FMT_SUPPORT[pattern[1:0]]) begin
              reg_read(offset[W_PADDR-1:0], data);
              reg_write(offset[W_PADDR-1:0], pattern, 1'b1);
              reg_check(offset[W_PADDR-1:0], data);
              pattern[1:0] = 2'd0;
            end
            reg_write(offset[W_PADDR-1:0], pattern);
            reg_check(offset[W_PADDR-1:0], pattern & mask);
          end

          // Byte strobes, with a format every build supports
          pattern = (msl_hdr_name(i) == "CFG_MODE") ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
          reg_write(offset[W_PADDR-1:0], 32'h0);
          apb_xfer(1'b1, offset[W_PADDR-1:0], pattern, 4'b0101, data, err);
          if (err) fail($sformatf("%s: strobe write PSLVERR", msl_hdr_name(i)));
          reg_check(offset[W_PADDR-1:0], pattern & 32'h00FF_00FF & mask);
          reg_write(offset[W_PADDR-1:0], reset_value);
        end
        KIND_RO: begin
          reg_write(offset[W_PADDR-1:0], ~data, 1'b1);
          if (reset_value != LIVE) reg_check(offset[W_PADDR-1:0], reset_value);
        end
        KIND_WO: begin
          if (data !== 0) fail($sformatf("%s: write-only register reads %h", msl_hdr_name(i), data));
        end
        KIND_W1C: begin
          reg_write(offset[W_PADDR-1:0], 32'hFFFF_FFFF);
          reg_check(offset[W_PADDR-1:0], 32'd0, mask);
        end
        default: ;
      endcase
    end

    // Staging set has not moved
    for (int i = 0; i < entries; i++) begin
      if (msl_hdr_name(i).substr(0, 3) == "STG_") reg_check(msl_hdr_offset(i), msl_hdr_reset(i));
    end

    // Build parameters
    expected = {12'd0, FMT_SUPPORT, CPR_W[3:0], EQ_TAPS[3:0], P[7:0]};
    reg_check(addr_of("BUILD"), expected);

    // Live readback
    reg_check(addr_of("TIM_STATUS"), tim_status);
    reg_check(addr_of("FRQ_EST"), frq_est);
    reg_check(addr_of("CPR_PHASE"), {cpr_phase_y, cpr_phase_x});
    reg_write(addr_of("EQ_TAP_ADDR"), 32'd37);
    reg_check(addr_of("EQ_TAP_DATA"), eq_tap_rdata);
    if (reg_eq_tap_addr !== 6'd37) fail("reg_eq_tap_addr does not follow EQ_TAP_ADDR");

    // Every other word address and the misaligned ones
    $display("[%0d] unmapped and misaligned addresses", cyc);
    for (int word = 0; word < 1024; word++) begin
      if (mapped.exists(word * 4)) continue;
      apb_xfer(1'b0, word * 4, 32'd0, 4'h0, data, err);
      if (!err || data !== 0) fail($sformatf("read of unmapped %h: err %b data %h", word * 4, err, data));
      apb_xfer(1'b1, word * 4, 32'hFFFF_FFFF, 4'hF, data, err);
      if (!err) fail($sformatf("write of unmapped %h accepted", word * 4));
    end
    for (int byte_offset = 1; byte_offset < 4; byte_offset++) begin
      apb_xfer(1'b0, addr_of("ID") + byte_offset, 32'd0, 4'h0, data, err);
      if (!err) fail("misaligned read accepted");
      apb_xfer(1'b1, addr_of("IRQ_ENABLE") + byte_offset, 32'hFFFF_FFFF, 4'hF, data, err);
      if (!err) fail("misaligned write accepted");
    end
    reg_check(addr_of("IRQ_ENABLE"), 32'd0);

    // Direct registers reach their ports
    reg_write(addr_of("TIM_DELAY"), 32'h155);
    reg_write(addr_of("TIM_PHASE"), 32'hBEEF);
    reg_write(addr_of("FRM_LOSS"), 32'd9);
    wait_cycles(1);
    if (reg_tim_delay !== 10'h155 % (1 << W_TDLY) || reg_tim_phase !== 16'hBEEF || reg_frm_loss_n !== 4'd9)
      fail("direct registers do not reach their ports");

    // Command pulses last one cycle
    fork
      reg_write(addr_of("CMD"), const_of("CMD_TIM_LOAD") | const_of("CMD_EQ_SNAP"));
      begin : pulse_watch
        int load_cycles = 0, snap_cycles = 0;
        repeat (8) begin
          @(negedge clk);
          if (reg_tim_load) load_cycles++;
          if (reg_eq_snap) snap_cycles++;
        end
        if (load_cycles != 1 || snap_cycles != 1)
          fail($sformatf("command pulses %0d and %0d cycles", load_cycles, snap_cycles));
      end
    join
    reg_check(addr_of("EQ_TAP_DATA"), eq_tap_rdata);
    if (eq_tap_rdata[31:16] != 1) fail("snapshot stand-in not advanced");
  endtask

  // Shadow writes, apply-now, arm, refusals, cancel and the decision point
  task automatic test_commit();
    logic [31:0] data, sf_now, target;
    logic err;
    int core_cycle, dp_cycle;
    $display("[%0d] refusals before the first lock", cyc);
    reg_write(addr_of("COMMIT_SF"), 32'd5, 1'b1);
    reg_check(addr_of("COMMIT_STATUS"), 1 << const_of("STATUS_REFUSE_SHIFT"), 32'h700);
    reg_check(addr_of("IRQ_STATUS"), const_of("IRQ_COMMIT_REFUSED"), const_of("IRQ_COMMIT_REFUSED"));
    reg_write(addr_of("CMD"), const_of("CMD_CANCEL"), 1'b1);

    $display("[%0d] apply-now timing", cyc);
    reg_write(addr_of("CFG_TIM"), 32'h0000_1A05);
    reg_write(addr_of("CFG_MODE"), 32'h0000_0122);
    reg_check(addr_of("STG_TIM"), const_of("CFG_TIM_RESET"));
    reg_write(addr_of("CMD"), const_of("CMD_APPLY_NOW"));
    core_cycle = last_core_cycle;
    if (m_stage_cycle != core_cycle) fail("apply-now did not stage in its core cycle");
    wait_cycles(4);
    if (m_ing_cycle != core_cycle + 1 || m_tim_cycle != core_cycle + 1)
      fail($sformatf("apply pulses at %0d/%0d, core cycle %0d", m_ing_cycle, m_tim_cycle, core_cycle));
    if (m_commit_cycle != core_cycle + 2) fail("apply-now commit tag not two cycles later");
    reg_check(addr_of("STG_TIM"), 32'h0000_1A05);
    reg_check(addr_of("STG_MODE"), 32'h0000_0122);
    if (reg_stg_cfg[CFG_TIM_KP_LSB+:W_GAIN] !== 5'h05 || reg_stg_cfg[CFG_TIM_KI_LSB+:W_GAIN] !== 5'h1A)
      fail("staged timing gains wrong on reg_stg_cfg");
    if (reg_stg_cfg[CFG_FMT_LSB+:2] !== 2'd2 || reg_stg_cfg[CFG_CPR_A_LSB+:W_CPR_A] !== 3'd2 ||
        reg_stg_cfg[CFG_CD_BANK_LSB] !== 1'b1)
      fail("staged mode fields wrong on reg_stg_cfg");

    $display("[%0d] apply-now refused while travelling", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_APPLY_NOW"), 1'b1);
    wait_cycles(L_PIPE + 4);

    $display("[%0d] acquisition to the first lock", cyc);
    program_steps(3, 2000);
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    acquire(5, 17, 1'b1);
    reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_FIRST_LOCK"), const_of("STATUS_FIRST_LOCK"));
    reg_check(addr_of("FRM_STATUS"), {8'd17, 7'd0, 1'b1, 8'd5, 7'd0, 1'b1});
    reg_write(addr_of("CMD"), const_of("CMD_APPLY_NOW"), 1'b1);

    $display("[%0d] arm range and lateness", cyc);
    reg_read(addr_of("SF_COUNT"), sf_now);
    reg_write(addr_of("COMMIT_SF"), sf_now - 5, 1'b1);
    reg_check(addr_of("COMMIT_STATUS"), 3 << const_of("STATUS_REFUSE_SHIFT"), 32'h700);
    reg_write(addr_of("COMMIT_SF"), sf_now + 32'h8000_0000, 1'b1);
    reg_write(addr_of("COMMIT_SF"), u_dut.u_seq.seq_sf, 1'b1);
    wait_bidx(DP_BIDX + 2);
    reg_write(addr_of("COMMIT_SF"), u_dut.u_seq.seq_sf + 1, 1'b1);
    reg_check(addr_of("COMMIT_STATUS"), 4 << const_of("STATUS_REFUSE_SHIFT"), 32'h700);

    $display("[%0d] arm, locked shadows and the decision point", cyc);
    wait_position(u_dut.u_seq.seq_sf + 1, 1);
    target = u_dut.u_seq.seq_sf + 1;
    reg_write(addr_of("CFG_EQ"), 32'h0005_0302);
    reg_write(addr_of("COMMIT_SF"), target);
    reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_PENDING"), const_of("STATUS_PENDING"));
    reg_check(addr_of("COMMIT_SF"), target);
    reg_write(addr_of("CFG_EQ"), 32'h0000_0000, 1'b1);
    reg_write(addr_of("CD_DATA"), 32'h1234_5678, 1'b1);
    reg_write(addr_of("COMMIT_SF"), target + 3, 1'b1);
    reg_check(addr_of("COMMIT_STATUS"), 2 << const_of("STATUS_REFUSE_SHIFT"), 32'h700);
    wait_position(target, 4);
    dp_cycle = m_stage_cycle;
    if (m_commit_cycle != dp_cycle + B - DP_BIDX) fail("commit tag not B - DP_BIDX cycles after the stage");
    if (m_tim_cycle != m_commit_cycle - L_TIM - 2) fail("seq_tim_apply at the wrong cycle");
    if (m_ing_cycle != m_commit_cycle - L_TIM - L_ING - 2) fail("seq_ing_apply at the wrong cycle");
    reg_check(addr_of("STG_EQ"), 32'h0005_0302);
    reg_write(addr_of("CFG_EQ"), 32'h0000_0707);
    reg_write(addr_of("COMMIT_SF"), target + 3, 1'b1);
    wait_cycles(L_PIPE + 4);
    reg_check(addr_of("IRQ_STATUS"), const_of("IRQ_COMMIT_DONE"), const_of("IRQ_COMMIT_DONE"));
    reg_check(addr_of("STG_EQ"), 32'h0005_0302);

    $display("[%0d] cancel, and cancel in the decision-point cycle", cyc);
    target = u_dut.u_seq.seq_sf + 2;
    reg_write(addr_of("COMMIT_SF"), target);
    reg_write(addr_of("CMD"), const_of("CMD_CANCEL"));
    reg_check(addr_of("COMMIT_STATUS"), 0, const_of("STATUS_PENDING"));
    wait_position(target, 2);
    reg_check(addr_of("STG_EQ"), 32'h0005_0302);
    target = u_dut.u_seq.seq_sf + 2;
    reg_write(addr_of("COMMIT_SF"), target);
    wait_position(target - 1, DP_BIDX - 3);
    reg_write(addr_of("CMD"), const_of("CMD_CANCEL"), 1'b1);
    if (m_stage_cycle != last_core_cycle) fail("cancel was not served in the decision-point cycle");
    wait_position(target, 2);
    reg_check(addr_of("STG_EQ"), 32'h0000_0707);

    $display("[%0d] arm in the cycle of a loss of lock", cyc);
    wait_cycles(L_PIPE + 4);
    target = u_dut.u_seq.seq_sf + 4;
    fork
      reg_write(addr_of("COMMIT_SF"), target, 1'b1);
      begin
        wait_cycles(3);
        frm_lost <= 1'b1;
        @(negedge clk);
        frm_lost <= 1'b0;
      end
    join
    reg_check(addr_of("COMMIT_STATUS"), 5 << const_of("STATUS_REFUSE_SHIFT"), 32'h700);
    if (seq_llr_en) fail("loss of frame did not leave the locked step");

    $display("[%0d] loss of lock cancels a pending commit", cyc);
    reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    target = u_dut.u_seq.seq_sf + 3;
    reg_write(addr_of("COMMIT_SF"), target);
    ing_valid <= 1'b0;
    @(negedge clk);
    ing_valid <= 1'b1;
    wait_cycles(3);
    reg_check(addr_of("COMMIT_STATUS"), 0, const_of("STATUS_PENDING"));
    reg_check(addr_of("IRQ_STATUS"), const_of("IRQ_COMMIT_CANCELLED") | const_of("IRQ_LOCK_LOST"),
              const_of("IRQ_COMMIT_CANCELLED") | const_of("IRQ_LOCK_LOST"));
  endtask

  // Dispersion bank write port and its refusals
  task automatic test_cd_bank();
    int writes = 0;
    logic [31:0] data;
    logic err;
    $display("[%0d] bank writes while idle", cyc);
    fork
      begin
        reg_write(addr_of("CD_ADDR"), (1 << const_of("CD_BANK_SHIFT")) | (NFFT - 2));
        for (int k = 0; k < 4; k++) reg_write(addr_of("CD_DATA"), 32'hC0DE_0000 + k);
        reg_write(addr_of("CD_ADDR"), 32'd7);
        reg_write(addr_of("CD_DATA"), 32'hBEEF_0001);
      end
      begin
        int expect_addr[5] = '{NFFT - 2, NFFT - 1, 0, 1, 7};
        logic expect_bank[5] = '{1, 1, 1, 1, 0};
        repeat (60) begin
          @(negedge clk);
          if (reg_cd_wr_en) begin
            if (writes < 5 && (reg_cd_wr_addr !== expect_addr[writes] || reg_cd_wr_bank !== expect_bank[writes]))
              fail($sformatf("bank write %0d to %0d/%0d", writes, reg_cd_wr_bank, reg_cd_wr_addr));
            writes++;
          end
        end
      end
    join
    if (writes != 5) fail($sformatf("%0d bank writes seen, 5 expected", writes));
    reg_check(addr_of("CD_ADDR"), 32'd8);
    apb_xfer(1'b1, addr_of("CD_DATA"), 32'h1, 4'h3, data, err);
    if (!err) fail("partial-strobe bank write accepted");

    $display("[%0d] active bank refused once running", cyc);
    program_steps(2, 3000);
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    reg_write(addr_of("CD_ADDR"), 32'd0);
    reg_write(addr_of("CD_DATA"), 32'h1, 1'b1);
    reg_write(addr_of("CD_ADDR"), 1 << const_of("CD_BANK_SHIFT"));
    reg_write(addr_of("CD_DATA"), 32'h1);

    $display("[%0d] bank writes refused until the new bank is active", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));
    reg_write(addr_of("CFG_MODE"), 1 << const_of("CFG_MODE_BANK_SHIFT"));
    reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    fork
      reg_write(addr_of("CMD"), const_of("CMD_APPLY_NOW"));
      begin
        int refused_cycles = 0;
        repeat (12) begin
          @(negedge clk);
          if (u_dut.u_regs.cd_locked) refused_cycles++;
        end
        if (refused_cycles == 0) fail("bank lock never seen after apply-now");
      end
    join
    reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_CD_WRITABLE"), const_of("STATUS_CD_WRITABLE"));
    reg_check(addr_of("IRQ_STATUS"), const_of("IRQ_CD_WRITABLE"), const_of("IRQ_CD_WRITABLE"));
  endtask

  // Cold start in order, then a timeout return and loss events
  task automatic test_cold();
    int order[$];
    int swaps;
    logic [3:0] last_state = ST_IDLE;
    $display("[%0d] cold start order", cyc);
    program_steps(4, 50);
    reg_write(addr_of("SEQ_STEP6"), {16'd400, 16'd4});
    fork
      begin
        reg_write(addr_of("CMD"), const_of("CMD_START"));
        acquire(0, 3, 1'b0);
      end
      begin
        repeat (600) begin
          @(negedge clk);
          if (u_dut.u_seq.seq_state != last_state) begin
            last_state = u_dut.u_seq.seq_state;
            order.push_back(last_state);
          end
        end
      end
    join_any
    wait_cycles(5);
    if (order.size() < 9) fail($sformatf("only %0d steps seen", order.size()));
    else
      for (int k = 0; k < 9; k++)
        if (order[k] != k + 1) fail($sformatf("step %0d was %0d", k, order[k]));
    if (!seq_tag[TAG_ALIGNED]) fail("tags not aligned in the locked step");

    $display("[%0d] timeout return from the frame step", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));
    reg_write(addr_of("CMD"), const_of("CMD_CNT_CLEAR"));
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    wait_cycles(900);
    reg_check(addr_of("MON_TIMEOUT"), m_timeouts);
    if (m_timeouts < 2) fail("frame step did not time out");

    $display("[%0d] range error and relock", cyc);
    acquire(3, 40, 1'b0);
    tim_range_err <= 1'b1;
    @(negedge clk);
    tim_range_err <= 1'b0;
    frm_locked <= 1'b0;
    wait_cycles(2);
    if (seq_tim_loop_en !== 1'b1 || seq_eq_mode !== EQ_MODE_HOLD) fail("range error did not return to TIM");
    frm_locked <= 1'b1;
    swaps = swap_cycles;
    acquire(0, 12, 1'b1);
    reg_check(addr_of("MON_RELOCK"), m_relocks);
    if (m_relocks < 1) fail("relocks not seen");
    if (swap_cycles - swaps != 1)
      fail($sformatf("swap found once, seq_eq_swap high for %0d cycles", swap_cycles - swaps));

    // Find the frame swapped again after a frame loss, which must swap the rows once more
    $display("[%0d] second swap after a frame loss", cyc);
    frm_lost <= 1'b1;
    frm_locked <= 1'b0;
    @(negedge clk);
    frm_lost <= 1'b0;
    swaps = swap_cycles;
    acquire(5, 20, 1'b1);
    if (swap_cycles - swaps != 1)
      fail($sformatf("second swap, seq_eq_swap high for %0d cycles", swap_cycles - swaps));

    $display("[%0d] alignment steps", cyc);
    frm_align_step <= 1'b1;
    frm_align_dir <= 1'b1;
    @(negedge clk);
    frm_align_step <= 1'b0;
    wait_cycles(20);
    reg_check(addr_of("MON_ALIGN"), 32'd1);
    reg_check(addr_of("MON_LOCK_LOSS"), m_lock_loss);
  endtask

  // Random traffic against the model
  task automatic test_random(input int cycles);
    logic [31:0] data, target;
    logic err;
    int pick;
    $display("[%0d] random traffic for %0d cycles", cyc, cycles);
    program_steps(3, 60);
    reg_write(addr_of("SEQ_STEP6"), {16'd300, 16'd2});
    reg_write(addr_of("SEQ_STEP8"), {16'd200, 16'd5});
    fork
      begin
        repeat (cycles) begin
          @(negedge clk);
          ing_valid <= ($urandom_range(999) != 0);
          tim_range_err <= ($urandom_range(1999) == 0);
          frm_found <= seq_frm_search && ($urandom_range(299) == 0);
          frm_offset <= ($urandom_range(2) == 0) ? 0 : $urandom;
          frm_sf_bidx <= $urandom;
          frm_swap <= $urandom;
          if ($urandom_range(29) == 0) frm_locked <= ~frm_locked;
          frm_lost <= ($urandom_range(2999) == 0);
          frm_align_step <= ($urandom_range(1499) == 0);
          frm_align_dir <= $urandom;
        end
      end
      begin
        reg_write(addr_of("CMD"), const_of("CMD_START"));
        repeat (cycles / 12) begin
          pick = $urandom_range(19);
          target = u_dut.u_seq.seq_sf + $urandom_range(3);
          if (pick < 5) apb_xfer(1'b1, addr_of("COMMIT_SF"), target, 4'hF, data, err);
          else if (pick < 6) apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_CANCEL"), 4'hF, data, err);
          else if (pick < 7) apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_APPLY_NOW"), 4'hF, data, err);
          else if (pick < 8) apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_START"), 4'hF, data, err);
          else if (pick < 9) begin
            if ($urandom_range(9) == 0) apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_STOP"), 4'hF, data, err);
            else apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_TIM_LOAD"), 4'hF, data, err);
          end else if (pick < 12) apb_xfer(1'b1, addr_of("CFG_EQ"), $urandom, 4'hF, data, err);
          else if (pick < 15) apb_xfer(1'b0, addr_of("COMMIT_STATUS"), 0, 4'h0, data, err);
          else random_step_access(pick < 18);
          if (pick < 9 && err !== m_expect_err)
            fail($sformatf("command %0d: PSLVERR %b, model %b", pick, err, m_expect_err));
          if (pick >= 9 && pick < 12 && err !== m_cmd_pend)
            fail($sformatf("shadow write PSLVERR %b with pending %b", err, m_cmd_pend));
        end
      end
    join
    ing_valid <= 1'b1;
    tim_range_err <= 1'b0;
    frm_lost <= 1'b0;
    frm_align_step <= 1'b0;

    // Stop the sequencer so that no event lands while the counters are read
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));
    reg_check(addr_of("MON_LOCK_LOSS"), m_lock_loss);
    reg_check(addr_of("MON_TIMEOUT"), m_timeouts);
    reg_check(addr_of("MON_ALIGN"), m_aligns);
    reg_check(addr_of("MON_RELOCK"), m_relocks);
    $display("[%0d] model: %0d lock losses, %0d timeouts, %0d alignment steps, %0d relocks", cyc,
             m_lock_loss, m_timeouts, m_aligns, m_relocks);
    $display("[%0d] model: %0d arms accepted, %0d stage events", cyc, m_arms, m_stages);
    $display("[%0d] model: %0d writes to the running step, %0d TIMEOUT and %0d DWELL %s", cyc,
             m_step_writes, m_timeout_cuts, m_dwell_cuts, "at or below its counter");
    $display("[%0d] model: %0d cycles with the step counter at its bound", cyc, m_bound_hits);
    if (m_arms == 0 || m_stages < 2 || m_timeouts == 0 || m_relocks == 0)
      fail("random traffic did not reach arms, stages, timeouts and relocks");
    if (m_timeout_cuts == 0 || m_dwell_cuts == 0)
      fail("random traffic never wrote DWELL or TIMEOUT below the step counter");
  endtask

  // Cut a running step with a random SEQ_STEPn write near its counter, then restore the step
  task automatic random_step_access(input logic write);
    logic [31:0] data;
    logic err;
    int step, dwell, timeout;
    if (!write) begin
      apb_xfer(1'b0, addr_of("SEQ_STATUS"), 0, 4'h0, data, err);
      if (err) fail("SEQ_STATUS read: unexpected PSLVERR");
      return;
    end

    // Write DWELL and TIMEOUT near the counter, mostly of the running step
    step = (m_state >= ST_CD && m_state <= ST_TRACK && $urandom_range(3) != 0) ? m_state :
        $urandom_range(8, 1);
    dwell = ($urandom_range(3) == 0) ? $urandom_range(40) : $urandom_range(6);
    timeout = ($urandom_range(1) == 0) ? $urandom_range(4) : m_cnt + $urandom_range(6);
    if (timeout > 16'hFFFF) timeout = 16'hFFFF;
    apb_xfer(1'b1, addr_of($sformatf("SEQ_STEP%0d", step)), {timeout[15:0], dwell[15:0]}, 4'hF,
             data, err);
    if (err) fail($sformatf("SEQ_STEP%0d write: unexpected PSLVERR", step));

    // Restore the step a few cycles later with a longer timeout, often in mid-step again.
    // A DWELL left above TIMEOUT would hold the sequencer in a loop of timeouts.
    wait_cycles($urandom_range(12));
    dwell = (step == ST_FRAME) ? 2 : (step == ST_TRACK) ? 5 : 3;
    timeout = ((step == ST_FRAME) ? 300 : (step == ST_TRACK) ? 200 : 60) + $urandom_range(40);
    apb_xfer(1'b1, addr_of($sformatf("SEQ_STEP%0d", step)), {timeout[15:0], dwell[15:0]}, 4'hF,
             data, err);
    if (err) fail($sformatf("SEQ_STEP%0d write: unexpected PSLVERR", step));
  endtask

  // Every way out of every step: STOP, each loss-of-lock event, the timeout and the alignment step
  localparam integer EV_STOP = 0;
  localparam integer EV_SIGNAL = 1;
  localparam integer EV_RANGE = 2;
  localparam integer EV_FRAME = 3;
  localparam integer EV_TIMEOUT = 4;
  localparam integer EV_ALIGN = 5;

  function automatic logic event_applies(input int step, input int kind);
    case (kind)
      EV_RANGE: return step >= ST_TIM;
      EV_FRAME: return step >= ST_ALIGN;
      EV_TIMEOUT: return step <= ST_TRACK;
      EV_ALIGN: return step >= ST_TRACK;
      default: return 1'b1;
    endcase
  endfunction

  // Expected return step of each exit
  function automatic int return_step(input int step, input int kind);
    case (kind)
      EV_STOP: return ST_IDLE;
      EV_SIGNAL: return ST_CD;
      EV_RANGE: return ST_TIM;
      EV_FRAME: return ST_FRAME;
      EV_ALIGN: return ST_TRACK;
      default:
      case (step)
        ST_CD, ST_TIM: return ST_CD;
        ST_ALIGN, ST_TRACK: return ST_FRAME;
        default: return ST_CMA;
      endcase
    endcase
  endfunction

  task automatic test_steps();
    int guard;
    int expected;
    int last_count;
    int cases = 0;
    logic [31:0] data;
    logic err;
    string names[6] = '{"STOP", "signal loss", "range error", "frame loss", "timeout", "alignment step"};

    // Refuse START given together with STOP
    $display("[%0d] START and STOP in one write", cyc);
    apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_START") | const_of("CMD_STOP"), 4'hF, data, err);
    if (err !== m_expect_err || err !== 1'b1) fail($sformatf("START with STOP: PSLVERR %b", err));
    wait_cycles(3);
    if (u_dut.u_seq.seq_state != ST_IDLE) fail("START with STOP left idle");

    for (int step = ST_CD; step <= ST_LOCKED; step++) begin
      for (int kind = EV_STOP; kind <= EV_ALIGN; kind++) begin
        if (!event_applies(step, kind)) continue;
        expected = return_step(step, kind);

        // Hold the step under test, or let it time out after 20 cycles
        program_steps(2, 2000);
        if (step <= ST_TRACK)
          reg_write(addr_of($sformatf("SEQ_STEP%0d", step)), (kind == EV_TIMEOUT) ? {16'd20, 16'd4000} :
                                                                                    {16'd4000, 16'd3000});
        frm_locked <= 1'b1;
        reg_write(addr_of("CMD"), const_of("CMD_START"));
        guard = 0;
        while (u_dut.u_seq.seq_state != step && guard < 5000) begin
          frm_found <= seq_frm_search && step > ST_FRAME;
          @(negedge clk);
          guard++;
        end
        frm_found <= 1'b0;
        if (guard >= 5000) begin
          fail($sformatf("step %0d never reached", step));
          continue;
        end

        // Raise the event for one cycle, or wait for the timeout
        wait_cycles(5);
        case (kind)
          EV_STOP: reg_write(addr_of("CMD"), const_of("CMD_STOP"));
          EV_TIMEOUT: begin
            guard = 0;
            last_count = u_dut.u_seq.step_cnt_q;
            while (u_dut.u_seq.seq_state == step && u_dut.u_seq.step_cnt_q >= last_count && guard < 100) begin
              last_count = u_dut.u_seq.step_cnt_q;
              @(negedge clk);
              guard++;
            end
          end
          default: begin
            ing_valid <= (kind != EV_SIGNAL);
            tim_range_err <= (kind == EV_RANGE);
            frm_lost <= (kind == EV_FRAME);
            frm_align_step <= (kind == EV_ALIGN);
            @(negedge clk);
            ing_valid <= 1'b1;
            tim_range_err <= 1'b0;
            frm_lost <= 1'b0;
            frm_align_step <= 1'b0;
          end
        endcase

        // Check the step and, where the event returns to its own step, the restart
        if (u_dut.u_seq.seq_state != expected)
          fail($sformatf("%s in step %0d went to %0d, expected %0d", names[kind], step,
                         u_dut.u_seq.seq_state, expected));
        else if (expected == step && u_dut.u_seq.step_cnt_q != 0)
          fail($sformatf("%s in step %0d did not restart it", names[kind], step));
        cases++;

        reg_write(addr_of("CMD"), const_of("CMD_STOP"));
        frm_locked <= 1'b0;
        wait_cycles(4);
      end
    end
    $display("[%0d] %0d step exits checked", cyc, cases);

    // Read the tap snapshot while the equalizer adapts in CMA
    program_steps(2, 2000);
    reg_write(addr_of("SEQ_STEP3"), {16'd4000, 16'd3000});
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    guard = 0;
    while (u_dut.u_seq.seq_state != ST_CMA && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 5000) fail("CMA never reached");
    reg_write(addr_of("EQ_TAP_ADDR"), 32'd5);
    reg_check(addr_of("EQ_TAP_DATA"), eq_tap_rdata);
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));

    // Slide one slip event across the cycle of a counter clear and of an interrupt clear
    meet_sweep(1'b0);
    meet_sweep(1'b1);

    // Slide a signal loss across the cycle of an arm, relocking before each arm
    $display("[%0d] signal loss across a commit arm", cyc);
    program_steps(2, 2000);
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    for (int offset = -3; offset <= 3; offset++) begin
      logic [31:0] target;
      int slot;
      acquire(0, 3, 1'b0);
      target = u_dut.u_seq.seq_sf + 2;
      fork
        apb_xfer(1'b1, addr_of("COMMIT_SF"), target, 4'hF, data, err);
        begin
          slot = cyc + 2 + offset;
          while (cyc < slot) @(negedge clk);
          ing_valid <= 1'b0;
          @(negedge clk);
          ing_valid <= 1'b1;
        end
      join
      if (err !== m_expect_err) fail($sformatf("arm with a loss %0d cycles away: PSLVERR %b", offset, err));
      wait_cycles(4);
    end
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));
  endtask

  // The C model checks every read, and the sweep must see the event on both sides of the clear
  task automatic meet_sweep(input logic irq_clear);
    logic [31:0] data;
    logic err;
    int seen_before = 0;
    int seen_after = 0;
    int slot;
    if (irq_clear) $display("[%0d] slip event across an IRQ_STATUS clear", cyc);
    else $display("[%0d] slip event across CMD.CNT_CLEAR", cyc);
    for (int offset = -3; offset <= 3; offset++) begin
      reg_write(addr_of("CMD"), const_of("CMD_CNT_CLEAR"));
      reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
      wait_cycles(3);
      fork
        if (irq_clear) apb_xfer(1'b1, addr_of("IRQ_STATUS"), const_of("IRQ_SLIP"), 4'hF, data, err);
        else apb_xfer(1'b1, addr_of("CMD"), const_of("CMD_CNT_CLEAR"), 4'hF, data, err);
        begin
          slot = cyc + 2 + offset;
          while (cyc < slot) @(negedge clk);
          frm_slip_count <= W_SLIP'(1);
          @(negedge clk);
          frm_slip_count <= '0;
        end
      join
      wait_cycles(4);
      if (irq_clear) reg_read(addr_of("IRQ_STATUS"), data);
      else reg_read(addr_of("MON_SLIP"), data);
      data = irq_clear ? (data & const_of("IRQ_SLIP")) : data;
      if (data != 0) seen_after++;
      else seen_before++;
    end
    if (seen_before == 0 || seen_after == 0)
      fail($sformatf("slip never on both sides of the clear (%0d cleared, %0d kept)", seen_before,
                     seen_after));
  endtask

  // Counters and EVM sums against sums kept here
  task automatic test_monitor();
    longint sum[4], done[4], pilot_sum[4], pilot_done[4], pilot_num, pilot_num_done;
    int sat[4], drops, slips, pilot_err, pilot_cnt, valid_cnt, intervals;
    logic [31:0] lo, hi;
    int interval = 37;
    string names[4] = '{"ERR_X", "ERR_Y", "REF_X", "REF_Y"};
    $display("[%0d] monitor counters", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_CNT_CLEAR"));
    reg_write(addr_of("MON_INTERVAL"), interval);
    wait_cycles(3);
    sat = '{0, 0, 0, 0};
    sum = '{0, 0, 0, 0};
    done = '{0, 0, 0, 0};
    pilot_sum = '{0, 0, 0, 0};
    pilot_done = '{0, 0, 0, 0};
    {pilot_num, pilot_num_done} = '0;
    {drops, slips, pilot_err, pilot_cnt, valid_cnt, intervals} = '0;
    for (int c = 0; c < 2000; c++) begin
      @(negedge clk);
      ing_sat <= $urandom;
      dmp_drop <= $urandom;
      frm_slip_count <= ($urandom_range(3) == 0) ? W_SLIP'($urandom_range((1 << W_SLIP) - 1)) : '0;
      frm_pilot_valid <= $urandom;
      frm_pilot_err <= $urandom;
      cpr_evm_valid <= $urandom;
      cpr_evm_err_x <= $urandom;
      cpr_evm_err_y <= $urandom;
      cpr_evm_ref_x <= 32'hFFFF_FF00 | $urandom_range(255);
      cpr_evm_ref_y <= $urandom_range(1000);
      frm_pevm_valid <= ($urandom_range(3) != 0);
      frm_pevm_corr_x <= $urandom;
      frm_pevm_corr_y <= W_PEVM_CORR'(-$urandom_range(4096));
      frm_pevm_pow_x <= $urandom;
      frm_pevm_pow_y <= {W_PEVM_POW{1'b1}};
      #1;
      for (int k = 0; k < 4; k++) sat[k] += ing_sat[k];
      drops += dmp_drop;
      slips += int'(frm_slip_count);
      if (frm_pilot_valid) begin
        pilot_err += frm_pilot_err;
        pilot_cnt++;
      end
      if (cpr_evm_valid) begin
        sum[0] += cpr_evm_err_x;
        sum[1] += cpr_evm_err_y;
        sum[2] += cpr_evm_ref_x;
        sum[3] += cpr_evm_ref_y;
        if (frm_pevm_valid) begin
          pilot_sum[0] += longint'($signed(frm_pevm_corr_x));
          pilot_sum[1] += longint'($signed(frm_pevm_corr_y));
          pilot_sum[2] += frm_pevm_pow_x;
          pilot_sum[3] += frm_pevm_pow_y;
          pilot_num += SUB_BLOCKS;
        end
        valid_cnt++;
        if (valid_cnt % interval == 0) begin
          intervals++;
          done = sum;
          sum = '{0, 0, 0, 0};
          pilot_done = pilot_sum;
          pilot_sum = '{0, 0, 0, 0};
          pilot_num_done = pilot_num;
          pilot_num = 0;
        end
      end
    end
    @(negedge clk);
    {ing_sat, dmp_drop, frm_slip_count, frm_pilot_valid, cpr_evm_valid, frm_pevm_valid} = '0;
    wait_cycles(4);
    for (int k = 0; k < 4; k++) reg_check(addr_of($sformatf("MON_SAT%0d", k)), sat[k]);
    reg_check(addr_of("MON_DROP"), drops);
    reg_check(addr_of("MON_SLIP"), slips);
    reg_check(addr_of("MON_PILOT_ERR"), pilot_err);
    reg_check(addr_of("MON_PILOT_CNT"), pilot_cnt);
    reg_check(addr_of("MON_EVM_COUNT"), intervals);
    $display("[%0d] %0d EVM intervals of %0d valid inputs", cyc, intervals, interval);
    for (int k = 0; k < 4; k++) begin
      reg_check(addr_of({"MON_EVM_", names[k], "_LO"}), done[k][31:0]);
      reg_check(addr_of({"MON_EVM_", names[k], "_HI"}), done[k][47:32]);
    end
    $display("[%0d] pilot sums of %0d pilots, correlation X %0d and Y %0d", cyc, pilot_num_done,
             pilot_done[0], pilot_done[1]);
    check_pilot_sums(pilot_num_done, pilot_done);

    $display("[%0d] counter clear", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_CNT_CLEAR"));
    reg_check(addr_of("MON_DROP"), 0);
    reg_check(addr_of("MON_SAT2"), 0);
    reg_check(addr_of("MON_EVM_COUNT"), 0);
  endtask

  // Pilot count and sums as software reads them, 48-bit X and Y halves sharing the high words
  task automatic check_pilot_sums(input longint number, input longint sums[4]);
    reg_check(addr_of("MON_PEVM_NUM"), number[31:0]);
    reg_check(addr_of("MON_PEVM_CORR_X_LO"), sums[0][31:0]);
    reg_check(addr_of("MON_PEVM_CORR_Y_LO"), sums[1][31:0]);
    reg_check(addr_of("MON_PEVM_CORR_HI"), {sums[1][47:32], sums[0][47:32]});
    reg_check(addr_of("MON_PEVM_POW_X_LO"), sums[2][31:0]);
    reg_check(addr_of("MON_PEVM_POW_Y_LO"), sums[3][31:0]);
    reg_check(addr_of("MON_PEVM_POW_HI"), {sums[3][47:32], sums[2][47:32]});
  endtask

  // EVM sums with an interval that closes exactly: fixed inputs
  task automatic test_evm_exact();
    longint pilot_sums[4];
    logic [31:0] lo;
    int interval = 50;
    $display("[%0d] exact EVM interval", cyc);
    reg_write(addr_of("MON_INTERVAL"), interval);
    wait_cycles(2);
    for (int k = 0; k < interval; k++) begin
      @(negedge clk);
      cpr_evm_valid <= 1'b1;
      cpr_evm_err_x <= 32'hFFFF_FFFF;
      cpr_evm_err_y <= k;
      cpr_evm_ref_x <= 32'h8000_0000;
      cpr_evm_ref_y <= 1;
      frm_pevm_valid <= (k != 7);
      frm_pevm_corr_x <= {1'b1, {(W_PEVM_CORR - 1) {1'b0}}};
      frm_pevm_corr_y <= W_PEVM_CORR'(k);
      frm_pevm_pow_x <= {W_PEVM_POW{1'b1}};
      frm_pevm_pow_y <= '0;
      @(negedge clk);
      cpr_evm_valid <= 1'b0;
      frm_pevm_valid <= 1'b1;
    end
    frm_pevm_valid <= 1'b0;
    wait_cycles(4);
    reg_check(addr_of("MON_EVM_ERR_X_LO"), 32'hFFFF_FFFF * interval);
    reg_check(addr_of("MON_EVM_ERR_X_HI"), (64'hFFFF_FFFF * interval) >> 32);
    reg_check(addr_of("MON_EVM_ERR_Y_LO"), interval * (interval - 1) / 2);
    reg_check(addr_of("MON_EVM_REF_X_HI"), (64'h8000_0000 * interval) >> 32);
    reg_check(addr_of("MON_EVM_REF_X_LO"), 32'd0);
    reg_check(addr_of("MON_EVM_REF_Y_LO"), interval);

    // One block of the interval carries no pilots
    pilot_sums[0] = -longint'(1 << (W_PEVM_CORR - 1)) * (interval - 1);
    pilot_sums[1] = longint'(interval * (interval - 1) / 2 - 7);
    pilot_sums[2] = longint'((1 << W_PEVM_POW) - 1) * (interval - 1);
    pilot_sums[3] = 0;
    check_pilot_sums(SUB_BLOCKS * (interval - 1), pilot_sums);
    reg_check(addr_of("IRQ_STATUS"), const_of("IRQ_EVM_READY"), const_of("IRQ_EVM_READY"));
  endtask

  // Interrupt follows status and enable
  task automatic test_irq();
    $display("[%0d] interrupt", cyc);
    reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    reg_write(addr_of("IRQ_ENABLE"), const_of("IRQ_SLIP"));
    wait_cycles(2);
    if (irq) fail("irq high with no enabled status");
    frm_slip_count <= W_SLIP'($urandom_range((1 << W_SLIP) - 1, 1));
    @(negedge clk);
    frm_slip_count <= '0;
    wait_cycles(4);
    if (!irq) fail("irq low after an enabled event");
    reg_write(addr_of("IRQ_STATUS"), const_of("IRQ_SLIP"));
    wait_cycles(2);
    if (irq) fail("irq stays high after clear");
  endtask

  // Core reset alone in mid-traffic, then an access in the first cycle
  task automatic test_reset_core();
    logic [31:0] data;
    logic err;
    int errors_seen = 0;
    $display("[%0d] core reset in mid-traffic", cyc);
    reg_write(addr_of("CFG_TIM"), 32'h0000_0303);
    reg_write(addr_of("IRQ_ENABLE"), 32'h0000_0FFF);
    fork
      begin
        for (int k = 0; k < 30; k++) begin
          apb_xfer(1'b1, addr_of("TIM_PHASE"), k, 4'hF, data, err);
          if (err) errors_seen++;
        end
      end
      begin
        wait_cycles(20);
        rst_n <= 1'b0;
        wait_cycles(5);
        rst_n <= 1'b1;
      end
    join
    if (errors_seen == 0) fail("no transfer ended with PSLVERR during the core reset");
    reg_check(addr_of("CFG_TIM"), const_of("CFG_TIM_RESET"));
    reg_check(addr_of("IRQ_ENABLE"), 32'd0);
    reg_check(addr_of("TIM_PHASE"), 29);

    // A refused transfer changes nothing, whichever cycle of the release it meets
    $display("[%0d] writes swept across the core reset release", cyc);
    for (int delay = 0; delay < 9; delay++) begin
      logic [31:0] phase;
      @(negedge clk);
      rst_n <= 1'b0;
      wait_cycles(5);
      rst_n <= 1'b1;
      wait_cycles(delay);
      apb_xfer(1'b1, addr_of("TIM_PHASE"), 32'h100 + delay, 4'hF, data, err);
      wait_cycles(6);
      reg_read(addr_of("TIM_PHASE"), phase);
      $display("[%0d] delay %0d: PSLVERR %b, register %h", cyc, delay, err, phase);
      if (err && phase !== 32'd0) fail($sformatf("refused write at delay %0d changed the register", delay));
      if (!err && phase !== 32'h100 + delay) fail($sformatf("accepted write at delay %0d lost", delay));
      if (delay == 0 && !err) fail("write during the reset was accepted");
      if (delay == 8 && err) fail("write after the reset was refused");
    end

    $display("[%0d] access in the first cycle after the core reset", cyc);
    @(negedge clk);
    rst_n <= 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    psel <= 1'b1;
    pwrite <= 1'b0;
    paddr <= addr_of("ID");
    @(negedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (!pready);
    if (!pslverr || prdata !== 0) fail("access in reset was not refused with PSLVERR and zero data");
    @(negedge clk);
    {psel, penable} = '0;
    wait_cycles(5);
    reg_check(addr_of("ID"), 32'h4D53_4C01);
  endtask

  // Bus reset alone with a commit pending, then an access in the first cycle
  task automatic test_reset_bus();
    logic [31:0] target;
    int ready_in_reset = 0;
    int written_in_reset = 0;
    $display("[%0d] bus reset with a commit pending", cyc);
    program_steps(3, 2000);
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    acquire(0, 7, 1'b0);
    reg_write(addr_of("CFG_FRQ"), 32'h0011_0A05);
    reg_write(addr_of("TIM_PHASE"), 32'h0000_4321);
    target = u_dut.u_seq.seq_sf + 2;
    reg_write(addr_of("COMMIT_SF"), target);
    fork
      begin
        @(negedge clk);
        apb_rst_n <= 1'b0;
        @(negedge clk);
        psel <= 1'b1;
        pwrite <= 1'b1;
        paddr <= addr_of("TIM_PHASE");
        pwdata <= 32'h0000_9999;
        pstrb <= 4'hF;
        @(negedge clk);
        penable <= 1'b1;
        wait_cycles(6);
        apb_rst_n <= 1'b1;
        do @(negedge clk); while (!pready);
        if (pslverr) fail("held write ended with PSLVERR after the bus reset");
        @(negedge clk);
        {psel, penable} = '0;
      end
      begin
        repeat (30) begin
          @(negedge clk);
          if (pready && (!bus_rst_n || bus_iso)) ready_in_reset++;
          if ((!bus_rst_n || bus_iso) && reg_tim_phase !== 16'h4321) written_in_reset++;
        end
      end
    join
    if (written_in_reset != 0) fail("the held write reached the register during the bus reset");
    if (reg_tim_phase !== 16'h9999) fail("the held write did not complete after the bus reset");
    if (ready_in_reset != 0) fail("PREADY high while the bus group was in reset");
    if (!seq_llr_en) fail("bus reset disturbed the locked receiver");
    if (!u_dut.u_seq.seq_pending) fail("bus reset dropped the pending commit");
    wait_position(target, 3);
    reg_check(addr_of("STG_FRQ"), 32'h0011_0A05);

    $display("[%0d] access in the first cycle after the bus reset", cyc);
    @(negedge clk);
    apb_rst_n <= 1'b0;
    wait_cycles(5);
    apb_rst_n <= 1'b1;
    psel <= 1'b1;
    pwrite <= 1'b0;
    paddr <= addr_of("TIM_PHASE");
    @(negedge clk);
    penable <= 1'b1;
    begin
      int waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!pready && waited < 50);
      if (!pready || pslverr || prdata !== 32'h9999)
        fail($sformatf("first access after bus reset: ready %b err %b data %h", pready, pslverr, prdata));
      $display("[%0d] first access after bus reset completed after %0d cycles", cyc, waited);
    end
    @(negedge clk);
    {psel, penable} = '0;
  endtask

  // -------------------------------------------------------------------
  // Requests that meet on one register or on the commit state
  // -------------------------------------------------------------------
  int event_cycle = -1;
  localparam integer CMA_TIMEOUT = 40;

  // Pulse a drop (kind 0) or an alignment step (kind 1) for the current cycle
  task automatic pulse_event(input int kind);
    event_cycle = cyc;
    if (kind == 0) dmp_drop <= 1'b1;
    else begin
      frm_align_step <= 1'b1;
      frm_align_dir <= 1'b0;
    end
    @(negedge clk);
    dmp_drop <= 1'b0;
    frm_align_step <= 1'b0;
  endtask

  // Write a register with an event offset cycles from the first access cycle a
  task automatic write_with_event(input logic [W_PADDR-1:0] addr, input logic [31:0] data,
                                  input int kind, input int offset);
    fork
      reg_write(addr, data);
      begin
        wait_cycles(2 + offset);
        pulse_event(kind);
      end
    join
    if (event_cycle - (last_core_cycle - 1) != offset)
      fail($sformatf("event planned at a + %0d came at a + %0d", offset,
                     event_cycle - (last_core_cycle - 1)));
  endtask

  // Record the first cycle of the last CMA entry
  int cma_entry = -1;
  always @(posedge clk) if (seq_eq_init === 1'b1) cma_entry <= cyc;

  // Arm delta cycles after the next CMA timeout still ahead, the loop restarting CMA every
  // CMA_TIMEOUT + 1 cycles
  task automatic arm_at_timeout(input int delta, output logic err);
    logic [31:0] data;
    int entry, guard = 0;
    entry = cma_entry;
    while (entry < 0 || entry + CMA_TIMEOUT + delta - 3 < cyc) begin
      @(negedge clk);
      entry = cma_entry;
      if (++guard > 4 * CMA_TIMEOUT) begin
        fail("CMA never restarted on its timeout");
        return;
      end
    end
    wait_cycles(entry + CMA_TIMEOUT + delta - 3 - cyc);
    apb_xfer(1'b1, addr_of("COMMIT_SF"), m_sf + 4, 4'hF, data, err);
    if (last_core_cycle != entry + CMA_TIMEOUT + delta)
      fail($sformatf("arm planned %0d cycles after the timeout came %0d after it", delta,
                     last_core_cycle - entry - CMA_TIMEOUT));
  endtask

  // Arm delta cycles after a frame found at lane 5, which re-phases the timer
  task automatic arm_at_rephase(input int delta, output logic err);
    logic [31:0] data;
    int found_cycle, guard = 0;
    while (seq_frm_search !== 1'b1) begin
      @(negedge clk);
      if (++guard > 5000) begin
        fail("sequencer never reached the frame step");
        return;
      end
    end
    wait_cycles(2);
    fork
      apb_xfer(1'b1, addr_of("COMMIT_SF"), m_sf + 4, 4'hF, data, err);
      begin
        wait_cycles(3 - delta);
        found_cycle = cyc;
        frm_found <= 1'b1;
        frm_offset <= 5;
        frm_sf_bidx <= 9;
        frm_swap <= 1'b0;
        @(negedge clk);
        frm_found <= 1'b0;
      end
    join
    if (last_core_cycle - found_cycle != delta)
      fail($sformatf("arm planned %0d cycles after the re-phase came %0d after it", delta,
                     last_core_cycle - found_cycle));
  endtask

  task automatic test_meet();
    logic [31:0] status, bit_mask, cancelled;
    logic err;
    string counter_name;
    program_steps(3, 2000);
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    acquire(0, 5, 1'b0);

    // Clear a sticky bit in the cycle its event loads
    for (int kind = 0; kind < 2; kind++) begin
      bit_mask = kind == 0 ? const_of("IRQ_DROP") : const_of("IRQ_ALIGN_STEP");
      if (kind == 0) counter_name = "MON_DROP";
      else counter_name = "MON_ALIGN";
      $display("[%0d] IRQ_STATUS clear against an event counted in %s", cyc, counter_name);
      for (int offset = -2; offset <= 2; offset++) begin
        pulse_event(kind);
        wait_cycles(6);
        reg_check(addr_of("IRQ_STATUS"), bit_mask, bit_mask);
        write_with_event(addr_of("IRQ_STATUS"), bit_mask, kind, offset);
        wait_cycles(4);
        reg_read(addr_of("IRQ_STATUS"), status);
        $display("[%0d] event at a + %0d: bit %0d after the clear, %0d expected", cyc, offset,
                 (status & bit_mask) != 0, offset >= 0);
        if (((status & bit_mask) != 0) != (offset >= 0))
          fail($sformatf("clear with the event at a + %0d leaves the bit %0d", offset,
                         (status & bit_mask) != 0));
      end
    end

    // Clear a counter in the cycle an event reaches it
    for (int kind = 0; kind < 2; kind++) begin
      if (kind == 0) counter_name = "MON_DROP";
      else counter_name = "MON_ALIGN";
      $display("[%0d] CNT_CLEAR against an event counted in %s", cyc, counter_name);
      for (int offset = -1; offset <= 3; offset++) begin
        pulse_event(kind);
        wait_cycles(6);
        reg_read(addr_of(counter_name), status);
        if (status == 0)
          fail($sformatf("%s did not count the event before the clear", counter_name));
        write_with_event(addr_of("CMD"), const_of("CMD_CNT_CLEAR"), kind, offset);
        wait_cycles(4);
        reg_read(addr_of(counter_name), status);
        $display("[%0d] event at a + %0d: %s reads %0d after the clear, %0d expected", cyc, offset,
                 counter_name, status, offset >= 2);
        if (status != (offset >= 2 ? 1 : 0))
          fail($sformatf("CNT_CLEAR with the event at a + %0d leaves %s at %0d", offset,
                         counter_name, status));
      end
    end

    // Restart CMA on its own timeout, entered through a loss of frame and a frame timeout
    $display("[%0d] arms against a sequencer timeout", cyc);
    cancelled = const_of("IRQ_COMMIT_CANCELLED");
    reg_write(addr_of("SEQ_STEP3"), {16'(CMA_TIMEOUT), 16'hFFFF});
    reg_write(addr_of("SEQ_STEP6"), {16'd8, 16'd0});
    frm_locked <= 1'b0;
    frm_lost <= 1'b1;
    @(negedge clk);
    frm_lost <= 1'b0;
    wait_cycles(20);
    if (seq_eq_mode !== EQ_MODE_CMA) fail("frame timeout did not return to CMA");

    // Arm in the timeout cycle
    reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    arm_at_timeout(0, err);
    if (!err) fail("arm in the cycle of a timeout accepted");
    reg_check(addr_of("COMMIT_STATUS"), 5 << const_of("STATUS_REFUSE_SHIFT"),
              32'h700 | const_of("STATUS_PENDING"));

    // Arm one cycle before, cancelled by the timeout
    arm_at_timeout(-1, err);
    if (err) fail("arm one cycle before a timeout refused");
    reg_check(addr_of("COMMIT_STATUS"), 0, const_of("STATUS_PENDING"));
    reg_check(addr_of("IRQ_STATUS"), cancelled, cancelled);

    // Arm one cycle after, still pending
    reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
    arm_at_timeout(1, err);
    if (err) fail("arm one cycle after a timeout refused");
    reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_PENDING"), const_of("STATUS_PENDING"));

    // Arm again in the next timeout cycle with the first arm still pending. The refusal list
    // puts the busy code ahead of the event code.
    arm_at_timeout(0, err);
    if (!err) fail("second arm in the cycle of a timeout accepted");
    reg_check(addr_of("COMMIT_STATUS"), 2 << const_of("STATUS_REFUSE_SHIFT"),
              32'h700 | const_of("STATUS_PENDING"));
    reg_check(addr_of("IRQ_STATUS"), cancelled, cancelled);

    // Arm against a re-phase of the timer by a frame found at a new lane
    $display("[%0d] arms against a timer re-phase", cyc);
    reg_write(addr_of("CMD"), const_of("CMD_STOP"));
    reg_write(addr_of("SEQ_STEP3"), {16'd2000, 16'd3});
    reg_write(addr_of("SEQ_STEP6"), {16'd2000, 16'd0});
    reg_write(addr_of("CMD"), const_of("CMD_START"));
    for (int delta = 0; delta >= -1; delta--) begin
      reg_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF);
      arm_at_rephase(delta, err);
      wait_cycles(3);
      if (delta == 0) begin
        if (!err) fail("arm in the cycle of a re-phase accepted");
        reg_check(addr_of("COMMIT_STATUS"), 5 << const_of("STATUS_REFUSE_SHIFT"),
                  32'h700 | const_of("STATUS_PENDING"));
      end else begin
        if (err) fail("arm one cycle before a re-phase refused");
        reg_check(addr_of("COMMIT_STATUS"), 0, const_of("STATUS_PENDING"));
        reg_check(addr_of("IRQ_STATUS"), cancelled, cancelled);
      end

      // Lose the frame again to return to the search
      frm_lost <= 1'b1;
      @(negedge clk);
      frm_lost <= 1'b0;
    end
  endtask

  // Reset the core with a commit pending, then with a commit staged
  task automatic test_reset_commit();
    logic [31:0] target;
    logic [31:0] busy;
    int commits, guard;
    busy = const_of("STATUS_PENDING") | const_of("STATUS_STAGED") | const_of("STATUS_TRAVEL");
    for (int phase = 0; phase < 2; phase++) begin
      program_steps(3, 2000);
      reg_write(addr_of("CMD"), const_of("CMD_START"));
      acquire(0, 7, 1'b0);
      reg_write(addr_of("CFG_FRQ"), 32'h0011_0A05);
      target = m_sf + 2;
      reg_write(addr_of("COMMIT_SF"), target);
      reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_PENDING"), const_of("STATUS_PENDING"));

      // Wait past the decision point for the staged case
      if (phase == 1) begin
        guard = 0;
        while (!(m_sf == target - 1 && m_bidx == DP_BIDX + 2)) begin
          @(negedge clk);
          if (++guard > 4 * B) begin
            fail("decision point never passed");
            break;
          end
        end
        reg_check(addr_of("COMMIT_STATUS"), const_of("STATUS_STAGED"), busy);
      end

      if (phase == 0)
        $display("[%0d] core reset with the commit for superframe %0d pending", cyc, target);
      else $display("[%0d] core reset with the commit for superframe %0d staged", cyc, target);
      @(negedge clk);
      rst_n <= 1'b0;
      wait_cycles(5);
      rst_n <= 1'b1;
      wait_cycles(8);

      // Check that no commit tag follows and every commit and setting register is at reset
      commits = 0;
      repeat (3 * B) begin
        @(negedge clk);
        if (seq_tag[TAG_COMMIT] === 1'b1) commits++;
      end
      if (commits != 0) fail($sformatf("%0d commit tags after a core reset", commits));
      reg_check(addr_of("COMMIT_STATUS"), 0, busy | const_of("STATUS_FIRST_LOCK"));
      reg_check(addr_of("COMMIT_SF"), 0);
      reg_check(addr_of("CFG_FRQ"), 32'h0003_0106);
      reg_check(addr_of("STG_FRQ"), 32'h0003_0106);
      reg_check(addr_of("IRQ_STATUS"), 0);
      if (reg_stg_cfg[CFG_FRQ_KC_LSB+:W_GAIN] !== 5'd6)
        fail("staged frequency gain on reg_stg_cfg not at its reset value");
      frm_locked <= 1'b0;
    end
  endtask

  // Find the first cycle from now in which seq_eq_mode shows the mode
  task automatic first_mode_cycle(input logic [1:0] mode, output int found);
    found = -1;
    for (int k = 0; k < 40 && found < 0; k++) begin
      @(negedge clk);
      if (seq_eq_mode === mode) found = cyc;
    end
  endtask

  // Write DWELL and TIMEOUT in mid-step, below the step counter
  task automatic test_step_write();
    int written, found;
    logic [31:0] data;
    program_steps(3, 2000);
    reg_write(addr_of("SEQ_STEP3"), 32'hFFFF_FFFF);
    reg_write(addr_of("SEQ_STEP4"), 32'hFFFF_FFFF);
    reg_write(addr_of("CMD"), const_of("CMD_CNT_CLEAR"));
    reg_write(addr_of("CMD"), const_of("CMD_START"));

    // Lower the CMA dwell below the counter, which ends CMA in the cycle after the write
    $display("[%0d] CMA dwell written below the step counter", cyc);
    while (seq_eq_mode !== EQ_MODE_CMA) @(negedge clk);
    wait_cycles(20);
    fork
      reg_write(addr_of("SEQ_STEP3"), {16'hFFFF, 16'd3});
      first_mode_cycle(EQ_MODE_RDE, found);
    join
    written = last_core_cycle;
    $display("[%0d] write in cycle %0d, RDE from cycle %0d, %0d expected", cyc, written, found,
             written + 2);
    if (found != written + 2)
      fail($sformatf("new dwell written in cycle %0d took RDE to cycle %0d", written, found));

    // Lower the RDE timeout below the counter, which ends RDE in the cycle after the write
    $display("[%0d] RDE timeout written below the step counter", cyc);
    wait_cycles(20);
    fork
      reg_write(addr_of("SEQ_STEP4"), {16'd5, 16'hFFFF});
      first_mode_cycle(EQ_MODE_CMA, found);
    join
    written = last_core_cycle;
    $display("[%0d] write in cycle %0d, CMA from cycle %0d, %0d expected", cyc, written, found,
             written + 2);
    if (found != written + 2)
      fail($sformatf("new timeout written in cycle %0d took CMA to cycle %0d", written, found));
    reg_read(addr_of("MON_TIMEOUT"), data);
    if (data != 1) fail($sformatf("MON_TIMEOUT reads %0d after one timeout", data));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$test$plusargs("no_cmodel")) cmodel = msl_ctrl_model_new(P);
    $display("[%0d] tb_ctrl test %s seed %0d, P = %0d, B = %0d", cyc, test_name, seed, P, B);
    reset_all();
    case (test_name)
      "regs": test_regs();
      "commit": test_commit();
      "cd_bank": test_cd_bank();
      "cold": test_cold();
      "random": test_random(30000);
      "steps": test_steps();
      "monitor": begin
        test_monitor();
        test_evm_exact();
        test_irq();
      end
      "reset_core": test_reset_core();
      "reset_bus": test_reset_bus();
      "meet": test_meet();
      "step_write": test_step_write();
      "reset_commit": test_reset_commit();
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(5);
    $display("[%0d] %0d cycles compared with the model", cyc, model_checks);
    if (model_checks == 0) fail("model never compared");
    if (cmodel != null) begin
      $display("[%0d] %0d cycles compared with the C model, %0d mismatches", cyc, cmodel_checks,
               cmodel_errors);
      if (cmodel_checks == 0) fail("C model never compared");
      errors += cmodel_errors;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
