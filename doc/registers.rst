Registers
=========

You control Marsala-DSP through a 32-bit APB4 register file that runs on
``clk``. Addresses are byte addresses on ``paddr[11:0]`` and every register
is one aligned word. The C header ``sw/include/msl_regs.h`` gives every
offset, field position, field mask and reset value below under the names
used here, with the prefix ``MSL_``.

Settings that change the datapath are shadowed. You write the shadow
registers and the inactive dispersion bank, then name the superframe at which
the new set takes effect. The whole shadow set is copied to the staging set
in one cycle at the decision point, and every unit switches exactly at the
first block of the named superframe. The sequence and its cycle timing are
described in the control unit specification (section "Commit").

Bus timing
----------

Every transfer has two wait states. A read of ``EQ_TAP_DATA`` has six. The
register is written, or the read data sampled, in the last wait-state cycle,
and PREADY is high with PRDATA and PSLVERR in the cycle after it. PPROT is
ignored.

A transfer ends with PSLVERR and has no effect in these cases:

* the address is unmapped or not word-aligned,
* a register that is read-only is written,
* a shadow register is written while a commit is pending,
* ``CD_DATA`` is written while bank writes are refused,
* a command in ``CMD`` or a write to ``COMMIT_SF`` is refused (see below),
* ``COMMIT_SF`` or ``CD_DATA`` is written with PSTRB other than ``4'b1111``,
* ``CFG_MODE.FORMAT`` is written with a format that the build does not
  support (64QAM in the small build),
* the core reset group is in reset or isolated.

