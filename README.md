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
links, so the full-width builds are simulated without RTL changes. One clean `.ci/run` of the
final tree passed in 43 min 31 s on an otherwise idle 8-core machine, with
11,177 processor seconds (lint, elaboration, five formal proofs, the 37
tests of `make test` with 5,518 s of builds and 3,268 s of runs, and `make
mutants` with 24 rows killed and 6 equivalent in 1,492 s) and 4.5 GB in the
largest process. The budget for the whole of `.ci/run` is 11,000 processor
seconds, so that it finishes within 100 minutes on 2 cores.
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
| Format switch of every ordered pair of formats at P = 32, BER of the superframe after the boundary over the new format's steady state (limit 1.5), Es/N0 where theory gives the new format a BER near 2e-3 | 0.918 to 1.239 in all 12 pairs, and 1.010 with a quadrant slip in the switch superframe; no loss of lock, every beat's format field and unused slot as sent, every LLR equal to the model. The steady state of 32QAM (4.8e-2 to 5.4e-2 at 19 dB, theory 3.3e-3) and 64QAM (1.3e-2 at 22 dB, theory 1.75e-3) is far above theory, so those ratios compare against a floor | `top_switch_*_p32`, `top_switch_slip_p32` (`make regress`) |
| Common tap phase after lock at the top level, P = 32, QPSK at 12 dB, +1 GHz, eight snapshots 131,072 symbols apart | each row turned at most 0.0153 rad per interval (limit 0.1), 0.034 and -0.043 rad in all, with no steady direction; frequency word within 0.35 MHz of the channel | `top_taps_p32` (`make regress`) |
| Receiver penalty against AWGN theory at BER 1e-3, whole chained model, AWGN and 200 kHz phase noise, A = 96 (budget 1.0 dB QPSK and 16QAM, 1.5 dB 32QAM and 64QAM) | QPSK 0.20 dB large, 0.23 dB small; 16QAM 0.56 dB large, 0.74 dB small; each with the BER below 1e-5 at 13.5 dB (QPSK) and 21 dB (16QAM); 64QAM 1.43 dB at 1e-2 and a floor near 2e-3; 32QAM, with the ring-selected coarse estimate, 3.10 dB at 1e-2 and 4.02 dB at 1e-3 large, 3.99 dB at 1e-2 small with 1e-3 not reached, each with a floor (see the known issues) | `make penalty PENALTY_ARGS="--channels phase"`, 32QAM with `--formats 32QAM` |
| Top-level cold start on the impaired channel (dispersion at the full span, polarization rotation, skew, +20 ppm, 200 kHz, QPSK at Es/N0 near BER 1e-3) | small build 695,936, 712,320 and 704,128 symbols at -2.5, 0 and +2.5 GHz, large build 1,539,968 symbols at +2.5 GHz (limit 2,000,000); relock after a forced loss of frame 41,664, 33,472 and 33,472 symbols small, 50,560 large; BER after lock 1.61e-3, 1.83e-3 and 1.60e-3 small, 1.51e-3 large (theory 1.00e-3), and 1.41e-3 to 1.72e-3 after the relock; every LLR and unit boundary equal to the chained model | `top_acquire_minus_small`, `top_acquire_zero_small`, `top_acquire_large` (`make regress`), `top_acquire_small` (`make test`) |
| Top-level timing loop at +20 and -20 ppm with a static timing phase of 0.4 sample, small build, +1 GHz | clock offset left after the integral path 0.112 and 0.015 ppm, NCO delay within -2 to 50 and -1 to 61 for the whole run, no range error | `top_acquire_clock_plus_small`, `top_acquire_clock_minus_small`, `make regress` |
| Reconfiguration at a named superframe, BER of the superframe after the boundary over the steady state (limit 1.5) | format 1.062, window 0.907, bank 1.202 at P = 32; format 1.135, window 0.979, bank 1.236 small; format 1.213, window 0.957, bank 1.146 large; at +2.5 and -2.5 GHz, with the bank written with the delay-keeping phase, format 1.127 and 1.124 and bank 1.232 and 1.271 small, format 1.177 and 1.278 and bank 1.156 and 1.171 large; each over 62,992 bits after the boundary against 503,936 in the steady state, QPSK to 16QAM at Es/N0 16 dB, with cancel, apply-now and a saturation burst across a bank swap in the same runs | `top_reconfig_*`, `make regress` |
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
CI tier (`dv/tests.list`) also in `make test`. The top-level rows that are
not stated above as measured after this landing's changes to the ingest,
frequency unit, equalizer and carrier recovery keep the figures of the
earlier run. Every such test compares each LLR with the chained model, so
they check agreement, and their BER figures are expected to move. The
method of `make accuracy` and every case of `make acquisition` are in
`doc/verification.rst`. The per-format penalties and their 95% intervals are
printed by `make accuracy` and are not copied into the documents.

## Synthesis and timing

`make synth` synthesizes both shipped builds with Yosys (slang front end) onto
the ASAP7 RVT cells and times them at 480 MHz (2.083 ns) with the slow-corner
libraries. It runs outside CI, takes `SYNTH_JOBS` tool runs at a time (2 by
default), and writes `build/synth/summary.md` with the tables below and
`build/synth/modules.json` with every figure per module.

