// Soft demapper and LLR stream

module msl_demap (
    clk,
    rst_n,
    frm_x,
    frm_y,
    frm_tag,
    reg_stg_cfg,
    seq_llr_en,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    dmp_drop
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [W_SYM_BUS-1:0] frm_x;
  input wire [W_SYM_BUS-1:0] frm_y;
  input wire [W_TAG-1:0] frm_tag;
  input wire [W_CFG-1:0] reg_stg_cfg;
  input wire seq_llr_en;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [W_TDATA-1:0] m_axis_tdata;
  output reg [W_TUSER-1:0] m_axis_tuser;
  output reg m_axis_tlast;
  output reg dmp_drop;

  localparam integer POINTS = FMT_SUPPORT[3] ? 64 : 32;
  localparam integer SETS = 2 * LLR_SLOTS;
  localparam integer W_MEMBER = SETS * POINTS;
  localparam integer STAGES = 9;
  localparam integer W_LANE_LLR = LLR_SLOTS * W_LLR;
  localparam integer LAST_BLOCK = BLOCKS_PER_SF - 1;
  localparam [W_BIDX-1:0] LAST_BIDX = LAST_BLOCK[W_BIDX-1:0];
  localparam [W_BIDX+W_LANE-1:0] SYNC_POSITION = SYNC_LEN[W_BIDX+W_LANE-1:0];

  // Bits per symbol, points and label offset of a format
  function automatic integer format_bits;
    input integer format_code;
    begin
      format_bits = (format_code == 0) ? 2 : (format_code == 1) ? 4 : (format_code == 2) ? 5 : 6;
    end
  endfunction

  function automatic integer format_points;
    input integer format_code;
    begin
      format_points = (format_code == 0) ? 4 : (format_code == 1) ? 16 : (format_code == 2) ? 32 : 64;
    end
  endfunction

  function automatic integer label_offset;
    input integer format_code;
    begin
      label_offset = (format_code == 0) ? LBL_QPSK_OFS : (format_code == 1) ? LBL_QAM16_OFS :
          (format_code == 2) ? LBL_QAM32_OFS : LBL_QAM64_OFS;
    end
  endfunction

  // Set membership of every point from the staged labels
  wire [1:0] stg_fmt;
  wire [W_DMP_LABEL-1:0] stg_label;
  reg [W_MEMBER-1:0] stg_member;
  wire [W_DMP_SCALE-1:0] stg_scale;
  integer fmt;
  integer point;
  integer slot;

  assign stg_fmt   = reg_stg_cfg[CFG_FMT_LSB+:2];
  assign stg_label = reg_stg_cfg[CFG_DMP_LABEL_LSB+:W_DMP_LABEL];
  assign stg_scale = reg_stg_cfg[CFG_DMP_SCALE_LSB+W_DMP_SCALE*stg_fmt+:W_DMP_SCALE];

  always @* begin
    stg_member = {W_MEMBER{1'b0}};
    point = 0;
    slot = 0;
    for (fmt = 0; fmt < 4; fmt = fmt + 1) begin
      if (FMT_SUPPORT[fmt] && stg_fmt == fmt[1:0]) begin
        for (point = 0; point < format_points(fmt); point = point + 1) begin
          for (slot = 0; slot < format_bits(fmt); slot = slot + 1) begin
            stg_member[(2*slot+1)*POINTS+point] =
                stg_label[label_offset(fmt)+format_bits(fmt)*point+slot];
            stg_member[(2*slot)*POINTS+point] =
                ~stg_label[label_offset(fmt)+format_bits(fmt)*point+slot];
          end
        end
      end
    end
  end

  // Input stage and payload mask
  reg [W_SYM_BUS-1:0] x_s1;
  reg [W_SYM_BUS-1:0] y_s1;
  reg [P-1:0] payload_next;
  wire [W_BIDX-1:0] in_bidx;
  reg [W_BIDX+W_LANE-1:0] position;
  integer lane_index;
  integer slot_lane;

  assign in_bidx = frm_tag[TAG_BIDX_LSB+:W_BIDX];

  always @* begin
    position = {(W_BIDX + W_LANE) {1'b0}};
    for (lane_index = 0; lane_index < P; lane_index = lane_index + 1) begin
      position = {in_bidx, lane_index[W_LANE-1:0]};
      payload_next[lane_index] = frm_tag[TAG_ALIGNED] && (lane_index % SUB_LEN != 0) &&
          (position >= SYNC_POSITION);
    end
  end

  always @(posedge clk) begin
    x_s1 <= frm_x;
    y_s1 <= frm_y;
  end

  // Block sideband through the pipeline
  reg [STAGES:1] valid_s;
  reg [STAGES:1] commit_s;
  reg [W_TAG-1:0] tag_s[1:STAGES];
  reg [P-1:0] payload_s[1:STAGES];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s  <= {STAGES{1'b0}};
      commit_s <= {STAGES{1'b0}};
      for (stage = 1; stage <= STAGES; stage = stage + 1) begin
        tag_s[stage] <= {W_TAG{1'b0}};
        payload_s[stage] <= {P{1'b0}};
      end
    end else begin
      valid_s[1] <= seq_llr_en && frm_tag[TAG_VALID] && frm_tag[TAG_ALIGNED];
      commit_s[1] <= frm_tag[TAG_COMMIT];
      tag_s[1] <= frm_tag;
      payload_s[1] <= payload_next;
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        valid_s[stage] <= valid_s[stage-1];
        commit_s[stage] <= commit_s[stage-1];
        tag_s[stage] <= tag_s[stage-1];
        payload_s[stage] <= payload_s[stage-1];
      end
    end
  end

  // Active settings, taken by each stage when the commit block enters it
  reg [1:0] fmt_c[1:STAGES];
  reg [W_DMP_SCALE-1:0] scale_c[1:7];
  reg [W_MEMBER-1:0] member_c[1:4];
  integer cfg_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cfg_stage = 1; cfg_stage <= STAGES; cfg_stage = cfg_stage + 1) fmt_c[cfg_stage] <= 2'd0;
      for (cfg_stage = 1; cfg_stage <= 7; cfg_stage = cfg_stage + 1) begin
        scale_c[cfg_stage] <= {W_DMP_SCALE{1'b0}};
      end
      for (cfg_stage = 1; cfg_stage <= 4; cfg_stage = cfg_stage + 1) begin
        member_c[cfg_stage] <= {W_MEMBER{1'b0}};
      end
    end else begin
      if (frm_tag[TAG_COMMIT]) begin
        fmt_c[1] <= stg_fmt;
        scale_c[1] <= stg_scale;
        member_c[1] <= stg_member;
      end
      for (cfg_stage = 2; cfg_stage <= STAGES; cfg_stage = cfg_stage + 1) begin
        if (commit_s[cfg_stage-1]) fmt_c[cfg_stage] <= fmt_c[cfg_stage-1];
      end
      for (cfg_stage = 2; cfg_stage <= 7; cfg_stage = cfg_stage + 1) begin
        if (commit_s[cfg_stage-1]) scale_c[cfg_stage] <= scale_c[cfg_stage-1];
      end
      for (cfg_stage = 2; cfg_stage <= 4; cfg_stage = cfg_stage + 1) begin
        if (commit_s[cfg_stage-1]) member_c[cfg_stage] <= member_c[cfg_stage-1];
      end
    end
  end

  // Demapper lanes
  wire [2*P*W_LANE_LLR-1:0] llr_s9;

  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      msl_demap_llr u_llr_x (
          .clk          (clk),
          .dmp_re_s1    (x_s1[2*lane*W_SYM+:W_SYM]),
          .dmp_im_s1    (x_s1[(2*lane+1)*W_SYM+:W_SYM]),
          .dmp_fmt_c2   (fmt_c[2]),
          .dmp_fmt_c3   (fmt_c[3]),
          .dmp_member_c4(member_c[4]),
          .dmp_scale_c7 (scale_c[7]),
          .dmp_llr      (llr_s9[2*lane*W_LANE_LLR+:W_LANE_LLR])
      );
      msl_demap_llr u_llr_y (
          .clk          (clk),
          .dmp_re_s1    (y_s1[2*lane*W_SYM+:W_SYM]),
          .dmp_im_s1    (y_s1[(2*lane+1)*W_SYM+:W_SYM]),
          .dmp_fmt_c2   (fmt_c[2]),
          .dmp_fmt_c3   (fmt_c[3]),
          .dmp_member_c4(member_c[4]),
          .dmp_scale_c7 (scale_c[7]),
          .dmp_llr      (llr_s9[(2*lane+1)*W_LANE_LLR+:W_LANE_LLR])
      );
    end
  endgenerate

  // Beat fields of the block leaving the pipeline
  reg [2*P-1:0] payload_slots;
  wire [W_BIDX-1:0] bidx_s9;
  wire beat_held;
  reg gap_pending;

  assign bidx_s9   = tag_s[STAGES][TAG_BIDX_LSB+:W_BIDX];
  assign beat_held = m_axis_tvalid && !m_axis_tready;

  always @* begin
    for (slot_lane = 0; slot_lane < P; slot_lane = slot_lane + 1) begin
      payload_slots[2*slot_lane]   = payload_s[STAGES][slot_lane];
      payload_slots[2*slot_lane+1] = payload_s[STAGES][slot_lane];
    end
  end

  // Hold a stalled beat and drop the blocks behind it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= {W_TDATA{1'b0}};
      m_axis_tuser <= {W_TUSER{1'b0}};
      m_axis_tlast <= 1'b0;
      dmp_drop <= 1'b0;
      gap_pending <= 1'b0;
    end else begin
      dmp_drop <= beat_held && valid_s[STAGES];
      if (beat_held) begin
        if (valid_s[STAGES]) gap_pending <= 1'b1;
      end else begin
        m_axis_tvalid <= valid_s[STAGES];
        m_axis_tdata <= llr_s9;
        m_axis_tuser <= {
          gap_pending, tag_s[STAGES][TAG_SFS], bidx_s9, fmt_c[STAGES], payload_slots
        };
        m_axis_tlast <= (bidx_s9 == LAST_BIDX);
        if (valid_s[STAGES]) gap_pending <= 1'b0;
      end
    end
  end

endmodule
