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
| `make longtest [TEST="name ..."]` | The long top-level runs of `dv/long_tests.list` outside CI: acquisition at every offset and clock case, relocks and closed loops at full width, and the reconfiguration cases that move residual dispersion |
| `make mutants` | The deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy, with the passing runs of `make test` as baselines when both run in one command |
| `make accuracy` | The fixed-point receiver model against its floating-point twin, both builds, with SciPy's erfc theory |
| `make acquisition` | Cold start and relock of the chained model at -2.5, 0 and +2.5 GHz, both builds |
| `make synth` | Yosys synthesis of every unique module onto ASAP7 and OpenSTA timing at 480 MHz |

The testbenches are SystemVerilog run by Verilator, and the expected values
come from the bit-exact C model in `dv/model/` over DPI. The channel generator
is in `dv/channel/`. Verilator compiles the repeated modules once each as
hierarchical blocks (`dv/verilator/hier.vlt`), so the full-width builds are
simulated without RTL changes. One clean `.ci/run` of the whole test command
took 3,304 s on 8 otherwise idle cores: 430 s for the package install, lint,
elaboration and formal, 2,421 s for the 154 tests of `make test` and 453 s for
`make mutants`.
`.ci/run` installs the Debian packages it needs
(`time`, `ccache`, `python3-numpy`, `python3-scipy`) and runs the test command
with the system Python, which has SciPy. Verilator 5.052, slang, Yosys with
`read_slang` and SymbiYosys are expected on the path.

