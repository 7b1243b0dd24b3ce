Implementation
==============

Synthesis and timing
--------------------

``make synth`` synthesizes both shipped builds with Yosys (slang front end) onto
the ASAP7 RVT cells and times them at 480 MHz (2.083 ns) with the slow-corner
libraries. It runs outside CI, takes ``SYNTH_JOBS`` tool runs at a time (2 by
default), and writes ``build/synth/summary.md`` with a table per build and
``build/synth/modules.json`` with every figure per module. It fails when a
module has no result or a negative setup slack.

How the figures add up
~~~~~~~~~~~~~~~~~~~~~~

The whole design is far too large for one flat run, so the flow works on the
hierarchy. ``syn/synth.py`` starts from ``msl_top`` and has ``syn/synth.tcl``
synthesize every unique module (every module, parameter set and tied twiddle)
once. The units and every repeated module (lanes, FFT cores, butterflies,
Farrow taps, Gram-Schmidt samples, CORDICs, rotators) are black boxes in their
parent, so the cell count of a module is its own logic only. Small helpers
(adder trees, sine tables, RAM wrappers, counters, gated registers) are
flattened into their parent, and so are the FFT stages, which only wire their
butterflies. The synthesis script names every black-box instance after its
type, its parameters and its tied twiddle (a checksum of them, as in
``msl_seq_8f125c2e``) and lists the instances, so the driver learns the lanes
of a module from the run of that module and synthesizes each new name once. A
build total is the sum over its unique modules of the cell count times the
number of instances in the build.

