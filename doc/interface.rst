Marsala-DSP interface
=====================

Marsala-DSP is the receive DSP of a dual-polarization coherent transceiver. It
takes four ADC sample streams and delivers 4-bit max-log LLRs to the FEC on
AXI4-Stream. Everything runs on one clock, ``clk``, at 480 MHz, and the
datapath advances one block every cycle. A block is P symbols per
polarization, which is S = 2P samples per ADC lane.

.. list-table:: Builds
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - Symbols per cycle per polarization (P)
     - 128
     - 64
   * - Samples per cycle per ADC lane (S)
     - 256
     - 128
   * - Symbol rate at 480 MHz
     - 61.44 GBd
     - 30.72 GBd
   * - Formats
     - QPSK, 16QAM, 32QAM, 64QAM
     - QPSK, 16QAM, 32QAM
   * - LLR slots per symbol
     - 6
     - 5
   * - Blocks per superframe
     - 64
     - 128

The build is selected by the include directory of its file list
(``rtl/msl_large.f`` or ``rtl/msl_small.f``). ``rtl/msl_p32.f`` is a reduced
configuration with P = 32 that is used for fast regression only.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous to ``clk``
   * - ``apb_rst_n``
     - in
     - 1
     - APB interface reset, active low, asynchronous to ``clk``
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 8S each
     - ADC samples of one block, sample k at bits [8k+7:8k]
   * - ``adc_valid``
     - in
     - 1
     - ADC samples valid, low means loss of signal
   * - ``synth_freq_corr``
     - out
     - 24
     - Sampling-clock frequency correction, signed
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata``
     - out
     - 2P x slots x 4
     - LLRs of one block
   * - ``m_axis_tuser``
     - out
     - 2P + 12
     - Payload mask [2P-1:0], format [2P+1:2P], block index [2P+9:2P+2],
       superframe start [2P+10], gap [2P+11]
   * - ``m_axis_tlast``
     - out
     - 1
     - Last block of a superframe
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

Clock and latency
-----------------

Every input is sampled and every output is driven on the rising edge of
``clk``. Nothing in the datapath stalls, so a block on the ADC ports in cycle
t leaves on ``m_axis_tdata`` in cycle t + L, where L is the sum of the unit
latencies below. The reduced P = 32 configuration has L = 185. L does not
depend on the format, the window, the dispersion bank or the tap values. A
beat that is held by backpressure leaves later, as described under "LLR
output".

The symbols of an output block are not those of one ADC block, because three
units move the samples later before the equalizer takes its symbols from
them.

.. list-table:: Sample delays ahead of the equalizer
   :header-rows: 1

   * - Unit
     - Delay in samples
   * - Ingest
     - I + 1, where I is the common ``CFG_SKEW`` setting in whole samples
   * - Timing interpolator
     - The NCO delay D + mu (``TIM_STATUS``), rounded to the nearest whole
       sample
   * - Dispersion compensation
     - The bulk delay d of the active bank, in whole samples

Number the samples of a lane across blocks, so that sample n of the ADC block
in cycle c has position cS + n, and let G be the sum of the three delays. A
symbol whose centre is at position a is counted in ADC block
floor((a + G) / S). Every beat that is not held leaves exactly L cycles after
the ADC block of its last symbol.

The alignment step adds S - 2o samples to the NCO delay for a frame offset o
other than zero (control specification, section "Alignment"), so G depends on
the frame offset. If you count from the ADC block of the last symbol after
the ingest delay alone, the latency is L + floor((D + d + M) / S), with D the
rounded NCO delay and M the index of the equalizer tap that carries the
symbol (the centre tap of the start taps, 7 at P = 32). At P = 32 with a flat
bank at d = 0 and an NCO delay of zero before the alignment step, that count
gives 186 cycles for o = 1 to 3 and 185 for every other offset.

.. list-table:: ADC-to-LLR latency in cycles
   :header-rows: 1

   * - Unit
     - Constant
     - Large build
     - Small build
   * - Ingest
     - ``L_ING``
     - 11
     - 11
   * - Timing interpolator
     - ``L_TIM``
     - 9
     - 9
   * - Dispersion compensation
     - ``L_CDC``
     - 59
     - 53
   * - Equalizer
     - ``L_EQ``
     - 8
     - 8
   * - Frequency derotation
     - ``L_FRQ``
     - 4
     - 4
   * - Carrier phase recovery
     - ``L_CPR``
     - 82
     - 85
   * - Frame sync and slip correction
     - ``L_FRM``
     - 5
     - 5
   * - Demapper
     - ``L_DMP``
     - 10
     - 10
   * - Total
     - L
     - 188
     - 185

The specification limit is 600 cycles.

Receiver performance
--------------------

The figures below hold after acquisition at an ADC level of 32 codes, with the
register settings of the acquisition flow and an LLR scale of 63 in every
format (``CFG_DMP_SCALE`` 0x3F3F3F3F), on AWGN plus Wiener phase noise of
200 kHz combined linewidth and a CPR window A = 96. The acquisition flow leaves
every estimator and loop setting at its reset value, except that the large
build starts the timing loop at ``CFG_TIM.KP`` 1 and arms a commit of the
reset value 2 for the second superframe after the first valid LLR. It programs
the sequencer steps as in the table below, and after the first lock it gives
the TIM step a ``DWELL`` of 512 and a ``TIMEOUT`` of 1,024 cycles for relocks.

