// Equalizer tap word

module msl_eq_tap_word (
    clk,
    rst_n,
    init,
    swap,
    rescale,
    gain,
    gain_limits,
    upd_en,
    delta,
    partner_in_range,
    partner_over,
    partner_scaled,
    partner_acc,
    word_in_range,
    word_over,
    word_scaled,
    word_acc,
    tap
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_ACC = 32;

  parameter [W_ACC-1:0] START = {W_ACC{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire init;
  input wire swap;
  input wire rescale;
  input wire [W_TAP-1:0] gain;
  input wire [2*W_TAP-1:0] gain_limits;
  input wire upd_en;
  input wire [2*W_ACC-1:0] delta;
  input wire [1:0] partner_in_range;
  input wire [1:0] partner_over;
  input wire [2*W_ACC-1:0] partner_scaled;
  input wire [2*W_ACC-1:0] partner_acc;
  output wire [1:0] word_in_range;
  output wire [1:0] word_over;
  output wire [2*W_ACC-1:0] word_scaled;
  output wire [2*W_ACC-1:0] word_acc;
  output wire [2*W_TAP-1:0] tap;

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

  genvar part;

  generate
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
      wire [W_ACC-1:0] partner_saturated;
      wire take_own;
      wire take_partner;
      reg [W_ACC-1:0] acc_other;
      wire [W_ACC-1:0] acc_d;

      // Subtract the step and saturate
      assign diff = $signed(
          {acc[W_ACC-1], acc}
      ) - $signed(
          {delta[part*W_ACC+W_ACC-1], delta[part*W_ACC+:W_ACC]}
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
      assign partner_saturated = partner_over[part] ?
          {1'b0, {(W_ACC - 1) {1'b1}}} : {1'b1, {(W_ACC - 1) {1'b0}}};

      // Select the product late
      // The product enters the register through one AND-OR level, with every select and the
      // other sources settled beside the multiply, because a mux chain after it misses timing.
      assign take_own = !init && rescale && !swap && in_range;
      assign take_partner = !init && rescale && swap && partner_in_range[part];

      always @(*) begin
        if (init) acc_other = (part == 0) ? START : {W_ACC{1'b0}};
        else if (rescale && swap)
          acc_other = partner_in_range[part] ? {W_ACC{1'b0}} : partner_saturated;
        else if (rescale) acc_other = in_range ? {W_ACC{1'b0}} : saturated;
        else if (swap) acc_other = partner_acc[part*W_ACC+:W_ACC];
        else if (upd_en) acc_other = acc_next;
        else acc_other = acc;
      end

      assign acc_d = ({W_ACC{take_own}} & scaled) |
          ({W_ACC{take_partner}} & partner_scaled[part*W_ACC+:W_ACC]) | acc_other;

      // Load the accumulator
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) acc <= (part == 0) ? START : {W_ACC{1'b0}};
        else acc <= acc_d;
      end

      assign word_in_range[part] = in_range;
      assign word_over[part] = over;
      assign word_scaled[part*W_ACC+:W_ACC] = scaled;
      assign word_acc[part*W_ACC+:W_ACC] = acc;
      assign tap[part*W_TAP+:W_TAP] = acc[W_ACC-1-:W_TAP];
    end
  endgenerate

endmodule