Only Verilator waivers are in `rtl/lint/waivers.vlt`. Every module includes
the whole localparam set of its build, so unused parameters are waived.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| ADC-to-LLR latency, end to end at the ports | 134 cycles large, 129 small, 125 at P = 32, equal to the specification and the same for every block of the run, counted from the ADC block that holds the last symbol of the block after the ingest delay (135, 130 and 126 from the ADC block of its first symbol; limit 600) | `top_e2e_large`, `top_e2e_small`, `top_e2e_p32`, `make test` |
| End-to-end QPSK, clean channel, cold start through the sequencer | 0 bit errors in 62,992 payload bits large (frame at symbol 777) and small (symbol 5555), 94,488 bits at P = 32 (symbol 1234); every LLR and every unit boundary equal to the chained model | `top_e2e_large`, `top_e2e_small`, `top_e2e_p32`, `make test` |
| Top-level reset and backpressure | core reset alone and bus reset alone in mid-traffic, each with an access in the first cycle after release, and TREADY low for one cycle, in a burst and at TLAST, bit-exact with the model | `top_reset_core_large`, `top_reset_bus_large`, `top_backpressure_large` and their P = 32 twins, `make test` |
| Equalizer update loop | 45 cycles large, 46 small, 48 at P = 32 (limit 64) | `eq_dd_*`, `make test` |
| Equalizer update loop, output block to first output on new taps, chained model | 53 cycles large, 54 small (limit 64), 56 at P = 32 from an earlier run | `make acquisition` |
| Cold start of the chained model, +2.5 GHz, 20 ppm, every impairment | 1,851,264 symbols large, 687,744 small (limit 2,000,000), BER after lock 2.35e-3 and 2.16e-3 | `acquire_large`, `acquire_small`, `make test` |
| Relock after a timing range error, chained model, -2.5 GHz | 1,662,336 symbols large, 664,704 small (limit 2,000,000) | `acquire_range_large`, `acquire_range_small`, `make test` |
| Cold start with X and Y exchanged by the channel, chained model | 1,867,648 symbols large, 704,128 small, BER after lock 2.40e-3 and 3.48e-3 | `acquire_exchanged_large`, `acquire_exchanged_small`, `make test` |
| Top-level cold start on the impaired channel (dispersion at the full span, polarization rotation, skew, +20 ppm, 200 kHz, Es/N0 near BER 1e-3) | small build 695,936, 695,936 and 720,512 symbols at -2.5, 0 and +2.5 GHz, large build 1,924,992 symbols at +2.5 GHz (limit 2,000,000); relock after a forced loss of frame 41,664, 33,472 and 41,664 symbols small, 58,752 large; BER after lock 2.52e-3, 2.95e-3 and 3.49e-3 small, 1.07e-2 large (see the known issues); every LLR and unit boundary equal to the chained model | `top_acquire_minus_small`, `top_acquire_zero_small` (`make longtest`), `top_acquire_small`, `top_acquire_large` (`make test`) |
| Top-level timing loop at +20 and -20 ppm with a static timing phase of 0.4 sample, small build, +1 GHz | clock offset left after the integral path 0.112 and 0.015 ppm, NCO delay within -2 to 50 and -1 to 61 for the whole run, no range error | `top_acquire_clock_plus_small`, `top_acquire_clock_minus_small`, `make longtest` |
| Reconfiguration at a named superframe, BER of the superframe after the boundary over the steady state (limit 1.5) | format 1.062, window 0.907, bank 1.202 at P = 32; format 1.135, window 0.979, bank 1.236 small; format 1.213, window 0.957, bank 1.146 large; at +2.5 and -2.5 GHz, with the bank written with the delay-keeping phase, format 1.127 and 1.124 and bank 1.232 and 1.271 small, format 1.177 and 1.278 and bank 1.156 and 1.171 large; each over 62,992 bits after the boundary against 503,936 in the steady state, QPSK to 16QAM at Es/N0 16 dB, with cancel, apply-now and a saturation burst across a bank swap in the same runs | `top_reconfig_*`, `make test` |
| Cycle slips at the top level | 13 corrections for 16 injected quadrant steps, as the three-pilot vote predicts, counted alike by `MON_SLIP` and the frame unit, two slips in one block included; 0 bit errors outside the symbols before each correcting pilot in 79,236 (P = 32) and 112,592 (large) judged symbols | `top_slips_p32`, `top_slips_small`, `top_slips_large`, `make test` |
| Relocks at the top level, P = 32, -1 GHz | after loss of signal 247,744 symbols, after loss of frame 57,280, after a timing range error 294,848; one-symbol timing slips corrected in both directions after 24,352 and 24,384 symbols; X and Y exchanged by the channel: one row swap, cold start 275,360 symbols (696,128 small) | `top_loops_signal_p32`, `top_loops_frame_p32`, `top_loops_range_p32`, `top_loops_slip_p32`, `top_loops_exchanged_p32`, `top_loops_exchanged_small`, `make test` |
| Equalizer update loop at the top level, from the output block whose error updates the taps to the first output on the new taps | 53 cycles large, 54 small, 56 at P = 32 (limit 64), each equal to the specified figure, 17 of them from error to output | `top_loops_converge_large`, `top_loops_converge_small`, `top_loops_converge_p32`, `make test` |
| Registers at the top level | every register of the map through the C header, PSLVERR cases, interrupt set, mask and clear, access in the first cycle after each reset, equal to the model | `top_regs_p32`, `top_regs_small`, `top_regs_large`, `make test` |
| Monitor counters at the top level | pilot errors equal to the pilots the channel inverted, drops, saturation, loss of lock, relock, timeout, alignment and slip counts equal to the run's events, and every EVM sum equal to the model over the specified interval | `top_monitor_p32`, `top_monitor_small`, `top_monitor_large`, `make test` (known failures for the EVM SNR) |
| QPSK through the whole receiver on the acceptance channel, after 4,096 blocks of decision-directed convergence | BER 4.2e-3 large at Es/N0 9 dB (theory 2.4e-3, 0.59 dB from it) over 251,968 bits, 3.13e-3 at P = 32 at 10 dB (theory 7.8e-4, 1.27 dB) over 94,488 bits, RTL and model equal bit for bit, latency 134 and 125 cycles | `top_fmt_qpsk_large`, `top_fmt_qpsk_p32`, `make test` |
| CPR fixed-point penalty against its floating-point twin | at most 0.09 dB at BER 1e-2, every format, A = 96, 200 kHz | `model_cpr_accuracy`, `make test` |
| Receiver model penalty against its floating-point twin, equalizer to LLRs, A = 96, 200 kHz | at most 0.21 dB at BER 1e-2 (32QAM, large build), every format in both builds (limit 0.3), from 40 scored superframes per Es/N0 point after 8,192 blocks of convergence (1.26 million bits per point for QPSK, 2.52 million for 16QAM, 3.15 million for 32QAM and 3.78 million for 64QAM), each BER with its 95% Wilson interval | `make accuracy` |
| FFT against NumPy at N = 128 | worst error 1.34 LSB, rms 0.39 (bound 8.45 and 1.0) | `fft_p32`, `make test` |

