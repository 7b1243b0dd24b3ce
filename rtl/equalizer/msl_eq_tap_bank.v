// Equalizer tap accumulators and snapshot

module msl_eq_tap_bank (
    clk,
    rst_n,
    init,
    swap,
    rescale,
    gain,
    gain_limits,
    upd_en,
    delta,
    snap,
    read_en,
    tap_addr,
    taps,
    tap_rdata
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer T = EQ_TAPS;
  localparam integer C = (EQ_TAPS - 1) / 2;
  localparam integer WORDS = 4 * T;
  localparam integer ROW_WORDS = 2 * T;
  localparam integer W_ACC = 32;
  localparam [W_ACC-1:0] ACC_ONE = 32'h4000_0000;
  localparam integer FIR_XX = 0;
  localparam integer FIR_YY = 3;

  input wire clk;
  input wire rst_n;
  input wire init;
  input wire swap;
  input wire rescale;
  input wire [W_TAP-1:0] gain;
  input wire [2*W_TAP-1:0] gain_limits;
  input wire upd_en;
  input wire [WORDS*2*W_ACC-1:0] delta;
  input wire snap;
  input wire read_en;
  input wire [W_EQ_TAPADDR-1:0] tap_addr;
  output wire [WORDS*2*W_TAP-1:0] taps;
  output reg [31:0] tap_rdata;

  reg [WORDS*2*W_TAP-1:0] snapshot;
  wire [31:0] snap_word[0:(1<<W_EQ_TAPADDR)-1];

  genvar word;
  genvar pair;

  generate
    for (pair = 0; pair < ROW_WORDS; pair = pair + 1) begin : g_pair
      localparam integer SECOND = pair + ROW_WORDS;
      localparam [W_ACC-1:0] START_FIRST = (pair == FIR_XX * T + C) ? ACC_ONE : {W_ACC{1'b0}};
      localparam [W_ACC-1:0] START_SECOND = (SECOND == FIR_YY * T + C) ? ACC_ONE : {W_ACC{1'b0}};

      // Pair each word of the first row with its swap partner in the second
      msl_eq_tap_pair #(
          .START_FIRST (START_FIRST),
          .START_SECOND(START_SECOND)
      ) u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .init        (init),
          .swap        (swap),
          .rescale     (rescale),
          .gain        (gain),
          .gain_limits (gain_limits),
          .upd_en      (upd_en),
          .delta_first (delta[(2*pair)*W_ACC+:2*W_ACC]),
          .delta_second(delta[(2*SECOND)*W_ACC+:2*W_ACC]),
          .tap_first   (taps[(2*pair)*W_TAP+:2*W_TAP]),
          .tap_second  (taps[(2*SECOND)*W_TAP+:2*W_TAP])
      );
    end
  endgenerate

  // Copy the taps for readback
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snapshot <= {(WORDS * 2 * W_TAP) {1'b0}};
    else if (snap) snapshot <= taps;
  end

  generate
    for (word = 0; word < (1 << W_EQ_TAPADDR); word = word + 1) begin : g_read
      if (word < WORDS) begin : g_used
        assign snap_word[word] = {
          snapshot[(2*word+1)*W_TAP+:W_TAP], snapshot[(2*word)*W_TAP+:W_TAP]
        };
      end else begin : g_unused
        assign snap_word[word] = 32'd0;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_rdata <= 32'd0;
    else if (read_en) tap_rdata <= snap_word[tap_addr];
    else tap_rdata <= 32'd0;
  end

endmodule