Reads of write-only registers return zero without an error. Reserved bits
read as zero and ignore writes. Byte lanes with PSTRB low are not written.
A read ends with PSLVERR only for an unmapped address or while the core
group is in reset, and then PRDATA is zero.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4D534C01
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - Build parameters
   * - 0x008
     - ``CMD``
     - WO
     - 0
     - Commands
   * - 0x00C
     - ``COMMIT_SF``
     - RW
     - 0
     - Write arms a commit for this superframe number
   * - 0x010
     - ``COMMIT_STATUS``
     - RO
     - 0x00000008
     - Commit and bank state
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky event bits
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable per ``IRQ_STATUS`` bit
   * - 0x01C
     - ``SF_COUNT``
     - RO
     - 0
     - Superframe number of the block tag now issued
   * - 0x020
     - ``TIMER``
     - RO
     - 0
     - Block index and alignment of the block tag now issued
   * - 0x024
     - ``SEQ_STATUS``
     - RO
     - 0
     - Sequencer step and unit modes
   * - 0x040 to 0x05C
     - ``SEQ_STEP1`` to ``SEQ_STEP8``
     - RW
     - 0xFFFF0100
     - Dwell and timeout of sequencer step n at 0x040 + 4(n-1)
   * - 0x060
     - ``TIM_DELAY``
     - RW
     - 0
     - Integer delay loaded by ``CMD.TIM_LOAD``
   * - 0x064
     - ``TIM_PHASE``
     - RW
     - 0
     - Fractional phase loaded by ``CMD.TIM_LOAD``
   * - 0x068
     - ``FRM_LOSS``
     - RW
     - 4
     - Missed sync words before loss of frame
   * - 0x06C
     - ``CD_ADDR``
     - RW
     - 0
     - Dispersion bank write address and bank
   * - 0x070
     - ``CD_DATA``
     - WO
     - 0
     - Dispersion coefficient write
   * - 0x074
     - ``EQ_TAP_ADDR``
     - RW
     - 0
     - Equalizer snapshot tap address
   * - 0x078
     - ``EQ_TAP_DATA``
     - RO
     - 0
     - Equalizer snapshot tap
   * - 0x07C
     - ``MON_INTERVAL``
     - RW
     - 0
     - EVM accumulation interval
   * - 0x080
     - ``TIM_STATUS``
     - RO
     - 0
     - Timing unit status word
   * - 0x084
     - ``FRQ_EST``
     - RO
     - 0
     - Frequency estimate word
   * - 0x088
     - ``CPR_PHASE``
     - RO
     - 0
     - Carrier phase of both polarizations
   * - 0x08C
     - ``FRM_STATUS``
     - RO
     - 0
     - Frame lock and the frame position captured by the sequencer
   * - 0x090 to 0x09C
     - ``MON_SAT0`` to ``MON_SAT3``
     - RO
     - 0
     - Blocks with ADC saturation, lanes XI, XQ, YI, YQ
   * - 0x0A0
     - ``MON_DROP``
     - RO
     - 0
     - Output blocks dropped
   * - 0x0A4
     - ``MON_LOCK_LOSS``
     - RO
     - 0
     - Loss-of-lock events
   * - 0x0A8
     - ``MON_RELOCK``
     - RO
     - 0
     - Entries into the locked step after the first
   * - 0x0AC
     - ``MON_SLIP``
     - RO
     - 0
     - Quadrant corrections of the frame unit, X and Y together
   * - 0x0B0
     - ``MON_ALIGN``
     - RO
     - 0
     - Alignment steps
   * - 0x0B4
     - ``MON_TIMEOUT``
     - RO
     - 0
     - Sequencer timeouts
   * - 0x0B8
     - ``MON_PILOT_ERR``
     - RO
     - 0
     - Pilot bit errors
   * - 0x0BC
     - ``MON_PILOT_CNT``
     - RO
     - 0
     - Cycles with pilot error counts
   * - 0x0C0
     - ``MON_EVM_COUNT``
     - RO
     - 0
     - EVM intervals completed
   * - 0x0C4 to 0x0E0
     - ``MON_EVM_ERR_X_LO`` to ``MON_EVM_REF_Y_HI``
     - RO
     - 0
     - EVM sums of the last interval
   * - 0x0E4
     - ``MON_PEVM_NUM``
     - RO
     - 0
     - Pilots per polarization in the pilot sums of the last interval
   * - 0x0E8 to 0x0FC
     - ``MON_PEVM_CORR_X_LO`` to ``MON_PEVM_POW_HI``
     - RO
     - 0
     - Pilot sums of the last interval
   * - 0x100 to 0x124
     - ``CFG_*``
     - RW
     - See "Shadow settings"
     - Shadow settings
   * - 0x140 to 0x18C
     - ``CFG_LABEL0`` to ``CFG_LABEL19``
     - RW
     - 0
     - Shadow demapper label table
   * - 0x200 to 0x28C
     - ``STG_*``
     - RO
     - As the shadow set
     - Staging set, same layout as 0x100 to 0x18C

Every other offset is unmapped.

General registers
-----------------

``BUILD`` holds the build parameters.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``P``
     - Symbols per block per polarization (128, 64 or 32)
   * - 11:8
     - ``EQ_TAPS``
     - Equalizer taps
   * - 15:12
     - ``CPR_W``
     - Carrier recovery wordlength
   * - 19:16
     - ``FMT_SUPPORT``
     - Bit f set when format code f is supported

``CMD`` starts an action for every bit written as one. Several bits can be
written together. Each one is accepted or refused on its own, and the
transfer ends with PSLVERR if any of them is refused.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Bit
     - Field
     - Action
   * - 0
     - ``START``
     - Starts the cold-start sequence. Refused unless the sequencer is idle.
   * - 1
     - ``STOP``
     - Returns the sequencer to idle and cancels a pending commit, which
       sets ``IRQ_STATUS.COMMIT_CANCELLED``. In idle the sequencer stays
       idle with ``SEQ_STATUS.STEP_CYCLES`` counting, and a pending commit
       is still cancelled.
   * - 2
     - ``APPLY_NOW``
     - Stages the shadow set now and commits it on the next blocks.
       Refused after the first lock or while a commit is pending, staged or
       travelling.
   * - 3
     - ``CANCEL``
     - Cancels a pending commit. Refused when no commit is pending or when
       the decision point falls in the same cycle.
   * - 4
     - ``TIM_LOAD``
     - Loads ``TIM_DELAY`` and ``TIM_PHASE`` into the interpolator.
   * - 5
     - ``EQ_SNAP``
     - Copies every equalizer tap into the readback snapshot.
   * - 6
     - ``CNT_CLEAR``
     - Clears every ``MON_*`` counter and restarts the EVM interval.