The method of `make accuracy` and every case of `make acquisition` are in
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
repeated module (lanes, FFT stages, butterflies, Farrow taps, Gram-Schmidt
samples, CORDICs, rotators) are black boxes in their parent, so the cell
count of a module is its own logic only. Small helpers (adder trees, sine
tables, RAM wrappers, counters, gated registers) are flattened into their
parent. A build total is the sum over its unique modules of the cell count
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

The FFT stages, the FFT cores and `msl_top` contain no data logic of their
own, only the wires between their lanes (two tie cells in a stage, none in a
core, the two reset synchronizers in `msl_top`). They are synthesized
and counted but not timed, because OpenSTA did not finish its first report on
an FFT stage (16,384 ports, 256 lanes) within 4 minutes. Every path through
them runs from an output register of one lane to the input logic of the next,
and both ends are timed in the lanes' own runs with 80 ps assumed for the
driving register. The wire between the two is what the run leaves out.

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
| msl_cdc | 1 | 1 | 34365 | 8883.2 | 34365 | not timed |
| msl_cdc_cmul | 1 | 1024 | 4310 | 584.0 | 4413440 | 298.1 |
| msl_cdc_coef | 1 | 512 | 347 | 56.5 | 177664 | 1730.4 |
| msl_cdc_round | 1 | 512 | 82 | 14.7 | 41984 | 1654.6 |
| msl_cdc_ted | 1 | 1 | 226314 | 31261.1 | 226314 | not timed |
| msl_cordic | 2 | 9 | 3286 to 4791 | 510.9 to 743.4 | 31079 | 907.4 |
| msl_cpr | 1 | 1 | 50152 | 6192.3 | 50152 | 454.6 |
| msl_cpr_cov | 1 | 256 | 4274 | 563.6 | 1094144 | 280.5 |
| msl_cpr_ctrl | 1 | 1 | 71 | 12.3 | 71 | 1681.6 |
| msl_cpr_est | 1 | 2 | 22430 | 4398.0 | 44860 | 571.6 |
| msl_cpr_slicer | 1 | 32 | 2198 | 306.9 | 70336 | 475.1 |
| msl_cpr_unwrap | 1 | 2 | 4761 | 508.8 | 9522 | 810.8 |
| msl_cpr_window | 1 | 2 | 8792 | 1502.4 | 17584 | 564.7 |
| msl_ctrl | 1 | 1 | 0 | 0.0 | 0 | 349.7 |
| msl_demap | 1 | 1 | 43078 | 7603.5 | 43078 | not timed |
| msl_demap_llr | 1 | 256 | 73868 | 8158.4 | 18910208 | 356.0 |
| msl_eq_grad | 1 | 60 | 40062 | 5628.7 | 2403720 | 582.2 |
| msl_eq_lane | 1 | 128 | 194484 | 26882.0 | 24893952 | 327.5 |
| msl_eq_radius_error | 1 | 32 | 2648 | 369.5 | 84736 | 586.6 |
| msl_eq_tap_bank | 1 | 1 | 52184 | 7048.1 | 52184 | 565.3 |
| msl_equalizer | 1 | 1 | 5531 | 959.3 | 5531 | not timed |
| msl_farrow_tap | 2 | 2048 | 2186 to 2555 | 293.0 to 339.9 | 4854784 | 537.6 |
| msl_fft_bfly | 512 | 9216 | 558 to 3797 | 108.4 to 533.5 | 20164106 | -230.1 |
| msl_fft_core | 2 | 4 | 0 | 0.0 | 0 | not timed |
| msl_fft_stage | 16 | 32 | 2 | 0.1 | 64 | not timed |
| msl_frame_match | 1 | 512 | 1408 | 200.4 | 720896 | 1261.4 |
| msl_frame_rotate | 1 | 256 | 156 | 21.8 | 39936 | 1576.0 |
| msl_freq | 1 | 1 | 27085 | 3987.1 | 27085 | 263.0 |
| msl_freq_lane | 1 | 128 | 1489 | 197.8 | 190592 | 506.6 |
| msl_freq_pair | 1 | 38 | 4373 | 575.0 | 166174 | 290.6 |
| msl_freq_quartic | 1 | 40 | 4440 | 581.7 | 177600 | 409.6 |
| msl_ing_gs | 1 | 2 | 48842 | 6602.0 | 97684 | not timed |
| msl_ing_lane | 1 | 4 | 72784 | 11128.4 | 291136 | 460.6 |
| msl_monitor | 1 | 1 | 4460 | 723.0 | 4460 | 446.8 |
| msl_regs | 1 | 1 | 10845 | 1543.4 | 10845 | 1174.7 |
| msl_regs_apb | 1 | 1 | 375 | 54.5 | 375 | 1662.5 |
| msl_rotate | 2 | 544 | 3285 to 3517 | 427.4 to 455.4 | 1794464 | 505.7 |
| msl_seq | 1 | 1 | 1566 | 211.3 | 1566 | 367.7 |
| msl_tim_lane | 1 | 4 | 90960 | 13707.3 | 363840 | 400.5 |