.. list-table:: Sequencer steps of the acquisition flow
   :header-rows: 1

   * - Step
     - ``DWELL`` (cycles)
     - ``TIMEOUT`` (cycles)
   * - CD (``SEQ_STEP1``)
     - 4
     - 2,000
   * - TIM (``SEQ_STEP2``)
     - 3,000, and 1,000 at P = 32
     - 6,000, and 2,000 at P = 32
   * - CMA (``SEQ_STEP3``)
     - 4,000
     - 8,000
   * - RDE (``SEQ_STEP4``)
     - 1,000
     - 4,000
   * - FRQ (``SEQ_STEP5``)
     - 1,000
     - 4,000
   * - FRAME (``SEQ_STEP6``)
     - 0
     - 5 superframes plus 400
   * - ALIGN (``SEQ_STEP7``)
     - 0
     - 200
   * - TRACK (``SEQ_STEP8``)
     - 0
     - 4 superframes plus 400

The penalty is the extra Es/N0 that the receiver needs to reach a BER,
against the theoretical BER of the format on AWGN with exact max-log
demapping of the label table. The theory of QPSK, 16QAM and 64QAM is that
of Gray-coded square QAM, and the theory of 32QAM is the exact symbol-error
integral of the cross constellation over its decision cells with the default
32QAM labels.

.. list-table:: Implementation penalty budget at BER 1e-3
   :header-rows: 1

   * - Format
     - Large build
     - Small build
   * - QPSK
     - 1.0 dB
     - 1.0 dB
   * - 16QAM
     - 1.0 dB
     - 1.0 dB
   * - 32QAM
     - 1.5 dB
     - 1.5 dB
   * - 64QAM
     - 1.5 dB
     - not supported

The receiver has no error floor. On the same channel the BER keeps falling
with Es/N0 down to 1e-5 in every format of each build.

The monitor's SNR of a polarization is the pilot-aided SNR computed from the
``MON_PEVM_*`` sums and scaled to the payload by the format's ratio R (see
the register specification, section "Monitor registers"). At every Es/N0
where the BER is between 1e-4 and 1e-2, and over an interval of at least
2,048 pilots per polarization, it is at most 0.5 dB above and at most the
format's penalty budget plus 0.5 dB below the Es/N0 of the channel. The
0.5 dB covers the spread of one interval's sums.

The decision-directed SNR, ``MON_EVM_REF`` over ``MON_EVM_ERR``, is measured
on lanes 0 to 15 of the phase-recovery output. It follows the SNR that an
ideal receiver with the same slicer measures, but it reads high where
decisions err, so the figure above applies to the pilot-aided SNR only.

ADC input
---------

Each lane bus carries the S samples of one block, sample k at bits [8k+7:8k]
in two's complement, sample 0 first in time. Samples alternate at two per
symbol. The receiver is built for a root-raised-cosine signal with a roll-off
of about 0.1, to which the timing detector and the passband of the dispersion
banks are matched. Other pulse shapes, an unshaped signal among them, are not
supported. Set the front-end gain so that each lane carries an rms of 32
codes, within 23 to 45 codes. Above 34 codes, use ``MU_CMA`` 8. A change from
16QAM to 64QAM needs at least 32 codes, because below that the tap gain of the
change saturates the largest equalizer taps. The four lanes must be sampled by
one clock, and a fixed skew between them is removed by the per-lane skew
settings of the ingest unit. ``adc_valid`` low marks the block as missing
(loss of signal). The ingest unit then feeds zeros, the block is marked
invalid, and the sequencer returns to its first step. Codes -128 and +127
count as saturation. The ingest unit counts them per lane and freezes its
estimators for that block. The ingest behaviour is given in full in
``doc/units/ingest.rst``.

Sampling-clock correction
-------------------------

``synth_freq_corr`` is the integral path of the timing loop. It is a signed
24-bit number in which one LSB is 2^-34 of the nominal sample rate, and a
positive value asks for a higher sampling frequency. The loop is designed for
a synthesizer that applies a new value as a frequency step after a pure
delay of at most 64 cycles. The value is held while the timing loop is
disabled and is reset to zero by ``rst_n``.

LLR output
----------

The demapper sends one AXI4-Stream beat per block. TDATA holds LLR_SLOTS
4-bit LLR slots for each of the 2P symbols of the block, X and Y interleaved
(slot order m = 2l + p for lane l and polarization p). Unused slots are zero.
A positive LLR favours a label bit of 0. TUSER carries a payload mask bit per
symbol slot, the format, the block index within the superframe, superframe
start and the gap flag. TLAST marks the last block of a superframe. The
layout, the LLR formula and the label table are given in
``doc/units/demap.rst``.

