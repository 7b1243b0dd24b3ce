Verification plan
=================

Every unit is checked against one transaction-level, bit-exact C model
(``dv/model/``) that was written from the unit documents without reading the
RTL. A testbench calls the model over DPI once per clock with the unit's input
ports and compares every output port in every cycle. The channel generator in
``dv/channel/`` produces framed, shaped and impaired ADC samples for the
top-level testbench in ``dv/top/``. Each testbench starts from random flop
values, runs with the bound assertions of ``dv/sva/`` enabled, has a cycle
watchdog and ends with one ``TEST PASSED`` or ``TEST FAILED`` line.

The tests are listed in two files. ``dv/tests.list`` holds the CI tier, which
``make test`` runs. ``dv/long_tests.list`` holds the rest, and ``make regress``
runs both lists in one run. ``make sim TEST="name ..."`` runs the named tests
from either list. A test named
in ``dv/known_failures.list`` still runs, and its result is reported, but it
does not fail the regression. Each such test is in the README known issues,
and its measurements are in Known failures in detail.

Simulation build
----------------

Verilator flattens a design before it writes C++, and the full-width builds
contain tens of thousands of copies of a few modules. The testbenches are
therefore built with hierarchical verilation. ``dv/verilator/hier.vlt`` names
the modules that are compiled once as separate blocks: the dispersion
multiplier, the equalizer gradient, the PCPE estimator, and the demapper,
slicer, frequency and interpolator lanes. The RTL is unchanged by this, and so
is every check.

The FFT cores are compiled separately in another way. Verilator 5.052 builds a
parameterized hierarchical block but does not match it to its instances, so it
would still compile every core flat into the parent. ``dv/run_tests.sh``
therefore compiles the forward and inverse core of each build once per run as
two Verilator libraries (``--lib-create``), with the butterfly checker bound
inside. Every testbench that holds the FFT links them through
``dv/verilator/msl_fft_core_stub.sv`` in place of ``rtl/cdc/msl_fft_core.v``.
The libraries are compiled at ``-O1`` when the build's top-level testbench is
in the run, and at ``-O0`` otherwise. The checker's run inside the library was
shown with a deliberate checker bug on a copy of the tree: ``fft_p32`` stopped
in cycle 129 on ``a_no_saturation`` in the library's butterfly.

Verilator applies a ``bind`` both inside a hierarchical block and to the stub
that stands for it in the parent, where the block's internal signals are
undriven. A module that a checker binds to is therefore never a hierarchical
block itself, and its checker runs in the block that contains it. This was
shown with a deliberate test bug on a copy of the tree, never on the product.
``msl_cpr_gated_reg.v`` was changed to load a bit only while its mask bit is
set, so a bit that was set before the mask cleared it stays set. The register
sits in ``msl_cpr_cov`` inside the separately compiled PCPE estimator.
``cpr_random_p32`` then stopped in cycle 15, before any output comparison, on
``a_masked_zero`` in
``tb_cpr.dut.u_est_y.msl_cpr_est.g_lane[0].u_cov.u_z_im_s3``.

``dv/run_tests.sh`` groups the tests by testbench build, starts the top-level
and widest builds first, runs up to half as many builds side by side as there
are jobs (two compile jobs each, at least two builds, and twice that for a
top-level build), and runs each build's tests as soon as it is ready, half as
many at a time as there are jobs, or as many as the build had compile jobs
where that is more. Verilator verilates the hierarchical blocks one after another before
the C++ build starts, because with ``-j`` its make rules can verilate one block
twice at the same time and leave a partial block library (a link failure of
``tb_cpr`` was traced to this). The cycle code of the unit testbenches is compiled at ``-O0``. A build's
top-level testbench and its FFT libraries are compiled at ``-O1`` when the
lists of the run hold at least three top-level runs of that build (a test
that lists several phases counts once per phase), and at
``-O0`` otherwise, so ``make test`` builds the small ``tb_top`` at ``-O0`` and
``make regress`` builds it at ``-O1``. At ``-O0`` the small ``tb_top`` took 410
processor seconds against 1,073, and ``top_e2e_small`` took 306 s against 93 s
on the same loaded machine. The choice follows the lists and not the selected
tests, so a mutant copy, which runs one test of ``dv/tests.list``, compiles its
FFT libraries as ``make test`` did and takes them from ccache. A mutant that
changes the FFT cores (``msl_fft_core``, ``msl_fft_stage`` or
``msl_fft_bfly``) has its copy's FFT libraries compiled at ``-O0``, because
they miss ccache anyway and its unit test runs for seconds.

Each run is limited to 1,500 processor seconds (``--timeout``) and to four
times that in wall time, so a loaded machine slows a run without failing it.
The runner reports the wall time, peak memory and processor time of every
build and run, and the processor time of all builds and of all runs. The CI
tier holds 44 tests. The large build's reset and backpressure checks run as
one test, ``top_reset_bus_backpressure_reset_core_large``, which locks once
and then runs three phases on the same stream in the order of its ``+test``
list: a bus reset with a commit pending, TREADY low for one cycle, for a
burst of 7 cycles and at TLAST, and a core reset followed by a relock from
cold start. Each phase makes every check of its own test, counted from the
start of the phase, and the log marks its start and its pass. A large
top-level run spends about 15,100 of its cycles in the cold start, so the
shared lock saves two cold starts. The three tests also run one by one
(``top_reset_bus_large``, ``top_backpressure_large`` and
``top_reset_core_large``) in ``make regress``. ``model_rx_accuracy`` runs in ``make regress`` only, and
``demap_large`` runs 1,000 random blocks after its directed sections, while
``demap_long_large`` in the long list runs 3,000.

A clean ``.ci/run`` pinned to two cores (``taskset -c 0,1``, so ``nproc``
gives 2) passed on the tree whose last commit is "Merge the CI cuts: one
large run for the reset and backpressure phases, and FFT libraries at -O0 in
mutant copies that change them", with an empty home directory. The other six
cores of the machine ran other work at a load of 18 to 31 throughout. It took
1 h 37 min 22 s of wall time and 10,808 processor seconds (10,179 user and
629 system), with 4.5 GB in the largest process. ``make test`` (``JOBS=2``)
passed 34 tests with ``top_monitor_p32`` as its one listed failure, with
5,795 processor seconds of builds and 2,921 of runs, and ``make mutants``
killed 24 rows and found 6 equivalent in 992 processor seconds. Lint,
elaboration and the five proofs of that tree took the remaining 1,100 or
so. The budget is 11,000 processor seconds and 100 minutes on 2 cores, and
the run is within both, by 192 s and by 2 min 38 s. The commit-chain proof
and its checker came after this run, and ``make formal`` and the eleven
top-level tests of the CI tier were run again with them and passed. No
8-core run of this tree was made. The last 8-core run, of the tree before
the CI cuts, passed in 43 min 31 s with 11,177 processor seconds on an
otherwise idle machine.
A clean ``.ci/run`` on 8 cores, with an empty home directory, of the tree
whose last commit is "State the drift transient of a KC change while
tracking" took 24 min 21 s of wall time and 4,661 processor seconds (4,274
user and 387 system), with 4.47 GB in the largest process, while one other
8-core testbench build ran beside it. ``make test`` passed 36 tests with
``top_monitor_p32`` as its one listed failure, with 2,568 processor seconds
of builds and 1,043 of runs, and 52% of the compiler calls of the run hit the
object cache that the run fills itself. The butterfly checker of one folded
bit accounts for most of the drop in run time. ``make mutants`` killed 23
rows and found 6 equivalent, and failed on m13, whose line the tap-bank
timing fix removed. That row has left the table, and m31 and m32 were drawn
in its place (``dv/mutants/draw.sh 2 marsala-tap-bank-redraw``). Both are
killed: m31 (``msl_regs_apb``, the APB request held low) by
``ctrl_random_p32`` with PREADY stuck low, and m32 (``msl_demap_llr``, the
column of a label) by ``demap_p32`` with ``a_lanes_same_setting`` of
``msl_demap_setting_chk``. ``demap_p32`` joined the CI tier for m32. No
two-core run of this tree was made, so the 100-minute figure on 2 cores is
not measured again. The processor time is 42% of the budget of 11,000.

With coverage in ``make test``, a clean ``.ci/run`` on 8 cores with an empty
home directory, of the tree whose last commit is "Judge saturation at a bank
swap by the blocks around the swap block", passed in 39 min 6 s of wall time
and 7,745 processor seconds (7,120 user and 625 system), with 7.3 GB in the
largest process. A ``make regress``, two layouts and a P = 32 coverage build
ran beside it, at a load of 7 to 13. ``make test`` passed 43 of its 44 tests
with ``top_monitor_p32`` as its one listed failure, with 4,406 processor
seconds of builds and 1,550 of runs, and met the coverage target (see
Coverage). ``make mutants`` killed 25 rows and found 6 equivalent in 1,158
processor seconds, with the copies built with coverage. The processor time
is 70% of the budget of 11,000. No two-core run of this tree was made, so
its wall time on 2 cores is not measured. Half the processor time would be
65 minutes.
The build table below comes from an earlier 8-core run of the tier on a
partly loaded machine, with the small ``tb_top`` still at ``-O1``.

.. list-table:: Testbench builds of one ``.ci/run`` (``make test``)
   :header-rows: 1

   * - Testbench
     - Build
     - Wall time (s)
     - Processor time (s)
     - Peak memory (MB)
   * - ``tb_top``
     - large
     - 839
     - 1,636
     - 1,739
   * - ``tb_top``
     - small
     - 680
     - 1,073
     - 1,677
   * - ``tb_top``
     - P = 32
     - 644
     - 990
     - 1,667
   * - ``tb_fft``
     - large
     - 17
     - 17
     - 187
   * - ``tb_cdc``
     - large
     - 75
     - 96
     - 345
   * - ``tb_cdc_ted``
     - large
     - 52
     - 76
     - 328
   * - ``tb_ctrl``
     - large
     - 25
     - 41
     - 424
   * - ``tb_reset``
     - large
     - 5
     - 5
     - 173
   * - ``tb_demap``
     - large
     - 41
     - 64
     - 389
   * - ``tb_frame``
     - small
     - 49
     - 78
     - 383
   * - ``tb_fft``
     - P = 32
     - 25
     - 41
     - 303
   * - ``tb_equalizer``
     - P = 32
     - 92
     - 119
     - 812
   * - ``tb_cdc``
     - P = 32
     - 32
     - 47
     - 312
   * - ``tb_ctrl``
     - P = 32
     - 22
     - 38
     - 424
   * - ``tb_ingest``
     - P = 32
     - 41
     - 52
     - 308
   * - ``tb_freq``
     - P = 32
     - 92
     - 102
     - 1,485
   * - ``tb_timing``
     - P = 32
     - 42
     - 40
     - 304
   * - ``tb_model``
     - P = 32
     - 26
     - 28
     - 308
   * - ``tb_model_symbol``
     - P = 32
     - 18
     - 22
     - 308
   * - ``tb_frame``
     - P = 32
     - 35
     - 60
     - 438
   * - ``tb_cpr``
     - P = 32
     - 173
     - 217
     - 4,361
   * - ``tb_model_rx``
     - P = 32
     - 5
     - 5
     - 154
   * - ``tb_ram``
     - P = 32 with macros
     - 7
     - 5
     - 196
   * - ``tb_acquire``
     - P = 32
     - 5
     - 5
     - 154
   * - FFT libraries
     - large
     - 235
     - 598
     - 681
   * - FFT libraries
     - P = 32
     - 60
     - 163
     - 309
   * - FFT libraries
     - small
     - 104
     - 274
     - 320

A top-level QPSK run from cold start simulates about 9,300 cycles at
P = 32 in 28 s, 11,000 cycles in the small build in 58 s and 15,200 cycles in
the large build in 202 s.

Regression
----------

``make regress JOBS=5`` ran to the end on the tree whose last commit is
"Register the coarse pair operands after their stage select", with
``PYTHON=/usr/bin/python3``, on an 8-core machine shared with synthesis
runs, a gate-level run and a ``.ci/run``. It took 1 h 48 min 36 s of wall
time and 22,537 processor seconds (22,261 user and 277 system), 4,616 of
them in testbench builds. Of the 349 tests, 330 passed and 19 failed, and
every failure is in ``dv/known_failures.list``. The listed
``top_reconfig_minus_small`` passed. The present tree differs from that run
in the equalizer, whose centre taps are registered before the pin
determinant products with the turn pipe one stage shorter. That change keeps
every cycle count, the 24 ``eq_*`` tests passed on it in every build, the
CI tier ran on it (CI budget and coverage), and ``make sim`` passed the 21
top-level tests ``top_e2e_*``, ``top_fmt_qam64_*``,
``top_loops_converge_*`` and ``top_taps_*`` on it, but the whole regression
was not run on it again.

In the table, a test of ``dv/known_failures.list`` is marked listed, and the
times are those of the simulation alone.

.. list-table:: Tests of the last complete ``make regress``
   :header-rows: 1

   * - Test
     - Build
     - Result
     - Wall time (s)
     - Processor time (s)
   * - ``fft_large``
     - large
     - PASS
     - 1
     - 1
   * - ``fft_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``ctrl_regs``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_random_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``ctrl_steps_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``ingest_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_random_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``eq_snap_p32``
     - P = 32
     - PASS
     - 3
     - 3
   * - ``eq_random_p32``
     - P = 32
     - PASS
     - 12
     - 12
   * - ``timing_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``model_self_test``
     - P = 32
     - PASS
     - 11
     - 11
   * - ``model_symbol_self_test``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``top_e2e_small``
     - small
     - PASS
     - 36
     - 36
   * - ``top_e2e_large``
     - large
     - PASS
     - 142
     - 140
   * - ``frame_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``frame_small``
     - small
     - PASS
     - 2
     - 2
   * - ``cpr_random_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``cpr_limit_exact_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``cpr_refine_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``cpr_bias_p32``
     - P = 32
     - PASS
     - 17
     - 17
   * - ``cpr_slip_p32``
     - P = 32
     - PASS
     - 10
     - 10
   * - ``cpr_dropout_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``reset_sync``
     - large
     - PASS
     - 0
     - 0
   * - ``cdc_large``
     - large
     - PASS
     - 13
     - 13
   * - ``cdc_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``cdc_ted_large``
     - large
     - PASS
     - 18
     - 18
   * - ``top_regs_p32``
     - P = 32
     - PASS
     - 31
     - 31
   * - ``top_monitor_p32``
     - P = 32
     - PASS
     - 83
     - 83
   * - ``demap_large``
     - large
     - PASS
     - 69
     - 69
   * - ``ram_macro``
     - p32_macros
     - PASS
     - 0
     - 0
   * - ``acquire_large``
     - P = 32
     - PASS
     - 30
     - 30
   * - ``top_reset_bus_backpressure_reset_core_large``
     - large
     - PASS
     - 284
     - 282
   * - ``top_fmt_qpsk_p32``
     - P = 32
     - PASS
     - 23
     - 23
   * - ``top_acquire_small``
     - small
     - PASS
     - 44
     - 44
   * - ``top_acquire_burst_p32``
     - P = 32
     - FAIL, listed
     - 18
     - 18
   * - ``top_slips_p32``
     - P = 32
     - PASS
     - 16
     - 16
   * - ``top_slip_switch_p32``
     - P = 32
     - PASS
     - 17
     - 17
   * - ``top_loops_exchanged_p32``
     - P = 32
     - PASS
     - 14
     - 14
   * - ``top_reconfig_p32``
     - P = 32
     - PASS
     - 44
     - 44
   * - ``top_reconfig_half_p32``
     - P = 32
     - PASS
     - 46
     - 46
   * - ``freq_steps_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_drift_p32``
     - P = 32
     - PASS
     - 4
     - 4
   * - ``freq_dropout_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``eq_pin_p32``
     - P = 32
     - PASS
     - 6
     - 6
   * - ``eq_gain_p32``
     - P = 32
     - PASS
     - 3
     - 3
   * - ``demap_p32``
     - P = 32
     - PASS
     - 37
     - 37
   * - ``ctrl_meet``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_step_write``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_reset_commit``
     - large
     - PASS
     - 0
     - 0
   * - ``freq_relock_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_short_exit_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_tainted_pull_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_tainted_pull_mid_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``top_live_unshaped_start_qam16_p32``
     - P = 32
     - PASS
     - 46
     - 46
   * - ``top_live_unshaped_start_qpsk_p32``
     - P = 32
     - PASS
     - 15
     - 15
   * - ``fft_small``
     - small
     - PASS
     - 0
     - 0
   * - ``ctrl_commit``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_cd_bank``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_cold``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_random``
     - large
     - PASS
     - 1
     - 1
   * - ``ctrl_regs_small``
     - small
     - PASS
     - 1
     - 1
   * - ``ctrl_commit_small``
     - small
     - PASS
     - 0
     - 0
   * - ``ctrl_monitor``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_reset_core``
     - large
     - PASS
     - 0
     - 0
   * - ``ctrl_reset_bus``
     - large
     - PASS
     - 0
     - 0
   * - ``ingest_small``
     - small
     - PASS
     - 0
     - 0
   * - ``ingest_large``
     - large
     - PASS
     - 1
     - 1
   * - ``freq_coarse_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_coarse_edge_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``freq_coarse_qam16_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_coarse_qam32_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_coarse_qam64_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_coarse_qam32_low_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_coarse_qam64_high_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_track_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``freq_coarse_large``
     - large
     - PASS
     - 0
     - 0
   * - ``freq_track_large``
     - large
     - PASS
     - 2
     - 2
   * - ``freq_random_large``
     - large
     - PASS
     - 6
     - 6
   * - ``freq_coarse_small``
     - small
     - PASS
     - 0
     - 0
   * - ``freq_track_small``
     - small
     - PASS
     - 1
     - 1
   * - ``freq_random_small``
     - small
     - PASS
     - 3
     - 3
   * - ``freq_coarse_qpsk_zero_large``
     - large
     - PASS
     - 1
     - 1
   * - ``freq_coarse_qpsk_plus_large``
     - large
     - PASS
     - 0
     - 0
   * - ``freq_coarse_qam16_minus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam16_zero_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam16_plus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam32_minus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam32_zero_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam32_plus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam64_minus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam64_zero_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qam64_plus_large``
     - large
     - PASS
     - 4
     - 4
   * - ``freq_coarse_qpsk_minus_small``
     - small
     - PASS
     - 0
     - 0
   * - ``freq_coarse_qpsk_zero_small``
     - small
     - PASS
     - 0
     - 0
   * - ``freq_coarse_qam16_minus_small``
     - small
     - PASS
     - 2
     - 2
   * - ``freq_coarse_qam16_zero_small``
     - small
     - PASS
     - 2
     - 2
   * - ``freq_coarse_qam16_plus_small``
     - small
     - PASS
     - 2
     - 2
   * - ``freq_coarse_qam32_minus_small``
     - small
     - PASS
     - 2
     - 2
   * - ``freq_coarse_qam32_zero_small``
     - small
     - PASS
     - 2
     - 2
   * - ``freq_coarse_qam32_plus_small``
     - small
     - PASS
     - 2
     - 2
   * - ``eq_spike_p32``
     - P = 32
     - PASS
     - 3
     - 3
   * - ``eq_cma_p32``
     - P = 32
     - PASS
     - 12
     - 12
   * - ``eq_dd_p32``
     - P = 32
     - PASS
     - 3
     - 3
   * - ``eq_rings_p32``
     - P = 32
     - PASS
     - 4
     - 4
   * - ``eq_spike_small``
     - small
     - PASS
     - 4
     - 4
   * - ``eq_snap_small``
     - small
     - PASS
     - 4
     - 4
   * - ``eq_cma_small``
     - small
     - PASS
     - 15
     - 15
   * - ``eq_dd_small``
     - small
     - PASS
     - 4
     - 4
   * - ``eq_random_small``
     - small
     - PASS
     - 15
     - 15
   * - ``eq_rings_small``
     - small
     - PASS
     - 5
     - 5
   * - ``eq_spike_large``
     - large
     - PASS
     - 10
     - 10
   * - ``eq_snap_large``
     - large
     - PASS
     - 10
     - 10
   * - ``eq_cma_large``
     - large
     - PASS
     - 41
     - 41
   * - ``eq_dd_large``
     - large
     - PASS
     - 10
     - 10
   * - ``eq_random_large``
     - large
     - PASS
     - 41
     - 41
   * - ``eq_rings_large``
     - large
     - PASS
     - 14
     - 14
   * - ``timing_small``
     - small
     - PASS
     - 1
     - 1
   * - ``timing_large``
     - large
     - PASS
     - 2
     - 2
   * - ``model_cpr_accuracy``
     - P = 32
     - PASS
     - 26
     - 26
   * - ``top_e2e_p32``
     - P = 32
     - PASS
     - 13
     - 13
   * - ``top_reset_core_p32``
     - P = 32
     - PASS
     - 26
     - 26
   * - ``top_reset_bus_p32``
     - P = 32
     - PASS
     - 13
     - 13
   * - ``top_backpressure_p32``
     - P = 32
     - PASS
     - 14
     - 14
   * - ``frame_large``
     - large
     - PASS
     - 2
     - 2
   * - ``cpr_sweep_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``cpr_limit_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``cpr_window_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``cpr_sweep_large``
     - large
     - PASS
     - 2
     - 2
   * - ``cpr_limit_large``
     - large
     - PASS
     - 0
     - 0
   * - ``cpr_window_large``
     - large
     - PASS
     - 0
     - 0
   * - ``cpr_random_large``
     - large
     - PASS
     - 10
     - 10
   * - ``cpr_sweep_small``
     - small
     - PASS
     - 1
     - 1
   * - ``cpr_limit_small``
     - small
     - PASS
     - 0
     - 0
   * - ``cpr_window_small``
     - small
     - PASS
     - 0
     - 0
   * - ``cpr_random_small``
     - small
     - PASS
     - 4
     - 4
   * - ``demap_small``
     - small
     - PASS
     - 23
     - 23
   * - ``demap_long_large``
     - large
     - PASS
     - 110
     - 110
   * - ``ingest_p32_seed2``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``timing_p32_seed2``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``cdc_small``
     - small
     - PASS
     - 3
     - 3
   * - ``cdc_p32_b``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``cdc_ted_small``
     - small
     - PASS
     - 5
     - 5
   * - ``frame_slips_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``frame_slips_small``
     - small
     - PASS
     - 0
     - 0
   * - ``frame_slips_large``
     - large
     - PASS
     - 1
     - 1
   * - ``cpr_pairs_p32``
     - P = 32
     - PASS
     - 2
     - 2
   * - ``cpr_pairs_small``
     - small
     - PASS
     - 2
     - 2
   * - ``cpr_pairs_large``
     - large
     - PASS
     - 3
     - 3
   * - ``frame_switch_p32``
     - P = 32
     - PASS
     - 1
     - 1
   * - ``frame_switch_small``
     - small
     - PASS
     - 1
     - 1
   * - ``frame_switch_large``
     - large
     - PASS
     - 1
     - 1
   * - ``acquire_small``
     - P = 32
     - PASS
     - 15
     - 15
   * - ``ctrl_cold_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``ctrl_cold_small``
     - small
     - PASS
     - 0
     - 0
   * - ``acquire_range_large``
     - P = 32
     - PASS
     - 41
     - 41
   * - ``acquire_range_small``
     - P = 32
     - PASS
     - 21
     - 21
   * - ``acquire_exchanged_large``
     - P = 32
     - PASS
     - 34
     - 34
   * - ``acquire_exchanged_small``
     - P = 32
     - PASS
     - 16
     - 16
   * - ``top_fmt_qam16_p32``
     - P = 32
     - PASS
     - 19
     - 19
   * - ``top_fmt_qam32_p32``
     - P = 32
     - PASS
     - 27
     - 26
   * - ``top_fmt_qam64_p32``
     - P = 32
     - PASS
     - 23
     - 23
   * - ``cpr_reset_p32``
     - P = 32
     - PASS
     - 4
     - 4
   * - ``cpr_reset_small``
     - small
     - PASS
     - 6
     - 6
   * - ``cpr_reset_large``
     - large
     - PASS
     - 13
     - 13
   * - ``top_acquire_large``
     - large
     - PASS
     - 125
     - 124
   * - ``top_fmt_qpsk_small``
     - small
     - PASS
     - 48
     - 48
   * - ``top_fmt_qam16_small``
     - small
     - PASS
     - 50
     - 49
   * - ``top_fmt_qam32_small``
     - small
     - FAIL, listed
     - 58
     - 58
   * - ``top_fmt_qpsk_large``
     - large
     - PASS
     - 178
     - 178
   * - ``top_fmt_qam16_large``
     - large
     - PASS
     - 180
     - 180
   * - ``top_fmt_qam32_large``
     - large
     - FAIL, listed
     - 151
     - 151
   * - ``top_fmt_qam64_large``
     - large
     - PASS
     - 200
     - 200
   * - ``top_regs_small``
     - small
     - PASS
     - 61
     - 61
   * - ``top_monitor_small``
     - small
     - PASS
     - 103
     - 101
   * - ``top_regs_large``
     - large
     - PASS
     - 238
     - 238
   * - ``top_monitor_large``
     - large
     - PASS
     - 321
     - 319
   * - ``top_slips_small``
     - small
     - PASS
     - 40
     - 39
   * - ``top_slip_switch_small``
     - small
     - PASS
     - 39
     - 39
   * - ``top_slips_large``
     - large
     - PASS
     - 142
     - 141
   * - ``top_slip_switch_large``
     - large
     - PASS
     - 176
     - 175
   * - ``cpr_limit_exact_small``
     - small
     - PASS
     - 0
     - 0
   * - ``cpr_limit_exact_large``
     - large
     - PASS
     - 0
     - 0
   * - ``top_loops_converge_p32``
     - P = 32
     - PASS
     - 95
     - 94
   * - ``top_loops_signal_p32``
     - P = 32
     - PASS
     - 21
     - 21
   * - ``top_loops_frame_p32``
     - P = 32
     - PASS
     - 15
     - 15
   * - ``top_loops_range_p32``
     - P = 32
     - PASS
     - 26
     - 26
   * - ``top_loops_slip_p32``
     - P = 32
     - PASS
     - 19
     - 18
   * - ``top_loops_ingest_p32``
     - P = 32
     - PASS
     - 15
     - 15
   * - ``top_loops_converge_small``
     - small
     - PASS
     - 221
     - 221
   * - ``top_loops_exchanged_small``
     - small
     - PASS
     - 36
     - 36
   * - ``top_loops_converge_large``
     - large
     - PASS
     - 770
     - 757
   * - ``top_loops_hold_qpsk_p32``
     - P = 32
     - PASS
     - 44
     - 44
   * - ``top_loops_hold_qpsk_small``
     - small
     - PASS
     - 98
     - 97
   * - ``top_reconfig_small``
     - small
     - PASS
     - 78
     - 78
   * - ``top_reconfig_plus_small``
     - small
     - PASS
     - 67
     - 67
   * - ``top_reconfig_minus_small``
     - small
     - PASS, listed
     - 67
     - 67
   * - ``top_reconfig_large``
     - large
     - PASS
     - 286
     - 282
   * - ``top_reconfig_plus_large``
     - large
     - PASS
     - 261
     - 253
   * - ``top_reconfig_minus_large``
     - large
     - PASS
     - 242
     - 242
   * - ``top_reconfig_half_plus_p32``
     - P = 32
     - FAIL, listed
     - 89
     - 88
   * - ``top_reconfig_half_minus_p32``
     - P = 32
     - FAIL, listed
     - 88
     - 87
   * - ``top_reconfig_half_edge_plus_p32``
     - P = 32
     - PASS
     - 33
     - 33
   * - ``top_reconfig_half_edge_minus_p32``
     - P = 32
     - PASS
     - 32
     - 32
   * - ``top_reconfig_half_small``
     - small
     - PASS
     - 73
     - 73
   * - ``top_reconfig_half_plus_small``
     - small
     - PASS
     - 61
     - 61
   * - ``top_reconfig_half_minus_small``
     - small
     - PASS
     - 65
     - 65
   * - ``top_reconfig_half_large``
     - large
     - PASS
     - 266
     - 266
   * - ``top_reconfig_half_plus_large``
     - large
     - PASS
     - 240
     - 240
   * - ``top_reconfig_half_minus_large``
     - large
     - PASS
     - 238
     - 238
   * - ``top_acquire_minus_large``
     - large
     - PASS
     - 130
     - 130
   * - ``top_acquire_zero_large``
     - large
     - PASS
     - 131
     - 129
   * - ``top_acquire_clock_minus_large``
     - large
     - PASS
     - 119
     - 118
   * - ``top_acquire_clock_plus_large``
     - large
     - PASS
     - 119
     - 119
   * - ``top_acquire_minus_small``
     - small
     - PASS
     - 45
     - 45
   * - ``top_acquire_zero_small``
     - small
     - PASS
     - 46
     - 46
   * - ``top_acquire_clock_minus_small``
     - small
     - PASS
     - 40
     - 40
   * - ``top_acquire_clock_plus_small``
     - small
     - PASS
     - 42
     - 42
   * - ``top_acquire_plus_large``
     - large
     - PASS
     - 128
     - 128
   * - ``top_acquire_plus_small``
     - small
     - PASS
     - 49
     - 49
   * - ``top_loops_cd_edge_p32``
     - P = 32
     - PASS
     - 16
     - 16
   * - ``top_loops_signal_small``
     - small
     - PASS
     - 65
     - 65
   * - ``top_loops_frame_small``
     - small
     - PASS
     - 45
     - 45
   * - ``top_loops_range_small``
     - small
     - PASS
     - 67
     - 67
   * - ``top_loops_slip_small``
     - small
     - PASS
     - 47
     - 47
   * - ``top_loops_ingest_small``
     - small
     - PASS
     - 44
     - 44
   * - ``top_loops_cd_edge_small``
     - small
     - PASS
     - 49
     - 49
   * - ``top_loops_exchanged_large``
     - large
     - PASS
     - 114
     - 114
   * - ``top_loops_signal_large``
     - large
     - PASS
     - 185
     - 185
   * - ``top_loops_frame_large``
     - large
     - PASS
     - 132
     - 132
   * - ``top_loops_range_large``
     - large
     - PASS
     - 266
     - 265
   * - ``top_loops_slip_large``
     - large
     - PASS
     - 138
     - 138
   * - ``top_loops_ingest_large``
     - large
     - PASS
     - 134
     - 134
   * - ``top_loops_cd_edge_large``
     - large
     - PASS
     - 129
     - 129
   * - ``top_reconfig_residual2_p32``
     - P = 32
     - FAIL, listed
     - 26
     - 26
   * - ``top_reconfig_residual4_p32``
     - P = 32
     - FAIL, listed
     - 45
     - 45
   * - ``top_switch_qpsk_qam16_p32``
     - P = 32
     - PASS
     - 22
     - 22
   * - ``top_switch_qpsk_qam32_p32``
     - P = 32
     - PASS
     - 21
     - 21
   * - ``top_switch_qpsk_qam64_p32``
     - P = 32
     - PASS
     - 22
     - 22
   * - ``top_switch_qam16_qpsk_p32``
     - P = 32
     - PASS
     - 28
     - 28
   * - ``top_switch_qam16_qam32_p32``
     - P = 32
     - PASS
     - 30
     - 30
   * - ``top_switch_qam16_qam64_p32``
     - P = 32
     - PASS
     - 29
     - 29
   * - ``top_switch_qam32_qpsk_p32``
     - P = 32
     - PASS
     - 28
     - 28
   * - ``top_switch_qam32_qam16_p32``
     - P = 32
     - PASS
     - 28
     - 28
   * - ``top_switch_qam32_qam64_p32``
     - P = 32
     - PASS
     - 31
     - 31
   * - ``top_switch_qam64_qpsk_p32``
     - P = 32
     - PASS
     - 29
     - 29
   * - ``top_switch_qam64_qam16_p32``
     - P = 32
     - PASS
     - 29
     - 29
   * - ``top_switch_qam64_qam32_p32``
     - P = 32
     - PASS
     - 29
     - 29
   * - ``top_switch_slip_p32``
     - P = 32
     - PASS
     - 22
     - 22
   * - ``top_switch_qpsk_qam16_small``
     - small
     - PASS
     - 53
     - 53
   * - ``top_switch_qpsk_qam32_small``
     - small
     - PASS
     - 48
     - 48
   * - ``top_switch_qam16_qpsk_small``
     - small
     - PASS
     - 52
     - 52
   * - ``top_switch_qam16_qam32_small``
     - small
     - PASS
     - 53
     - 53
   * - ``top_switch_qam32_qpsk_small``
     - small
     - PASS
     - 50
     - 50
   * - ``top_switch_qam32_qam16_small``
     - small
     - PASS
     - 47
     - 46
   * - ``top_switch_slip_small``
     - small
     - PASS
     - 32
     - 31
   * - ``top_switch_qpsk_qam16_large``
     - large
     - PASS
     - 155
     - 155
   * - ``top_switch_qpsk_qam32_large``
     - large
     - PASS
     - 148
     - 148
   * - ``top_switch_qpsk_qam64_large``
     - large
     - PASS
     - 150
     - 150
   * - ``top_switch_qam16_qpsk_large``
     - large
     - PASS
     - 157
     - 157
   * - ``top_switch_qam16_qam32_large``
     - large
     - PASS
     - 154
     - 154
   * - ``top_switch_qam16_qam64_large``
     - large
     - PASS
     - 151
     - 151
   * - ``top_switch_qam32_qpsk_large``
     - large
     - PASS
     - 151
     - 151
   * - ``top_switch_qam32_qam16_large``
     - large
     - PASS
     - 147
     - 147
   * - ``top_switch_qam32_qam64_large``
     - large
     - PASS
     - 147
     - 147
   * - ``top_switch_qam64_qpsk_large``
     - large
     - PASS
     - 147
     - 147
   * - ``top_switch_qam64_qam16_large``
     - large
     - PASS
     - 147
     - 147
   * - ``top_switch_qam64_qam32_large``
     - large
     - PASS
     - 159
     - 157
   * - ``top_switch_slip_large``
     - large
     - PASS
     - 153
     - 149
   * - ``top_acquire_qam16_p32``
     - P = 32
     - PASS
     - 18
     - 18
   * - ``top_acquire_qam32_p32``
     - P = 32
     - PASS
     - 25
     - 25
   * - ``top_acquire_qam64_p32``
     - P = 32
     - PASS
     - 19
     - 19
   * - ``top_acquire_qam16_small``
     - small
     - PASS
     - 28
     - 27
   * - ``top_acquire_qam32_small``
     - small
     - PASS
     - 45
     - 45
   * - ``top_acquire_qam16_large``
     - large
     - PASS
     - 109
     - 106
   * - ``top_acquire_qam32_large``
     - large
     - FAIL, listed
     - 136
     - 133
   * - ``top_acquire_qam64_large``
     - large
     - PASS
     - 130
     - 125
   * - ``top_acquire_burst_small``
     - small
     - FAIL, listed
     - 36
     - 36
   * - ``top_taps_p32``
     - P = 32
     - PASS
     - 70
     - 69
   * - ``top_taps_small``
     - small
     - PASS
     - 124
     - 122
   * - ``top_taps_large``
     - large
     - PASS
     - 256
     - 251
   * - ``top_taps_ybias_p32``
     - P = 32
     - PASS
     - 71
     - 70
   * - ``top_taps_yramp_p32``
     - P = 32
     - PASS
     - 77
     - 77
   * - ``top_taps_yramp_edge_p32``
     - P = 32
     - PASS
     - 74
     - 74
   * - ``top_taps_ybias_small``
     - small
     - PASS
     - 118
     - 117
   * - ``top_taps_yramp_small``
     - small
     - PASS
     - 120
     - 119
   * - ``top_taps_yramp_edge_small``
     - small
     - PASS
     - 119
     - 118
   * - ``top_taps_ybias_large``
     - large
     - PASS
     - 237
     - 236
   * - ``top_taps_yramp_large``
     - large
     - PASS
     - 221
     - 221
   * - ``top_taps_yramp_edge_large``
     - large
     - PASS
     - 240
     - 240
   * - ``freq_steps_small``
     - small
     - PASS
     - 2
     - 1
   * - ``freq_steps_large``
     - large
     - PASS
     - 3
     - 3
   * - ``freq_drift_small``
     - small
     - PASS
     - 7
     - 7
   * - ``freq_drift_large``
     - large
     - PASS
     - 13
     - 13
   * - ``freq_wander_small``
     - small
     - PASS
     - 16
     - 15
   * - ``freq_wander_large``
     - large
     - PASS
     - 28
     - 28
   * - ``freq_kc_change_p32``
     - P = 32
     - PASS
     - 16
     - 16
   * - ``freq_dropout_small``
     - small
     - PASS
     - 3
     - 3
   * - ``freq_kc_change_small``
     - small
     - PASS
     - 28
     - 27
   * - ``eq_pin_small``
     - small
     - PASS
     - 8
     - 8
   * - ``eq_pin_large``
     - large
     - PASS
     - 20
     - 20
   * - ``eq_gain_small``
     - small
     - PASS
     - 4
     - 4
   * - ``eq_gain_large``
     - large
     - PASS
     - 10
     - 10
   * - ``model_rx_accuracy``
     - P = 32
     - PASS
     - 109
     - 109
   * - ``top_reset_core_large``
     - large
     - PASS
     - 299
     - 298
   * - ``top_reset_bus_large``
     - large
     - PASS
     - 138
     - 138
   * - ``top_backpressure_large``
     - large
     - PASS
     - 172
     - 172
   * - ``ctrl_meet_small``
     - small
     - PASS
     - 0
     - 0
   * - ``ctrl_meet_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``ctrl_step_write_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``ctrl_reset_commit_p32``
     - P = 32
     - PASS
     - 0
     - 0
   * - ``top_reset_commit_p32``
     - P = 32
     - PASS
     - 48
     - 48
   * - ``top_reset_commit_p32_b``
     - P = 32
     - PASS
     - 48
     - 47
   * - ``top_e2e_offset3333_p32``
     - P = 32
     - PASS
     - 13
     - 13
   * - ``cpr_refine_small``
     - small
     - PASS
     - 0
     - 0
   * - ``cpr_bias_small``
     - small
     - PASS
     - 31
     - 30
   * - ``cpr_refine_large``
     - large
     - PASS
     - 1
     - 1
   * - ``cpr_bias_large``
     - large
     - PASS
     - 69
     - 69
   * - ``cpr_slip_small``
     - small
     - PASS
     - 9
     - 8
   * - ``cpr_slip_large``
     - large
     - FAIL, listed
     - 11
     - 11
   * - ``cpr_dropout_small``
     - small
     - PASS
     - 0
     - 0
   * - ``cpr_dropout_large``
     - large
     - PASS
     - 1
     - 1
   * - ``top_window_qam32_p32``
     - P = 32
     - PASS
     - 27
     - 27
   * - ``top_window_qam64_p32``
     - P = 32
     - PASS
     - 27
     - 27
   * - ``top_window_qam32_small``
     - small
     - PASS
     - 65
     - 63
   * - ``top_window_qam64_large``
     - large
     - PASS
     - 218
     - 218
   * - ``freq_relock_small``
     - small
     - PASS
     - 0
     - 0
   * - ``freq_short_exit_small``
     - small
     - PASS
     - 0
     - 0
   * - ``top_live_start_qam16_p32``
     - P = 32
     - FAIL, listed
     - 15
     - 15
   * - ``top_live_start_qpsk_p32``
     - P = 32
     - PASS
     - 16
     - 16
   * - ``top_live_reset_core_qpsk_p32``
     - P = 32
     - PASS
     - 20
     - 20
   * - ``top_live_reset_core_qam16_p32``
     - P = 32
     - FAIL, listed
     - 20
     - 20
   * - ``top_live_start_qam16_small``
     - small
     - FAIL, listed
     - 31
     - 30
   * - ``top_live_start_qpsk_small``
     - small
     - PASS
     - 30
     - 30
   * - ``top_live_reset_core_qpsk_small``
     - small
     - PASS
     - 39
     - 38
   * - ``top_live_reset_core_qam16_small``
     - small
     - FAIL, listed
     - 39
     - 38
   * - ``top_live_start_qam16_large``
     - large
     - FAIL, listed
     - 83
     - 83
   * - ``top_live_start_qpsk_large``
     - large
     - PASS
     - 94
     - 94
   * - ``top_live_reset_core_qpsk_large``
     - large
     - PASS
     - 109
     - 109
   * - ``top_live_reset_core_qam16_large``
     - large
     - FAIL, listed
     - 99
     - 99
   * - ``top_live_unshaped_reset_core_qpsk_p32``
     - P = 32
     - PASS
     - 19
     - 19
   * - ``top_live_unshaped_reset_core_qam16_p32``
     - P = 32
     - PASS
     - 21
     - 21
   * - ``top_live_unshaped_start_qam16_small``
     - small
     - PASS
     - 63
     - 63
   * - ``top_live_unshaped_start_qpsk_small``
     - small
     - PASS
     - 31
     - 31
   * - ``top_live_unshaped_reset_core_qpsk_small``
     - small
     - FAIL, listed
     - 159
     - 158
   * - ``top_live_unshaped_reset_core_qam16_small``
     - small
     - PASS
     - 42
     - 41
   * - ``top_live_unshaped_start_qam16_large``
     - large
     - PASS
     - 69
     - 69
   * - ``top_live_unshaped_start_qpsk_large``
     - large
     - FAIL, listed
     - 301
     - 296
   * - ``top_live_unshaped_reset_core_qpsk_large``
     - large
     - FAIL, listed
     - 350
     - 336
   * - ``top_live_unshaped_reset_core_qam16_large``
     - large
     - PASS
     - 141
     - 129

