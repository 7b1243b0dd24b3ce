Control unit
============

The control unit ``msl_ctrl`` contains the register file (``msl_regs``), the
acquisition sequencer with the superframe timer and the commit controller
(``msl_seq``) and the performance monitor (``msl_monitor``). It runs on
``clk``. Register offsets and fields are given in the register
specification. This document gives the behaviour behind them, cycle by
cycle.

Cycle numbers below refer to rising edges of ``clk``. "In cycle c" means the
value between edge c and edge c+1, and a register "loads at the end of cycle
c" takes its new value from edge c+1. Every output of the unit comes from a
flop.

Derived constants
-----------------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Name
     - Value
     - Large, small, P = 32
   * - ``B``
     - Blocks per superframe, 8192 / P
     - 64, 128, 256
   * - ``DP_BIDX``
     - Block index of the decision point, B / 2
     - 32, 64, 128
   * - ``K_FRM``
     - L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM
     - from ``msl_defs.vh``
   * - ``L_PIPE``
     - L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP
     - from ``msl_defs.vh``
   * - ``ALIGN_MIN``
     - L_TIM + 2
     - from ``msl_defs.vh``

The unit requires B - DP_BIDX > L_ING + L_TIM + 3 and L_TIM >= 3.

Superframe timer
----------------

The timer holds a 32-bit superframe number ``sf`` and a block index ``bidx``
(0 to B-1). Both reset to zero and advance every cycle. ``bidx`` wraps from
B-1 to 0, and ``sf`` increments (modulo 2^32) in the cycle that ``bidx``
wraps. The timer runs from reset, through loss of lock and while the
sequencer is idle. It changes its phase only at a re-phase (see
"Alignment").

``seq_tag`` is a flop. The tag in cycle c describes the block that
``msl_timing`` places on ``tim_x``/``tim_y`` in cycle c+1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Tag field
     - Value in cycle c
   * - ``TAG_VALID``
     - ``ing_valid`` in cycle c - (L_TIM - 1)
   * - ``TAG_SFS``
     - ``bidx`` = 0
   * - ``TAG_COMMIT``
     - Commit block (see "Commit")
   * - ``TAG_PRE``
     - Block before the commit block
   * - ``TAG_EPOCH``
     - Epoch parity. It toggles in the cycle that carries ``TAG_COMMIT``.
   * - ``TAG_ALIGNED``
     - Set from the cycle after the alignment step ends, cleared on entry
       to idle and to any step before TRACK
   * - ``TAG_BIDX``
     - ``bidx``

``SF_COUNT`` and ``TIMER`` read ``sf`` and the tag of the cycle in which the
read is sampled.

Commit
------

A commit moves the shadow set to every unit at one block boundary. You
write the shadows, then write the superframe number T to ``COMMIT_SF``. The
arm is accepted at the end of its access cycle when none of the refusal
reasons of the register specification applies. Let d = T - ``sf`` modulo
2^32 in the access cycle. The arm needs 1 <= d <= 2^31-1, and when d = 1 it
also needs ``bidx`` < DP_BIDX. A refused arm is a sequencer event in its
access cycle, so ``IRQ_STATUS.COMMIT_REFUSED`` is set at the end of the
cycle after it and ``irq`` follows one cycle later.

An accepted commit is pending until its decision point, the cycle in which
the timer shows superframe T-1 and block index DP_BIDX. In that cycle
(cycle D) the stage event copies the whole shadow set into the staging set,
which loads at the end of cycle D and drives ``reg_stg_cfg``. The staging
set changes at no other time. Shadow writes are accepted again from cycle
D+1.

Cycle C = D + B - DP_BIDX is the commit cycle, in which ``seq_tag`` carries
the first block of superframe T. Relative to C:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cycle
     - Output
   * - C - L_TIM - L_ING - 2
     - ``seq_ing_apply`` high for one cycle
   * - C - L_TIM - 2
     - ``seq_tim_apply`` high for one cycle
   * - C - 1
     - ``seq_tag`` carries ``TAG_PRE``
   * - C
     - ``seq_tag`` carries ``TAG_COMMIT`` and the new ``TAG_EPOCH``
   * - C + L_PIPE
     - Last cycle of travel. The end of travel is a sequencer event, so
       ``IRQ_STATUS.COMMIT_DONE`` is set at the end of the next cycle.

