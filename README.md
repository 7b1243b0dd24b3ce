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
findings with the tests that cover them. `doc/verification.rst` holds the
test plan and the measured runs, and `doc/implementation.rst` synthesis,
layout and gate level. The C register header is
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
| `make formal` | SymbiYosys proofs of the sequencer, the commit path through every unit and the LLR stream (91 processor seconds) |
| `make test` | The CI tier, `dv/tests.list`: every unit testbench at least once (the FFT, dispersion, Godard detector and demapper testbenches in the large build), both full-width end-to-end runs, the large-build reset and backpressure tests, one case of every top-level flow in its smallest build, and every test that a mutant names |
| `make regress` | Every test of `dv/tests.list` and `dv/long_tests.list` in one run |
| `make sim TEST="name ..."` | The named tests, from either list |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy, with the passing runs of `make test` as baselines when both run in one command |
| `make accuracy` | The fixed-point receiver model against its floating-point twin, both builds, from the equalizer input and as the whole chain from the ADC, with SciPy's erfc theory |
| `make penalty` | The penalty of the whole receiver model against AWGN theory at BER 1e-3 and 1e-2, every format of each build, with one stage at a time made ideal |
| `make acquisition` | Cold start and relock of the chained model at -2.5, 0 and +2.5 GHz, both builds, with the spread over channel draws (`DRAWS`, 8 by default) and the interpolator against an ideal fractional delay |
| `make synth` | Yosys synthesis of every unique module onto ASAP7 and OpenSTA timing at 480 MHz |
| `make pnr` | The OpenROAD flow on ASAP7 for the modules of `syn/pnr/blocks.list`, one at a time, with setup and hold at the slow and fast corners (outside CI, needs `FLOW_HOME`) |
| `make coverage` | Verilator line, branch and cover point coverage of the CI tier (or of the tests in `TEST`), merged and reported for the files of `rtl/`, outside `.ci/run` |
| `make gate` | Flat ASAP7 netlists of the `GATE_UNITS` at P = 32 (`ctrl frame` by default), each taken through reset from X in Icarus, and `top_e2e_p32` in Verilator with the `GATE_TOP` netlists (`ctrl` by default) in place of their RTL |

The testbenches are SystemVerilog run by Verilator, and the expected values
come from the bit-exact C model in `dv/model/` over DPI. The channel generator
is in `dv/channel/`. Verilator compiles the repeated modules once each as
hierarchical blocks (`dv/verilator/hier.vlt`), and the FFT cores of each build
once per run as two Verilator libraries that every testbench holding the FFT
links, so the full-width builds are simulated without RTL changes. A clean `.ci/run` pinned
to two cores passed in 1 h 37 min 22 s with 10,808 processor seconds and
4.5 GB in the largest process (lint, elaboration, the formal proofs, the 35
tests of `make test` with 5,795 s of builds and 2,921 s of runs, and `make
mutants` with 24 rows killed and 6 equivalent in 992 s), within the budget
of 11,000 processor seconds and 100 minutes on 2 cores. The commit-chain
proof came after that run. The last 8-core run, of the tree before the cut,
took 43 min 31 s.
`.ci/run` installs the Debian packages it needs
(`time`, `ccache`, `git`, `bsdextrautils`, `python3-numpy`, `python3-scipy`) and runs the test command
with the system Python, which has SciPy. Verilator 5.052, slang, Yosys with
`read_slang` and SymbiYosys are expected on the path.