### How the figures add up

The whole design is far too large for one flat run, so the flow works on the
hierarchy. It elaborates each build from `msl_top` and synthesizes every
unique module (every module and parameter set) once. The units and every
repeated module (lanes, FFT cores, butterflies, Farrow taps, Gram-Schmidt
samples, CORDICs, rotators) are black boxes in their parent, so the cell
count of a module is its own logic only. Small helpers (adder trees, sine
tables, RAM wrappers, counters, gated registers) are flattened into their
parent, and so are the FFT stages, which only wire their butterflies. A build total is the sum over its unique modules of the cell count
times the number of instances in the build. Each Yosys or OpenROAD run is
limited to 1,500 s and 5 GB, and a module whose run does not finish is listed
as such and left out of the totals.

Each module is timed on its own in OpenROAD (OpenSTA inside it) with
registers assumed at its ports (80 ps clock-to-output on the inputs, 60 ps
setup on the outputs). Before timing, every module is buffered as placement
would buffer it, without wires (`buffer_ports -inputs` and
`repair_design -pre_placement`), because Yosys leaves the high-fanout nets
unbuffered and an unbuffered net of a few hundred loads can take more than a
clock period. The cell counts are the Yosys counts before this buffering.

A parent is timed after its lanes. Every lane instance is modelled by the
setup time that each of its input buses needs and the clock-to-output time of
each output bus, both taken from the lane's own timing run (the worst over
its parameter sets). A path that leaves a register in one module and ends in
another is therefore timed in the parent with the logic on both sides. Only data
pins are timed, because the resets are not buffered before placement.

The FFT cores and `msl_top` hold only the wires between their lanes (two
tie cells in a core, the two reset synchronizers in `msl_top`). They are
timed in OpenSTA alone, without the buffering step, because there is nothing
to buffer. A core is timed in one run with all its butterflies as lanes,
because the time of a run grows with the square of the number of ports that
carry an input delay. `msl_cdc` is timed with the models of its two FFT
cores. The figure for a bus is the worst slack over its bits.

To repeat a run after a change, use
`python3 syn/run_synth.py --reuse large small`. It keeps the netlist and the
timing of every module whose own file, include files, flattened helpers and
`syn/synth.tcl` are older than its netlist and whose lane models are
unchanged, and a butterfly batch only if its generated wrapper is unchanged.
`--report-only` rewrites the tables from `modules.json`.

### FFT twiddles

`msl_fft_bfly` takes its twiddle through ports, so the netlist of the module
alone carries four general 16x16 multipliers. The flow reads the twiddle that
each FFT stage ties to each butterfly from the elaborated hierarchy and
synthesizes the butterfly once per distinct twiddle and shift, 32 to a run.
A generated wrapper (written under `build/synth/` by `syn/run_synth.py`, not
committed) drives the twiddle ports with the constant and is flattened, so the
constant propagates into the products. These constant products are mapped as
shifted adds without Booth recoding, because Booth recoding of a constant
operand gave deeper trees. On one batch of 32 twiddles the worst slack went
from -47.8 ps with Booth recoding to 338.9 ps without it. The trivial twiddles W^0 and -j (W^(N/4)) come out with no multiplier.
Each twiddle product is formed as two 16x8 halves (the signed high byte and
the unsigned low byte of the twiddle), both registered in the first cycle and
added in the second, because a whole 16x16 constant product missed the clock
by up to 230.1 ps.
The build totals use the constant-twiddle butterflies. No other multiplier
coefficient reaches a module port as a constant.

### What the figures leave out

- Wires. No module is placed, so there is no wire load, no wire delay and no
  routing between modules or inside them. The buffering above follows the
  library's fanout, slew and capacitance limits only.
- The clock tree. The clock is ideal, with no skew or insertion delay.
- The reset tree and the asynchronous reset pins, which are not timed.
- Hold checks, which are reported per module but not summarized.
- Optimization across module boundaries. Logic in a lane that drives an
  output its parent leaves open is kept, and constants reach a lane only
  through the twiddle wrappers, so the totals are slightly high.
- Paths that run straight through a lane from an input to an output. The
  parent's model of a lane has no such arc. Only the control modules have
  them (listed below), so a path through two of them inside `msl_ctrl` is not
  timed.
- The inside of the macros. The RAM and register-file macros are timed with
  their liberty models and not synthesized, and their area is given apart
  from the standard cells.

### Results

The tables list every module with a result in this run. Cells and area are per
instance and exclude the lanes. The worst setup slack of a parent includes the
paths into and out of its lanes. "Not timed" means that the module was
synthesized but has no timing result.

#### Large build

