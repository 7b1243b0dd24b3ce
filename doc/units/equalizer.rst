Adaptive equalizer
==================

The equalizer (``msl_equalizer``) is a 2x2 butterfly of four complex FIR
filters (xx, xy, yx, yy) with T/2-spaced taps. It takes S = 2P samples per
polarization from the dispersion compensator every cycle and delivers P
symbols per polarization to the frequency unit. Every symbol of a block is
filtered with the same tap set, and the taps change only between blocks. The
taps adapt by block LMS on the first G = 16 symbols of every block, with the
error taken from the output radius (CMA or RDE) during acquisition and from
the carrier recovery decisions (DD) once phase is locked.

The number of taps T is ``EQ_TAPS`` (15 in the large build and at P = 32, 11
in the small build). The centre tap is C = (T - 1) / 2.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cdc_x``, ``cdc_y``
     - in
     - ``W_SMP_BUS``
     - S complex samples per polarization, 10-bit two's complement parts
   * - ``cdc_tag``
     - in
     - ``W_TAG``
     - tag of the block on ``cdc_x`` / ``cdc_y``
   * - ``reg_stg_cfg``
     - in
     - ``W_CFG``
     - staging settings, the unit uses the format and the three step sizes
   * - ``seq_eq_mode``
     - in
     - 2
     - adaptation mode (HOLD 0, CMA 1, RDE 2, DD 3)
   * - ``seq_eq_init``
     - in
     - 1
     - pulse, loads the start taps
   * - ``seq_eq_swap``
     - in
     - 1
     - pulse, exchanges the two output rows
   * - ``cpr_err_x``, ``cpr_err_y``
     - in
     - ``W_ERR_BUS``
     - decision-directed error of symbol lanes 0 to G-1, 12-bit parts
   * - ``cpr_err_valid``
     - in
     - 1
     - ``cpr_err_x`` / ``cpr_err_y`` hold an error this cycle
   * - ``reg_eq_snap``
     - in
     - 1
     - pulse, copies the taps into the readback snapshot
   * - ``reg_eq_tap_addr``
     - in
     - 6
     - snapshot word address, fir * T + tap (fir 0 xx, 1 xy, 2 yx, 3 yy)
   * - ``eq_tap_rdata``
     - out
     - 32
     - snapshot word, imaginary part in bits 31:16, real part in 15:0
   * - ``eq_x``, ``eq_y``
     - out
     - ``W_SYM_BUS``
     - P complex symbols per polarization, 10-bit parts
   * - ``eq_tag``
     - out
     - ``W_TAG``
     - tag of the block on ``eq_x`` / ``eq_y``, unchanged

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample part
     - 10-bit signed integer
   * - Tap part (FIR coefficient)
     - 16-bit signed, 14 fraction bits (``0x4000`` is 1.0)
   * - Tap accumulator part
     - 32-bit signed, 30 fraction bits. The tap is bits 31:16 of its
       accumulator, which is truncation toward minus infinity.
   * - Output symbol part
     - 10-bit signed integer
   * - Error part (CMA, RDE and DD)
     - 12-bit signed integer, in symbol LSBs
   * - Gradient part
     - exact integer, at most 27 bits signed

Every sum in the filter and in the gradient is exact. The widths chosen in the
RTL cannot overflow, so you can evaluate them in any order in a 64-bit model.

Filter
------

Let x[n] and y[n] be the input sample streams of the two polarizations, with
n = 0 the first sample (lane 0) of the current block, and negative n reaching
into earlier blocks. Output symbol k (k = 0 to P-1) of the block is

.. code-block:: none

   ax[k] = sum over t = 0..T-1 of  hxx[t] * x[2k+1-t] + hxy[t] * y[2k+1-t]
   ay[k] = sum over t = 0..T-1 of  hyx[t] * x[2k+1-t] + hyy[t] * y[2k+1-t]
   eq_x[k] = sat10(floor((ax[k] + 2^13) / 2^14))      real and imaginary parts
   eq_y[k] = sat10(floor((ay[k] + 2^13) / 2^14))