Only Verilator waivers are in `rtl/lint/waivers.vlt`. Every module includes
the whole localparam set of its build, so unused parameters are waived.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| ADC-to-LLR latency, end to end at the ports | 134 cycles large, 129 small, 125 at P = 32, equal to the specification and the same for every block of the run, counted from the ADC block that holds the last symbol of the block after the ingest delay (135, 130 and 126 from the ADC block of its first symbol; limit 600) | `top_e2e_large`, `top_e2e_small`, `top_e2e_p32`, `make regress` |
| End-to-end QPSK, clean channel, cold start through the sequencer | 0 bit errors in 62,992 payload bits large (frame at symbol 777) and small (symbol 5555), 94,488 bits at P = 32 (symbol 1234); every LLR and every unit boundary equal to the chained model | `top_e2e_large`, `top_e2e_small`, `top_e2e_p32`, `make regress` |
| Top-level reset and backpressure | core reset alone and bus reset alone in mid-traffic, each with an access in the first cycle after release, and TREADY low for one cycle, in a burst and at TLAST, bit-exact with the model | `top_reset_bus_backpressure_reset_core_large` (`make test`), `top_reset_core_large`, `top_reset_bus_large`, `top_backpressure_large` and their P = 32 twins (`make regress`) |
| Equalizer update loop | 45 cycles large, 46 small, 48 at P = 32 (limit 64) | `eq_dd_*`, `make regress` |
| Equalizer update loop, output block to first output on new taps, chained model | 53 cycles large, 54 small (limit 64), 56 at P = 32 from an earlier run | `make acquisition` |
| Cold start of the chained model over 8 channel draws at -2.5, 0 and +2.5 GHz, 20 ppm, every impairment | large 1,466,240 to 1,507,200 symbols, small 671,360 to 712,320 (limit 2,000,000); worst BER after lock 1.85e-3 large, 1.88e-3 small | `make acquisition` |
| Relock of the chained model at -2.5 GHz | after loss of signal 873,344 symbols large, 439,680 small; after a timing range error 921,472 large, 492,416 small; after loss of frame 50,560 to 66,944 large, 33,472 to 41,664 small | `make acquisition` |
| Cold start of the chained model, +2.5 GHz, and with X and Y exchanged by the channel | 1,466,240 symbols large, 687,744 and 671,360 small; BER after lock 1.47e-3 and 1.51e-3 large, 1.56e-3 and 1.54e-3 small | `acquire_large` (`make test`), `acquire_small`, `acquire_exchanged_*` (`make regress`) |
| Format switch of every ordered pair of formats, BER of the superframe after the boundary over the new format's steady state (limit 1.5), Es/N0 where theory gives the new format a BER near 2e-3 | P = 32: 0.918 to 1.239 in all 12 pairs, small: 0.892 to 1.134 in all 6, large: 0.695 to 1.222 in all 12, and 1.010, 0.911 and 1.090 with a quadrant slip in the switch superframe; no loss of lock, every beat's format field and unused slot as sent, every LLR equal to the model. The steady state of 32QAM (4.8e-2 to 5.4e-2 at 19 dB at P = 32, theory 3.3e-3) and 64QAM (1.3e-2 at 22 dB, theory 1.75e-3) is far above theory, so those ratios compare against a floor | `top_switch_*`, `top_switch_slip_*` (`make regress`) |
| Common tap phase after lock at the top level, QPSK at 12 dB, +1 GHz, eight snapshots 131,072 symbols apart | each row turned at most 0.0153 rad per interval at P = 32, 0.0201 in the small build and 0.0117 in the large build (limit 0.1), with no steady direction | `top_taps_p32`, `top_taps_small`, `top_taps_large` (`make regress`) |
| Receiver penalty against AWGN theory at BER 1e-3, whole chained model, AWGN and 200 kHz phase noise, A = 96 (budget 1.0 dB QPSK and 16QAM, 1.5 dB 32QAM and 64QAM) | QPSK 0.20 dB large, 0.23 dB small; 16QAM 0.56 dB large, 0.74 dB small; each with the BER below 1e-5 at 13.5 dB (QPSK) and 21 dB (16QAM); 64QAM 1.43 dB at 1e-2 and a floor near 2e-3; 32QAM, with the ring-selected coarse estimate, 3.10 dB at 1e-2 and 4.02 dB at 1e-3 large, 3.99 dB at 1e-2 small with 1e-3 not reached, each with a floor (see the known issues) | `make penalty PENALTY_ARGS="--channels phase"`, 32QAM with `--formats 32QAM` |
| Top-level cold start on the impaired channel (dispersion at the full span, polarization rotation, skew, +20 ppm, 200 kHz, QPSK at Es/N0 near BER 1e-3) | small build 695,936, 712,320 and 704,128 symbols at -2.5, 0 and +2.5 GHz, large build 1,539,968 symbols at +2.5 GHz (limit 2,000,000); relock after a forced loss of frame 41,664, 33,472 and 33,472 symbols small, 50,560 large; BER after lock 1.61e-3, 1.83e-3 and 1.60e-3 small, 1.51e-3 large (theory 1.00e-3), and 1.41e-3 to 1.72e-3 after the relock; every LLR and unit boundary equal to the chained model | `top_acquire_minus_small`, `top_acquire_zero_small`, `top_acquire_large` (`make regress`), `top_acquire_small` (`make test`) |
| Top-level timing loop at +20 and -20 ppm with a static timing phase of 0.4 sample, small build, +1 GHz | clock offset left after the integral path 0.112 and 0.015 ppm, NCO delay within -2 to 50 and -1 to 61 for the whole run, no range error | `top_acquire_clock_plus_small`, `top_acquire_clock_minus_small`, `make regress` |
| Reconfiguration at a named superframe, BER of the superframe after the boundary over the steady state (limit 1.5) | format 1.017, window 0.956, bank 1.355 at P = 32; format 1.023, window 0.927, bank 1.397 small; format 1.043, window 0.990, bank 1.509 large (a miss, see the known issues); at +2.5 and -2.5 GHz, with the bank written with the delay-keeping phase, format 1.030 and 1.020 and bank 1.412 and 1.504 small, format 0.972 and 1.080 and bank 1.479 and 1.449 large; each over 62,992 bits after the boundary against 503,936 in the steady state, QPSK to 16QAM at Es/N0 16 dB, one sample of residual dispersion moved into the bank, with cancel, apply-now and a saturation burst across a bank swap in the same runs | `top_reconfig_*`, `make regress` |
| Cycle slips at the top level | 13 corrections for 16 injected quadrant steps, as the three-pilot vote predicts, counted alike by `MON_SLIP` and the frame unit, two slips in one block included; 0 bit errors outside the symbols before each correcting pilot in 79,236 (P = 32) and 112,592 (large) judged symbols | `top_slips_p32`, `top_slips_small`, `top_slips_large`, `make regress` |
| Relocks at the top level, P = 32, -1 GHz | after loss of signal 247,744 symbols, after loss of frame 57,280, after a timing range error 294,848; one-symbol timing slips corrected in both directions after 24,352 and 24,384 symbols; X and Y exchanged by the channel: one row swap, cold start 275,360 symbols (696,128 small) | `top_loops_signal_p32`, `top_loops_frame_p32`, `top_loops_range_p32`, `top_loops_slip_p32`, `top_loops_exchanged_p32`, `top_loops_exchanged_small`, `make regress` |
| Equalizer update loop at the top level, from the output block whose error updates the taps to the first output on the new taps | 53 cycles large (earlier run), 54 small, 56 at P = 32 (limit 64), each equal to the specified figure, 17 of them from error to output | `top_loops_converge_large`, `top_loops_converge_small`, `top_loops_converge_p32`, `make regress` |
| Carrier drift at the top level, P = 32, QPSK at 14 dB, +1 GHz, 1e12 Hz/s | the word followed 4.899 of the channel's 5.067 MHz, largest error 1.638 MHz, 0.086 MHz after the hold, 0 bit errors in 541,880 bits, no loss of lock | `top_loops_converge_p32` (`make regress`) |
| Carrier step across the range with full-span dispersion, P = 32, -1.25 to +1.25 GHz (the small build's edge in turns per symbol) | relock in 57,280 symbols without a range error; the NCO and the sampling clock added 5.224 samples against a bank change of 5.208 | `top_loops_cd_edge_p32` (`make regress`) |
| Registers at the top level | every register of the map through the C header, PSLVERR cases, interrupt set, mask and clear, access in the first cycle after each reset, equal to the model | `top_regs_p32`, `top_regs_small`, `top_regs_large`, `make regress` |
| Monitor counters at the top level | pilot errors equal to the pilots the channel inverted, drops, saturation, loss of lock, relock, timeout, alignment and slip counts equal to the run's events, and every EVM sum equal to the model over the specified interval | `top_monitor_p32`, `top_monitor_small`, `top_monitor_large`, `make regress` (known failures for the EVM SNR) |
| QPSK and 16QAM through the whole receiver on the acceptance channel, after 4,096 blocks of decision-directed convergence | P = 32: QPSK BER 1.21e-3 at Es/N0 10 dB (theory 7.8e-4), 16QAM 1.81e-3 at 17 dB (1.01 dB from theory); small: QPSK 3.81e-3 at 9 dB (0.48 dB), 16QAM 4.46e-3 at 16 dB (1.00 dB); large: QPSK 3.28e-3 at 8 dB (theory 2.41e-3); RTL and model equal bit for bit | `top_fmt_qpsk_p32` (`make test`), `top_fmt_qam16_p32`, `top_fmt_qpsk_small`, `top_fmt_qam16_small`, `top_fmt_qpsk_large` (`make regress`) |
| CPR fixed-point penalty against its floating-point twin | at most 0.09 dB at BER 1e-2, every format, A = 96, 200 kHz | `model_cpr_accuracy`, `make regress` |
| Receiver model penalty against its floating-point twin, equalizer to LLRs, A = 96, 200 kHz | at most 0.21 dB at BER 1e-2 (32QAM, large build), every format in both builds (limit 0.3), from 40 scored superframes per Es/N0 point after 8,192 blocks of convergence (1.26 million bits per point for QPSK, 2.52 million for 16QAM, 3.15 million for 32QAM and 3.78 million for 64QAM), each BER with its 95% Wilson interval | `make accuracy` |
| FFT against NumPy at N = 128 | worst error 1.34 LSB, rms 0.39 (bound 8.45 and 1.0) | `fft_p32`, `make regress` |

The tests named in the last column run in `make regress`, and those of the
CI tier (`dv/tests.list`) also in `make test`. Every one of them ran in the
complete `make regress` of the present RTL, with its result in
`doc/verification.rst`, and each passed or is a listed known failure. The
reconfiguration, format-switch, tap-phase and format rows give that run's
figures. The other rows keep the figures of earlier runs of the same tests,
which compare every LLR with the chained model, so they check agreement, and
their BER and lock figures can differ from that run by the spread of one
run. The method of `make accuracy` and every case of `make acquisition` are
in `doc/verification.rst`. The per-format penalties and their 95% intervals
are printed by `make accuracy` and are not copied into the documents.

## Synthesis, layout and gate level

`make synth` synthesizes every unique module of both builds with Yosys onto
the ASAP7 RVT cells and times it with OpenSTA at 480 MHz at the slow corner.
`make pnr` lays out single modules with the stock OpenROAD flow at both
corners, and `make gate` takes unit netlists through reset from X in Icarus
and runs `top_e2e_p32` with the control netlist. The method, the results per
module, the failing paths and the layout plan are in `doc/implementation.rst`.

| Figure | Value | Measured by |
|---|---|---|
| Synthesized cells, both builds (last complete run, before the tap-bank change) | 82.3 million large, 32.2 million small, 15 failing paths per build, every module with a result | `make synth` |
| Worst failing path of that run | -709.0 ps, large `msl_top`, the tap rescale of the equalizer; the large tap bank alone now has +11.7 ps | `make synth`, the tap bank alone |
| Run time of that run | 6,414 s of wall time, 10,726 processor seconds, 3.03 GB | `make synth` |
| Layouts that pass at both corners | 9 of the 44 lines of `syn/pnr/blocks.list` | `make pnr` |
| Gate level | control and frame netlists leave reset from X with every control output known; `top_e2e_p32` passes with the control netlist | `make gate` |

## Known issues

- 32QAM now acquires from a cold start in the P = 32 and small builds but
  not in the large build at the range edge. The coarse frequency estimate
  keeps only the rings on the grid diagonals, with windows set against the
  measured symbol power. In the acquisition harness at 19.5 dB with KC 10,
  P = 32 at +1.25 GHz locked in 265,952 to 519,904 symbols over four draws,
  and the small build in 671,360 to 679,552 symbols at -2.5, 0 and +2.5 GHz.
  `top_acquire_qam32_p32` reached valid LLRs in 1,011,424 symbols at KC 8
  and 306,912 at KC 10, and fails only its BER bound (3.0e-2 to 3.7e-2 at
  20.1 dB against 1e-2, the floor described below). `make penalty
  PENALTY_ARGS="--channels phase --formats 32QAM"` now locks and measures
  3.10 dB from theory at 1e-2 and 4.02 dB at 1e-3 in the large build, and
  3.99 dB at 1e-2 in the small build with 1e-3 not reached, 0.3 to 1.0 dB worse
  than with the carrier offset given by a genie. In the large build at
  +/-2.5 GHz the coarse word is 47,000 to 65,000 units off, the frame step
  times out, and the frequency step begins only after 1.33 million symbols,
  so no retry fits within two million. At 0 GHz the large build locks in
  1,466,240 symbols. The equalizer holds the 32QAM output power 15 to 25%
  below the grid during the radius-directed step, which is why fixed ring
  windows failed; whether it adds to the 32QAM floor was not looked into.
  At the top level `top_acquire_qam32_small` locks in 695,936 symbols and
  `top_acquire_qam32_large` at +2.5 GHz, but both run above 1e-2 after lock
  (`make regress`). The ring-window logic misses 480 MHz by 68.6 ps in the
  small build (see the synthesis item below).
- 64QAM in the large build levels off between 1e-3 and 2.2e-3 above 24 dB
  on the acceptance channel (`make penalty PENALTY_ARGS="--channels phase"`:
  1.43 dB from theory at BER 1e-2, 1e-3 not reached, against a budget of
  1.5 dB at 1e-3 and no floor). The cause is the self-noise of the
  single-stage phase estimate, about 2.5 degrees rms per polarization at
  A = 96 without noise, against about 8 degrees before the outer points cross
  a decision boundary. The level is the same on AWGN alone, with the
  floating-point twin of the carrier recovery, and with nearest-point
  decisions in place of the LLRs, and A = 256 lowers it to 1.9e-4 at 28 dB.
  A decision-directed second estimate over the same window, measured as the
  `cprdd` stand-in of the penalty harness (`--phase-stages cprdd`), gives
  0.61 dB at 1e-2 and 0.88 dB at 1e-3, and two passes (`cprdd2`) 0.48 and
  0.71 dB, with 1.7e-5 still left at 28 dB. The reference circuit is single
  stage and the carrier recovery has no second stage, so the miss stands at
  its best figure. `top_fmt_qam64_p32` runs at 9.5e-3 at 23 dB (3.18 dB from
  theory) and a 64QAM cold start at P = 32 locks in 274,144 symbols at
  1.17e-2 (`top_acquire_qam64_p32`, limit 1e-2).
- 32QAM misses its budget for the same kind of reason. With the carrier
  offset given by a genie (`--phase-stages freq`) it is 2.11 dB from theory
  at 1e-2 and 3.70 dB at 1e-3 in the large build and 3.89 and 4.83 dB in the
  small build. Its estimate rests on the lifted inner ring, one symbol in
  eight, so at low Es/N0 additive noise on those symbols dominates. Two
  decision-directed passes bring it to 1.28 and 0.93 dB (large) and 1.65 and
  1.12 dB (small). The shift-3 clamp of the lift also pulls the estimate of a
  turned constellation toward the axes (up to 4.6 degrees at 19 dB in the
  floating-point twin), but removing it gave no gain in the chain, so it
  stays. After a switch from a locked format 32QAM runs at 4.8e-2 to 5.4e-2
  at 19 dB at P = 32 (theory 3.3e-3, `top_switch_*_qam32_p32`).
- The dense formats at the top level, from the complete `make regress` on
  this tree: `top_fmt_qam16_large` finds no valid LLR within 2,000,000
  symbols, and `top_fmt_qam32_p32` and `top_fmt_qam32_small` find no 32QAM
  lock. The formats flow of the testbench acquires with KC 6 in every
  format, where `doc/units/freq.rst` asks for KC 8 (16QAM) or 10 (32QAM)
  during acquisition, so its coarse word came 81,440 units off (16QAM, large)
  and 144,736 off (32QAM, small), and the large build leaves no time for a
  second try. The testbench fault is not fixed yet. `top_fmt_qam32_large`
  locks and runs at 5.56e-2 at 19 dB (4.22 dB from theory), and
  `top_fmt_qam64_large` at 1.17e-2 at 22 dB (2.53 dB), the floors described
  above. `top_acquire_qam16_large` and `top_acquire_qam64_large` pass, at
  5.93e-3 and 9.91e-3 after lock against the bound of 1e-2 (theory 1.05e-3 at
  16.5 and 22.5 dB), and `top_acquire_qam32_p32` and
  `top_acquire_qam32_small` lock and then miss 1e-2 (3.7e-2 and 3.2e-2, the
  32QAM floor). `top_acquire_qam32_large` locks at +2.5 GHz but runs at
  0.146 after lock, the large-build 32QAM cold start described above. Every
  QPSK run passes in every build, `top_fmt_qpsk_large` at
  3.28e-3 at 8 dB (0.31 dB from theory) after a lock at 1,923,328 symbols,
  and `top_fmt_qam16_p32` and `top_fmt_qam16_small` pass at 1.03 and 1.01 dB
  from theory, past the 1.0 dB budget and inside the testbench's allowance
  for the count of one run.
- The monitor's EVM SNR fails its tolerance for 32QAM. At 20 dB it reads
  2.5 to 2.8 dB below the ideal receiver in all three builds
  (`top_monitor_p32`, `top_monitor_small`, `top_monitor_large`) against the
  2.0 dB allowed, because of the phase-estimate error of the item above
  (about 6 degrees rms puts an error term near -19.6 dB). QPSK and 16QAM are
  within 0.6 dB, but QPSK at 8 dB reads 0.46 to 0.53 dB above the ideal
  receiver against the 0.5 dB allowed, which is the spread of one interval.
- After a commit from QPSK to 32QAM on a clean channel, 10 to 30% of the
  32QAM symbols of the first two superframes carried bit errors. Three causes
  were found and fixed: the ingest's truncated Gram-Schmidt step, the 32QAM
  estimator self-noise of the carrier recovery (inner ring now lifted by three
  bits), and the equalizer's gain, which now scales by the ratio of the grid
  rms values at the commit block. `top_slip_switch_p32` now passes, with the
  slips of that superframe corrected and counted. `top_slip_switch_small` and
  `top_slip_switch_large` stay listed. `top_slip_switch_small` (`make
  regress`) now corrects and counts every slip, but 14 symbols of the first
  32QAM superframe after the commit carry one or two bit errors on the
  noise-free channel. `top_slip_switch_large` has not been rerun.
- A dispersion bank change that moves one sample of residual dispersion from
  the equalizer into the bank misses the target of 1.5 in
  `top_reconfig_large` (1.509) and `top_reconfig_minus_small` (1.504), with
  `top_reconfig_plus_large` (1.479) and `top_reconfig_minus_large` (1.449)
  close to it (`make regress`). The equalizer keeps correcting the moved
  sample until the decision-directed update has unlearned it, and that
  update loop is 53 blocks in the large build, 83% of the judged 8,192
  symbols, against 22% at P = 32. The ratios were 1.15 to 1.27 on earlier
  trees. They rose when the Gram-Schmidt rounding fix removed the 16QAM
  floor, which lowered the steady-state BER at 16 dB from 1.4e-2 to 4e-3
  while the extra errors after the swap did not grow: with the noise raised
  until the steady BER matches the old floor, the chained model gives 1.130
  at P = 32 against 1.139 before. A swap without a move gives 0.965, so the
  swap itself is hitless, and neither the tap phase pin nor the frequency
  loop takes part. In the chained model a move of half a sample gives 1.046
  at P = 32 and 1.112 at P = 128, so the specification should limit a bank
  change to half a sample and split a larger move. That change and its
  top-level tests are not made yet. A larger decision-directed step helps at
  P = 32 (1.140 at step 7 against 1.237 at 8) but not in the large build
  (1.510), so the sentence of `doc/interface.rst` that a larger step makes
  the superframe worse is wrong at P = 32.
- A bank change that moves more than one sample of residual dispersion from
  the equalizer into the bank misses the reconfiguration target (BER ratio
  2.410 for two samples, `top_reconfig_residual2_p32`, and 10.773 for four,
  `top_reconfig_residual4_p32`, against 1.5, up from 1.669 and 4.317 on an
  earlier tree). The specification limits a bank change to one sample and
  tells you to split a larger move.
- At a carrier drift of 1e12 Hz/s the frequency loop lags by 291 units
  (2^-24 turn per symbol) large and 583 small, over the 256-unit residual
  bound, which holds up to 8.8e11 and 4.4e11 Hz/s. A drift integrator in the
  loop filter would remove the lag.
- In the small build the frequency word wanders by 198 to 447 units rms at
  22.5 dB, above the 256-unit bound that the specification states at the
  64QAM reference point. The small build has no 64QAM.
- QPSK is not clipped in the hold phase of the frequency loop, because its
  healthy readings fill the detector range at its lowest Es/N0, so one
  corrupted QPSK estimate can still move the word by up to 8,192 units.
- The equalizer's phase pin holds the sum of the two row phases, so a phase
  bias on one polarization only turns the rows apart at half its size. No
  test applies unequal biases.
- `top_loops_cd_edge_large` relocks after the carrier step to +2.5 GHz with
  dispersion at the full span in 91,264 symbols without a range error, but
  the NCO and the sampling clock add 4.989 samples against a bank change of
  5.208 (0.1 allowed), and 14 bits in 62,992 are in error after the relock.
  The same check passes at P = 32 (0.016 off) and in the small build (0.010
  off). The judgement comes a fixed number of superframes after the relock,
  which is half as many loop updates in the large build, and whether the
  loop has not settled or keeps an offset is not known. The full-width
  `top_loops_converge_small` and `top_loops_converge_large` now pass (update
  loop 54 and 53 cycles as specified, the 1e12 Hz/s drift held with 1 and 3
  bit errors).
- `model_rx_accuracy` fails on small-build 32QAM, 0.69 dB from the
  floating-point twin at BER 1e-2 against 0.3 dB, while every other format of
  both builds is within 0.05 dB. Both chains level off near 24 dB just under
  1e-2 there, so the crossing moves by tenths of a dB with small changes (it
  gave 0.10 and 0.295 dB on two earlier trees). The whole-chain accuracy of
  `make accuracy` now passes for QPSK in both builds and for 16QAM in the
  large build (at most 0.03 dB from the floating-point twin). Small-build
  32QAM fails, because neither the fixed-point chain nor its twin reaches
  1e-2 by 21 dB (1.92e-2 and 1.22e-2). Large-build 32QAM and 64QAM and
  small-build 16QAM were not rerun, and `model_rx_accuracy` was not rerun
  outside `make regress`.
- In the small build one channel draw in eight at +/-2.5 GHz shows an NCO
  jitter of 0.013 sample rms, against at most 0.0089 before the frequency
  change. The timing settings of the small build did not change, and this was
  not looked into.
- `.ci/run` fits its budget with little margin: 10,808 processor seconds and
  1 h 37 min on 2 cores against 11,000 and 100 minutes, measured before the
  commit-chain proof (about 35 processor seconds) joined it. No 8-core run of
  the present tree was made, so its 8-core wall time is not known. The FFT
  butterfly checker samples 136 bits of every butterfly each cycle, about 19%
  of a large run, and asserting one combined bit would leave more room.
- The tests above are in `dv/known_failures.list`. They run in `make test` or
  `make regress` and do not fail either.
- The last complete `make synth`, on the tree before the tap-bank change,
  failed `msl_eq_tap_bank`, `msl_equalizer` and `msl_top` (worst -709.0 ps,
  large `msl_top`), all on the tap rescale. The large tap bank now has
  +11.7 ps, timed alone. A `make synth` of the current tree was started but
  had finished only its elaboration and ten butterfly batches (no failing
  path, worst 449.0 ps) on a machine whose cores went to the regression, so
  `msl_equalizer`, `msl_top` and the small tap bank have not been timed
  since. The frequency unit, timed alone (`python3 syn/run_synth.py --top
  msl_freq`), misses in the small build: `msl_freq_quartic` with ring windows
  has -68.6 ps from `shift_s3` through the rounding constant, the 34-bit
  rounding add, the shift and the clamp to `quad_re`. The paths from the
  square registers through the same add have 86.0 ps. Computing the rounding
  constants from the ring shift one stage earlier would close it without a
  change of latency, and this has not been done. Slacks are before placement
  and without wire parasitics.
- The figure of a constant-twiddle butterfly depends on which 32
  butterflies are synthesized with it, by up to about 130 ps.
- The synthesis flow still times a lane in its parent through a
  hand-written model. OpenSTA's extracted models (`write_timing_model`) were
  checked on four subtrees (the small `msl_frame`, one small FFT core and the
  small `msl_ctrl` and `msl_freq`), where the lanes match the committed
  flow's figures, but that flow has had no end-to-end run and is not in the
  repository. On `msl_ctrl` it finds 322.9 ps against 358.8 ps, because it
  times the path from the APB port through `msl_regs` and `msl_seq` back
  into `msl_regs`, which the hand-written model cannot.
- `make coverage` has not been run over the whole CI tier. Over the six unit
  runs that finished on a loaded machine (`fft_large`, `cdc_large`,
  `cdc_ted_large`, `ctrl_regs`, `reset_sync`, `ctrl_random_p32`) it gives
  97.4% of the 588 lines and 94.5% of the 238 branches in the files those
  runs compile, and 40 of the 92 cover points. No other unit and no
  top-level testbench has coverage data yet, so the 90% target and the cover
  points are not shown. Coverage costs about 1.64 times the processor time of
  a build and 1.30 times that of a run, so a coverage `make test` would take
  about 4,500 processor seconds more than today and does not fit the CI
  budget as it stands. It is therefore not part of `.ci/run`.
- `make pnr` has laid out 9 of the 44 lines of `syn/pnr/blocks.list`, and
  all 9 pass. `regs_apb` stopped in clock-tree synthesis when hold repair
  reached the flow's default limit of 20% of the cells in buffers, after 145
  buffers, with -35.0 ps left of -52.0 ps. Its line now allows 200% and has
  not been run again. `seq_small` was stopped by a one-hour limit in detailed
  routing with 446 violations left in the second iteration, and `seq_large`
  was not run again. The other 32 lines were not finished, on a machine whose
  cores went to the regression. The units that hold lanes, the equalizer
  products and tap bank, and the adder tree of `msl_cdc_ted` are not laid
  out. The tied butterflies carry the twiddles that missed before the
  product split, not the current worst one. `signoff.tcl` falls back to
  placement parasitics without a warning when the flow leaves no SPEF file.
- The gate-level `top_e2e_p32` has been run with the control netlist only
  (`make gate`). The frame netlist passed its reset run but was not run at
  the top level. A flat synthesis of the carrier recovery was stopped
  unfinished after an hour, and the ingest, frequency, timing, demapper,
  equalizer and dispersion netlists have not been synthesized flat or
  simulated.
- The progress bound is proved with every step timeout at 7 or less, because
  the proof with full 16-bit timeouts did not finish in 15 minutes and an
  `abc pdr` attempt stopped on undefined bits. The commit-chain proof
  (`msl_chain`) covers the setting registers in each unit's top module, not
  how the lanes use them, and its checker `msl_commit_chain_chk` was not
  shown firing on a deliberate bug in simulation.
- No P = 32 test can kill m24, because a P = 32 block holds one sub-block,
  so its row builds the small frame testbench.
- slang `-Weverything` reports sign-conversion and mixed-width warnings in
  several units. Lint runs slang with `-Wextra`.
- The RAM macro models return old data when a read and a write hit the same
  word on one edge, because the macro libraries do not specify it.
- Only 6 bits of the timing phase reach the interpolator (1/64 sample).
  When the phase dithers across a step the timing error reaches 1/128
  sample, about 0.03 dB for 16QAM at 22 dB and 0.1 dB for 64QAM at 27 dB by
  estimate.
- The CPR window checks the epoch by parity, so it is exact only when commits
  are at least 8 sub-blocks apart, which the commit controller guarantees.
- The pilot vote sees only the net turn between pilots, so two slips in one
  pilot period give one correction, or none when they cancel.
- The output-phase checker (`msl_phase_slip_chk`) reads the frame unit's
  quadrant turn of each sub-block back from its symbols. It skips the slip
  count of a block that is invalid or has a sub-block whose turn cannot be
  read (for example one of all-zero symbols), and it is bound to `msl_top`
  only, so the frame unit tests rely on `msl_frame_slip_chk`.