The commit is staged from D+1 to C and travelling from C+1 to C+L_PIPE.
These cycles are counted from D and do not follow the timer, so a re-phase
after D moves the commit block away from the first block of T but keeps it
whole. ``seq_ing_apply`` is three blocks plus L_ING + L_TIM cycles ahead of
the commit tag on ``tim_tag``, and ``seq_tim_apply`` three blocks plus L_TIM
ahead. Software can see the commit on ``COMMIT_STATUS``.

Apply-now serves before the first lock, when there is no superframe count to
name. An accepted ``CMD.APPLY_NOW`` in access cycle A stages at the end of A.
``seq_ing_apply``, ``seq_tim_apply`` and ``TAG_PRE`` are high in A+1, and
``TAG_COMMIT`` in C = A+2. Travel then lasts to C + L_PIPE as above.

A pending commit ends without staging when software writes ``CMD.CANCEL``
or ``CMD.STOP``, or when a loss-of-lock event, a timeout or a re-phase
happens. All but ``CANCEL`` set ``IRQ_STATUS.COMMIT_CANCELLED``. The
decision point wins over every kind of cancel in the same cycle, and a
commit that is already staged always completes.

Dispersion bank writes are refused while a commit is pending and while the
staged ``CD_BANK`` differs from ``cdc_bank_active``, and during those cycles
``COMMIT_STATUS.CD_WRITABLE`` is low.

Acquisition sequencer
---------------------

The sequencer is idle after reset. ``CMD.START`` moves it to the first step.
Each step has a 16-bit cycle counter that is zero in the first cycle of the
step and increments every cycle (``SEQ_STATUS.STEP_CYCLES``), and its own
``DWELL`` and ``TIMEOUT`` from ``SEQ_STEPn``. In each cycle the sequencer
evaluates, in this order:

#. ``STOP``: go to idle.
#. A loss-of-lock event (table below): go to its return step.
#. An alignment step in TRACK or LOCKED (see "Alignment"): go to TRACK and
   restart it.
#. ``START`` in idle: go to CD.
#. Advance: if the counter is at least ``DWELL`` and the step condition
   holds, go to the next step.
#. Timeout: if the counter is at least ``TIMEOUT``, go to the timeout
   return step and count a timeout.

``STOP`` in idle leaves the sequencer in idle with its step counter
counting, and it still cancels a pending commit.

.. list-table::
   :header-rows: 1
   :widths: 6 10 26 24 14 20

   * - Code
     - Step
     - Outputs
     - Advance condition
     - Next
     - Timeout return
   * - 1
     - CD
     - none
     - ``cdc_bank_active`` equals the staged ``CD_BANK``
     - TIM
     - CD
   * - 2
     - TIM
     - loop
     - none
     - CMA
     - CD
   * - 3
     - CMA
     - loop, EQ CMA
     - none
     - RDE
     - CMA
   * - 4
     - RDE
     - loop, EQ RDE
     - none
     - FRQ
     - CMA
   * - 5
     - FRQ
     - loop, EQ RDE, FRQ COARSE
     - none
     - FRAME
     - CMA
   * - 6
     - FRAME
     - loop, EQ RDE, FRQ COARSE, search
     - ``frm_found``
     - ALIGN
     - CMA
   * - 7
     - ALIGN
     - loop, EQ RDE, FRQ COARSE
     - counter at least ALIGN_MIN
     - TRACK
     - FRAME
   * - 8
     - TRACK
     - loop, EQ DD, FRQ TRACK
     - ``frm_locked``
     - LOCKED
     - FRAME
   * - 9
     - LOCKED
     - loop, EQ DD, FRQ TRACK, LLR
     - none
     - none
     - none