Carrier recovery refinement runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The carrier recovery with the unclamped lift, both refinement passes and the
review fixes was run with ``make sim`` on the present tree (``JOBS=5``, with
``.ci/run`` and two layouts beside it). The table gives every test that
involves 32QAM, 64QAM, the monitor or the slips, and the control tests whose
model of the commit travel takes the new pipeline length. The carrier
recovery unit tests of P = 32 and the small build ran on the tree before the
review fixes and again after them. The slip test ran after the testbench
loops were kept rolled (see Testbench builds below): ``cpr_slip_p32`` and
``cpr_slip_small`` pass, with ``cpr_refine_small`` and ``cpr_random_small``
run again beside them.
The figures marked "before" come from the single-stage carrier recovery.

.. list-table:: Top-level and unit tests of the refined carrier recovery, ``make sim``
   :header-rows: 1

   * - Test
     - Result
     - Figure
   * - ``top_fmt_qam32_p32``
     - FAIL, listed
     - 2.03 dB from theory at 20 dB (budget 1.5 dB), 4.33 dB before
   * - ``top_fmt_qam64_p32``
     - FAIL, listed
     - 2.19 dB at 23 dB, 3.18 dB before
   * - ``top_fmt_qam32_small``
     - FAIL, listed
     - 2.11 dB at 19 dB, 4.13 dB before
   * - ``top_fmt_qam32_large``
     - FAIL, listed
     - locks at 1,958,144 symbols and loses the frame
   * - ``top_fmt_qam64_large``
     - PASS
     - 1.56 dB at 22 dB, within the budget plus 3 sigma
   * - ``top_acquire_qam32_p32``
     - PASS
     - BER 9.45e-3 after lock
   * - ``top_acquire_qam32_small``
     - PASS
     - BER 7.62e-3 after lock
   * - ``top_acquire_qam32_large``
     - FAIL, listed
     - cold start 2,488,960 symbols
   * - ``top_acquire_qam64_p32``
     - PASS
     - BER 6.77e-3 after lock
   * - ``top_acquire_qam64_large``
     - PASS
     - BER 5.26e-3 after lock
   * - ``top_monitor_p32``
     - FAIL, listed
     - 32QAM and 64QAM within their limits, QPSK at 8 dB 0.47 to 0.55 dB high
   * - ``top_monitor_small``
     - PASS
     - 
   * - ``top_monitor_large``
     - FAIL, listed
     - QPSK at 8 dB 0.52 to 0.56 dB high, every other point within its limit
   * - top_slip_switch_p32, _small, _large
     - PASS
     - 
   * - top_switch_* to or from 32QAM or 64QAM, 10 at P = 32, 4 small, 10 large
     - PASS
     - BER ratio 0.676 to 1.233
   * - top_window_qam32_p32, top_window_qam64_p32, top_window_qam32_small, top_window_qam64_large
     - PASS
     - BER ratio 0.904 to 1.081
   * - cpr_random_large, cpr_refine_large
     - PASS
     - 
   * - ``cpr_slip_large``
     - FAIL, listed
     - 32QAM at A = 96: 157 output decision errors against 143 in y0
   * - ctrl_commit, ctrl_random
     - PASS
     - 
   * - ``model_rx_accuracy``
     - PASS
     - within 0.10 dB

With settling of 16,384 and 32,768 blocks in place of 4,096 (``+settle_blocks``
on the ``top_fmt_qam32_p32`` arguments), 32QAM at P = 32 gives 1.83 and
1.76 dB, and 64QAM at 32,768 blocks 2.17 dB. In the penalty harness a cold
start at the operating Es/N0 instead of a higher one gives 1.52e-2 against
1.36e-2 for small-build 32QAM at 19 dB (``acquire=19`` and ``acquire=25``,
8 superframes, seed 1000) and 3.55e-3 against 2.76e-3 for large-build 64QAM
at 22 dB (``acquire=22`` and ``acquire=28``).

A clean ``.ci/run`` of the present RTL and testbench tree, with an empty
home folder and no other run on the 8-core machine, passed in 32 min 31 s
with 8,397 processor seconds (7,669 user and 728 system) and 7.3 GB peak.
Its coverage was 99.5% of 2,584 lines, 98.8% of 1,102 branches and 124 of
124 cover points, and the mutants ended with 25 killed and 6 equivalent.

Testbench builds. With the slip, bias and refinement tests in place,
Verilator inlined ``tick()`` and the segment tasks at every call site and
unrolled their loops, which gave a 592 MB C++ file for the P = 32
``tb_cpr`` that the out-of-memory killer stopped at 7.3 GB and that took more
than 9 GB in a coverage build. Every loop of the testbench now carries
``unroll_disable``, the generated C++ is 27 MB, and the P = 32 build takes
38 s.

A ``make regress`` of the tree before the refinement was stopped after 56
tests, 48 passed and 8 listed tests failed, to free the machine for these
runs.


Top-level and model results
---------------------------

Every test named below runs in ``make regress``, and the tests of the CI tier
also run in ``make test``. Each of them ran in the complete ``make regress``
described in Regression, and each passed or is a listed known failure. The
reconfiguration, format-switch, tap-phase and format rows give the figures
of the earlier complete ``make regress`` of the tree whose last commit is
"Record the cordic_freq layout", and the other rows those of earlier runs of
the same tests. The README gives the figures of the later run for
reconfiguration, BER after lock and the frequency drift. Those tests compare every LLR with the chained model, so they
check agreement, and their BER and lock figures can differ from that run by
the spread of one run.