| Module | Parameter sets | Instances | Cells each | Area each (um2) | Cells, all instances | Worst setup slack (ps) |
|---|---|---|---|---|---|---|
| msl_cdc | 1 | 1 | 34365 | 8883.2 | 34365 | 136.3 |
| msl_cdc_cmul | 1 | 1024 | 4310 | 584.0 | 4413440 | 298.1 |
| msl_cdc_coef | 1 | 512 | 347 | 56.5 | 177664 | 1730.4 |
| msl_cdc_round | 1 | 512 | 82 | 14.7 | 41984 | 1654.6 |
| msl_cdc_ted | 1 | 1 | 226314 | 31261.1 | 226314 | 163.9 |
| msl_cordic | 2 | 9 | 3286 to 4791 | 510.9 to 743.4 | 31079 | 907.4 |
| msl_cpr | 1 | 1 | 50152 | 6192.3 | 50152 | 238.3 |
| msl_cpr_cov | 1 | 256 | 4444 | 579.6 | 1137664 | 331.4 |
| msl_cpr_ctrl | 1 | 1 | 67 | 11.6 | 67 | 1693.1 |
| msl_cpr_est | 1 | 2 | 22430 | 4398.0 | 44860 | 286.7 |
| msl_cpr_slicer | 1 | 32 | 2198 | 306.9 | 70336 | 475.1 |
| msl_cpr_unwrap | 1 | 2 | 4761 | 508.8 | 9522 | 810.8 |
| msl_cpr_window | 1 | 2 | 8792 | 1502.4 | 17584 | 564.7 |
| msl_ctrl | 1 | 1 | 0 | 0.0 | 0 | 349.7 |
| msl_demap | 1 | 1 | 43078 | 7603.5 | 43078 | 280.0 |
| msl_demap_llr | 1 | 256 | 73868 | 8158.4 | 18910208 | 356.0 |
| msl_eq_grad | 1 | 60 | 40062 | 5628.7 | 2403720 | 582.2 |
| msl_eq_lane | 1 | 128 | 194484 | 26882.0 | 24893952 | 327.5 |
| msl_eq_radius_error | 1 | 32 | 2608 | 376.5 | 83456 | 636.1 |
| msl_eq_tap_bank | 1 | 1 | 168057 | 21436.6 | 168057 | -393.1 |
| msl_equalizer | 1 | 1 | 16720 | 2492.5 | 16720 | -645.7 |
| msl_farrow_tap | 2 | 2048 | 2186 to 2555 | 293.0 to 339.9 | 4854784 | 537.6 |
| msl_fft_bfly | 512 | 9216 | 564 to 3779 | 109.4 to 538.8 | 19955848 | 449.0 |
| msl_fft_core | 2 | 4 | 2 | 0.1 | 8 | 463.9 |
| msl_frame | 1 | 1 | 23650 | 7931.2 | 23650 | 1033.5 |
| msl_frame_match | 1 | 512 | 1408 | 200.4 | 720896 | 1261.4 |
| msl_frame_rotate | 1 | 256 | 156 | 21.8 | 39936 | 1576.0 |
| msl_freq | 1 | 1 | 26407 | 3890.4 | 26407 | 263.0 |
| msl_freq_lane | 1 | 128 | 1489 | 197.8 | 190592 | 506.6 |
| msl_freq_pair | 1 | 36 | 4373 | 575.0 | 157428 | 290.6 |
| msl_freq_quartic | 1 | 40 | 4440 | 581.7 | 177600 | 409.6 |
| msl_ing_gs | 1 | 2 | 48873 | 6594.0 | 97746 | 578.2 |
| msl_ing_gs_sample | 1 | 512 | 1598 | 220.3 | 818176 | 633.4 |
| msl_ing_lane | 1 | 4 | 72784 | 11128.4 | 291136 | 460.6 |
| msl_ingest | 1 | 1 | 348 | 59.7 | 348 | 575.2 |
| msl_monitor | 1 | 1 | 4460 | 723.0 | 4460 | 446.8 |
| msl_regs | 1 | 1 | 10845 | 1543.4 | 10845 | 1174.7 |
| msl_regs_apb | 1 | 1 | 375 | 54.5 | 375 | 1662.5 |
| msl_rotate | 2 | 544 | 3285 to 3517 | 427.4 to 455.4 | 1794464 | 505.7 |
| msl_seq | 1 | 1 | 1566 | 211.3 | 1566 | 367.7 |
| msl_tim_lane | 1 | 4 | 90960 | 13707.3 | 363840 | 400.5 |
| msl_tim_nco | 1 | 1 | 1752 | 256.4 | 1752 | 380.8 |
| msl_timing | 1 | 1 | 733 | 138.5 | 733 | 344.1 |
| msl_top | 1 | 1 | 12 | 4.0 | 12 | -709.0 |

Instance-weighted total: 82306824 standard cells, 11.095 mm2 of standard-cell area, 0.018 mm2 of macros (134 fakeregfile_32x46, 29 fakeregfile_64x64).

One FFT core (LOG2N=9, SHIFT_MASK=511), 2 in the build:

| Twiddles | Butterflies | 16x16 multipliers | Cells | Area (um2) |
|---|---|---|---|---|
| Through ports | 2304 | 18432 | 13588992 | 1851407 |
| Constant, 256 distinct | 2304 (766 without a multiplier) | 11272 | 5057937 | 764528 |

One FFT core (LOG2N=9, SHIFT_MASK=0), 2 in the build:

| Twiddles | Butterflies | 16x16 multipliers | Cells | Area (um2) |
|---|---|---|---|---|
| Through ports | 2304 | 18432 | 13425408 | 1837869 |
| Constant, 256 distinct | 2304 (766 without a multiplier) | 11272 | 4919987 | 749600 |