``COMMIT_SF`` arms a commit for the written superframe number. A read
returns the number of the last accepted arm. The arm is refused, and
``COMMIT_STATUS.REFUSE`` gives the first reason that applies, in this
order:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Code
     - Reason
   * - 1
     - The receiver has not reached the locked step since reset.
   * - 2
     - A commit is pending, staged or travelling.
   * - 3
     - The number is not 1 to 2^31-1 superframes ahead of ``SF_COUNT``
       (difference taken modulo 2^32).
   * - 4
     - The decision point of the named superframe is in this cycle or has
       passed (the number is one ahead and the block index is at or past
       half the superframe).
   * - 5
     - A loss-of-lock event, a timeout or a timer re-phase happens in the
       same cycle.

``COMMIT_STATUS`` shows the state of the commit controller.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``PENDING``
     - Armed, decision point not yet reached. Shadow and bank writes are
       refused.
   * - 1
     - ``STAGED``
     - Staging set loaded, commit tag not yet issued.
   * - 2
     - ``TRAVEL``
     - Commit tag issued and still ahead of the demapper output.
   * - 3
     - ``CD_WRITABLE``
     - Writes to the inactive dispersion bank are accepted.
   * - 4
     - ``FIRST_LOCK``
     - The locked step has been reached since reset.
   * - 5
     - ``EPOCH``
     - Parity of the current setting epoch (``TAG_EPOCH`` of the last tag)
   * - 6
     - ``CD_ACTIVE``
     - Bank in use at the dispersion multiplier (``cdc_bank_active``)
   * - 10:8
     - ``REFUSE``
     - Reason code of the last refused arm, zero if none

``IRQ_STATUS`` bits are set by events and cleared by writing one. An event
in the same cycle as the clear wins, so the bit stays set. ``irq`` is high
while any bit is set whose ``IRQ_ENABLE`` bit is set, and it follows a change
one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Field
     - Set when
   * - 0
     - ``COMMIT_DONE``
     - A commit tag has passed the demapper output
   * - 1
     - ``COMMIT_REFUSED``
     - An arm is refused
   * - 2
     - ``COMMIT_CANCELLED``
     - A pending commit is cancelled by loss of lock, a timeout, a re-phase
       or ``STOP`` (not by ``CANCEL``)
   * - 3
     - ``LOCKED``
     - The sequencer enters the locked step
   * - 4
     - ``LOCK_LOST``
     - A loss-of-lock event is counted
   * - 5
     - ``TIMEOUT``
     - A sequencer step times out
   * - 6
     - ``SLIP``
     - The frame unit corrects a cycle slip
   * - 7
     - ``ALIGN_STEP``
     - The integer delay moves by an alignment step
   * - 8
     - ``CD_WRITABLE``
     - ``COMMIT_STATUS.CD_WRITABLE`` rises, at the end of the first cycle
       in which it reads high. Its high level from reset sets nothing.
   * - 9
     - ``EVM_READY``
     - An EVM interval completes
   * - 10
     - ``DROP``
     - An output block is dropped
   * - 11
     - ``ADC_SAT``
     - Any ADC lane saturates