.. list-table:: Top-level and model results
   :header-rows: 1
   :widths: 28 50 22

   * - Figure
     - Value
     - Measured by
   * - ADC-to-LLR latency at the ports
     - 188 cycles large, 185 small and 185 at P = 32, equal to the
       specification and the same for every block of the run. The count
       starts at the ADC block that holds the last symbol of the block after
       the ingest, NCO and bank delays of ``doc/interface.rst``. Before the
       carrier-recovery refinement added 54 to 60 cycles, the frame offsets
       0, 1, 63, 1234, 3328, 3330 to 3335 and 7000 gave the same count in
       every run at P = 32, and that sweep was not repeated. The limit is
       600 cycles.
     - ``top_e2e_large``, ``top_e2e_small``, ``top_e2e_p32``
   * - End-to-end QPSK on a clean channel, cold start through the sequencer
     - No bit error in 62,992 payload bits in the large build (frame at
       symbol 777) and in the small build (frame at symbol 5555), and none in
       94,488 bits at P = 32 (frame at symbol 1234). Every LLR and every unit
       boundary is equal to the chained model.
     - ``top_e2e_large``, ``top_e2e_small``, ``top_e2e_p32``
   * - Top-level reset and backpressure
     - Core reset alone and bus reset alone in mid-traffic, each with an
       access in the first cycle after release, and TREADY low for one
       cycle, in a burst and at TLAST. Every run is bit-exact with the model.
     - ``top_reset_bus_backpressure_reset_core_large`` (``make test``),
       ``top_reset_core_large``, ``top_reset_bus_large``,
       ``top_backpressure_large`` and their P = 32 twins
   * - Equalizer update loop, unit testbench
     - 45 cycles large, 46 small and 48 at P = 32 (limit 64)
     - ``eq_dd_*``
   * - Equalizer update loop of the chained model, output block to the first
       output on new taps
     - 53 cycles large and 54 small (limit 64), and 56 at P = 32 from an
       earlier run
     - ``make acquisition``
   * - Equalizer update loop at the top level, from the output block whose
       error updates the taps to the first output on the new taps
     - 53 cycles large (earlier run), 54 small and 56 at P = 32 (limit 64),
       each equal to the specified figure. 17 of these cycles run from the
       error to the output.
     - ``top_loops_converge_large``, ``top_loops_converge_small``,
       ``top_loops_converge_p32``
   * - Cold start of the chained model at +2.5 GHz, and with X and Y
       exchanged by the channel
     - 1,466,240 symbols large, 687,744 and 671,360 small. BER after lock
       1.47e-3 and 1.51e-3 large, 1.56e-3 and 1.54e-3 small.
     - ``acquire_large`` (``make test``), ``acquire_small``,
       ``acquire_exchanged_*``
   * - Top-level cold start on the impaired channel (dispersion at the full
       span, polarization rotation, skew, +20 ppm, 200 kHz, QPSK at the
       Es/N0 of BER 1e-3)
     - Small build 695,936, 712,320 and 704,128 symbols at -2.5, 0 and
       +2.5 GHz, large build 1,539,968 symbols at +2.5 GHz (limit
       2,000,000). Relock after a forced loss of frame 41,664, 33,472 and
       33,472 symbols small and 50,560 large. BER after lock 1.61e-3,
       1.83e-3 and 1.60e-3 small and 1.51e-3 large (theory 1.00e-3), and
       1.41e-3 to 1.72e-3 after the relock. Every LLR and unit boundary is
       equal to the chained model.
     - ``top_acquire_minus_small``, ``top_acquire_zero_small``,
       ``top_acquire_large``, ``top_acquire_small`` (``make test``)
   * - Top-level timing loop at +20 and -20 ppm with a static timing phase of
       0.4 sample, small build, +1 GHz
     - Clock offset left after the integral path 0.112 and 0.015 ppm. The
       NCO delay stayed within -2 to 50 and -1 to 61 for the whole run, with
       no range error.
     - ``top_acquire_clock_plus_small``, ``top_acquire_clock_minus_small``
   * - Relocks at the top level, P = 32, -1 GHz
     - After loss of signal 247,744 symbols, after loss of frame 57,280 and
       after a timing range error 294,848. One-symbol timing slips were
       corrected in both directions after 24,352 and 24,384 symbols. With X
       and Y exchanged by the channel, one row swap and a cold start of
       275,360 symbols (696,128 in the small build).
     - ``top_loops_signal_p32``, ``top_loops_frame_p32``,
       ``top_loops_range_p32``, ``top_loops_slip_p32``,
       ``top_loops_exchanged_p32``, ``top_loops_exchanged_small``
   * - Carrier drift at the top level, P = 32, QPSK at 14 dB, +1 GHz,
       1e12 Hz/s, with the drift integrator of the frequency loop
     - Mean lag -31.7 units over the last 24,576 drift cycles (bound 256),
       taken against the offset that reaches the frequency unit (the
       channel's offset 316 units earlier, after the ingest, timing,
       dispersion and equalizer latencies), 38.9 units in the hold, 13 bit
       errors in 7,055,600 bits, no loss of lock, update loop 56 cycles.
       Small build: -63.5 units over the drift and 19.0 in the hold, 25 bit
       errors in 14,111,200 bits, update loop 54 cycles. Large build: -14.4
       units over the drift and 127.1 in the hold, 34 bit errors in
       28,222,400 bits, update loop 53 cycles.
     - ``top_loops_converge_p32``, ``top_loops_converge_small``,
       ``top_loops_converge_large``
   * - Frequency loop under a linear drift of 1e12 Hz/s at the unit, every
       block equal to the model
     - Mean lag -0.73 units at P = 32, 0.47 small and -3.03 large (limit
       16), with a peak of 6.72, 6.78 and 6.67 drift steps when the drift
       starts (limit 7), which is 494 units small and 243 units large.
     - ``freq_drift_p32`` (``make test``), ``freq_drift_small``,
       ``freq_drift_large``
   * - Wander of the frequency word in hold, densest format of each build,
       AWGN
     - 262.7 units rms for 32QAM at 19.4 dB small (bound 430) and 58.2 for
       64QAM at 22.5 dB large (bound 256).
     - ``freq_wander_small``, ``freq_wander_large``
   * - A corrupted block in QPSK hold at the top level: four ADC blocks at
       gain 4 and Es/N0 -10 dB
     - Largest move of the word 2,152 units at P = 32 and 1,508 small
       (limit 8,704), 31.3 and -155.5 units off at the end, lock kept and no
       bit error after it in the small build.
     - ``top_loops_hold_qpsk_p32``, ``top_loops_hold_qpsk_small``
   * - Carrier step across the range with full-span dispersion, P = 32,
       -1.25 to +1.25 GHz (the small build's edge in turns per symbol)
     - Relock in 57,280 symbols without a range error. The NCO and the
       sampling clock added 5.224 samples against a bank change of 5.208.
     - ``top_loops_cd_edge_p32``
   * - Reconfiguration at a named superframe, BER of the superframe after the
       boundary over the steady state (limit 1.5)
     - Format 1.017, window 0.956 and bank 1.355 at P = 32. Format 1.023,
       window 0.927 and bank 1.397 small. Format 1.050, window 0.951 and bank
       1.461 large. At +2.5 and -2.5 GHz, with the bank written with the
       delay-keeping phase, format 1.030 and 1.020 and bank 1.412 and 1.504
       small (a miss, see Known failures in detail), format 0.975 and 1.059
       and bank 1.447 and 1.492 large. The large figures are of the tree with
       the equalizer rescale at ``TAG_PRE``. Each ratio is taken over 62,992 bits
       after the boundary against 503,936 in the steady state, QPSK to 16QAM
       at Es/N0 16 dB, with one sample of residual dispersion moved into the
       bank. Cancel, apply-now and a saturation burst across a bank swap run
       in the same tests.
     - ``top_reconfig_*``
   * - Format switch of every ordered pair of formats, BER of the superframe
       after the boundary over the new format's steady state (limit 1.5), at
       the Es/N0 where theory gives the new format a BER near 2e-3
     - P = 32 0.918 to 1.239 in all 12 pairs, small 0.892 to 1.134 in all 6,
       large 0.695 to 1.222 in all 12, and 1.010, 0.911 and 1.090 with a
       quadrant slip in the switch superframe. No loss of lock, every beat's
       format field and unused slot as sent, and every LLR equal to the
       model. The steady state of 32QAM (4.8e-2 to 5.4e-2 at 19 dB at
       P = 32, theory 3.3e-3) and of 64QAM (1.3e-2 at 22 dB, theory 1.75e-3)
       is far above theory, so those ratios compare against a floor.
     - ``top_switch_*``, ``top_switch_slip_*``
   * - Cycle slips at the top level
     - 13 corrections for 16 injected quadrant steps, as the three-pilot vote
       predicts, counted alike by ``MON_SLIP`` and the frame unit, two slips
       in one block included. No bit error outside the symbols before each
       correcting pilot in 79,236 (P = 32) and 112,592 (large) judged
       symbols.
     - ``top_slips_p32``, ``top_slips_small``, ``top_slips_large``
   * - Common tap phase after lock at the top level, QPSK at 12 dB, +1 GHz,
       eight snapshots 131,072 symbols apart
     - Each row turned at most 0.0153 rad per interval at P = 32, 0.0201 in
       the small build and 0.0117 in the large build (limit 0.1), with no
       steady direction.
     - ``top_taps_p32``, ``top_taps_small``, ``top_taps_large``
   * - Tap rows with the Y polarization turned against X by the channel,
       QPSK at 10 dB, +1 GHz, acceptance phase noise: a static 0.3 rad
       (``ybias``), a ramp of 2.93e-6 turn per symbol (``yramp``) and one of
       2.44e-5 turn per symbol (``yramp_edge``, about 205 units of residual
       on each polarization). Each interval also judges the turn of row Y
       against row X, the interval BER against the first interval (1.5
       times plus 3 sigma of both counts) and the BER of the run against the
       format budget plus 3 sigma.
     - Largest turn per interval 0.0273 rad for a row and 0.0492 rad between
       the rows over the nine cases (limit 0.1), BER 1.20e-3 to 1.33e-3 with
       the worst interval at 1.43e-3 (budget 2.52e-3, theory 7.83e-4), no
       loss of lock, every LLR equal to the model. With ``yramp_edge`` the
       rows move apart in one direction in 6 or 7 of 8 intervals, by 0.025
       (P = 32), 0.012 (small) and 0.008 rad (large) per interval on
       average. The channel with both new settings at zero gives the same
       output as before, checked by a hash of 3,000 blocks and by
       ``top_taps_p32``.
     - ``top_taps_ybias_*``, ``top_taps_yramp_*``, ``top_taps_yramp_edge_*``
   * - Registers at the top level
     - Every register of the map through the C header, the PSLVERR cases,
       interrupt set, mask and clear, and an access in the first cycle after
       each reset, all equal to the model.
     - ``top_regs_p32``, ``top_regs_small``, ``top_regs_large``
   * - Monitor counters at the top level
     - Pilot errors equal to the pilots that the channel inverted. Drop,
       saturation, loss-of-lock, relock, timeout, alignment and slip counts
       equal to the events of the run. Every EVM and pilot sum equal to the
       model over the specified interval. The pilot-aided SNR is judged
       against the channel Es/N0 (see "Monitor pilot-aided SNR" below).
     - ``top_monitor_p32``, ``top_monitor_small``, ``top_monitor_large``
   * - QPSK and 16QAM through the whole receiver on the acceptance channel,
       after 4,096 blocks of decision-directed convergence
     - P = 32: QPSK BER 1.21e-3 at Es/N0 10 dB (0.36 dB from theory), 16QAM
       1.91e-3 at 17 dB (1.06 dB). Small: QPSK 3.81e-3 at 9 dB (0.48 dB),
       16QAM 4.34e-3 at 16 dB (0.97 dB). Large: QPSK 3.28e-3 at 8 dB
       (0.31 dB), 16QAM 3.58e-3 at 16 dB (0.74 dB). RTL and model are equal
       bit for bit. The dense formats are in Dense formats at the top level.
     - ``top_fmt_qpsk_p32`` (``make test``), ``top_fmt_qam16_p32``,
       ``top_fmt_qpsk_small``, ``top_fmt_qam16_small``,
       ``top_fmt_qpsk_large``, ``top_fmt_qam16_large``
   * - CPR fixed-point penalty against its floating-point twin
     - At most 0.02 dB at BER 1e-2, every format, A = 96, 200 kHz, with the
       refinement passes in both (P = 128, 64 and 32, 50,000 symbols per
       point), measured by running ``model_cpr_accuracy`` alone with
       ``dv/run_tests.sh``.
     - ``model_cpr_accuracy``
   * - Receiver model against its floating-point twin, equalizer to LLRs,
       A = 96, 200 kHz
     - At most 0.05 dB at BER 1e-2 (16QAM), every format of both
       builds (limit 0.3), with the refinement passes. Each Es/N0 point is
       scored over 40 superframes after 8,192 blocks of convergence (1.26
       million bits per point for QPSK, 2.52 million for 16QAM, 3.15 million
       for 32QAM and 3.78 million for 64QAM), and each BER has its 95% Wilson
       interval.
     - ``make accuracy``
   * - FFT against NumPy at N = 128
     - Worst error 1.34 LSB, rms 0.39 (bounds 8.45 and 1.0)
     - ``fft_p32``

``make accuracy`` prints the penalty of every format with its 95% interval,
and those figures are not copied into the documents.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - Every lane of a block uses the same committed setting
     - Bound checkers ``msl_demap_setting_chk`` (every LLR slot recomputed
       under the setting loaded at the commit) and ``msl_commit_travel_chk``
       (the staging set held from the ingest apply until the commit has
       crossed the pipeline), in every test that holds the demapper or the
       control unit, top level included, and unit tests that commit settings
       mid-traffic against the model
   * - Phase is continuous except at a counted slip that pilots remove
     - Bound checkers ``msl_cpr_phase_chk`` (no step over a quarter of pi per
       sub-block on valid blocks) and ``msl_frame_slip_chk`` (every change of
       the frame unit's quadrant turn while locked is counted in
       ``frm_slip_count``) in every test that holds the CPR or frame unit,
       top level included, plus ``frame_slips_*``
   * - Equalizer taps change only between blocks
     - Bound checkers of ``msl_equalizer`` (``a_taps_stable`` and
       ``msl_eq_block_chk``, which refilters every block with the taps held
       while it was on the input) in every test that holds the equalizer
   * - Atomic commit and sequencer progress within the sum of the timeouts
     - ``make formal`` (``msl_regs``, ``msl_seq``, ``msl_commit``,
       ``msl_chain``, ``msl_progress`` and ``msl_demap``, see Formal proofs)
       and the same properties as concurrent SVA in ``ctrl_*``, ``demap_*``
       and every top-level test, with ``msl_commit_chain_chk`` (every unit's
       setting registers against the staged set of the epoch of its block
       from the first cycle after reset, and the tag latencies) bound to
       ``msl_top``

Coverage
--------

``make test`` builds and runs the CI tier with Verilator line and cover point
collection (``--coverage-line --coverage-user``), merges the data of the
passing runs with ``verilator_coverage`` into ``build/coverage/merged.dat``,
and reports line and branch coverage of the files under ``rtl/``, per unit
and in total, together with the cover points of ``dv/coverage/``. ``make
coverage`` does the same, and ``make coverage TEST="name ..."`` runs only the
named tests of either list. ``make sim`` and ``make regress`` build the same
testbench folders without coverage, so the first build after a switch
verilates again and takes most of its objects from ccache. The copies of
``make mutants`` build with coverage too (``TEST_COVERAGE=1``), because a copy
finds the objects of ``make test`` in ccache only when its compiler commands
are the same.

The report fails in any of these cases:

- no run passed, or a passing run wrote no coverage data,
- a line of a coverage data file cannot be parsed,
- a file under ``rtl/`` has no point in the merged data and is not
  excluded as a whole file, so no test compiled it,
- lines or branches are below 90% of the total after the exclusions,
- a cover point was never hit.

A line counts as covered when every point that Verilator places on it was
hit. A branch is one arm of an ``if``, ``else`` or ``case`` item. Each point
is summed over every instance and every run. The cover points are counted
from their declarations as well, so a point of a unit that no test
elaborated is reported as missed. Missed lines are listed per file in
``build/coverage/missed.txt``.

A coverage build takes its ``main`` from ``dv/coverage/msl_cov_main.cpp``
instead of Verilator's ``--main``. It writes the counts before the final
blocks run, because the final block of a hierarchical block deletes that
block's model together with its counters. With the main of ``--main``, the
small top-level runs stopped with a segmentation fault while they wrote the
data, because the counts of every hierarchical block were read after its
model was deleted.

The FFT libraries are built without coverage, because Verilator 5.052
writes the counts of a ``--lib-create`` model after freeing them. The
P = 32 FFT testbench of a coverage run therefore compiles its cores flat to
measure them. Transition bins use literal state values, because a
parameter in a transition bin stops Verilator.

Cover points
^^^^^^^^^^^^

The covergroups are bound from ``dv/coverage/`` and compiled only in a
coverage build. Crosses are plain crosses of two coverpoints, because
Verilator ignores ``binsof``. They hold 124 cover points.

.. list-table:: Cover points
   :header-rows: 1

   * - File
     - Points
   * - ``msl_seq_cov.sv``
     - The 10 sequencer states, the 40 state changes that the step logic
       can make, and 4 restarts of a step in place
   * - ``msl_regs_cov.sv``
     - Every row of the requests-that-meet table of ``doc/registers.rst``:
       START with STOP, CANCEL in the decision-point cycle, an arm in a
       loss, timeout or re-phase cycle, an arm while staged or travelling, a
       pending commit cancelled by loss, a shadow or ``CD_DATA`` write while
       pending, an ``EQ_TAP_DATA`` read while the taps adapt, an interrupt
       clear with its setting event, ``CNT_CLEAR`` with a counter event, and
       an APB transfer during either reset
   * - ``msl_datapath_cov.sv``
     - The 4 formats, the 8 window values and their 32 pairs at the carrier
       recovery, an A change that grows or shrinks the window while it
       holds old sub-blocks, a 32QAM input exactly on L (a cover property,
       because the estimator is a hierarchical block), a frequency word
       within 5% of either range edge, a slip in the superframe of a format
       switch, a saturated block within 8 blocks before or after the block
       that first takes a new bank (read at the ingest output, L_TIM cycles
       ahead of the dispersion unit, so that the burst is judged by blocks
       and not by cycles), and
       the AXI hold, two-cycle hold, hold at TLAST, drop and gap

``ctrl_steps_p32`` is the directed case for the sequencer points and five
rows of the table. For every step it holds the sequencer in that step, then
raises STOP, each loss-of-lock event that applies, the timeout and the
alignment step, and checks the return step of the control unit tables,
39 exits in all. It also gives START with STOP in one write and reads
``EQ_TAP_DATA`` in CMA. It slides one slip event across the cycle of a
``CMD.CNT_CLEAR`` and of an ``IRQ_STATUS`` clear, and fails unless the event
falls on both sides of the clear. It slides a signal loss across the cycle
of a commit arm, relocking before each arm. Both models check every cycle.
The test runs in the P = 32 ``tb_ctrl`` that CI already builds, in under a
processor second. ``cpr_limit_exact_p32`` moved from the long list to the CI
tier for the 32QAM input on L, which no other CI-tier test gives. It runs in
the P = 32 ``tb_cpr`` of the tier in 0.4 processor seconds.

Exclusions
^^^^^^^^^^

Exclusions are rows of ``dv/coverage/exclusions.tsv`` with the file, the
line range, the kind (``line``, ``branch``, ``all``, or ``file`` for a file
that carries no coverage point) and the reason. The report refuses a row
without a reason.

.. list-table:: Exclusions
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``rtl/cdc/msl_fft_twiddle.vh``
     - 4 to 267
     - ``fft_twiddle`` only sets the localparam ``TWIDDLE`` of
       ``msl_fft_stage``, so it runs at elaboration and never in simulation.
   * - ``rtl/frame/msl_frame_pattern.v``
     - 22 to 34
     - ``prbs_bits`` only sets the localparams ``BITS_X`` and ``BITS_Y``.
   * - ``rtl/equalizer/msl_equalizer.v``
     - 68 to 81
     - ``tap_limits`` only sets the ``LIMITS_*`` localparams.
   * - ``rtl/freq/msl_cordic.v``
     - 45 to 46
     - ``atan_step`` takes a generate index below ``N_IT``, which is 14 in
       ``msl_freq`` and 10 in ``msl_cpr_est``, so entry 14 and the default
       are never selected.
   * - ``msl_fft_stage.v``, ``msl_cpr_est.v``, ``msl_ctrl.v``,
       ``msl_freq_sum.v``, ``msl_top.v``
     - whole file
     - Instances, generate blocks and continuous assignments only, which
       carry no line or branch point. The report accepts such a file when a
       testbench build of a passing run has read it.

Results
^^^^^^^

The figures below come from ``make test`` in the clean 8-core ``.ci/run``
described under Simulation build. Every test of the tier passed except
``top_monitor_p32``, a known failure whose data is left out.

.. list-table:: Coverage of the CI tier after the exclusions
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - cdc
     - 129 of 129
     - 100.0
     - 32 of 32
     - 100.0
   * - common
     - 19 of 19
     - 100.0
     - 12 of 12
     - 100.0
   * - cpr
     - 212 of 212
     - 100.0
     - 70 of 70
     - 100.0
   * - ctrl
     - 490 of 492
     - 99.6
     - 211 of 213
     - 99.1
   * - demap
     - 205 of 205
     - 100.0
     - 66 of 66
     - 100.0
   * - equalizer
     - 246 of 247
     - 99.6
     - 127 of 128
     - 99.2
   * - frame
     - 281 of 283
     - 99.3
     - 67 of 69
     - 97.1
   * - freq
     - 651 of 653
     - 99.7
     - 412 of 414
     - 99.5
   * - ingest
     - 144 of 149
     - 96.6
     - 47 of 51
     - 92.2
   * - timing
     - 133 of 134
     - 99.3
     - 37 of 38
     - 97.4
   * - Total
     - 2,510 of 2,523
     - 99.5
     - 1,081 of 1,093
     - 98.9

The 13 missed lines are in ``msl_ing_gs.v`` (4), ``msl_frame.v`` (2),
``msl_freq.v`` (2), and one each in ``msl_mon_counter.v``, ``msl_seq.v``,
``msl_eq_tap_bank.v``, ``msl_ing_sum.v`` and ``msl_tim_nco.v``. All 124 cover
points were hit. ``top_reconfig_p32`` hits both saturation points, with its
burst on the eight ADC blocks around the first block of the named
superframe.

In that run the testbench builds took 4,406 processor seconds and the runs
1,550 for 44 tests, against 2,568 and 1,043 for the 37 tests of the tier
without coverage in the last
8-core run before it. The P = 32 ``tb_freq`` and ``tb_cpr`` coverage builds
peaked at 7.2 and 6.6 GB, against under 2.3 GB for every other testbench.

Formal proofs
-------------

``make formal`` runs six SymbiYosys proofs one after the other. The harness
of a proof is placed next to its ``.sby`` file in ``dv/units/ctrl/formal``
or ``dv/units/demap/formal``, and each task of the file names the build
whose include set it reads. The four proofs of the sequencer and register
file read the P = 32, small and large sets, and ``msl_chain`` and
``msl_demap`` read the P = 32 set only, because they hold datapath units.
You can run one proof alone from its directory, for example with
``sby -f msl_progress.sby large``. Every proof uses the ``smtbmc`` engine
with Bitwuzla and closes by k-induction. Every property is also a
concurrent assertion in a bound checker of ``dv/sva``, so each simulation
that holds the unit checks it as well.

The depth of a proof is the length of its induction. The base case checks
the first k cycles after reset, and the induction step shows that any k
consecutive cycles that meet every assertion are followed by a cycle that
meets them too. The two together cover every reachable state, so the
depth limits neither the length of a run nor the values of a timeout. Each
harness carries the invariants that make this hold at a small depth, for
example a record of the tags in flight or a count of the cycles left in a
sequencer run, and each of those invariants is itself asserted.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1

   * - Proof
     - Property
     - Builds
     - Induction depth
     - Processor time (s)
     - Bound checker
   * - ``msl_seq``
     - A timed step ends at the latest in the cycle in which its counter
       reaches the ``TIMEOUT`` in force, whatever software writes. At most
       one commit is pending, staged or travelling. ``TAG_COMMIT`` always
       follows ``TAG_PRE``.
     - P = 32, small, large
     - 8
     - 0, 0, 0
     - ``msl_seq_sva``
   * - ``msl_regs``
     - The staging set changes only on a stage event, and then it copies the
       whole shadow set. Shadows do not change while a commit is pending. No
       bank write leaves the unit while bank writes are refused.
     - P = 32, small, large
     - 8
     - 3, 3, 4
     - ``msl_regs_sva``
   * - ``msl_commit``
     - Only an accepted arm starts a commit, and a refused arm changes
       nothing. An accepted arm names a decision point that the timer has not
       reached yet. A pending commit stages only at its decision point. It
       ends otherwise only on ``CMD.CANCEL``, ``CMD.STOP``, a counted
       loss-of-lock event, a timeout or a re-phase, and each of these does
       end it. A staged commit always completes. ``TAG_COMMIT`` comes
       B - DP_BIDX cycles after the stage event (two cycles after apply-now),
       on block 0 of the named superframe unless a re-phase came in between.
       Travel ends L_PIPE cycles after the commit block, the commit-done
       event follows in the next cycle, and no other stage event happens
       until then. The tag block index advances by one block every cycle and
       moves only at a re-phase, to the index that the found frame names.
       ``TAG_SFS``, ``TAG_EPOCH`` and ``TAG_VALID`` follow their definitions.
     - P = 32, small, large
     - 8
     - 1, 1, 1
     - ``msl_seq_commit_sva``
   * - ``msl_chain``
     - On ``msl_top``, every unit takes the staged set of one commit with the
       block that carries its tag. From a core reset up to its first apply or
       commit, every unit holds the reset set of the staging registers. The
       ingest skew and shifts and the interpolator gains change with their
       apply pulses and hold the new set up to the commit block. The bank
       select of the dispersion unit and its delay line to the multipliers,
       the equalizer format and steps, the frequency gains and format, the
       PCPE format and window at every pipeline stage, and the demapper
       format hold the set of the epoch of the block they work on. Tags
       reach every unit at the latency of its unit document.
     - P = 32
     - 2
     - 12
     - ``msl_commit_chain_chk``
   * - ``msl_progress``
     - For any ``SEQ_STEPn`` writes, a step lasts at most the largest
       ``TIMEOUT`` it held while it ran plus one cycle, which is at most
       65,536 cycles. A run entered at step j reaches LOCKED or ends within
       the sum of these step bounds over its steps, at most (9 - j) times
       65,536 cycles. With the settings unchanged since the run began, the
       cycles left in the run cover ``TIMEOUT`` + 1 of the rest of the
       present step and of every later step. A run that ends short of
       LOCKED goes to idle on ``CMD.STOP`` or restarts with a timeout,
       loss-of-lock or alignment event, except a restart of CD or TIM by its
       own loss event. A return from LOCKED is always counted.
     - P = 32, small, large
     - 2
     - 15, 16, 15
     - ``msl_seq_commit_sva``
   * - ``msl_demap``
     - Every enabled block leaves the demapper exactly once, either as a beat
       presented L_DMP cycles after it entered and held until it is
       accepted, or as a drop with ``dmp_drop`` when it meets a held beat.
       Beats therefore leave in input order and none is lost uncounted or
       repeated. Each beat carries the block index, ``TAG_SFS``, payload
       mask, format and gap flag of its own block, and TLAST marks the last
       block of a superframe. A held beat keeps TVALID, TDATA, TUSER and
       TLAST. Every pipeline stage holds the format, LLR scale and label sets
       of the epoch of the block it is working on.
     - P = 32
     - 4
     - 10
     - ``msl_demap_stream_chk`` and ``msl_demap_sva``

The processor times are those that SymbiYosys reports for each task. One
``make formal`` of the fourteen tasks took 93 processor seconds and 140 s
of wall time on a machine shared with other runs. The top-level
AXI4-Stream port is wired straight from the demapper, so the ``msl_demap``
proof covers it.

The formal items of the requirements are covered as follows.

.. list-table:: Requirement items and their proofs
   :header-rows: 1

   * - Item
     - Proofs
     - Checkers
   * - Every unit takes the settings of one commit with the same block, and
       no block mixes settings
     - ``msl_regs`` (register file to staging), ``msl_chain`` (tags and
       every unit's setting registers), ``msl_demap`` (every demapper stage)
     - ``msl_regs_sva``, ``msl_commit_chain_chk``, ``msl_demap_sva``
   * - A commit armed for superframe n takes effect exactly at n, or is
       refused or cancelled as specified, never in part
     - ``msl_commit`` and ``msl_seq`` for the commit controller,
       ``msl_chain`` for the units
     - ``msl_seq_commit_sva``, ``msl_seq_sva``, ``msl_commit_chain_chk``
   * - Every sequencer step ends within its timeout
     - ``msl_seq``, ``msl_progress``
     - ``msl_seq_sva``, ``msl_seq_commit_sva``
   * - A cold start reaches LOCKED or a stated outcome within a stated
       number of cycles
     - ``msl_progress``
     - ``msl_seq_commit_sva``
   * - Tag order through the pipeline
     - ``msl_commit`` (timer), ``msl_chain`` (every tag stage of every
       unit)
     - ``msl_seq_commit_sva``, ``msl_commit_chain_chk``
   * - No AXI4-Stream beat lost or repeated under backpressure
     - ``msl_demap``, with TREADY free in every cycle
     - ``msl_demap_stream_chk``

``msl_chain`` proves the atomic commit from the register file through the
block tags to a setting register of every unit. It reads ``msl_top`` at
P = 32 with the datapath modules below each unit and the monitor as black
boxes whose outputs are free. The wires from the datapath to the sequencer
(``ing_valid``, ``ing_sat``, ``tim_range_err``, ``cdc_bank_active`` and the
``frm_*`` outputs) are cut to free values, so the proof holds for any data
and any acquisition history. The APB port and ``apb_rst_n`` are free, and
``rst_n`` is free after the first five cycles, so a core reset in
mid-commit is covered. Every tag register, the commit counters of
``msl_seq`` and every setting register are tied to a record of the last
L_PIPE timer tags and of the two epochs in flight, so the induction closes
at depth 2. The record takes epoch 0 from the staging registers while the
core is in reset, so a unit whose active settings reset to any other value
fails in the first cycle after reset. With ``msl_commit``, a commit armed
for superframe n reaches every unit with the first block of n, or it is
refused or cancelled before its decision point and no unit changes.

The progress proof leaves every ``SEQ_STEPn`` free in every cycle, so
software may write any step setting at any time. The harness keeps the
largest ``TIMEOUT`` in force in the present step and the sum of these
largest values + 1 over the finished steps of the run. It asserts that the
step counter never passes the largest ``TIMEOUT`` of its step and that the
cycles of the run never pass that sum plus the step counter. Because a
``TIMEOUT`` is a 16-bit value, a step lasts at most 65,536 cycles and a
cold start from ``START`` reaches LOCKED or ends within 524,288 cycles,
whatever is written. While the settings are
unchanged since the run began, the bound is the sum over s = j to 8 of
(``TIMEOUT`` of step s + 1) cycles, and a count of the cycles left in the
run, loaded at its start and counted down every cycle, covers the rest of
the present step and every later step. With these invariants and the range
of the state register the induction closes at depth 2, so the bounds hold
for any run length and any timeout values. The outcome of a run is
proved from the event outputs of ``msl_seq``. That each event sets its
``IRQ_STATUS`` bit and counter is checked by the ``ctrl_*`` tests against
the model.

In the demapper proof the LLR arithmetic of ``msl_demap_llr`` is replaced
by free values of the same latency (``msl_demap_llr_cut.v``), so the proof
covers the stream and the setting chain, and the LLR values are checked in
simulation by ``msl_demap_setting_chk`` and the model. In every proof but
``msl_chain``, reset is applied once at the start, so a reset in
mid-traffic is covered there by simulation only. How each unit uses its
settings inside its lanes is checked by simulation against the model, not
by a proof.

Each proof was shown to fail on deliberate test bugs applied to copies of
the tree, never to the product: a commit one block early, ``arm_late``
compared with ``>``, a re-phase that does not cancel, a step that overruns
its timeout, a pending commit set by a refused arm, a held beat
overwritten, a drop without its gap flag, the format chain one stage late,
the beat index taken from the wrong stage, the equalizer taking its
settings with ``TAG_PRE``, the frequency tag one stage early, the staging
set loaded during travel, and a frequency gain or ingest shift whose active
copy resets to 0. The progress properties and their
assertions in ``msl_seq_commit_sva`` were shown to fail on the bugs of the
next table, each in ``msl_seq``. A failure of the proof is given with the
cycle of the counterexample that a bounded run of the same harness found.

.. list-table:: Deliberate bugs against the progress properties
   :header-rows: 1

   * - Bug
     - ``msl_progress``
     - ``ctrl_cold_p32``
   * - Timeout compared with ``==``, so a ``TIMEOUT`` written below the
       counter never ends the step
     - Step within its largest ``TIMEOUT``, cycle 5. A harness that holds
       the settings constant passes with this bug.
     - Passes, because it writes no ``SEQ_STEPn`` during a run.
       ``ctrl_random`` now does, but was not run on this bug.
   * - Timeout compared with ``>``, one cycle late
     - Step within its largest ``TIMEOUT``, cycle 4. With each failing
       assertion removed in turn, the step within a constant ``TIMEOUT``,
       the run within the sum of its step bounds, the cycles of the run and
       the cycles left failed too.
     - ``a_step_peak``, ``a_step_timeout`` and ``a_step_progress``
   * - A timeout in its own return step not counted
     - Restart counted, cycle 4
     - Not run
   * - A frame-step timeout not counted
     - Restart counted, cycle 9
     - ``a_restart_counted``
   * - A CD timeout that returns to idle
     - Idle only on ``CMD.STOP``, cycle 4
     - Not run
   * - A frame-step timeout that returns to idle
     - Idle only on ``CMD.STOP``, cycle 9
     - ``a_run_stopped``
   * - A loss of lock in LOCKED not counted
     - Return from LOCKED counted, cycle 23 (a bounded run of 27 minutes
       with the Yices engine)
     - ``a_restart_counted``

In ``ctrl_cold_p32`` the one-cycle overrun leaves ``a_run_end`` quiet,
because the earlier steps of that run end well inside their timeouts.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - Status
   * - Format switch in the same superframe as a cycle slip
     - ``frame_switch_*`` (unit) and ``top_slip_switch_*`` (top level,
       QPSK to 32QAM on a noise-free channel with slips in the switch
       superframe)
     - unit passing, ``top_slip_switch_p32``, ``top_slip_switch_small`` and
       ``top_slip_switch_large`` passing with the refinement passes
   * - Cycle slips injected by the channel, corrected from the next pilot on
       and counted
     - ``top_slips_p32``, ``top_slips_small``, ``top_slips_large`` (quadrant
       steps on one or both polarizations, two in one block included)
     - see Top-level and model results
   * - Window change with the covariance sums mid-window
     - ``cpr_window_*`` and ``cpr_pairs_*`` (all 64 ordered pairs of old and
       new A in every format)
     - passing
   * - 32QAM symbol exactly on L
     - ``cpr_limit_*`` and ``cpr_limit_exact_*`` (every lane on L, one below
       and one above, also through truncation and the mask); at the top
       level the estimator inputs of ``top_slip_switch_*`` reach L exactly
       while the constellation settles after the switch (22 of 46,592 in the
       large build)
     - passing in the PCPE testbench
   * - Frequency offset at the range edge, with a format change
     - ``freq_coarse_edge_p32`` and ``freq_coarse_*`` (unit);
       ``top_acquire_*`` at +/-2.5 GHz and ``top_reconfig_plus_*``,
       ``top_reconfig_minus_*`` (format and bank change at +/-2.5 GHz)
     - see Top-level and model results
   * - ADC saturation bursts during a bank swap
     - ``cdc_*`` (full-scale bursts across swaps) and ``top_reconfig_*``
       (ADC gain raised four times on the 8 blocks around a swap)
     - see Top-level and model results
   * - Bank writes between arming and the swap at the multiplier
     - ``ctrl_cd_bank``
     - passing
   * - Detector gain at +/-2.5 GHz with dispersion-only banks
     - ``cdc_ted_small``, ``cdc_ted_large``
     - passing
   * - Bank change at both offset limits with the delay-keeping phase
     - ``top_reconfig_plus_*``, ``top_reconfig_minus_*`` (bank written with
       the delay-keeping phase at the offset read from ``FRQ_EST``)
     - see Top-level and model results
   * - Reset of one group alone, in mid-traffic, access in the first cycle
       after release
     - ``reset_sync``, ``ctrl_reset_core``, ``ctrl_reset_bus``,
       ``top_reset_core_*``, ``top_reset_bus_*``
     - passing
   * - Late commit after a counter wrap
     - ``ctrl_commit``
     - passing
   * - AXI4-Stream held beat, drops, gap flag and fixed latency
     - ``demap_*``, ``top_backpressure_*``
     - passing
   * - End-to-end QPSK on a clean channel, bit-exact LLRs, zero bit errors,
       latency
     - ``top_e2e_p32``, ``top_e2e_small``, ``top_e2e_large``
     - passing
   * - Format, window and bank change at a named superframe, cancel and
       apply-now, BER of the superframe after the boundary within 1.5 times
       the steady state
     - ``top_reconfig_p32``, ``top_reconfig_small``, ``top_reconfig_large``
     - see Top-level and model results
   * - Relock after loss of signal, loss of frame and a timing range error;
       X and Y exchanged; one-symbol timing slips; skew change at a commit
     - ``top_loops_*`` (every case at P = 32, and convergence and the
       exchanged case at full width, in ``make test``; the other full-width
       cases in ``make regress``)
     - see Top-level and model results

Whole-receiver accuracy
-----------------------

The fixed-point model of the symbol-domain chain is measured against its
floating-point twin on the acceptance channel, which is AWGN with Wiener phase
noise at 200 kHz combined linewidth, and A = 96. Both chains run side by side
in ``dv/units/model_rx/test_rx_accuracy.c`` on the same channel draw. You run
the full measurement of both builds with ``make accuracy``, which takes the
scored superframes per point (``SUPERFRAMES``, 40), the convergence blocks
(``WARMUP``, 8,192) and the channel draw (``DRAW``, 0) from the command line.
The regression runs a shorter version as ``model_rx_accuracy``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Fixed-point chain
     - Floating-point chain
   * - Equalizer
     - ``msl_equalizer`` model in DD mode from the start taps, step code 8
     - ``msl_equalizer_float``, same mode and step
   * - Frequency
     - ``msl_freq`` model in TRACK, KC = 6, KP = 1, KI = 3
     - ``msl_freq_float``, same mode and gains
   * - Carrier recovery
     - ``msl_cpr`` model, A = 96. Its error port closes the equalizer loop.
     - ``msl_cpr_float`` with both refinement passes. The test forms the DD
       error from the decisions on its PCPE-stage output, rotates it back
       into the equalizer frame and delivers it with the same loop delay.
   * - Frame
     - ``msl_frame`` model in track mode
     - ``msl_frame_float``, the pilot slip correction of an aligned stream
   * - Demapper
     - ``msl_demap`` model, 4-bit LLRs, scale 63 for every format (the
       largest, so that the fewest LLRs round to zero)
     - ``msl_demap_float_symbol``, max-log LLRs

No unit between the equalizer input and the LLRs is bypassed. Ingest, timing
and dispersion compensation are not in the chain, so their rounding is not
part of the figure. The monitor, the sequencer and the register file only
choose modes and settings, which the test drives directly. The frame is
aligned from the first block, so no acquisition takes place.

Stimulus
^^^^^^^^

The test generates the equalizer input at two samples per symbol, because the
dispersion banks leave matched filtering to the equalizer. Each polarization
carries framed symbols (sync word, pilots and uniformly drawn payload points)
shaped by a root-raised-cosine pulse of roll-off 0.1, scaled so that a symbol
reaches its grid point at its own sampling instant. White Gaussian noise is
added to every sample. One Wiener phase, shared
by both polarizations, advances every sample at the symbol rate of the build
(61.44 GBd for P = 128, 30.72 GBd for P = 64). Es/N0 is the SNR after an ideal
matched filter, with Es the mean energy of the payload constellation. The
fixed chain gets each sample rounded half up and saturated to 10 bits, and
the floating-point chain gets the exact value. The channel has no dispersion,
polarization rotation, skew or frequency offset.

Scoring
^^^^^^^

The first ``WARMUP`` blocks of every run (768 in the regression) are not
scored while the equalizer converges. After that every
payload bit of both polarizations is scored against its transmitted label
bit. A fixed-point bit is decided by the sign bit of its 4-bit LLR, so a zero
LLR counts as bit 0. A floating-point bit is decided by the sign of its
max-log LLR. The labels are Gray per axis for the square formats and the
point index for 32QAM.

Each format is swept over eleven Es/N0 points 0.5 dB apart, starting at 5.5,
13.0, 17.5 and 19.0 dB for QPSK, 16QAM, 32QAM and 64QAM. The Es/N0 at BER 1e-2
is interpolated linearly in log BER between the two points that bracket it.
The penalty is the fixed-point value minus the floating-point value, and it
must be at most 0.3 dB for every format of each build. A format whose curve
does not cross 1e-2 inside the sweep fails.

Each BER carries a 95% Wilson score interval from its bit count. The penalty
interval is spanned by the crossings of the upper and lower bounds of the two
curves, taken as independent. Bit errors come in bursts (equalizer, carrier
window, slips), which the binomial interval does not capture. Both chains see
the same draw, so much of the sampling noise is common to the two curves.

The test also fails when the block index or the payload mask of a fixed LLR
beat does not match the sent frame, and when ``msl_frame_float``, run on the
fixed carrier recovery output, differs from the ``msl_frame`` model (except
where the fixed negation saturates).

Theory
^^^^^^

``dv/units/model_rx/ber_theory.py`` gives the AWGN BER of nearest-point
decisions with the same labels, which is what the sign of a max-log LLR
decides. It is exact, not a nearest-neighbour approximation. Square
constellations are summed over rectangular decision cells with
``scipy.special.erfc``, and each missing 32QAM corner is split along its
diagonal with one numerical integral. Given a test log, the script prints the
theory next to both measured curves and the penalty table. In the regression
it fails on a line it cannot parse and when a floating-point BER lies more
than three standard deviations below theory at a point where theory is above
1e-4. The floating-point chain is expected above theory, because it carries
phase noise and a finite equalizer.

``make accuracy`` also measures the whole chain from the ADC. The penalty
harness runs the chained model once as it is and once with every unit
replaced by its stand-in (the frequency unit by its floating-point twin, and
the equalizer driven by the decision error of the PCPE stage of the carrier
recovery twin), each with its own
cold start on the acceptance channel of the penalty table and the same channel
seed. The Es/N0 points run 0.5 dB apart from 0.5 dB below to 3.0 dB above the
theoretical Es/N0 at BER 1e-2, each scored until 400 errors or 8 superframes.
The penalty at BER 1e-2 must be at most 0.3 dB for every format of each build.

.. list-table:: Whole chain from the ADC against its floating-point twin
   :header-rows: 1

   * - Build
     - Format
     - Fixed at 1e-2 (dB)
     - Float at 1e-2 (dB)
     - Penalty (dB)
     - 95% interval
     - Verdict (limit 0.3)
   * - large
     - QPSK
     - 7.18
     - 7.18
     - -0.00
     - -0.33 to 0.33
     - pass
   * - large
     - 16QAM
     - 13.87
     - 13.90
     - -0.03
     - -0.26 to 0.20
     - pass
   * - large
     - 32QAM, cold start at 25 dB, channel seed 3000
     - 18.64
     - 18.38
     - 0.26
     - 0.19 to 0.33
     - pass
   * - large
     - 64QAM
     - 20.01
     - 19.90
     - 0.10
     - -0.14 to 0.27
     - pass
   * - small
     - QPSK
     - 7.71
     - 7.71
     - -0.00
     - -0.15 to 0.14
     - pass
   * - small
     - 16QAM
     - 14.47
     - 14.54
     - -0.06
     - -0.28 to 0.16
     - pass
   * - small
     - 32QAM
     - 19.33
     - 19.43
     - -0.09
     - -0.19 to 0.01
     - pass

The table comes from the whole-chain step of ``make accuracy PENALTY_JOBS=2``
(``penalty.py --mode accuracy``) on a loaded machine, on the tree with the
refinement passes in the fixed model and its twin. The large-build 32QAM
row needs a cold start at 25 dB and another channel seed, so it comes from
``penalty.py --mode accuracy --builds large --formats 32QAM --acquire 25
--seed 3000`` at ``--jobs 2``. Large-build 64QAM is now 0.10 dB from its
twin, where the single-stage tree gave 0.38 dB with this channel draw. In the
small build at 32QAM a twin without the phase cut of the refinement window
gave no valid LLR within 3,000,000 symbols from the cold start at 21 dB, and
-0.15 dB from a cold start at 25 dB. In the large build at 32QAM neither chain
locked from 21 dB with the default channel seed. From 25 dB the fixed chain
did not lock with the default seed and the twin chain did not lock with seed
2000, and both locked with seed 3000, which gives the row. These misses are
the large-build 32QAM acquisition of Known failures in detail.

With the three-stage coarse estimate both chains of large-build 32QAM lock
from the default start at 21 dB with the default channel seed. The fixed
chain reaches BER 1e-2 at 18.47 dB and its twin at 18.59 dB, so the fixed
chain is 0.13 dB better than its twin (95% interval -0.20 to -0.05 dB), inside
0.3 dB (``penalty.py --mode accuracy --builds large --formats 32QAM --jobs
3``, the whole-chain step of ``make accuracy`` for this row alone, 25 s).
The other rows were not run again.

The first step of ``make accuracy``, the sweep of
``dv/units/model_rx/test_rx_accuracy.c`` with 40 superframes per point, was
run on the same tree with the start points above (``rx_accuracy 128 40 8192
0`` and ``rx_accuracy 64 40 8192 0``, the program and arguments of the
target).

.. list-table:: Equalizer to LLRs against the floating-point twin, ``make accuracy`` sweep step
   :header-rows: 1

   * - Build
     - Format
     - Fixed at 1e-2 (dB)
     - Float at 1e-2 (dB)
     - Penalty (dB)
     - 95% interval
   * - large
     - QPSK
     - 7.65
     - 7.62
     - 0.03
     - -0.02 to 0.07
   * - large
     - 16QAM
     - 14.33
     - 14.38
     - -0.05
     - -0.09 to -0.01
   * - large
     - 32QAM
     - 19.48
     - 19.46
     - 0.02
     - 0.00 to 0.04
   * - large
     - 64QAM
     - 20.88
     - 20.89
     - -0.01
     - -0.04 to 0.03
   * - small
     - QPSK
     - 7.68
     - 7.65
     - 0.03
     - -0.02 to 0.07
   * - small
     - 16QAM
     - 14.46
     - 14.51
     - -0.05
     - -0.09 to -0.01
   * - small
     - 32QAM
     - 19.52
     - 19.56
     - -0.04
     - -0.06 to -0.02

Every format of both builds is within 0.05 dB of its twin, and no
floating-point point lies below theory. The regression version
``model_rx_accuracy`` (P = 32 testbench, 6 superframes after 768 blocks)
passed on the same tree with every format within 0.10 dB.

Implementation penalty
----------------------

The penalty of the chained receiver model (``dv/model/msl_model_rx.c``),
from the ADC codes to the LLR signs, is measured against the AWGN theory of
``dv/units/model_rx/ber_theory.py``. You run it with ``make penalty``. The
harness ``dv/units/penalty/test_penalty.c`` measures one curve per run and
``dv/units/penalty/penalty.py`` runs the curves, ``PENALTY_JOBS`` at a time
(3 by default), and prints the tables. ``PENALTY_ARGS`` passes a selection,
for example ``PENALTY_ARGS="--builds small --formats 16QAM --channels awgn"``.

Each curve starts with a cold start through the sequencer at its highest
Es/N0, with the register settings of the acquisition harness and an LLR scale
of 63 for every format. Scoring starts 8 superframes after the first valid
LLR. The Es/N0 of the channel generator then steps down 1 dB at a time, and
each point is scored after one more superframe. A point is scored over whole
superframes until 200 bit errors, with at least 2 and at most 16 superframes.
A loss of lock during a point is counted and printed, and the point continues
after the relock.

.. list-table::
   :header-rows: 1

   * - Channel
     - Impairments
   * - ``awgn``
     - AWGN alone
   * - ``phase``
     - AWGN and Wiener phase noise of 200 kHz combined linewidth
   * - ``accept``
     - as ``phase``, with dispersion at the full span, polarization rotation
       of 0.6 rad with a 1.1 rad phase, the skews of the acquisition table,
       +20 ppm clock offset and +1 GHz carrier offset

The Es/N0 points run from 0.5 dB below the theoretical Es/N0 at BER 1e-2 to
0.5 dB above the budget plus the theoretical Es/N0 at BER 1e-5. The Es/N0 at
a target BER is interpolated linearly in log BER between the two points that
bracket it, and the theory is sampled at the same points and interpolated the
same way, so the penalty carries no bias from the 1 dB grid. Each BER has a
95% Wilson interval, and the interval of a penalty is spanned by the
crossings of the two bounds. Bit errors come in bursts, so the true spread is
wider than the binomial interval.

One stage at a time can be replaced by a stand-in through the hook of the
chained model (``msl_rx_set_hook``). A stand-in sees the same unit inputs as
the unit it replaces and its outputs are rounded half up and saturated to the
unit's port widths.

.. list-table::
   :header-rows: 1

   * - Stage
     - Stand-in
   * - Ingest
     - ``msl_ingest_float``. The ADC codes are still quantized by the channel
       generator.
   * - Timing
     - ``msl_timing_float``, the same loop without rounding
   * - Dispersion
     - ``msl_cdc_float``, including its timing detector
   * - Equalizer
     - ``msl_equalizer_float`` with the decision error of the fixed CPR
   * - Frequency
     - Genie that derotates by the carrier offset of the channel
   * - Carrier recovery
     - ``msl_cpr_float`` on the data path, PCPE stage and both refinement
       passes. The decision error sent to the equalizer stays that of the
       fixed unit.
   * - Demapper
     - Nearest-point decision on the frame output, which is the sign of a
       max-log LLR, scored in the same run as the fixed LLRs

The carrier recovery twin follows the specification in floating point. It
lifts the inner ring without a clamp, runs both refinement passes in 32QAM and
64QAM with each window cut at a quarter quadrant of phase and the correction
held to 8127 units from the PCPE phase, and takes the decision error for the
equalizer from the PCPE stage. The fixed model measured in this section
predates the cut and the limit of 8127, and holds its correction to 8191. Three
settings of the harness change the twin for an experiment and never the design
or the fixed model. They are given on the ``test_penalty`` command line:

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect on ``msl_cpr_float``
   * - ``passes=0``, ``1`` or ``2``
     - Refinement passes run in 32QAM and 64QAM (2 by default). With 0 the
       output is that of the PCPE stage.
   * - ``lift=k``
     - 32QAM shift of the inner ring (3 by default, 0 for no magnitude scaling)
   * - ``limit=L``
     - 32QAM threshold L in units of a 9-bit estimator input (56 by default,
       halved in the small build)

The budget of the specification applies on the ``phase`` channel without any
stand-in. ``make penalty`` fails when a format misses it at BER 1e-3, and when
its BER stops falling before a point whose upper 95% bound is below 1e-5.
The ``awgn`` and ``accept`` channels are measured and reported with every
stand-in, but are not held against the budget.

Results
^^^^^^^

The first table comes from one ``make penalty`` run of 105 curves
(``PENALTY_JOBS=3``, 1,159 s of wall time on a loaded 8-core machine) on an
earlier tree, with the Gram-Schmidt rounding, the pilot-pair frequency
tracking, the ring-selected coarse estimate and the single-stage carrier
recovery with its clamped three-bit 32QAM lift. Its 32QAM and 64QAM rows
therefore do not describe the present design, and its ``awgn`` and ``accept``
rows and stand-in columns were not rerun since. "not reached" means that the
receiver locks but the curve never reaches that BER, and "no lock" that no
valid LLR came within 3,000,000 symbols. The 95% intervals are about 0.10 dB
at 1e-2 and 0.13 dB at 1e-3, and the same curve run twice can differ by up to
0.3 dB, because bit errors come in bursts (more than 1 dB for the single-stage
32QAM above 1e-2). The run took 1,159 s because most dense-format curves stop
at 2 superframes per point above 1e-2.

.. list-table:: Penalty in dB at BER 1e-3 (at 1e-2 in parentheses), ``make penalty``
   :header-rows: 1

   * - Build
     - Format
     - Channel
     - As is
     - Demapper
     - Ingest
     - Timing
     - Dispersion
     - Equalizer
     - Frequency
     - CPR
   * - large
     - QPSK
     - awgn
     - 0.16 (0.03)
     - 0.09 (0.01)
     - 0.14 (0.04)
     - 0.15 (0.03)
     - 0.18 (0.02)
     - 0.16 (0.03)
     - 0.15 (0.02)
     - 0.15 (-0.01)
   * - large
     - QPSK
     - phase
     - 0.20 (-0.04)
     - 0.16 (-0.05)
     -  
     -  
     -  
     -  
     -  
     -  
   * - large
     - QPSK
     - accept
     - 0.20 (0.12)
     - 0.19 (0.08)
     - 0.17 (0.07)
     - 0.19 (0.11)
     - 0.17 (0.10)
     - 0.19 (0.14)
     - 0.19 (0.11)
     - 0.18 (0.09)
   * - large
     - 16QAM
     - awgn
     - 0.53 (0.19)
     - 0.51 (0.26)
     - 0.51 (0.24)
     - 0.53 (0.21)
     - 0.46 (0.19)
     - 0.51 (0.21)
     - 0.53 (0.22)
     - 0.49 (0.20)
   * - large
     - 16QAM
     - phase
     - 0.49 (0.20)
     - 0.51 (0.24)
     -  
     -  
     -  
     -  
     -  
     -  
   * - large
     - 16QAM
     - accept
     - 0.55 (0.21)
     - 0.56 (0.24)
     - 0.60 (0.22)
     - 0.50 (0.21)
     - 0.55 (0.20)
     - 0.57 (0.22)
     - 0.59 (0.21)
     - 0.57 (0.20)
   * - large
     - 32QAM
     - awgn
     - 3.91 (2.80)
     - 3.81 (2.79)
     - 3.63 (3.24)
     - 4.32 (3.51)
     - 4.15 (2.88)
     - 3.84 (3.45)
     - 2.70 (1.68)
     - 4.30 (2.83)
   * - large
     - 32QAM
     - phase
     - 4.02 (3.10)
     - 3.90 (3.10)
     -  
     -  
     -  
     -  
     -  
     -  
   * - large
     - 32QAM
     - accept
     - 4.62 (4.30)
     - 4.55 (4.29)
     - 4.31 (3.70)
     - no lock
     - 4.46 (3.10)
     - 4.16 (3.24)
     - not reached (3.41)
     - 4.47 (3.25)
   * - large
     - 64QAM
     - awgn
     - 5.33 (1.31)
     - 5.10 (1.27)
     - 5.48 (1.45)
     - not reached (1.40)
     - 5.31 (1.38)
     - not reached (1.28)
     - not reached (1.27)
     - not reached (1.34)
   * - large
     - 64QAM
     - phase
     - not reached (1.49)
     - not reached (1.33)
     -  
     -  
     -  
     -  
     -  
     -  
   * - large
     - 64QAM
     - accept
     - not reached (1.47)
     - not reached (1.49)
     - not reached (1.56)
     - not reached (1.50)
     - not reached (1.47)
     - not reached (1.49)
     - not reached (1.52)
     - not reached (1.47)
   * - small
     - QPSK
     - awgn
     - 0.31 (0.34)
     - 0.32 (0.34)
     - 0.30 (0.33)
     - 0.29 (0.35)
     - 0.30 (0.34)
     - 0.29 (0.33)
     - 0.30 (0.33)
     - 0.29 (0.32)
   * - small
     - QPSK
     - phase
     - 0.23 (0.19)
     - 0.19 (0.17)
     -  
     -  
     -  
     -  
     -  
     -  
   * - small
     - QPSK
     - accept
     - 0.25 (0.23)
     - 0.26 (0.22)
     - 0.25 (0.35)
     - 0.24 (0.19)
     - 0.26 (0.23)
     - 0.27 (0.33)
     - 0.26 (0.22)
     - 0.25 (0.21)
   * - small
     - 16QAM
     - awgn
     - 0.69 (0.53)
     - 0.68 (0.57)
     - 0.67 (0.50)
     - 0.68 (0.48)
     - 0.67 (0.53)
     - 0.67 (0.52)
     - 0.69 (0.52)
     - 0.68 (0.52)
   * - small
     - 16QAM
     - phase
     - 0.74 (0.47)
     - 0.78 (0.53)
     -  
     -  
     -  
     -  
     -  
     -  
   * - small
     - 16QAM
     - accept
     - 0.70 (0.51)
     - 0.75 (0.55)
     - 0.71 (0.53)
     - 0.72 (0.51)
     - 0.74 (0.53)
     - 0.73 (0.52)
     - 0.72 (0.53)
     - 0.70 (0.51)
   * - small
     - 32QAM
     - awgn
     - 4.42 (4.34)
     - 4.32 (4.31)
     - 4.49 (3.42)
     - not reached (3.74)
     - not reached (4.00)
     - not reached (3.34)
     - 3.15 (2.16)
     - 4.27 (3.56)
   * - small
     - 32QAM
     - phase
     - not reached (3.99)
     - not reached (3.94)
     -  
     -  
     -  
     -  
     -  
     -  
   * - small
     - 32QAM
     - accept
     - not reached (4.07)
     - not reached (4.02)
     - not reached (4.06)
     - not reached (3.64)
     - not reached (3.93)
     - not reached (4.50)
     - not reached (3.85)
     - not reached (3.97)

.. list-table:: Budget checks on the phase channel with the refinement passes, ``make penalty PENALTY_JOBS=2 PENALTY_ARGS="--channels phase"``
   :header-rows: 1

   * - Build
     - Format
     - At 1e-2 (dB)
     - At 1e-3 (dB)
     - Demapper at 1e-3 (dB)
     - Budget and floor
   * - large
     - QPSK
     - -0.62 (- to -0.42)
     - 0.09 (-0.02 to 0.21)
     - 0.06
     - pass (1.0 dB), floor pass: below 1e-05 at 13.50 dB (3 in 1488496 bits)
   * - large
     - 16QAM
     - -0.68 (-0.79 to -0.56)
     - 0.27 (0.12 to 0.42)
     - 0.32
     - pass (1.0 dB), floor pass: below 1e-05 at 21.00 dB (4 in 2976992 bits)
   * - large
     - 32QAM
     - 0.09 (0.04 to 0.14)
     - 1.06 (0.99 to 1.14)
     - 1.04
     - pass (1.5 dB), floor pass: below 1e-05 at 24.00 dB (19 in 3721240 bits)
   * - large
     - 64QAM
     - -0.31 (-0.40 to -0.22)
     - 0.50 (0.36 to 0.66)
     - 0.45
     - pass (1.5 dB), floor FAIL: 62 errors in 4465488 bits at 28.00 dB, not shown below 1e-05
   * - small
     - QPSK
     - 0.37 (0.27 to 0.48)
     - 0.18 (0.06 to 0.30)
     - 0.18
     - pass (1.0 dB), floor pass: below 1e-05 at 13.50 dB (5 in 1482048 bits)
   * - small
     - 16QAM
     - 0.46 (0.35 to 0.58)
     - 0.74 (0.62 to 0.87)
     - 0.74
     - pass (1.0 dB), floor pass: below 1e-05 at 21.00 dB (14 in 2964096 bits)
   * - small
     - 32QAM
     - 1.36 (1.30 to 1.42)
     - 1.14 (1.03 to 1.25)
     - 0.98
     - pass (1.5 dB), floor FAIL: 35 errors in 3705120 bits at 25.00 dB, not shown below 1e-05

The table above was measured on the tree with the unclamped lift and both
refinement passes in the fixed model (7 curves, 278 s of wall time). Every
format now meets its budget at 1e-3. Two floor checks fail, and both because
the last point of the grid does not show the BER below 1e-5 with 95%
confidence (see Present design). The 1e-2 figures rest on points of 2
superframes and carry the burst spread described above. The large-build
16QAM points at 13 and 14 dB, scored again over 8 superframes with the same
harness, gave 1.97e-2 and 9.96e-3 against 1.72e-2 and 9.38e-3 from theory,
so the negative 1e-2 figures of QPSK and 16QAM are that spread and not a gain.

On the earlier tree QPSK and 16QAM were within 0.5 dB of theory at 1e-3 on
every channel of both builds, and no stand-in moved them by more than the
interval. 64QAM levelled off near 2e-3 and 32QAM was 2.8 to 4.6 dB from
theory at 1e-2 with every stand-in, both from the single-stage phase
estimate.

Phase-estimate stand-ins
^^^^^^^^^^^^^^^^^^^^^^^^

``--phase-stages`` adds stand-ins on the ``phase`` channel that are not
part of the design. Their floor is printed and not held against the budget.
``cprdd`` runs ``msl_cpr_float`` with its refinement passes off and then a
second phase per sub-block from the window sum of the input times the
conjugate of its decision, and ``cprdd2`` repeats that pass once on the
refined decisions. These passes neither clamp the correction nor use the
estimator wordlength, so they are looser than those of the specification.
The decision error sent to the equalizer stays that of the fixed unit.
``freq`` is the frequency genie, which 32QAM needed to lock before the
refinement. The table comes from ``make penalty PENALTY_ARGS="--channels
phase --phase-stages cprdd"`` (and ``freq freq+cprdd`` for 32QAM) at
``PENALTY_JOBS=1`` on the tree with the Gram-Schmidt, frequency and 32QAM
scaling changes, with the ``cprdd2`` curves from the same harness. It
predates the refinement passes of the design, and its "As is" column is the
single-stage carrier recovery.

.. list-table:: Penalty in dB at BER 1e-2 / 1e-3 with decision-directed phase stand-ins (``phase`` channel)
   :header-rows: 1

   * - Build
     - Format
     - As is
     - One pass (``cprdd``)
     - Two passes (``cprdd2``)
   * - large
     - QPSK
     - -0.04 / 0.20
     - -0.04 / 0.13
     - -0.06 / 0.12
   * - large
     - 16QAM
     - 0.16 / 0.56
     - 0.06 / 0.21
     - 0.03 / 0.20
   * - large
     - 32QAM, frequency genie
     - 2.11 / 3.70
     - 1.53 / 2.04
     - 1.28 / 0.93
   * - large
     - 64QAM
     - 1.43 / floor at 2.19e-3 (26 dB)
     - 0.61 / 0.88, levels at 5.9e-5
     - 0.48 / 0.71, 1.7e-5 at 28 dB
   * - small
     - QPSK
     - 0.19 / 0.23
     - 0.13 / 0.20
     - 0.13 / 0.20
   * - small
     - 16QAM
     - 0.51 / 0.74
     - 0.41 / 0.45
     - 0.41 / 0.44
   * - small
     - 32QAM, frequency genie
     - 3.89 / 4.83
     - 2.22 / 1.79
     - 1.65 / 1.12

The 64QAM floor of the design comes from the phase estimate alone. Its
level is the same with ``msl_cpr_float`` in place of the fixed unit, on AWGN
without phase noise, and with nearest-point decisions. A smaller decision-directed equalizer step
changed neither BER nor MER, so the equalizer is not its cause.

Present design
^^^^^^^^^^^^^^

The present design lifts the 32QAM inner ring by k = 3 below L = 56 (28 in the
small build) without a clamp and follows the PCPE stage with two
decision-directed refinement passes in 32QAM and 64QAM. Its figures on the
``phase`` channel are in the budget table above. At BER 1e-3 it is 0.09 dB
(large) and 0.18 dB (small) from theory for QPSK, 0.27 dB and 0.74 dB for
16QAM, 1.06 dB and 1.14 dB for 32QAM and 0.50 dB for 64QAM, so every format
meets its budget in that run. Small-build 32QAM has less margin than the
spread of the runs, as the 8-superframe scores below show. On the earlier
single-stage tree 32QAM was 4.02 dB from theory at 1e-3 in the large build and
did not reach 1e-3 in the small build, and 64QAM levelled off near 2e-3.

The two floor checks that fail were followed up with the stand-ins, each
point scored over 96 superframes (harness runs with ``min=96 max=96``).

.. list-table:: Points past the end of the penalty grid, ``phase`` channel unless named
   :header-rows: 1

   * - Build
     - Format
     - Stand-in
     - Es/N0 (dB)
     - Errors in bits
     - BER
   * - small
     - 32QAM
     - none
     - 25 / 26
     - 71 / 11 in 7,484,640
     - 9.5e-6 / 1.5e-6
   * - small
     - 32QAM
     - ``cpr``
     - 25 / 26
     - 66 / 11 in 7,484,640
     - 8.8e-6 / 1.5e-6
   * - large
     - 64QAM
     - none
     - 28 / 29
     - 59 / 78 in 9,000,912
     - 6.6e-6 / 8.7e-6
   * - large
     - 64QAM
     - ``cpr``
     - 28 / 29
     - 66 / 77 in 9,000,912
     - 7.3e-6 / 8.6e-6
   * - large
     - 64QAM, ``awgn`` channel
     - none
     - 28 / 29
     - 50 / 22 in 9,000,912
     - 5.6e-6 / 2.4e-6

Small-build 32QAM keeps falling past the grid, so its failed check only means
that the grid ends at 25 dB, where 1e-5 is not shown with 95% confidence.
Large-build 64QAM levels off between 6e-6 and 9e-6 from 28 dB on. The
floating-point twin of the carrier recovery, with both passes, gives the same
level, so the level belongs to the algorithm and not to the rounding of the
fixed unit. On AWGN alone the BER keeps falling (5.6e-6 at 28 dB and 2.4e-6 at
29 dB), so the level comes from tracking the Wiener phase over the window
of A = 96.

32QAM scored over 8 superframes per point (harness runs with ``acquire=25
min=8 max=8`` at 24 to 17 dB, channel seeds 1000 and 2000) gives the table
below. The single-stage carrier recovery on the earlier tree gave 3.70 dB
(large) and 3.85 dB (small) at 1e-2 in the same way.

.. list-table:: 32QAM penalty in dB of the present design, 8 superframes per point, ``phase`` channel
   :header-rows: 1

   * - Build
     - Seed
     - At 1e-2
     - At 1e-3
   * - large
     - 1000
     - 1.30
     - 0.64
   * - large
     - 2000
     - 1.19
     - 0.80
   * - small
     - 1000
     - 1.54
     - 1.69
   * - small
     - 2000
     - 1.63
     - 1.24

The small build is therefore within the 1.5 dB budget at 1e-3 in one draw
and 0.19 dB over it in the other, so its margin is smaller than the spread
of the runs. The large build keeps about 0.7 dB of margin.

The small-build loss does not come from the rounding of one stage. Scored
the same way with seed 1000, the equalizer stand-in gives 1.62 dB at 1e-2
and 1.40 dB at 1e-3, the frequency genie 1.61 and 1.20 dB, the carrier
recovery twin 1.55 and 1.20 dB, and every stage replaced at once
(``ideal=all``) 1.66 and 1.26 dB. With every stage replaced the large build
gives 1.17 and 0.70 dB. The small build runs at half the symbol rate, so the
same 200 kHz of linewidth doubles the phase-noise variance per symbol over
the window of A = 96, and its 11 equalizer taps leave a lower MER. Which of
the two sets the difference was not isolated.

Lift and threshold
^^^^^^^^^^^^^^^^^^

The 32QAM shift k and threshold L were chosen again after the clamp was
removed, on the PCPE stage alone. Each curve runs the harness with the
carrier recovery twin on the data path and its passes off (``ideal=cpr
passes=0 lift=k limit=L``), the fixed unit still closing the equalizer loop
with k = 3 and L = 56. Every point is scored over 8 superframes (``acquire=25
min=8 max=8``, 26 and 24 to 18 dB), and the penalty is taken against the
theoretical 17.76 dB at BER 1e-2. L is given for the 9-bit estimator and is
halved in the small build. "not reached" gives the BER at 26 dB.

.. list-table:: PCPE-stage 32QAM penalty in dB at BER 1e-2, ``phase`` channel
   :header-rows: 1

   * - k
     - L
     - Large
     - Small
   * - no scaling
     -
     - not reached (4.6e-2)
     - not reached (4.9e-2)
   * - 2
     - 44
     - 4.80
     - 5.86
   * - 2
     - 56
     - 3.33
     - 3.85
   * - 2
     - 68
     - 7.09
     - not reached (1.1e-2)
   * - 3
     - 44
     - 3.41
     - 3.86
   * - 3
     - 50
     - 3.02
     - 3.58
   * - 3
     - 56
     - 3.07, 3.04, 3.13 (seeds 1000, 2000, 3000)
     - 3.55, 3.71, 3.76 (seeds 1000, 2000, 3000)
   * - 3
     - 62
     - 3.74
     - 4.66
   * - 3
     - 68
     - not reached (1.1e-2)
     - not reached (2.2e-2)
   * - 4
     - 56
     - 3.24 (does not fit, see below)
     -

The same point run with three channel seeds spreads by about 0.2 dB, so
L = 50 and L = 56 cannot be told apart and k = 3 with L = 56 (28 in the
small build) stays. A lower L lets the noisier inner-ring symbols fall out of
the lift, and a higher L lets points of the (1, 3) ring in, whose lifted
fourth powers point elsewhere. A shift of 2 costs 0.3 dB with the best L and
is far more sensitive to it. A shift of 4 does not fit the CPR_W + 1 bits of
the lifted parts: an inner-ring part below L = 56 is lifted up to 54 x 16 =
864, beyond the 10-bit range, and any L low enough for it to fit (below
about 32) leaves the inner ring at m = 36 unlifted. Computed without that
limit in floating point it is no better than a shift of 3.

Without magnitude scaling the PCPE stage never reaches 1e-2. Its BER falls
only from about 8.4e-2 at 18 dB to 4.6e-2 (large) and 4.9e-2 (small) at
26 dB, so it is more than 8.2 dB from theory, and the scaling saves more than
5 dB at BER 1e-2 on this channel. This agrees with *Multi-Format Carrier Phase Recovery Using a
Programmable Circuit*, Section 3, where magnitude scaling saves more than
2 dB for 32QAM.

With both refinement passes in the twin (``passes=2``) and no magnitude
scaling, 32QAM still levels off between 1.6e-2 and 1.9e-2 from 22 to 26 dB
in both builds, so the passes do not replace the lift. With the passes,
L = 50 and L = 56 compare as below, over the same channel seeds.

.. list-table:: 32QAM penalty in dB of the twin with both passes, k = 3, 8 superframes per point, ``phase`` channel
   :header-rows: 1

   * - Build
     - L
     - At 1e-2 (seeds 1000, 2000, 3000)
     - At 1e-3 (same seeds)
   * - large
     - 50
     - 1.01, 0.87, 0.96
     - 0.73, 0.70, 0.67
   * - large
     - 56
     - 1.27, 1.11, 1.21
     - 0.76, 0.66, 0.83
   * - small
     - 50
     - 1.45, 1.36
     - 1.45, 1.32
   * - small
     - 56
     - 1.62, 1.56
     - 1.32, 1.36

L = 50 gains 0.17 to 0.26 dB at 1e-2 on every seed, which is about the
spread between seeds, and nothing consistent at 1e-3, where the budget
applies. L = 56 therefore stays in the specification. The twin of this table
cuts each refinement window at a quarter quadrant and holds the correction to
8127. Without the cut and with 8191 it gave the same picture, 0.19 to 0.25 dB
in favour of L = 50 at 1e-2 and none at 1e-3.

The small build has an equalizer-output MER 0.9 to 1.8 dB below the large
build's on AWGN at 35 dB, which comes from its 11 taps (see Equalizer MER of
the two builds below). Note that the ``mer_eq`` figure of the harness is no
longer valid in the large build, because the carrier recovery latency now
exceeds a superframe there and the harness keeps the equalizer output of one
superframe only. ``mer_frame`` is unaffected.

Equalizer MER of the two builds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

On AWGN at 35 dB the small build's equalizer output has an MER 0.9 to 1.8 dB
below the large build's, depending on the channel draw, and QPSK and 16QAM
show the same. The cause is the tap count of the specification, 11 taps in
the small build against 15 in the large build. The equalizer twin with 15
taps gives the small build the large build's MER, and with 11 taps it gives
the large build the small build's MER. The dispersion bank passband, the
decision-directed step and the timing gain leave both builds where they are.
No register setting removes the deficit. Closing it needs 15 taps in the
small build (``EQ_TAPS``), which is a change of the specification and of the
RTL, and it was not made.

The figures come from the penalty harness. You build it with ``make
penalty`` (or with the gcc line of ``PENALTY_BUILD``) and run one curve as
``$(BUILD_DIR)/penalty/penalty P setting=value ...``, with P = 128 or 64.
Each run below has ``format=2 esn0=35`` and the settings in the table. It
starts cold at 35 dB, settles for 8 superframes and scores 16. It prints
``mer_eq``, the MER of the equalizer output after one least-squares complex
gain per sub-block, and ``eq_input_power``, the mean power of a complex
sample at the equalizer input in LSBs squared. Two harness settings exist
for these experiments only. ``taps=T`` gives the equalizer twin T taps (T =
7, 11 or 15, and ``ideal`` must hold ``equalizer``). ``cd_margin=F`` places
the edge of the dispersion bank passband F GHz beyond the signal edge
instead of 2.5 GHz, and a negative F passes every bin.

.. list-table:: Equalizer-output MER in dB, 32QAM on ``awgn`` at Es/N0 35 dB
   :header-rows: 1

   * - Experiment
     - Settings
     - Large
     - Small
   * - As is
     - none
     - 30.03
     - 28.42
   * - Other channel draws
     - ``seed=1``, ``seed=2``, ``seed=3``
     - 30.28, 29.34, 30.27
     - 28.48, 28.47, 28.46
   * - Every stage by its twin
     - ``ideal=all``
     - 30.41
     - 28.71
   * - Equalizer twin with the build's own taps
     - ``ideal=equalizer``
     - 30.03
     - 28.42
   * - Equalizer twin with the other build's taps
     - ``ideal=equalizer taps=11`` (large), ``taps=15`` (small)
     - 28.35
     - 30.15
   * - The same on draws 2 and 3
     - as above with ``seed=2``, ``seed=3``
     - 27.81, 28.47
     - 30.23, 30.25
   * - Every stage by its twin, other build's taps
     - ``ideal=all taps=11`` (large), ``taps=15`` (small)
     - 28.60
     - 30.59
   * - Equalizer twin with 7 taps
     - ``ideal=equalizer taps=7``
     - 26.09
     - 26.13
   * - Bank passband ending at the signal edge
     - ``cd_margin=0``
     - 30.06
     - 28.43
   * - Bank passing every bin
     - ``cd_margin=-1``
     - 29.94
     - 28.36
   * - Decision-directed step code 7, 9 and 10 (8 by default)
     - ``mu_dd=7``, ``mu_dd=9``, ``mu_dd=10``
     - 29.92, 30.06, 30.06
     - 28.38, 28.42, 28.42
   * - Decision-directed step code 6 and 5
     - ``mu_dd=6``, ``mu_dd=5``
     - 29.39, 21.44
     - 28.18, 21.95
   * - Timing tracking gain 1 and 0 (2 by default)
     - ``track_kp=1``, ``track_kp=0``
     - 30.03, 30.03
     - 28.42, 28.39
   * - 40 superframes of settling
     - ``settle=40``
     - 29.95
     - 28.51
   * - 192,000 more cycles of settling
     - ``settle=3000`` (large), ``settle=1500`` (small)
     - 31.94
     - 30.32
   * - The same, equalizer twin with 15 taps
     - ``settle=1500 ideal=equalizer taps=15``
     - not run
     - 31.98
   * - The same, bank passband ending at the signal edge
     - ``settle=1500 cd_margin=0``
     - not run
     - 30.28
   * - Es/N0 60 dB
     - ``esn0=60`` in place of 35
     - 31.68
     - 29.52
   * - Es/N0 60 dB, equalizer twin with 15 taps
     - ``esn0=60 ideal=equalizer taps=15``
     - not run
     - 31.91

QPSK (``format=0 ideal=equalizer``) gives 29.95 dB in the large build and
27.95 dB in the small build, and 28.25 dB and 29.57 dB with the taps
exchanged. 16QAM (``format=1``) gives 29.50 dB and 28.26 dB, and 27.95 dB
and 29.99 dB with the taps exchanged.

Both builds see the same signal per symbol. The channel generator makes
root-raised-cosine pulses with a roll-off of 0.1 at two samples per symbol
and sets the noise per sample from Es/N0, so the roll-off and the noise
density at the T/2-spaced taps do not depend on the symbol rate. The one
difference before the equalizer is the bank passband, which ends 2.5 GHz
beyond the signal edge to cover the carrier offset range. That is 0.295 of
the sample rate in the large build and 0.316 in the small build. The
dispersion span does not enter on this channel, because the 15-tap twin in
the small build matches the large build with the small build's own bank.

The script ``dv/units/penalty/eq_floor.py`` (run as ``python3
dv/units/penalty/eq_floor.py``) gives the theory for one output on this
signal. It computes the Wiener bound of a T/2-spaced filter, the LMS
misadjustment at step code 8, and a block-LMS model of the update that
starts from the centre spike and sums G = 16 symbols with known decisions
per update.

.. list-table:: Estimated equalizer MER in dB for 32QAM at Es/N0 35 dB, ``eq_floor.py``
   :header-rows: 1

   * - Estimate
     - 11 taps
     - 15 taps
   * - Wiener bound, large-build noise band
     - 33.89
     - 34.72
   * - Wiener bound, small-build noise band
     - 33.20
     - 34.60
   * - Block LMS after 12,000 updates
     - 29.00
     - 31.15
   * - Block LMS after 192,000 updates
     - 31.12
     - 33.47
   * - Excess error of the misadjustment
     - 0.006
     - 0.008

The misadjustment is mu tr(R) / 2. Step code 8 is mu = 2^-26 for taps in
units of 1.0, errors in symbol LSBs and samples in sample LSBs. An output has
2T taps, and ``eq_input_power`` is 8,205 in the large build and 8,173 in
the small build (as-is runs), so the misadjustment is 1.3e-3 with 11 taps
and 1.8e-3 with 15 taps. The gradient noise therefore costs less than 0.01 dB
in either build, and it favours the small build. Both builds sum the same 16
symbols per update and make one update per cycle, so one update has the same
gradient noise in both. The small build updates once per 64 symbols instead
of 128, which halves its tracking rate per symbol but leaves the steady state
on a static channel unchanged. The step sweep agrees, because codes 7 to 10
give the same MER and code 6 and below are worse, as the update loop of 53
cycles (large) and 54 cycles (small) limits the step.

The chain sits about 4.7 dB below the Wiener bound because the
decision-directed update has not converged when scoring starts, 11,500 to
12,000 cycles after reset. The band edges of a T/2-spaced input carry little
power, so their tap modes settle with time constants of tens of thousands of
updates at code 8. The LMS model shows a similar floor, and the chain gains
1.9 dB in 192,000 more cycles. With the taps short of convergence the tap
count costs 2.1 dB in the model and 1.7 dB in the chain, against 0.8 dB
(large-build noise band) to 1.4 dB (small-build noise band) at the Wiener
bound. After the long run the small build is still 1.6 dB below the large
build, 15 taps close the gap (31.98 against 31.94 dB), and the narrower bank
passband gains nothing (30.28 dB). At full convergence the bound leaves 1.5
dB between the builds with their own passbands, 0.7 dB of it from the wider
small-build passband.

Taken as Gaussian noise added to the channel's, a floor of MER M costs 10
log10(1 + 10^((E - M) / 10)) dB of Es/N0 at an operating point E. At the
Es/N0 of the theoretical 32QAM BER of 1e-3 (20.06 dB in
``dv/units/model_rx/ber_theory.py``) the as-is floors cost 0.59 dB in the
small build and 0.42 dB in the large build, so the tap count accounts for
about 0.17 dB of the small build's 32QAM penalty there. For 16QAM the
difference is 0.07 dB and for QPSK 0.02 dB.

Small windows on a clean channel
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The clean-channel BER of 16QAM, 32QAM and 64QAM at A = 32, 64 and 96 in the
carrier recovery specification (section Estimate accuracy) comes from the
penalty harness, built with the gcc line of ``PENALTY_BUILD`` as ``make
penalty`` builds it. Each run is

.. code-block:: none

   penalty P format=F channel=awgn window=W esn0=60 seed=S min=200 max=200 errors=1000000000000

with P = 128 or 64, F = 1, 2 or 3, W the ``CPR_A`` code (0, 1 and 2 for
A = 32, 64 and 96) and four channel draws (S = 1 to 4). The channel is AWGN
at Es/N0 60 dB without phase noise, dispersion, rotation, skew or offsets.
Each run starts cold with the format and A of the run, settles for 8
superframes after its first valid LLR and scores 200 superframes, so every
row below counts 800 superframes. No run lost lock, and the 60 runs took 1,087 processor
seconds, two at a time.

.. list-table:: Clean-channel runs, four draws of 200 superframes each
   :header-rows: 1

   * - Build
     - Format
     - A
     - Bit errors
     - Bits
     - Sub-blocks turned past 45°
   * - large
     - 16QAM
     - 32
     - 180
     - 50,207,104
     - 0
   * - large
     - 16QAM
     - 64
     - 0
     - 50,207,104
     - 0
   * - large
     - 16QAM
     - 96
     - 0
     - 50,207,104
     - 0
   * - large
     - 32QAM
     - 32
     - 93,030
     - 62,758,880
     - 5
   * - large
     - 32QAM
     - 64
     - 65
     - 62,758,880
     - 0
   * - large
     - 32QAM
     - 96
     - 0
     - 62,758,880
     - 0
   * - large
     - 64QAM
     - 32
     - 575,005
     - 75,310,656
     - 9
   * - large
     - 64QAM
     - 64
     - 4,072
     - 75,310,656
     - 0
   * - large
     - 64QAM
     - 96
     - 111
     - 75,310,656
     - 0
   * - small
     - 16QAM
     - 32
     - 251
     - 50,155,520
     - 0
   * - small
     - 16QAM
     - 64
     - 0
     - 50,155,520
     - 0
   * - small
     - 16QAM
     - 96
     - 0
     - 50,155,520
     - 0
   * - small
     - 32QAM
     - 32
     - 94,359
     - 62,694,400
     - 10
   * - small
     - 32QAM
     - 64
     - 175
     - 62,694,400
     - 0
   * - small
     - 32QAM
     - 96
     - 0
     - 62,694,400
     - 0

Between 80% (small-build 16QAM at A = 32) and 100% of the bit errors of a
row lie in sub-blocks of the frame output whose least-squares gain is turned
by more than 6 degrees (``turned_errors``), so the floor comes from the
phase estimate. Sub-blocks turned past 45 degrees at the frame output
(quadrant slips) carry under 1% of the errors. Over the four draws the BER spans 2.4e-7 to 7.7e-6 for large-build 16QAM at
A = 32 and 1.6e-6 to 8.7e-6 in the small build, 1.4e-3 to 1.6e-3 for 32QAM
at A = 32 and 7.5e-3 to 7.7e-3 for 64QAM at A = 32. The 65 large-build
32QAM errors at A = 64 all fall in one draw.

Acquisition
-----------

The acquisition harness ``dv/units/acquire/test_acquire.c`` runs the chained
receiver model ``dv/model/msl_model_rx.c`` one clock per call, with the same
port-level inputs as the RTL. It programs the receiver over the model's APB
port as software would (dispersion bank, skew, gains, labels, sequencer steps,
``APPLY_NOW`` and ``START``) and keeps ``m_axis_tready`` high. The channel
generator produces every ADC block, and its synthesizer follows
``synth_freq_corr`` after 32 cycles. The symbols to acquisition are counted
from the cycle that ``rst_n`` is released to the first beat with
``m_axis_tvalid``, so register programming is included. The bit error ratio
is taken from the sign of the LLRs against the transmitted labels over four
superframes, after pairing the received superframes with the transmitted ones
on a beat that carries payload.

The channel is the acceptance channel with every impairment at once:

.. list-table::
   :header-rows: 1

   * - Impairment
     - Value
   * - Chromatic dispersion
     - impulse response filling the span (theta / pi = 256 samples large,
       128 small), 2116 and 4231 ps/nm at 1550 nm, compensated by bank 0
   * - Polarization rotation
     - 0.6 rad with a 1.1 rad phase, or pi/2 for the exchanged case
   * - Skew
     - 0, +0.25, -0.375 and +0.125 samples on XI, XQ, YI and YQ, cancelled
       through ``CFG_SKEWn``
   * - Sampling clock
     - +20 ppm, -20 ppm with a static timing phase of 0.4 sample
   * - Carrier offset
     - -2.5, 0 and +2.5 GHz, a drift of 200 Hz per cycle after lock
   * - Phase noise and noise
     - Wiener, 200 kHz combined linewidth, Es/N0 = 9.8 dB

.. list-table::
   :header-rows: 1

   * - Test
     - Build of the model
     - What it checks
   * - ``acquire_large``, ``acquire_small``
     - P = 128, P = 64
     - Cold start at +2.5 GHz within 2,000,000 symbols, BER after lock, the
       integral path holding the clock offset, the NCO range, relock after a
       forced loss of frame
   * - ``acquire_range_large``, ``acquire_range_small``
     - P = 128, P = 64
     - Cold start at -2.5 GHz, then a load of the NCO at the upper edge of
       its range. The loss must end in a timing range error, and the
       receiver must relock within 2,000,000 symbols with BER below 1e-2.
   * - ``acquire_exchanged_large``, ``acquire_exchanged_small``
     - P = 128, P = 64
     - Cold start at 0 GHz with X and Y exchanged by the channel. The frame
       must be found swapped and the BER after lock must be below 1e-2.
   * - ``make acquisition``, ``sweep``
     - both
     - Cold start and loss-of-frame relock at -2.5, 0 and +2.5 GHz
   * - ``make acquisition``, ``relock``
     - both
     - Relock after 64 cycles of ``adc_valid`` low and after a timing range
       error forced by ``TIM_LOAD`` to the edge of the range
   * - ``make acquisition``, ``loops``
     - both
     - -20 ppm with a static timing phase and a carrier drift, the equalizer
       update loop, a one-symbol slip each way, and X and Y exchanged by the
       channel

The regression tests run on the P = 32 testbench build, because the
testbench holds no RTL, and give up at 4,000,000 symbols. ``make
acquisition`` is outside CI and gives up at 10,000,000 symbols, so a late
lock still gives its figure.

The equalizer update loop is measured at the top level with a second copy of
the chained model. Both copies commit a covariance window at the same
superframe, the second one a different window, so only the carrier phase and
the DD error of the blocks from the boundary on differ. The cycles from the
commit block leaving the equalizer to the first equalizer output that differs
between the copies are the update loop, output to the first output on new
taps. The DD step code is set to 1 before, so a single changed error shows in
the output. The measurement runs last in its test, after the carrier drift,
because the DD step code 1 loses the frame within a few superframes.

The carrier-step case judges the delay that the NCO and the sampling clock
add together, because the integral path of the timing loop moves a static
delay step into the clock phase, and the alignment step restores whole
symbols. At P = 32 the step runs from -1.25 to +1.25 GHz, because 2.5 GHz
lies outside the coarse estimator's range at 15.36 GBd. That step moves the
group delay by 5.208 samples, as 0 to 2.5 GHz does at full width.

The large build starts its timing loop at a gain of kp = 1 with a
3,000-cycle timing step, and software commits kp = 2 two superframes after
the first valid LLR, which lowers the NCO jitter by about 7% (0.0080 against
0.0086 sample rms on average over eight draws at +2.5 GHz, ``acquire 128
spread draws=8 spread_cfo=2.5`` as it is and with ``track_kp=1``). Both
figures are taken over 8,192 cycles. After the first lock the timing step of
every build is shortened to 512 cycles, because the integral path keeps the
clock through a loss of lock. The testbenches and both harnesses program this
sequence.

The last full run of ``make acquisition DRAWS=8``, on the tree with the drift
integrator of the frequency loop, passed all of its 360 checks and gave the
table below. Symbols are counted to the first valid LLR beat from reset
release. The BER is taken over four superframes from two superframes after
lock, and the NCO jitter over 8,192 cycles from the same point. The cold-start
and pull-in columns are the same as in the run before, on the tree that holds
the ring-selected coarse estimate.

.. list-table:: Cold start over eight channel draws per offset, ``make acquisition DRAWS=8``
   :header-rows: 1

   * - Build
     - Offset
     - Fastest cold start
     - Slowest cold start
     - Slowest clock pull-in
     - Worst BER after lock
     - Worst NCO jitter (sample rms)
   * - large
     - -2.5 GHz
     - 1,466,240
     - 1,482,624
     - 422,656
     - 1.82e-3
     - 0.0107
   * - large
     - 0
     - 1,466,240
     - 1,507,200
     - 326,912
     - 1.72e-3
     - 0.0089
   * - large
     - +2.5 GHz
     - 1,466,240
     - 1,490,816
     - 309,632
     - 1.80e-3
     - 0.0095
   * - small
     - -2.5 GHz
     - 671,360
     - 695,936
     - 203,264
     - 1.69e-3
     - 0.0098
   * - small
     - 0
     - 671,360
     - 712,320
     - 246,464
     - 1.91e-3
     - 0.0113
   * - small
     - +2.5 GHz
     - 671,360
     - 704,128
     - 544,960
     - 1.77e-3
     - 0.0118

Every step before the frame search lasts its programmed dwell. A large-build
cold start therefore spends 305,152 symbols on register programming and the
dispersion step, 374,272 in the timing step, 509,440 in CMA, 137,728 in RDE
and 120,832 in the frequency step. The small build spends 87,040, 187,136,
254,720, 68,864 and 60,416. Only the frame search, alignment and tracking
steps vary between draws (18,816 to 59,776 symbols large, 13,184 to 54,144
small), and they make up the whole spread of the table. The slowest large
cold start leaves a margin of 24.6% to the 2,000,000 symbols of the
specification.

In the same run a relock after loss of signal took 865,152 symbols large and
447,872 small, a relock after a timing range error 929,664 and 484,224, and a
relock after loss of frame 66,944 to 83,328 and 33,472 to 49,856. The loss is
forced after the jitter window, so it now falls later in the frame. With a
jitter window of the BER count alone (``jitter_cycles=256`` large and 512
small) the relocks after loss of frame take 50,560 to 66,944 and 33,472 to
41,664 symbols, as in the run before. The small-build ``clock`` case (-20 ppm
with a static timing phase) locked with a BER of 1.87e-3, and the large-build
relock after loss of signal with 2.00e-3. Before the frequency unit tracked on pilot pairs inside a block,
these two cases gave 6.42e-2 and 0.104, because the word handed over to
tracking was tens of MHz off and the loop removed it only slowly.

Dense formats
^^^^^^^^^^^^^

The coarse estimate of the dense formats was measured in the acquisition
harness with ``format=`` at the Es/N0 where theory gives a BER of 1e-3
(16.5, 19.5 and 22.5 dB), with KC 8, or KC 10 for 32QAM, four draws at P = 32
and one per offset in the full-width builds. The word handed over to tracking
at P = 32, 32QAM, +1.25 GHz was within 63,900 units of the offset in all 12
draws (rms about 32,000, tracking range 65,536), against 230,500 and 467,300
units off before the ring windows. The window edges are checked bit for bit
against the model by ``freq_random_p32``. The estimate itself is checked on
the grid level and off it by ``freq_coarse_qam16_p32``,
``freq_coarse_qam32_p32``, ``freq_coarse_qam64_p32``,
``freq_coarse_qam32_low_p32`` (gain 0.88) and ``freq_coarse_qam64_high_p32``
(gain 1.1). Each must hand over a word within 2e-3 cycle per symbol of the
offset, which is half the tracking range.

.. list-table:: Dense cold starts in the acquisition harness (symbols to the first valid LLR)
   :header-rows: 1

   * - Build
     - Format
     - Offset
     - Symbols
     - BER after lock
   * - P = 32
     - 32QAM, KC 10
     - +1.25 GHz
     - 265,952 to 519,904 (4 draws)
     - 4.3e-2 to 8.7e-2
   * - small
     - 32QAM, KC 10
     - -2.5, 0, +2.5 GHz
     - 679,552, 671,360, 679,552
     - 4.3e-2 to 8.7e-2
   * - large
     - 32QAM, KC 10
     - 0 GHz
     - 1,466,240
     - 1.21e-1
   * - large
     - 32QAM, KC 10
     - -2.5, +2.5 GHz
     - 2,357,888, 2,357,888
     - 1.34e-2, 2.03e-2
   * - P = 32
     - 16QAM, KC 8
     - +1.25 GHz
     - 265,952 (2 draws)
     -
   * - large
     - 16QAM, KC 8
     - +2.5 GHz
     - 1,466,240
     - 5.75e-3
   * - P = 32
     - 64QAM, KC 8
     - +1.25 GHz
     - 265,952 (2 draws)
     -
   * - large
     - 64QAM, KC 8
     - +2.5 GHz
     - 1,481,344
     - 7.16e-2

The large-build rows at +/-2.5 GHz for 32QAM and at +2.5 GHz for 64QAM were
run again on the tree with the refinement passes, with the program that
``make acquisition`` builds, in its ``case`` scenario (for example
``acquire 128 case format=2 cfo=2.5 esn0=19.5 kc=10 relock=0``), because
``make acquisition`` itself runs every scenario of both builds. The other
rows are from the single-stage tree. The 32QAM cold start now
locks at both edges, but only after one timeout of the frame step, 357,888
symbols past the 2,000,000 of the specification. The BER after lock is taken
from two superframes after the first valid LLR and still falls after that.
With ``ber_trace=12`` the 32QAM BER at +2.5 GHz fell from 3.3e-2 in the first
superframe to 1.0e-2 to 1.3e-2 in superframes 8 to 11, with a frequency error
of 0.1 MHz, and 1.01e-2 over the four superframes after that. The 64QAM
start hands 131 MHz of frequency error to tracking. With ``ber_trace=16`` it
fell to 4.9 MHz and the BER from 1.9e-1 to 5.2e-3 by superframe 15, and
5.48e-3 over the four superframes after that. Before the refinement the BER
after lock of 32QAM and 64QAM was set by the single-stage phase estimate
(see Phase-estimate stand-ins). QPSK is
unchanged bit for bit by the ring windows, and the steps of ``make
acquisition`` run one at a time with two draws passed all 182 checks (large
1,466,240 to 1,474,432 symbols, small 671,360 to 704,128, worst BER after
lock 1.84e-3).

Known failures in detail
------------------------

This section gives the measurements behind the known-issues list of the
README. Every test of ``dv/known_failures.list`` is named here. Those tests
still run in ``make test`` or ``make regress`` and fail neither target.

64QAM phase-estimate floor
^^^^^^^^^^^^^^^^^^^^^^^^^^

With the two refinement passes in the fixed model, large-build 64QAM is
0.50 dB from theory at BER 1e-3 on the ``phase`` channel (``make penalty
PENALTY_ARGS="--channels phase"``), within its budget of 1.5 dB. It still
levels off between 6e-6 and 9e-6 at 28 and 29 dB, so the floor check fails.
That check asks for a point whose BER is below 1e-5 with 95% confidence.
The floating-point twin of the carrier recovery gives the same level, and on
AWGN alone the BER keeps falling, so the level comes from tracking the
phase noise over the window of A = 96 (see Present design). Before the
refinement the single-stage estimate levelled off between 1e-3 and 2.2e-3,
because of its self-noise of about 2.5 degrees rms at A = 96.

With the refinement in the RTL, ``top_fmt_qam64_p32`` runs at 4.85e-3 at
23 dB (2.19 dB from theory, 3.18 dB before) and fails its budget, and
``top_fmt_qam64_large`` passes at 1.56 dB (2.53 dB before). A 64QAM cold
start runs at 6.77e-3 after lock at P = 32 (``top_acquire_qam64_p32``, 1.17e-2
before) and 5.26e-3 in the large build, both within 1e-2. See Carrier
recovery refinement runs for the settling and acquisition checks of the
P = 32 figure.

32QAM phase estimate and acquisition
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With the unclamped lift and the two refinement passes in the fixed model,
32QAM is 1.06 dB (large) and 1.14 dB (small) from theory at BER 1e-3 in ``make
penalty PENALTY_ARGS="--channels phase"``, within its budget of 1.5 dB. Scored
over 8 superframes per point the small build gives 1.69 dB at 1e-3 with one
channel seed and 1.24 dB with another, so its margin is within the spread of
the runs (see Present design). The PCPE stage alone is 3.07 dB (large) and
3.55 dB (small) from theory at 1e-2, because its estimate rests on the lifted
inner ring, one symbol in eight. The top-level figures below were measured on
the single-stage RTL and were not rerun. After a switch from a locked format,
32QAM ran at 4.8e-2 to 5.4e-2 at 19 dB at P = 32 (theory 3.3e-3,
``top_switch_*_qam32_p32``).

32QAM acquires from a cold start in the P = 32 and small builds, and in the
large build at the edge of the range only late. The coarse frequency estimate
keeps only the rings on the grid diagonals, with windows set against the
measured symbol power. In the acquisition harness at 19.5 dB with KC 10,
P = 32 at +1.25 GHz locked in 265,952 to 519,904 symbols over four draws, and the
small build in 671,360 to 679,552 symbols at -2.5, 0 and +2.5 GHz. In the
large build at +/-2.5 GHz the coarse word was 47,000 to 65,000 units off on
the single-stage tree, the frame step times out, and the frequency step begins
again only after 1.33 million symbols. With the refinement passes the retry
locks, at 2,357,888 symbols at both edges, which is still beyond two million
(see Dense formats). At 0 GHz the large build locked in 1,466,240 symbols.
During the radius-directed step the equalizer holds the 32QAM output power 15
to 25% below the grid, which is why fixed ring windows failed. Whether this
adds to the 32QAM floor was not looked into.

With the refinement passes in the RTL, ``top_acquire_qam32_large`` reaches
its first valid LLR after 2,488,960 symbols, against 2,357,888 at both edges
in the acquisition harness, and ``top_acquire_qam32_p32`` and
``top_acquire_qam32_small`` pass at 9.45e-3 and 7.62e-3 after lock (see
Carrier recovery refinement runs). The rest of this paragraph describes the
single-stage tree.
``top_acquire_qam32_p32`` reached valid LLRs in 1,011,424 symbols at KC 8 and
306,912 at KC 10, and failed only its BER bound (3.0e-2 to 3.7e-2 at 20.1 dB
against 1e-2, the floor above). ``top_acquire_qam32_small`` locks in 695,936
symbols and ``top_acquire_qam32_large`` locks at +2.5 GHz, but both run
above 1e-2 after lock.

Three-stage coarse estimate
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Large-build 32QAM took 2,357,888 symbols to its first valid LLR with the
single coarse window, because the frame search started with a word too far
off and the frame step timed out back to CMA once. With the acquisition
harness's settings the large build entered the frequency step near cycle
10,236 (1.31 million symbols), the one coarse word at KC 10 came about 1,040
cycles later, and the retry cost about 6,700 cycles, which is 857,600 symbols
at P = 128 against 428,800 at P = 64. Over 24 draws at -2.5, 0 and +2.5 GHz
the first coarse word was off by 72,700 units rms (188,900 at most) in the
large build and 37,300 (78,300) in the small build. The frame search found the
frame on its first attempt only within about 10,000 to 25,000 units. The pair
count per update, the unit of F, the CORDIC error (2,560 units), the
accumulator and ψ are the same in both builds and far from limiting. What
differs is the equalizer output during RDE: the signal-to-noise ratio of one
ring-windowed pair product at the time of the coarse step was 0.012 to 0.11
on the large build's first attempt, 0.10 to 0.15 in the small build and 0.14
to 0.16 on the large build's retry, with the level Lv 13.6 to 20.3 million
against 20.1 to 22.2 million. More lanes at lag 1 did not help (every lane
of the large build still left 13,000 to 30,000 units rms), so the estimate now
runs in three stages of lag 1, 4 and G on the derotated output, as the
frequency unit specification describes.

.. list-table:: Symbols to the first valid LLR, acquisition harness (``case`` scenario, 19.5 dB, KC 10)
   :header-rows: 1

   * - Build, offset
     - Single coarse window
     - Three stages, 8 draws
   * - Large, -2.5 GHz
     - 1,505,920 to more than 3 million, 3 of 4 over 2 million
     - 1,768,064 to 1,800,832
   * - Large, 0
     - 1,481,344 to more than 3 million, 1 of 4 over 2 million
     - 1,768,064 to 1,776,256
   * - Large, +2.5 GHz
     - 1,497,728 to more than 3 million, 3 of 4 over 2 million
     - 1,768,064 to 1,776,256
   * - Small, -2.5 GHz
     - 707,712 to 1,174,656
     - 830,592
   * - Small, +2.5 GHz
     - 1,141,888 to 2,550,912, 1 of 4 over 2 million
     - 830,592

No draw of the three-stage estimate needed a frame retry. The word of stage C
was within 4,300 units on 23 of the 24 large-build draws and within 1,148 in
the small build. Large-build draw 2 at -2.5 GHz left stage A 267,541 and
stage C 41,978 units off, locked in 1,800,832 symbols and ran at a BER of
0.37 after lock, because its equalizer output was too poor for a blind
estimate. QPSK, 16QAM and 64QAM reached valid LLRs in 1,481,344 symbols
(large) and 683,136 (small) at each offset. Relock of large-build 32QAM took
58,752 symbols after a frame loss and 1,163,392 to 1,171,584 after a signal
loss. These are runs of the program that ``make acquisition`` builds, for
example ``acquire 128 case format=2 kc=10 esn0=19.5 cfo=2.5 relock=0
draw=0``, on the model before the word clear on entry into COARSE, which
changes nothing in a cold start from F = 0. The whole ``make acquisition``
target was not run. Its loops scenario, run alone in the large build, fails its two slip alignment checks
when the cold start locks at 1,481,344 symbols, because the slip then falls at
cycle 19,966, where the frame is lost after the alignment step, and the
single-window model fails the same way when it locks at that time.

Frequency unit tests of the coarse stages
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The frequency unit testbench runs the coarse estimate through all three
stages in every format at zero offset and at both range edges
(``freq_coarse_<format>_{minus,zero,plus}_{large,small}``), and three further
cases check the rules that the design review added:

- ``relock`` locks at one edge of the range, moves the carrier to the other
  edge and runs COARSE again after HOLD. It must reach the new offset within
  the three coarse stages, which needs the word clear on entry into COARSE
  (``freq_relock_p32``: -0.081385 turn per symbol against -0.0814,
  ``freq_relock_small``: -0.081392).
- ``short_exit`` leaves COARSE for three cycles while the stage C sum is in
  the CORDIC, and checks that the word stays zero until the first stage A
  result of the new entry (``freq_short_exit_p32`` and
  ``freq_short_exit_small``).
- ``tainted_pull`` pulls in 64QAM with every window tainted, and checks that
  the first step is the residual clipped to the QPSK bound and shifted by KP
  (16,383 units for a residual of 40,000 in ``freq_tainted_pull_p32``, 2,999
  for 6,000 in ``freq_tainted_pull_mid_p32``).

Every case compares the unit with the model in every cycle. The 17 P = 32
frequency tests of both lists, ``freq_relock_small``,
``freq_short_exit_small`` and ``freq_random_small`` pass on the present RTL
with no mismatch (``make sim TEST=...``). The 46 ``freq_*`` tests of every
build passed on the RTL of the three stages before the review's three rules.
The large-build frequency tests were not run on the present RTL, and no
planted-bug copy has shown that the three new cases fail without the rules.

Dense formats at the top level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests now pass at the demapper's LLR scale (see Top-level 32QAM and
64QAM gap below), and this paragraph describes them at the scale of 16 they
used before. With the refinement passes in the RTL, 32QAM is 2.03 dB from theory at its
operating point in ``top_fmt_qam32_p32`` and 2.11 dB in
``top_fmt_qam32_small``, and 64QAM is 2.19 dB in ``top_fmt_qam64_p32``,
against the budget of 1.5 dB. ``top_fmt_qam64_large`` passes at 1.56 dB,
within the budget plus three standard deviations. ``make penalty`` gives
32QAM 1.06 dB (large) and 1.14 dB (small) at BER 1e-3. The top-level tests
score 3 or 8 superframes at a BER near 1e-2, after a cold start at that
Es/N0. Settling 16,384 and 32,768 blocks in place of 4,096 gives 1.83 and
1.76 dB for 32QAM at P = 32. In the model a cold start at the operating
point leaves 12% (small 32QAM) to 29% (large 64QAM) more errors than one at
a higher Es/N0, so part of the loss is the equalizer's convergence at the
operating point. The rest of the gap to the penalty harness is not
isolated. These runs are listed in Carrier recovery refinement runs.