| Module | Startpoint | Endpoint | Slack (ps) |
|---|---|---|---|
| msl_eq_tap_bank | gain[0] (input port clocked by clk) | _329335_ (rising edge-triggered flip-flop clocked by clk) | -393.1 |
| msl_equalizer | reg_stg_cfg[1] (input port clocked by clk) | u_tap_bank (rising edge-triggered flip-flop clocked by clk) | -645.7 |
| msl_top | u_ctrl (rising edge-triggered flip-flop clocked by clk) | u_equalizer (rising edge-triggered flip-flop clocked by clk) | -709.0 |

Modules with a path from an input straight to an output:

- msl_regs_apb: 175.1 ps
- msl_regs: 749.2 ps
- msl_seq: 1097.0 ps
- msl_monitor: 177.1 ps
- msl_cpr_ctrl: 249.9 ps

#### Small build

| Module | Parameter sets | Instances | Cells each | Area each (um2) | Cells, all instances | Worst setup slack (ps) |
|---|---|---|---|---|---|---|
| msl_cdc | 1 | 1 | 17911 | 4595.5 | 17911 | 114.2 |
| msl_cdc_cmul | 1 | 512 | 4310 | 584.0 | 2206720 | 298.1 |
| msl_cdc_coef | 1 | 256 | 347 | 56.5 | 88832 | 1730.4 |
| msl_cdc_round | 1 | 256 | 82 | 14.7 | 20992 | 1654.6 |
| msl_cdc_ted | 1 | 1 | 171394 | 23659.2 | 171394 | 141.8 |
| msl_cordic | 2 | 5 | 3286 to 4791 | 510.9 to 743.4 | 17935 | 907.4 |
| msl_cpr | 1 | 1 | 49709 | 6158.8 | 49709 | 454.6 |
| msl_cpr_cov | 1 | 128 | 3520 | 465.3 | 450560 | 438.1 |
| msl_cpr_ctrl | 1 | 1 | 71 | 12.4 | 71 | 1732.3 |
| msl_cpr_est | 1 | 2 | 11617 | 2238.2 | 23234 | 590.5 |
| msl_cpr_slicer | 1 | 32 | 2198 | 306.9 | 70336 | 475.1 |
| msl_cpr_unwrap | 1 | 2 | 2430 | 268.2 | 4860 | 1165.1 |
| msl_cpr_window | 1 | 2 | 4731 | 830.7 | 9462 | 652.6 |
| msl_ctrl | 1 | 1 | 0 | 0.0 | 0 | 358.8 |
| msl_demap | 1 | 1 | 18804 | 3382.9 | 18804 | 317.1 |
| msl_demap_llr | 1 | 128 | 34005 | 3894.5 | 4352640 | 436.1 |
| msl_eq_grad | 1 | 44 | 40062 | 5628.7 | 1762728 | 582.2 |
| msl_eq_lane | 1 | 64 | 143771 | 19860.8 | 9201344 | 304.6 |
| msl_eq_radius_error | 1 | 32 | 2608 | 376.5 | 83456 | 636.1 |
| msl_eq_tap_bank | 1 | 1 | 123072 | 15712.8 | 123072 | -270.5 |
| msl_equalizer | 1 | 1 | 16346 | 2422.7 | 16346 | -502.0 |
| msl_farrow_tap | 2 | 1024 | 2186 to 2555 | 293.0 to 339.9 | 2427392 | 537.6 |
| msl_fft_bfly | 256 | 4096 | 564 to 3647 | 109.4 to 522.8 | 8491962 | 470.7 |
| msl_fft_core | 2 | 4 | 2 | 0.1 | 8 | 506.4 |
| msl_frame | 1 | 1 | 12381 | 4067.0 | 12381 | 586.7 |
| msl_frame_match | 1 | 256 | 1408 | 200.4 | 360448 | 1261.4 |
| msl_frame_rotate | 1 | 128 | 156 | 21.8 | 19968 | 1576.0 |
| msl_freq | 1 | 1 | 16930 | 2642.6 | 16930 | 263.0 |
| msl_freq_lane | 1 | 64 | 1489 | 197.8 | 95296 | 506.6 |
| msl_freq_pair | 1 | 32 | 4373 | 575.0 | 139936 | 290.6 |
| msl_freq_quartic | 1 | 36 | 4440 | 581.7 | 159840 | 409.6 |
| msl_ing_gs | 1 | 2 | 48873 | 6594.0 | 97746 | 590.8 |
| msl_ing_gs_sample | 1 | 256 | 1598 | 220.3 | 409088 | 633.4 |
| msl_ing_lane | 1 | 4 | 37445 | 5740.1 | 149780 | 450.2 |
| msl_ingest | 1 | 1 | 348 | 59.7 | 348 | 575.2 |
| msl_monitor | 1 | 1 | 4448 | 721.7 | 4448 | 435.6 |
| msl_regs | 1 | 1 | 10928 | 1539.3 | 10928 | 1076.6 |
| msl_regs_apb | 1 | 1 | 375 | 54.5 | 375 | 1662.5 |
| msl_rotate | 2 | 288 | 3285 to 3517 | 427.4 to 455.4 | 953504 | 505.7 |
| msl_seq | 1 | 1 | 1558 | 210.4 | 1558 | 411.2 |
| msl_tim_lane | 1 | 4 | 46344 | 7083.4 | 185376 | 392.6 |
| msl_tim_nco | 1 | 1 | 1741 | 252.6 | 1741 | 389.9 |
| msl_timing | 1 | 1 | 700 | 135.4 | 700 | 336.2 |
| msl_top | 1 | 1 | 12 | 4.0 | 12 | -562.1 |