"loop" is ``seq_tim_loop_en`` high, "search" is ``seq_frm_search`` high and
"LLR" is ``seq_llr_en`` high. ``seq_eq_mode`` and ``seq_frq_mode`` are HOLD
where the table names no mode. ``seq_eq_init`` is high for one cycle, the
first cycle of every entry into CMA, including a restart of CMA by its own
timeout. Outputs change in the first cycle of the new step.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Loss-of-lock event
     - In steps
     - Return step
   * - ``ing_valid`` low
     - 1 to 9
     - CD
   * - ``tim_range_err`` high
     - 2 to 9
     - TIM
   * - ``frm_lost`` high
     - 7 to 9
     - FRAME

The first event in the table wins. An event in its own return step restarts
that step (counter to zero) and is not counted. Any other event is counted
in ``MON_LOCK_LOSS``, sets ``IRQ_STATUS.LOCK_LOST`` and cancels a pending
commit. ``IRQ_STATUS.LOCKED`` is set on every entry into LOCKED, and every
entry after the first since reset or ``CMD.CNT_CLEAR`` is counted in
``MON_RELOCK``. Sticky
bits and counters of sequencer events load at the end of the cycle after
the event. ``COMMIT_STATUS.FIRST_LOCK`` is set on the first entry and
stays set until reset.

A timing range error leaves the timing unit with an integer delay of zero and
its fractional phase and frequency correction unchanged, as the timing
specification states. The relock from TIM therefore runs the whole
acquisition again from that delay, and its alignment step stays inside the
range.

Every step other than idle and LOCKED lasts at most ``TIMEOUT`` + 1 cycles.
From ``START``, the sequencer therefore reaches LOCKED, or takes a timeout,
a loss-of-lock return or an alignment step, within the sum of ``TIMEOUT`` + 1
over steps 1 to 8. A loss event in its own return step restarts that step
without being counted, and the bound starts again there.

A ``SEQ_STEPn`` write during a run is used from the next cycle, like any
other. A step ends at the latest in the first cycle in which its counter is
at or above the ``TIMEOUT`` in force, so a ``TIMEOUT`` written below the
counter ends the step in the next cycle, with a timeout unless the step
advances in that cycle. A step then lasts at
most the largest ``TIMEOUT`` it held while it ran, plus one cycle, and the
bound from ``START`` is the sum of these step bounds. Because the counter
stops at 0xFFFF, no step lasts more than 65,536 cycles and no run more than
524,288, whatever software writes.

The sequencer retries without limit and has no failure state. A run that
does not reach LOCKED ends within its bound in one of these ways:

* a timeout, counted in ``MON_TIMEOUT`` with ``IRQ_STATUS.TIMEOUT``,
* a counted loss-of-lock event, in ``MON_LOCK_LOSS`` with
  ``IRQ_STATUS.LOCK_LOST``,
* an alignment step, in ``MON_ALIGN`` with ``IRQ_STATUS.ALIGN_STEP``,
* ``CMD.STOP``, which leaves the sequencer idle,
* ``ing_valid`` low in CD or ``tim_range_err`` high in TIM, which restarts
  that step and is not counted.

While the ADC input stays invalid the sequencer therefore restarts CD in
every cycle and counts nothing, and ``SEQ_STATUS`` shows CD with
``STEP_CYCLES`` at zero. If you need a retry limit, count the timeouts and
write ``CMD.STOP`` when the limit is reached.

Alignment
---------

In the cycle t that FRAME advances, the sequencer captures ``frm_offset``
(o), ``frm_swap`` and ``frm_sf_bidx`` (b). The frame unit reports, in the
cycle that ``frm_found`` is high, that the superframe starts at lane o of a
block and that the block on ``frm_x``/``frm_y`` in that cycle has index b
counted from that block. At the end of cycle t:

* if o is not zero, ``seq_delay_adj`` = S - 2o and ``seq_delay_adj_en`` is
  high in cycle t+1, which delays the signal by P - o symbols so that the
  superframe starts at lane 0,