``top_fmt_qam32_large`` locks at 1,958,144 symbols with KC 10 and loses the
frame about 230 cycles later, with the frequency word at 33,280 units when
the LLRs start. This is the large-build 32QAM cold start of 32QAM phase
estimate and acquisition.

The rest of this section and its table describe the earlier tree named in
the table title.
The formats flow acquires with the KC that ``doc/units/freq.rst`` asks for
in each format (8 for 16QAM and 64QAM, 10 for 32QAM, 6 for QPSK), and after
lock commits KC 6 two superframes ahead, checks that the commit reaches the
output and that the staged ``CFG_FRQ`` reads 0x00030106, and then scores
eight superframes. The bound of each run is the BER of theory at the
specification's budget (1.0 dB for QPSK and 16QAM, 1.5 dB for 32QAM and
64QAM) plus three standard deviations of the error count of the run. The
small and large dense runs are at 16, 19 and 22 dB, 0.5 dB below where theory
gives 1e-3, so the budget is checked there at a theory BER of 1.8e-3 to
3.3e-3.

.. list-table:: Formats flow with the acquisition KC (``make sim``, the tree before the drift integrator)
   :header-rows: 1

   * - Test
     - Result
     - Symbols to lock
     - BER (Es/N0)
     - From theory (dB)
     - Bound
   * - ``top_fmt_qpsk_p32``
     - PASS
     - 280,128
     - 1.207e-3 (10 dB)
     - 0.36
     - 3.091e-3
   * - ``top_fmt_qam16_p32``
     - PASS
     - 273,600
     - 1.905e-3 (17 dB)
     - 1.06
     - 2.375e-3
   * - ``top_fmt_qam32_p32``
     - FAIL, listed
     - 275,776
     - 3.713e-2 (20 dB)
     - 4.33
     - 6.359e-3
   * - ``top_fmt_qam64_p32``
     - FAIL, listed
     - 282,304
     - 1.027e-2 (23 dB)
     - 3.31
     - 3.497e-3
   * - ``top_fmt_qam16_small``
     - PASS
     - 696,960
     - 4.344e-3 (16 dB)
     - 0.97
     - 5.030e-3
   * - ``top_fmt_qam32_small``
     - FAIL, listed
     - 1,602,176
     - 5.372e-2 (19 dB)
     - 4.13
     - 1.306e-2
   * - ``top_fmt_qam16_large``
     - PASS
     - 1,923,328
     - 3.584e-3 (16 dB)
     - 0.74
     - 5.030e-3
   * - ``top_fmt_qam32_large``
     - FAIL, listed
     - 1,949,440
     - lost the frame after lock
     - -
     - -
   * - ``top_fmt_qam64_large``
     - FAIL, listed
     - 1,932,032
     - 1.187e-2 (22 dB)
     - 2.56
     - 6.727e-3

