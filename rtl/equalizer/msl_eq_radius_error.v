// Radius error for CMA and RDE, pin error for DD

module msl_eq_radius_error (
    clk,
    fmt,
    rde,
    pin,
    turn,
    sym,
    err
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_SQ = 2 * W_SYM;
  localparam integer W_R2 = 2 * W_SYM;
  localparam integer W_DIFF = W_R2 + 1;
  localparam integer W_D = 16;
  localparam integer W_P = W_SYM + W_D;
  localparam integer D_SHIFT = 4;
  localparam integer D_SHIFT_QAM64 = 6;
  localparam integer E_SHIFT = 11;
  localparam integer PIN_SHIFT = 5;
  localparam integer W_PIN = W_SYM - PIN_SHIFT;

  // CMA radius per format
  localparam [W_R2-1:0] CMA_QPSK = 20'd32768;
  localparam [W_R2-1:0] CMA_QAM16 = 20'd54067;
  localparam [W_R2-1:0] CMA_QAM32 = 20'd60365;
  localparam [W_R2-1:0] CMA_QAM64 = 20'd92800;

  // RDE rings and thresholds
  localparam [W_R2-1:0] RING_QPSK = 20'd32768;
  localparam [W_R2-1:0] RING_QAM16_0 = 20'd8192;
  localparam [W_R2-1:0] RING_QAM16_1 = 20'd40960;
  localparam [W_R2-1:0] RING_QAM16_2 = 20'd73728;
  localparam [W_R2-1:0] THR_QAM16_0 = 20'd24576;
  localparam [W_R2-1:0] THR_QAM16_1 = 20'd57344;
  localparam [W_R2-1:0] RING_QAM32_0 = 20'd4608;
  localparam [W_R2-1:0] RING_QAM32_1 = 20'd23040;
  localparam [W_R2-1:0] RING_QAM32_2 = 20'd41472;
  localparam [W_R2-1:0] RING_QAM32_3 = 20'd59904;
  localparam [W_R2-1:0] RING_QAM32_4 = 20'd78336;
  localparam [W_R2-1:0] THR_QAM32_0 = 20'd13824;
  localparam [W_R2-1:0] THR_QAM32_1 = 20'd32256;
  localparam [W_R2-1:0] THR_QAM32_2 = 20'd50688;
  localparam [W_R2-1:0] THR_QAM32_3 = 20'd69120;
  localparam [W_R2-1:0] RING_QAM64_0 = 20'd3200;
  localparam [W_R2-1:0] RING_QAM64_1 = 20'd16000;
  localparam [W_R2-1:0] RING_QAM64_2 = 20'd28800;
  localparam [W_R2-1:0] RING_QAM64_3 = 20'd41600;
  localparam [W_R2-1:0] RING_QAM64_4 = 20'd54400;
  localparam [W_R2-1:0] RING_QAM64_5 = 20'd80000;
  localparam [W_R2-1:0] RING_QAM64_6 = 20'd92800;
  localparam [W_R2-1:0] RING_QAM64_7 = 20'd118400;
  localparam [W_R2-1:0] RING_QAM64_8 = 20'd156800;
  localparam [W_R2-1:0] THR_QAM64_0 = 20'd9600;
  localparam [W_R2-1:0] THR_QAM64_1 = 20'd22400;
  localparam [W_R2-1:0] THR_QAM64_2 = 20'd35200;
  localparam [W_R2-1:0] THR_QAM64_3 = 20'd48000;
  localparam [W_R2-1:0] THR_QAM64_4 = 20'd67200;
  localparam [W_R2-1:0] THR_QAM64_5 = 20'd86400;
  localparam [W_R2-1:0] THR_QAM64_6 = 20'd105600;
  localparam [W_R2-1:0] THR_QAM64_7 = 20'd137600;

  input wire clk;
  input wire [1:0] fmt;
  input wire rde;
  input wire pin;
  input wire turn;
  input wire [2*W_SYM-1:0] sym;
  output reg [2*W_ERR-1:0] err;

  wire signed [W_SYM-1:0] sym_re;
  wire signed [W_SYM-1:0] sym_im;
  reg [W_SQ-1:0] sq_re_s1;
  reg [W_SQ-1:0] sq_im_s1;
  reg [2*W_SYM-1:0] sym_s1;
  reg [W_R2-1:0] r2_s2;
  reg [2*W_SYM-1:0] sym_s2;
  reg [W_R2-1:0] radius;
  reg [W_R2-1:0] radius_s3;
  reg [W_R2-1:0] r2_s3;
  reg [2*W_SYM-1:0] sym_s3;
  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
  wire signed [W_DIFF-1:0] diff;
  /* verilator lint_on UNUSEDSIGNAL */
  reg cma_qam64_s3;
  wire signed [W_DIFF-D_SHIFT-1:0] diff_scaled;
  reg signed [W_D-1:0] d_s4;
  reg [2*W_SYM-1:0] sym_s4;
  wire signed [W_SYM-1:0] sym_re_s4;
  wire signed [W_SYM-1:0] sym_im_s4;
  /* verilator lint_off UNUSEDSIGNAL */  // fraction bits drop out in the shift
  reg signed [W_P-1:0] p_re_s5;
  reg signed [W_P-1:0] p_im_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W_P-E_SHIFT-1:0] e_re;
  wire signed [W_P-E_SHIFT-1:0] e_im;
  reg [4:3] pin_s;
  reg [4:3] turn_s;
  reg [2*W_PIN-1:0] quarter_s5;
  reg pin_s5;
  reg turn_s5;
  wire signed [W_PIN-1:0] quarter_re;
  wire signed [W_PIN-1:0] quarter_im;
  wire signed [W_ERR-1:0] pin_re;
  wire signed [W_ERR-1:0] pin_im;

  assign sym_re = $signed(sym[W_SYM-1:0]);
  assign sym_im = $signed(sym[2*W_SYM-1:W_SYM]);

  // Square the parts
  always @(posedge clk) begin
    sq_re_s1 <= sym_re * sym_re;
    sq_im_s1 <= sym_im * sym_im;
    sym_s1   <= sym;
  end

  // Add for the squared radius
  always @(posedge clk) begin
    r2_s2  <= sq_re_s1 + sq_im_s1;
    sym_s2 <= sym_s1;
  end

  // Pick the target radius
  always @(*) begin
    radius = CMA_QPSK;
    case (fmt)
      FMT_QPSK: begin
        radius = rde ? RING_QPSK : CMA_QPSK;
      end
      FMT_QAM16: begin
        if (!rde) radius = CMA_QAM16;
        else if (r2_s2 < THR_QAM16_0) radius = RING_QAM16_0;
        else if (r2_s2 < THR_QAM16_1) radius = RING_QAM16_1;
        else radius = RING_QAM16_2;
      end
      FMT_QAM32: begin
        if (!rde) radius = CMA_QAM32;
        else if (r2_s2 < THR_QAM32_0) radius = RING_QAM32_0;
        else if (r2_s2 < THR_QAM32_1) radius = RING_QAM32_1;
        else if (r2_s2 < THR_QAM32_2) radius = RING_QAM32_2;
        else if (r2_s2 < THR_QAM32_3) radius = RING_QAM32_3;
        else radius = RING_QAM32_4;
      end
      default: begin
        if (!rde) radius = CMA_QAM64;
        else if (r2_s2 < THR_QAM64_0) radius = RING_QAM64_0;
        else if (r2_s2 < THR_QAM64_1) radius = RING_QAM64_1;
        else if (r2_s2 < THR_QAM64_2) radius = RING_QAM64_2;
        else if (r2_s2 < THR_QAM64_3) radius = RING_QAM64_3;
        else if (r2_s2 < THR_QAM64_4) radius = RING_QAM64_4;
        else if (r2_s2 < THR_QAM64_5) radius = RING_QAM64_5;
        else if (r2_s2 < THR_QAM64_6) radius = RING_QAM64_6;
        else if (r2_s2 < THR_QAM64_7) radius = RING_QAM64_7;
        else radius = RING_QAM64_8;
      end
    endcase
  end

  always @(posedge clk) begin
    radius_s3 <= radius;
    r2_s3     <= r2_s2;
    sym_s3    <= sym_s2;
    pin_s[3]  <= pin;
    turn_s[3] <= turn;
  end

  // Scale the 64QAM CMA error down
  always @(posedge clk) cma_qam64_s3 <= !rde && (fmt == FMT_QAM64);

  // Subtract the radius, scale and saturate
  assign diff = $signed({1'b0, r2_s3}) - $signed({1'b0, radius_s3});
  assign diff_scaled = cma_qam64_s3 ? $signed(
      {{(D_SHIFT_QAM64 - D_SHIFT) {diff[W_DIFF-1]}}, diff[W_DIFF-1:D_SHIFT_QAM64]}
  ) : $signed(
      diff[W_DIFF-1:D_SHIFT]
  );

  always @(posedge clk) begin
    if (!diff_scaled[W_DIFF-D_SHIFT-1] && diff_scaled[W_D-1])
      d_s4 <= $signed({1'b0, {(W_D - 1) {1'b1}}});
    else d_s4 <= $signed(diff_scaled[W_D-1:0]);
    sym_s4 <= sym_s3;
    pin_s[4] <= pin_s[3];
    turn_s[4] <= turn_s[3];
  end

  // Multiply the symbol by the radius error
  assign sym_re_s4 = $signed(sym_s4[W_SYM-1:0]);
  assign sym_im_s4 = $signed(sym_s4[2*W_SYM-1:W_SYM]);

  always @(posedge clk) begin
    p_re_s5    <= sym_re_s4 * d_s4;
    p_im_s5    <= sym_im_s4 * d_s4;
    quarter_s5 <= {sym_s4[2*W_SYM-1:W_SYM+PIN_SHIFT], sym_s4[W_SYM-1:PIN_SHIFT]};
    pin_s5     <= pin_s[4];
    turn_s5    <= turn_s[4];
  end

  // Turn the scaled symbol by a quarter for the pin
  assign quarter_re = $signed(quarter_s5[W_PIN-1:0]);
  assign quarter_im = $signed(quarter_s5[2*W_PIN-1:W_PIN]);
  assign pin_re = turn_s5 ? -{{(W_ERR - W_PIN) {quarter_im[W_PIN-1]}}, quarter_im} :
      {{(W_ERR - W_PIN) {quarter_im[W_PIN-1]}}, quarter_im};
  assign pin_im = turn_s5 ? {{(W_ERR - W_PIN) {quarter_re[W_PIN-1]}}, quarter_re} :
      -{{(W_ERR - W_PIN) {quarter_re[W_PIN-1]}}, quarter_re};

  // Scale and saturate the error
  assign e_re = $signed(p_re_s5[W_P-1:E_SHIFT]);
  assign e_im = $signed(p_im_s5[W_P-1:E_SHIFT]);

  // Saturate the radius error, or take the pin error in DD mode
  always @(posedge clk) begin
    if (e_re[W_P-E_SHIFT-1:W_ERR-1] != {(W_P - E_SHIFT - W_ERR + 1) {e_re[W_P-E_SHIFT-1]}}) begin
      err[W_ERR-1:0] <= {e_re[W_P-E_SHIFT-1], {(W_ERR - 1) {~e_re[W_P-E_SHIFT-1]}}};
    end else begin
      err[W_ERR-1:0] <= e_re[W_ERR-1:0];
    end
    if (e_im[W_P-E_SHIFT-1:W_ERR-1] != {(W_P - E_SHIFT - W_ERR + 1) {e_im[W_P-E_SHIFT-1]}}) begin
      err[2*W_ERR-1:W_ERR] <= {e_im[W_P-E_SHIFT-1], {(W_ERR - 1) {~e_im[W_P-E_SHIFT-1]}}};
    end else begin
      err[2*W_ERR-1:W_ERR] <= e_im[W_ERR-1:0];
    end
    if (pin_s5) err <= {pin_im, pin_re};
  end

endmodule