The products are complex without any conjugate. Rounding is round half up,
and ``sat10`` saturates to -512 and 511. Tap t = C multiplies sample
2k + 1 - C, which is an even sample in both builds, so with the start taps
symbol k of the output is input sample 2k - (C - 1) (six samples back in the
large build, four in the small build). The filter uses the last T - 2 samples
of the previous block (n = -(T-2) to -1) and no sample of a later block. The
samples before the first block after reset are zero.

Latency and reset
-----------------

``L_EQ`` is 8 cycles. A block on ``cdc_x`` / ``cdc_y`` in cycle n is on
``eq_x`` / ``eq_y`` in cycle n + 8 with its tag on ``eq_tag``. The taps used
for it are the taps held in cycle n.

Reset is asynchronous and active low. During reset and until the first block
after reset reaches the output, ``eq_x``, ``eq_y``, ``eq_tag`` and
``eq_tap_rdata`` are zero. If cycle n is the first cycle with ``rst_n`` high,
the outputs are zero up to cycle n + 7, and a snapshot read in that time
returns zero. Reset loads the start taps and the reset settings, and it
clears the snapshot and every adaptation in flight. The history of samples
before the first block after reset is zero.

Settings
--------

The unit keeps its own active copy of four fields of ``reg_stg_cfg``. It
loads them from ``reg_stg_cfg`` in the cycle in which the block on its input
carries ``TAG_COMMIT``, so that block and every later one use the new values.
The format resets to QPSK and the step size codes to the reset values of
``CFG_EQ`` (7 for CMA, 9 for RDE and 8 for DD).

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``CFG_FMT``
     - 2
     - format for the CMA radius, the RDE rings and the tap gain
   * - ``CFG_EQ_MU_CMA``
     - 4
     - step size code in CMA mode
   * - ``CFG_EQ_MU_RDE``
     - 4
     - step size code in RDE mode
   * - ``CFG_EQ_MU_DD``
     - 4
     - step size code in DD mode

Each block takes its adaptation controls in the cycle it is on the input:
the mode is ``seq_eq_mode`` in that cycle, and the format and step size are
the active values that apply to that block. The block keeps them until its
update has been applied, whatever happens to the settings later. A block
updates the taps only if it carries ``TAG_VALID`` and its mode is not HOLD.

Radius error (CMA and RDE)
--------------------------

For each of the symbols k = 0 to G-1 of both outputs, the error is formed
from the output symbol z = eq_x[k] or eq_y[k] as follows.

.. code-block:: none

   r2  = re(z)^2 + im(z)^2                          unsigned, 20 bits
   d   = sat16(floor((r2 - R) / 2^s))
   e   = sat12(floor(z * d / 2^11))                 real and imaginary parts

In CMA mode R is the radius constant of the block's format. In RDE mode R is
the nearest ring of the block's format, chosen by the thresholds below. A
value of r2 exactly on a threshold takes the outer ring. Every value is in
symbol LSBs squared (grid units squared times GRID of the format squared).
The shift s is 6 for a 64QAM block in CMA mode and 4 in every other case.

The 64QAM CMA error is scaled down because its symbols lie on nine rings, so
its error stays large and noisy even at the ideal taps. With s = 4 a step
size code that suits the other formats leaves the 64QAM taps about 15 dB
from the channel inverse, and the DD update cannot recover from there.

.. list-table::
   :header-rows: 1

   * - Format
     - CMA radius R
     - RDE rings
     - RDE thresholds
   * - QPSK (0)
     - 32768
     - 32768
     - none
   * - 16QAM (1)
     - 54067
     - 8192, 40960, 73728
     - 24576, 57344
   * - 32QAM (2)
     - 60365
     - 4608, 23040, 41472, 59904, 78336
     - 13824, 32256, 50688, 69120
   * - 64QAM (3)
     - 92800
     - 3200, 16000, 28800, 41600, 54400, 80000, 92800, 118400, 156800
     - 9600, 22400, 35200, 48000, 67200, 86400, 105600, 137600

The CMA radius is E|s|^4 / E|s|^2 over the constellation with equal point
probabilities, rounded half up. The tables hold for every format code in
every build. No threshold is a sum of two squares, so an output symbol never
falls exactly on one.

Decision-directed error and phase pin
-------------------------------------