In every run the RTL and the model agreed exactly and the latency was the
specified 125, 129 and 134 cycles. The P = 32 and small runs used the flow
before its settle watchdog was moved to count from the end of the KC commit
(the large build's commit takes 250 to 280 cycles, more than the 256-cycle
margin of the old watchdog), and the watchdog did not fire in them. The
32QAM and 64QAM runs lock and then sit on the floors described above.
``top_fmt_qam32_small`` needed three coarse tries (two frame timeouts).
``top_fmt_qam32_large`` lost the frame about 244 cycles after lock, while
the KC commit was in flight, relocked 395 cycles later with the word at
19,904 and settled at a BER near 0.21, so its settle watchdog failed the
run. None of these runs has been repeated with the drift integrator of the
frequency unit.

The acquisition flow gives ``top_acquire_qam16_large`` and
``top_acquire_qam64_large`` 5.93e-3 and 9.91e-3 after lock against the bound
of 1e-2 (theory 1.05e-3 at 16.5 and 22.5 dB). ``top_acquire_qam32_p32`` and
``top_acquire_qam32_small`` lock and then miss 1e-2 (3.7e-2 and 3.2e-2).
``top_acquire_qam32_large`` locks at +2.5 GHz but runs at 0.146 after lock,
which is the large-build 32QAM cold start described above. Every QPSK run
passes in every build, ``top_fmt_qpsk_large`` at 3.28e-3 at 8 dB (0.31 dB
from theory) after a lock at 1,923,328 symbols.