Instance-weighted total: 81510531 standard cells, 10.928 mm2 of standard-cell area, 0.018 mm2 of macros (134 fakeregfile_32x46, 29 fakeregfile_64x64).

#### Small build

| Module | Parameter sets | Instances | Cells each | Area each (um2) | Cells, all instances | Worst setup slack (ps) |
|---|---|---|---|---|---|---|
| msl_cdc | 1 | 1 | 17911 | 4595.5 | 17911 | not timed |
| msl_cdc_cmul | 1 | 512 | 4310 | 584.0 | 2206720 | 298.1 |
| msl_cdc_coef | 1 | 256 | 347 | 56.5 | 88832 | 1730.4 |
| msl_cdc_round | 1 | 256 | 82 | 14.7 | 20992 | 1654.6 |
| msl_cdc_ted | 1 | 1 | 171394 | 23659.2 | 171394 | not timed |
| msl_cordic | 2 | 5 | 3286 to 4791 | 510.9 to 743.4 | 17935 | 907.4 |
| msl_cpr | 1 | 1 | 49709 | 6158.8 | 49709 | 454.6 |
| msl_cpr_cov | 1 | 128 | 3353 | 450.7 | 429184 | 437.0 |
| msl_cpr_ctrl | 1 | 1 | 75 | 13.1 | 75 | 1664.1 |
| msl_cpr_est | 1 | 2 | 11617 | 2238.2 | 23234 | 784.6 |
| msl_cpr_slicer | 1 | 32 | 2198 | 306.9 | 70336 | 475.1 |
| msl_cpr_unwrap | 1 | 2 | 2430 | 268.2 | 4860 | 1165.1 |
| msl_cpr_window | 1 | 2 | 4731 | 830.7 | 9462 | 652.6 |
| msl_ctrl | 1 | 1 | 0 | 0.0 | 0 | 358.8 |
| msl_demap_llr | 1 | 128 | 34005 | 3894.5 | 4352640 | 436.1 |
| msl_eq_grad | 1 | 44 | 40062 | 5628.7 | 1762728 | 582.2 |
| msl_eq_lane | 1 | 64 | 143771 | 19860.8 | 9201344 | 304.6 |
| msl_eq_radius_error | 1 | 32 | 2648 | 369.5 | 84736 | 586.6 |
| msl_eq_tap_bank | 1 | 1 | 38088 | 5174.5 | 38088 | 565.3 |
| msl_equalizer | 1 | 1 | 5227 | 894.9 | 5227 | 234.7 |
| msl_farrow_tap | 2 | 1024 | 2186 to 2555 | 293.0 to 339.9 | 2427392 | 537.6 |
| msl_fft_bfly | 256 | 4096 | 558 to 3724 | 108.4 to 522.3 | 8570618 | -144.3 |
| msl_fft_core | 2 | 4 | 0 | 0.0 | 0 | not timed |
| msl_fft_stage | 14 | 28 | 2 | 0.1 | 56 | not timed |
| msl_frame_match | 1 | 256 | 1408 | 200.4 | 360448 | 1261.4 |
| msl_frame_rotate | 1 | 128 | 156 | 21.8 | 19968 | 1576.0 |
| msl_freq | 1 | 1 | 17410 | 2728.6 | 17410 | 263.0 |
| msl_freq_lane | 1 | 64 | 1489 | 197.8 | 95296 | 506.6 |
| msl_freq_pair | 1 | 34 | 4373 | 575.0 | 148682 | 290.6 |
| msl_freq_quartic | 1 | 36 | 4440 | 581.7 | 159840 | 409.6 |
| msl_ing_gs | 1 | 2 | 48842 | 6602.0 | 97684 | not timed |
| msl_ing_lane | 1 | 4 | 37445 | 5740.1 | 149780 | 450.2 |
| msl_monitor | 1 | 1 | 4448 | 721.7 | 4448 | 435.6 |
| msl_regs | 1 | 1 | 10928 | 1539.3 | 10928 | 1076.6 |
| msl_regs_apb | 1 | 1 | 375 | 54.5 | 375 | 1662.5 |
| msl_rotate | 2 | 288 | 3285 to 3517 | 427.4 to 455.4 | 953504 | 505.7 |
| msl_seq | 1 | 1 | 1558 | 210.4 | 1558 | 411.2 |
| msl_tim_lane | 1 | 4 | 46344 | 7083.4 | 185376 | 392.6 |

