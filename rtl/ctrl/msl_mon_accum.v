// EVM power accumulator

module msl_mon_accum (
    clk,
    rst_n,
    fresh,
    add_en,
    value,
    capture,
    result
);

  parameter integer SIGNED = 0;

  localparam integer W_LO = 32;
  localparam integer W_HI = 16;
  localparam integer W_SUM = W_LO + W_HI;

  input wire clk;
  input wire rst_n;
  input wire fresh;
  input wire add_en;
  input wire [W_LO-1:0] value;
  input wire capture;
  output wire [W_SUM-1:0] result;

  reg [W_LO-1:0] lo_q;
  reg carry_q;
  reg extend_q;
  reg [W_HI-1:0] hi_q;
  reg sat_q;
  reg [W_SUM-1:0] result_q;

  // The carry out of the low half is added to the high half one cycle
  // later, so no cycle holds more than one 32-bit add. A signed value
  // adds its sign extension to the high half in the same later cycle.
  wire [W_LO:0] lo_sum = {1'b0, (fresh ? {W_LO{1'b0}} : lo_q)} + {1'b0, (add_en ? value : {W_LO{1'b0}})};
  wire extend = (SIGNED != 0) && add_en && value[W_LO-1];
  wire [W_HI:0] hi_sum = {1'b0, hi_q} + {1'b0, {W_HI{extend_q}}} + {{W_HI{1'b0}}, carry_q};
  wire overflow = (SIGNED == 0) && hi_sum[W_HI];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_q <= {W_LO{1'b0}};
      carry_q <= 1'b0;
      extend_q <= 1'b0;
      hi_q <= {W_HI{1'b0}};
      sat_q <= 1'b0;
      result_q <= {W_SUM{1'b0}};
    end else begin
      lo_q <= lo_sum[W_LO-1:0];
      carry_q <= lo_sum[W_LO];
      extend_q <= extend;
      if (fresh) begin
        hi_q  <= {W_HI{1'b0}};
        sat_q <= 1'b0;
      end else begin
        hi_q  <= hi_sum[W_HI-1:0];
        sat_q <= sat_q | overflow;
      end
      if (capture) begin
        result_q <= (sat_q || overflow) ? {W_SUM{1'b1}} : {hi_sum[W_HI-1:0], lo_q};
      end
    end
  end

  assign result = result_q;

endmodule
