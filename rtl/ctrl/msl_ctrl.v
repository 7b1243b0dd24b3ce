// Control unit

module msl_ctrl (
    clk,
    core_rst_n,
    core_iso,
    bus_rst_n,
    bus_iso,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    reg_stg_cfg,
    seq_ing_apply,
    seq_tim_apply,
    seq_tag,
    seq_tim_loop_en,
    seq_delay_adj,
    seq_delay_adj_en,
    reg_tim_delay,
    reg_tim_phase,
    reg_tim_load,
    reg_cd_wr_en,
    reg_cd_wr_bank,
    reg_cd_wr_addr,
    reg_cd_wr_data,
    seq_eq_mode,
    seq_eq_init,
    seq_eq_swap,
    reg_eq_snap,
    reg_eq_tap_addr,
    seq_frq_mode,
    seq_frm_search,
    reg_frm_loss_n,
    seq_llr_en,
    ing_valid,
    ing_sat,
    tim_range_err,
    tim_status,
    cdc_bank_active,
    eq_tap_rdata,
    frq_est,
    cpr_evm_err_x,
    cpr_evm_err_y,
    cpr_evm_ref_x,
    cpr_evm_ref_y,
    cpr_evm_valid,
    cpr_phase_x,
    cpr_phase_y,
    frm_found,
    frm_offset,
    frm_sf_bidx,
    frm_swap,
    frm_locked,
    frm_lost,
    frm_slip_count,
    frm_align_step,
    frm_align_dir,
    frm_pilot_err,
    frm_pilot_valid,
    frm_pevm_corr_x,
    frm_pevm_corr_y,
    frm_pevm_pow_x,
    frm_pevm_pow_y,
    frm_pevm_valid,
    dmp_drop
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  input wire clk;
  input wire core_rst_n;
  input wire core_iso;
  input wire bus_rst_n;
  input wire bus_iso;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [W_PADDR-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire [W_CFG-1:0] reg_stg_cfg;
  output wire seq_ing_apply;
  output wire seq_tim_apply;
  output wire [W_TAG-1:0] seq_tag;
  output wire seq_tim_loop_en;
  output wire [W_TDLY-1:0] seq_delay_adj;
  output wire seq_delay_adj_en;
  output wire [W_TDLY-1:0] reg_tim_delay;
  output wire [W_TPH-1:0] reg_tim_phase;
  output wire reg_tim_load;
  output wire reg_cd_wr_en;
  output wire reg_cd_wr_bank;
  output wire [LOG2_NFFT-1:0] reg_cd_wr_addr;
  output wire [2*W_COEF-1:0] reg_cd_wr_data;
  output wire [1:0] seq_eq_mode;
  output wire seq_eq_init;
  output wire seq_eq_swap;
  output wire reg_eq_snap;
  output wire [W_EQ_TAPADDR-1:0] reg_eq_tap_addr;
  output wire [1:0] seq_frq_mode;
  output wire seq_frm_search;
  output wire [3:0] reg_frm_loss_n;
  output wire seq_llr_en;
  input wire ing_valid;
  input wire [3:0] ing_sat;
  input wire tim_range_err;
  input wire [W_STATUS-1:0] tim_status;
  input wire cdc_bank_active;
  input wire [31:0] eq_tap_rdata;
  input wire [W_STATUS-1:0] frq_est;
  input wire [W_EVM-1:0] cpr_evm_err_x;
  input wire [W_EVM-1:0] cpr_evm_err_y;
  input wire [W_EVM-1:0] cpr_evm_ref_x;
  input wire [W_EVM-1:0] cpr_evm_ref_y;
  input wire cpr_evm_valid;
  input wire [W_PH-1:0] cpr_phase_x;
  input wire [W_PH-1:0] cpr_phase_y;
  input wire frm_found;
  input wire [W_LANE-1:0] frm_offset;
  input wire [W_BIDX-1:0] frm_sf_bidx;
  input wire frm_swap;
  input wire frm_locked;
  input wire frm_lost;
  input wire [W_SLIP-1:0] frm_slip_count;
  input wire frm_align_step;
  input wire frm_align_dir;
  input wire [W_PERR-1:0] frm_pilot_err;
  input wire frm_pilot_valid;
  input wire [W_PEVM_CORR-1:0] frm_pevm_corr_x;
  input wire [W_PEVM_CORR-1:0] frm_pevm_corr_y;
  input wire [W_PEVM_POW-1:0] frm_pevm_pow_x;
  input wire [W_PEVM_POW-1:0] frm_pevm_pow_y;
  input wire frm_pevm_valid;
  input wire dmp_drop;

  localparam integer STEPS = 8;
  localparam integer MON_WORDS = 28;
  localparam integer W_INTERVAL = 24;

  // APB request and response
  wire                    bus_req;
  wire                    bus_req_write;
  wire [     W_PADDR-1:0] bus_req_addr;
  wire [            31:0] bus_req_wdata;
  wire [             3:0] bus_req_strb;
  wire [            31:0] reg_rdata;
  wire                    reg_err;

  // Register file to sequencer and monitor
  wire [    STEPS*32-1:0] reg_step_cfg;
  wire                    reg_cmd_start;
  wire                    reg_cmd_stop;
  wire                    reg_cmd_apply;
  wire                    reg_cmd_cancel;
  wire                    reg_cmd_arm;
  wire [        W_SF-1:0] reg_cmd_arm_sf;
  wire                    reg_cnt_clear;
  wire [  W_INTERVAL-1:0] reg_mon_interval;
  wire                    reg_mon_restart;

  // Sequencer status
  wire                    seq_refuse_start;
  wire                    seq_refuse_apply;
  wire                    seq_refuse_cancel;
  wire                    seq_refuse_arm;
  wire                    seq_stage;
  wire                    seq_pending;
  wire                    seq_staged;
  wire                    seq_travel;
  wire                    seq_first_lock;
  wire [             2:0] seq_refuse_code;
  wire [        W_SF-1:0] seq_arm_sf;
  wire [        W_SF-1:0] seq_sf;
  wire [             3:0] seq_state;
  wire [            15:0] seq_step_cycles;
  wire [      W_LANE-1:0] seq_cap_offset;
  wire                    seq_cap_swap;
  wire [      W_BIDX-1:0] seq_cap_bidx;
  wire                    seq_evt_commit_done;
  wire                    seq_evt_refused;
  wire                    seq_evt_cancelled;
  wire                    seq_evt_locked;
  wire                    seq_evt_lock_lost;
  wire                    seq_evt_timeout;
  wire                    seq_evt_align;

  // Monitor results
  wire [MON_WORDS*32-1:0] mon_rd_bus;
  wire                    mon_evt_slip;
  wire                    mon_evt_evm;
  wire                    mon_evt_drop;
  wire                    mon_evt_sat;

  // Bus group
  msl_regs_apb u_apb (
      .clk          (clk),
      .bus_rst_n    (bus_rst_n),
      .bus_iso      (bus_iso),
      .core_iso     (core_iso),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .bus_req      (bus_req),
      .bus_req_write(bus_req_write),
      .bus_req_addr (bus_req_addr),
      .bus_req_wdata(bus_req_wdata),
      .bus_req_strb (bus_req_strb),
      .reg_rdata    (reg_rdata),
      .reg_err      (reg_err)
  );

  // Core group
  msl_regs u_regs (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .core_iso           (core_iso),
      .bus_req            (bus_req),
      .bus_req_write      (bus_req_write),
      .bus_req_addr       (bus_req_addr),
      .bus_req_wdata      (bus_req_wdata),
      .bus_req_strb       (bus_req_strb),
      .reg_rdata          (reg_rdata),
      .reg_err            (reg_err),
      .irq                (irq),
      .reg_stg_cfg        (reg_stg_cfg),
      .reg_tim_delay      (reg_tim_delay),
      .reg_tim_phase      (reg_tim_phase),
      .reg_tim_load       (reg_tim_load),
      .reg_cd_wr_en       (reg_cd_wr_en),
      .reg_cd_wr_bank     (reg_cd_wr_bank),
      .reg_cd_wr_addr     (reg_cd_wr_addr),
      .reg_cd_wr_data     (reg_cd_wr_data),
      .reg_eq_snap        (reg_eq_snap),
      .reg_eq_tap_addr    (reg_eq_tap_addr),
      .reg_frm_loss_n     (reg_frm_loss_n),
      .reg_step_cfg       (reg_step_cfg),
      .reg_cmd_start      (reg_cmd_start),
      .reg_cmd_stop       (reg_cmd_stop),
      .reg_cmd_apply      (reg_cmd_apply),
      .reg_cmd_cancel     (reg_cmd_cancel),
      .reg_cmd_arm        (reg_cmd_arm),
      .reg_cmd_arm_sf     (reg_cmd_arm_sf),
      .reg_cnt_clear      (reg_cnt_clear),
      .reg_mon_interval   (reg_mon_interval),
      .reg_mon_restart    (reg_mon_restart),
      .tim_status         (tim_status),
      .frq_est            (frq_est),
      .cpr_phase_x        (cpr_phase_x),
      .cpr_phase_y        (cpr_phase_y),
      .eq_tap_rdata       (eq_tap_rdata),
      .cdc_bank_active    (cdc_bank_active),
      .frm_locked         (frm_locked),
      .seq_refuse_start   (seq_refuse_start),
      .seq_refuse_apply   (seq_refuse_apply),
      .seq_refuse_cancel  (seq_refuse_cancel),
      .seq_refuse_arm     (seq_refuse_arm),
      .seq_stage          (seq_stage),
      .seq_pending        (seq_pending),
      .seq_staged         (seq_staged),
      .seq_travel         (seq_travel),
      .seq_first_lock     (seq_first_lock),
      .seq_refuse_code    (seq_refuse_code),
      .seq_arm_sf         (seq_arm_sf),
      .seq_sf             (seq_sf),
      .seq_tag            (seq_tag),
      .seq_state          (seq_state),
      .seq_step_cycles    (seq_step_cycles),
      .seq_eq_mode        (seq_eq_mode),
      .seq_frq_mode       (seq_frq_mode),
      .seq_tim_loop_en    (seq_tim_loop_en),
      .seq_frm_search     (seq_frm_search),
      .seq_eq_swap        (seq_eq_swap),
      .seq_llr_en         (seq_llr_en),
      .seq_cap_offset     (seq_cap_offset),
      .seq_cap_swap       (seq_cap_swap),
      .seq_cap_bidx       (seq_cap_bidx),
      .seq_evt_commit_done(seq_evt_commit_done),
      .seq_evt_refused    (seq_evt_refused),
      .seq_evt_cancelled  (seq_evt_cancelled),
      .seq_evt_locked     (seq_evt_locked),
      .seq_evt_lock_lost  (seq_evt_lock_lost),
      .seq_evt_timeout    (seq_evt_timeout),
      .seq_evt_align      (seq_evt_align),
      .mon_rd_bus         (mon_rd_bus),
      .mon_evt_slip       (mon_evt_slip),
      .mon_evt_evm        (mon_evt_evm),
      .mon_evt_drop       (mon_evt_drop),
      .mon_evt_sat        (mon_evt_sat)
  );

  msl_seq u_seq (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .reg_cmd_start      (reg_cmd_start),
      .reg_cmd_stop       (reg_cmd_stop),
      .reg_cmd_apply      (reg_cmd_apply),
      .reg_cmd_cancel     (reg_cmd_cancel),
      .reg_cmd_arm        (reg_cmd_arm),
      .reg_cmd_arm_sf     (reg_cmd_arm_sf),
      .reg_step_cfg       (reg_step_cfg),
      .reg_stg_cd_bank    (reg_stg_cfg[CFG_CD_BANK_LSB]),
      .ing_valid          (ing_valid),
      .tim_range_err      (tim_range_err),
      .cdc_bank_active    (cdc_bank_active),
      .frm_found          (frm_found),
      .frm_offset         (frm_offset),
      .frm_sf_bidx        (frm_sf_bidx),
      .frm_swap           (frm_swap),
      .frm_locked         (frm_locked),
      .frm_lost           (frm_lost),
      .frm_align_step     (frm_align_step),
      .frm_align_dir      (frm_align_dir),
      .seq_tag            (seq_tag),
      .seq_ing_apply      (seq_ing_apply),
      .seq_tim_apply      (seq_tim_apply),
      .seq_tim_loop_en    (seq_tim_loop_en),
      .seq_delay_adj      (seq_delay_adj),
      .seq_delay_adj_en   (seq_delay_adj_en),
      .seq_eq_mode        (seq_eq_mode),
      .seq_eq_init        (seq_eq_init),
      .seq_eq_swap        (seq_eq_swap),
      .seq_frq_mode       (seq_frq_mode),
      .seq_frm_search     (seq_frm_search),
      .seq_llr_en         (seq_llr_en),
      .seq_refuse_start   (seq_refuse_start),
      .seq_refuse_apply   (seq_refuse_apply),
      .seq_refuse_cancel  (seq_refuse_cancel),
      .seq_refuse_arm     (seq_refuse_arm),
      .seq_stage          (seq_stage),
      .seq_pending        (seq_pending),
      .seq_staged         (seq_staged),
      .seq_travel         (seq_travel),
      .seq_first_lock     (seq_first_lock),
      .seq_refuse_code    (seq_refuse_code),
      .seq_arm_sf         (seq_arm_sf),
      .seq_sf             (seq_sf),
      .seq_state          (seq_state),
      .seq_step_cycles    (seq_step_cycles),
      .seq_cap_offset     (seq_cap_offset),
      .seq_cap_swap       (seq_cap_swap),
      .seq_cap_bidx       (seq_cap_bidx),
      .seq_evt_commit_done(seq_evt_commit_done),
      .seq_evt_refused    (seq_evt_refused),
      .seq_evt_cancelled  (seq_evt_cancelled),
      .seq_evt_locked     (seq_evt_locked),
      .seq_evt_lock_lost  (seq_evt_lock_lost),
      .seq_evt_timeout    (seq_evt_timeout),
      .seq_evt_align      (seq_evt_align)
  );

  msl_monitor u_monitor (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .reg_cnt_clear    (reg_cnt_clear),
      .reg_mon_interval (reg_mon_interval),
      .reg_mon_restart  (reg_mon_restart),
      .ing_sat          (ing_sat),
      .dmp_drop         (dmp_drop),
      .frm_slip_count   (frm_slip_count),
      .frm_pilot_err    (frm_pilot_err),
      .frm_pilot_valid  (frm_pilot_valid),
      .cpr_evm_err_x    (cpr_evm_err_x),
      .cpr_evm_err_y    (cpr_evm_err_y),
      .cpr_evm_ref_x    (cpr_evm_ref_x),
      .cpr_evm_ref_y    (cpr_evm_ref_y),
      .cpr_evm_valid    (cpr_evm_valid),
      .frm_pevm_corr_x  (frm_pevm_corr_x),
      .frm_pevm_corr_y  (frm_pevm_corr_y),
      .frm_pevm_pow_x   (frm_pevm_pow_x),
      .frm_pevm_pow_y   (frm_pevm_pow_y),
      .frm_pevm_valid   (frm_pevm_valid),
      .seq_evt_lock_lost(seq_evt_lock_lost),
      .seq_evt_locked   (seq_evt_locked),
      .seq_evt_align    (seq_evt_align),
      .seq_evt_timeout  (seq_evt_timeout),
      .mon_rd_bus       (mon_rd_bus),
      .mon_evt_slip     (mon_evt_slip),
      .mon_evt_evm      (mon_evt_evm),
      .mon_evt_drop     (mon_evt_drop),
      .mon_evt_sat      (mon_evt_sat)
  );

endmodule