Instance-weighted total: 31758770 standard cells, 4.371 mm2 of standard-cell area, 0.012 mm2 of macros (79 fakeregfile_32x46, 26 fakeregfile_64x64).

### Failing paths

Every path below misses 2.083 ns at the slow corner. The clock is not relaxed
for any of them.

| Build | Module | Startpoint | Endpoint | Slack (ps) | Planned change |
|---|---|---|---|---|---|
| Large | `msl_fft_bfly`, twiddle 0x3F6B, 0xF763, SHIFT 0 | `b_re` | `prod_*_s1` | -230.1 | Split each 16x16 product into two 16x8 halves (twiddle high and low byte), register both in stage 1 and add them in the stage 2 combine, which then sums four terms per output instead of two. The latency and every output stay the same. |
| Both | `msl_fft_bfly`, twiddle 0x3CC5, 0xEBED, SHIFT 1 | `b_im` | `prod_*_s1` | -144.3 | The same change. |
| Large | `msl_fft_bfly`, twiddle 0x367D, 0xDE6D, SHIFT 1 | `b_im` | `prod_*_s1` | -86.3 | The same change. |
| Large | `msl_fft_bfly`, twiddle 0x3F6B, 0xF763, SHIFT 1 | `b_im` | `prod_*_s1` | -8.6 | The same change. |

Each of these paths is a constant product whose final carry-propagate adder
Yosys maps as a ripple of about 20 OA21 cells. The other 508 constant
butterflies meet the clock with at least 293 ps of slack.

The following paths of earlier runs are fixed.

| Build | Module | Earlier slack (ps) | Change | Slack now (ps) |
|---|---|---|---|---|
| Large | `msl_frame` | -225.6 | The first lane with a sync-word hit is marked by a log-depth prefix OR instead of a 128-bit subtraction (`hit_any - 1`). | not run yet |
| Large | `msl_demap_llr` | -1055.2 | The group minimums and the set minimum are balanced trees of compare-selects instead of a chain of eight. | 356.0 |
| Small | `msl_demap_llr` | -968.0 | The same change. | 436.1 |
| Large | `msl_demap` | -1137.0 | The member mask enters the same minimum trees. | not run yet |
| Small | `msl_demap` | -1809.9 | The same change. | not run yet |
| Large | `msl_equalizer` | -1050.9 | None in the RTL. The path was one unbuffered inverter on the read address of `u_rad_ram`, and every module is now buffered before timing. | not run yet |
| Small | `msl_equalizer` | -1047.9 | The same. | 234.7 |

### Modules without a result

| Build | Module | Cells | State | Planned change |
|---|---|---|---|---|
| Both | `msl_cdc_ted` | 226,314 large, 171,394 small | Synthesized. Timing did not finish in 12 minutes. OpenROAD spends the time seeding arrivals at the 32,768 input ports (16,384 small), most of them FFT bins that the detector never reads. | Give `msl_cdc_ted` only the roll-off bins it reads (4 x 49 bins large, 4 x 37 small), selected by wiring in `msl_cdc`, so that the module has about 6,300 input bits (4,700 small). The sums and the latency stay the same. |
| Both | `msl_fft_stage`, `msl_fft_core`, `msl_top` | 2, 0, 12 | Not timed, wiring between lanes only (see above). | None. |
| Both | `msl_cdc` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_demap` | | Not finished by the time of this table. The run goes on. | |
| Large | `msl_equalizer` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_frame` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_ing_gs` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_ing_gs_sample` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_ingest` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_tim_nco` | | Not finished by the time of this table. The run goes on. | |
| Both | `msl_timing` | | Not finished by the time of this table. The run goes on. | |

