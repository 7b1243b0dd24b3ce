// Channel generator DPI imports
`ifndef MSL_CHANNEL_SVH
`define MSL_CHANNEL_SVH

// Create a channel for build p with every impairment off, then change settings by name:
// format, next_format, start_symbol, frame_on, cd_ps_nm, pol_theta, pol_phase,
// skew_xi, skew_xq, skew_yi, skew_yq, cfo_hz, linewidth_hz, awgn_on, esn0_db,
// esn0_step_block, esn0_step_db (Es/N0 changed to esn0_step_db from that ADC block on),
// clock_ppm, synth_ppm_per_lsb, synth_delay, synth_tau, adc_gain, cfo_rate_hz_per_s,
// signal_on, burst_block, burst_blocks, burst_gain (ADC blocks with the gain raised),
// pilot_error_every, pilot_error_pols (every n-th pilot sent with its in-phase sign inverted),
// slip_at, slip_pols, slip_turn (a step of slip_turn quadrants at symbol slip_at),
// unshaped (1 sends each symbol as one sample with zero between symbols, no root-raised-cosine
// filter), x_carrier_phase (sent X polarization turned by a phase in rad), y_carrier_phase, y_carrier_hz
// (sent Y polarization turned against X by a phase in rad and a frequency)
import "DPI-C" function chandle msl_channel_new(input int p, input int seed);
import "DPI-C" function int msl_channel_set_param(input chandle h, input string name,
                                                  input real value);

// States: cfo_hz, pilot_errors_x, pilot_errors_y, slips_sent, tx_symbol, adc_block. An
// unknown name stops the run.
import "DPI-C" function real msl_channel_get_param(input chandle h, input string name);
import "DPI-C" function void msl_channel_set_point_label(input chandle h, input int format,
                                                         input int point, input int label);
import "DPI-C" function int msl_channel_label_word(input chandle h, input int index);

// One block per call. tx_x/tx_y are symbols b*P to b*P+P-1 of block b in symbol LSBs, and
// info[k] holds the payload flag (bit 0), format (bits 2:1), superframe position
// (bits 15:3) and the pilot error flags of X and Y (bits 16 and 17) of symbol k. Symbol k sits at field sample 2k, and ADC sample n of block b
// reads the field at b*S + n - delay_samples - skew, so a positive skew delays the lane.
import "DPI-C" function void msl_channel_next(
    input chandle h, input int freq_corr, output int xi[], output int xq[], output int yi[],
    output int yq[], output int tx_x[], output int tx_y[], output int bits_x[],
    output int bits_y[], output int info[], output int clip_count, output real delay_samples);

// Dispersion compensation bank words for reg_cd_wr_data, and the delay that keeps the
// group delay at a carrier offset across a bank change
import "DPI-C" function void msl_channel_cd_bank_dpi(
    input int p, input real cd_ps_nm, input real wavelength_nm, input real delay,
    output int coef[]);
import "DPI-C" function real msl_channel_cd_delay_dpi(
    input int p, input real delay, input real cd_old_ps_nm, input real cd_new_ps_nm,
    input real wavelength_nm, input real cfo_hz);
import "DPI-C" function void msl_channel_free(input chandle h);

`endif