* ``seq_eq_swap`` is high in cycle t+1 when ``frm_swap`` is high,
* the new block index n = (b + K_FRM + 2 - [o != 0]) modulo B is compared
  with the index the timer would show in cycle t+1. If they differ, or o is
  not zero, the timer re-phases. ``bidx`` loads n and ``sf`` increments by
  one, so the tag in cycle t+1 carries n. A re-phase cancels a pending
  commit.

``seq_eq_swap`` is a one-cycle pulse and is low at all other times. The
equalizer exchanges its output rows in every cycle in which it is high, so
each frame found with the swap flag exchanges the rows exactly once, relative
to the taps that the equalizer holds at that moment. A frame found again after
a loss of frame sees the rows already exchanged and reports no swap unless
the channel has exchanged X and Y again. A relock through CMA starts again
from the start taps. ``SEQ_STATUS.EQ_SWAP``
shows the pulse. ``FRM_STATUS`` shows the lane offset, swap flag and block
index that the sequencer captured when FRAME last advanced, new from cycle
t+1. ``TAG_ALIGNED`` goes high in the cycle after ALIGN advances.

In TRACK and LOCKED, ``frm_align_step`` moves the integer delay by two
samples. ``seq_delay_adj`` is -2 when ``frm_align_dir`` is high and +2 when
it is low, with ``seq_delay_adj_en`` high in the next cycle. The step is
counted in ``MON_ALIGN``, sets ``IRQ_STATUS.ALIGN_STEP`` and returns
LOCKED to TRACK, which drops ``seq_llr_en`` until ``frm_locked`` confirms
the frame again. An alignment step is not a loss-of-lock event and keeps a
pending commit.

Monitor
-------

Every monitor input is registered once at the unit boundary, so an event on
a port in cycle c is counted at the end of cycle c+1. Counters are 32-bit
and saturate at 2^32-1.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Counter
     - Increment per cycle
   * - ``MON_SATk``
     - 1 when ``ing_sat[k]`` is high
   * - ``MON_DROP``
     - 1 when ``dmp_drop`` is high
   * - ``MON_SLIP``
     - ``frm_slip_count``
   * - ``MON_PILOT_ERR``
     - ``frm_pilot_err`` when ``frm_pilot_valid`` is high
   * - ``MON_PILOT_CNT``
     - 1 when ``frm_pilot_valid`` is high
   * - ``MON_LOCK_LOSS``, ``MON_RELOCK``, ``MON_ALIGN``, ``MON_TIMEOUT``
     - 1 per sequencer event, counted one cycle after the event cycle

``IRQ_STATUS.SLIP``, ``DROP`` and ``ADC_SAT`` are set by the same registered
inputs, ``SLIP`` when ``frm_slip_count`` is not zero.

The EVM accumulators sum ``cpr_evm_err_x``, ``cpr_evm_err_y``,
``cpr_evm_ref_x`` and ``cpr_evm_ref_y`` as unsigned 32-bit numbers over
``MON_INTERVAL`` consecutive cycles with ``cpr_evm_valid`` high. Each sum is
48 bits and saturates at 2^48-1. When the last cycle of an interval has been
added, the four sums are copied to the ``MON_EVM_*`` registers,
``MON_EVM_COUNT`` increments and ``IRQ_STATUS.EVM_READY`` is set. All three
load at the end of cycle c+2 when the last valid input is on the ports in
cycle c. The next interval starts with the next valid input.

Writing ``MON_INTERVAL`` or ``CMD.CNT_CLEAR`` in access cycle a restarts
the interval. The restart reaches the monitor in a+2, and the counters
clear at the end of that cycle. It discards the
partial sums and the registered input of port cycle a+1, and the new
interval sums the valid inputs on the ports from cycle a+2 on. An interval
whose copy would load at the end of a+2 is discarded as well. The new
``MON_INTERVAL`` value applies from a+2, and a value of zero stops
accumulation. ``CNT_CLEAR`` zeroes ``MON_EVM_COUNT`` but leaves the sums of
the last complete interval.

Pilot sums
^^^^^^^^^^