Refinement at carrier steps
^^^^^^^^^^^^^^^^^^^^^^^^^^^

``cpr_slip_large`` applies eight carrier steps of 50° in 32QAM and 64QAM at
A = 96 and A = 256, and compares the decision errors at the carrier recovery
output with those in the PCPE stage's own symbols. It fails for 32QAM at
A = 96, with 157 output errors against 143. Each refinement pass leaves out
of its window every sub-block whose phase is a quarter quadrant or more from
the centre's, but a sub-block next to a step can still be pulled by a
neighbour whose phase lies between the two sides of the step. 64QAM, and
32QAM at A = 256, give fewer errors than the PCPE stage in the same test.
``cpr_slip_p32`` and ``cpr_slip_small`` pass.

Top-level 32QAM and 64QAM gap
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_fmt_qam32_p32``, ``top_fmt_qam32_small`` and ``top_fmt_qam64_p32``
end 2.03, 2.11 and 2.19 dB from theory, while ``make penalty`` gives 1.06
and 1.14 dB for 32QAM at BER 1e-3. The penalty harness was run under the
conditions of these tests, one stage at a time made ideal, to find where the
difference comes from. Most of it is the LLR scale that the testbench
programs. A scale of 16 rounds many LLRs to zero, and the testbench scores
the sign bit of a zero LLR as bit 0.

Each run copies one test. It uses the ``phase`` channel at the test's
Es/N0, channel seed and frame offset, and a cold start at that Es/N0 with the
acquisition KC of the format. KC 6 is committed after lock, 4,096 blocks
settle, and 3 superframes (P = 32) or 8 (small build) are scored. The loss
is the Es/N0 of the run minus the theoretical Es/N0 at the measured BER, as
the test computes it. The test's own seed is the first, each further seed
adds 1000, and the error and bit counts are summed over the seeds. You build
the harness with ``make penalty`` (or with the gcc line of
``PENALTY_BUILD``) and run the table with

.. code-block:: none

   python3 dv/units/penalty/gap.py --binary build/penalty/penalty --out build/gap \
       --seeds 6 --tests top_fmt_qam32_p32 top_fmt_qam64_p32
   python3 dv/units/penalty/gap.py --binary build/penalty/penalty --out build/gap \
       --seeds 4 --tests top_fmt_qam32_small

The harness settings that this needs are ``exact_seed=1`` (the seed as
given), ``start_symbol``, ``track_kc``, ``track_mu_dd`` (committed with the
KC after lock), ``settle_blocks`` and ``freeze=1`` (equalizer held in
``MSL_EQ_MODE_HOLD`` from the end of settling), and P = 32 is accepted. Each
point also prints ``genie_frame_errors`` and ``genie_eq_errors``, the errors
of nearest-point decisions after one data-aided complex gain per 32-symbol
sub-block on the frame output and on the equalizer output.

.. list-table:: Loss in dB from theory under the top-level conditions, ``gap.py`` (6 seeds at P = 32, 4 in the small build)
   :header-rows: 1

   * - Variant
     - Harness settings
     - ``top_fmt_qam32_p32``
     - ``top_fmt_qam32_small``
     - ``top_fmt_qam64_p32``
   * - Test as listed
     - ``scale=16``
     - 1.87
     - 2.29
     - 2.19
   * - LLR scale 63
     - ``scale=63``, and every row below
     - 1.20
     - 1.82
     - 1.37
   * - Nearest-point decisions on the frame output
     - 
     - 1.15
     - 1.77
     - 1.32
   * - Ideal ingest
     - ``ideal=ingest``
     - 1.23
     - 1.65
     - 1.36
   * - Ideal timing
     - ``ideal=timing``
     - 1.12
     - 1.69
     - 1.33
   * - Ideal dispersion compensation
     - ``ideal=cdc``
     - 1.22
     - 1.76
     - 1.36
   * - Ideal equalizer
     - ``ideal=equalizer``
     - 1.23
     - 1.64
     - 1.36
   * - Ideal frequency
     - ``ideal=freq``
     - 1.25
     - 1.79
     - 1.36
   * - Carrier recovery twin
     - ``ideal=cpr``
     - 1.25
     - 1.84
     - 1.37
   * - Every stand-in at once
     - ``ideal=all``
     - 1.24
     - 1.71
     - 1.29
   * - Data-aided gain and phase per sub-block, frame output
     - 
     - 0.51
     - 0.54
     - 0.87
   * - Mean gain of the frame output removed before the decisions
     - 
     - 1.09
     - 1.70
     - 1.29
   * - 32,768 blocks of settling
     - ``settle_blocks=32768``
     - 1.03
     - 1.71
     - 1.26
   * - Cold start at 26 dB, then 4,096 blocks at the test's Es/N0
     - ``acquire=26 step=16`` (32 small)
     - 1.21
     - 1.74
     - 1.34
   * - As above, equalizer held after 16,384 blocks at 26 dB
     - ``acquire=26 settle_blocks=16384 freeze=1``
     - 1.18
     - 1.47
     - 1.34
   * - Linewidth giving the large build's phase-noise variance per symbol
     - ``linewidth=50000`` (100000 small)
     - 0.94
     - 1.58
     - 0.93
   * - Decision-directed step after lock
     - ``track_mu_dd=7``, ``9`` or ``10`` (8 as listed)
     - 1.22 to 1.26
     - 1.80 to 1.88
     - 1.37 to 1.39
   * - 1 dB above the test's Es/N0, cold start included
     - ``esn0=21``, ``20``, ``24``
     - 1.19 (1.36e-3)
     - 1.45 (5.11e-3)
     - 1.58 (1.15e-3)
   * - Measured BER at LLR scale 63
     - 
     - 4.05e-3
     - 1.52e-2
     - 2.48e-3
   * - Theory at the test's Es/N0
     - 
     - 1.08e-3 (20 dB)
     - 3.31e-3 (19 dB)
     - 5.99e-4 (23 dB)

The LLR scale accounts for 0.67, 0.47 and 0.82 dB. The scale that makes the
LLR the natural log-likelihood ratio, ``K = 1024 G / N0`` (see the soft
demapper specification), is 107 for 32QAM at 20 dB, 85 at 19 dB and 122 for
64QAM at 23 dB. At 16 an LLR is 0.13 to 0.19 times the natural value, so it
rounds to zero wherever the natural value is below 2.6 to 3.8. At 63, the
largest scale, the LLR signs are within 0.05 dB of nearest-point decisions.

The RTL gives the same. ``program_receiver`` of the top-level testbench now
takes the scale as ``+llr_scale`` (16 when it is not given). Run from lists
that add ``+llr_scale=63`` to the test entries (``dv/run_tests.sh --list``),
``top_fmt_qam32_p32`` passes at 1.46 dB (5.152e-3, 1,217 errors in
236,220 bits) and ``top_fmt_qam64_p32`` at 1.38 dB (2.487e-3, 705 errors in
283,464 bits), against 2.03 and 2.19 dB at scale 16 in the same build. The
RTL and the model agreed exactly in all six runs. ``top_fmt_qam32_small``
gives 1.61 dB at scale 63 (1.313e-2, 8,268 errors in 629,920 bits) against
2.11 dB at 16, and it still fails, by 0.5% of its bound of 1.306e-2.

No stage made ideal gains more than 0.18 dB, and every stand-in at once
gains at most 0.11 dB, so the rounding of the units is not the gap. What
remains is the MER of the equalizer output and, above all in 32QAM, the
carrier phase. Decisions after a data-aided gain and phase per sub-block
lose 0.51, 0.54 and 0.87 dB, close to the MER deficit of the equalizer
output (19.53, 18.48 and 22.16 dB at Es/N0 20, 19 and 23 dB). The phase
estimate of the carrier recovery adds 0.64, 1.23 and 0.45 dB to that, and its
floating-point twin adds the same, so this belongs to the algorithm at A = 96
and not to its wordlengths. The P = 32 build runs at 15.36 GBd and the small
build at 30.72 GBd, so the 200 kHz linewidth gives them 4 and 2 times the
phase-noise variance per symbol of the large build. The linewidth that
gives the large build's variance removes 0.26, 0.24 and 0.44 dB.

The cold start at the operating point costs little once 4,096 blocks have
passed. Per window of 1,024 blocks after lock, 32QAM at P = 32 loses 1.98 dB
in the first window and 1.0 to 1.3 dB from the second window to the 24th,
while the MER of the equalizer output still rises from 19.52 to 19.67 dB.
64QAM goes from 1.46 dB to 1.27 dB over the same windows (harness with
``settle_blocks=256 min=4 max=4`` and 24 points at the test's Es/N0, 6
seeds). A different decision-directed step after lock moves none of the
three tests by more than 0.06 dB. Only the small build gains from an
equalizer that converged at 26 dB and was then held (0.35 dB).

