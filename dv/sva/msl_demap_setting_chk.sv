// Demapper committed-setting checker

module msl_demap_setting_chk (
    clk,
    rst_n,
    frm_x,
    frm_y,
    frm_tag,
    reg_stg_cfg,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam int DEPTH = L_DMP + 1;
  localparam int NO_POINT = 32767;

  input logic clk;
  input logic rst_n;
  input logic [W_SYM_BUS-1:0] frm_x;
  input logic [W_SYM_BUS-1:0] frm_y;
  input logic [W_TAG-1:0] frm_tag;
  input logic [W_CFG-1:0] reg_stg_cfg;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [W_TDATA-1:0] m_axis_tdata;
  input logic [W_TUSER-1:0] m_axis_tuser;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire                checks_off = !rst_n || !seen_reset;

  logic [  W_CFG-1:0] active;
  logic [W_TDATA-1:0] expect_llr                         [DEPTH];
  logic [        1:0] expect_fmt                         [DEPTH];
  int                 write_slot;
  int                 since_reset;
  logic               was_held;
  bit                 llr_bad;
  bit                 fmt_bad;
  int                 bad_slot;

  // Point coordinates, bits and label offset of a format
  function automatic int points_of(input int format, output int coord_u[64],
                                   output int coord_v[64]);
    int side, count;
    count = 0;
    side  = format == 0 ? 2 : (format == 1 ? 4 : (format == 2 ? 6 : 8));
    if (!FMT_SUPPORT[format]) return 0;
    for (int row = 0; row < side; row++) begin
      for (int col = 0; col < side; col++) begin
        int u, v;
        u = 2 * col - side + 1;
        v = 2 * row - side + 1;
        if (side == 6 && (u == 5 || u == -5) && (v == 5 || v == -5)) continue;
        coord_u[count] = u;
        coord_v[count] = v;
        count++;
      end
    end
    return count;
  endfunction

  function automatic int bits_of(input int format);
    return format == 0 ? 2 : (format == 1 ? 4 : (format == 2 ? 5 : 6));
  endfunction

  function automatic int grid_of(input int format);
    return format == 0 ? GRID_QPSK :
        (format == 1 ? GRID_QAM16 : (format == 2 ? GRID_QAM32 : GRID_QAM64));
  endfunction

  function automatic int label_offset(input int format);
    return format == 0 ? LBL_QPSK_OFS :
        (format == 1 ? LBL_QAM16_OFS : (format == 2 ? LBL_QAM32_OFS : LBL_QAM64_OFS));
  endfunction

  // Max-log LLRs of every symbol slot of one block under one setting
  function automatic logic [W_TDATA-1:0] block_llrs(input logic [W_CFG-1:0] cfg,
                                                    input logic [W_SYM_BUS-1:0] x_bus,
                                                    input logic [W_SYM_BUS-1:0] y_bus);
    logic [W_TDATA-1:0] beat;
    int coord_u[64], coord_v[64], label[64];
    int format, count, bits, grid, scale;
    beat   = '0;
    format = int'(cfg[CFG_FMT_LSB+:2]);
    count  = points_of(format, coord_u, coord_v);
    bits   = bits_of(format);
    grid   = grid_of(format);
    scale  = int'(cfg[CFG_DMP_SCALE_LSB+W_DMP_SCALE*format+:W_DMP_SCALE]);
    for (int n = 0; n < count; n++)
    label[n] = int'(cfg[CFG_DMP_LABEL_LSB+label_offset(format)+bits*n+:6]) & ((1 << bits) - 1);
    for (int m = 0; m < 2 * P; m++) begin
      int lane, y_re, y_im;
      int min_one[6], min_zero[6];
      logic [W_SYM_BUS-1:0] bus;
      lane = m / 2;
      bus  = m % 2 == 0 ? x_bus : y_bus;
      y_re = int'($signed(bus[2*lane*W_SYM+:W_SYM]));
      y_im = int'($signed(bus[(2*lane+1)*W_SYM+:W_SYM]));
      for (int i = 0; i < 6; i++) begin
        min_one[i]  = NO_POINT;
        min_zero[i] = NO_POINT;
      end

      // Search every point of the format
      for (int n = 0; n < count; n++) begin
        int metric;
        metric = grid * (coord_u[n] * coord_u[n] + coord_v[n] * coord_v[n]) -
            2 * coord_u[n] * y_re - 2 * coord_v[n] * y_im;
        for (int i = 0; i < bits; i++) begin
          if ((label[n] >> i) & 1) begin
            if (metric < min_one[i]) min_one[i] = metric;
          end else if (metric < min_zero[i]) begin
            min_zero[i] = metric;
          end
        end
      end

      // Scale, round and saturate
      for (int i = 0; i < bits; i++) begin
        longint value;
        value = (longint'(min_one[i] - min_zero[i]) * scale + 512) >>> 10;
        if (value > 7) value = 7;
        if (value < -7) value = -7;
        beat[(m*LLR_SLOTS+i)*W_LLR+:W_LLR] = W_LLR'(value);
      end
    end
    return beat;
  endfunction

  // Demap each input block under the setting active for it, and compare the fresh beat
  always @(posedge clk) begin
    logic [W_CFG-1:0] block_cfg;
    int read_slot;
    if (!rst_n) begin
      active      <= '0;
      write_slot  <= 0;
      since_reset <= 0;
      was_held    <= 1'b0;
      llr_bad     <= 1'b0;
      fmt_bad     <= 1'b0;
    end else begin
      block_cfg = frm_tag[TAG_COMMIT] ? reg_stg_cfg : active;
      if (frm_tag[TAG_COMMIT]) active <= reg_stg_cfg;
      expect_llr[write_slot] <= block_llrs(block_cfg, frm_x, frm_y);
      expect_fmt[write_slot] <= block_cfg[CFG_FMT_LSB+:2];
      write_slot <= (write_slot + 1) % DEPTH;

      read_slot = (write_slot + DEPTH - L_DMP) % DEPTH;
      llr_bad <= 1'b0;
      fmt_bad <= 1'b0;
      if (since_reset >= L_DMP && m_axis_tvalid && !was_held) begin
        if (m_axis_tuser[TUSER_FMT_LSB+:2] != expect_fmt[read_slot]) fmt_bad <= 1'b1;
        for (int m = 0; m < 2 * P; m++) begin
          if (m_axis_tdata[m*LLR_SLOTS*W_LLR+:LLR_SLOTS*W_LLR] !=
              expect_llr[read_slot][m*LLR_SLOTS*W_LLR+:LLR_SLOTS*W_LLR]) begin
            llr_bad  <= 1'b1;
            bad_slot <= m;
          end
        end
      end
      was_held <= m_axis_tvalid && !m_axis_tready;
      if (since_reset < L_DMP) since_reset <= since_reset + 1;
    end
  end

  // Every symbol slot of a beat is demapped with the setting committed for its block
  a_lanes_same_setting :
  assert property (@(posedge clk) disable iff (checks_off) !llr_bad)
  else
    $error("demapper symbol slot %0d does not use the setting committed for its block", bad_slot);

  // The beat reports the format of that setting
  a_beat_format :
  assert property (@(posedge clk) disable iff (checks_off) !fmt_bad)
  else $error("demapper beat format differs from the format committed for its block");

endmodule

bind msl_demap msl_demap_setting_chk u_msl_demap_setting_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frm_x        (frm_x),
    .frm_y        (frm_y),
    .frm_tag      (frm_tag),
    .reg_stg_cfg  (reg_stg_cfg),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser)
);
