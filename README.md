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
- Frequency derotation with a fourth-power coarse estimator in three stages
  of growing lag, pilot tracking, and a pull-in reading clipped in windows
  that hold ADC saturation.
- Multi-format PCPE carrier recovery as described in "Multi-Format Carrier
  Phase Recovery Using a Programmable Circuit" (Section 2), with per-format
  LSB masks, magnitude scaling, windows of 32 to 256 symbols and unwrapping by
  a 2-bit prefix sum, followed in 32QAM and 64QAM by two decision-directed
  refinement passes that correct the phase by less than an eighth of a turn.
- Frame sync on a 64-symbol sync word with swap and quadrant detection, pilot
  slip correction and an alignment monitor.
- Max-log demapper with a software label table and AXI4-Stream output with
  the hold, drop and gap rules.
- APB4 register file with shadow, staging and atomic commit at a named
  superframe, acquisition sequencer and performance monitor with
  decision-directed and pilot-aided EVM sums. Every estimator and loop
  setting resets to a stable value, so the ADC input may carry the signal
  from the release of reset while you program the receiver.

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
| `make formal` | SymbiYosys proofs of the sequencer, the commit path through every unit and the LLR stream, the control proofs in all three builds (93 processor seconds) |
| `make test` | The CI tier, `dv/tests.list`, built with line, branch and cover point coverage and reported against the 90% target: every unit testbench at least once (the FFT, dispersion, Godard detector and demapper testbenches in the large build), both full-width end-to-end runs, the large-build reset and backpressure tests, one case of every top-level flow in its smallest build, and every test that a mutant names |
| `make regress` | Every test of `dv/tests.list` and `dv/long_tests.list` in one run |
| `make sim TEST="name ..."` | The named tests, from either list |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy, with the passing runs of `make test` as baselines when both run in one command |
| `make accuracy` | The fixed-point receiver model against its floating-point twin, both builds, from the equalizer input and as the whole chain from the ADC, with SciPy's erfc theory |
| `make penalty` | The penalty of the whole receiver model against AWGN theory at BER 1e-3 and 1e-2, every format of each build, with one stage at a time made ideal |
| `make acquisition` | Cold start and relock of the chained model at -2.5, 0 and +2.5 GHz, both builds, with the spread over channel draws (`DRAWS`, 8 by default) and the interpolator against an ideal fractional delay |
| `make synth` | Yosys synthesis of every unique module onto ASAP7 and timing at 480 MHz, each parent with the extracted timing models of its lanes (one unit with `SYNTH_TOP` and `SYNTH_BUILDS`) |
| `make pnr` | The OpenROAD flow on ASAP7 for every line of `syn/pnr/blocks.list`, several at a time, with setup and hold at the slow and fast corners, and a check that the lines cover every module of `make synth`, which must run first (outside CI, needs `FLOW_HOME`) |
| `make coverage` | What `make test` does, or the same for the tests named in `TEST` |
| `make gate` | Flat ASAP7 netlists of the `GATE_UNITS` at P = 32 (`ctrl frame` by default), each taken through reset from X in Icarus, and `top_e2e_p32` in Verilator with the `GATE_TOP` netlists (`ctrl` by default) in place of their RTL |

The testbenches are SystemVerilog run by Verilator, and the expected values
come from the bit-exact C model in `dv/model/` over DPI. The channel generator
is in `dv/channel/`. How the full-width builds are compiled, and the run
times of `.ci/run`, `make regress` and the other targets, are given in
`doc/verification.rst`.

`.ci/run` installs the Debian packages it needs
(`time`, `ccache`, `git`, `bsdextrautils`, `python3-numpy`, `python3-scipy`) and runs the test command
with the system Python, which has SciPy. Verilator 5.052, slang, Yosys with
`read_slang` and SymbiYosys are expected on the path.

Only Verilator waivers are in `rtl/lint/waivers.vlt`. Every module includes
the whole localparam set of its build, so unused parameters are waived.

## Release 1.0