``SF_COUNT`` is the 32-bit superframe number and ``TIMER`` the position
within it, both for the tag on ``seq_tag`` in the cycle the read samples
them.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``TIMER``
     - 7:0
     - ``BIDX``
     - Block index within the superframe
   * - ``TIMER``
     - 8
     - ``ALIGNED``
     - ``TAG_ALIGNED`` of the tag
   * - ``SEQ_STATUS``
     - 3:0
     - ``STEP``
     - Sequencer step code (0 idle, 1 to 8 the timed steps, 9 locked)
   * - ``SEQ_STATUS``
     - 5:4
     - ``EQ_MODE``
     - ``seq_eq_mode``
   * - ``SEQ_STATUS``
     - 7:6
     - ``FRQ_MODE``
     - ``seq_frq_mode``
   * - ``SEQ_STATUS``
     - 8
     - ``TIM_LOOP_EN``
     - ``seq_tim_loop_en``
   * - ``SEQ_STATUS``
     - 9
     - ``FRM_SEARCH``
     - ``seq_frm_search``
   * - ``SEQ_STATUS``
     - 10
     - ``EQ_SWAP``
     - ``seq_eq_swap``
   * - ``SEQ_STATUS``
     - 11
     - ``LLR_EN``
     - ``seq_llr_en``
   * - ``SEQ_STATUS``
     - 31:16
     - ``STEP_CYCLES``
     - Cycles spent in the current step, counted from zero

Sequencer and direct registers
------------------------------

``SEQ_STEPn`` holds ``DWELL`` in bits 15:0 and ``TIMEOUT`` in bits 31:16, in
cycles, for the step with code n. A new value is used from the next cycle.
Give the CMA step a ``DWELL`` of at least 2,048 cycles at ``MU_CMA`` 7 or 8,
and the RDE step at least 256 cycles at ``MU_RDE`` 9. A shorter CMA step can
hand RDE taps that have not converged, and the decision-directed update can
then hold the constellation at a false gain. The receiver still reaches
LOCKED, because that advance looks only at the pilots and the frame, and no
loss of lock ends the payload errors that follow.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Register
     - Bits
     - Field
   * - ``TIM_DELAY``
     - W_TDLY-1:0
     - Integer delay in samples, driven on ``reg_tim_delay``
       (10 bits large, 9 small, 8 at P = 32)
   * - ``TIM_PHASE``
     - 15:0
     - Fractional phase, driven on ``reg_tim_phase``
   * - ``FRM_LOSS``
     - 3:0
     - Driven on ``reg_frm_loss_n``
   * - ``CD_ADDR``
     - LOG2_NFFT-1:0
     - ``ADDR``, coefficient index (9 bits large, 8 small, 7 at P = 32)
   * - ``CD_ADDR``
     - 16
     - ``BANK``, the bank that ``CD_DATA`` writes
   * - ``CD_DATA``
     - 31:0
     - Coefficient, passed unchanged to ``reg_cd_wr_data``
   * - ``EQ_TAP_ADDR``
     - 5:0
     - Tap address fir x EQ_TAPS + tap, driven on ``reg_eq_tap_addr``
   * - ``EQ_TAP_DATA``
     - 31:0
     - ``eq_tap_rdata``, imaginary part in 31:16, real part in 15:0
   * - ``MON_INTERVAL``
     - 23:0
     - EVM interval in ``cpr_evm_valid`` cycles, zero stops accumulation
   * - ``CPR_PHASE``
     - 15:0, 31:16
     - ``cpr_phase_x`` and ``cpr_phase_y``
   * - ``FRM_STATUS``
     - 0
     - ``frm_locked``
   * - ``FRM_STATUS``
     - 15:8
     - Lane offset (``frm_offset``) that the sequencer captured when FRAME
       last advanced, new from the cycle after that advance
   * - ``FRM_STATUS``
     - 16
     - Swap flag (``frm_swap``) captured at the same advance
   * - ``FRM_STATUS``
     - 31:24
     - Block index (``frm_sf_bidx``) captured at the same advance

An accepted ``CD_DATA`` write drives ``reg_cd_wr_en`` for one cycle with
``CD_ADDR.BANK``, ``CD_ADDR.ADDR`` and the data, and then increments
``CD_ADDR.ADDR`` (wrapping at N), so you can write a whole bank with one
address write and N data writes. A ``CD_DATA`` write is refused, and the
address does not move, when:

* a commit is pending, or the staged bank select differs from
  ``cdc_bank_active`` (``COMMIT_STATUS.CD_WRITABLE`` is low), or
* ``CD_ADDR.BANK`` equals ``cdc_bank_active`` and the sequencer is not idle.

Before ``START`` you can therefore fill both banks. Once the receiver runs,
only the inactive bank is writable.

The dispersion that a new bank takes over from the equalizer is limited for
each commit, and a larger move is split over several commits, as the
interface specification describes (section "Settings and commit").

``EQ_TAP_DATA`` returns the snapshot taken by the last ``CMD.EQ_SNAP``. The
taps keep adapting while you read, but the snapshot changes only on the next
``EQ_SNAP``, so every tap you read belongs to one instant. Write
``EQ_TAP_ADDR`` before each read.

``TIM_STATUS``, ``FRQ_EST`` and ``CPR_PHASE`` are live values sampled in the
last wait-state cycle. Their fields are defined by the timing, frequency and
carrier recovery units.

Monitor registers
-----------------

Every ``MON_*`` counter is 32 bits and saturates at 2^32-1. ``CMD.CNT_CLEAR``
reaches the counters in the cycle after its access cycle (a+2). They read
zero at the end of that cycle, and events that reach a counter in it are not
counted. The EVM interval restarts in a+2 as well,
after a ``CNT_CLEAR`` or a write of ``MON_INTERVAL``. The EVM sums are 48
bits, split into ``_LO`` (bits 31:0) and ``_HI`` (bits 47:32 in 15:0), at
offsets 0x0C4 (``ERR_X``), 0x0CC (``ERR_Y``), 0x0D4 (``REF_X``) and 0x0DC
(``REF_Y``), with ``_HI`` four bytes above ``_LO``. They hold the sums of the
last complete interval until the next interval completes, and
``MON_EVM_COUNT`` counts the intervals. To read one consistent set, read
``MON_EVM_COUNT`` before and after the sums and repeat if it changed.
``CNT_CLEAR`` does not clear the sums. The decision-directed SNR estimate
for polarization X is ``REF_X / ERR_X``. It reads high at low Es/N0, because
a wrong decision measures the error to the nearest point and not to the sent
one.

The pilot sums of the same interval are copied in the same cycle, so the
``MON_EVM_COUNT`` check also covers them. The correlation sums are 48-bit
two's complement and the power sums 48-bit unsigned. Their low words have
their own offsets, and bits 47:32 of X and Y share one word.

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 52

   * - Offset
     - Register
     - Bits
     - Content
   * - 0x0E4
     - ``MON_PEVM_NUM``
     - 31:0
     - N, pilots per polarization summed
   * - 0x0E8
     - ``MON_PEVM_CORR_X_LO``
     - 31:0
     - Bits 31:0 of the X correlation sum
   * - 0x0EC
     - ``MON_PEVM_CORR_Y_LO``
     - 31:0
     - Bits 31:0 of the Y correlation sum
   * - 0x0F0
     - ``MON_PEVM_CORR_HI``
     - 15:0, 31:16
     - Bits 47:32 of the X and of the Y correlation sum
   * - 0x0F4
     - ``MON_PEVM_POW_X_LO``
     - 31:0
     - Bits 31:0 of the X power sum
   * - 0x0F8
     - ``MON_PEVM_POW_Y_LO``
     - 31:0
     - Bits 31:0 of the Y power sum
   * - 0x0FC
     - ``MON_PEVM_POW_HI``
     - 15:0, 31:16
     - Bits 47:32 of the X and of the Y power sum