Timing goes the other way, from the lanes up. ``syn/sta.tcl`` times a module
in OpenROAD with ``syn/msl.sdc`` and then writes its extracted timing model
(OpenSTA's ``write_timing_model``) as a Liberty cell, with a pin abstract for
OpenROAD. A parent is timed after all its lanes and reads their models as
cells. A path that leaves a register in one module and ends in another is
therefore timed in the parent with the logic on both sides, and so is a path
that runs straight through a lane from an input to an output. The APB path
from ``msl_regs`` through ``msl_seq`` back into ``msl_regs`` is such a path.
A model holds the setup and hold time of each input, the clock-to-output
delay of each output and the delay of each path through the lane, as tables
over the output load. It does not depend on the input and output delays that
the lane was timed with.

Every module is timed with registers assumed at its ports (80 ps
clock-to-output on the inputs, 60 ps setup on the outputs). Before timing,
every module is buffered as placement would buffer it, without wires
(``buffer_ports -inputs`` and ``repair_design -pre_placement``), because Yosys
leaves the high-fanout nets unbuffered and an unbuffered net of a few hundred
loads can take more than a clock period. The cell counts are the Yosys counts
before this buffering. Only data pins are timed, because the resets are not
buffered before placement.

Each tool process is limited to 5 GB and to 1,500 processor seconds for
synthesis or 900 for timing (``--synth-limit`` and ``--sta-limit`` of
``syn/synth.py``). The limits count processor time rather than wall time,
because a loaded machine can stretch the wall time of a run many times over.
A module whose run does not finish has no result, and neither has any module
above it.

To synthesize and time one unit and its lanes alone, name it in
``SYNTH_TOP`` and the builds in ``SYNTH_BUILDS``, for example ``make synth
SYNTH_TOP=msl_ctrl SYNTH_BUILDS=small``. The P = 32 configuration can be
named as ``p32``. Parameters of the named module are given to
``syn/synth.py`` with ``-G``, for example ``python3 syn/synth.py --top
msl_fft_core -G LOG2N=4 p32``. With ``--reuse`` (``make synth
SYNTH_FLAGS=--reuse``), a run keeps the netlists of an earlier run that are
newer than every RTL file and ``syn/synth.tcl``, and the timing of every
module whose netlist, lane models and timing scripts are older than it.

FFT twiddles
~~~~~~~~~~~~

``msl_fft_bfly`` takes its twiddle through ports, so the netlist of the module
alone carries four general 16x16 multipliers. The synthesis script reads the
twiddle that each FFT stage ties to each butterfly, and the driver synthesizes
the butterfly once per distinct twiddle and shift, 32 to a run. The run copies
the butterfly once per twiddle, removes the twiddle ports of each copy and ties
them to the constant, so the constant propagates into the products. Each copy
is mapped as a module of its own. These constant products are mapped as
shifted adds without Booth recoding, because Booth recoding of a constant
operand gave deeper trees. On one batch of 32 twiddles the worst slack went
from -47.8 ps with Booth recoding to 338.9 ps without it. The trivial twiddles
W^0 and -j (W^(N/4)) come out with no multiplier. Each twiddle product is
formed as two 16x8 halves (the signed high byte and the unsigned low byte of
the twiddle), both registered in the first cycle and added in the second,
because a whole 16x16 constant product missed the clock by up to 230.1 ps.
The build totals use the constant-twiddle butterflies. No other multiplier
coefficient reaches a module port as a constant.

RAM wrappers
~~~~~~~~~~~~

Every RAM is placed behind one of two wrappers in ``rtl/common``,
``msl_ram_1p`` with one port and ``msl_ram_1r1w`` with one read and one
write port. Both read with one cycle of latency. ``rd_data`` of
``msl_ram_1p`` shows the word of the last read (``en`` high, ``we`` low)
from the next cycle and holds it through write and idle cycles. A wrapper
is built of flops unless ``MSL_ASAP7_MACROS`` is defined and it holds more
than 4,096 bits, in which case it is tiled from ASAP7 fakeram or
register-file macros. The tiled ``msl_ram_1p`` keeps the read word only if
the macro holds ``rd_out`` through a write, as the behavioural models in
``dv/units/ram`` do.

What the figures leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~

- Wires. No module is placed, so there is no wire load, no wire delay and no
  routing between modules or inside them. The buffering above follows the
  library's fanout, slew and capacitance limits only.
- The clock tree. The clock is ideal, with no skew or insertion delay.
- The reset tree and the asynchronous reset pins, which are not timed.
- Hold checks, which are reported per module but not summarized.
- Optimization across module boundaries. Logic in a lane that drives an
  output its parent leaves open is kept, and constants reach a lane only
  through the twiddle ports, so the totals are slightly high.
- Buffering across a lane boundary. Each lane is buffered in its own run,
  against the driver and load of ``syn/msl.sdc`` at its ports rather than
  those it sees in its parent.
- The inside of the macros. The RAM and register-file macros are timed with
  their liberty models and not synthesized, and they are counted apart from
  the standard cells.

Runs of the present flow
~~~~~~~~~~~~~~~~~~~~~~~~

The present flow was first run on single units, each from an empty build
folder on a machine with 8 cores shared with other jobs, at loads between
about 5 and 20. Every module of these runs was synthesized and timed, and
none has a negative slack. The whole-build run is under "Results" below.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Command
     - Modules
     - Cells, all instances
     - Worst setup slack (ps)
     - Wall time (s)
     - Processor time (s)
   * - ``msl_ctrl``, small
     - ``make synth SYNTH_TOP=msl_ctrl SYNTH_BUILDS=small SYNTH_JOBS=3``
     - 5
     - 17,314
     - 87.2 (``msl_ctrl``)
     - 53
     - 52
   * - ``msl_frame``, P = 32
     - ``make synth SYNTH_TOP=msl_frame SYNTH_BUILDS=p32 SYNTH_JOBS=3``
     - 3
     - 197,826
     - 1,083.3 (``msl_frame``)
     - 23
     - 22
   * - ``msl_fft_core`` of 16 points, P = 32
     - ``python3 syn/synth.py --top msl_fft_core -G LOG2N=4 --jobs 3 p32``
     - 9
     - 42,797
     - 520.3 (a butterfly)
     - 49
     - 45
   * - ``msl_cdc``, P = 32
     - ``make synth SYNTH_TOP=msl_cdc SYNTH_BUILDS=p32 SYNTH_JOBS=2``
     - 135
     - 4,886,029
     - 162.1 (``msl_cdc``)
     - 648
     - 949
   * - ``msl_freq``, large, small and P = 32
     - ``make synth SYNTH_TOP=msl_freq SYNTH_BUILDS="large small p32" SYNTH_JOBS=2``
     - 15
     - 1,792,656, 1,225,173 and 949,700
     - 128.2, 203.1 and 29.6 (``msl_freq``)
     - 164
     - 311
   * - ``msl_equalizer``, large, small and P = 32
     - ``make synth SYNTH_TOP=msl_equalizer SYNTH_BUILDS="large small p32" SYNTH_JOBS=2``
     - 15
     - 27,535,585, 11,156,288 and 8,903,063
     - 150.9, 96.8 and 150.9 (``msl_eq_tap_bank``), unit 260.0, 156.9 and 228.4
     - 900
     - 1,596
   * - ``msl_ingest``, small and large
     - ``make synth SYNTH_TOP=msl_ingest SYNTH_BUILDS=small SYNTH_JOBS=2``, then ``large`` at one job
     - 5 each
     - 1,784,464 and 3,459,524
     - 508.3 (``msl_ingest``) and 531.5 (``msl_ing_lane``)
     - 56 and 204
     - 98 and 203
   * - ``msl_timing``, small and large
     - as above, ``SYNTH_TOP=msl_timing``
     - 4 each
     - 1,481,349 and 2,962,201
     - 367.9 and 320.9 (``msl_tim_nco``)
     - 61 and 175
     - 67 and 177
   * - ``msl_demap``, small and large
     - as above, ``SYNTH_TOP=msl_demap``
     - 2 each
     - 4,392,518 and 18,799,567
     - 324.2 and 347.5 (``msl_demap``)
     - 63 and 154
     - 67 and 158
   * - ``msl_cpr``, small and large
     - ``make synth SYNTH_TOP=msl_cpr SYNTH_BUILDS=small SYNTH_JOBS=2 SYNTH_FLAGS="--gigabytes 9"``, then ``large`` on a copy with 14 GB
     - 12 each
     - 2,571,058 and 5,040,260
     - 219.5 and 174.8 (``msl_cpr``)
     - 1,781 and 1,531
     - 1,127 and 1,738

The ``msl_cdc`` run gives the same figures for every module as an earlier
run of the same tree, which took 946 s of wall time. Its unit and FFT cores were
synthesized before the last change of ``syn/synth.tcl``, which only gathers
the parameters that are cleared on lane instances into one command per name.
The ``msl_ctrl`` run was repeated after that change with the same figures.

The worst path of the small ``msl_ctrl`` is the APB path. It leaves a flop
of ``msl_regs_apb`` on ``bus_req_wdata``, runs through ``msl_regs`` to
``reg_cmd_arm_sf`` (26.8 ps) and through ``msl_seq`` to ``seq_refuse_arm``
(1,240.6 ps), and ends at a flop of ``msl_regs`` that needs 618.7 ps from
that input, with 87.2 ps of slack. The same path continued through
``msl_regs`` to ``reg_err`` and back into ``msl_regs_apb`` has 329.3 ps. The
earlier flow gave ``msl_ctrl`` 358.8 ps, because it timed neither path. A flat
synthesis of the same unit (``syn/synth.tcl`` with no black boxes, timed with
``syn/sta.tcl``) has 195.8 ps at its worst path, which lies inside
``msl_seq``, so the extracted models put the APB path at least 108.6 ps
lower than the flat netlist does.

Note that one early run of the small ``msl_ctrl``, with an earlier revision of
the synthesis script, mapped ``msl_regs`` to 11,222 cells instead of 10,899 and
put the APB path at 137.8 ps. That revision gives 10,899 cells when it is run
again, and every repeated run of the present script gave the figures of the
table, so the cause was not found.

Results
~~~~~~~

These figures are of one ``make synth`` of both builds with the present flow,
on a tree whose RTL differs from the present one only in the demapper lane,
where the masked set minimums were later moved into ``msl_demap_set_min``
with no change of logic (see "Demapper lane" below). Every unique module of
both builds was synthesized and timed, no module has a negative setup slack,
and the command ended with a pass.

The run started as a plain ``make synth`` with 2 tool runs at a time, on a
machine that was also running 6 to 8 layouts. After 3 hours and 4 minutes it
had written the netlist of every module and timed 29 of them, and it was
stopped, because the 512 butterfly timings of the queue would not have ended
within the session. It was then started again as ``make synth SYNTH_JOBS=6
SYNTH_FLAGS=--reuse``, which kept every netlist and timing of the first part,
all newer than the RTL, and ended in 2,232 s of wall time with 6,486 processor
seconds, the largest tool run taking 1.03 GB. The flow was not changed between
the two parts.

Cells and area are per instance and exclude the lanes. The worst setup slack
of a parent includes the paths into and out of its lanes. The worst slack of
the whole design is 81.9 ps, in ``msl_freq_quartic`` of both builds.

Large build
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter sets
     - Instances
     - Cells each
     - Area each (um2)
     - Cells, all instances
     - Worst setup slack (ps)
   * - ``msl_cdc``
     - 1
     - 1
     - 34365
     - 8883.2
     - 34365
     - 283.8
   * - ``msl_cdc_cmul``
     - 1
     - 1024
     - 4478
     - 595.3
     - 4585472
     - 293.7
   * - ``msl_cdc_coef``
     - 1
     - 512
     - 347
     - 56.5
     - 177664
     - 1730.4
   * - ``msl_cdc_round``
     - 1
     - 512
     - 82
     - 14.7
     - 41984
     - 1654.6
   * - ``msl_cdc_ted``
     - 1
     - 1
     - 15126
     - 2948.8
     - 15126
     - 311.7
   * - ``msl_cdc_ted_term``
     - 1
     - 98
     - 2156
     - 289.9
     - 211288
     - 373.6
   * - ``msl_cordic``
     - 3
     - 25
     - 3107 to 4747
     - 491.6 to 740.3
     - 81611
     - 945.4
   * - ``msl_cpr``
     - 1
     - 1
     - 53253
     - 6901.1
     - 53253
     - 413.0
   * - ``msl_cpr_cov``
     - 1
     - 256
     - 5185
     - 682.2
     - 1327360
     - 249.7
   * - ``msl_cpr_ctrl``
     - 1
     - 1
     - 70
     - 12.1
     - 70
     - 1693.0
   * - ``msl_cpr_decide``
     - 2
     - 576
     - 264 to 313
     - 28.7 to 37.5
     - 155200
     - 889.8
   * - ``msl_cpr_est``
     - 1
     - 2
     - 26563
     - 5121.3
     - 53126
     - 427.1
   * - ``msl_cpr_product``
     - 1
     - 512
     - 605
     - 75.8
     - 309760
     - 1035.1
   * - ``msl_cpr_refine``
     - 1
     - 4
     - 35626
     - 7527.0
     - 142504
     - 481.6
   * - ``msl_cpr_slicer``
     - 1
     - 64
     - 2059
     - 291.8
     - 131776
     - 518.6
   * - ``msl_cpr_unwrap``
     - 1
     - 2
     - 4749
     - 510.4
     - 9498
     - 851.8
   * - ``msl_cpr_window``
     - 2
     - 6
     - 8789 to 9997
     - 1384.7 to 1690.2
     - 55150
     - 448.4
   * - ``msl_ctrl``
     - 1
     - 1
     - 0
     - 0.0
     - 0
     - 304.5
   * - ``msl_demap``
     - 1
     - 1
     - 42447
     - 7611.4
     - 42447
     - 347.5
   * - ``msl_demap_llr``
     - 1
     - 256
     - 73270
     - 8091.4
     - 18757120
     - 383.6
   * - ``msl_eq_adder_tree``
     - 2
     - 1264
     - 1563 to 3733
     - 299.5 to 705.8
     - 4197712
     - 777.7
   * - ``msl_eq_cmul``
     - 2
     - 8640
     - 2044 to 2788
     - 268.7 to 358.9
     - 23374080
     - 459.4
   * - ``msl_eq_grad``
     - 1
     - 60
     - 1004
     - 132.7
     - 60240
     - 678.8
   * - ``msl_eq_lane``
     - 1
     - 128
     - 840
     - 123.0
     - 107520
     - 428.8
   * - ``msl_eq_radius_error``
     - 1
     - 32
     - 2635
     - 378.3
     - 84320
     - 596.8
   * - ``msl_eq_tap_bank``
     - 1
     - 1
     - 9522
     - 1418.6
     - 9522
     - 343.4
   * - ``msl_eq_tap_pair``
     - 3
     - 30
     - 5621 to 5697
     - 741.4 to 745.9
     - 168755
     - 215.5
   * - ``msl_equalizer``
     - 1
     - 1
     - 16655
     - 2526.3
     - 16655
     - 260.0
   * - ``msl_farrow_tap``
     - 2
     - 2048
     - 2184 to 2528
     - 293.6 to 338.4
     - 4825088
     - 545.9
   * - ``msl_fft_bfly``
     - 512
     - 9216
     - 508 to 3763
     - 105.8 to 541.4
     - 20194192
     - 258.2
   * - ``msl_fft_core``
     - 2
     - 4
     - 2
     - 0.1
     - 8
     - 244.2
   * - ``msl_frame``
     - 1
     - 1
     - 31708
     - 9116.1
     - 31708
     - 704.8
   * - ``msl_frame_match``
     - 1
     - 512
     - 1414
     - 200.8
     - 723968
     - 1218.3
   * - ``msl_frame_rotate``
     - 1
     - 256
     - 156
     - 21.8
     - 39936
     - 1576.2
   * - ``msl_freq``
     - 1
     - 1
     - 70999
     - 10880.3
     - 70999
     - 128.2
   * - ``msl_freq_lane``
     - 1
     - 128
     - 1513
     - 200.8
     - 193664
     - 548.6
   * - ``msl_freq_pair``
     - 1
     - 66
     - 4335
     - 573.3
     - 286110
     - 215.1
   * - ``msl_freq_quartic``
     - 2
     - 72
     - 4490 to 5469
     - 593.2 to 710.2
     - 385936
     - 81.9
   * - ``msl_ing_gs``
     - 1
     - 2
     - 48608
     - 6589.2
     - 97216
     - 574.5
   * - ``msl_ing_gs_sample``
     - 1
     - 512
     - 1626
     - 222.7
     - 832512
     - 582.1
   * - ``msl_ing_lane``
     - 1
     - 4
     - 73258
     - 11169.6
     - 293032
     - 531.5
   * - ``msl_ingest``
     - 1
     - 1
     - 348
     - 59.7
     - 348
     - 542.7
   * - ``msl_monitor``
     - 1
     - 1
     - 6755
     - 1096.7
     - 6755
     - 350.8
   * - ``msl_regs``
     - 1
     - 1
     - 11096
     - 1559.3
     - 11096
     - 1200.7
   * - ``msl_regs_apb``
     - 1
     - 1
     - 382
     - 54.8
     - 382
     - 1642.7
   * - ``msl_rotate``
     - 2
     - 1088
     - 3325 to 3526
     - 428.9 to 457.2
     - 3630464
     - 547.6
   * - ``msl_seq``
     - 1
     - 1
     - 1562
     - 212.1
     - 1562
     - 381.8
   * - ``msl_tim_lane``
     - 1
     - 4
     - 92757
     - 13744.9
     - 371028
     - 438.0
   * - ``msl_tim_nco``
     - 1
     - 1
     - 1772
     - 257.2
     - 1772
     - 320.9
   * - ``msl_timing``
     - 1
     - 1
     - 729
     - 138.4
     - 729
     - 397.5
   * - ``msl_top``
     - 1
     - 1
     - 182
     - 39.0
     - 182
     - 355.9

Instance-weighted total: 86202265 standard cells, 11.604 mm2, macros: 358 fakeregfile_32x46, 29 fakeregfile_64x64.

Small build
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter sets
     - Instances
     - Cells each
     - Area each (um2)
     - Cells, all instances
     - Worst setup slack (ps)
   * - ``msl_cdc``
     - 1
     - 1
     - 17915
     - 4595.5
     - 17915
     - 283.8
   * - ``msl_cdc_cmul``
     - 1
     - 512
     - 4478
     - 595.3
     - 2292736
     - 293.7
   * - ``msl_cdc_coef``
     - 1
     - 256
     - 347
     - 56.5
     - 88832
     - 1730.4
   * - ``msl_cdc_round``
     - 1
     - 256
     - 82
     - 14.7
     - 20992
     - 1654.6
   * - ``msl_cdc_ted``
     - 1
     - 1
     - 11439
     - 2238.1
     - 11439
     - 310.8
   * - ``msl_cdc_ted_term``
     - 1
     - 74
     - 2156
     - 289.9
     - 159544
     - 373.6
   * - ``msl_cordic``
     - 3
     - 13
     - 3107 to 4747
     - 491.6 to 740.3
     - 43179
     - 945.4
   * - ``msl_cpr``
     - 1
     - 1
     - 53081
     - 6858.1
     - 53081
     - 507.9
   * - ``msl_cpr_cov``
     - 1
     - 128
     - 4048
     - 546.3
     - 518144
     - 308.7
   * - ``msl_cpr_ctrl``
     - 1
     - 1
     - 74
     - 12.9
     - 74
     - 1693.0
   * - ``msl_cpr_decide``
     - 2
     - 320
     - 264 to 313
     - 28.7 to 37.5
     - 87616
     - 889.8
   * - ``msl_cpr_est``
     - 1
     - 2
     - 13765
     - 2611.8
     - 27530
     - 596.8
   * - ``msl_cpr_product``
     - 1
     - 256
     - 557
     - 69.4
     - 142592
     - 1047.9
   * - ``msl_cpr_refine``
     - 1
     - 4
     - 17394
     - 3618.2
     - 69576
     - 481.6
   * - ``msl_cpr_slicer``
     - 1
     - 64
     - 2059
     - 291.8
     - 131776
     - 518.6
   * - ``msl_cpr_unwrap``
     - 1
     - 2
     - 2410
     - 264.4
     - 4820
     - 1127.6
   * - ``msl_cpr_window``
     - 2
     - 6
     - 4534 to 5472
     - 774.9 to 951.7
     - 29080
     - 585.6
   * - ``msl_ctrl``
     - 1
     - 1
     - 0
     - 0.0
     - 0
     - 346.2
   * - ``msl_demap``
     - 1
     - 1
     - 18502
     - 3404.0
     - 18502
     - 324.2
   * - ``msl_demap_llr``
     - 1
     - 128
     - 34172
     - 3907.9
     - 4374016
     - 400.2
   * - ``msl_eq_adder_tree``
     - 2
     - 688
     - 1563 to 2715
     - 299.5 to 522.6
     - 1665168
     - 795.1
   * - ``msl_eq_cmul``
     - 2
     - 3520
     - 2044 to 2788
     - 268.7 to 358.9
     - 9289984
     - 459.4
   * - ``msl_eq_grad``
     - 1
     - 44
     - 1004
     - 132.7
     - 44176
     - 678.8
   * - ``msl_eq_lane``
     - 1
     - 64
     - 840
     - 123.0
     - 53760
     - 428.8
   * - ``msl_eq_radius_error``
     - 1
     - 32
     - 2635
     - 378.3
     - 84320
     - 596.8
   * - ``msl_eq_tap_bank``
     - 1
     - 1
     - 6961
     - 1037.3
     - 6961
     - 343.4
   * - ``msl_eq_tap_pair``
     - 3
     - 22
     - 5621 to 5697
     - 741.4 to 745.9
     - 123787
     - 215.5
   * - ``msl_equalizer``
     - 1
     - 1
     - 16464
     - 2468.4
     - 16464
     - 156.9
   * - ``msl_farrow_tap``
     - 2
     - 1024
     - 2184 to 2528
     - 293.6 to 338.4
     - 2412544
     - 545.9
   * - ``msl_fft_bfly``
     - 256
     - 4096
     - 508 to 3748
     - 105.8 to 533.2
     - 8577188
     - 258.2
   * - ``msl_fft_core``
     - 2
     - 4
     - 2
     - 0.1
     - 8
     - 244.2
   * - ``msl_frame``
     - 1
     - 1
     - 16387
     - 4662.6
     - 16387
     - 803.5
   * - ``msl_frame_match``
     - 1
     - 256
     - 1414
     - 200.8
     - 361984
     - 1218.3
   * - ``msl_frame_rotate``
     - 1
     - 128
     - 156
     - 21.8
     - 19968
     - 1576.2
   * - ``msl_freq``
     - 1
     - 1
     - 61248
     - 9615.1
     - 61248
     - 203.1
   * - ``msl_freq_lane``
     - 1
     - 64
     - 1513
     - 200.8
     - 96832
     - 548.6
   * - ``msl_freq_pair``
     - 1
     - 62
     - 4335
     - 573.3
     - 268770
     - 215.1
   * - ``msl_freq_quartic``
     - 2
     - 68
     - 4490 to 5469
     - 593.2 to 710.2
     - 367976
     - 81.9
   * - ``msl_ing_gs``
     - 1
     - 2
     - 49240
     - 6632.8
     - 98480
     - 565.6
   * - ``msl_ing_gs_sample``
     - 1
     - 256
     - 1626
     - 222.7
     - 416256
     - 582.1
   * - ``msl_ing_lane``
     - 1
     - 4
     - 37793
     - 5766.9
     - 151172
     - 534.2
   * - ``msl_ingest``
     - 1
     - 1
     - 348
     - 59.7
     - 348
     - 508.3
   * - ``msl_monitor``
     - 1
     - 1
     - 6789
     - 1097.0
     - 6789
     - 356.9
   * - ``msl_regs``
     - 1
     - 1
     - 11170
     - 1561.9
     - 11170
     - 1108.2
   * - ``msl_regs_apb``
     - 1
     - 1
     - 382
     - 54.8
     - 382
     - 1642.7
   * - ``msl_rotate``
     - 2
     - 576
     - 3325 to 3526
     - 428.9 to 457.2
     - 1928064
     - 547.6
   * - ``msl_seq``
     - 1
     - 1
     - 1568
     - 211.7
     - 1568
     - 388.1
   * - ``msl_tim_lane``
     - 1
     - 4
     - 46150
     - 7085.1
     - 184600
     - 413.8
   * - ``msl_tim_nco``
     - 1
     - 1
     - 1715
     - 250.5
     - 1715
     - 367.9
   * - ``msl_timing``
     - 1
     - 1
     - 698
     - 136.1
     - 698
     - 373.3
   * - ``msl_top``
     - 1
     - 1
     - 170
     - 36.4
     - 170
     - 356.9

Instance-weighted total: 34360381 standard cells, 4.745 mm2, macros: 191 fakeregfile_32x46, 26 fakeregfile_64x64.

Demapper lane
^^^^^^^^^^^^

After the run above, the masked set minimums of the demapper lane were moved
into ``msl_demap_set_min``, which ``make synth`` boxes. The demapper unit and
its lanes were synthesized and timed again on the present tree with ``make
synth SYNTH_TOP=msl_demap SYNTH_BUILDS="large small"``:

.. list-table::
   :header-rows: 1

   * - Build
     - Module
     - Instances
     - Cells each
     - Worst setup slack (ps)
   * - large
     - ``msl_demap``
     - 1
     - 42,447
     - 237.2
   * - large
     - ``msl_demap_llr``
     - 256
     - 10,938
     - 278.1
   * - large
     - ``msl_demap_set_min``
     - 3,072
     - 6,226
     - 358.6
   * - small
     - ``msl_demap``
     - 1
     - 18,502
     - 288.5
   * - small
     - ``msl_demap_llr``
     - 128
     - 8,415
     - 369.3
   * - small
     - ``msl_demap_set_min``
     - 1,280
     - 3,061
     - 432.8

The run took 195 s. The demapper of the large build now counts 21,968,847
cells against 18,799,567 with the minimums inside the lane, because each set
minimum is mapped on its own, and the whole large build would come to about
89.4 million. Every module has a result and none a negative slack.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate`` runs the synthesized netlists in simulation, outside CI. It
synthesizes each unit of ``GATE_UNITS`` flat at P = 32 with ``syn/synth.tcl``,
which keeps the port buses whole, so that a netlist can replace its unit in
``msl_top``. With ``--lanes`` in ``GATE_FLAGS``, each unit is synthesized by
``syn/synth.py`` instead, as in ``make synth``. Every lane type is then a
module of its own, synthesized once for each parameter set, and the unit
netlist instantiates it. The ASAP7 cell models are read in place from the
platform's ``verilog/stdcell`` folder. Netlists and logs are written to
``build/gate/``, and the lane-by-lane netlists to ``build/gate/lanes/``. To
keep the netlists and FFT libraries of an earlier run, add ``--reuse``.

Each flat synthesis run is stopped after ``--synth-seconds`` processor seconds
(1,800 by default) or twice that in wall time, and every synthesis and Icarus
process is limited to ``--gigabytes`` of address space (10 by default). The
Verilator and compiler processes of the ``tb_top`` build are stopped when
their resident memory together passes ``--gigabytes``, because Verilator
reserves far more address space than it uses. All of these are passed in
``GATE_FLAGS``. A run that stops is reported as a failure with its times. The
``tb_top`` build compiles with ``GATE_JOBS`` jobs (2 by default), because one
compile job of a netlist can take several GB.

Each netlist is first taken through reset in Icarus by
``dv/gate/tb_gate_reset.v``, where the PDK flop models start at X. The
testbench holds every reset input low and every isolation input high for six
cycles with the other inputs idle, then releases them in the order that
``msl_reset_sync`` gives. Every control output is checked for X or Z from the
second cycle of reset until 64 cycles after release. Every output counts as
control except the sample and symbol buses (``*_x``, ``*_y``, ``frq_ph``,
``cdc_ted`` and TDATA), which the specification leaves undefined until data
arrives. A copy of the control netlist with every reset input tied high
failed the check with 1,676 unknown output samples.

Icarus elaborates every instance of a lane, so a lane-by-lane netlist needs as
much memory as a flat one, about 11 KB per cell in the compile (2.1 GB for
the 197,826 cells of the frame unit). A unit whose netlist with all of its
lane instances is larger than ``--split-cells`` (500,000 by default) is
therefore taken through reset in parts. The unit netlist runs first with the
RTL of each lane in place of the lane netlist. The RTL is found in the
``rtl/*`` folders as an Icarus library, and its registers start at X as well.
Each lane netlist then runs alone, with the lanes below it, and is split the
same way if it is still too large. A lane carries mostly datapath values that
no reset clears, so every output of a lane is checked from 32 cycles after
release, once the idle input has flushed its pipeline. Note that a lane that
runs alone sees idle inputs and not the values that its unit drives during
reset.

``top_e2e_p32`` is then built in Verilator with the ``GATE_TOP`` netlists in
place of their RTL. Verilator 5.052 reads the PDK's sequential UDPs but
evaluates them in the active region, so a flop fed by a cell flop took the
new value at the same clock edge. The build therefore takes the PDK's
combinational models and its ``dff.v``, plus ``dv/gate/asap7_flops.v`` for
DFFASRHQNx1 and DFFHQx4. Each lane netlist is compiled once, as a
hierarchical block. Checkers bound inside a replaced unit are left out,
except ``msl_commit_travel_chk``, which sees only the ports of ``msl_ctrl``.
A checker that reads a signal inside a replaced unit instance is left out as
well (``msl_commit_chain_chk`` reads the settings inside every datapath
unit).

Gate-level results
^^^^^^^^^^^^^^^^^^

Every unit was synthesized lane by lane at P = 32 and taken through reset
from X with ``--lanes``, and every run left reset with every control output
known. The six units whose RTL has changed since the first of these runs
(control, ingest, timing, equalizer, frequency and frame) were run again on
commit 8cb052b, at one job, with:

```
make gate GATE_UNITS="ctrl ingest timing equalizer freq frame" GATE_TOP="ctrl frame freq ingest" GATE_JOBS=1 GATE_FLAGS="--lanes --gigabytes 8"
```

Their rows are of that run, with two exceptions. The equalizer rows are of
``make gate GATE_UNITS=equalizer GATE_TOP= GATE_JOBS=2 GATE_FLAGS="--lanes"``
on the commit "Copy the equalizer centre taps before the pin determinant
products". The frequency rows and the ``top_e2e_p32`` column are of a run
of the control, frame, frequency and ingest units on commit cbf10df with
``GATE_FLAGS="--lanes --gigabytes 12"``. That run gave the control, frame and ingest netlists the cell counts
of the first and took each through reset from X again. The demapper,
carrier recovery and dispersion rows are of the RTL of commit 3ef6029, the
demapper and carrier recovery at two jobs and the dispersion unit at one.
The RTL of these three units is the same at 8cb052b, apart from include-file
constants that they do not read.
Synthesis times are wall time of ``syn/synth.py``, which also times every
module, on an 8-core machine shared with other jobs. The memory is that of
the largest Yosys or OpenSTA run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, all instances
     - Synthesis by lane
     - Reset from X in Icarus
     - ``top_e2e_p32``, Verilator
   * - ``msl_ctrl``
     - 20,049
     - 5 modules, 76 s, 0.3 GB
     - whole, pass, 27 control outputs, compile 2 s and 0.3 GB
     - pass, with the frame, frequency and ingest netlists (``--gigabytes 12``)
   * - ``msl_frame``
     - 199,774
     - 3 modules, 23 s, 0.3 GB
     - whole, pass, 13 control outputs, compile 16 s and 2.1 GB
     - pass, as above
   * - ``msl_freq``
     - 949,700
     - 7 modules, 102 s, 0.5 GB
     - in parts, pass, 2 control outputs
     - pass, as above
   * - ``msl_demap``
     - 4,708,956
     - 2 modules, 99 s, 0.6 GB
     - in parts, pass, 4 control outputs
     - not run, Verilator memory
   * - ``msl_timing``
     - 742,457
     - 4 modules, 36 s, 0.3 GB
     - in parts, pass, 4 control outputs
     - not run, Verilator token limit at 3ef6029
   * - ``msl_cpr``
     - 1,579,122
     - 12 modules, 407 s, 2.9 GB
     - in parts, pass, 3 control outputs
     - not run
   * - ``msl_ingest``
     - 946,260
     - 5 modules, 68 s, 0.4 GB
     - in parts, pass, 2 control outputs
     - pass, as above
   * - ``msl_equalizer``
     - 8,903,063
     - 5 modules, 288 s, 1.1 GB
     - in parts, pass, 2 control outputs
     - not run
   * - ``msl_cdc``
     - 4,886,029
     - 135 modules, 926 s, 0.8 GB
     - in parts, pass, 3 control outputs
     - not run

The next table gives the runs of the units that were taken through reset in
parts. The unit's own netlist ran with the RTL of its lanes, and each lane
netlist ran alone with the lanes below it. Every lane run checks every output
from 32 cycles after release.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Instances
     - Cells, with the lanes below
     - Icarus compile
     - Result
   * - ``msl_freq_p32`` (``msl_freq``)
     - 1
     - 55,971 own, lanes in RTL
     - 8 s, 0.7 GB
     - pass, 2 control outputs
   * - ``msl_cordic_cdd3e74a`` (``msl_cordic``)
     - 1
     - 4,747
     - 0 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_freq_lane_f8e6c8ee`` (``msl_freq_lane``)
     - 32
     - 8,163
     - 1 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_freq_pair_cd4bedf0`` (``msl_freq_pair``)
     - 62
     - 4,335
     - 0 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_freq_quartic_504f6309`` (``msl_freq_quartic``)
     - 2
     - 4,490
     - 0 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_freq_quartic_00fc09d5`` (``msl_freq_quartic``)
     - 64
     - 5,469
     - 0 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_demap_p32`` (``msl_demap``)
     - 1
     - 19,676 own, lanes in RTL
     - 3 s, 0.3 GB
     - pass, 4 control outputs
   * - ``msl_demap_llr_810a59f8`` (``msl_demap_llr``)
     - 64
     - 73,270
     - 6 s, 0.7 GB
     - pass, every output known after the flush
   * - ``msl_timing_p32`` (``msl_timing``)
     - 1
     - 739 own, lanes in RTL
     - 0 s, 0.0 GB
     - pass, 4 control outputs
   * - ``msl_tim_lane_5be5d5bb`` (``msl_tim_lane``)
     - 4
     - 185,006
     - 14 s, 1.8 GB
     - pass, every output known after the flush
   * - ``msl_tim_nco_cc3d068c`` (``msl_tim_nco``)
     - 1
     - 1,694
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_cpr_p32`` (``msl_cpr``)
     - 1
     - 190,844 own, lanes in RTL
     - 109 s, 2.2 GB
     - pass, 3 control outputs
   * - ``msl_cordic_07968537`` (``msl_cordic``)
     - 4
     - 3,107
     - 1 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_cpr_ctrl_c67aa24c`` (``msl_cpr_ctrl``)
     - 1
     - 70
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_cpr_est_b0621858`` (``msl_cpr_est``)
     - 2
     - 180,426
     - 11 s, 1.7 GB
     - pass, every output known after the flush
   * - ``msl_cpr_slicer_0baf3864`` (``msl_cpr_slicer``)
     - 64
     - 5,723
     - 1 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_cpr_window_07496458`` (``msl_cpr_window``)
     - 4
     - 2,564
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_rotate_e66b7826`` (``msl_rotate``)
     - 192
     - 3,325
     - 0 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_ingest_p32`` (``msl_ingest``)
     - 1
     - 348 own, lanes in RTL
     - 1 s, 0.1 GB
     - pass, 2 control outputs
   * - ``msl_ing_gs_85a9ef0a`` (``msl_ing_gs``)
     - 2
     - 153,488
     - 11 s, 1.5 GB
     - pass, every output known after the flush
   * - ``msl_ing_lane_de191a91`` (``msl_ing_lane``)
     - 4
     - 159,734
     - 10 s, 1.5 GB
     - pass, every output known after the flush
   * - ``msl_equalizer_p32`` (``msl_equalizer``)
     - 1
     - 16,965 own, lanes in RTL
     - 42 s, 0.5 GB
     - pass, 2 control outputs
   * - ``msl_eq_grad_ead0815a`` (``msl_eq_grad``)
     - 60
     - 40,186
     - 2 s, 0.5 GB
     - pass, every output known after the flush
   * - ``msl_eq_lane_bb74322c`` (``msl_eq_lane``)
     - 32
     - 194,092
     - 13 s, 2.1 GB
     - pass, every output known after the flush
   * - ``msl_eq_radius_error_769a72f0`` (``msl_eq_radius_error``)
     - 32
     - 2,635
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_eq_tap_bank_7352095a`` (``msl_eq_tap_bank``)
     - 1
     - 179,674
     - 16 s, 2.1 GB
     - pass, every output known after the flush
   * - ``msl_cdc_p32`` (``msl_cdc``)
     - 1
     - 9,600 own, lanes in RTL
     - 17 s, 0.4 GB
     - pass, 3 control outputs
   * - ``msl_cdc_cmul_50475d0b`` (``msl_cdc_cmul``)
     - 256
     - 4,478
     - 1 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_cdc_coef_50ec603c`` (``msl_cdc_coef``)
     - 128
     - 347
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_cdc_round_a4b48923`` (``msl_cdc_round``)
     - 128
     - 82
     - 0 s, 0.0 GB
     - pass, every output known after the flush
   * - ``msl_cdc_ted_7be87088`` (``msl_cdc_ted``)
     - 1
     - 143,599
     - 18 s, 1.6 GB
     - pass, every output known after the flush
   * - ``msl_fft_core_0b76654c`` (``msl_fft_core``)
     - 2
     - 2 own, lanes in RTL
     - 2 s, 0.1 GB
     - pass, every output known after the flush
   * - ``msl_fft_core_13175e6d`` (``msl_fft_core``)
     - 2
     - 2 own, lanes in RTL
     - 1 s, 0.1 GB
     - pass, every output known after the flush
   * - 128 ``msl_fft_bfly`` variants
     - 1,792
     - 508 to 3,583 each
     - at most 3 s, 0.2 GB
     - pass, every output known after the flush

On commit cbf10df, ``make gate GATE_UNITS="ctrl frame freq ingest"
GATE_TOP="ctrl frame freq ingest" GATE_JOBS=1 GATE_FLAGS="--lanes
--gigabytes 12"`` passed ``top_e2e_p32`` with the control, frame, frequency
and ingest netlists in place of their RTL. The test carried 94,488 payload
bits without error, and every LLR, APB read and unit boundary was equal to
the model, with an ADC-to-LLR latency of 185 cycles. The build took 2,084 s
at one compile job on a machine shared with a ``make regress``, its largest
Verilator step allocated 6.9 GB, and the test ran in 49 s. The whole run
took 40 min 49 s and peaked at 7.0 GB resident. The checkers
``msl_commit_chain_chk``, ``msl_frame_sva``, ``msl_frame_slip_chk``,
``msl_freq_sva`` and ``msl_ingest_sva`` were left out of the build. With
``--gigabytes 8`` an earlier build of the same four netlists was stopped at
8.2 GB resident while the lane netlists were compiled as hierarchical
blocks, so these four netlists need more than 8 GB.

The same run timed the frequency unit's own netlist at 29.6 ps at the slow
corner, before placement as in ``make synth``. Its worst path is the drift
rescale of the frequency loop (``drift_rescaled`` in ``msl_freq_track``), a
ripple-carry chain between two flops of that register. The operands of each
coarse pair are registered after the stage select, so the pair lane
(``msl_freq_pair``), whose timing model needs 1,787.9 ps from its inputs to
its flop, is fed straight from a flop. The coarse block-sum tree adds its
last two levels in one stage to keep the unit's cycle counts.

``make synth SYNTH_TOP=msl_freq SYNTH_BUILDS="large small p32"
SYNTH_JOBS=2`` on commit cbf10df passed in every build, at 128.2 ps large
(70,999 cells of its own, 1.79 million with its lanes), 203.1 ps small
(61,248 and 1.23 million) and 29.6 ps at P = 32 (55,971 and 949,700), in
164 s of wall time and 311 processor seconds. The large-build worst path is
the same drift rescale, and the small-build worst path runs from a coarse
operand register into a pair lane. Every lane of the unit has positive
slack, the smallest 81.9 ps in ``msl_freq_quartic``. The same command on the
commit before fails in every build, at -166.9 ps large and -165.4 ps small
and at P = 32, on the path from the stage register (``frq_stage_pipe``)
through a buffer tree and the select into ``earlier_re`` of the coarse pairs.
The drift rescale, unchanged by the fix, is the first path to look at after
placement.

Every multiplier of the design was then checked for logic in front of it in
the same cycle, by reading the RTL and with the single-unit runs of the
table above. One more case failed. The eight 16x16 products of the
equalizer's pin determinant took the centre taps from the tap bank, whose
timing model gives 287 ps from the clock to ``taps``, through the buffer
tree that carries the taps to every lane, and ``make synth
SYNTH_TOP=msl_equalizer SYNTH_BUILDS=large`` timed ``msl_equalizer`` at
-27.1 ps (118.5 ps small). The centre taps are now registered before the
products and the turn pipe is one stage shorter, so the unit's cycle counts
are kept, and the unit has 260.0 ps large, 156.9 ps small and 228.4 ps at
P = 32. No other multiplier has less than 50 ps. The closest paths that the
survey found are the rescale product of ``msl_eq_tap_bank`` (96.8 ps small,
no logic in front of it), the format fan-out through a chain of buffers into
``msl_cpr_decide`` in the large carrier recovery (174.8 ps), and the rounding
after the products of ``msl_freq_quartic`` (81.9 ps).

On the tree before the refinement passes, their decisions and their
products became black boxes, Yosys needed 5.2 GB for the small carrier
recovery unit and 10.2 GB for the large one, above the 5 GB that
``syn/synth.py`` gives each tool run by default, so ``make synth
SYNTH_TOP=msl_cpr`` needed ``SYNTH_FLAGS="--gigabytes 14"``. The large run
used 1,254 of its 1,500 processor seconds in Yosys. Its figures come from a
copy of that tree with the memory limit raised and with the port check that
``syn/sta.tcl`` now has, because the worst path of ``msl_cpr_ctrl`` starts
at an input port. The small figures come from that tree with
``SYNTH_FLAGS="--gigabytes 9"``, where the largest run took 5.42 GB. With
those modules as black boxes the command now needs no memory flag.

On the RTL of commit 3ef6029, ``make gate GATE_UNITS=ctrl GATE_TOP="ctrl
frame freq ingest" GATE_JOBS=1 GATE_FLAGS="--lanes --reuse --gigabytes 8"``
passed ``top_e2e_p32`` with the control, frame, frequency and ingest
netlists in place of their RTL. It carried 94,488 payload bits without
error, and every LLR, APB read and unit boundary was equal to the model,
with an ADC-to-LLR latency of 185 cycles. The build took 1,748 s at one
compile job, with the first Verilator pass at 5.8 GB resident, and the test
ran in 40 s. The same checkers were left out of that build. The same
test passed before with the control, frame and frequency netlists alone
(``GATE_TOP="ctrl frame freq"``), with the same figures, a build of 1,371 s
and a first pass at 2.9 GB.

The demapper netlist has not run in ``top_e2e_p32``. With it in place,
alone or with the control and frame netlists, Verilator passed 7 GB resident
within 40 s of its first pass and was stopped, and a build with the control,
frame, frequency and demapper netlists together was stopped at 15.6 GB. The
cause was not found. The demapper lane alone took 1.5 GB in a Verilator lint
run.

At 3ef6029, the timing netlist stopped the first Verilator pass with an
error, because one assign of the ``msl_tim_lane`` netlist holds more than
40,000 preprocessor tokens on one line, which is Verilator's limit. The
carrier recovery, equalizer and dispersion netlists were not tried in
``top_e2e_p32`` for lack of time.

Flat netlists had been run before. The flat control, frame and frequency
netlists (16,251, 118,498 and 598,298 cells) passed the same reset check, and
``top_e2e_p32`` passed with the flat control and frame netlists. The Icarus
compile of the flat ingest netlist (914,269 cells) grew past 9.6 GB and was
stopped, and a flat synthesis of the carrier recovery did not finish in an
hour.

Layout
------

``make pnr`` lays out the design on ASAP7 with the stock OpenROAD flow
(OpenROAD-flow-scripts). It runs outside CI and needs ``FLOW_HOME`` set to the
``flow`` directory of an OpenROAD-flow-scripts installation with the asap7
platform. The flow runs in place and writes its work under ``build/pnr/``.

Every layout uses one config (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/msl.sdc``). Each line of ``syn/pnr/blocks.list`` names one layout: a
name, the module, the build and any flow variables. ``MSL_PARAMS`` sets module
parameters (``MSL_PARAMS=W_IN=31,N_IT=10``), ``CORE_UTILIZATION`` or
``PLACE_DENSITY`` changes the floorplan, ``MSL_BOOTH=0`` maps the multipliers as
plain shifted adds, and ``MSL_HOLD_BUFFERS`` raises the number of hold buffers
that timing repair may insert, in percent of the cell count (20 by default).
``HOLD_SLACK_MARGIN`` makes hold repair aim that many ps past zero.
A wrapper ``syn/pnr/<module>.v`` is read in place of the module where one
exists.

``make pnr`` runs ``PNR_JOBS`` layouts at a time, each with ``PNR_CORES``
threads (2 by default). ``PNR_JOBS`` defaults to the number of cores divided
by ``PNR_CORES``, and to no more than one layout per 8 GB of memory. A line
with ``MSL_LARGE=1`` waits for every other such line, because the register
file, the control unit and the demapper lane take 5 to 12 GB in detailed
routing. Each layout may take ``PNR_TIME_LIMIT`` seconds (4 hours). If memory
runs short, give fewer jobs. To run some of the layouts, name them:

```
make pnr PNR_BLOCKS="cdc_round cpr_ctrl_large"
```

``syn/pnr/report.py`` then writes ``summary.md`` in the build folder, and the
target fails if any layout misses. A layout passes when every net with two or
more pins is routed, the detailed router leaves no DRC violation, and neither
corner has negative setup or hold slack after routing.

The report also checks that the blocks list covers the design. It reads the
module list that ``make synth`` writes (``build/synth/modules.json``), so run
``make synth`` first. Every module of the large and small builds must be laid
out by a line of its type and parameters, in its own build or in another build
where ``make synth`` maps it to the same cells and area. A line lays out the
helpers and lanes that its module contains. A module with lanes is also
covered by a shell line of its type (below) when each of its lanes is
covered. A module with fewer than 10 cells of its own only wires its lanes
and needs no line. The target fails if the module list is missing or if any
module is left without a layout, and the summary names each one.

What is laid out
~~~~~~~~~~~~~~~~

The design is far past the 40,000 cells that one layout can take, so it is
laid out unit by unit and module by module, every line from the one config and
SDC. A line is one of two kinds:

- A leaf line lays out one module whole, with the helpers it contains. A
  module whose source does not depend on the build is laid out once, from the
  large build, and a module with parameters once per parameter set that the
  design uses.
- A shell line lays out the own logic of a module that holds lanes, with its
  lane instances cut out (see "Shells" below).

Every repeated module is a lane of its parent in ``make synth`` (the black
boxes of ``syn/synth.py``), so a unit is covered by the shell of its own logic
and by the layouts of its lanes, down to the leaves. ``report.py`` checks this
against the module list of ``make synth`` (see above). The control unit
(``msl_ctrl``) is laid out whole in each build, so that the wires between the
register file, the sequencer and the monitor are covered. ``msl_fft_bfly`` is
laid out with its twiddle on ports, where its twiddle products are general
multipliers, which covers every constant twiddle, and through the wrapper
``syn/pnr/msl_fft_bfly_tied.v`` with the four twiddles that missed the clock in
``make synth`` before the products were split. The wrapper ties the twiddle as
the FFT stage does, so the products become shifted adds.

The modules past 40,000 cells are split at module boundaries:

.. list-table::
   :header-rows: 1

   * - Module
     - Cells, large / small (``make synth`` with the lanes inside)
     - Layouts
   * - ``msl_eq_lane``
     - 194,484 / 143,771
     - ``eq_lane_shell``, ``eq_cmul_tap`` (one complex tap product, 60 or 44 in the lane), ``eq_tree_lane_large`` and ``eq_tree_lane_small`` (its adder trees of 30 and 22 terms)
   * - ``msl_eq_grad``
     - 40,062 / 40,062
     - ``eq_grad_shell``, ``eq_cmul_error`` (one complex error product, 16 in the module), ``eq_tree_grad``
   * - ``msl_eq_tap_bank``
     - 168,057 / 123,072
     - ``eq_tap_bank_shell`` (snapshot and readback), ``eq_tap_pair``, ``eq_tap_pair_first`` and ``eq_tap_pair_second`` (a tap word with its row-swap partner, with each start value)
   * - ``msl_demap_llr``
     - 73,868 / 40,199
     - ``demap_llr_shell_large``, ``demap_llr_shell_small`` (axis terms, point metrics and LLR scaling), ``demap_set_min_64`` and ``demap_set_min_32`` (one masked set minimum, 12 or 10 in the lane)
   * - ``msl_cdc_ted``
     - 226,314 / 171,394
     - ``cdc_ted_shell`` (the registered adder tree), ``cdc_ted_term`` (one bin-pair term, 98 or 74 in the detector)

The two words of a row swap are one module (``msl_eq_tap_pair``), because a
word takes the scaled product of its partner without a register between them,
and a layout of one word would time that path only to its edge.

Shells
~~~~~~

A shell is the own logic of a module that holds lanes, with the lane instances
cut out. A module whose own logic grows with P is laid out at P = 32
(``rtl/msl_p32.f``), the reduced configuration, which keeps one sub-block per
cycle, 15 taps, 9 bits and every format with a quarter of the lanes. The
demapper lane does not grow with P and is laid out in each build.

``syn/pnr/shell.py`` writes the shell of one module. It synthesizes the module
once with ``syn/synth.tcl``, with the lanes of ``make synth`` as black boxes and
also ``msl_eq_adder_tree`` and ``msl_cdc_ted_term``, and then removes every lane
instance from the netlist. Each lane output whose net reaches a standard cell
or a port of the module becomes an input port of the shell, named after the
instance path, the pin and the bit (``g_smp_0_u_sample_pol_i_3``). Each net of
the module that feeds lane inputs becomes one output port, named after the
first lane pin on it. The fan-out of such a net to its lanes depends on where
the parent places them, which the shell cannot know. A lane pin is dropped
when its net joins only lane pins, when it is tied to a constant, or when it
is the clock. The clock pins are left to the clock tree of the parent, because
port buffering would put a buffer on a clock net that drives ports, and CTS
skips such a net. The script stops on any netlist statement that it does not
parse. To write a shell without laying it out, run:

```
python3 syn/pnr/shell.py msl_cpr_est --build p32 --out build/shells
```

It prints the cells, the shell ports, the cut instances and the dropped pin
bits, and writes them to ``<name>.summary.json`` beside the shell netlist.

A line of ``syn/pnr/blocks.list`` with ``MSL_SHELL=1`` is a shell. For such a
line, ``layout.sh`` writes the shell into ``build/pnr/shells/`` before the flow
starts, and ``config.mk`` gives it to the flow as ``SYNTH_NETLIST_FILES``, so the
flow skips its own synthesis. The SDC, the flow steps and the signoff are those
of every other line, and every shell port has the input and output delays of a
module port. Note that the shell places its pins itself, not where the lanes
are, so the wires from the own logic to the lanes stop at its edge and are not
covered.

Most shells have more pins than their cells need, so their dies are sized for
their pins, at about 6 pins per um of die edge (``msl_cpr_ctrl`` routes at
7.4). The utilization on each line follows from the pins and the cell area,
and is at most 50%. ``msl_fft_core`` gets no shell because it only wires its
butterflies and its own logic has no cell.

The figures below are those of ``shell.py`` (``make synth`` cells, before the flow).

.. list-table::
   :header-rows: 1

   * - Line
     - Module
     - Build
     - Cells
     - Cell area (um2)
     - Module port bits
     - Shell ports (in / out)
     - Cut instances
     - Dropped bits (lane to lane / tied / clock)
     - Lane inputs on a net with a port
     - Utilization (%)
   * - top_shell
     - ``msl_top``
     - p32
     - 158
     - 33.9
     - 3,780
     - 1,677 / 2,113
     - 9
     - 34,771 / 0 / 9
     - 8
     - 0.034
   * - ingest_shell
     - ``msl_ingest``
     - p32
     - 348
     - 59.7
     - 5,361
     - 2,564 / 2,100
     - 6
     - 5,120 / 0 / 6
     - 24
     - 0.034
   * - timing_shell
     - ``msl_timing``
     - p32
     - 712
     - 137.1
     - 6,013
     - 2,609 / 2,683
     - 5
     - 8 / 4 / 5
     - 160
     - 0.062
   * - eq_lane_shell
     - ``msl_eq_lane``
     - p32
     - 799
     - 119.3
     - 2,563
     - 256 / 2,520
     - 68
     - 12,480 / 0 / 68
     - 600
     - 0.24
   * - eq_grad_shell
     - ``msl_eq_grad``
     - p32
     - 997
     - 131.6
     - 773
     - 112 / 704
     - 20
     - 2,816 / 0 / 20
     - 0
     - 3.0
   * - cpr_est_shell
     - ``msl_cpr_est``
     - p32
     - 6,883
     - 1,306.6
     - 743
     - 1,520 / 750
     - 35
     - 160 / 16 / 35
     - 1,458
     - 8.3
   * - demap_llr_shell_small
     - ``msl_demap_llr``
     - small
     - 8,327
     - 1,203.6
     - 371
     - 160 / 770
     - 10
     - 0 / 320 / 10
     - 4,350
     - 40
   * - frame_shell
     - ``msl_frame``
     - p32
     - 8,760
     - 2,446.4
     - 2,698
     - 1,408 / 1,664
     - 192
     - 0 / 16,384 / 192
     - 16,128
     - 4.2
   * - cpr_refine_shell
     - ``msl_cpr_refine``
     - p32
     - 9,079
     - 1,908.9
     - 2,646
     - 1,530 / 1,992
     - 98
     - 514 / 0 / 98
     - 1,116
     - 2.9
   * - cdc_ted_shell
     - ``msl_cdc_ted``
     - p32
     - 9,492
     - 1,839.0
     - 3,993
     - 2,046 / 3,968
     - 62
     - 0 / 0 / 62
     - 0
     - 1.0
   * - eq_tap_bank_shell
     - ``msl_eq_tap_bank``
     - p32
     - 9,524
     - 1,418.9
     - 5,854
     - 1,920 / 3,893
     - 30
     - 0 / 0 / 30
     - 1,537
     - 0.6
   * - cdc_shell
     - ``msl_cdc``
     - p32
     - 9,597
     - 2,432.5
     - 5,961
     - 2,584 / 5,283
     - 517
     - 61,312 / 2,560 / 517
     - 4,957
     - 0.73
   * - demap_llr_shell_large
     - ``msl_demap_llr``
     - large
     - 11,054
     - 1,611.7
     - 823
     - 192 / 1,666
     - 12
     - 0 / 768 / 12
     - 10,622
     - 12
   * - equalizer_shell
     - ``msl_equalizer``
     - p32
     - 17,018
     - 2,558.9
     - 5,426
     - 2,208 / 6,475
     - 125
     - 66,816 / 7 / 125
     - 60,219
     - 0.74
   * - demap_shell
     - ``msl_demap``
     - p32
     - 19,787
     - 3,371.4
     - 3,657
     - 1,536 / 2,058
     - 64
     - 0 / 0 / 64
     - 49,014
     - 3.7
   * - ing_lane_shell
     - ``msl_ing_lane``
     - p32
     - 19,790
     - 3,047.8
     - 1,170
     - 1,664 / 579
     - 64
     - 0 / 64 / 64
     - 4,285
     - 15
   * - tim_lane_shell
     - ``msl_tim_lane``
     - p32
     - 22,748
     - 3,699.3
     - 1,335
     - 1,024 / 715
     - 64
     - 768 / 0 / 64
     - 4,725
     - 22
   * - ing_gs_shell
     - ``msl_ing_gs``
     - p32
     - 48,873
     - 6,594.0
     - 2,567
     - 1,952 / 1,312
     - 64
     - 672 / 0 / 64
     - 2,016
     - 11
   * - cpr_shell
     - ``msl_cpr``
     - p32
     - 53,448
     - 6,919.5
     - 4,520
     - 3,599 / 5,104
     - 135
     - 14,226 / 1,024 / 135
     - 1,467
     - 2.2
   * - freq_shell
     - ``msl_freq``
     - p32
     - 55,813
     - 8,976.7
     - 3,625
     - 6,786 / 6,989
     - 161
     - 2,216 / 862 / 161
     - 6,327
     - 1.7

The own logic of ``msl_ing_gs``, ``msl_cpr`` and ``msl_freq`` is past 40,000
cells even at P = 32 (the Gram-Schmidt sums of the sample lanes, the
derotation lines and error sums of the carrier recovery, and the coarse
estimator sums of the frequency unit). Their shell lines are in the list, but
they need a further split at a module boundary to be laid out.

Constraints and corners
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2.083 ns (480 MHz)
   * - Input delay, max and min
     - 80 ps and 20 ps
   * - Output delay, max and min
     - 60 ps and -20 ps
   * - Input driver
     - BUFx4_ASAP7_75t_R
   * - Output load
     - 4 fF
   * - Slow corner (WC)
     - SS, 0.63 V, 100 C
   * - Fast corner (BC)
     - FF, 0.77 V, 25 C

The delays stand for registered neighbours on every side. Every port except
``clk`` has both delays, the reset included, so recovery and removal are timed,
and the SDC has no false path. The flow synthesizes and places at the slow
corner and repairs setup and hold at both. ``syn/pnr/signoff.tcl`` takes the
slacks from the routed database with the parasitics that the flow extracted
(``6_final.spef``), once per corner. If that file is missing, the step fails
and ``report.py`` marks the layout with "no SPEF", because slacks on placement
estimates do not time the routed wires.

The die is set by ``CORE_UTILIZATION`` (50% by default). ``msl_cpr_ctrl``
has 810 port bits and about 130 cells, so its die is sized for its pins
(``CORE_UTILIZATION=4``). The APB inputs of ``msl_regs_apb`` and the reset go
straight to flops, and their hold repair needs more buffers than the flow
allows by default, so that layout allows as many as its cell count
(``MSL_HOLD_BUFFERS=100``, the tool's ceiling). The small ``msl_seq`` still had
446 violations after an hour of detailed routing at 50%, so it is laid out at
30%. In the large
``msl_seq``, detailed routing took 4 ps from the reset removal margin that hold
repair had brought to zero after global routing, so its repair aims 20 ps past
zero (``HOLD_SLACK_MARGIN=20``).

Results
~~~~~~~

The layouts below were run with ``make pnr PNR_BLOCKS="..."``, with two
threads (four for ``ctrl_small``), on clones of the trees of this series, on
one machine with 8 cores and 24 GB shared with other layouts and with ``make
synth``, at loads of 10 to 16. The RTL of each module and the settings of each
line are those of the present tree, with two exceptions that do not change the
layout. ``eq_grad_shell`` and ``demap_llr_shell_small`` ran before their lines
raised the hold buffer limit, which their repair did not reach, and the tap
word pairs ran before their lines wrote out the default start values. The
flow is repeatable: ``freq_lane``, ``freq_quartic`` and ``regs_small``, whose
RTL did not change, gave the figures of their earlier layouts to the last
digit. Slacks are in ps after routing, and minutes are the flow's step times.

.. list-table::
   :header-rows: 1

   * - Layout
     - Module
     - Build
     - Cells
     - Area (um2)
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Routed nets
     - DRC
     - Minutes
   * - ctrl_small
     - ``msl_ctrl``
     - small
     - 26,933
     - 3951.8
     - 513.1
     - 62.1
     - 1271.5
     - 25.9
     - 32,538
     - 0
     - 101
   * - cpr_window_large
     - ``msl_cpr_window``
     - large
     - 18,455
     - 2708.3
     - 708.3
     - 81.6
     - 1428.9
     - 27.8
     - 19,932
     - 0
     - 106
   * - refine_window_large
     - ``msl_cpr_window`` (W_SUB 18, W_WIN 21, PHASE_CUT 1)
     - large
     - 14,470
     - 2088.3
     - 819.1
     - 69.8
     - 1512.8
     - 22.8
     - 15,866
     - 0
     - 84
   * - fft_bfly_shift0
     - ``msl_fft_bfly`` (SHIFT 0)
     - large
     - 8,672
     - 1075.6
     - 745.7
     - 39.2
     - 1437.2
     - 21.9
     - 8,545
     - 0
     - 62
   * - fft_bfly_shift1
     - ``msl_fft_bfly`` (SHIFT 1)
     - large
     - 8,517
     - 1062.2
     - 677.9
     - 50.3
     - 1386.8
     - 19.4
     - 8,486
     - 0
     - 58
   * - freq_lane
     - ``msl_freq_lane``
     - large
     - 12,007
     - 1426.4
     - 531.4
     - 49.8
     - 1366.0
     - 22.7
     - 11,731
     - 0
     - 83
   * - freq_quartic
     - ``msl_freq_quartic``
     - large
     - 7,447
     - 851.4
     - 551.1
     - 24.6
     - 1373.9
     - 12.2
     - 6,987
     - 0
     - 43
   * - freq_quartic_rings
     - ``msl_freq_quartic`` (RINGS 1)
     - large
     - 8,513
     - 978.0
     - 480.8
     - 48.2
     - 1335.6
     - 23.2
     - 8,226
     - 0
     - 62
   * - rotate_symbol
     - ``msl_rotate`` (W_IN 10, W_OUT 10, CONJ 1)
     - large
     - 5,252
     - 607.7
     - 828.6
     - 23.7
     - 1465.3
     - 16.6
     - 5,027
     - 0
     - 61
   * - monitor
     - ``msl_monitor``
     - large
     - 11,378
     - 1668.9
     - 683.5
     - 59.2
     - 1433.1
     - 22.1
     - 13,884
     - 0
     - 46
   * - regs_small
     - ``msl_regs``
     - small
     - 15,206
     - 2019.6
     - 536.7
     - 37.0
     - 1257.7
     - 15.5
     - 18,395
     - 0
     - 65
   * - eq_cmul_tap
     - ``msl_eq_cmul`` (W_A 16, W_B 10)
     - large
     - 5,002
     - 576.3
     - 698.3
     - 25.4
     - 1414.5
     - 16.3
     - 4,847
     - 0
     - 26
   * - eq_cmul_error
     - ``msl_eq_cmul`` (W_A 12, W_B 10)
     - large
     - 3,545
     - 415.0
     - 825.1
     - 13.8
     - 1443.3
     - 12.4
     - 3,478
     - 0
     - 26
   * - eq_tap_pair
     - ``msl_eq_tap_pair`` (START_FIRST 0, START_SECOND 0)
     - large
     - 8,424
     - 990.4
     - 594.0
     - 31.5
     - 1399.3
     - 14.0
     - 8,495
     - 0
     - 67
   * - eq_tap_pair_first
     - ``msl_eq_tap_pair`` (START_FIRST 1073741824, START_SECOND 0)
     - large
     - 8,142
     - 969.3
     - 613.0
     - 17.8
     - 1395.2
     - 6.5
     - 8,195
     - 0
     - 66
   * - eq_tree_lane_large
     - ``msl_eq_adder_tree`` (N 30, W_IN 26, W_OUT 32)
     - large
     - 4,985
     - 1108.9
     - 1276.4
     - 12.9
     - 1676.0
     - 11.5
     - 8,987
     - 0
     - 35
   * - eq_tree_lane_small
     - ``msl_eq_adder_tree`` (N 22, W_IN 26, W_OUT 32)
     - large
     - 3,588
     - 797.3
     - 1320.0
     - 12.4
     - 1693.1
     - 11.0
     - 6,266
     - 0
     - 23
   * - demap_set_min_64
     - ``msl_demap_set_min`` (POINTS 64, W_MET 16)
     - large
     - 8,076
     - 917.6
     - 618.5
     - 8.9
     - 1393.7
     - 8.2
     - 9,936
     - 0
     - 43
   * - demap_set_min_32
     - ``msl_demap_set_min`` (POINTS 32, W_MET 16)
     - large
     - 3,843
     - 449.6
     - 530.3
     - 37.4
     - 1344.2
     - 23.9
     - 4,772
     - 0
     - 24
   * - eq_grad_shell
     - ``msl_eq_grad``
     - p32
     - 997
     - 186.9
     - 791.5
     - 7.8
     - 1451.1
     - 3.6
     - 2,146
     - 0
     - 17
   * - demap_llr_shell_small
     - ``msl_demap_llr``
     - small
     - 8,327
     - 1312.1
     - 561.6
     - 7.8
     - 1355.6
     - 3.6
     - 9,649
     - 0
     - 46

A plain ``make pnr`` over the whole list was not run, and it fails today.
These lines have no passing layout of the present tree:

- ``ctrl_large``: the first attempt, at 50% utilization, was stopped by the
  out-of-memory killer in its first detailed routing pass at 6.1 GB while
  other layouts shared the machine. The attempt at 30%, where ``ctrl_small``
  passes, was stopped after 20 minutes to leave the machine to ``make synth``.
- ``regs_large``: stopped by the out-of-memory killer in the third detailed
  routing pass (511 violations left) while other layouts shared the machine.
  Its layout of commit 8cb052b passed (753.5 ps setup, 22.8 ps hold at worst),
  and neither ``msl_regs`` nor the include files have changed since.
- ``cpr_est_shell``: clock tree repair stops at the hold buffer ceiling (100%
  of the cells), after 10,710 buffers for 768 endpoints, because the lane
  outputs that enter the shell feed flops straight and the SDC takes them 20
  ps after an ideal clock edge. The shell was not changed to get past it.
- ``eq_lane_shell``: stopped by the out-of-memory killer in its first detailed
  routing pass at 7.8 GB while other layouts shared the machine. It has 838
  cells on a die sized for 2,776 pins.
- ``top_shell``, ``ingest_shell`` and ``timing_shell``: laid out only with the
  earlier shells, which had a port per lane pin (below), and not run again.
- ``eq_tap_pair_second``, ``frame_shell``, ``cpr_refine_shell``,
  ``cdc_ted_shell``, ``cdc_shell``, ``equalizer_shell``, ``demap_shell``,
  ``ing_lane_shell``, ``tim_lane_shell``, ``eq_tap_bank_shell`` and
  ``demap_llr_shell_large``: not run for lack of machine time.
- ``ing_gs_shell``, ``cpr_shell`` and ``freq_shell``: not run, because their
  own logic is past 40,000 cells even at P = 32 (48,873, 53,448 and 55,813).
- The 36 other leaf lines passed on earlier trees (below) and were not run
  again. Their RTL was not compared line by line with the present tree.

Earlier layouts
~~~~~~~~~~~~~~~

The table below holds the earlier layouts. A row is superseded where the line
was laid out again above (``monitor``, ``regs_small``, ``fft_bfly_shift0``,
``freq_lane``, ``freq_quartic``), and the other rows were not run again on the
present tree.

Measured with ``make pnr PNR_BLOCKS="..."`` and tabulated by
``syn/pnr/report.py``. Slacks are in ps after routing. Cells are counted after
the flow's own synthesis, which gives more than ``make synth`` (5,322 against
3,286 for the CORDIC at 28 bits). Minutes are the flow's step times on a
machine at a load of about 20 on 8 cores, except in the rows from
``cpr_slicer`` to ``cpr_product_large``, where they are the wall time of
``make pnr``.

.. list-table::
   :header-rows: 1

   * - Layout
     - Module
     - Build
     - Cells
     - Area (um2)
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Routed nets
     - DRC
     - Minutes
   * - cdc_round
     - ``msl_cdc_round``
     - large
     - 101
     - 20.6
     - 1789.9
     - 9.4
     - 1904.9
     - 14.6
     - 172
     - 0
     - 11
   * - frame_rotate
     - ``msl_frame_rotate``
     - large
     - 201
     - 27.5
     - 1614.8
     - 18.8
     - 1832.0
     - 19.5
     - 247
     - 0
     - 15
   * - cdc_coef
     - ``msl_cdc_coef``
     - large
     - 412
     - 73.5
     - 1766.9
     - 2.8
     - 1900.2
     - 7.6
     - 591
     - 0
     - 21
   * - frame_match
     - ``msl_frame_match``
     - large
     - 1,728
     - 260.2
     - 1320.2
     - 51.6
     - 1724.3
     - 32.9
     - 2,234
     - 0
     - 33
   * - eq_radius_error
     - ``msl_eq_radius_error``
     - large
     - 4,024
     - 502.8
     - 763.5
     - 8.6
     - 1476.1
     - 6.7
     - 3,889
     - 0
     - 33
   * - cpr_ctrl_large
     - ``msl_cpr_ctrl``
     - large
     - 136
     - 21.6
     - 1674.2
     - 7.0
     - 1840.1
     - 8.4
     - 173
     - 0
     - 8
   * - cpr_ctrl_small
     - ``msl_cpr_ctrl``
     - small
     - 133
     - 22.3
     - 1673.2
     - 4.4
     - 1834.2
     - 7.2
     - 176
     - 0
     - 7
   * - tim_nco_large
     - ``msl_tim_nco``
     - large
     - 2,449
     - 354.7
     - 1198.0
     - 6.2
     - 1657.0
     - 10.9
     - 2,885
     - 0
     - 16
   * - regs_apb
     - ``msl_regs_apb``
     - large
     - 471
     - 87.0
     - 1595.1
     - 6.5
     - 1830.3
     - 15.9
     - 900
     - 0
     - 5
   * - ing_gs_sample
     - ``msl_ing_gs_sample``
     - large
     - 2,643
     - 326.8
     - 788.6
     - 12.1
     - 1441.3
     - 10.6
     - 2,642
     - 0
     - 20
   * - farrow_tap_adc
     - ``msl_farrow_tap`` (W_IN 8)
     - large
     - 3,779
     - 468.1
     - 959.5
     - 10.5
     - 1561.7
     - 10.9
     - 3,844
     - 0
     - 21
   * - farrow_tap_sample
     - ``msl_farrow_tap`` (W_IN 10)
     - large
     - 3,882
     - 478.3
     - 885.2
     - 11.2
     - 1500.9
     - 11.0
     - 3,962
     - 0
     - 20
   * - cordic_freq
     - ``msl_cordic`` (W_IN 36, N_IT 14)
     - large
     - 6,829
     - 943.5
     - 1061.7
     - 37.3
     - 1601.5
     - 19.2
     - 6,605
     - 0
     - 22
   * - tim_nco_small
     - ``msl_tim_nco``
     - small
     - 2,356
     - 341.3
     - 1121.3
     - 9.4
     - 1642.7
     - 7.3
     - 2,768
     - 0
     - 12
   * - seq_small
     - ``msl_seq``
     - small
     - 2,376
     - 320.6
     - 628.1
     - 7.5
     - 1450.7
     - 6.5
     - 3,144
     - 0
     - 15
   * - seq_large
     - ``msl_seq``
     - large
     - 2,338
     - 320.8
     - 859.6
     - 39.1
     - 1496.1
     - 19.9
     - 3,204
     - 0
     - 22
   * - cdc_ted_term
     - ``msl_cdc_ted_term``
     - large
     - 3,764
     - 443.2
     - 591.0
     - 54.0
     - 1366.1
     - 30.4
     - 3,671
     - 0
     - 32
   * - freq_quartic
     - ``msl_freq_quartic``
     - large
     - 7,447
     - 851.4
     - 551.1
     - 24.6
     - 1373.9
     - 12.2
     - 6,987
     - 0
     - 62
   * - freq_lane
     - ``msl_freq_lane``
     - large
     - 12,007
     - 1426.4
     - 531.4
     - 49.8
     - 1366.0
     - 22.7
     - 11,731
     - 0
     - 100
   * - bfly_3f6b_f763_s0
     - ``msl_fft_bfly_tied`` (SHIFT 0, TW_RE 16235, TW_IM 63331)
     - large
     - 4,889
     - 661.0
     - 846.7
     - 14.3
     - 1484.3
     - 10.9
     - 5,067
     - 0
     - 27
   * - bfly_3cc5_ebed_s1
     - ``msl_fft_bfly_tied`` (SHIFT 1, TW_RE 15557, TW_IM 60397)
     - large
     - 4,824
     - 660.8
     - 946.8
     - 15.5
     - 1541.8
     - 9.2
     - 5,031
     - 0
     - 18
   * - bfly_367d_de6d_s1
     - ``msl_fft_bfly_tied`` (SHIFT 1, TW_RE 13949, TW_IM 56941)
     - large
     - 4,920
     - 669.7
     - 906.5
     - 5.3
     - 1515.5
     - 7.3
     - 5,126
     - 0
     - 12
   * - bfly_3f6b_f763_s1
     - ``msl_fft_bfly_tied`` (SHIFT 1, TW_RE 16235, TW_IM 63331)
     - large
     - 4,966
     - 670.3
     - 827.0
     - 15.5
     - 1475.7
     - 8.9
     - 5,133
     - 0
     - 11
   * - cdc_cmul
     - ``msl_cdc_cmul``
     - large
     - 7,524
     - 866.5
     - 551.7
     - 15.4
     - 1332.3
     - 14.2
     - 7,087
     - 0
     - 42
   * - freq_pair
     - ``msl_freq_pair``
     - large
     - 7,243
     - 823.6
     - 675.2
     - 23.6
     - 1394.0
     - 11.5
     - 6,877
     - 0
     - 41
   * - eq_tree_grad
     - ``msl_eq_adder_tree`` (16 terms)
     - large
     - 2,213
     - 471.9
     - 1372.3
     - 6.0
     - 1735.5
     - 9.0
     - 3,751
     - 0
     - 5
   * - monitor
     - ``msl_monitor``
     - large
     - 7,559
     - 1102.0
     - 902.7
     - 31.7
     - 1495.3
     - 13.2
     - 9,164
     - 0
     - 51
   * - fft_bfly_shift0
     - ``msl_fft_bfly`` (SHIFT 0, twiddle on ports)
     - large
     - 8,672
     - 1075.6
     - 745.7
     - 39.2
     - 1437.2
     - 21.9
     - 8,545
     - 0
     - 47
   * - cpr_slicer
     - ``msl_cpr_slicer``
     - large
     - 8,016
     - 961.9
     - 651.4
     - 46.3
     - 1410.5
     - 19.0
     - all
     - 0
     - 17
   * - cpr_decide
     - ``msl_cpr_decide`` (SCALED 0, W_DEC 4)
     - large
     - 311
     - not recorded
     - 1440.5
     - 17.4
     - 1755.3
     - 16.4
     - all
     - 0
     - 2
   * - cordic_cpr_refine
     - ``msl_cordic`` (W_IN 21, N_IT 10)
     - large
     - 4,993
     - not recorded
     - 1147.3
     - 12.5
     - 1652.8
     - 13.6
     - all
     - 0
     - 8
   * - cordic_cpr
     - ``msl_cordic`` (W_IN 31, N_IT 10)
     - large
     - 5,330
     - not recorded
     - 1004.0
     - 15.5
     - 1571.0
     - 12.9
     - all
     - 0
     - 8
   * - cpr_cov_small
     - ``msl_cpr_cov``
     - small
     - 6,718
     - not recorded
     - 592.0
     - 28.3
     - 1390.9
     - 14.7
     - all
     - 0
     - 14
   * - cpr_unwrap_small
     - ``msl_cpr_unwrap``
     - small
     - 3,283
     - not recorded
     - 1013.2
     - 7.2
     - 1553.1
     - 5.1
     - all
     - 0
     - 11
   * - cpr_window_small
     - ``msl_cpr_window``
     - small
     - 9,556
     - not recorded
     - 766.6
     - 52.0
     - 1468.0
     - 20.4
     - all
     - 0
     - 16
   * - cpr_product_small
     - ``msl_cpr_product``
     - small
     - 1,149
     - 129.6
     - 1082.1
     - 9.6
     - 1598.0
     - 11.7
     - 1,141
     - 0
     - 3
   * - refine_window_small
     - ``msl_cpr_window``
     - small
     - 7,806
     - 1135.0
     - 928.0
     - 37.2
     - 1533.9
     - 13.9
     - 8,253
     - 0
     - 22
   * - cpr_unwrap_large
     - ``msl_cpr_unwrap``
     - large
     - 6,432
     - 694.2
     - 729.1
     - 12.4
     - 1435.7
     - 7.0
     - 6,271
     - 0
     - 31
   * - cpr_cov_large
     - ``msl_cpr_cov``
     - large
     - 8,540
     - 1000.3
     - 419.6
     - 34.9
     - 1282.9
     - 15.9
     - 8,312
     - 0
     - 22
   * - cpr_product_large
     - ``msl_cpr_product``
     - large
     - 1,230
     - 139.6
     - 1033.1
     - 19.4
     - 1556.2
     - 17.1
     - 1,218
     - 0
     - 4
   * - regs_large
     - ``msl_regs``
     - large
     - 15,479
     - 2064.7
     - 753.5
     - 64.8
     - 1371.3
     - 22.8
     - 18,638
     - 0
     - 67
   * - regs_small
     - ``msl_regs``
     - small
     - 15,206
     - 2019.6
     - 536.7
     - 37.0
     - 1257.7
     - 15.5
     - 18,395
     - 0
     - 62

The rows from ``regs_apb`` to ``cordic_freq`` were laid out on the tree whose
RTL is that of the commit "Record the cordic_freq layout", ``regs_apb`` with the hold
buffer limit at 100% of its cells. The rows from ``tim_nco_small`` on were laid
out on a later tree, whose RTL includes the registered rounding constants of
the ring quartic, with the blocks list and scripts described here.
``freq_quartic`` is of the default parameter set, without ring windows. The
rows ``bfly_367d_de6d_s1`` and ``bfly_3f6b_f763_s1`` ran with two threads
(``PNR_CORES=2``), the others with one.
The rows ``cdc_cmul``, ``freq_pair`` and ``eq_tree_grad`` were laid out on the
tree of the last ``.ci/run``, whose RTL adds the equalizer rescale at
``TAG_PRE``, which none of the three holds. ``eq_tree_grad`` stopped at the
default hold buffer count in clock tree repair on its first attempt and
passes with ``MSL_HOLD_BUFFERS=100``, with two threads. ``monitor`` and
``fft_bfly_shift0`` were laid out with two threads on the tree before the
carrier-recovery refinement. The RTL of ``msl_fft_bfly`` has not changed
since, but the ``monitor`` row is of the monitor before its four pilot sums.
The seven rows from ``cpr_slicer`` to ``cpr_window_small`` were laid out on
an unchanged clone of the tree whose last commit is "Record the CI run of the
refined carrier recovery". Their routed-net counts and every area but that of
``cpr_slicer`` were not recorded, but every net with two or more pins was
routed. The five rows after them, from ``cpr_product_small`` to
``cpr_product_large``, were laid out on the same clone with two threads.

The last two rows are of commit 8cb052b, whose RTL of ``msl_regs`` includes
the seven registers of the pilot sums and the reset values of the estimator
and loop settings. They were laid out at the same time on one clone of that
commit, each with one thread and its own build folder:

```
make pnr PNR_BLOCKS=regs_large PNR_CORES=1 BUILD_DIR=build_rl
make pnr PNR_BLOCKS=regs_small PNR_CORES=1 BUILD_DIR=build_rs
```

Both passed. ``make pnr`` took 67 minutes for ``regs_large`` and 62 for
``regs_small``, the same as the flow's step times in the table, of which
detailed routing took 57 and 52.

Every routed net of these 42 layouts has its wire and none misses at either
corner. The hold margins are small, 2.8 to 64.8 ps. The pins of each module
are placed by the flow, not by its parent, so the wires between modules are
not covered.

The first attempt at ``seq_large``, at the default hold margin, routed every
net with no DRC violation but ended with -3.9 ps of hold slack at the slow
corner, on the reset removal check of a counter flop. It passes with the hold
margin given above.

These 42 rows were the passing layouts before the present series. The
lines that had none then are in the table of the present tree above or in its
list of misses.

``cordic_cpr`` is laid out at the 31-bit width of the window sums that the
carrier recovery now feeds its CORDIC. An earlier layout of its 28-bit
inputs passed with 5,322 cells, 698.7 um2, setup slacks of 1082.6 ps (slow)
and 1626.1 ps (fast), hold slacks of 19.3 ps and 16.4 ps, 5,127 routed nets
and no DRC violation in 75 minutes.

The tied butterflies carry the twiddles that missed before the product split,
not the present worst one.

Earlier shell layouts
~~~~~~~~~~~~~~~~~~~~~

The first shells gave every lane pin bit a port of its own, also where one net
fed many lanes. The two layouts below are of those netlists, laid out one at a
time with two threads on a clone of the commit that added the shells. They
were not run again after the change to one port per net, which changes the
pins of both (3,798 to 3,790 ports of ``top_shell``, 4,688 to 4,664 of
``ingest_shell``).

```
make pnr PNR_BLOCKS="top_shell" PNR_JOBS=1 PNR_CORES=2 BUILD_DIR=build/shell_pnr
```

Cells are counted after the flow, which adds port buffers, tie cells and
repair buffers to the netlist of ``shell.py``. Minutes are the flow's step
times on a machine shared with other layouts.

.. list-table::
   :header-rows: 1

   * - Layout
     - Module
     - Build
     - Cells
     - Area (um2)
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Routed nets
     - DRC
     - Minutes
   * - top_shell
     - ``msl_top``
     - p32
     - 227
     - 317.6
     - 1605.7
     - 7.8
     - 1786.9
     - 3.6
     - 4,093
     - 0
     - 36
   * - ingest_shell
     - ``msl_ingest``
     - p32
     - 466
     - 550.7
     - 1714.9
     - 7.8
     - 1876.6
     - 3.6
     - 5,446
     - 0
     - 51

Both pass. Every net with two or more pins is routed, and the slacks are
taken from the routed parasitics as for every other line. The first attempt at
``top_shell`` kept the lane clock pins as ports. The flow then buffered the
clock net at those ports, CTS skipped the net, and the routed layout missed
hold at the fast corner by 2.8 ps, from ``rst_n`` to a flop on the unbuffered
clock. Since then the clock pins are dropped, as described above.

``timing_shell`` routed every net of that netlist, but its report step was
stopped by the out-of-memory killer at 7.9 GB while other layouts shared the
machine, so it has no signoff figures.