Release 1.0 has every feature of the requirements. The section "Requirements
and their tests" of `doc/verification.rst` names the tests behind each
requirement and their state. No known issue is a wrong LLR by the
specification, a lost or repeated AXI beat, or a hang: every LLR after a
named boundary comes from the new setting, every enabled block leaves once or
is counted as a drop, and every acquisition run ends in lock or in one of the
restarts that the control unit's document names, within the bound that `make
formal` proves. The misses
are performance figures, mostly of 32QAM and 64QAM, and sign-off runs not
yet made, and each is a line of the known issues below.

## Measured results

Each row gives a target with its limit, the figure as measured and the make
target that measured it. The tests behind each figure, the runs
they come from and the figures not shown here are in `doc/verification.rst`.

| Target | Limit | Measured | Make target | Met |
|---|---|---|---|---|
| Throughput | full symbol rate, no input stall | one block of P symbols per polarization every cycle, nothing stalls, every block of a run at the same latency | `make test` | yes |
| ADC-to-LLR latency | 600 cycles | 188 large, 185 small, 185 at P = 32 | `make test` | yes |
| RTL against the C model | bit-exact | every LLR and unit boundary equal in every test | `make test`, `make regress` | yes |
| Model against its floating-point twin at BER 1e-2, equalizer to LLRs | 0.3 dB | 0.05 dB at most, every format of both builds, and 0.10 dB at most in `model_rx_accuracy` | `make accuracy`, `make regress` | yes |
| Whole chain from the ADC against its twin at BER 1e-2 | 0.3 dB | 0.10 dB at most, large-build 32QAM 0.13 dB from the default start | `make accuracy` | yes |
| Reconfiguration, BER after the boundary over steady state | 1.5, lock kept | format 0.828 to 1.249 in the 30 `top_switch_*` pairs and 0.922 to 1.103 in `top_reconfig_*`, window 0.880 to 1.066 in `top_reconfig_*` and 0.911 to 1.104 in `top_window_*` (32QAM, 64QAM), half-sample bank change 0.977 to 1.235, no loss of lock | `make regress` (`top_reconfig_*`, `top_reconfig_half_*`, `top_switch_*`, `top_window_*`) | yes |
| Cold start at -2.5, 0 and +2.5 GHz | 2,000,000 symbols | QPSK 1,466,240 to 1,507,200 large, 671,360 to 712,320 small; with the three coarse stages 1,481,344 large and 683,136 small in every format, large-build 32QAM 1,768,064 to 1,800,832, and 1,841,792 in `top_acquire_qam32_large` | `make acquisition` (its program, `case` scenario), `make regress` | yes |
| Relock | 2,000,000 symbols | 929,664 large and 484,224 small at most | `make acquisition` | yes |
| Penalty against theory at BER 1e-3 on AWGN and 200 kHz phase noise | 1.0 dB QPSK and 16QAM, 1.5 dB 32QAM and 64QAM, no floor | QPSK 0.09 and 0.18 dB, 16QAM 0.27 and 0.74 dB, 32QAM 1.06 and 1.14 dB (large and small), 64QAM 0.50 dB, 64QAM floor 6e-6 to 9e-6 | `make penalty` | no, 64QAM floor, small-build 32QAM 1.69 dB on one channel draw |
| Residual frequency after hand-over, and under a drift of 1e12 Hz/s | 256 units (wander: 256 large at 64QAM, 430 small at 32QAM) | lag under the drift -0.79 (P = 32), 0.64 (small) and 2.99 (large), peak 249 large and 500 small as the drift starts, top level -14.1, -86.8 and -16.8, wander 58.2 rms large and 262.7 small | `make regress` (`freq_drift_*`, `freq_wander_*`, `top_loops_converge_*`) | large yes, small no during the drift transient |
| BER after lock | 1e-2 | QPSK 1.52e-3 to 1.60e-3 large and 1.91e-3 to 1.95e-3 small, 16QAM 2.77e-3 to 4.54e-3, 32QAM 8.13e-3 at P = 32 and 7.85e-3 small, 64QAM 5.19e-3 large and 6.41e-3 at P = 32, large-build 32QAM 1.64e-1 | `make acquisition`, `make regress` (`top_acquire_*`) | no, large-build 32QAM |
| Common tap phase after lock, and tap rows under a Y-only carrier phase | 0.1 rad per 131,072 symbols | 0.0273 rad for a row, 0.0492 rad between the rows, no interval BER over 1.5 times the first | `make regress` (`top_taps_*`) | yes |
| Equalizer update loop | 64 cycles | 53 large, 54 small, 56 at P = 32 at the top level | `make regress` | yes |
| Coverage of the CI tier | 90% of lines and branches, every cover point | 99.5% of 2,703 lines, 98.9% of 1,133 branches, 124 of 124 cover points | `make test` | yes |
| CI run | half an hour aimed at, budget 11,000 processor seconds and 100 minutes on 2 cores | 31 min 51 s on 8 cores running nothing else, 8,604 processor seconds | `.ci/run` | processor time yes, 2 cores not measured again |

## Synthesis, layout and gate level

`make synth` maps every unique module of both builds onto the ASAP7 RVT
cells and times it at 480 MHz at the slow corner, lanes first, each parent
with the extracted timing models of its lanes. `make pnr` then lays out the
design unit by unit, from one config and SDC, because the design is past the
40,000 cells that one layout can take. Each repeated module (a lane of its
unit, such as an FFT butterfly, a complex tap product or a demapper set
minimum) is laid out whole, with parameter sets and builds as the design uses
them. The own logic of each module that holds lanes is laid out as a shell,
the module with its lane instances cut out and their pins made ports, at the
reduced size P = 32 where it grows with P. The control unit is laid out
whole. `make pnr` checks that these lines cover every module of `make synth`
in both builds. `make gate` runs unit netlists. The method and every figure
are in `doc/implementation.rst`.

| Make target | Result | Met |
|---|---|---|
| `make synth` | 86.2 million cells large and 34.4 million small, every unique module of both builds synthesized and timed, worst slack 81.9 ps (`msl_freq_quartic`), on the tree before the demapper set minimums became a module; restarted once with `SYNTH_JOBS=6 SYNTH_FLAGS=--reuse` after its netlists were written, 2,232 s for the second part | yes |
| `make synth SYNTH_TOP=msl_demap SYNTH_BUILDS="large small"` | the demapper of the present tree, with its set minimums as a module: 21.97 million cells large and 5.01 million small, worst slack 237.2 ps (large `msl_demap`) | yes |
| `make pnr` | 21 lines laid out on the present tree pass at both corners with every net routed and no DRC violation, among them the small control unit whole, the equalizer products, tap word pairs and lane trees, the demapper set minimums, the large carrier and refinement windows and the shells of the equalizer gradient and the small demapper lane; 36 leaf lines pass from earlier trees; 21 lines have no passing layout of the present tree (known issues); the lines cover every module of `make synth` | no |
| `make gate` | every unit's netlist at P = 32 leaves reset from X with every control output known, seven units in parts, the control, ingest, timing, frequency and frame units on the present RTL and the equalizer on the RTL before its products and tap words became modules; `top_e2e_p32` passes with the control, frame, frequency and ingest netlists in place, built with `--gigabytes 12` | partly |

## Known issues

The failing tests are in `dv/known_failures.list`. They run in `make test`
or `make regress` and fail neither. Each is measured in
`doc/verification.rst` under "Known failures in detail".

- Large-build 64QAM levels off between 6e-6 and 9e-6 from 28 dB and fails the floor check of BER below 1e-5, because the refined phase still follows the Wiener phase noise over A = 96 (`make penalty`).
- In 32QAM at A = 96, `cpr_slip_large` finds 157 decision errors after the refinement against 143 from the PCPE stage, because a neighbour between the two sides of a carrier step still pulls the sub-block next to it.
- `top_acquire_qam32_large` reaches its first valid LLR after 1,841,792 symbols but runs at a BER of 1.65e-1 over the two superframes after lock, because large-build 32QAM has not settled by then (the harness shows 1.2e-2 to 3.7e-1 there, before and after the coarse change), not traced further.
- `top_fmt_qam32_small` fails at 1.68 dB from theory against its bound of 1.60 dB, because at 19 dB small-build 32QAM averages 1.65 to 1.73 dB over ten channel seeds and its error bursts spread the count about three times wider than the test's three-sigma allowance assumes (`make sim`, seeds 4213 to 4222).
- The root-raised-cosine 16QAM cases of the live-signal tests (`top_live_start_qam16_*`, `top_live_reset_core_qam16_*`) lock at a BER of 0.25 in every draw, before and after the stable reset values, because their 20-cycle CMA step, shorter than the 2,048 cycles that the register specification asks for, hands RDE taps that have not converged; with a 1,000-cycle CMA step the P = 32 start passed every draw (`make sim`).
- At the reset `MU_CMA` of 7 a large-build 16QAM cold start above 34 codes per ADC lane settles at a false gain even with the acquisition flow's dwells (3 of 8 draws at 36 codes, 6 of 8 at 38 and 41, no lock in 8 of 8 at 45; the small build from 41 codes), because the CMA step is too large for that level, so the interface specification asks for `MU_CMA` 8 there (copy of the live-start testbench run by hand, `doc/verification.rst`).
- A change from 16QAM to 64QAM below 32 codes per ADC lane gives a BER ratio of 1.54 to 1.68 against 1.5 at 27 to 30 codes, because the tap gain of the change saturates the largest equalizer taps, so the interface specification asks for at least 32 codes for that change (`top_switch_qam16_qam64_large` run by hand with the gain changed).
- The ADC range of 23 to 45 codes rests on cold starts on a clean channel, because the penalty, acquisition and monitor figures were all taken at the channel generator's default of 32 codes and no noisy or impaired channel was run at the ends of the range (the saturation-burst tests run at 16 codes and the unshaped live tests at their own loading).
- A large-build 64QAM cold start on a clean channel leaves 1 to 22 wrong bits in the two superframes after lock (BER up to 1.2e-4) in one or two draws of four at every level from 23 to 45 codes, 32 included, not traced (copy of the live-start testbench run by hand, `doc/verification.rst`).
- In `top_live_unshaped_start_qpsk_large`, `top_live_unshaped_reset_core_qpsk_small` and `top_live_unshaped_reset_core_qpsk_large`, whose unshaped signal lies outside the root-raised-cosine input that the interface specification supports, with the QPSK points at +/-96 codes, one draw of four stays in the frame step past the lock limit, because the step's `TIMEOUT` of 0xFFFF cycles is longer than that limit; a large-build start with the signal held off until `APPLY_NOW` fails two draws of four alike, so the cause lies in acquisition at that loading, not in the reset, and was not traced (`make sim`).
- A cold start with the signal on before the apply cost 32QAM 0.25 dB in the small-build model and 0.17 dB in the large-build floating-point twin against a start with the signal held off, each from one point of 2 to 4 superframes, not traced to a stage (copy of the penalty harness, not kept).
- `top_fmt_qam32_large` locks after 2,227,968 symbols from reset release (with its lock limit raised in a copy), then keeps its frame at 1.32 dB, because its test writes the dispersion bank for 2,565 cycles and runs the timing step 6,000 cycles at kp = 2 before the 3,272-cycle frequency step.
- In the large-build loops scenario of `make acquisition` a one-symbol slip at cycle 19,966 loses the frame instead of taking one alignment step, which the earlier coarse estimate shows alike when it locks at the same time.
- The frequency unit's new RTL (`msl_freq_level`, `msl_freq_sat` and the coarse stages) has no mutant rows, because the rows drawn over the frequency tracker came before it.
- The pilot-aided SNR reads about 0.25 dB high for QPSK at 8 dB and 0.39 dB at 7.3 dB, because blocks with a pilot bit error are left out of the pilot sums (design review).
- `MON_EVM_COUNT` saturates like every monitor counter, so after 2^32 intervals (76 minutes at `MON_INTERVAL` = 512) its before-and-after check no longer detects a torn read of the sums (design review).
- A bank change that moves one, two or four samples of residual dispersion gives a BER ratio of 1.505, 2.410 and 10.773 against 1.5, because such a move is beyond the specification's half-sample limit (`top_reconfig_minus_small`, `top_reconfig_residual2_p32`, `top_reconfig_residual4_p32`).
- `top_reconfig_half_plus_p32` and `top_reconfig_half_minus_p32` never lock, because 2.5 GHz at P = 32 is 0.163 turn per symbol, beyond the 0.125 that the frequency unit resolves.
- The small build's equalizer MER is 0.9 to 1.8 dB below the large build's at 35 dB, about 0.17 dB of 32QAM Es/N0 at BER 1e-3, because the specification gives it 11 taps against 15 (penalty harness, `taps=`).
- When a drift of 1e12 Hz/s starts, the small build's frequency lag peaks near 500 units against 256 for about 36 updates, because the second-order loop needs that long to learn the drift (`freq_drift_small`).
- A saturation burst across two pull-in windows moves the frequency word by up to 32,768 units and `top_acquire_burst_p32` and `top_acquire_burst_small` lose lock, because the flag is set by any clipped code, so a skip of flagged windows stalls acquisition at the test channel's ADC loading.
- At the testbench's default ADC gain of 64 about 85% of P = 32 blocks carry the saturation flag, so most pull-in windows of every top-level test are clipped.
- The last complete `make regress` (1 h 48 min, 22,537 processor seconds, every failure listed) ran before the equalizer's centre taps were registered ahead of the pin determinant and before the equalizer products, tap words and demapper set minimums became modules of their own, so the whole regression has not run on those changes, because the machine time went to the layouts. The 24 equalizer tests and the 4 demapper tests pass on them, and so does `top_e2e_p32` (`make sim`).
- Under a Y-only carrier ramp of 2.44e-5 turn per symbol the tap rows drift apart by 0.008 to 0.025 rad per interval, within 0.1, because the phase pin holds only the sum of the row phases (`top_taps_yramp_edge_*`).
- A timing phase that dithers across a step leaves up to 1/128 sample of error, about 0.03 dB for 16QAM and 0.1 dB for 64QAM by estimate, because only 6 bits of it reach the interpolator.
- The two-core wall time of `.ci/run` was not measured on the present tree, because the machine time went to the level and step-size runs (8 cores running nothing else: 31 min 51 s, 8,604 processor seconds, 78% of the budget).
- `make pnr` fails today, because 21 of its 78 lines have no passing layout of the present tree, and a plain run over the whole list was not made. `ctrl_large` and `regs_large` were stopped by the out-of-memory killer in detailed routing while other layouts shared the machine (the small twins pass, and `regs_large` passed on commit 8cb052b with the same RTL), `eq_lane_shell` likewise at 7.8 GB, and `cpr_est_shell` stops at the hold buffer ceiling in clock tree repair (10,710 buffers for 768 endpoints). `top_shell`, `ingest_shell` and `timing_shell` were laid out only with the earlier shells that had a port per lane pin, and 11 lines were not run for lack of machine time (`doc/implementation.rst`, "Layout", "Results").
- The shells of `msl_ing_gs`, `msl_cpr` and `msl_freq` are past 40,000 cells even at P = 32 (48,873, 53,448 and 55,813), so these units need a further split at a module boundary before their own logic can be laid out (`make pnr`).
- The 36 leaf lines that were not run on the present tree pass from earlier trees, whose RTL was not compared line by line with the present one, and the tied butterflies carry the twiddles that missed before the product split, not the present worst one (`make pnr`).
- A shell ends each net that feeds lanes at one pin and places its pins itself, so the wires from a unit's own logic to its lanes, and the fan-out of the nets that feed many lanes, are not covered by any layout (`make pnr`).
- The coverage check of `make pnr` takes two modules of the same type and parameters as one where `make synth` maps them to the same cells and area, and it reads only literal integer defaults of the parameters from the RTL (`make pnr`).
- Seven units were taken through reset in parts, the unit netlist with the RTL of its lanes and each lane netlist alone, because Icarus needs about 11 KB per cell and their netlists hold 742,457 to 8.9 million cells (`make gate`).
- Lane netlists are checked for known outputs only from 32 cycles after reset release, because their outputs are datapath values that no reset clears (`make gate`).
- Gate-level `top_e2e_p32` has not run with the demapper netlist, whose Verilator build passed 7 GB in its first pass (cause not found), nor with the timing netlist, one line of which exceeds Verilator's 40,000 preprocessor tokens (`make gate`).
- The gate-level `top_e2e_p32` build with the control, frame, frequency and ingest netlists needs `GATE_FLAGS="--gigabytes 12"`, because the frequency netlist grew from 606,820 to 946,077 cells with the coarse stages and the build passed 8 GB (`make gate`).
- The commit-chain proof covers the setting registers of each unit and not how its lanes use them, because the lanes are black boxes in the proof, so only simulation checks them (`make formal`).
- `msl_phase_slip_chk` skips the slip count of blocks whose turn cannot be read, because it reads the turn back from the symbols, and it is bound to `msl_top` only.
- No P = 32 test can kill mutant m24, because a P = 32 block holds one sub-block (`make mutants`).
- slang `-Weverything` reports sign-conversion and mixed-width warnings in several units, which lint does not see because it runs slang with `-Wextra` (`make lint`).
- The RAM macro models return old data on a read and a write of one word in one edge, because the macro libraries do not specify it.
- The CPR window checks the epoch by parity, which is exact only for commits at least 8 sub-blocks apart, and that is enough because the commit controller guarantees the spacing.
- Two slips in one pilot period give one correction or none, because the pilot vote sees only the net turn between pilots.