In DD mode the error of symbol k is the sum of ``cpr_err_x`` / ``cpr_err_y``
as received and a pin error p, saturated to 12 bits per part. The carrier
recovery delivers the error of a block L_FRQ + L_CPR_ERR cycles after the
block left ``eq_x`` / ``eq_y``. If ``cpr_err_valid`` is low in that cycle,
the error of every symbol is zero, pin error included.

The pin keeps the common phase of the taps still. The carrier recovery
removes the phase of the signal, so the taps have no use for a common phase,
and without the pin the DD update integrates any steady phase error of the
decisions (a residual frequency ramp, or a bias of the phase estimate) into a
turn of the taps that never stops. The pin error of a block is formed from
the centre taps that filter the block and from its output symbols z (lanes 0
to G-1 of both outputs):

.. code-block:: none

   d     = hxx[C] * hyy[C] - hxy[C] * hyx[C]        16-bit taps, each real product
                                                    shifted right by 2 (floor)
   s     = +1 if (re(d) >= 0) == (im(d) >= 0), else -1
   p_re  = -s * floor(im(z) / 32)
   p_im  =  s * floor(re(z) / 32)

A common turn of the taps by φ turns d by 2φ, and s is the sign of
im(d^2). The pin error is a quarter turn of the symbol at 1/32 of its size,
which is the error that a phase offset of about 1.8 degrees would give, so it
turns the taps toward the nearest angle at which d^2 is real. That holds the
common phase at one of four points a quarter turn apart, and a row swap,
which negates d, keeps the same points. The pin overrides a steady phase
error of the decisions of up to about 1.8 degrees. Because the turn acts
through the update loop, the tap phase then swings slowly around its point,
by a few degrees at most, instead of turning.

Tap update
----------

The radius error is delayed inside the unit so that both kinds of error reach
the update in the same cycle. For the block that was on the input in cycle n,
with errors ex[k] and ey[k], the update is

.. code-block:: none

   gxx[t] = sum over k = 0..G-1 of ex[k] * conj(x[2k+1-t])
   gxy[t] = sum over k = 0..G-1 of ex[k] * conj(y[2k+1-t])
   gyx[t] = sum over k = 0..G-1 of ey[k] * conj(x[2k+1-t])
   gyy[t] = sum over k = 0..G-1 of ey[k] * conj(y[2k+1-t])
   delta  = sat32(floor(g * 2^(12 - mu)))             per part
   acc    = sat32(acc - delta)                        per part

where x and y are the input samples of that block, with the same indexing as
in the filter (samples 2 - T to 2G - 1 of the block, so T - 2 samples of the
block before), mu is the step size code of the block, and ``sat32``
saturates to the 32-bit signed range. A step size code of mu is a step of
2^-(4 + mu) in units where an input sample of 128 LSBs is 1.0.

The update of the block on the input in cycle n changes the accumulators at
the end of cycle n + L_EQ + L_FRQ + L_CPR_ERR + 8, so the block on the input
in cycle n + L_EQ + L_FRQ + L_CPR_ERR + 9 is the first to use it. One update
is applied per cycle. A block whose update is disabled or cancelled changes
nothing.

Update loop
-----------

The loop from a block leaving the equalizer to the taps that include its
error is counted below. ``msl_defs.vh`` gives L_FRQ = 4 and L_CPR_ERR =
31 + 4 / SUB_BLOCKS, which is 32 in the large build, 33 in the small build and
35 at P = 32. The unit is built for L_FRQ + L_CPR_ERR from 8 to 48.

.. list-table::
   :header-rows: 1

   * - Stage
     - Large
     - Small
     - P = 32
   * - Frequency unit (L_FRQ)
     - 4
     - 4
     - 4
   * - Carrier recovery to the error port (L_CPR_ERR)
     - 32
     - 33
     - 35
   * - Error select with the pin add, and history read
     - 1
     - 1
     - 1
   * - Gradient products
     - 1
     - 1
     - 1
   * - Gradient adder tree and final add
     - 5
     - 5
     - 5
   * - Step size shift
     - 1
     - 1
     - 1
   * - Accumulator update
     - 1
     - 1
     - 1
   * - Total, output to new taps
     - 45
     - 46
     - 48