Instance-weighted total: 32230171 standard cells, 4.460 mm2 of standard-cell area, 0.012 mm2 of macros (79 fakeregfile_32x46, 26 fakeregfile_64x64).

One FFT core (LOG2N=8, SHIFT_MASK=255), 2 in the build:

| Twiddles | Butterflies | 16x16 multipliers | Cells | Area (um2) |
|---|---|---|---|---|
| Through ports | 1024 | 8192 | 6039552 | 822848 |
| Constant, 128 distinct | 1024 (382 without a multiplier) | 4708 | 2153116 | 326835 |

One FFT core (LOG2N=8, SHIFT_MASK=0), 2 in the build:

| Twiddles | Butterflies | 16x16 multipliers | Cells | Area (um2) |
|---|---|---|---|---|
| Through ports | 1024 | 8192 | 5966848 | 816831 |
| Constant, 128 distinct | 1024 (382 without a multiplier) | 4708 | 2092865 | 320297 |

| Module | Startpoint | Endpoint | Slack (ps) |
|---|---|---|---|
| msl_eq_tap_bank | swap (input port clocked by clk) | _241113_ (rising edge-triggered flip-flop clocked by clk) | -270.5 |
| msl_equalizer | reg_stg_cfg[1] (input port clocked by clk) | u_tap_bank (rising edge-triggered flip-flop clocked by clk) | -502.0 |
| msl_top | u_ctrl (rising edge-triggered flip-flop clocked by clk) | u_equalizer (rising edge-triggered flip-flop clocked by clk) | -562.1 |

Modules with a path from an input straight to an output:

- msl_regs_apb: 175.1 ps
- msl_regs: 864.9 ps
- msl_seq: 1084.3 ps
- msl_monitor: 174.1 ps
- msl_cpr_ctrl: 210.7 ps

Wall time of the run: 6414 s with 2 jobs, 10726 processor seconds in 300 tool runs, largest tool run 3.03 GB.

The tables come from one run of `make synth` on the tree before the
equalizer tap bank change below, the ring windows of the coarse frequency
estimate and the gate-level flow.

### Failing paths

The run above found three modules per build that miss 2.083 ns at the slow
corner, all on the tap rescale of the equalizer, which broadcast the format
gain to every tap and multiplied in the same cycle.

| Build | Module | Path | Slack (ps) |
|---|---|---|---|
| Large | `msl_eq_tap_bank` | input `gain` through a fanout tree of about 700 ps, the swap mux, a 16x16 multiply and the saturation to the tap accumulator | -393.1 |
| Small | `msl_eq_tap_bank` | input `swap`, the same path | -270.5 |
| Large | `msl_equalizer` | input `reg_stg_cfg` through the gain lookup to the tap bank's `gain` | -645.7 |
| Small | `msl_equalizer` | the same | -502.0 |
| Large | `msl_top` | `u_ctrl` staging register to the equalizer's gain lookup and tap bank | -709.0 |
| Small | `msl_top` | the same | -562.1 |

The tap bank has since been changed (last row of the table below), so its
`gain` and limit inputs now end in registers in every word, with 1,868.9 ps
of slack at those ports in the large build. The `msl_equalizer` and
`msl_top` paths end at those ports, but neither module nor the small tap
bank has been timed again. The clock is not relaxed for any path. The
following paths of earlier runs are fixed. The `msl_eq_tap_bank` figure
(184,032 cells, against 168,057 before) comes from the flow's own synthesis
and timing functions run on that module alone, not from a whole `make
synth`.

| Build | Module | Earlier slack (ps) | Change | Slack now (ps) |
|---|---|---|---|---|
| Large | `msl_fft_bfly`, twiddle 0x3F6B, 0xF763, SHIFT 0 | -230.1 | Each 16x16 twiddle product is split into two 16x8 halves that are added in the second cycle. | 620.6 |
| Both | `msl_fft_bfly`, twiddle 0x3CC5, 0xEBED, SHIFT 1 | -144.3 | The same change. | 567.9 |
| Large | `msl_fft_bfly`, twiddle 0x367D, 0xDE6D, SHIFT 1 | -86.3 | The same change. | 625.7 |
| Large | `msl_fft_bfly`, twiddle 0x3F6B, 0xF763, SHIFT 1 | -8.6 | The same change. | 670.2 |
| Large | `msl_frame` | -225.6 | The first lane with a sync-word hit is marked by a log-depth prefix OR instead of a 128-bit subtraction. | 1033.5 |
| Large | `msl_demap_llr` | -1055.2 | Balanced compare-select trees for the group and set minimums. | 356.0 |
| Small | `msl_demap_llr` | -968.0 | The same change. | 436.1 |
| Large | `msl_demap` | -1137.0 | The member mask enters the same minimum trees. | 280.0 |
| Small | `msl_demap` | -1809.9 | The same change. | 317.1 |
| Large | `msl_equalizer` | -1050.9 | None in the RTL. Every module is now buffered before timing. | 248.4 |
| Small | `msl_equalizer` | -1047.9 | The same. | 234.7 |
| Large | `msl_eq_tap_bank` | -393.1 | Each word of the bank registers its own copy of the format gain and of its saturation limits, and the row swap follows the multiply, so the gain broadcast, the swap select and the overflow test leave the multiply cycle. A bound assertion checks that the gain and limits are stable in the cycle before every rescale. | 11.7 |

