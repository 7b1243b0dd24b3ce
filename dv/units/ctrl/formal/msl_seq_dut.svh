// Sequencer under proof

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  wire [W_TAG-1:0] seq_tag;
  wire seq_pending;
  wire seq_staged;
  wire seq_travel;
  wire seq_stage;
  wire seq_evt_commit_done;
  wire seq_evt_cancelled;
  wire [W_SF-1:0] seq_sf;
  wire [W_SF-1:0] seq_arm_sf;
  wire [3:0] seq_state;
  wire [15:0] seq_step_cycles;
  wire seq_evt_lock_lost;
  wire seq_evt_timeout;
  wire seq_evt_align;

  msl_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_cmd_start      (reg_cmd_start),
      .reg_cmd_stop       (reg_cmd_stop),
      .reg_cmd_apply      (reg_cmd_apply),
      .reg_cmd_cancel     (reg_cmd_cancel),
      .reg_cmd_arm        (reg_cmd_arm),
      .reg_cmd_arm_sf     (reg_cmd_arm_sf),
      .reg_step_cfg       (reg_step_cfg),
      .reg_stg_cd_bank    (reg_stg_cd_bank),
      .ing_valid          (ing_valid),
      .tim_range_err      (tim_range_err),
      .cdc_bank_active    (cdc_bank_active),
      .frm_found          (frm_found),
      .frm_offset         (frm_offset[W_LANE-1:0]),
      .frm_sf_bidx        (frm_sf_bidx),
      .frm_swap           (frm_swap),
      .frm_locked         (frm_locked),
      .frm_lost           (frm_lost),
      .frm_align_step     (frm_align_step),
      .frm_align_dir      (frm_align_dir),
      .seq_tag            (seq_tag),
      .seq_ing_apply      (),
      .seq_tim_apply      (),
      .seq_tim_loop_en    (),
      .seq_delay_adj      (),
      .seq_delay_adj_en   (),
      .seq_eq_mode        (),
      .seq_eq_init        (),
      .seq_eq_swap        (),
      .seq_frq_mode       (),
      .seq_frm_search     (),
      .seq_llr_en         (),
      .seq_refuse_start   (),
      .seq_refuse_apply   (),
      .seq_refuse_cancel  (),
      .seq_refuse_arm     (),
      .seq_stage          (seq_stage),
      .seq_pending        (seq_pending),
      .seq_staged         (seq_staged),
      .seq_travel         (seq_travel),
      .seq_first_lock     (),
      .seq_refuse_code    (),
      .seq_arm_sf         (seq_arm_sf),
      .seq_sf             (seq_sf),
      .seq_state          (seq_state),
      .seq_step_cycles    (seq_step_cycles),
      .seq_cap_offset     (),
      .seq_cap_swap       (),
      .seq_cap_bidx       (),
      .seq_evt_commit_done(seq_evt_commit_done),
      .seq_evt_refused    (),
      .seq_evt_cancelled  (seq_evt_cancelled),
      .seq_evt_locked     (),
      .seq_evt_lock_lost  (seq_evt_lock_lost),
      .seq_evt_timeout    (seq_evt_timeout),
      .seq_evt_align      (seq_evt_align)
  );

  // Keep the frame offset inside the lanes of the build
  always @(*) assume ((frm_offset >> W_LANE) == '0);

  // Reset in the first cycle, then never again
  logic init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) assume (rst_n == !init);
