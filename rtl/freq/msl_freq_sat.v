// Saturation flag delay

module msl_freq_sat (
    clk,
    rst_n,
    ing_sat,
    ing_sat_eq
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer L_SAT = L_TIM + L_CDC + L_EQ;
  localparam integer SAT_BEFORE = 6;
  localparam integer SAT_AFTER = 1;
  localparam integer FIRST = L_SAT - SAT_AFTER - 1;
  localparam integer LAST = L_SAT + SAT_BEFORE - 1;

  input wire clk;
  input wire rst_n;
  input wire [3:0] ing_sat;
  output reg ing_sat_eq;

  // Bit k holds the flags of the block that left the ingest unit k cycles ago
  reg [LAST:1] sat_line;

  // Delay the block flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_line <= {LAST{1'b0}};
    else sat_line <= {sat_line[LAST-1:1], |ing_sat};
  end

  // Stretch it over every block that a saturated ADC block reaches
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_sat_eq <= 1'b0;
    else ing_sat_eq <= |sat_line[LAST:FIRST];
  end

endmodule