The pilot-aided sums run over the same intervals as the EVM sums. They add
the frame unit's pilot terms, which reach the monitor in the same cycle as
the EVM terms of the same block. The terms on ``frm_pevm_corr_x``,
``frm_pevm_corr_y``, ``frm_pevm_pow_x`` and ``frm_pevm_pow_y`` in port
cycle c are added when the EVM terms of cycle c are added and
``frm_pevm_valid`` is high in c. In each such cycle the pilot count also
grows by P/32, the number of pilots per polarization in a block.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Sum
     - Width
     - Terms
   * - ``MON_PEVM_CORR_X``, ``MON_PEVM_CORR_Y``
     - 48, signed
     - ``frm_pevm_corr_x``, ``frm_pevm_corr_y``, sign-extended
   * - ``MON_PEVM_POW_X``, ``MON_PEVM_POW_Y``
     - 48, unsigned
     - ``frm_pevm_pow_x``, ``frm_pevm_pow_y``
   * - ``MON_PEVM_NUM``
     - 32, unsigned
     - P/32 per added cycle

The sums are exact and never wrap. An interval holds at most 2^24-1
blocks, so the magnitude of a correlation sum stays below 2^36, a power
sum below 2^45 and the count below 2^26.

The five results load at the end of the same cycle as the EVM sums
(c+2 for the last valid input in cycle c), so one value of
``MON_EVM_COUNT`` names one consistent set of EVM and pilot sums. An
interval in which no block carried ``frm_pevm_valid`` gives a count and
sums of zero. A restart discards the partial pilot sums and count together
with the EVM sums, and the pilot terms of port cycle a+1 are not added.
``CNT_CLEAR`` leaves the pilot results of the last complete interval, and a
reset of the core group clears them to zero.

Register interface and resets
-----------------------------

The unit has two reset groups, each from its own ``msl_reset_sync``. The
core group (``core_rst_n``, isolation ``core_iso``) holds the sequencer,
the timer, the monitor and every configuration, shadow, staging, direct and
status register. The bus group (``bus_rst_n``, isolation ``bus_iso``) holds
only the APB interface state: the request flag, the wait counter and the
response flops that drive PREADY, PRDATA and PSLVERR.

An APB transfer with its first access cycle in cycle a runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Action
   * - a
     - The bus group captures the request (PREADY low).
   * - a+1
     - The core group performs the write, or the read data is sampled, and
       the response flops load (PREADY low).
   * - a+2
     - PREADY high with PRDATA and PSLVERR.

A read of ``EQ_TAP_DATA`` samples in a+5 and responds in a+6. Writes take
effect at the end of a+1. ``START``, ``STOP``, ``CANCEL``, ``APPLY_NOW`` and
the arm of ``COMMIT_SF`` act at the end of a+1 as well, so a new sequencer
step starts in a+2. ``TIM_LOAD``, ``EQ_SNAP``, ``CNT_CLEAR`` and bank writes
are pulses in a+2 (``reg_tim_load``, ``reg_eq_snap``, ``reg_cnt_clear`` and
``reg_cd_wr_en``).

Signals that cross between the groups are forced to idle by the isolation
signal of the group going into reset. The request seen by the core group is
gated by ``bus_iso``, so a bus reset never writes a register. The response
seen by the bus group is gated by ``core_iso``. While ``core_iso`` is high a
transfer still completes in a+2 with PSLVERR and PRDATA zero, and nothing
changes. While ``bus_iso`` is high no transfer is captured or completed and
PREADY stays low. The datapath, every setting and a pending commit carry on
through a bus reset.

``msl_reset_sync`` synchronizes both edges of its asynchronous input
``rst_in_n`` with two flops, and two more flops order the isolation and
reset outputs. If
``rst_in_n`` is first sampled low at edge e, ``iso_out`` rises at edge e+2
and ``rst_out_n`` falls at edge e+3. If ``rst_in_n`` is first sampled high
again at edge r, ``rst_out_n`` rises at edge r+3 and ``iso_out`` falls at
edge r+4. A reset pulse of one cycle still gives ``rst_out_n`` low for one
cycle and ``iso_out`` high from one cycle before it until one cycle after
it. ``rst_in_n`` must be held low for at least four cycles after power-up,
because the synchronizer flops have no reset of their own.

