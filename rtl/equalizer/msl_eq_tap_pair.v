// Equalizer tap word pair

module msl_eq_tap_pair (
    clk,
    rst_n,
    init,
    swap,
    rescale,
    gain,
    gain_limits,
    upd_en,
    delta_first,
    delta_second,
    tap_first,
    tap_second
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam integer W_ACC = 32;

  parameter [W_ACC-1:0] START_FIRST = {W_ACC{1'b0}};
  parameter [W_ACC-1:0] START_SECOND = {W_ACC{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire init;
  input wire swap;
  input wire rescale;
  input wire [W_TAP-1:0] gain;
  input wire [2*W_TAP-1:0] gain_limits;
  input wire upd_en;
  input wire [2*W_ACC-1:0] delta_first;
  input wire [2*W_ACC-1:0] delta_second;
  output wire [2*W_TAP-1:0] tap_first;
  output wire [2*W_TAP-1:0] tap_second;

  wire [1:0] first_in_range;
  wire [1:0] first_over;
  wire [2*W_ACC-1:0] first_scaled;
  wire [2*W_ACC-1:0] first_acc;
  wire [1:0] second_in_range;
  wire [1:0] second_over;
  wire [2*W_ACC-1:0] second_scaled;
  wire [2*W_ACC-1:0] second_acc;

  // Cross the row swap between the two words
  // The swap moves a word between the rows through the partner's scaled product, which is not
  // registered, so both words of a swap are kept in one module.
  msl_eq_tap_word #(
      .START(START_FIRST)
  ) u_first (
      .clk             (clk),
      .rst_n           (rst_n),
      .init            (init),
      .swap            (swap),
      .rescale         (rescale),
      .gain            (gain),
      .gain_limits     (gain_limits),
      .upd_en          (upd_en),
      .delta           (delta_first),
      .partner_in_range(second_in_range),
      .partner_over    (second_over),
      .partner_scaled  (second_scaled),
      .partner_acc     (second_acc),
      .word_in_range   (first_in_range),
      .word_over       (first_over),
      .word_scaled     (first_scaled),
      .word_acc        (first_acc),
      .tap             (tap_first)
  );

  msl_eq_tap_word #(
      .START(START_SECOND)
  ) u_second (
      .clk             (clk),
      .rst_n           (rst_n),
      .init            (init),
      .swap            (swap),
      .rescale         (rescale),
      .gain            (gain),
      .gain_limits     (gain_limits),
      .upd_en          (upd_en),
      .delta           (delta_second),
      .partner_in_range(first_in_range),
      .partner_over    (first_over),
      .partner_scaled  (first_scaled),
      .partner_acc     (first_acc),
      .word_in_range   (second_in_range),
      .word_over       (second_over),
      .word_scaled     (second_scaled),
      .word_acc        (second_acc),
      .tap             (tap_second)
  );

endmodule