The block that first uses the new taps leaves the equalizer 8 cycles later,
so the full loop is 53, 54 and 56 cycles. It stays within 64 cycles for
L_FRQ + L_CPR_ERR up to 47.

Start taps and row swap
-----------------------

``seq_eq_init`` loads the start taps at the end of the cycle in which it is
high. The xx row is a centre spike and the xy row is zero. The yx/yy row is
made orthogonal to it by

.. code-block:: none

   hyx[t] = -conj(hxy[T-1-t])
   hyy[t] =  conj(hxx[T-1-t])

so hxx[C] = hyy[C] = 1.0 (accumulator 2^30) and every other tap is zero.

``seq_eq_swap`` exchanges the accumulators of the xx/xy row with those of the
yx/yy row at the end of the cycle in which it is high, which exchanges
``eq_x`` and ``eq_y`` for every later block. If both are high, the start taps
are loaded. Each cycle with ``seq_eq_swap`` high is one exchange, so two
consecutive cycles restore the rows. The sequencer gives one such cycle for
every frame that the frame unit finds with its swap flag set.

Either pulse cancels every update in flight, which is the update of every
block that was on the input in that cycle or before. The first block that
updates the new taps is the one on the input in the next cycle.

Format change
-------------

The output level follows the taps, and the grids of the formats differ in
rms (QPSK 181.0, 16QAM 202.4, 32QAM 214.7 and 64QAM 259.2 LSB) while the
launch power does not change. When a block with ``TAG_PRE`` is on the input
and the format on ``reg_stg_cfg`` differs from the active one, every tap is
scaled by the gain K of the pair at the end of that cycle. The ``TAG_PRE``
block is filtered with the old taps, and the commit block in the next cycle is
the first to use the new ones, so that no symbol of the new format leaves with
the gain of the old one. This matters in the large build, where the commit
block holds payload after the sync word. The active format itself still
changes with the commit block. Each accumulator part becomes

.. code-block:: none

   acc = sat32(4 * h * K)        h = bits 31:16 of acc

where K is 2^14 rms(new) / rms(old) rounded half up (table below). This drops
the accumulator bits below the tap. A format change cancels every
update in flight, as a pulse does. If ``seq_eq_init`` is high in the same
cycle, the start taps are loaded and not scaled. If ``seq_eq_swap`` is high in
the same cycle, the rows are exchanged and then scaled.

The gain is taken from a copy registered one cycle earlier, so the format field
of ``reg_stg_cfg`` must hold its value in the cycle before a ``TAG_PRE`` block,
and two ``TAG_PRE`` blocks must never arrive in consecutive cycles. The
control block meets both, because the staging set loads at least one cycle
before ``TAG_PRE`` leaves the sequencer, the block needs L_TIM + L_CDC more
cycles to reach the equalizer, and commits are at least 8 sub-blocks apart. A
``TAG_PRE`` block that breaks the rule scales the taps by a stale gain, and a
``TAG_PRE`` block without a commit block after it scales the taps without
changing the active format.

.. list-table:: Tap gain K at a format change
   :header-rows: 1

   * - Old format
     - To QPSK
     - To 16QAM
     - To 32QAM
     - To 64QAM
   * - QPSK
     - none
     - 18318
     - 19429
     - 23463
   * - 16QAM
     - 14654
     - none
     - 17378
     - 20986
   * - 32QAM
     - 13816
     - 15447
     - none
     - 19786
   * - 64QAM
     - 11441
     - 12791
     - 13567
     - none

Tap snapshot
------------

When ``reg_eq_snap`` is high in cycle n, the snapshot takes the 16-bit taps
held in cycle n (the taps of the block on the input in cycle n, before any
update or pulse of that cycle). ``eq_tap_rdata`` is registered. In cycle n + 1
it holds the snapshot word at ``reg_eq_tap_addr`` of cycle n, as it was in
cycle n. An address of 4T or more reads zero.

Implementation
--------------

