// Complex product terms

module msl_eq_cmul (
    clk,
    a,
    b,
    prod_rr,
    prod_ii,
    prod_ri,
    prod_ir
);

  parameter integer W_A = 16;
  parameter integer W_B = 10;

  localparam integer W_PROD = W_A + W_B;

  input wire clk;
  input wire [2*W_A-1:0] a;
  input wire [2*W_B-1:0] b;
  output reg [W_PROD-1:0] prod_rr;
  output reg [W_PROD-1:0] prod_ii;
  output reg [W_PROD-1:0] prod_ri;
  output reg [W_PROD-1:0] prod_ir;

  wire signed [W_A-1:0] a_re;
  wire signed [W_A-1:0] a_im;
  wire signed [W_B-1:0] b_re;
  wire signed [W_B-1:0] b_im;

  assign a_re = $signed(a[W_A-1:0]);
  assign a_im = $signed(a[2*W_A-1:W_A]);
  assign b_re = $signed(b[W_B-1:0]);
  assign b_im = $signed(b[2*W_B-1:W_B]);

  // Register the four real products
  always @(posedge clk) begin
    prod_rr <= a_re * b_re;
    prod_ii <= a_im * b_im;
    prod_ri <= a_re * b_im;
    prod_ir <= a_im * b_re;
  end

endmodule
