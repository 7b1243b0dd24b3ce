// Formal harness for the register file

module msl_regs_formal (
    input logic rst_n,
    input logic core_iso,
    input logic bus_req,
    input logic bus_req_write,
    input logic [11:0] bus_req_addr,
    input logic [31:0] bus_req_wdata,
    input logic [3:0] bus_req_strb,
    input logic [31:0] tim_status,
    input logic [31:0] frq_est,
    input logic [15:0] cpr_phase_x,
    input logic [15:0] cpr_phase_y,
    input logic [31:0] eq_tap_rdata,
    input logic cdc_bank_active,
    input logic frm_locked,
    input logic seq_refuse_start,
    input logic seq_refuse_apply,
    input logic seq_refuse_cancel,
    input logic seq_refuse_arm,
    input logic seq_stage,
    input logic seq_pending,
    input logic seq_staged,
    input logic seq_travel,
    input logic seq_first_lock,
    input logic [2:0] seq_refuse_code,
    input logic [31:0] seq_arm_sf,
    input logic [31:0] seq_sf,
    input logic [13:0] seq_tag,
    input logic [3:0] seq_state,
    input logic [15:0] seq_step_cycles,
    input logic [1:0] seq_eq_mode,
    input logic [1:0] seq_frq_mode,
    input logic seq_tim_loop_en,
    input logic seq_frm_search,
    input logic seq_eq_swap,
    input logic seq_llr_en,
    input logic [6:0] seq_cap_offset,
    input logic seq_cap_swap,
    input logic [7:0] seq_cap_bidx,
    input logic seq_evt_commit_done,
    input logic seq_evt_refused,
    input logic seq_evt_cancelled,
    input logic seq_evt_locked,
    input logic seq_evt_lock_lost,
    input logic seq_evt_timeout,
    input logic seq_evt_align,
    input logic [895:0] mon_rd_bus,
    input logic mon_evt_slip,
    input logic mon_evt_evm,
    input logic mon_evt_drop,
    input logic mon_evt_sat,
    input logic clk
);

  wire [31:0] reg_rdata;
  wire reg_err;
  wire irq;
  wire [743:0] reg_stg_cfg;
  wire [7:0] reg_tim_delay;
  wire [15:0] reg_tim_phase;
  wire reg_tim_load;
  wire reg_cd_wr_en;
  wire reg_cd_wr_bank;
  wire [6:0] reg_cd_wr_addr;
  wire [31:0] reg_cd_wr_data;
  wire reg_eq_snap;
  wire [5:0] reg_eq_tap_addr;
  wire [3:0] reg_frm_loss_n;
  wire [255:0] reg_step_cfg;
  wire reg_cmd_start;
  wire reg_cmd_stop;
  wire reg_cmd_apply;
  wire reg_cmd_cancel;
  wire reg_cmd_arm;
  wire [31:0] reg_cmd_arm_sf;
  wire reg_cnt_clear;
  wire [23:0] reg_mon_interval;
  wire reg_mon_restart;

  msl_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .core_iso(core_iso),
      .bus_req(bus_req),
      .bus_req_write(bus_req_write),
      .bus_req_addr(bus_req_addr),
      .bus_req_wdata(bus_req_wdata),
      .bus_req_strb(bus_req_strb),
      .tim_status(tim_status),
      .frq_est(frq_est),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .eq_tap_rdata(eq_tap_rdata),
      .cdc_bank_active(cdc_bank_active),
      .frm_locked(frm_locked),
      .seq_refuse_start(seq_refuse_start),
      .seq_refuse_apply(seq_refuse_apply),
      .seq_refuse_cancel(seq_refuse_cancel),
      .seq_refuse_arm(seq_refuse_arm),
      .seq_stage(seq_stage),
      .seq_pending(seq_pending),
      .seq_staged(seq_staged),
      .seq_travel(seq_travel),
      .seq_first_lock(seq_first_lock),
      .seq_refuse_code(seq_refuse_code),
      .seq_arm_sf(seq_arm_sf),
      .seq_sf(seq_sf),
      .seq_tag(seq_tag),
      .seq_state(seq_state),
      .seq_step_cycles(seq_step_cycles),
      .seq_eq_mode(seq_eq_mode),
      .seq_frq_mode(seq_frq_mode),
      .seq_tim_loop_en(seq_tim_loop_en),
      .seq_frm_search(seq_frm_search),
      .seq_eq_swap(seq_eq_swap),
      .seq_llr_en(seq_llr_en),
      .seq_cap_offset(seq_cap_offset),
      .seq_cap_swap(seq_cap_swap),
      .seq_cap_bidx(seq_cap_bidx),
      .seq_evt_commit_done(seq_evt_commit_done),
      .seq_evt_refused(seq_evt_refused),
      .seq_evt_cancelled(seq_evt_cancelled),
      .seq_evt_locked(seq_evt_locked),
      .seq_evt_lock_lost(seq_evt_lock_lost),
      .seq_evt_timeout(seq_evt_timeout),
      .seq_evt_align(seq_evt_align),
      .mon_rd_bus(mon_rd_bus),
      .mon_evt_slip(mon_evt_slip),
      .mon_evt_evm(mon_evt_evm),
      .mon_evt_drop(mon_evt_drop),
      .mon_evt_sat(mon_evt_sat),
      .reg_rdata(reg_rdata),
      .reg_err(reg_err),
      .irq(irq),
      .reg_stg_cfg(reg_stg_cfg),
      .reg_tim_delay(reg_tim_delay),
      .reg_tim_phase(reg_tim_phase),
      .reg_tim_load(reg_tim_load),
      .reg_cd_wr_en(reg_cd_wr_en),
      .reg_cd_wr_bank(reg_cd_wr_bank),
      .reg_cd_wr_addr(reg_cd_wr_addr),
      .reg_cd_wr_data(reg_cd_wr_data),
      .reg_eq_snap(reg_eq_snap),
      .reg_eq_tap_addr(reg_eq_tap_addr),
      .reg_frm_loss_n(reg_frm_loss_n),
      .reg_step_cfg(reg_step_cfg),
      .reg_cmd_start(reg_cmd_start),
      .reg_cmd_stop(reg_cmd_stop),
      .reg_cmd_apply(reg_cmd_apply),
      .reg_cmd_cancel(reg_cmd_cancel),
      .reg_cmd_arm(reg_cmd_arm),
      .reg_cmd_arm_sf(reg_cmd_arm_sf),
      .reg_cnt_clear(reg_cnt_clear),
      .reg_mon_interval(reg_mon_interval),
      .reg_mon_restart(reg_mon_restart)
  );

  // Reset in the first cycle, then never again
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) assume (rst_n == !init);

  logic stage_q = 1'b0;
  logic pending_q = 1'b0;
  logic locked_q = 1'b0;
  logic [743:0] stg_q;
  logic [743:0] shd_q;
  always @(posedge clk) begin
    stage_q <= seq_stage;
    pending_q <= seq_pending;
    locked_q <= u_regs.cd_locked;
    stg_q <= reg_stg_cfg;
    shd_q <= u_regs.shd_cfg;
  end

  always @(posedge clk) begin
    if (rst_n && !init) begin
      // Commit atomicity: the staging set moves only on a stage event,
      // and then as a whole copy of the shadow set
      if (!stage_q) assert (reg_stg_cfg == stg_q);
      if (stage_q) assert (reg_stg_cfg == shd_q);
      // Shadows are locked while a commit is pending
      if (pending_q) assert (u_regs.shd_cfg == shd_q);
      // No bank write while bank writes are refused
      if (locked_q) assert (!reg_cd_wr_en);
    end
  end

endmodule