After a reset of the core group alone, the first access whose cycle a+1
falls on or after edge r+4 is served normally, and earlier ones end with
PSLVERR. After a reset of the bus group alone, an access in the first cycle
after ``apb_rst_n`` rises is held with PREADY low until the group leaves
isolation at edge r+4 and then completes normally.

Verification
------------

The unit testbench ``dv/units/ctrl`` drives ``msl_ctrl`` with two
``msl_reset_sync`` instances, an APB master and stand-ins for the unit
status inputs. Every cycle it compares every output with the C model of the
control unit, and the sequencer, timer and commit outputs also with a
cycle model kept in the testbench. Register offsets, fields and reset values
come from ``sw/include/msl_regs.h`` through DPI. ``dv/units/reset`` checks
the reset wrapper against the cycle counts above and the C model.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``ctrl_regs``
     - Every header register: reset value, writable bits, byte strobes,
       read-only writes, every unmapped and misaligned word, port values,
       command pulses. Also run in the small build (64QAM format refused).
   * - ``ctrl_commit``
     - Refusal codes 1 to 5, apply-now timing, arm, locked shadows and
       bank, decision point and apply pulse cycles, cancel, cancel in the
       decision-point cycle, arm in the cycle of a loss of lock, automatic
       cancel. Also run in the small build.
   * - ``ctrl_cd_bank``
     - Bank write port, address wrap, strobe and active-bank refusals, lock
       until the new bank is active, ``CD_WRITABLE`` interrupt.
   * - ``ctrl_cold``
     - Cold-start order, frame-step timeouts, range error and relock,
       one ``seq_eq_swap`` cycle per frame found with the swap flag (also
       after a loss of frame), alignment step, counters. Also run at
       P = 32 and in the small build.
   * - ``ctrl_random``
     - 30,000 cycles of random status inputs, commands and ``SEQ_STEPn``
       writes in mid-step, with the step counter and its bound under those
       writes checked every cycle, also at P = 32.
   * - ``ctrl_step_write``
     - ``DWELL`` and ``TIMEOUT`` written below the step counter in mid-step,
       with the next step starting at the write cycle + 2. Also run at
       P = 32.
   * - ``ctrl_monitor``
     - Counters, EVM sums and pilot sums against sums kept in the
       testbench, exact 48-bit interval, negative correlation sums, blocks
       without pilots, counter clear, interrupt.
   * - ``ctrl_reset_core``, ``ctrl_reset_bus``
     - Each reset alone in mid-traffic, with a commit pending for the bus
       reset, and an access in the first cycle after each reset.
   * - ``reset_sync``
     - 20,000 cycles of random reset pulses, one-cycle pulses included.

The bound checkers ``msl_seq_sva``, ``msl_seq_commit_sva``,
``msl_regs_sva``, ``msl_regs_apb_sva`` and ``msl_reset_sync_sva`` run in
every simulation. Four SymbiYosys proofs in ``dv/units/ctrl/formal``
(``msl_seq``, ``msl_regs``, ``msl_commit`` and ``msl_progress``, run from that
directory with ``sby -f <proof>.sby p32``, ``small`` or ``large``) run with
the include set of each build and pass by k-induction, at depth 2 for
``msl_progress`` and at depth 8 for the others. The commit and progress
proofs are described in the verification plan. The first two prove that
every timed step ends at the latest in the cycle in which its counter
reaches the ``TIMEOUT`` in force, so acquisition progress is bounded by the
timeouts, that at most one commit is pending, staged or travelling, that
``TAG_COMMIT`` always follows ``TAG_PRE``, that the staging set changes only
on a stage event and then copies the whole shadow set, that shadows do not
change while a commit is pending, and that no bank write leaves the unit
while bank writes are refused.
