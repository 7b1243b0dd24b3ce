// Ingest: DC removal, skew and Gram-Schmidt

module msl_ingest (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    adc_valid,
    reg_stg_cfg,
    seq_ing_apply,
    ing_x,
    ing_y,
    ing_valid,
    ing_sat
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer LANES = 4;
  localparam integer W_LANE_BUS = S * W_SMP;
  localparam integer GS_AT = 7;
  localparam integer SAT_AT = 3;

  input wire clk;
  input wire rst_n;
  input wire [W_ADC_BUS-1:0] adc_xi;
  input wire [W_ADC_BUS-1:0] adc_xq;
  input wire [W_ADC_BUS-1:0] adc_yi;
  input wire [W_ADC_BUS-1:0] adc_yq;
  input wire adc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [W_CFG-1:0] reg_stg_cfg;  // only the ingest fields are used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_ing_apply;
  output wire [W_SMP_BUS-1:0] ing_x;
  output wire [W_SMP_BUS-1:0] ing_y;
  output wire ing_valid;
  output wire [3:0] ing_sat;

  integer stage;
  genvar lane;
  genvar n;

  // Load the active settings
  reg [LANES*W_SKEW-1:0] ing_skew;
  reg [W_SHIFT-1:0] ing_dc_shift;
  reg [W_SHIFT-1:0] ing_gs_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_skew     <= {LANES * W_SKEW{1'b0}};
      ing_dc_shift <= CFG_ING_DC_SHIFT_RESET;
      ing_gs_shift <= CFG_ING_GS_SHIFT_RESET;
    end else if (seq_ing_apply) begin
      ing_skew     <= reg_stg_cfg[CFG_ING_SKEW_LSB+:LANES*W_SKEW];
      ing_dc_shift <= reg_stg_cfg[CFG_ING_DC_SHIFT_LSB+:W_SHIFT];
      ing_gs_shift <= reg_stg_cfg[CFG_ING_GS_SHIFT_LSB+:W_SHIFT];
    end
  end

  // Process lanes XI, XQ, YI, YQ
  wire [LANES*W_ADC_BUS-1:0] adc_all = {adc_yq, adc_yi, adc_xq, adc_xi};
  wire [LANES*W_LANE_BUS-1:0] lane_smp_s7;
  wire [LANES-1:0] lane_sat_s2;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      msl_ing_lane u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .adc_lane (adc_all[lane*W_ADC_BUS+:W_ADC_BUS]),
          .adc_valid(adc_valid),
          .skew     (ing_skew[lane*W_SKEW+:W_SKEW]),
          .dc_shift (ing_dc_shift),
          .lane_sat (lane_sat_s2[lane]),
          .lane_out (lane_smp_s7[lane*W_LANE_BUS+:W_LANE_BUS])
      );
    end
  endgenerate

  // Carry valid, flags and GS shift with the block, indexed by stage
  reg [W_SHIFT-1:0] gs_shift_pipe[2:GS_AT];
  reg [L_ING:1] valid_pipe;
  reg [LANES-1:0] sat_pipe[SAT_AT:L_ING];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {L_ING{1'b0}};
      for (stage = 2; stage <= GS_AT; stage = stage + 1) gs_shift_pipe[stage] <= CFG_ING_GS_SHIFT_RESET;
      for (stage = SAT_AT; stage <= L_ING; stage = stage + 1) sat_pipe[stage] <= {LANES{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[L_ING-1:1], adc_valid};
      gs_shift_pipe[2] <= ing_gs_shift;
      for (stage = 3; stage <= GS_AT; stage = stage + 1) begin
        gs_shift_pipe[stage] <= gs_shift_pipe[stage-1];
      end
      sat_pipe[SAT_AT] <= lane_sat_s2;
      for (stage = SAT_AT + 1; stage <= L_ING; stage = stage + 1) begin
        sat_pipe[stage] <= sat_pipe[stage-1];
      end
    end
  end

  // Orthogonalize each polarization
  wire [2*W_LANE_BUS-1:0] pol_i_out;
  wire [2*W_LANE_BUS-1:0] pol_q_out;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_pol
      wire gs_update = valid_pipe[GS_AT] & ~sat_pipe[GS_AT][2*lane] & ~sat_pipe[GS_AT][2*lane+1];
      msl_ing_gs u_gs (
          .clk      (clk),
          .rst_n    (rst_n),
          .lane_i   (lane_smp_s7[(2*lane)*W_LANE_BUS+:W_LANE_BUS]),
          .lane_q   (lane_smp_s7[(2*lane+1)*W_LANE_BUS+:W_LANE_BUS]),
          .update_en(gs_update),
          .gs_shift (gs_shift_pipe[GS_AT]),
          .pol_i    (pol_i_out[lane*W_LANE_BUS+:W_LANE_BUS]),
          .pol_q    (pol_q_out[lane*W_LANE_BUS+:W_LANE_BUS])
      );
    end
  endgenerate

  // Pack the complex outputs
  generate
    for (n = 0; n < S; n = n + 1) begin : g_pack
      assign ing_x[(2*n)*W_SMP+:W_SMP]   = pol_i_out[n*W_SMP+:W_SMP];
      assign ing_x[(2*n+1)*W_SMP+:W_SMP] = pol_q_out[n*W_SMP+:W_SMP];
      assign ing_y[(2*n)*W_SMP+:W_SMP]   = pol_i_out[W_LANE_BUS+n*W_SMP+:W_SMP];
      assign ing_y[(2*n+1)*W_SMP+:W_SMP] = pol_q_out[W_LANE_BUS+n*W_SMP+:W_SMP];
    end
  endgenerate

  assign ing_valid = valid_pipe[L_ING];
  assign ing_sat   = sat_pipe[L_ING];

endmodule
