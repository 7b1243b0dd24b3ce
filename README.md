# Marsala-DSP

Marsala-DSP is the receive DSP of a dual-polarization coherent transceiver, in
Verilog-2005. It takes four 8-bit ADC sample streams at two samples per symbol
and delivers 4-bit max-log LLRs to the FEC on AXI4-Stream. The whole datapath
runs on one 480 MHz clock and advances one block of P symbols per polarization
every cycle.

| Build | P | Symbol rate | Formats | File list |
|---|---|---|---|---|
| Large | 128 | 61.44 GBd | QPSK, 16QAM, 32QAM, 64QAM | `rtl/msl_large.f` |
| Small | 64 | 30.72 GBd | QPSK, 16QAM, 32QAM | `rtl/msl_small.f` |
| Reduced (regression only) | 32 | 15.36 GBd | all four | `rtl/msl_p32.f` |

## Block diagram

```
 adc_xi/xq/yi/yq                                             m_axis_t*
      |                                                          ^
      v                                                          |
 +---------+   +--------+   +---------+   +-----------+   +------+-----+
 | ingest  |-->| timing |-->|   cdc   |-->| equalizer |-->|    freq    |
 | DC, skew|   | Farrow |   | FFT x H |   | 2x2 T/2   |   | NCO derot. |
 | Gram-   |   | NCO    |<--| IFFT    |   | block-LMS |   +------+-----+
 | Schmidt |   |        |TED| Godard  |   |           |<-+       |
 +---------+   +---+----+   +---------+   +-----------+  |DD    v
                   |                                     |  +---------+
          synth_freq_corr                                +--|   cpr   |
                                                            |  PCPE   |
 +------------------------------------------+               +----+----+
 | ctrl: APB4 registers, sequencer, timer,  |                    v
 | commit, monitor, reset synchronizers     |  +---------+  +---------+
 +------------------------------------------+  |  demap  |<-|  frame  |
   tags and settings to every unit             | max-log |  | sync,   |
                                               +---------+  | slips   |
                                                            +---------+
```

## Features

- Ingest with per-lane DC removal, fractional skew and Gram-Schmidt I/Q
  orthogonalization, frozen on saturated blocks.
- Timing interpolator with NCO, integer delay for alignment plus 32 samples of
  tracking either way, and a split loop filter with the integral path on the
  sampling-clock port.
- Overlap-save dispersion compensation with fully parallel pipelined FFT and
  IFFT, two coefficient banks with a hitless swap, and a Godard detector over
  the widened roll-off bins.
- 2x2 butterfly equalizer, T/2-spaced, with block-LMS update in CMA, RDE and
  decision-directed modes, centre-spike start, row swap and tap snapshot.
- Frequency derotation with a fourth-power coarse estimator and pilot
  tracking.
- Multi-format PCPE carrier recovery as described in "Multi-Format Carrier
  Phase Recovery Using a Programmable Circuit" (Section 2), with per-format
  LSB masks, magnitude scaling, windows of 32 to 256 symbols and unwrapping by
  a 2-bit prefix sum.
- Frame sync on a 64-symbol sync word with swap and quadrant detection, pilot
  slip correction and an alignment monitor.
- Max-log demapper with a software label table and AXI4-Stream output with
  the hold, drop and gap rules.
- APB4 register file with shadow, staging and atomic commit at a named
  superframe, acquisition sequencer and performance monitor.

The documents are in `doc/`. `doc/interface.rst` specifies the ports and the
register map, `doc/units/` each unit, and `doc/design_review.rst` the review
findings with the tests that cover them. The C register header is
`sw/include/msl_regs.h`.

## Build and test

The test command is:

