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
  genvar part;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam integer SWAP_WORD = (word < ROW_WORDS) ? word + ROW_WORDS : word - ROW_WORDS;
      localparam [W_ACC-1:0] START = ((word == FIR_XX * T + C) || (word == FIR_YY * T + C)) ?
          ACC_ONE : {W_ACC{1'b0}};

      // Local gain and limits
      // Each word registers its own copy of the gain and its tap limits, so that no flop drives the
      // whole bank. Both are stable in the cycle before a rescale. Keep sits on the process,
      // because Yosys merges equal flops that carry it only on the reg.
      reg [W_TAP-1:0] gain_copy;
      reg signed [W_TAP-1:0] tap_max;
      reg signed [W_TAP-1:0] tap_min;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) {gain_copy, tap_max, tap_min} <= {(3 * W_TAP) {1'b0}};
        else {gain_copy, tap_max, tap_min} <= {gain, gain_limits};
      end

      for (part = 0; part < 2; part = part + 1) begin : g_part
        reg [W_ACC-1:0] acc;
        wire signed [W_ACC:0] diff;
        reg [W_ACC-1:0] acc_next;
        // The two top bits of the product are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*W_TAP-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [W_ACC-1:0] scaled;
        wire over;
        wire under;
        wire in_range;
        wire [W_ACC-1:0] saturated;
        wire take_own;
        wire take_partner;
        reg [W_ACC-1:0] acc_other;
        wire [W_ACC-1:0] acc_d;

        // Subtract the step and saturate
        assign diff = $signed(
            {acc[W_ACC-1], acc}
        ) - $signed(
            {delta[(2*word+part)*W_ACC+W_ACC-1], delta[(2*word+part)*W_ACC+:W_ACC]}
        );

        always @(*) begin
          if (diff[W_ACC] != diff[W_ACC-1]) acc_next = {diff[W_ACC], {(W_ACC - 1) {~diff[W_ACC]}}};
          else acc_next = diff[W_ACC-1:0];
        end

        // Scale the tap
        // The row swap selects between scaled words, which gives the same result as scaling the
        // swapped word because both rows use one gain, and keeps the swap out of the multiplier.
        assign product = $signed(acc[W_ACC-1-:W_TAP]) * $signed(gain_copy);
        assign scaled = {product[2*W_TAP-3:0], 2'b00};

        // Check the tap limits
        // The limits of the gain decide saturation from the tap alone, in parallel with the
        // multiply, because the top product bits arrive last. They hold only for a positive gain.
        assign over = $signed(acc[W_ACC-1-:W_TAP]) > tap_max;
        assign under = $signed(acc[W_ACC-1-:W_TAP]) < tap_min;
        assign in_range = !over && !under;
        assign saturated = over ? {1'b0, {(W_ACC - 1) {1'b1}}} : {1'b1, {(W_ACC - 1) {1'b0}}};

        // Select the product late
        // The product enters the register through one AND-OR level, with every select and the
        // other sources settled beside the multiply, because a mux chain after it misses timing.
        assign take_own = !init && rescale && !swap && in_range;
        assign take_partner = !init && rescale && swap && g_word[SWAP_WORD].g_part[part].in_range;

        always @(*) begin
          if (init) acc_other = (part == 0) ? START : {W_ACC{1'b0}};
          else if (rescale && swap)
            acc_other = g_word[SWAP_WORD].g_part[part].in_range ?
                {W_ACC{1'b0}} : g_word[SWAP_WORD].g_part[part].saturated;
          else if (rescale) acc_other = in_range ? {W_ACC{1'b0}} : saturated;
          else if (swap) acc_other = g_word[SWAP_WORD].g_part[part].acc;
          else if (upd_en) acc_other = acc_next;
          else acc_other = acc;
        end

        assign acc_d = ({W_ACC{take_own}} & scaled) |
            ({W_ACC{take_partner}} & g_word[SWAP_WORD].g_part[part].scaled) | acc_other;

        // Load the accumulator
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) acc <= (part == 0) ? START : {W_ACC{1'b0}};
          else acc <= acc_d;
        end

        assign taps[(2*word+part)*W_TAP+:W_TAP] = acc[W_ACC-1-:W_TAP];
      end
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