The pilot-aided SNR uses the known pilots and no decisions, so it follows
the Es/N0 of the channel down to low Es/N0. Blocks with a pilot bit error
after slip correction are left out, as the frame unit specification
describes (section "Pilot sums"). With N from ``MON_PEVM_NUM``, the
correlation sum C and the power sum W of one polarization, the pilot SNR is
C^2 / (2NW - C^2). It estimates the pilot amplitude from the signal itself,
so a gain error of the equalizer does not bias it. The pilot level differs
from the mean payload energy Es in most formats, so you multiply the pilot
SNR by the ratio R below to get the Es/N0 of the payload. The reading is
valid when N is not zero and 2NW is larger than C^2.

Leaving out the blocks with a pilot error keeps only the pilots whose noise
did not cross an axis, so at the lowest QPSK Es/N0 the reading is biased
high, by about 0.25 dB at 8 dB and 0.39 dB at 7.3 dB. The same rule lowers N
below the number of pilots in the interval, so you should set
``MON_INTERVAL`` about 20% above the pilot count that the spread of the
reading calls for. An interval that holds a format commit mixes two pilot
levels and gives no valid reading. To measure the new format, write
``MON_INTERVAL`` after ``IRQ_STATUS.COMMIT_DONE`` to restart the interval.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Format
     - Pilot energy
     - Es
     - R
   * - QPSK
     - 2
     - 2
     - 1 (0 dB)
   * - 16QAM
     - 18
     - 10
     - 5/9 (-2.55 dB)
   * - 32QAM
     - 18
     - 20
     - 10/9 (+0.46 dB)
   * - 64QAM
     - 50
     - 42
     - 21/25 (-0.76 dB)

Energies are in squared grid units. The spread of one reading (one standard
deviation) is about 4.3 / sqrt(N) dB at high SNR and 5 / sqrt(N) dB at a
pilot SNR of 8 dB, so an interval of 2,048 pilots per polarization keeps it
near 0.1 dB. That is ``MON_INTERVAL`` = 2048 blocks at P = 32, 1024 in the
small build and 512 in the large build.

Shadow settings
---------------

The estimator and loop settings reset to stable values, and every other
field of the shadow set resets to zero. The Gram-Schmidt estimators adapt
from the release of reset, and a loop runs with the reset value of its gain
when ``START`` comes before an apply or when you apply without writing its
register. A zero shift gives the largest step or gain. The equalizer and
the frequency loop are unstable there, and so are the Gram-Schmidt
estimators at a high ADC loading (see the ingest specification). A zero DC
shift subtracts the mean of a single block, which adds noise about 21 dB
below the signal in the large build. At the ADC level of 32 codes these are
the values of the acquisition flow, apart from one large-build timing gain
(interface specification, sections "ADC input" and "Receiver performance").
The units' active copies reset to the same values.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Register
     - Reset
     - Fields
   * - ``CFG_ING``
     - 0x00000808
     - ``DC_SHIFT`` 8, ``GS_SHIFT`` 8
   * - ``CFG_TIM``
     - 0x00000002
     - ``KP`` 2, ``KI`` 0
   * - ``CFG_EQ``
     - 0x00080907
     - ``MU_CMA`` 7, ``MU_RDE`` 9, ``MU_DD`` 8
   * - ``CFG_FRQ``
     - 0x00030106
     - ``KC`` 6, ``KP`` 1, ``KI`` 3