```
make lint elab formal test mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the large and small builds |
| `make elab` | Yosys reads each build, rejects latches and runs `check -assert` |
| `make formal` | SymbiYosys proofs of the sequencer and the commit registers |
| `make test` | Every test of `dv/tests.list`, both full-width builds included |
| `make sim TEST="name ..."` | The named tests |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy, with the passing runs of `make test` as baselines when both run in one command |
| `make accuracy` | The fixed-point receiver model against its floating-point twin, both builds, with SciPy's erfc theory |
| `make acquisition` | Cold start and relock of the chained model at -2.5, 0 and +2.5 GHz, both builds |
| `make synth` | Yosys synthesis of every unique module onto ASAP7 and OpenSTA timing at 480 MHz |

The testbenches are SystemVerilog run by Verilator, and the expected values
come from the bit-exact C model in `dv/model/` over DPI. The channel generator
is in `dv/channel/`. Verilator compiles the repeated modules once each as
hierarchical blocks (`dv/verilator/hier.vlt`), so the full-width builds are
simulated without RTL changes. `.ci/run` installs the Debian packages it needs
(`time`, `ccache`, `python3-numpy`, `python3-scipy`) and runs the test command
with the system Python, which has SciPy. Verilator 5.052, slang, Yosys with
`read_slang` and SymbiYosys are expected on the path.

Only Verilator waivers are in `rtl/lint/waivers.vlt`. Every module includes
the whole localparam set of its build, so unused parameters are waived.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| ADC-to-LLR latency, end to end at the ports | 126 cycles at P = 32, the same for every block of the run (125 from the ADC block that holds the last symbol of an aligned block, limit 600) | `top_e2e_p32`, `make test` |
| End-to-end QPSK, clean channel, cold start, frame at symbol 1234 | 0 bit errors in 94,488 payload bits, every LLR and every unit boundary equal to the chained model | `top_e2e_p32`, `make test` |
| Equalizer update loop | 45 cycles large, 46 small, 48 at P = 32 (limit 64) | `eq_dd_*`, `make test` |
| Equalizer update loop, output block to first output on new taps, chained model | 53 cycles large, 54 small (limit 64), 56 at P = 32 from an earlier run | `make acquisition` |
| Cold start of the chained model, +2.5 GHz, 20 ppm, every impairment | 1,851,264 symbols large, 687,744 small (limit 2,000,000), BER after lock 2.35e-3 and 2.16e-3 | `acquire_large`, `acquire_small`, `make test` |
| Relock after a timing range error, chained model, -2.5 GHz | 1,662,336 symbols large, 664,704 small (limit 2,000,000) | `acquire_range_large`, `acquire_range_small`, `make test` |
| Cold start with X and Y exchanged by the channel, chained model | 1,867,648 symbols large, 704,128 small, BER after lock 2.40e-3 and 3.48e-3 | `acquire_exchanged_large`, `acquire_exchanged_small`, `make test` |
| CPR fixed-point penalty against its floating-point twin | at most 0.09 dB at BER 1e-2, every format, A = 96, 200 kHz | `model_cpr_accuracy`, `make test` |
| Receiver model penalty against its floating-point twin, equalizer to LLRs, A = 96, 200 kHz | at most 0.21 dB at BER 1e-2 (32QAM, large build), every format in both builds (limit 0.3) | `make accuracy` |
| FFT against NumPy at N = 128 | worst error 1.34 LSB, rms 0.39 (bound 8.45 and 1.0) | `fft_p32`, `make test` |

The penalties of `make accuracy` per format and build, with their 95%
intervals, and every case of `make acquisition` are in `doc/verification.rst`.

## Known issues

- The carrier-recovery phase of the RTL can differ from the model by a
  whole quadrant from reset on. The window sums (`msl_cpr_window`,
  `msl_cpr_cov`) are not reset, so the first valid windows after reset mix in
  the random start values, and the unwrap carries the resulting quadrant for
  good. The pilots remove it, so the LLRs still equal the model, but the
  `cpr_y`, `cpr_phase_y` and `frm_y` boundaries differ. This fails
  `top_e2e_small` and `top_reset_core_p32` (seed-dependent; `top_e2e_p32`
  passes). The planned fix is to reset the window sums, which the model
  already assumes.
- The top-level testbench pairs received and sent superframes on the first
  superframe-start beat, which at P = 64 and above carries only sync
  symbols, so the bit error count of `top_e2e_small` is wrong.
  `top_e2e_large` has not completed a run. The latency is therefore measured
  at P = 32 only.
- `top_reset_core_p32`, `top_reset_bus_p32`, `top_backpressure_p32`,
  `top_regs_p32` and `top_monitor_p32` have not completed a run since the
  end-to-end flow first locked. The large-build reset, backpressure, register
  and monitor tests are not written yet.
- `fft_small`, `fft_large`, `cdc_small`, `cdc_large` and `cdc_ted_large` have
  not completed a run, because their builds took 45 to 90 minutes each on the
  loaded machine. `cdc_ted_small`, `demap_small` and `demap_large` passed.
- The listed tests above and `cpr_pairs_small` are in
  `dv/known_failures.list`. `cpr_pairs_small` agrees with the model on every
  block, but one short 32QAM segment at A = 32 reaches an error-to-reference
  ratio of 0.0217 against the testbench limit of 0.02.
- The large build acquires with a 7% margin (1.85 to 1.87 million symbols
  against 2,000,000), because the timing loop cannot hold a 20 ppm offset
  until the integral path has pulled in. A relock through the timing step,
  after loss of signal or a timing range error, repeats most of that and
  takes 1.59 to 1.66 million symbols.
- The BER in the first superframes after lock depends on the channel draw,
  and `make acquisition` fails two of its BER checks (limit 1e-2). The small
  build at -20 ppm with a static timing phase (`clock`) locks with a BER of
  6.42e-2, which settles below 1e-2 only after some 20 superframes. The
  large build once relocked after loss of signal with a BER of 0.104, and the
  same case with the loss eight superframes later gave 3.5e-3. The
  regression cases pass with their fixed seeds, but a change anywhere in the
  chain can move them onto a failing draw. In the `clock` case the frequency
  word enters the pilot-aided tracking at 503,072 against 546,133 for
  +1 GHz, and the tracking removes the error only slowly while the equalizer
  taps rotate to follow it. A draw that entered at 554,784 gave a BER of
  2.4e-3 at once. The frequency unit's hand-over from the coarse estimate is
  therefore the first suspect.
- The top-level RTL acquisition, closed-loop and reconfiguration flows, every
  format at the top level, and the phase-continuity and same-setting
  invariants as bound checkers are not written yet.
- `make synth` has not completed for either build. The recorded run finished
  9 of 34 large-build runs, so build totals and most units are not timed.
  Slacks are before placement and without wire parasitics.
- The FFT still takes its twiddles through ports, so a separately
  synthesized butterfly carries four general multipliers. A stage of
  butterflies with constant twiddle parameters and multiplier-free trivial
  butterflies was tried. Synthesis estimated one 512-point FFT at about
  4.2 million cells against 11.35 million, and one constant butterfly missed
  480 MHz by 24.2 ps. It was taken out again, because with it `tb_fft` took
  three times as long to build at P = 32 and one compile of `tb_cdc` at
  P = 32 ran out of memory at 16 GB, most likely because Verilator compiles
  every distinct butterfly parameter set as a class of its own.
- `make coverage`, `make pnr` and formal proofs beyond the control unit are
  not built.
- Mutants are not part of CI yet. The mutant rows run by `make mutants` were
  last measured at about 3,150 processor seconds. 23 rows are killed, m01 by
  `ram_macro` and m20 by `cdc_p32`, five are proved equivalent, and m23 is
  waived (`dv/mutants/results.rst`).
- The whole-model accuracy starts at the equalizer input. Ingest, timing and
  dispersion compensation are not in that chain, so their rounding is not
  part of the figure.
- A full run of `make test` has not been timed, on eight cores or on two.
  The processor time is dominated by the FFT-heavy and top-level testbench
  builds, and a partial run already wrote 23 GB into `build/`.
- slang `-Weverything` reports sign-conversion and mixed-width warnings in
  several units. Lint runs slang with `-Wextra`.
- The RAM macro models return old data when a read and a write hit the same
  word on one edge, because the macro libraries do not specify it.
- Only 6 bits of the timing phase reach the interpolator (1/64 sample).
- The CPR window checks the epoch by parity, so it is exact only when commits
  are at least 8 sub-blocks apart, which the commit controller guarantees.
- The pilot vote sees only the net turn between pilots, so two slips in one
  pilot period give one correction, or none when they cancel.
- The pilot error counts of `top_monitor_p32` are checked against the model,
  because the channel generator cannot flip chosen pilots.