TVALID is asserted only while the sequencer is locked, and only for blocks
that passed the alignment step. The output carries
every block with no spare beat, so the sink must hold TREADY high while
locked. A beat that meets TREADY low is held unchanged until it is accepted,
as AXI4-Stream requires. Every valid block that arrives while the beat is
held is dropped and counted (``MON_DROP``), and the next beat delivered has
the gap flag set. Every beat that is not held keeps the fixed latency L.

Register interface
------------------

The APB4 slave is synchronous to ``clk`` and has 32-bit data. Every transfer
has two wait states, and a read of ``EQ_TAP_DATA`` has six. PSLVERR is
returned for an unmapped address, a write to a read-only register, a write
to a shadow register or a dispersion bank while it is locked, a refused
command, and every transfer while the core is in reset. ``pprot`` is
ignored. The complete list of error cases, the address map and every field
are given in the register map at the end of this document, and the C header
``sw/include/msl_regs.h`` holds the same offsets and fields for software.

``irq`` is the OR of the sticky status bits in ``IRQ_STATUS`` that are
enabled in ``IRQ_ENABLE``. It is driven by a flop and follows a change of
either register one cycle later.

Settings and commit
-------------------

Every datapath setting has a shadow register. You write the shadows and the
inactive dispersion bank, then arm a commit for a named superframe number.
At the decision point, the middle block of the superframe before the named
one, the whole shadow set is copied into a staging set in one cycle, and
every unit loads the staging set when the commit block reaches its input.
Every lane of a block therefore uses one setting, and no LLR after the named
boundary comes from the old setting. Before the first lock there is no
superframe count, and the apply-now command takes the place of a commit.

Some blocks just before a boundary are processed partly under the new
setting, because their neighbours are. The dispersion bank switches one
block ahead of the commit block, and the ingest and interpolator settings
switch three blocks ahead. The sequencer, the commit refusal codes and the
exact cycles are given in ``doc/units/ctrl.rst``.

Writes to either dispersion bank are refused from the arm until the new bank
is in use at the coefficient multiplier. ``COMMIT_STATUS.CD_WRITABLE`` shows
when the banks can be written again. When you change the dispersion bank
while a carrier offset is present, add to the new bank the linear phase that
keeps its group delay at the measured offset equal to that of the old bank,
as described in ``doc/units/cdc.rst``. Without it the timing steps by several
symbols at the boundary.

A bank change may move at most half a sample of residual dispersion from the
equalizer into the bank. In the formula of the chromatic dispersion
compensation specification (section "Computing a bank") this means that theta
of the new bank differs from theta of the old bank by at most pi/2. The
equalizer still compensates the dispersion that the new bank takes over, so
the blocks after the boundary see it twice until the decision-directed update
has unlearned it. The first error that sees the new bank reaches the taps one
update loop after the boundary, which is 53 blocks in the large build, 54 in
the small build and 56 at P = 32. In the large build that span covers 83% of
the 8,192 symbols over which the reconfiguration target is judged, against
42% in the small build and 22% at P = 32. The extra errors grow faster than
the moved dispersion, and a move of one sample already reaches the target in
the large build, while half a sample stays inside it in every build.

To move more than half a sample, split the move into steps of at most half a
sample and commit each step with its own bank. The equalizer can need the two
superframes after the one that starts at the boundary to unlearn a step, so
the superframes that you name for two steps must be at least three apart, and
four apart in the large build. A commit travels through the pipeline for L
cycles after its boundary, which in the large build ends after the decision
point of the second superframe after it, so the next commit can name the
fourth superframe at the earliest. A
larger decision-directed step (a smaller ``CFG_EQ.MU_DD`` code) shortens the
unlearning where the update loop is a small part of the superframe, as at
P = 32. It does not help in the large build, where the loop delay and not the
step sets the time, and it does not replace the split.

Resets
------

``rst_n`` and ``apb_rst_n`` are asynchronous active-low inputs. Each passes
through its own reset synchronizer, which synchronizes both assertion and
release to ``clk``. An isolation signal rises one cycle before the internal
reset and falls one cycle after it, and it forces every signal that crosses
to the other reset group to idle. A reset of one group therefore never
disturbs a flop of the other group.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it clears
     - What carries on
   * - ``rst_n``
     - Datapath, sequencer, timer, monitor, every shadow, staging, active
       and direct register, the commit state
     - APB interface. Transfers complete at once with PSLVERR, reads
       return zero and writes change nothing.
   * - ``apb_rst_n``
     - APB interface state only
     - Datapath, every setting and a pending commit. PREADY stays low.

While ``rst_n`` is in effect, ADC samples are discarded and TVALID is low.
The cycle counts of both synchronizers and the first access after each
reset are given in ``doc/units/ctrl.rst``. Hold ``rst_n`` low for at least
four cycles after power-up.

The ADC input may carry a signal, with ``adc_valid`` high, from the cycle
after ``rst_n`` is released, while you program the settings. The
Gram-Schmidt estimators of the ingest unit adapt on it from that cycle, and
every estimator and loop setting resets to a stable value (section "Shadow
settings" of the register map), so nothing that adapts before your first
apply runs away.

The register map follows.

.. include:: registers.rst