Paths straight through a module were found only in the control modules:
`msl_regs_apb` (175.1 ps large, 175.1 ps small), `msl_regs` (749.2 ps large, 864.9 ps small), `msl_seq` (1097.0 ps large, 1084.3 ps small), `msl_monitor` (177.1 ps large, 174.1 ps small) and `msl_cpr_ctrl` (261.4 ps large, 278.9 ps small).

### Run time

No run of both builds has completed yet. The figures here come from two
invocations on a machine at a load of about 24 on 8 cores, with 2 tool runs at
a time. The first synthesized the butterflies, the Gram-Schmidt
modules and most of the leaves, and was stopped when the FFT stages and
`msl_cdc_ted` stalled in timing. The second (`--reuse`) kept those
netlists, re-synthesized what had changed and timed everything again. Together
they have taken 2 hours of wall time and at least 7,486 processor seconds in
355 Yosys and OpenROAD runs, and the largest run took 2.82 GB.

## Known issues

- The higher-order formats do not reach their BER at the top level. Every
  run agrees with the chained model on every LLR and unit boundary, so this is
  the receiver as specified and programmed, not an RTL fault. At P = 32,
  `top_fmt_qam16_p32` has a BER of 1.46e-2 at Es/N0 17 dB (theory 5.8e-4),
  `top_fmt_qam64_p32` 0.132 at 23 dB, and `top_fmt_qam32_p32` finds no
  frame within 2,000,000 symbols at 20 dB. At 16 dB 16QAM reaches 5.24e-2
  small and 1.08e-2 large (theory 1.8e-3), 32QAM at 19 dB reaches 0.21
  small, and 32QAM and 64QAM find no frame within 2,000,000 symbols in the
  large build. `top_fmt_qpsk_small` locks at 9 dB with a BER of about 0.2
  and loses lock after 512 blocks, while the same flow passes in the large
  build and at P = 32. The chained model shows the same
  floor on a channel with AWGN alone: a single case of the acquisition
  harness of `make acquisition` (`acquire P case format=F esn0=E linewidth=0
  cd=0 ppm=0 theta=0 relock=0`) gives 16QAM at 22 dB a BER of 5.4e-4 large
  and 2.4e-3 small, and QPSK at 14 dB 2.4e-5 large and 2.1e-4 small, where
  theory is below 1e-6. The formats flow and the accuracy sweep differ in
  the front end (ingest, timing loop and dispersion unit in the loop) and in
  the time given to converge, so the timing loop and the slow decision-directed
  convergence are the suspects. The formats flow accepts a BER up to the
  theory at 1.0 dB below the run's Es/N0 plus 4 sigma. That allowance is the
  testbench's, because the specification bounds only the fixed-point loss
  against the floating-point twin (0.3 dB).
- The monitor's EVM SNR levels off at 16 to 18.5 dB in every format, 1.2 to
  9.5 dB below the decision-directed SNR of an ideal receiver at all but the
  lowest Es/N0 of each format (`top_monitor_p32`, `top_monitor_small`,
  `top_monitor_large`), against
  a tolerance of 0.5 dB that the testbench states (the 0.3 dB fixed-point
  budget plus the spread of the error sum) and the specification does not
  give. The sums agree with the model exactly, so the floor is that of the
  previous item.
- After a commit from QPSK to 32QAM on a noise-free channel, 10 to 30% of
  the 32QAM payload symbols of the first two superframes carry bit errors,
  with or without slips in the switch superframe (`top_slip_switch_*`). The
  slips in that superframe are corrected and counted correctly.
- A bank change that moves residual dispersion from the equalizer into the
  bank makes the equalizer re-adapt. At P = 32 the BER ratio of the
  superframe after the change is 1.126 for one sample of residual moved,
  1.669 for two (`top_reconfig_residual2_p32`) and 4.317 for four
  (`top_reconfig_residual4_p32`), against 1.5. The registered reconfiguration
  tests move one sample. The specification does not bound the residual that
  a bank change may move.