Each output lane is one ``msl_eq_lane`` (four complex dot products) in a
generate loop. Its stages are the products (1), two pipelined adder trees of
2T products per part (5) with a final add or subtract (1), and rounding with
saturation (1). Each tap gradient is one ``msl_eq_grad``. Every complex
product of a lane (4T) and of a gradient (G) is one ``msl_eq_cmul``, which
registers its four real products, and every adder tree is one
``msl_eq_adder_tree``. The sample history for the gradient (2G + T - 2 samples
per polarization, 1800 bits per cycle in the large build) is kept in an
``msl_ram_1r1w`` of 64 words, and the radius error, or the pin error of a DD
block, is delayed by L_FRQ + L_CPR_ERR - 7 cycles in a second one of 32 words
(64 at P = 32). The pin turn of a block takes four stages beside the filter (a
registered copy of the centre taps, their products, pair sums and determinant
signs) and travels with the block controls.

The format gain is one 16x16 product per accumulator part in the tap bank (120
in the large build), selected in place of the update sum. Each of the 4T words
of the bank is one ``msl_eq_tap_word``, which holds both parts of a tap and
takes the limit flags, scaled values and accumulators of its swap partner on
ports. A word and its partner in the other row form one ``msl_eq_tap_pair``,
because the partner's scaled value reaches the accumulator without a register.
Each word registers its own copy of the gain, so that no flop drives all 120
multipliers, and each part scales its own accumulator. A row swap in
the same cycle then selects the scaled value of the partner word, which is the
same result as scaling after the swap because both rows use one gain. This
keeps the gain broadcast and the swap select out of the multiplier path.

Saturation is decided from the tap alone, in parallel with the multiply. With
the gain, each word registers the largest and the smallest tap that the gain
scales without saturating (floor((2^29 - 1) / K) and -floor(2^29 / K), held
to the 16-bit range), and a tap outside them loads the saturated value. These
limits hold only for a positive K, which every entry of the table is.

A bound checker asserts that the taps seen by the lanes change only when an
update, a start or a swap is applied at a cycle edge, which is always a block
boundary, that all lanes of a block receive the same tap set, and that the
gain and its limits are stable, out of reset, in the cycle before every
format change.

Verification
------------

The unit testbench (``dv/units/equalizer``) drives the unit and the C
reference model with the same stimulus every cycle and compares every output
port bit for bit. It starts the unit from random initial state with the bound
checkers on. Each scenario runs in the P = 32, small and large builds on its
own seed, as listed in ``dv/tests.list``. Every commit block follows its
``TAG_PRE`` block in the next cycle, as the control unit sends them.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Stimulus
     - Check beyond the model
   * - ``spike``
     - random samples in HOLD mode, start taps, two row swaps, one invalid block
     - each output equals input sample 2k - (C - 1) while the start taps hold
   * - ``snap``
     - mixed 2x2 QPSK in CMA mode with step code 2, a snapshot every 4T + 3 cycles
       and a read of a new address every cycle while the taps move
     - the first snapshot holds the start taps
   * - ``cma``
     - QPSK through a 2x2 polarization rotation at two samples per symbol, CMA
       with step code 9
     - the radius dispersion falls to half or less, and the cross-correlation
       of the two outputs stays below 0.2 at lags of -3 to 3 symbols
   * - ``dd``
     - random errors on ``cpr_err_x`` / ``cpr_err_y`` with ``cpr_err_valid``
       low one cycle in eight, two DD step sizes
     - none
   * - ``pin``
     - QPSK through a fixed polarization rotation, DD errors formed by the
       testbench as a phase recovery with a constant bias of 1.5 degrees
       would form them, step code 8
     - the mean output phase of the last quarter of the run is within
       3 degrees of that of the third quarter (without the pin it turns
       by about 10 degrees)
   * - ``random``
     - random samples, modes, formats, step sizes, tags, pulses, tap addresses
       and resets in traffic
     - none
   * - ``rings``
     - output symbols next to every RDE threshold of 16QAM, 32QAM and 64QAM,
       start taps loaded every 64 cycles
     - none
   * - ``gain``
     - random samples, format changes in HOLD mode (one with a row swap in the
       same cycle, one commit that keeps the format), then format changes in
       DD mode with updates in flight
     - each snapshot after a change in HOLD mode holds the start taps scaled
       by the gains of the table

In the ``cma`` scenario at P = 32 the radius dispersion falls from 0.42 to
0.013 and the largest output cross-correlation is 0.012.