The staging window at 0x200 has the same layout and the same reset values,
and shows what the units load at the next commit.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 16 46

   * - Offset
     - Register
     - Bits
     - Field
     - Meaning
   * - 0x100
     - ``CFG_MODE``
     - 1:0
     - ``FORMAT``
     - 0 QPSK, 1 16QAM, 2 32QAM, 3 64QAM
   * - 0x100
     - ``CFG_MODE``
     - 6:4
     - ``CPR_A``
     - Covariance window A = 32 (CPR_A + 1) symbols
   * - 0x100
     - ``CFG_MODE``
     - 8
     - ``CD_BANK``
     - Dispersion bank select
   * - 0x104
     - ``CFG_ING``
     - 3:0
     - ``DC_SHIFT``
     - DC average shift
   * - 0x104
     - ``CFG_ING``
     - 11:8
     - ``GS_SHIFT``
     - Gram-Schmidt step shift, 3 or more (see the ingest specification)
   * - 0x108 to 0x114
     - ``CFG_SKEW0`` to ``CFG_SKEW3``
     - 9:0
     - ``SKEW``
     - Skew of lane XI, XQ, YI, YQ
   * - 0x118
     - ``CFG_TIM``
     - 4:0, 12:8
     - ``KP``, ``KI``
     - Timing loop gains
   * - 0x11C
     - ``CFG_EQ``
     - 3:0, 11:8, 19:16
     - ``MU_CMA``, ``MU_RDE``, ``MU_DD``
     - Equalizer step sizes
   * - 0x120
     - ``CFG_FRQ``
     - 4:0, 12:8, 20:16
     - ``KC``, ``KP``, ``KI``
     - Frequency loop averaging, pull-in gain and hold gain. ``KI`` also
       sets the drift gain 2^-(2 KI + 2).
   * - 0x124
     - ``CFG_DMP_SCALE``
     - 5:0, 13:8, 21:16, 29:24
     - ``QPSK``, ``QAM16``, ``QAM32``, ``QAM64``
     - LLR scale per format
   * - 0x140 + 4i
     - ``CFG_LABELi``
     - 31:0
     - ``LABEL``
     - Bits 32i+31 to 32i of the 616-bit label table (word 19 holds 8 bits)

Each field maps to one field of the settings bus ``reg_stg_cfg``. The
meaning and format of the values are defined by the unit that uses them.

.. list-table::
   :header-rows: 1

   * - Field
     - ``reg_stg_cfg`` bits
   * - ``FORMAT``
     - 1:0
   * - ``CPR_A``
     - 4:2
   * - ``CD_BANK``
     - 5
   * - ``DC_SHIFT``
     - 9:6
   * - ``GS_SHIFT``
     - 13:10
   * - ``CFG_TIM.KP``, ``CFG_TIM.KI``
     - 18:14, 23:19
   * - ``MU_CMA``, ``MU_RDE``, ``MU_DD``
     - 27:24, 31:28, 35:32
   * - ``CFG_FRQ.KC``, ``CFG_FRQ.KP``, ``CFG_FRQ.KI``
     - 40:36, 45:41, 50:46
   * - ``SKEW`` of lane k
     - 55 + 10k + 9 to 55 + 10k
   * - LLR scale of format f
     - 95 + 6f + 5 to 95 + 6f
   * - Label table bit j
     - 128 + j

Bits 51 to 54 and 119 to 127 of ``reg_stg_cfg`` are always zero.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - Shadow or ``CD_DATA`` write while a commit is pending
     - PSLVERR, nothing changes.
   * - ``CANCEL`` in the decision-point cycle
     - The commit is staged, ``CANCEL`` is refused with PSLVERR.
   * - Arm in the cycle of a loss-of-lock event, timeout or re-phase
     - The arm is refused, with code 5 when no commit was pending and with
       code 2 when one was, by the order of the codes above. A commit pending
       from before is cancelled.
   * - Arm while the previous commit is staged or travelling
     - Refused with code 2.
   * - ``EQ_TAP_DATA`` read while the taps adapt
     - Returns the snapshot, never a live tap.
   * - ``IRQ_STATUS`` clear and the event that sets the bit
     - The bit stays set.
   * - ``CNT_CLEAR`` and a counter event
     - The counter reads zero afterwards.
   * - ``START`` and ``STOP`` together
     - ``STOP`` wins and ``START`` is refused.
   * - APB transfer while the core group is in reset
     - Completes with PSLVERR, reads return zero, writes change nothing.
   * - APB transfer while the bus group is in reset
     - PREADY stays low until the reset ends. The datapath, every setting
       and a pending commit carry on.
