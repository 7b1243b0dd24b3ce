// Control register file

module msl_regs (
    clk,
    rst_n,
    core_iso,
    bus_req,
    bus_req_write,
    bus_req_addr,
    bus_req_wdata,
    bus_req_strb,
    reg_rdata,
    reg_err,
    irq,
    reg_stg_cfg,
    reg_tim_delay,
    reg_tim_phase,
    reg_tim_load,
    reg_cd_wr_en,
    reg_cd_wr_bank,
    reg_cd_wr_addr,
    reg_cd_wr_data,
    reg_eq_snap,
    reg_eq_tap_addr,
    reg_frm_loss_n,
    reg_step_cfg,
    reg_cmd_start,
    reg_cmd_stop,
    reg_cmd_apply,
    reg_cmd_cancel,
    reg_cmd_arm,
    reg_cmd_arm_sf,
    reg_cnt_clear,
    reg_mon_interval,
    reg_mon_restart,
    tim_status,
    frq_est,
    cpr_phase_x,
    cpr_phase_y,
    eq_tap_rdata,
    cdc_bank_active,
    frm_locked,
    seq_refuse_start,
    seq_refuse_apply,
    seq_refuse_cancel,
    seq_refuse_arm,
    seq_stage,
    seq_pending,
    seq_staged,
    seq_travel,
    seq_first_lock,
    seq_refuse_code,
    seq_arm_sf,
    seq_sf,
    seq_tag,
    seq_state,
    seq_step_cycles,
    seq_eq_mode,
    seq_frq_mode,
    seq_tim_loop_en,
    seq_frm_search,
    seq_eq_swap,
    seq_llr_en,
    seq_cap_offset,
    seq_cap_swap,
    seq_cap_bidx,
    seq_evt_commit_done,
    seq_evt_refused,
    seq_evt_cancelled,
    seq_evt_locked,
    seq_evt_lock_lost,
    seq_evt_timeout,
    seq_evt_align,
    mon_rd_bus,
    mon_evt_slip,
    mon_evt_evm,
    mon_evt_drop,
    mon_evt_sat
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer STEPS = 8;
  localparam integer MON_WORDS = 28;
  localparam integer IRQ_BITS = 12;
  localparam integer W_INTERVAL = 24;
  localparam integer W_STEP = 4;
  localparam integer W_WORD = W_PADDR - 2;

  // Word addresses
  localparam [W_WORD-1:0] A_ID = 10'h000;
  localparam [W_WORD-1:0] A_BUILD = 10'h001;
  localparam [W_WORD-1:0] A_CMD = 10'h002;
  localparam [W_WORD-1:0] A_COMMIT_SF = 10'h003;
  localparam [W_WORD-1:0] A_COMMIT_STATUS = 10'h004;
  localparam [W_WORD-1:0] A_IRQ_STATUS = 10'h005;
  localparam [W_WORD-1:0] A_IRQ_ENABLE = 10'h006;
  localparam [W_WORD-1:0] A_SF_COUNT = 10'h007;
  localparam [W_WORD-1:0] A_TIMER = 10'h008;
  localparam [W_WORD-1:0] A_SEQ_STATUS = 10'h009;
  localparam [W_WORD-1:0] A_SEQ_STEP = 10'h010;
  localparam [W_WORD-1:0] A_TIM_DELAY = 10'h018;
  localparam [W_WORD-1:0] A_TIM_PHASE = 10'h019;
  localparam [W_WORD-1:0] A_FRM_LOSS = 10'h01A;
  localparam [W_WORD-1:0] A_CD_ADDR = 10'h01B;
  localparam [W_WORD-1:0] A_CD_DATA = 10'h01C;
  localparam [W_WORD-1:0] A_EQ_TAP_ADDR = 10'h01D;
  localparam [W_WORD-1:0] A_EQ_TAP_DATA = 10'h01E;
  localparam [W_WORD-1:0] A_MON_INTERVAL = 10'h01F;
  localparam [W_WORD-1:0] A_TIM_STATUS = 10'h020;
  localparam [W_WORD-1:0] A_FRQ_EST = 10'h021;
  localparam [W_WORD-1:0] A_CPR_PHASE = 10'h022;
  localparam [W_WORD-1:0] A_FRM_STATUS = 10'h023;
  localparam [W_WORD-1:0] A_MON = 10'h024;
  localparam [W_WORD-1:0] A_CFG = 10'h040;
  localparam [W_WORD-1:0] A_STG = 10'h080;
  localparam [W_WORD-1:0] A_STEP_END = 10'h018;
  localparam [W_WORD-1:0] A_MON_END = 10'h040;
  localparam [W_WORD-1:0] A_CFG_END = 10'h064;
  localparam [W_WORD-1:0] A_STG_END = 10'h0A4;
  localparam integer LABEL_WORDS = 20;
  localparam integer LABEL_TAIL = W_DMP_LABEL - 32 * (LABEL_WORDS - 1);
  localparam [5:0] IDX_NAMED_END = 6'd10;
  localparam [5:0] IDX_LABEL = 6'd16;
  localparam [5:0] IDX_LABEL_LAST = 6'd35;

  localparam [31:0] ID_VALUE = 32'h4D534C01;
  localparam [31:0] STEP_RESET = 32'hFFFF0100;
  localparam [3:0] FRM_LOSS_RESET = 4'd4;
  localparam [W_CFG-1:0] CFG_RESET =
      ({{(W_CFG - W_SHIFT) {1'b0}}, CFG_ING_DC_SHIFT_RESET} << CFG_ING_DC_SHIFT_LSB)
      | ({{(W_CFG - W_SHIFT) {1'b0}}, CFG_ING_GS_SHIFT_RESET} << CFG_ING_GS_SHIFT_LSB)
      | ({{(W_CFG - W_GAIN) {1'b0}}, CFG_TIM_KP_RESET} << CFG_TIM_KP_LSB)
      | ({{(W_CFG - W_GAIN) {1'b0}}, CFG_TIM_KI_RESET} << CFG_TIM_KI_LSB)
      | ({{(W_CFG - 4) {1'b0}}, CFG_EQ_MU_CMA_RESET} << CFG_EQ_MU_CMA_LSB)
      | ({{(W_CFG - 4) {1'b0}}, CFG_EQ_MU_RDE_RESET} << CFG_EQ_MU_RDE_LSB)
      | ({{(W_CFG - 4) {1'b0}}, CFG_EQ_MU_DD_RESET} << CFG_EQ_MU_DD_LSB)
      | ({{(W_CFG - W_GAIN) {1'b0}}, CFG_FRQ_KC_RESET} << CFG_FRQ_KC_LSB)
      | ({{(W_CFG - W_GAIN) {1'b0}}, CFG_FRQ_KP_RESET} << CFG_FRQ_KP_LSB)
      | ({{(W_CFG - W_GAIN) {1'b0}}, CFG_FRQ_KI_RESET} << CFG_FRQ_KI_LSB);
  localparam [W_STEP-1:0] STEP_IDLE = 4'd0;

  // Command bits
  localparam integer CMD_START = 0;
  localparam integer CMD_STOP = 1;
  localparam integer CMD_APPLY_NOW = 2;
  localparam integer CMD_CANCEL = 3;
  localparam integer CMD_TIM_LOAD = 4;
  localparam integer CMD_EQ_SNAP = 5;
  localparam integer CMD_CNT_CLEAR = 6;

  // Interrupt bits
  localparam integer IRQ_COMMIT_DONE = 0;
  localparam integer IRQ_COMMIT_REFUSED = 1;
  localparam integer IRQ_COMMIT_CANCELLED = 2;
  localparam integer IRQ_LOCKED = 3;
  localparam integer IRQ_LOCK_LOST = 4;
  localparam integer IRQ_TIMEOUT = 5;
  localparam integer IRQ_SLIP = 6;
  localparam integer IRQ_ALIGN_STEP = 7;
  localparam integer IRQ_CD_WRITABLE = 8;
  localparam integer IRQ_EVM_READY = 9;
  localparam integer IRQ_DROP = 10;
  localparam integer IRQ_ADC_SAT = 11;

  input wire clk;
  input wire rst_n;
  input wire core_iso;
  input wire bus_req;
  input wire bus_req_write;
  input wire [W_PADDR-1:0] bus_req_addr;
  input wire [31:0] bus_req_wdata;
  input wire [3:0] bus_req_strb;
  output reg [31:0] reg_rdata;
  output reg reg_err;
  output wire irq;
  output wire [W_CFG-1:0] reg_stg_cfg;
  output wire [W_TDLY-1:0] reg_tim_delay;
  output wire [W_TPH-1:0] reg_tim_phase;
  output wire reg_tim_load;
  output wire reg_cd_wr_en;
  output wire reg_cd_wr_bank;
  output wire [LOG2_NFFT-1:0] reg_cd_wr_addr;
  output wire [2*W_COEF-1:0] reg_cd_wr_data;
  output wire reg_eq_snap;
  output wire [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  output wire [3:0] reg_frm_loss_n;
  output wire [STEPS*32-1:0] reg_step_cfg;
  output wire reg_cmd_start;
  output wire reg_cmd_stop;
  output wire reg_cmd_apply;
  output wire reg_cmd_cancel;
  output wire reg_cmd_arm;
  output wire [W_SF-1:0] reg_cmd_arm_sf;
  output wire reg_cnt_clear;
  output wire [W_INTERVAL-1:0] reg_mon_interval;
  output wire reg_mon_restart;
  input wire [W_STATUS-1:0] tim_status;
  input wire [W_STATUS-1:0] frq_est;
  input wire [W_PH-1:0] cpr_phase_x;
  input wire [W_PH-1:0] cpr_phase_y;
  input wire [31:0] eq_tap_rdata;
  input wire cdc_bank_active;
  input wire frm_locked;
  input wire seq_refuse_start;
  input wire seq_refuse_apply;
  input wire seq_refuse_cancel;
  input wire seq_refuse_arm;
  input wire seq_stage;
  input wire seq_pending;
  input wire seq_staged;
  input wire seq_travel;
  input wire seq_first_lock;
  input wire [2:0] seq_refuse_code;
  input wire [W_SF-1:0] seq_arm_sf;
  input wire [W_SF-1:0] seq_sf;
  input wire [W_TAG-1:0] seq_tag;
  input wire [W_STEP-1:0] seq_state;
  input wire [15:0] seq_step_cycles;
  input wire [1:0] seq_eq_mode;
  input wire [1:0] seq_frq_mode;
  input wire seq_tim_loop_en;
  input wire seq_frm_search;
  input wire seq_eq_swap;
  input wire seq_llr_en;
  input wire [W_LANE-1:0] seq_cap_offset;
  input wire seq_cap_swap;
  input wire [W_BIDX-1:0] seq_cap_bidx;
  input wire seq_evt_commit_done;
  input wire seq_evt_refused;
  input wire seq_evt_cancelled;
  input wire seq_evt_locked;
  input wire seq_evt_lock_lost;
  input wire seq_evt_timeout;
  input wire seq_evt_align;
  input wire [MON_WORDS*32-1:0] mon_rd_bus;
  input wire mon_evt_slip;
  input wire mon_evt_evm;
  input wire mon_evt_drop;
  input wire mon_evt_sat;

  // Settings and direct registers
  reg [W_CFG-1:0] shd_cfg;
  reg [W_CFG-1:0] stg_cfg;
  reg [STEPS*32-1:0] step_cfg;
  reg [W_TDLY-1:0] tim_delay;
  reg [W_TPH-1:0] tim_phase;
  reg [3:0] frm_loss;
  reg [LOG2_NFFT-1:0] cd_addr;
  reg cd_bank;
  reg [W_EQ_TAPADDR-1:0] eq_tap_addr;
  reg [W_INTERVAL-1:0] mon_interval;
  reg [IRQ_BITS-1:0] irq_enable;
  reg [IRQ_BITS-1:0] irq_status;
  reg irq_q;
  reg cd_writable_q;

  // Command pulses
  reg tim_load_q;
  reg eq_snap_q;
  reg cd_wr_en_q;
  reg cd_wr_bank_q;
  reg [LOG2_NFFT-1:0] cd_wr_addr_q;
  reg [2*W_COEF-1:0] cd_wr_data_q;
  reg cnt_clear_q;
  reg mon_restart_q;

  // Field view of one shadow or staging word
  function [31:0] cfg_word;
    input [W_CFG-1:0] cfg;
    input [5:0] index;
    reg [1:0] lane;
    reg [4:0] word_index;
    begin
      cfg_word = 32'd0;
      case (index)
        6'd0: begin
          cfg_word[1:0] = cfg[CFG_FMT_LSB+:2];
          cfg_word[6:4] = cfg[CFG_CPR_A_LSB+:W_CPR_A];
          cfg_word[8]   = cfg[CFG_CD_BANK_LSB];
        end
        6'd1: begin
          cfg_word[3:0]  = cfg[CFG_ING_DC_SHIFT_LSB+:W_SHIFT];
          cfg_word[11:8] = cfg[CFG_ING_GS_SHIFT_LSB+:W_SHIFT];
        end
        6'd2, 6'd3, 6'd4, 6'd5: begin
          lane = index[1:0] - 2'd2;
          cfg_word[W_SKEW-1:0] = cfg[CFG_ING_SKEW_LSB+lane*W_SKEW+:W_SKEW];
        end
        6'd6: begin
          cfg_word[4:0]  = cfg[CFG_TIM_KP_LSB+:W_GAIN];
          cfg_word[12:8] = cfg[CFG_TIM_KI_LSB+:W_GAIN];
        end
        6'd7: begin
          cfg_word[3:0]   = cfg[CFG_EQ_MU_CMA_LSB+:4];
          cfg_word[11:8]  = cfg[CFG_EQ_MU_RDE_LSB+:4];
          cfg_word[19:16] = cfg[CFG_EQ_MU_DD_LSB+:4];
        end
        6'd8: begin
          cfg_word[4:0]   = cfg[CFG_FRQ_KC_LSB+:W_GAIN];
          cfg_word[12:8]  = cfg[CFG_FRQ_KP_LSB+:W_GAIN];
          cfg_word[20:16] = cfg[CFG_FRQ_KI_LSB+:W_GAIN];
        end
        6'd9: begin
          cfg_word[5:0]   = cfg[CFG_DMP_SCALE_LSB+:W_DMP_SCALE];
          cfg_word[13:8]  = cfg[CFG_DMP_SCALE_LSB+W_DMP_SCALE+:W_DMP_SCALE];
          cfg_word[21:16] = cfg[CFG_DMP_SCALE_LSB+2*W_DMP_SCALE+:W_DMP_SCALE];
          cfg_word[29:24] = cfg[CFG_DMP_SCALE_LSB+3*W_DMP_SCALE+:W_DMP_SCALE];
        end
        default: begin
          word_index = index[4:0] - 5'd16;
          if (index >= IDX_LABEL && index < IDX_LABEL_LAST) begin
            cfg_word = cfg[CFG_DMP_LABEL_LSB+word_index*32+:32];
          end else if (index == IDX_LABEL_LAST) begin
            cfg_word[LABEL_TAIL-1:0] = cfg[CFG_DMP_LABEL_LSB+32*(LABEL_WORDS-1)+:LABEL_TAIL];
          end
        end
      endcase
    end
  endfunction

  // Shadow set with one word replaced
  function [W_CFG-1:0] cfg_merge;
    input [W_CFG-1:0] cfg;
    input [5:0] index;
    input [31:0] word;
    reg [1:0] lane;
    reg [4:0] word_index;
    begin
      cfg_merge = cfg;
      case (index)
        6'd0: begin
          cfg_merge[CFG_FMT_LSB+:2] = word[1:0];
          cfg_merge[CFG_CPR_A_LSB+:W_CPR_A] = word[6:4];
          cfg_merge[CFG_CD_BANK_LSB] = word[8];
        end
        6'd1: begin
          cfg_merge[CFG_ING_DC_SHIFT_LSB+:W_SHIFT] = word[3:0];
          cfg_merge[CFG_ING_GS_SHIFT_LSB+:W_SHIFT] = word[11:8];
        end
        6'd2, 6'd3, 6'd4, 6'd5: begin
          lane = index[1:0] - 2'd2;
          cfg_merge[CFG_ING_SKEW_LSB+lane*W_SKEW+:W_SKEW] = word[W_SKEW-1:0];
        end
        6'd6: begin
          cfg_merge[CFG_TIM_KP_LSB+:W_GAIN] = word[4:0];
          cfg_merge[CFG_TIM_KI_LSB+:W_GAIN] = word[12:8];
        end
        6'd7: begin
          cfg_merge[CFG_EQ_MU_CMA_LSB+:4] = word[3:0];
          cfg_merge[CFG_EQ_MU_RDE_LSB+:4] = word[11:8];
          cfg_merge[CFG_EQ_MU_DD_LSB+:4]  = word[19:16];
        end
        6'd8: begin
          cfg_merge[CFG_FRQ_KC_LSB+:W_GAIN] = word[4:0];
          cfg_merge[CFG_FRQ_KP_LSB+:W_GAIN] = word[12:8];
          cfg_merge[CFG_FRQ_KI_LSB+:W_GAIN] = word[20:16];
        end
        6'd9: begin
          cfg_merge[CFG_DMP_SCALE_LSB+:W_DMP_SCALE] = word[5:0];
          cfg_merge[CFG_DMP_SCALE_LSB+W_DMP_SCALE+:W_DMP_SCALE] = word[13:8];
          cfg_merge[CFG_DMP_SCALE_LSB+2*W_DMP_SCALE+:W_DMP_SCALE] = word[21:16];
          cfg_merge[CFG_DMP_SCALE_LSB+3*W_DMP_SCALE+:W_DMP_SCALE] = word[29:24];
        end
        default: begin
          word_index = index[4:0] - 5'd16;
          if (index >= IDX_LABEL && index < IDX_LABEL_LAST) begin
            cfg_merge[CFG_DMP_LABEL_LSB+word_index*32+:32] = word;
          end else if (index == IDX_LABEL_LAST) begin
            cfg_merge[CFG_DMP_LABEL_LSB+32*(LABEL_WORDS-1)+:LABEL_TAIL] = word[LABEL_TAIL-1:0];
          end
        end
      endcase
    end
  endfunction

  // Decode the request
  wire access = bus_req & ~core_iso;
  wire write = access & bus_req_write;
  wire [W_WORD-1:0] word_addr = bus_req_addr[W_PADDR-1:2];
  wire aligned = (bus_req_addr[1:0] == 2'b00);
  wire full_strb = (bus_req_strb == 4'hF);
  wire [31:0] byte_mask = {
    {8{bus_req_strb[3]}}, {8{bus_req_strb[2]}}, {8{bus_req_strb[1]}}, {8{bus_req_strb[0]}}
  };
  wire [31:0] wdata = bus_req_wdata & byte_mask;

  wire in_cfg = (word_addr >= A_CFG) && (word_addr < A_CFG_END);
  wire in_stg = (word_addr >= A_STG) && (word_addr < A_STG_END);
  wire [5:0] cfg_index = word_addr[5:0];
  wire cfg_used = (cfg_index < IDX_NAMED_END) || (cfg_index >= IDX_LABEL);
  wire in_step = (word_addr >= A_SEQ_STEP) && (word_addr < A_STEP_END);
  wire [2:0] step_index = word_addr[2:0];
  wire in_mon = (word_addr >= A_MON) && (word_addr < A_MON_END);
  wire [W_WORD-1:0] mon_index = word_addr - A_MON;

  // Shadow write value and its checks
  wire [31:0] shd_old = cfg_word(shd_cfg, cfg_index);
  wire [31:0] shd_new = (shd_old & ~byte_mask) | wdata;
  wire [1:0] shd_new_fmt = shd_new[1:0];
  wire [W_CFG-1:0] shd_merged = cfg_merge(shd_cfg, cfg_index, shd_new);
  wire [31:0] stg_old = cfg_word(stg_cfg, cfg_index);
  wire fmt_ok = (cfg_index != 6'd0) || FMT_SUPPORT[shd_new_fmt];

  // Command requests
  wire cmd_write = write && aligned && word_addr == A_CMD;
  wire arm_write = write && aligned && word_addr == A_COMMIT_SF && full_strb;
  wire cd_data_write = write && aligned && word_addr == A_CD_DATA;
  wire cd_locked = seq_pending | (stg_cfg[CFG_CD_BANK_LSB] != cdc_bank_active);
  wire cd_bank_busy = (cd_bank == cdc_bank_active) && (seq_state != STEP_IDLE);
  wire cd_refused = cd_locked | cd_bank_busy | ~full_strb;
  wire cmd_refused = (wdata[CMD_START] & seq_refuse_start) |
      (wdata[CMD_APPLY_NOW] & seq_refuse_apply) | (wdata[CMD_CANCEL] & seq_refuse_cancel);

  assign reg_cmd_start = cmd_write & wdata[CMD_START];
  assign reg_cmd_stop = cmd_write & wdata[CMD_STOP];
  assign reg_cmd_apply = cmd_write & wdata[CMD_APPLY_NOW];
  assign reg_cmd_cancel = cmd_write & wdata[CMD_CANCEL];
  assign reg_cmd_arm = arm_write;
  assign reg_cmd_arm_sf = bus_req_wdata;

  // Classify the access
  reg mapped;
  reg read_only;
  reg write_refused;
  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    write_refused = 1'b0;
    if (!aligned) begin
      mapped = 1'b0;
    end else if (in_cfg) begin
      mapped = cfg_used;
      write_refused = seq_pending | ~fmt_ok;
    end else if (in_stg) begin
      mapped = cfg_used;
      read_only = 1'b1;
    end else if (in_step || in_mon) begin
      read_only = in_mon;
    end else begin
      case (word_addr)
        A_ID, A_BUILD, A_COMMIT_STATUS, A_SF_COUNT, A_TIMER, A_SEQ_STATUS: read_only = 1'b1;
        A_EQ_TAP_DATA, A_TIM_STATUS, A_FRQ_EST, A_CPR_PHASE, A_FRM_STATUS: read_only = 1'b1;
        A_CMD: write_refused = cmd_refused;
        A_COMMIT_SF: write_refused = ~full_strb | seq_refuse_arm;
        A_CD_DATA: write_refused = cd_refused;
        A_IRQ_STATUS, A_IRQ_ENABLE, A_TIM_DELAY, A_TIM_PHASE, A_FRM_LOSS: ;
        A_CD_ADDR, A_EQ_TAP_ADDR, A_MON_INTERVAL: ;
        default: mapped = 1'b0;
      endcase
    end
  end

  wire write_ok = write & mapped & ~read_only & ~write_refused;

  // Read multiplexer
  always @(*) begin
    reg_rdata = 32'd0;
    if (!aligned) begin
      reg_rdata = 32'd0;
    end else if (in_cfg) begin
      reg_rdata = shd_old;
    end else if (in_stg) begin
      reg_rdata = stg_old;
    end else if (in_step) begin
      reg_rdata = step_cfg[{step_index, 5'd0}+:32];
    end else if (in_mon) begin
      reg_rdata = mon_rd_bus[mon_index*32+:32];
    end else begin
      case (word_addr)
        A_ID: reg_rdata = ID_VALUE;
        A_BUILD: begin
          reg_rdata[7:0]   = P[7:0];
          reg_rdata[11:8]  = EQ_TAPS[3:0];
          reg_rdata[15:12] = CPR_W[3:0];
          reg_rdata[19:16] = FMT_SUPPORT;
        end
        A_COMMIT_SF: reg_rdata = seq_arm_sf;
        A_COMMIT_STATUS: begin
          reg_rdata[0] = seq_pending;
          reg_rdata[1] = seq_staged;
          reg_rdata[2] = seq_travel;
          reg_rdata[3] = ~cd_locked;
          reg_rdata[4] = seq_first_lock;
          reg_rdata[5] = seq_tag[TAG_EPOCH];
          reg_rdata[6] = cdc_bank_active;
          reg_rdata[10:8] = seq_refuse_code;
        end
        A_IRQ_STATUS: reg_rdata[IRQ_BITS-1:0] = irq_status;
        A_IRQ_ENABLE: reg_rdata[IRQ_BITS-1:0] = irq_enable;
        A_SF_COUNT: reg_rdata = seq_sf;
        A_TIMER: begin
          reg_rdata[7:0] = seq_tag[TAG_BIDX_LSB+:W_BIDX];
          reg_rdata[8]   = seq_tag[TAG_ALIGNED];
        end
        A_SEQ_STATUS: begin
          reg_rdata[3:0] = seq_state;
          reg_rdata[5:4] = seq_eq_mode;
          reg_rdata[7:6] = seq_frq_mode;
          reg_rdata[8] = seq_tim_loop_en;
          reg_rdata[9] = seq_frm_search;
          reg_rdata[10] = seq_eq_swap;
          reg_rdata[11] = seq_llr_en;
          reg_rdata[31:16] = seq_step_cycles;
        end
        A_TIM_DELAY: reg_rdata[W_TDLY-1:0] = tim_delay;
        A_TIM_PHASE: reg_rdata[W_TPH-1:0] = tim_phase;
        A_FRM_LOSS: reg_rdata[3:0] = frm_loss;
        A_CD_ADDR: begin
          reg_rdata[LOG2_NFFT-1:0] = cd_addr;
          reg_rdata[16] = cd_bank;
        end
        A_EQ_TAP_ADDR: reg_rdata[W_EQ_TAPADDR-1:0] = eq_tap_addr;
        A_EQ_TAP_DATA: reg_rdata = eq_tap_rdata;
        A_MON_INTERVAL: reg_rdata[W_INTERVAL-1:0] = mon_interval;
        A_TIM_STATUS: reg_rdata = tim_status;
        A_FRQ_EST: reg_rdata = frq_est;
        A_CPR_PHASE: reg_rdata = {cpr_phase_y, cpr_phase_x};
        A_FRM_STATUS: begin
          reg_rdata[0] = frm_locked;
          reg_rdata[8+:W_LANE] = seq_cap_offset;
          reg_rdata[16] = seq_cap_swap;
          reg_rdata[24+:W_BIDX] = seq_cap_bidx;
        end
        default: reg_rdata = 32'd0;
      endcase
    end
  end

  always @(*) begin
    reg_err = bus_req & (~mapped | (bus_req_write & (read_only | write_refused)));
  end

  // Shadow and staging sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_cfg <= CFG_RESET;
      stg_cfg <= CFG_RESET;
    end else begin
      if (write_ok && in_cfg) begin
        shd_cfg <= shd_merged;
      end
      if (seq_stage) begin
        stg_cfg <= shd_cfg;
      end
    end
  end

  // Direct registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_cfg <= {STEPS{STEP_RESET}};
      tim_delay <= {W_TDLY{1'b0}};
      tim_phase <= {W_TPH{1'b0}};
      frm_loss <= FRM_LOSS_RESET;
      cd_addr <= {LOG2_NFFT{1'b0}};
      cd_bank <= 1'b0;
      eq_tap_addr <= {W_EQ_TAPADDR{1'b0}};
      mon_interval <= {W_INTERVAL{1'b0}};
      irq_enable <= {IRQ_BITS{1'b0}};
    end else if (write_ok) begin
      if (in_step) begin
        step_cfg[{step_index, 5'd0}+:32] <= (step_cfg[{step_index, 5'd0}+:32] & ~byte_mask) | wdata;
      end
      case (word_addr)
        A_TIM_DELAY: tim_delay <= (tim_delay & ~byte_mask[W_TDLY-1:0]) | wdata[W_TDLY-1:0];
        A_TIM_PHASE: tim_phase <= (tim_phase & ~byte_mask[W_TPH-1:0]) | wdata[W_TPH-1:0];
        A_FRM_LOSS: if (bus_req_strb[0]) frm_loss <= wdata[3:0];
        A_CD_ADDR: begin
          cd_addr <= (cd_addr & ~byte_mask[LOG2_NFFT-1:0]) | wdata[LOG2_NFFT-1:0];
          if (bus_req_strb[2]) cd_bank <= wdata[16];
        end
        A_CD_DATA: cd_addr <= cd_addr + 1'b1;
        A_EQ_TAP_ADDR: if (bus_req_strb[0]) eq_tap_addr <= wdata[W_EQ_TAPADDR-1:0];
        A_MON_INTERVAL: begin
          mon_interval <= (mon_interval & ~byte_mask[W_INTERVAL-1:0]) | wdata[W_INTERVAL-1:0];
        end
        A_IRQ_ENABLE: irq_enable <= (irq_enable & ~byte_mask[IRQ_BITS-1:0]) | wdata[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  // Command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_load_q <= 1'b0;
      eq_snap_q <= 1'b0;
      cnt_clear_q <= 1'b0;
      mon_restart_q <= 1'b0;
      cd_wr_en_q <= 1'b0;
      cd_wr_bank_q <= 1'b0;
      cd_wr_addr_q <= {LOG2_NFFT{1'b0}};
      cd_wr_data_q <= {2 * W_COEF{1'b0}};
    end else begin
      tim_load_q <= cmd_write & wdata[CMD_TIM_LOAD];
      eq_snap_q <= cmd_write & wdata[CMD_EQ_SNAP];
      cnt_clear_q <= cmd_write & wdata[CMD_CNT_CLEAR];
      mon_restart_q <= write_ok && word_addr == A_MON_INTERVAL;
      cd_wr_en_q <= cd_data_write & ~cd_refused;
      if (cd_data_write && !cd_refused) begin
        cd_wr_bank_q <= cd_bank;
        cd_wr_addr_q <= cd_addr;
        cd_wr_data_q <= bus_req_wdata;
      end
    end
  end

  // Sticky status and interrupt
  wire cd_writable = ~cd_locked;
  wire [IRQ_BITS-1:0] irq_set;
  assign irq_set[IRQ_COMMIT_DONE] = seq_evt_commit_done;
  assign irq_set[IRQ_COMMIT_REFUSED] = seq_evt_refused;
  assign irq_set[IRQ_COMMIT_CANCELLED] = seq_evt_cancelled;
  assign irq_set[IRQ_LOCKED] = seq_evt_locked;
  assign irq_set[IRQ_LOCK_LOST] = seq_evt_lock_lost;
  assign irq_set[IRQ_TIMEOUT] = seq_evt_timeout;
  assign irq_set[IRQ_SLIP] = mon_evt_slip;
  assign irq_set[IRQ_ALIGN_STEP] = seq_evt_align;
  assign irq_set[IRQ_CD_WRITABLE] = cd_writable & ~cd_writable_q;
  assign irq_set[IRQ_EVM_READY] = mon_evt_evm;
  assign irq_set[IRQ_DROP] = mon_evt_drop;
  assign irq_set[IRQ_ADC_SAT] = mon_evt_sat;

  wire [IRQ_BITS-1:0] irq_clear =
      (write_ok && word_addr == A_IRQ_STATUS) ? wdata[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_BITS{1'b0}};
      irq_q <= 1'b0;
      cd_writable_q <= 1'b1;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_q <= |(irq_status & irq_enable);
      cd_writable_q <= cd_writable;
    end
  end

  assign irq = irq_q;
  assign reg_stg_cfg = stg_cfg;
  assign reg_step_cfg = step_cfg;
  assign reg_tim_delay = tim_delay;
  assign reg_tim_phase = tim_phase;
  assign reg_tim_load = tim_load_q;
  assign reg_cd_wr_en = cd_wr_en_q;
  assign reg_cd_wr_bank = cd_wr_bank_q;
  assign reg_cd_wr_addr = cd_wr_addr_q;
  assign reg_cd_wr_data = cd_wr_data_q;
  assign reg_eq_snap = eq_snap_q;
  assign reg_eq_tap_addr = eq_tap_addr;
  assign reg_frm_loss_n = frm_loss;
  assign reg_cnt_clear = cnt_clear_q;
  assign reg_mon_interval = mon_interval;
  assign reg_mon_restart = mon_restart_q;

endmodule