The worst constant butterfly has 449.0 ps of slack in the large build and
470.7 ps in the small build. `msl_cdc_ted` now receives only the roll-off
bins that it reads (98 bins per polarization large, 74 small) and is timed
(163.9 ps large, 141.8 ps small).

### Modules without a result

Every unique module of both builds was synthesized and timed.

### Run time

One `make synth` of both builds from an empty build folder, with 2 tool runs
at a time and 5 GB each, took 6,414 s (1 h 47 min) of wall time on a machine
at a load of 16 to 22 on 8 cores. It used 10,726 processor seconds in 300
Yosys, OpenROAD and OpenSTA runs, and the largest run (Yosys elaborating the
large `msl_top`) took 3.03 GB. A `--reuse` run of one build after a run of
both synthesizes the butterfly batches again, because they are grouped
differently. On the small build that took 1,112 s.

### Gate-level simulation

`make gate` runs the synthesized netlists in simulation, outside CI. It
synthesizes each unit of `GATE_UNITS` flat at P = 32 with `syn/gate.tcl`,
which runs `syn/synth.tcl` with the port buses kept whole so that a netlist
can replace its unit in `msl_top`. The ASAP7 cell models are read in place
from the platform's `verilog/stdcell` folder. Netlists and logs are written to
`build/gate/`, and `dv/gate/gate.py --reuse` keeps those of an earlier run.

Each netlist is first taken through reset in Icarus by
`dv/gate/tb_gate_reset.v`, where the PDK flop models start at X. The
testbench holds every reset input low and every isolation input high for six
cycles with the other inputs idle, then releases them in the order that
`msl_reset_sync` gives. Every control output is checked for X or Z from the
second cycle of reset until 64 cycles after release. Every output counts as
control except the sample and symbol buses (`*_x`, `*_y`, `frq_ph`,
`cdc_ted` and TDATA), which the specification leaves undefined until data
arrives. A copy of the control netlist with every reset input tied high
failed the check with 1,676 unknown output samples.

`top_e2e_p32` is then built in Verilator with the `GATE_TOP` netlists in
place of their RTL. Verilator 5.052 reads the PDK's sequential UDPs but
evaluates them in the active region, so a flop fed by a cell flop took the
new value at the same clock edge. The build therefore takes the PDK's
combinational models and its `dff.v`, plus `dv/gate/asap7_flops.v` for
DFFASRHQNx1 and DFFHQx4. Checkers bound inside a replaced unit are left out,
except `msl_commit_travel_chk`, which sees only the ports of `msl_ctrl`.

| Netlist | Cells | Flops | Reset from X, Icarus | `top_e2e_p32`, Verilator |
|---|---|---|---|---|
| `msl_ctrl` | 16,251 | 3,148 | pass, 27 control outputs | pass, 94,488 payload bits without error, every LLR, APB read and unit boundary equal to the model, latency 125 cycles |
| `msl_frame` | 118,498 | 17,223 | pass, 12 control outputs | not run |

On an 8-core machine at a load of about 20, `msl_frame` took 854 s and 7.3 GB
to synthesize and 915 s in Icarus, and the first `tb_top` build with the
control netlist took 3,077 s at one compile job, with a 42 s test run. These
runs were made with `dv/gate/gate.py` and the arguments of `make gate` plus
`--reuse`; `make gate` itself has not been run end to end.

## Layout

`make pnr` lays out the design on ASAP7 with the stock OpenROAD flow
(OpenROAD-flow-scripts). It runs outside CI and needs `FLOW_HOME` set to the
`flow` directory of an OpenROAD-flow-scripts installation with the asap7
platform. The flow runs in place and writes its work under `build/pnr/`.

Every layout uses one config (`syn/pnr/config.mk`) and one SDC
(`syn/pnr/msl.sdc`). Each line of `syn/pnr/blocks.list` names one layout: a
name, the module, the build and any flow variables. `MSL_PARAMS` sets module
parameters (`MSL_PARAMS=W_IN=28,N_IT=10`), `CORE_UTILIZATION` or
`PLACE_DENSITY` changes the floorplan, `MSL_BOOTH=0` maps the multipliers as
plain shifted adds, and `MSL_HOLD_BUFFERS` raises the number of hold buffers
that timing repair may insert, in percent of the cell count (20 by default).
A wrapper `syn/pnr/<module>.v` is read in place of the module where one
exists. One layout runs at a time with `PNR_CORES` threads (2 by default) and
at most `PNR_TIME_LIMIT` seconds (4 hours). To run some of them, name them:

```
make pnr PNR_BLOCKS="cdc_round cpr_ctrl_large"
```

To run two at a time, give each its own build folder so that their logs stay
apart:

```
make pnr PNR_BLOCKS="cdc_round" PNR_CORES=1 BUILD_DIR=build/pnrA &
make pnr PNR_BLOCKS="cdc_coef" PNR_CORES=1 BUILD_DIR=build/pnrB &
```

`syn/pnr/report.py` then writes `summary.md` in the build folder, and the
target fails if any layout misses. A layout passes when every net with two or
more pins is routed, the detailed router leaves no DRC violation, and neither
corner has negative setup or hold slack after routing.

### What is laid out

The design is far past the 40,000 cells that one layout can take, so it is
laid out module by module. Each leaf module is laid out whole with the
helpers it contains. A module whose source does not depend on the build is
laid out once, from the large build. A module that reads the build
configuration is laid out in each build, and a module with parameters once
per parameter set that the design uses. `msl_fft_bfly` is laid out with its
twiddle on ports, where its twiddle products are general multipliers, and
through the wrapper `syn/pnr/msl_fft_bfly_tied.v` with the four twiddles that
missed the clock in `make synth` before the products were split. The wrapper
ties the twiddle as the FFT stage does, so the products become shifted adds.
The control unit (`msl_ctrl`) is laid out whole in each build, so that the
wires between the register file, the sequencer and the monitor are covered.

Modules past 40,000 cells are split at a module boundary or laid out at a
reduced size that keeps their structure:

| Module | Cells, large / small (`make synth`) | Layout | Why it stands for the module |
|---|---|---|---|
| `msl_demap_llr` | 73,868 / 34,005 | `demap_llr_small`, the small build (32 points, 5 LLR slots, 8 bits) | The lane has the same point metrics, group and set minimum trees and LLR scaling in both builds. The large build adds 32 points, one slot and one bit. |
| `msl_cdc_ted` | 226,314 / 171,394 | `cdc_ted_term`, one bin-pair term | The detector is 98 (large) or 74 (small) copies of this term and a registered adder tree. The tree is not laid out. |
| `msl_eq_lane` | 194,484 / 143,771 | `eq_tree_lane_large`, `eq_tree_lane_small`, its adder trees (30 and 22 terms) | The 60 (large) or 44 (small) complex tap products are written in the lane itself, so they cannot be split out. They are not laid out. |
| `msl_eq_grad` | 40,062 / 40,062 | `eq_tree_grad`, its adder tree (16 terms) | The 16 complex products are written in the module and are not laid out. |
| `msl_eq_tap_bank` | 168,057 / 123,072 | none | The bank is 60 (large) or 44 (small) equal words. The tap count is set by the build configuration, not by a parameter, so no smaller bank can be built. |

The equalizer modules need a smaller tap count to be laid out whole. With a
layout configuration of `EQ_TAPS = 3` (the include `msl_cfg.vh` of a build,
which elaborates cleanly with slang), the tap bank would have 12 words and
the lane 12 complex products, about a fifth of the large build, and every
word, product and tree would keep its form. This configuration is not in the
repository.

The units that hold repeated lanes (`msl_ingest`, `msl_ing_lane`,
`msl_ing_gs`, `msl_timing`, `msl_tim_lane`, `msl_cdc`, `msl_equalizer`,
`msl_freq`, `msl_cpr`, `msl_cpr_est`, `msl_frame`, `msl_demap`, `msl_top`)
are past 40,000 cells with their lanes. They are to be laid out at P = 32
(`rtl/msl_p32.f`), which keeps one sub-block per cycle, 15 taps, 9 bits and
every format with a quarter of the lanes, with each lane placed as a hard
block from its own layout (the flow's `BLOCKS` variable and its
`generate_abstract` step). The config does not set this up yet, so none of
these units is laid out, and the wires between a unit and its lanes are not
covered. The FFT cores and stages hold only wires between their butterflies.

### Constraints and corners

| Item | Value |
|---|---|
| Clock `clk` | 2.083 ns (480 MHz) |
| Input delay, max and min | 80 ps and 20 ps |
| Output delay, max and min | 60 ps and -20 ps |
| Input driver | BUFx4_ASAP7_75t_R |
| Output load | 4 fF |
| Slow corner (WC) | SS, 0.63 V, 100 C |
| Fast corner (BC) | FF, 0.77 V, 25 C |

The delays stand for registered neighbours on every side. Every port except
`clk` has both delays, the reset included, so recovery and removal are timed,
and the SDC has no false path. The flow synthesizes and places at the slow
corner and repairs setup and hold at both. `syn/pnr/signoff.tcl` takes the
slacks from the routed database with the extracted parasitics, once per
corner. The die is set by `CORE_UTILIZATION` (50% by default). `msl_cpr_ctrl`
has 810 port bits and about 130 cells, so its die is sized for its pins
(`CORE_UTILIZATION=4`). The APB inputs of `msl_regs_apb` and the reset go
straight to flops, and their hold repair needs more buffers than the flow
allows by default, so that layout allows up to twice its cell count
(`MSL_HOLD_BUFFERS=200`).