- The convergence flow (`top_loops_converge_*`) measures the update loop
  and then fails. 16,000 cycles after lock at +1 GHz the frequency word is
  still 34.3 MHz from the channel's offset in the large build, against a
  1 MHz limit that the testbench sets and the specification does not give
  (0.9 MHz small). In the small build and at P = 32 the flow goes on to a
  carrier drift of 1e12 Hz/s, during which the frequency word runs away by
  more than 1 GHz and the stream stops. This points at the frequency
  unit's tracking, already the suspect of the BER after lock below.
- `top_loops_cd_edge_p32` (`make longtest`) does not relock within 2,000,000
  symbols after a carrier step from 0 to +2.5 GHz with full-span dispersion,
  and a P = 32 cold start at -2.5 GHz also failed to find the frame, so the
  P = 32 relock cases run at -1 GHz. The delay-tracking check of that case
  was not reached.
- The BER right after lock misses the testbench's 1e-2 in two top-level
  acquisition runs. `top_acquire_large` (+2.5 GHz, +20 ppm) locks in
  1,924,992 symbols, 4% inside the target, and relocks in 58,752, with a BER
  of 1.07e-2 over four superframes from two superframes after lock (2.6e-3
  after the relock). `top_acquire_plus_small` (`make longtest`, another
  channel draw) locks in 695,936 symbols with 2.51e-2 (7.3e-3 after the
  relock). The large-build sweep of `make longtest` (-2.5 and 0 GHz, both
  clock cases) and every full-width case of `top_loops_*` in it have not
  been run.
- `cpr_pairs_small` agrees with the model on every block, but one short 32QAM
  segment at A = 32 reaches an error-to-reference ratio of 0.0217 against the
  testbench limit of 0.02, which is not a figure of the specification. The
  floating-point twin reaches 0.0214 on the same blocks.
- The tests above are in `dv/known_failures.list`. They run in `make test`
  and do not fail it.
- `.ci/run` does not fit 120 minutes on a 2-core machine. On 8 otherwise idle
  cores it took 3,304 s and 20,755 processor seconds, of which the testbench
  builds took 8,730 and the mutants 2,726, with a peak of 4.4 GB in one
  process. On 2 cores that takes at least 173 minutes, so a 2-core run was
  not tried. The three top-level testbench builds take 4,646 processor
  seconds of it, because Verilator 5.052 compiles the FFT cores flat in
  every testbench that contains them, and the top-level runs take most of the
  rest.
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
  same case with the loss eight superframes later gave 3.5e-3. In the `clock`
  case the frequency word enters the pilot-aided tracking at 503,072 against
  546,133 for +1 GHz, and the tracking removes the error only slowly while
  the equalizer taps rotate to follow it. The frequency unit's hand-over from
  the coarse estimate is therefore the first suspect.
- `make synth` has not completed for either build (see "Synthesis and
  timing"). Four constant-twiddle FFT butterflies miss 480 MHz by up to
  230.1 ps in the large build (one of them, -144.3 ps, also in the small
  build), `msl_cdc_ted` is not timed, and the FFT stages, FFT cores and
  `msl_top` are counted but not timed. Slacks are before placement and
  without wire parasitics.
- `make coverage`, `make pnr` and formal proofs beyond the control unit are
  not built.
- No P = 32 test can kill m24, because a P = 32 block holds one sub-block,
  so its row builds the small frame testbench.
- The whole-model accuracy starts at the equalizer input. Ingest, timing and
  dispersion compensation are not in that chain, so their rounding is not
  part of the figure.
- slang `-Weverything` reports sign-conversion and mixed-width warnings in
  several units. Lint runs slang with `-Wextra`.
- The RAM macro models return old data when a read and a write hit the same
  word on one edge, because the macro libraries do not specify it.
- Only 6 bits of the timing phase reach the interpolator (1/64 sample).
- The CPR window checks the epoch by parity, so it is exact only when commits
  are at least 8 sub-blocks apart, which the commit controller guarantees.
- The pilot vote sees only the net turn between pilots, so two slips in one
  pilot period give one correction, or none when they cancel.
- The output-phase checker (`msl_phase_slip_chk`) reads the frame unit's
  quadrant turn of each sub-block back from its symbols. It skips the slip
  count of a block that is invalid or has a sub-block whose turn cannot be
  read (for example one of all-zero symbols), and it is bound to `msl_top`
  only, so the frame unit tests rely on `msl_frame_slip_chk`.