The tests score their loss at their own BER, not at 1e-3. At P = 32 the
operating points give 4.1e-3 and 2.5e-3, close to the 1e-3 of the budget.
The small build runs at 19 dB, 1.06 dB below where theory reaches 1e-3, and
measures 1.5e-2, where decision errors degrade the phase estimate most, so
its loss there is 0.37 dB larger than at 20 dB (below). The spread between channel seeds is larger than the counting
statistics. At LLR scale 63 the loss of single seeds spans 0.92 to 1.50 dB
for 32QAM at P = 32 (the test's own seed gives the 1.50), 1.61 to 1.92 dB
in the small build and 1.32 to 1.42 dB for 64QAM. The three standard
deviations that the testbench adds to the budget assume independent symbols.
They move the bound to a loss of 1.71, 1.60 and 1.83 dB.

The small build stays over its bound because of where it is measured. One dB
higher, at 20 dB and 5.1e-3, its loss is 1.45 dB. The equalizer of the small
build settles 2.4% below the grid at 19 dB (mean gain 0.976, against 0.995
for an equalizer that converged at 26 dB and was then held), but removing
the mean gain gains only 0.07 dB, and the decision-directed step does not
move it. The 0.35 dB of the held equalizer was not traced further. 64QAM at
P = 32 loses more at 24 dB (1.58 dB at 1.15e-3) than at 23 dB, which is the
phase-noise floor at four times the large build's variance per symbol.

Two changes follow, and neither is made here. The dense-format tests should
score with LLR scale 63, either by ``+llr_scale=63`` on their entries or by
programming ``K = 1024 G / N0`` limited to 63. With that, the P = 32 tests
pass as measured above. The small-build 32QAM test should run where theory
reaches 1e-3 or 0.5 dB below it, as the formats flow intends for its
other dense runs. It runs at 19 dB, 1.06 dB below the 20.06 dB of theory at
1e-3, and only 20 dB was measured here. Neither change needs the RTL, and
the budget stays as specified. ``top_fmt_qam32_large``, ``top_fmt_qam64_large`` and the small and
large 16QAM tests were not run with the new scale.

The dense ``top_fmt_*`` entries now run with ``+llr_scale=63``, the scale of
the demapper specification limited to its field, and the operating points
are unchanged. On the tree before the coarse stages ``top_fmt_qam32_p32``
passed at 1.46 dB, ``top_fmt_qam64_p32`` at 1.38 dB and
``top_fmt_qam64_large`` at 0.80 dB, and ``top_fmt_qam32_small`` failed at
1.61 dB (BER 1.313e-2 against an accepted 1.306e-2). On the present tree
``top_fmt_qam32_small`` passes at 1.60 dB, inside its allowance of 1.5 dB
plus three standard deviations of the count, so it left the list of known
failures with that small margin (``make sim TEST=...``).

Small-build 32QAM at the formats operating point
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_fmt_qam32_small`` scores 8 superframes at 19 dB, and its bound of the
budget plus three standard deviations is reached at a loss of 1.60 dB. With
the reset values of the estimator and loop settings it fails at 1.68 dB
(1.385e-2 against 1.306e-2), where the tree before them passed at 1.60 dB.
The entry was also run with ``+seed=`` 4214 to 4222 on both trees (``make
sim``, seed given on the simulator command line). Every run locked after
849,280 symbols, so both trees score the same channel symbols, and the RTL
and the model agreed exactly in all 20 runs.

.. list-table:: Loss from theory of ``top_fmt_qam32_small`` by channel seed (dB)
   :header-rows: 1

   * - Seed
     - Before the reset values
     - Present tree
   * - 4213 (listed)
     - 1.60 PASS
     - 1.68 FAIL
   * - 4214
     - 1.45 PASS
     - 1.65 FAIL
   * - 4215
     - 1.73 FAIL
     - 1.69 FAIL
   * - 4216
     - 1.73 FAIL
     - 1.82 FAIL
   * - 4217
     - 1.77 FAIL
     - 1.82 FAIL
   * - 4218
     - 1.62 FAIL
     - 1.84 FAIL
   * - 4219
     - 1.71 FAIL
     - 1.83 FAIL
   * - 4220
     - 1.61 FAIL
     - 1.60 PASS
   * - 4221
     - 1.65 FAIL
     - 1.77 FAIL
   * - 4222
     - 1.65 FAIL
     - 1.63 FAIL

The mean loss is 1.65 dB before the reset values and 1.73 dB now, so the test
fails on most channel draws on either tree. Its three standard deviations
assume independent symbols and add 586 errors to the count at the budget (one
deviation is 195), while the error count of one run has a standard deviation
of 550 errors from seed to seed, because the errors come in bursts. On the
same channel symbols the present tree has 5.9% more errors in the scored
superframes (7 of 10 seeds) and 1.9% more from 1,024 blocks after lock to the
end of scoring (8 of 10), about 0.08 and 0.025 dB, and 0.2% more in the first
1,024 blocks after lock.

No unit state explains the difference. At the apply command the Gram-Schmidt
estimators of the earlier tree, which adapted at GS shift 0 through reset
and programming, were 500 to 1,600 units from their ideal values, against
30 units now. After lock the correlation stays within 41 units rms now and 92
before, far too little to matter. The equalizer taps at the start of scoring
are the same solution on both trees (centre of energy at tap 5.00 to 5.01,
main energy within 1%, cross taps 35 dB down). The frequency word at lock
differs by up to 500 units, and after lock it moves 4% more on average
(8 of 10 seeds) around the same values. The difference is therefore taken
to be the spread of the adaptive path from a different start, and it was not
traced further.

Signal present through reset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ``top_live_*`` tests keep a clean dual-polarization signal on the ADC
ports while the receiver leaves reset and is programmed. In
``top_live_start_*`` both resets are held for 6 cycles and released with
``adc_valid`` high. Software then writes ``SEQ_STEP1`` to ``SEQ_STEP8``
(``TIMEOUT`` 0xFFFF, ``DWELL`` 20, and 968 for step 5), ``CFG_ING``
0x00000804, ``CFG_SKEW0`` to ``CFG_SKEW3`` (5 samples), ``CFG_TIM``
0x00000C06, ``CFG_EQ`` 0x00080808, ``CFG_FRQ`` 0x00030108 (0x00030106 for
QPSK), ``CFG_DMP_SCALE`` 0x08080808, ``CFG_MODE`` and the 20 label words back
to back, and gives ``APPLY_NOW`` 195 cycles after the release, then
``MON_INTERVAL`` and ``START``. With ``+held_off`` the same test keeps
``adc_valid`` low until ``APPLY_NOW``. In ``top_live_reset_core_*`` the
receiver first locks through the same writes with the signal held off until
``APPLY_NOW``. TREADY is then taken low one cycle in eight, and ``rst_n``
alone is pulsed for 1 to 8 cycles at a drawn point, with a commit of a new
LLR scale armed in about half of the draws. The same writes follow every
release while the signal stays on.

A draw of ``top_live_start_*`` has its own channel seed, frame offset and
carrier phase per polarization (a quarter turn plus up to 7 degrees either
way). A draw passes when the first LLR beat comes in the locked step within
the lock limit (two million symbols), the two superframes that follow half
a superframe after it carry payload bits and no bit error, and every output,
APB response and unit boundary equals the chained model from the release to
the end of the draw. The log ends with one ``DRAW`` line per draw.

Two channels are used. The root-raised-cosine channel of the other
top-level tests runs at its default loading of 64 codes per unit amplitude.
The unshaped channel (``+unshaped``) sends each symbol as one sample on the
even samples with zero between symbols, with the outer level at 96 codes
before the carrier phase, so 16QAM has its points at +/-32 and +/-96 codes
and QPSK at +/-96. Scaled from the quadrature power measured at the default
loading, the Gram-Schmidt g loop at shift 0 has a gain of about 0.17 at the
16QAM loading, against its stability limit of about 0.165, and about 0.29 at
the QPSK loading.

.. list-table:: Signal present through reset
   :header-rows: 1

   * - Tests
     - Channel
     - Format
     - Draws
     - Case
   * - ``top_live_start_qam16_*``, ``top_live_start_qpsk_*``
     - root-raised-cosine
     - 16QAM, QPSK
     - 4
     - Both resets released with the signal on
   * - ``top_live_reset_core_qam16_*``, ``top_live_reset_core_qpsk_*``
     - root-raised-cosine
     - 16QAM, QPSK
     - 4
     - Core reset of 1 to 8 cycles in throttled traffic
   * - ``top_live_unshaped_start_qam16_*``
     - unshaped
     - 16QAM
     - 12 at P = 32, 8 small, 4 large
     - Both resets released with the signal on
   * - ``top_live_unshaped_start_qpsk_*``
     - unshaped
     - QPSK
     - 4
     - Both resets released with the signal on
   * - ``top_live_unshaped_reset_core_*``
     - unshaped
     - 16QAM, QPSK
     - 4
     - Core reset of 1 to 8 cycles in throttled traffic

Each test exists at P = 32 and in the small and large builds.
``top_live_unshaped_start_qam16_p32`` and ``top_live_unshaped_start_qpsk_p32``
run in the CI tier and the others in ``make regress``.

The unshaped tests were run with ``make sim`` on the present tree and on the
tree before the stable reset values ("Point the dense-format entry at the
rescored runs") with the same testbench files. The runs of the earlier tree
used these files before the held-beat rule stood down during the core reset
and before ``+held_off``, which changes no draw verdict. The table gives the
failing draws.

.. list-table:: Failing draws of the unshaped tests, earlier tree and present tree
   :header-rows: 1

   * - Test
     - P = 32
     - Small
     - Large
   * - ``top_live_unshaped_start_qam16``
     - 2 of 12, then none
     - 2 of 8, then none
     - 2 of 4, then none
   * - ``top_live_unshaped_start_qpsk``
     - 4 of 4, then none
     - 3 of 4, then none
     - 3 of 4, then 1
   * - ``top_live_unshaped_reset_core_qam16``
     - none, then none
     - none, then none
     - 4 of 4, then none
   * - ``top_live_unshaped_reset_core_qpsk``
     - 4 of 4, then none
     - 3 of 4, then 1
     - 1 of 4, then 1

On the earlier tree the failing 16QAM draws lock and carry 60 to 18,684
wrong bits in about 126,000 (BER 4.8e-4 to 0.15), and the failing QPSK draws
never reach LOCKED within the limit. Every draw of both trees equals the
chained model, so the difference is the reset values alone.

On the present tree one QPSK draw of four does not lock in
``top_live_unshaped_start_qpsk_large`` (seed 9320),
``top_live_unshaped_reset_core_qpsk_small`` and
``top_live_unshaped_reset_core_qpsk_large``. The sequencer passes the
frequency step and stays in the frame step (``SEQ_STEP6``), whose
``TIMEOUT`` of 0xFFFF cycles is longer than the lock limit, so no return to
CMA comes in time. These three tests are listed. The same large-build
start with ``+held_off`` (seeds 9320 to 9323, ``Vtb_top`` of the ``make
regress`` build run by hand) failed at seeds 9320 and 9321 in the same way,
so the failure comes with acquisition at this loading and these settings and
not from the signal during reset. A small-build held-off start at seeds 9230
to 9233 locked in all four draws without a bit error.

The root-raised-cosine 16QAM tests lock at a BER of 0.25 to 0.26 in every
draw of every build on both trees, and are listed. Their 20-cycle CMA step hands RDE taps that have
not converged. With a CMA dwell of 1,000 cycles ``top_live_start_qam16_p32``
passed all four draws on both trees (``make sim`` with a test-only change on
a copy). The root-raised-cosine QPSK tests pass on the present tree, and at
their loading the g loop at shift 0 is stable, so they do not separate the
trees.

Reset settings with the signal present from reset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The estimator and loop settings were checked in the chained model of the
commit "Hold the commit-chain checker and proof from reset" with the signal on the ADC ports from the reset release. The program,
which reads the unit state of the model and is not kept in the tree, was run on QPSK at 12 dB with
200 kHz linewidth for 20,000 blocks. Nothing is applied. With the sequencer idle only the
ingest estimators move. With START written and no apply, every loop runs on its reset gains.

.. list-table:: 20,000 blocks without an apply, fixed model
   :header-rows: 1

   * - Reset set
     - Build
     - Case
     - Gram-Schmidt c, g
     - DC (codes)
     - Equalizer taps
     - Sequencer
   * - current
     - large and small
     - idle
     - within 0.005, 0.993 to 1.005
     - within 0.7
     - centre spike held
     - idle
   * - current
     - large and small
     - START, 0 and 1 GHz offset
     - within 0.006, 0.993 to 1.006
     - within 0.7
     - largest 1.38, centre 0.99 to 1.02
     - LOCKED, frequency word on the offset
   * - all zero
     - large and small
     - START
     - up to 0.07, 0.85 to 1.18
     - up to 9.5
     - saturated at 2.0
     - cycles at the frame step

The floating-point ingest twin follows the fixed ingest. With a DC offset of
up to 6 codes and a Q gain of 0.8, both settle on the offset and on g = 1.25.

A live cold start was compared with one whose signal is held off until the
apply. The run used a copy of the penalty harness (``dv/units/penalty``), not kept
in the tree, with two added options. ``fast=1``
writes the steps, gains, mode and labels and then APPLY_NOW 144 cycles after
the reset release, leaving the reset bank flat. ``off=1`` holds the ADC ports
invalid until APPLY_NOW. Each run made its own cold start on AWGN with 200 kHz
linewidth and was scored at two Es/N0 points to at least 1,000 errors or 40
superframes (``ideal=none`` is the fixed chain and ``ideal=all`` the twin). Of
the 14 pairs, 12 are within 0.1 dB. The large-build 32QAM twin gave +0.17 dB
and the small-build 32QAM fixed chain +0.25 dB. Both come from one point scored
over only 2 to 4 superframes, and their cause was not found.

ADC level and CMA step
^^^^^^^^^^^^^^^^^^^^^^

The ADC level, the ``MU_CMA`` rule and the CMA and RDE dwells of the interface
and register specifications were measured by cold starts on a clean
root-raised-cosine channel, with the signal on the ADC ports from the reset
release. The level is the rms of the codes on each lane. The channel
generator's default gain of 64 codes per unit amplitude, which every other
top-level test and the penalty harness use, gives 32.0 codes in QPSK, 32.5 in
16QAM, 32.0 in 32QAM and 32.1 in 64QAM.

The runs used a copy of ``dv/top/tb_top_live.svh``, not kept in the tree,
whose live start takes the ADC gain and carrier offset as options and writes
only the labels, ``CFG_DMP_SCALE`` 0x08080808, ``CFG_MODE`` (A = 96),
``CFG_FRQ.KC`` (6 for QPSK, 8 for 16QAM and 64QAM, 10 for 32QAM), ``CFG_EQ``
where ``MU_CMA`` is 8 (0x00080908) and the first five sequencer steps. The CD
and TIM steps dwell 20 cycles, the FRQ step 1,000 (3,272 for 32QAM), and the
CMA and RDE steps as in the tables. Every other setting keeps its reset
value. The ``Vtb_top`` binaries of ``make sim`` were run by hand with seeds
9310 to 9317 (large) and 9210 to 9217 (small). A draw passes as in
``top_live_start_*``: the first LLR beat comes in LOCKED within two million
symbols, the two superframes that follow half a superframe later carry no
payload bit error, and every output and unit boundary equals the model. A
failing draw is counted as G when it locks at a BER of 1e-3 or more (a false
gain, 1.0e-3 to 0.28), E when it locks with fewer errors (7.9e-6 to 9.8e-4),
and N when it does not lock. The model agreed in every draw. The 32-code
column is the default gain of 64, which gives 32.5 codes in 16QAM.

.. list-table:: 16QAM failing draws of eight against the level in codes, large build
   :header-rows: 1

   * - ``MU_CMA``
     - CMA, RDE dwell
     - 23
     - 27
     - 32
     - 34
     - 36
     - 38
     - 41
     - 45
   * - 7
     - 256, 256
     - 6 E, 2 N
     - 5 E
     - 8 G
     - 8 G
     - -
     - -
     - -
     - -
   * - 7
     - 512, 256
     - -
     - 5 G, 3 N
     - 4 G, 4 N
     - 4 G, 4 N
     - -
     - -
     - -
     - -
   * - 7
     - 1,024, 256
     - 5 G, 3 N
     - none
     - none
     - 3 E
     - -
     - -
     - -
     - -
   * - 7
     - 1,024, 1,000
     - -
     - none
     - none
     - 3 E
     - -
     - -
     - -
     - -
   * - 7
     - 2,048, 256
     - none
     - none
     - none
     - none
     - -
     - -
     - -
     - -
   * - 7
     - 2,048, 1,000
     - -
     - none
     - none
     - none
     - -
     - -
     - -
     - -
   * - 7
     - 4,000, 1,000
     - none
     - none
     - none
     - none
     - 3 G
     - 6 G
     - 5 G, 1 N
     - 8 N
   * - 8
     - 256, 256
     - -
     - 7 E
     - 1 G, 3 E
     - -
     - -
     - 3 G, 3 E
     - -
     - 6 G, 2 E
   * - 8
     - 512, 256
     - 8 E
     - 3 E, 2 N
     - -
     - -
     - -
     - -
     - -
     - 8 G
   * - 8
     - 1,024, 256
     - 1 G, 6 E, 1 N
     - 1 N
     - -
     - -
     - -
     - -
     - -
     - none
   * - 8
     - 2,048, 256
     - none
     - none
     - -
     - -
     - -
     - none
     - -
     - none
   * - 8
     - 4,000, 1,000
     - none
     - none
     - none
     - -
     - -
     - none
     - -
     - none

.. list-table:: 16QAM failing draws of eight against the level in codes, small build
   :header-rows: 1

   * - ``MU_CMA``
     - CMA, RDE dwell
     - 23
     - 27
     - 32
     - 34
     - 36
     - 38
     - 41
     - 45
   * - 7
     - 256, 256
     - 7 E, 1 N
     - 3 E
     - 8 G
     - 8 G
     - -
     - -
     - -
     - -
   * - 7
     - 1,024, 256
     - 5 G, 3 N
     - 5 E
     - none
     - none
     - -
     - -
     - -
     - -
   * - 7
     - 2,048, 256
     - none
     - none
     - none
     - none
     - -
     - -
     - -
     - -
   * - 7
     - 4,000, 1,000
     - none
     - none
     - none
     - none
     - none
     - none
     - 5 G, 2 N
     - 8 N
   * - 8
     - 256, 256
     - -
     - 2 G, 6 E
     - 3 E
     - -
     - -
     - 3 E
     - -
     - 4 G, 2 E
   * - 8
     - 512, 256
     - 8 E
     - 4 E
     - -
     - -
     - -
     - -
     - -
     - 2 G
   * - 8
     - 2,048, 256
     - none
     - none
     - -
     - -
     - -
     - none
     - -
     - none
   * - 8
     - 4,000, 1,000
     - none
     - -
     - none
     - -
     - -
     - none
     - -
     - none

With ``MU_CMA`` 7, a CMA dwell of 2,048 cycles passed every draw from 23 to 34
codes in both builds, with an RDE dwell of 256 cycles, and of 1,000 cycles in
the large build. A dwell of 1,024 cycles failed at 23 codes at a false gain or
without lock, and left a few errors at 27 codes in the small build and at 34
codes in the large build. Shorter dwells failed at every level. The CMA
converges more slowly at a low level, so the dwell that a step needs grows as
the level falls. Above 34 codes ``MU_CMA`` 7 settled at a false gain even with
the acquisition flow's dwells, from 36 codes in the large build and from 41
codes in the small build, and at 45 codes no draw of either build locked. With
``MU_CMA`` 8, a CMA dwell of 2,048 cycles passed every draw at 23, 27, 38 and
45 codes in both builds, the acquisition flow's dwells passed at every level
run, and 1,024 cycles failed at 23 codes. The register specification therefore
asks for 2,048 cycles at either step, and the interface specification asks for
``MU_CMA`` 8 above 34 codes.

The other formats were started with the acquisition flow's dwells (CMA
4,000 and RDE 1,000 cycles), ``MU_CMA`` 7 at 23 and 27 codes and 8 at 45
codes, with seeds 9510 to 9513 (large) and 9520 to 9523 (small).

.. list-table:: Failing draws of four, other formats
   :header-rows: 1

   * - Format
     - Build
     - 23 codes
     - 27 codes
     - 32 codes
     - 34 codes
     - 45 codes
   * - QPSK
     - large, small
     - none
     - none
     - -
     - -
     - none
   * - 32QAM
     - large, small
     - none
     - none
     - -
     - -
     - none
   * - 64QAM
     - large
     - 1 E
     - 1 E
     - 1 E
     - 2 E
     - 1 E

The 64QAM draws that failed locked with 1 to 22 wrong bits in 188,976 (BER
5.3e-6 to 1.2e-4), at 32 codes as at the ends of the range, so the level does
not cause them. They were not traced.

The dwell at smaller steps was checked on a large-build 64QAM cold start
at 27 codes with a carrier offset of 2.2 GHz, ``CFG_FRQ.KC`` 6, ``MU_RDE`` 8
(``CFG_EQ`` 0x000808mm for ``MU_CMA`` mm) and an RDE dwell of 256 cycles,
four draws at seeds 9410 to 9413.

.. list-table:: Failing draws of four, 64QAM at 27 codes and 2.2 GHz
   :header-rows: 1

   * - ``MU_CMA``
     - CMA dwell
     - Failing draws
   * - 7
     - 256
     - 4 N
   * - 8
     - 256
     - 4 N
   * - 8
     - 512
     - 2 G, 2 N
   * - 8
     - 2,048
     - 1 E (2 errors in 188,976 bits)
   * - 9
     - 512
     - 2 G, 2 N
   * - 9
     - 1,024
     - 2 G, 2 N
   * - 9
     - 4,096
     - none

The one draw with errors at ``MU_CMA`` 8 and 2,048 cycles is close to the
large-build 64QAM floor of the known issues. ``MU_CMA`` 8 passed at 2,048
cycles and failed at 512, and ``MU_CMA`` 9 passed at 4,096 and failed at
1,024, which fits twice the dwell for half the step. On 16QAM, though,
``MU_CMA`` 7 needs 2,048 cycles as well, at 23 and at 34 codes, so the
register specification gives one figure for steps 7 and 8. Smaller steps were
not run on 16QAM and have no figure.

The lowest level for a change to 64QAM was measured with
``top_switch_qam16_qam64_large`` (acceptance channel, the test's QPSK start,
16QAM, then 64QAM at a commit), run by hand with a copy of the channel
generator that takes its gain from the environment, at the test's 22 dB and
at 30 dB. The ratio is that of the test, the BER over the 8,192 symbols
after the boundary against the steady state of eight later superframes.

.. list-table:: 16QAM to 64QAM change against the ADC level, large build
   :header-rows: 1

   * - Level (codes)
     - Ratio at 22 dB
     - Steady-state BER at 22 dB
     - BER after the boundary at 30 dB
     - Steady-state BER at 30 dB
   * - 27
     - 1.560
     - 2.53e-2
     - 1.45e-2
     - 1.41e-3
   * - 29
     - 1.679
     - 1.08e-2
     - -
     - -
   * - 30
     - 1.536
     - 8.04e-3
     - 1.69e-4
     - 3.44e-5
   * - 31
     - 1.354
     - 6.68e-3
     - -
     - -
   * - 32, the test as listed
     - 1.096
     - 5.89e-3
     - 6.35e-5
     - 1.06e-5
   * - 34
     - 1.050
     - 6.00e-3
     - 2.12e-5
     - 3.97e-6
   * - 38
     - -
     - -
     - 2.12e-5
     - 1.98e-5

Below 32 codes the 64QAM steady state itself is worse, four times at 27
codes, and the test fails from 30 codes down. At 30 dB the test gives no
ratio, because the steady state holds fewer than its minimum of errors. The
taps were not read in these runs. The 16-bit taps hold at most 2.0, they grow
as the level falls, and the change multiplies them by 1.28, so the largest
16QAM taps saturate at the change below some level. An earlier run of the
change at 27 codes on a clean channel read the largest taps at 2.0.

Monitor pilot-aided SNR
^^^^^^^^^^^^^^^^^^^^^^^

The decision-directed EVM SNR read 0.47 to 0.56 dB above the ideal receiver
for QPSK at 8 dB, because a decision error takes the error power to the
nearest point and not to the sent one. The monitor tests now print that SNR
and judge the pilot-aided Es/N0 instead, R C^2 / (2NW - C^2) from the
``MON_PEVM_*`` registers over 2,048 pilots per polarization, at most 0.5 dB
above and at most the format's penalty budget plus 0.5 dB below the channel
Es/N0 wherever theory gives a BER of 1e-4 to 1e-2. R is taken from the
channel generator's constellation and pilot level, not from the register
header. Every sum read is also compared with the model.

.. list-table:: Pilot-aided Es/N0 minus channel Es/N0 (dB, X and Y)
   :header-rows: 1

   * - Format and Es/N0
     - P = 32
     - Small
   * - QPSK 8 dB
     - +0.10, +0.08
     - +0.04, +0.12
   * - QPSK 11 dB
     - -0.22, -0.23
     - -0.37, -0.15
   * - 16QAM 14 dB
     - -0.32, -0.41
     - -0.39, -0.65
   * - 16QAM 17 dB
     - -0.39, -0.33
     - -0.53, -0.60
   * - 32QAM 20 dB
     - -0.35, -0.45
     - -0.64, -0.74
   * - 64QAM 20 dB
     - -0.21, -0.45
     - not supported
   * - 64QAM 23 dB
     - -0.56, -0.42
     - not supported

These are the judged points of ``top_monitor_p32`` and
``top_monitor_small`` on the RTL with pilot sums, every one is inside its
bound, and both tests pass (111 s and 127 s of run time). Five small-build readings and one P = 32 reading lie more than 0.5 dB
below the channel, inside the penalty budget. Outside the BER range the
reading falls further below the channel as the implementation floor takes
over (64QAM at 26 dB reads -1.06 and -1.13 dB at P = 32), and 32QAM at 17 dB,
where theory gives a BER of 1.7e-2, reads about 2.4 to 3.1 dB low. Those
points are printed and not judged. ``top_monitor_large`` was not run on this
RTL.

On the present tree ``top_monitor_large`` passes too, with every judged
pilot-aided reading between 0.73 dB below and 0.05 dB above the channel
(QPSK at 8 dB: -0.07 and +0.05 dB over 1,824 pilots, because blocks with a
pilot error are left out). Its decision-directed SNR reads 8.59 and 8.57 dB
there against 8.09 for the ideal receiver. Both monitor tests have left the
list of known failures (``make sim TEST=...``).

Pull-in saturation burst
^^^^^^^^^^^^^^^^^^^^^^^^

``top_acquire_burst_p32`` and ``top_acquire_burst_small`` run the QPSK cold
start of ``top_acquire_*`` with four ADC blocks at four times the gain and
-10 dB Es/N0, placed on the end of the fourth TRACK window so that two
pull-in windows are tainted. The ADC gain is halved (``+adc_gain=32``), so
that the noise peaks of the channel never clip and only the burst carries the
saturation flag. For every tainted TRACK result that the model takes, the
test checks that the RTL word moves by at most (B >> shift) + abs(D >> 8). It
then requires the first valid LLR within 2,000,000 symbols, every LLR and unit
boundary equal to the model, and a mean word error within 256 units over the
four superframes it scores after lock.

Both tests fail, and the RTL and model agree in both. At P = 32 each tainted
window moved the word by 16,383 units against the bound of 16,384, the frame
was lost and found again, and the first valid LLR came after 333,440
symbols, but over the scored superframes the word was 473 units off, the
timing integral path 3.55 ppm off and the BER 5.2e-3. In the small build the
burst fell just after the first LLR (707,712 symbols), the two windows moved
the word by 7,022 and 9,490 units and the LLR stream did not return before
the run ended. With the earlier rule, in which a tainted window gave no
reading, the P = 32 case kept lock with the word unmoved. On the RTL before
the taint, run at the default ADC gain, an unclipped pull-in step moved the
word by 16,553 units on a window that the flag taints, past the bound of
16,384, so the check fails there too. The halved-gain case was not run on
that RTL.

Format switch with slips
^^^^^^^^^^^^^^^^^^^^^^^^

After a commit from QPSK to 32QAM on a clean channel, 10 to 30% of the 32QAM
symbols of the first two superframes carried bit errors. Four causes were
found and fixed:

- the truncated Gram-Schmidt step of the ingest,
- the 32QAM estimator self-noise of the carrier recovery, where the inner
  ring is now lifted by three bits,
- the gain of the equalizer, which now scales by the ratio of the grid rms
  values at a format change,
- the time of that scaling. The equalizer scaled its taps after the commit
  block, so that block left at 0.84 of the 32QAM level. In the large build it
  carries payload after the sync word, and 4 of those symbols were wrong in
  ``top_slip_switch_large``. The taps are now scaled after the ``TAG_PRE``
  block.

With the refinement passes ``top_slip_switch_small`` passes too (see Carrier
recovery refinement runs). The rest of this section describes the tree
before them. ``top_slip_switch_p32`` and ``top_slip_switch_large`` passed,
with the slips corrected and counted. ``top_slip_switch_small`` also
corrected and counted every slip. On the noise-free channel, 1 symbol of the first 32QAM
superframe and 22 of the second carry bit errors, and 24 do so without the
steps (``+steps=0``). Most of them lie in one sub-block (X, symbols 4385 to
4414 of the second superframe). Its window holds a single inner-ring symbol,
so the phase estimate is about 13 degrees off, as the carrier recovery
specification gives it. With ``+steps=0 +superframes=60`` the test finds 60
wrong symbols in 61 superframes, 36 of them after the first two. A clean
channel therefore does not give an error-free 32QAM stream at A = 96 in the
small build, and the test stays in the list. In the chained model over 61
superframes, A = 128 left 4 wrong symbols and A = 160 or 192 none, but a
longer window follows phase noise less well, so the default stays at 96.

After the equalizer change, the equalizer unit tests of all three builds,
every ``top_switch_*_p32`` and ``top_switch_*_small``, the ``top_reconfig_*``
cases of P = 32 and small, ``top_switch_qpsk_qam32_large``,
``top_switch_qam64_qpsk_large`` and the ``msl_chain`` proof were run. The
other large ``top_switch_*`` and ``top_reconfig_*`` cases ran in ``make
regress`` on the tree before the change.

Dispersion bank change
^^^^^^^^^^^^^^^^^^^^^^

A bank change that moves one sample of residual dispersion from the
equalizer into the bank misses the limit of 1.5 in
``top_reconfig_minus_small`` (1.505), and ``top_reconfig_large`` (1.461),
``top_reconfig_plus_large`` (1.447) and ``top_reconfig_minus_large`` (1.492)
come close to it. The large figures come from ``make sim`` runs of the tree
with the equalizer rescale at ``TAG_PRE``. In the regression of the tree
before that change, the same cases gave 1.486, 1.466 and 1.458, and
``top_reconfig_minus_small`` 1.489, so these ratios move by a few hundredths
with small changes and sit near the limit. The equalizer keeps correcting the moved
sample until the decision-directed update has unlearned it. That update loop
is 53 blocks in the large build, which is 83% of the judged 8,192 symbols,
against 22% at P = 32, and it sets the half-sample limit of the
specification.

The ratios were 1.15 to 1.27 on earlier trees. They rose when the
Gram-Schmidt rounding fix removed the 16QAM floor, which lowered the
steady-state BER at 16 dB from 1.4e-2 to 4e-3, while the extra errors after
the swap did not grow. With the noise raised until the steady BER matches
the old floor, the chained model gives 1.130 at P = 32 against 1.139 before.
A swap without a move gives 0.965, so the swap itself is hitless, and neither
the tap phase pin nor the frequency loop takes part.

In the chained model a move of half a sample gives 1.046 at P = 32 and 1.112
at P = 128, so the specification now limits a bank change to half a sample
and tells you to split a larger move into steps, one commit each, at least
three superframes apart. A larger decision-directed step helps at P = 32
(1.140 at step 7 against 1.237 at step 8) but not in the large build (1.510).
The one-, two- and four-sample cases stay in the suite and are listed as
moves beyond that limit (2.410 for two samples in
``top_reconfig_residual2_p32`` and 10.773 for four in
``top_reconfig_residual4_p32``).

The half-sample cases run the same flow with ``+residual=0.5``. Each line
gives the ratio of the superframe after the boundary and, where printed, of
the second and third superframes after it.

.. list-table:: Bank change of half a sample (limit 1.5)
   :header-rows: 1

   * - Test
     - Offset
     - Ratio
     - Second, third
     - Result
   * - ``top_reconfig_half_p32``
     - 0
     - 1.262
     - 1.004, 1.117
     - PASS
   * - ``top_reconfig_half_edge_plus_p32``
     - +1.25 GHz
     - 1.129
     -
     - PASS
   * - ``top_reconfig_half_edge_minus_p32``
     - -1.25 GHz
     - 1.024
     -
     - PASS
   * - ``top_reconfig_half_plus_p32``, ``top_reconfig_half_minus_p32``
     - +/-2.5 GHz
     - no lock
     -
     - FAIL, listed (0.163 turn per symbol at P = 32, beyond the 0.125 that the frequency unit resolves)
   * - ``top_reconfig_half_small``
     - 0
     - 1.182
     - 1.143, 1.101
     - PASS
   * - ``top_reconfig_half_plus_small``
     - +2.5 GHz
     - 0.979
     -
     - PASS
   * - ``top_reconfig_half_minus_small``
     - -2.5 GHz
     - 0.981
     -
     - PASS
   * - ``top_reconfig_half_large``
     - 0
     - 1.117
     - 1.085, 1.044
     - PASS
   * - ``top_reconfig_half_plus_large``
     - +2.5 GHz
     - 1.036
     -
     - PASS
   * - ``top_reconfig_half_minus_large``
     - -2.5 GHz
     - 1.093
     -
     - PASS

At P = 32, 2.5 GHz is 0.163 turn per symbol, beyond the 0.125 that the
frequency unit resolves, so ``top_reconfig_half_plus_p32`` and
``top_reconfig_half_minus_p32`` never lock. The edge cases
``top_reconfig_half_edge_*_p32`` run at 1.25 GHz, the edge of that build.
``top_reconfig_half_p32`` runs in ``make test`` (46 processor seconds), the
others in ``make regress``. The +/-2.5 GHz cases also carry the format
change and the saturation burst across the bank swap. A large run takes 250
to 280 processor seconds and a P = 32 or small run 40 to 90.

Equalizer MER of the small build
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The small build's equalizer output has an MER 0.9 to 1.8 dB below the large
build's on AWGN at 35 dB, because the specification gives it 11 taps
against 15. The equalizer twin with 15 taps gives it the large build's MER,
and no register setting closes the gap. The gap costs about 0.17 dB of
32QAM Es/N0 at BER 1e-3. The runs are those of the penalty harness with
``taps=``, given in Equalizer MER of the two builds.

Receiver model accuracy
^^^^^^^^^^^^^^^^^^^^^^^

On the single-stage tree ``model_rx_accuracy`` failed on small-build 32QAM,
0.69 dB from the floating-point twin at BER 1e-2, because both chains
levelled off just under 1e-2. With the refinement passes the sweep step of
``make accuracy`` puts every format of both builds within 0.05 dB, small-build
32QAM at -0.04 dB (see Whole-receiver accuracy), and its 32QAM and 64QAM
sweeps now start at 17.5 and 19.0 dB so that they cross 1e-2. The regression
test passed on the same tree (``dv/run_tests.sh --list dv/long_tests.list
model_rx_accuracy model_cpr_accuracy``), every format of both builds within
0.10 dB, and it is not in the known-failures list.

The whole-chain step of ``make accuracy`` passes for every format of both
builds. With the three-stage coarse estimate, large-build 32QAM locks in
both chains from the default start and is 0.13 dB better than its twin (see
Whole-receiver accuracy).

Frequency loop
^^^^^^^^^^^^^^

The tracking loop now has a drift integrator, so a linear drift leaves no
steady lag (``freq_drift_*``). When a drift of 1e12 Hz/s starts, or at a
relock under it, the lag of the small build peaks near 494 units for about
36 updates before it settles, above the 256-unit residual bound, because the
second-order loop needs that long to learn the drift. The large build peaks
at 243 units. Before the integrator the loop lagged by 291 units (large)
and 583 (small) at that drift.

The word of the small build wandered by 198 to 447 units rms at 22.5 dB at
the top level before the integrator. The specification now bounds the
wander of each build at its densest format, and ``freq_wander_small`` gives
262.7 units rms for 32QAM at 19.4 dB on AWGN (bound 430).

QPSK is now clipped in the hold phase at 32,768 units, 3.2 times the rms of
a healthy estimate at 7.3 dB in the small build, so one corrupted QPSK
estimate moves the word by at most 4,096 units plus the drift step
(``top_loops_hold_qpsk_*``: 2,152 and 1,508 units). Three findings of the
review of the integrator were open: a zero estimator sum gave an angle of
0.277 turn that stepped the word and D the same way each window, a KC
committed while tracking a drift scaled the drift that D applies, and the
pull-in reading is not clipped. The third is open. A saturation burst
across two pull-in windows can move the word by up to 64,226 units, after
which the next reading can alias to a false lock, and no test covers it yet.
The first two are fixed: a window whose sum
has no set bit at or above bit 10 gives no result (``freq_dropout_*``: with
the input zeroed for 20 updates in hold neither the word nor D moves, where
the design before the fix ended 142,364 units off), and a KC change rescales
D (``freq_kc_change_*``: the worst lag after KC 8 to 6 under 1e12 Hz/s is
198.4 units at P = 32 and 107.9 small against bounds of 234.5 and 125.2,
where the design before the fix reached 2,736.5). The timing of
``msl_freq`` as it stands is given in ``doc/implementation.rst``.

Timing and equalizer loops
^^^^^^^^^^^^^^^^^^^^^^^^^^

``top_loops_cd_edge_large`` relocks after the carrier step to +2.5 GHz with
dispersion at the full span and now passes. Before, it was judged 4
superframes after the relock, which is half as many loop updates as in the
small build, and the NCO and the sampling clock had added 4.989 samples
against a bank change of 5.208 (0.1 allowed). It is now judged after 512
blocks of loop updates (8 superframes large, 4 small) and prints the delay
error of every superframe: -0.087, -0.033 and +0.013 samples in superframes
6, 7 and 8, with 5.222 samples added at the end. The loop was still
settling, and it keeps no offset. ``top_loops_cd_edge_small`` passes at
0.010 samples off. Both runs are on the tree with the drift integrator.

The small-build NCO jitter of 0.013 sample rms in one draw in eight at
+/-2.5 GHz (draw 7, 0.0130 at +2.5 GHz and 0.0119 at -2.5 GHz), against at
most 0.0089 on an earlier tree, came from the measurement window and not from
a loop. The harness took the jitter over the four superframes of the BER
count, which are 512 cycles in the small build and 256 in the large build.
With ki = 0 and the detector slope of about 1,200 per sample, the integral
path gives the small-build timing loop a natural period of about 2,100
cycles by estimate. A window of a few hundred cycles therefore sees only part
of the error, reads low, and gives a figure that depends on where it falls.
Over 65,536 cycles from the same start,
draws 7 and 3 at +2.5 GHz give 0.0102 and 0.0101 sample rms, where the short
window gave 0.0130 and 0.0049 (``build/acquisition/acquire 64 spread draw=7
draws=1 spread_cfo=2.5 jitter_cycles=65536``, the binary of ``make
acquisition``, and ``jitter_cycles=512`` for the short window).

The frequency unit plays no part, because the timing loop closes ahead of it.
Draw 7 gives 0.0130 or 0.0131 at +2.5 GHz and 0.0118 or 0.0119 at -2.5 GHz on
the trees before the drift integrator, before the frequency gains were reset
to 6/1/3 and before the pilot-pair tracking (``acquire 64 spread draws=8
spread_cfo=2.5`` and ``spread_cfo=-2.5``, built from each tree as ``make
acquisition`` builds it). The figures moved with the
half-up rounding of the Gram-Schmidt steps in the ingest model, which changes
every sample. With that rounding undone on the present tree, draw 7 at
+2.5 GHz locks at 695,936 symbols instead of 671,360, and its jitter reads
0.0072 over the short window and 0.0093 over 8,192 cycles, against 0.0130 and
0.0101 with the rounding. The 0.0089 was draw 1 at 0 GHz on the tree before
the rounding. Over 8,192 cycles the eight small-build draws give 0.0069 to
0.0127 sample rms at +/-2.5 GHz without the rounding and 0.0074 to 0.0118 with
it, so the jitter itself did not change.

The harness now takes the NCO jitter over 8,192 cycles from the start of the
BER count, and ``jitter_cycles=`` sets another length. The cold-start table
above gives that window. A small-build draw takes 6 to 8 s of model time
instead of 3 to 5 s, a large-build draw 13 to 17 s instead of about 7 s, and
the whole of ``make acquisition DRAWS=8`` took 12.5 minutes of wall time.

Only 6 bits of the timing phase reach the interpolator (1/64 sample). When
the phase dithers across a step the timing error reaches 1/128 sample, which
costs about 0.03 dB for 16QAM at 22 dB and 0.1 dB for 64QAM at 27 dB by
estimate.

The phase pin of the equalizer holds the sum of the two row phases, so a
phase bias on one polarization only turns the rows apart at half its size.
No test applies unequal biases.

The channel of ``top_taps_yramp_edge_*`` turns the Y polarization alone by
2.44e-5 turn per symbol. Because the pin holds only the sum of the row
phases, the two tap rows drift apart in one direction by 0.025 (P = 32),
0.012 (small) and 0.008 rad (large) per interval of 131,072 symbols on
average, within the limit of 0.1 per interval (see Top-level and model
results).

Checkers, proofs and test limits
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- The control proofs run in all three builds, but ``msl_chain`` and
  ``msl_demap`` run at P = 32 only.
- The commit-chain proof (``msl_chain``) covers the setting registers in the
  top module of each unit, not how the lanes use them, which only
  simulation checks. Its checker ``msl_commit_chain_chk`` fired on a
  deliberate bug in a copy of the tree, a frequency unit that loads its
  staged settings one block late (``top_e2e_p32``, assertion
  ``a_freq_epoch`` at cycle 1849). Each of two old reset values, put back
  in its own copy of the tree (``frq_kc`` and ``ing_gs_shift`` reset to 0),
  stopped ``top_e2e_p32`` on ``a_freq_epoch`` and ``a_ingest_epoch`` at
  time 29, the first clock edge after the core reset ends, and failed the
  induction step of the proof. A bounded run of the same harness to depth
  12 found each at step 2, the first cycle after a core reset. The harness
  that left epoch 0 unknown until its first commit proved both copies.
- The output-phase checker ``msl_phase_slip_chk`` reads the quadrant turn of
  each sub-block of the frame unit back from its symbols. It skips the slip
  count of a block that is invalid or has a sub-block whose turn cannot be
  read (for example one of all-zero symbols). It is bound to ``msl_top``
  only, so the frame unit tests rely on ``msl_frame_slip_chk``.
- No P = 32 test can kill mutant m24, because a P = 32 block holds one
  sub-block, so its row builds the small frame testbench.
- slang ``-Weverything`` reports sign-conversion and mixed-width warnings in
  several units. Lint runs slang with ``-Wextra``.
- The RAM macro models return old data when a read and a write hit the same
  word on one edge, because the macro libraries do not specify that case.
- The CPR window checks the epoch by parity, so it is exact only when commits
  are at least 8 sub-blocks apart. The commit controller guarantees this.
- The pilot vote sees only the net turn between pilots, so two slips in one
  pilot period give one correction, or none when they cancel.

Regression state
^^^^^^^^^^^^^^^^

The last complete ``make regress`` ran on the tree whose last commit is
"Register the coarse pair operands after their stage select" (see
Regression), with every failure listed.

The reconfiguration, format-switch, tap-phase and format rows of Top-level
and model results keep the figures of the complete ``make regress`` before
it, of the tree whose last commit is "Record the cordic_freq layout"
(``JOBS=5``, 271 tests, 252 passed and 19 failed, every failure listed). The
whole-build synthesis and the layouts from ``regs_apb`` to ``cordic_freq``
started from the RTL of that tree.

CI budget and coverage
^^^^^^^^^^^^^^^^^^^^^^

The clean ``.ci/run`` of the tree whose last commit is "State the ADC level,
the MU_CMA rule and the CMA dwell", with an empty HOME, took 31 min 51 s on 8
cores that ran nothing else, and 8,604 processor seconds (7,813 user and 791
system), which is 78% of the budget of 11,000. The tier passed 54 tests with
``top_acquire_burst_p32`` failing as listed, coverage reached 99.5% of 2,703
lines and 98.9% of 1,133 branches with all 124 cover points, and the mutant
step killed 34 rows and found 6 equivalent. That tree differs from the one
before it in documents only. The run before it took 10,062 processor seconds
on cores shared with a ``make regress JOBS=5``, a gate-level build and a
synthesis run, so the sharing accounts for about 1,460 seconds. Coverage
adds about 60% to the builds and runs of the tier. Four mutant copies that
rebuilt the frequency testbench at once took 11 GB each, so its field reads
are kept out of line, which cuts that build to 4.2 GB. No two-core run of
the present tree was made, so its two-core wall time is not measured.

The last two-core run, described under Simulation build, took 10,808
processor seconds and 1 h 37 min 22 s against 11,000 and 100 minutes, on a
tree without coverage and before the folded butterfly checker. The 8-core
run described there took 4,661 processor seconds and 24 min 21 s, and no
two-core run of that tree was made. The FFT butterfly checker now asserts
one folded range bit per butterfly, marked public so that Verilator does not
put the 136 bits back into the property. That cut
``cdc_large`` from 18.96 to 14.64 processor seconds (mean of three runs each)
and ``fft_large`` from 1.17 to 0.81, and the checker still fails ``fft_p32``
on a copy of the butterfly that drops one bit too few. Mutants m21 and m30
(sign errors in the twiddle product) are killed by the comparison with the
model and not by this checker, because they do not overflow a halving
stage.

Before coverage joined ``make test``, ``make coverage`` had been run on six
units only. They gave 97.4% of the 588 lines and 94.5% of the 238 branches
in the files they compiled, and 40 of the 92 cover points. No other unit and
no top-level testbench had coverage data then. At the cost of coverage
measured then, a coverage ``make test`` was estimated at about 4,500
processor seconds more than the tier without it, which did not fit the CI
budget of that tree.

Synthesis, layout and gate level
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The figures of this section are given in full in ``doc/implementation.rst``.

``make synth`` was run on both builds with the present flow, on the tree
before the demapper set minimums became a module of their own. Every unique
module was synthesized and timed and none has a negative slack (81.9 ps at
worst, in ``msl_freq_quartic``). The demapper was synthesized and timed again
on the present tree (237.2 ps at worst).

``make pnr`` fails. Of its 78 lines, 21 were laid out on the present tree and
pass, 36 leaf lines pass from earlier trees and were not run again, and 21
have no passing layout of the present tree: two that the out-of-memory killer
stopped while layouts shared the machine (``ctrl_large``, ``regs_large``), two
shells that stopped (``eq_lane_shell`` out of memory, ``cpr_est_shell`` at the
hold buffer ceiling), three shells laid out only in their earlier form, eleven
lines not run for lack of machine time, and the three shells past 40,000 cells
(``ing_gs_shell``, ``cpr_shell``, ``freq_shell``). Its check that the lines
cover every module of ``make synth`` passes.

Every unit's netlist at P = 32 has been taken through reset from X with every
control output known, seven of them in parts (``doc/implementation.rst``,
gate level). Gate-level ``top_e2e_p32`` passes with the control, frame,
frequency and ingest netlists in place. The demapper netlist could not be
built in Verilator within 7 GB, and one line of the timing netlist exceeds
Verilator's 40,000 preprocessor tokens. The carrier recovery, equalizer and
dispersion netlists were not tried in ``top_e2e_p32``.

Requirements and their tests
----------------------------

The table maps each requirement of the receiver to the tests that check it.
The status is that of the last run of those tests named in this document,
which is the last complete ``make regress`` or a later run given in the
sections above. A known failure is a test of ``dv/known_failures.list``. The
status names every such test that the row holds, with its cause in a few
words, and the README known issues give each one in full. Checkers and
proofs are named where they carry the check.

.. list-table:: Requirements and their tests
   :header-rows: 1
   :widths: 34 40 26

   * - Requirement
     - Tests
     - Status
   * - Ingest: DC removal, fractional lane skew, Gram-Schmidt I/Q
     - ``ingest_*``, ``top_loops_ingest_*``
     - passing
   * - Overlap-save dispersion compensation, N-point FFT and IFFT checked
       by NumPy
     - ``fft_*``, ``cdc_*``
     - passing
   * - Two dispersion banks, hitless swap at a block boundary
     - ``cdc_*``, ``ctrl_cd_bank``, ``top_reconfig_half_*``,
       ``top_reconfig_*``
     - passing up to half a sample. Known failures are
       ``top_reconfig_minus_small``, ``top_reconfig_residual2_p32`` and
       ``top_reconfig_residual4_p32`` (bank changes of one to four samples,
       beyond the half sample of the specification) and
       ``top_reconfig_half_plus_p32`` and ``top_reconfig_half_minus_p32``
       (2.5 GHz at P = 32, no lock). ``top_reconfig_minus_small`` passed in
       the last ``make regress`` and stays listed, because its ratio sits at
       the limit.
   * - Timing recovery: Godard detector, second-order loop, NCO, Farrow
       interpolator
     - ``timing_*``, ``cdc_ted_*``, ``top_acquire_clock_*``,
       ``top_loops_range_*``, ``top_loops_cd_edge_*``
     - passing
   * - Equalizer: 2x2 T/2, 15 or 11 taps, CMA, RDE and DD after phase
       recovery, update loop at most 64 cycles
     - ``eq_*``, ``top_loops_converge_*``, ``top_taps_*``
     - passing
   * - Frequency offset over +/-2.5 GHz, blind coarse estimate, pilot
       tracking
     - ``freq_*``, ``top_acquire_plus_*``, ``top_acquire_minus_*``,
       ``top_loops_hold_qpsk_*``, ``top_acquire_burst_*``
     - passing, with the drift transient of the small build as a known
       issue and ``top_acquire_burst_p32`` and ``top_acquire_burst_small``
       (saturation burst across two pull-in windows) as known failures
   * - Multi-format PCPE, window A of 32 to 256 from 32-symbol sub-block
       sums, unwrapping across sub-blocks
     - ``cpr_sweep_*``, ``cpr_window_*``, ``cpr_pairs_*``, ``cpr_random_*``,
       ``cpr_slip_*``
     - passing, ``cpr_slip_large`` known failure (32QAM at A = 96 next to
       a carrier step)
   * - 32QAM inner ring by max + min/2 < L with left shift, per-format masks,
       wordlengths 5, 8, 8 and 9 (8 in the small build)
     - ``cpr_limit_*``, ``cpr_random_*``, ``msl_cpr_gated_reg_sva``
     - passing
   * - Frame sync on a pilot every 32 symbols and a 64-symbol sync word,
       slip removed within one pilot period
     - ``frame_*``, ``frame_slips_*``, ``top_slips_*``
     - passing
   * - Max-log demapper, 4-bit LLRs, label table, AXI4-Stream output
     - ``demap_*``, ``top_e2e_*``, ``top_fmt_*``
     - passing, with ``top_fmt_qam32_large`` (lock time) and
       ``top_fmt_qam32_small`` (penalty) known failures
   * - Formats of each build, 64QAM refused in the small build
     - ``top_fmt_*``, ``top_acquire_qam*``, ``ctrl_regs_small``,
       ``top_regs_small``
     - passing, with the 32QAM known failures ``top_fmt_qam32_large`` (lock
       time), ``top_acquire_qam32_large`` (BER after lock) and
       ``top_fmt_qam32_small`` (penalty)
   * - Monitor: EVM SNR, pilot bit errors, tap readback, loss-of-lock and
       slip counters
     - ``ctrl_monitor``, ``top_regs_*``, ``top_monitor_*``
     - passing in all three builds
   * - Sequencer: cold-start order, relock on loss
     - ``ctrl_cold*``, ``ctrl_random*``, ``top_acquire_*``,
       ``top_loops_signal_*``, ``top_loops_frame_*``, ``top_loops_range_*``,
       ``top_loops_slip_*``
     - passing, with ``top_acquire_qam32_large`` (BER after lock) and
       ``top_acquire_burst_p32`` and ``top_acquire_burst_small`` (saturation
       burst) known failures
   * - APB4 register file and the C register header
     - ``ctrl_regs*``, ``top_regs_*``
     - passing
   * - Every setting shadowed and committed at a named superframe
     - ``ctrl_commit*``, ``top_regs_*``, ``top_reconfig_*``, proofs
       ``msl_commit`` and ``msl_chain``
     - passing, with the five ``top_reconfig_*`` known failures of the
       dispersion-bank row, which fail on their BER ratio or on lock
   * - Full symbol rate with no input stall
     - every top-level test (missing blocks, bubbles and input stalls are
       counted)
     - passing
   * - ADC-to-LLR latency fixed and at most 600 cycles
     - ``top_e2e_*`` and every top-level test
     - passing (188, 185 and 185 cycles in the large, small and P = 32
       builds), ``top_e2e_offset3333_p32`` included
   * - RTL bit-exact with the C model
     - every testbench
     - passing
   * - Model within 0.3 dB of its floating-point twin at BER 1e-2
     - ``make accuracy``, ``model_rx_accuracy``, ``model_cpr_accuracy``
     - passing
   * - Penalty against theory on the acceptance channel
     - ``make penalty``, ``top_fmt_*``
     - every format within its budget at BER 1e-3 in ``make penalty``,
       small-build 32QAM over it on one channel draw (1.69 dB), with the
       large-build 64QAM floor as a known issue and ``top_fmt_qam32_large``
       (lock time) and ``top_fmt_qam32_small`` (1.68 dB against its bound of
       1.60 dB, 1.60 to 1.84 dB over ten channel seeds) as known failures
   * - Reconfiguration: no LLR after the boundary from the old setting, lock
       kept, BER within 1.5 times steady state
     - ``top_reconfig_*``, ``top_switch_*``, ``msl_demap_setting_chk``
     - format and window passing, bank change as in the dispersion-bank
       row, with its five ``top_reconfig_*`` known failures
   * - Cold start and relock within 2,000,000 symbols at the full offset
       range
     - ``top_acquire_*``, ``acquire_*``, ``top_live_start_*``,
       ``top_live_unshaped_start_*``, ``make acquisition``
     - passing, with these known failures: ``top_acquire_qam32_large`` (BER
       after lock), ``top_acquire_burst_p32`` and ``top_acquire_burst_small``
       (saturation burst), ``top_live_start_qam16_*`` (a 20-cycle CMA step
       that hands RDE unconverged taps, lock at a BER of 0.25) and
       ``top_live_unshaped_start_qpsk_large`` (unshaped QPSK, one draw of
       four stays in the frame step). ``make acquisition`` passed in full on
       an earlier tree and was not run in full after the three-stage coarse
       estimate, and its large-build loops scenario, run alone, fails its
       two slip alignment checks.
   * - Every lane of a block uses the same committed setting
     - ``msl_demap_setting_chk``, ``msl_commit_travel_chk``,
       ``msl_commit_chain_chk`` in every test that holds them
     - passing
   * - Phase continuous except at a counted slip that pilots remove
     - ``msl_cpr_phase_chk``, ``msl_frame_slip_chk``, ``frame_slips_*``,
       ``top_slips_*``
     - passing
   * - Equalizer taps change only between blocks
     - ``a_taps_stable``, ``msl_eq_block_chk`` in every equalizer test
     - passing
   * - Atomic commit and sequencer progress within a stated bound
     - ``make formal``
     - passing
   * - Format switch in the same superframe as a cycle slip
     - ``frame_switch_*``, ``top_switch_slip_*``, ``top_slip_switch_*``
     - passing
   * - A change with the covariance sums mid-window
     - ``cpr_window_*``, ``cpr_pairs_*``, ``top_reconfig_*``
     - passing, with the five ``top_reconfig_*`` known failures of the
       dispersion-bank row (bank changes)
   * - 32QAM symbol exactly on L
     - ``cpr_limit_exact_*``
     - passing
   * - Frequency offset at the range edge
     - ``freq_coarse_edge_p32``, ``top_acquire_plus_*``,
       ``top_acquire_minus_*``, ``top_reconfig_plus_*``,
       ``top_reconfig_minus_*``
     - passing, with ``top_reconfig_minus_small`` listed (bank change of
       one sample, passed in the last ``make regress``)
   * - ADC saturation bursts during a bank swap
     - ``cdc_*``, ``top_reconfig_plus_*``, ``top_reconfig_minus_*``,
       ``top_reconfig_half_plus_*``, ``top_reconfig_half_minus_*``
     - passing in the small and large builds, with
       ``top_reconfig_half_plus_p32`` and ``top_reconfig_half_minus_p32``
       (2.5 GHz at P = 32) known failures and ``top_reconfig_minus_small``
       listed (bank change of one sample, passed in the last
       ``make regress``)
   * - Core reset alone in mid-traffic, access in the first cycle after it
     - ``ctrl_reset_core``, ``top_reset_core_*``, ``top_regs_*``,
       ``top_live_reset_core_*``, ``top_live_unshaped_reset_core_*``
     - passing, with ``top_live_reset_core_qam16_*`` (a 20-cycle CMA step
       that hands RDE unconverged taps, lock at a BER of 0.25) and
       ``top_live_unshaped_reset_core_qpsk_small`` and
       ``top_live_unshaped_reset_core_qpsk_large`` (unshaped QPSK, one draw
       of four stays in the frame step) known failures, which fail in
       acquisition and not in the reset
   * - Core reset with a commit pending, staged or travelling
     - ``ctrl_reset_commit*``, ``top_reset_commit_p32*``, proof
       ``msl_chain``
     - passing
   * - Bus reset alone with a commit pending, access in the first cycle
       after it
     - ``ctrl_reset_bus``, ``top_reset_bus_*``, ``top_regs_*``
     - passing
   * - No port takes a transfer while the logic behind it is in reset
     - ``reset_sync``, ``ingest_*``, ``demap_*``, ``ctrl_reset_*``,
       ``top_reset_*``, ``top_regs_*``
     - passing
   * - AXI4-Stream hold, drop and gap, fixed latency of beats not held
     - ``demap_*``, ``top_backpressure_*``, proof ``msl_demap``
     - passing
   * - Shadow or bank write while a commit is pending
     - ``ctrl_commit``, ``top_regs_*``
     - passing
   * - ``CANCEL`` in the decision-point cycle
     - ``ctrl_commit``, ``top_regs_*``
     - passing
   * - Arm in the cycle of a loss-of-lock event, a timeout or a re-phase
     - ``ctrl_commit`` (loss of lock), ``ctrl_meet*`` (timeout, re-phase)
     - passing
   * - Arm while a commit is staged or travelling
     - ``ctrl_commit``, ``top_regs_*``
     - passing
   * - ``EQ_TAP_DATA`` read while the taps adapt
     - ``eq_snap_*``, ``top_regs_*``
     - passing
   * - ``IRQ_STATUS`` clear in the cycle its event sets the bit
     - ``ctrl_meet*``
     - passing
   * - ``CNT_CLEAR`` in the cycle an event reaches a counter
     - ``ctrl_meet*``
     - passing
   * - ``START`` and ``STOP`` together
     - ``top_regs_*``
     - passing
   * - ``SEQ_STEPn`` written in mid-step, used from the next cycle
     - ``ctrl_step_write*``, ``ctrl_random*`` (random ``DWELL`` and
       ``TIMEOUT`` writes to the running step, with the step counter and
       its largest ``TIMEOUT`` checked every cycle)
     - passing