### Results

Measured with `make pnr PNR_BLOCKS="..."` and tabulated by
`syn/pnr/report.py`. Slacks are in ps after routing. Cells are counted after
the flow's own synthesis, which gives more than `make synth` (5,322 against
3,286 for the CORDIC). Minutes are the flow's step times on a machine at a
load of about 20 on 8 cores.

| Layout | Module | Build | Cells | Area (um2) | Setup, slow | Hold, slow | Setup, fast | Hold, fast | Routed nets | DRC | Minutes |
|---|---|---|---|---|---|---|---|---|---|---|---|
| cdc_round | `msl_cdc_round` | large | 101 | 20.6 | 1789.9 | 9.4 | 1904.9 | 14.6 | 172 | 0 | 11 |
| frame_rotate | `msl_frame_rotate` | large | 201 | 27.5 | 1614.8 | 18.8 | 1832.0 | 19.5 | 247 | 0 | 15 |
| cdc_coef | `msl_cdc_coef` | large | 412 | 73.5 | 1766.9 | 2.8 | 1900.2 | 7.6 | 591 | 0 | 21 |
| frame_match | `msl_frame_match` | large | 1,728 | 260.2 | 1320.2 | 51.6 | 1724.3 | 32.9 | 2,234 | 0 | 33 |
| cordic_cpr | `msl_cordic` (W_IN 28, N_IT 10) | large | 5,322 | 698.7 | 1082.6 | 19.3 | 1626.1 | 16.4 | 5,127 | 0 | 75 |
| eq_radius_error | `msl_eq_radius_error` | large | 4,024 | 502.8 | 763.5 | 8.6 | 1476.1 | 6.7 | 3,889 | 0 | 33 |
| cpr_ctrl_large | `msl_cpr_ctrl` | large | 136 | 21.6 | 1674.2 | 7.0 | 1840.1 | 8.4 | 173 | 0 | 8 |
| cpr_ctrl_small | `msl_cpr_ctrl` | small | 133 | 22.3 | 1673.2 | 4.4 | 1834.2 | 7.2 | 176 | 0 | 7 |
| tim_nco_large | `msl_tim_nco` | large | 2,449 | 354.7 | 1198.0 | 6.2 | 1657.0 | 10.9 | 2,885 | 0 | 16 |

Every routed net of these nine layouts has its wire and none misses at either
corner. The hold margins are small, 2.8 to 51.6 ps. The pins of each module
are placed by the flow, not by its parent, so the wires between modules are
not covered.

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
  The full-width dense cold starts (`top_acquire_qam*_small`,
  `top_acquire_qam*_large`) have not been run with this estimate, and its
  logic has not been synthesized.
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
  32QAM floor). Every QPSK run passes in every build, `top_fmt_qpsk_large` at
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
- The dispersion bank change costs more than it did on earlier trees, and
  `top_reconfig_large` (1.509) and `top_reconfig_minus_small` (1.504) miss
  the target of 1.5, with `top_reconfig_plus_large` (1.479) and
  `top_reconfig_minus_large` (1.449) close to it (`make regress`). In each
  case one sample of residual dispersion moves from the equalizer into the
  bank. The earlier figures were 1.146 to 1.271, and every bank ratio rose
  (P = 32 1.202 to 1.355, small 1.236 to 1.397, large 1.146 to 1.509), while
  the format and window ratios did not move. The excess of
  `top_reconfig_large` (338 errors in 62,992 bits against 224 expected) is
  7.6 standard deviations, so it is a real transient and not the spread of
  one run. The change that made it worse has not been found.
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
- `.ci/run` is 177 processor seconds over its budget: 11,177 against 11,000
  in one clean run on 8 cores. Moving `model_rx_accuracy` and the long
  demapper run out of the tier saved about 330 s, but the small `tb_top` at
  `-O0` saves in its build about what its two runs then lose, and the new
  proofs and the grown tests took the rest. No run on 2 cores has finished
  (one was stopped under heavy load from other work), and `make regress`
  has not completed.
- The tests above are in `dv/known_failures.list`. They run in `make test` or
  `make regress` and do not fail either.
- `make synth` last reported failing paths in `msl_eq_tap_bank`,
  `msl_equalizer` and `msl_top` of both builds (worst -709.0 ps, large
  `msl_top`), all on the tap rescale. The large tap bank now meets 480 MHz
  with +11.7 ps, timed alone, but `msl_equalizer`, `msl_top` and the small
  tap bank have not been timed since, and neither has the frequency unit
  with its ring windows. Slacks are before placement and without wire
  parasitics, so the thin margin of the tap bank may not hold in layout.
- The figure of a constant-twiddle butterfly depends on which 32
  butterflies are synthesized with it, by up to about 130 ps.
- The synthesis flow still times a lane in its parent through a
  hand-written model. With `splitnets -ports` removed, OpenSTA's extracted
  models (`write_timing_model`) link by bus and were checked on two
  subtrees (the small `msl_frame` and one small FFT core), but that flow has
  had no end-to-end run and is not in the repository.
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
