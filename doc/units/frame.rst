Frame synchronization and slip correction
=========================================

The frame unit (``msl_frame``) finds the superframe in the carrier-recovered
symbols, resolves the fourfold phase ambiguity of each polarization, removes
quadrant slips with the pilots and watches the block alignment. Its corrected
symbols go to the demapper.

Frame format
------------

Both polarizations carry the same frame structure at the same time. A
superframe is 8,192 symbols per polarization, indexed ``n`` = 0 to 8191. It is
divided into 256 pilot periods of 32 symbols, and pilot period ``k`` starts at
``n = 32k``.

.. list-table::
   :header-rows: 1

   * - Symbols
     - Content
   * - ``n`` = 0 to 63
     - Sync word, 64 QPSK symbols
   * - ``n = 32k``, ``k`` = 0 to 255
     - Pilot ``k``, one QPSK symbol
   * - every other ``n``
     - Payload

The sync word symbols 0 and 32 are also pilots 0 and 1, so pilot 0 equals
sync symbol 0 and pilot 1 equals sync symbol 32. A superframe therefore
contains 64 sync symbols, 254 further pilots and 7,874 payload symbols per
polarization.

Sequences
^^^^^^^^^

The sync word and pilots of one polarization come from one bit sequence
``b[i]`` made by a 15-bit Fibonacci LFSR with polynomial
x\ :sup:`15` + x\ :sup:`14` + 1. The state ``s[14:0]`` is loaded with the seed
of the polarization. Each step outputs ``s[14]`` as the next bit and then
shifts the state left by one, with ``s[14] ^ s[13]`` (taken before the shift)
entering at ``s[0]``.

.. list-table::
   :header-rows: 1

   * - Polarization
     - Seed
     - ``b[0]`` to ``b[15]``
   * - X
     - ``15'h4D2B``
     - 1001101001010111
   * - Y
     - ``15'h1234``
     - 0010010001101000

Bits are consumed two per symbol, the first of the pair for I and the second
for Q:

* sync symbol ``m`` (0 to 63) uses ``b[2m]`` and ``b[2m+1]``,
* pilot ``k`` (2 to 255) uses ``b[128 + 2(k-2)]`` and ``b[129 + 2(k-2)]``.

Bits 0 to 635 are used. A bit value of 0 sends the positive level and 1 the
negative level, so a symbol with bits ``(bI, bQ)`` is
``c * ((-1)^bI + j(-1)^bQ)`` in grid units. The sign bit of each received
component equals the transmitted bit when the phase has no quadrant error.

The level ``c`` is an odd grid coordinate of the active format, so a pilot is
always a point of the payload constellation. The phase estimator and the
decision-directed equalizer error therefore treat pilots like any other
symbol.

.. list-table::
   :header-rows: 1

   * - Format
     - ``c`` (grid units)
     - Level in symbol LSBs
   * - QPSK
     - 1
     - 128
   * - 16QAM
     - 3
     - 192
   * - 32QAM
     - 3
     - 144
   * - 64QAM
     - 5
     - 200

As a check for models, the sync words packed with ``b[0]`` in bit 0 are:

.. list-table::
   :header-rows: 1

   * - Polarization
     - ``b[127:0]``
   * - X
     - ``128'hb33e44570f34144fcf151433cfbaea59``
   * - Y
     - ``128'h3213b83a5fa72a74674f74eb4e9b1624``

The 256 pilots packed as ``{bQ, bI}`` of pilot ``k`` at bits ``[2k +: 2]``
are, for X::

   512'hc7caf5194c23107bc0a5018c021007c00affe6aa8999e22287860a08181fdfd5
       2acc66ef7694b631b7bdb5adb26db8925e38d7a13583b205b80da0127fc7550d

and for Y::

   512'h1b6fdb6adb66db76db4924e38e85e9f29d462cf7914a3ce7ae8a69e7628b79e4
       a28e79e8a29e79d75d34d3b13a43a7058bf21ab8265f88d5e13283b9fa5d58d0

The module ``msl_frame_pattern`` holds these sequences as constants (an LFSR
run in a constant function) and can be instantiated by any unit that needs the
pilots.

Payload order
^^^^^^^^^^^^^

Payload symbols are taken in increasing ``n``. At each ``n`` the X symbol
comes before the Y symbol. The bits of one symbol follow its label bits from
bit 0 upward. This is also the order of the LLRs on the demapper output.

Quadrant notation
^^^^^^^^^^^^^^^^^

A QPSK sign pattern ``(sI, sQ)`` has the quadrant number
``Qn = {sQ, sI ^ sQ}``, so (0,0), (1,0), (1,1) and (0,1) are quadrants 0, 1, 2
and 3 in counterclockwise order. A received pilot ``r`` with reference ``p``
has the raw quadrant ``a = (Qn(r) - Qn(p)) mod 4``, which means that ``r`` lies
closest to ``p * j^a``. Sign bits are the MSBs of the 10-bit components, so a
zero component counts as positive.

Operation
---------

The unit has two modes, chosen per block by ``seq_frm_search`` in the cycle
the block is on ``cpr_x``/``cpr_y``. In search mode it looks for the
superframe anywhere in the stream. In track mode it checks the sync word at
its expected place, corrects quadrants with the pilots and watches the
alignment. Blocks carrying ``TAG_ALIGNED`` are the only ones that take part in
tracking. Every block leaves the unit ``L_FRM`` = 5 cycles after it arrived,
with its tag unchanged.

Sync correlator
^^^^^^^^^^^^^^^

The correlator sees the sign bits of both inputs as two continuous symbol
streams. For every block ``B`` and every lane ``l`` (0 to P-1) it takes the
candidate word of the 64 symbols that ends at lane ``l`` of ``B``. Candidates
can start one block back (two blocks back when P is 32), so every position of
the stream is tried exactly once, including words that straddle blocks.

For a candidate on one input and a reference word (the X or Y sync word), the
match count ``M(q)`` is the number of the 128 sign bits that equal the bits of
the reference rotated by ``q`` quadrants. Rotating a symbol's bits
``(bI, bQ)`` by one quadrant gives ``(~bQ, bI)``. The reference is found on
that input when ``M(q) >= 112`` for some ``q`` in 0 to 3. Two rotations of one
word differ in at least 64 bits, so at most one ``q`` can pass.

.. list-table::
   :header-rows: 1

   * - Result at lane ``l``
     - Condition
   * - Normal hit
     - X word found on ``cpr_x`` and Y word found on ``cpr_y``
   * - Swap hit
     - X word found on ``cpr_y`` and Y word found on ``cpr_x``, and no normal hit

The quadrants of X and Y are independent and are not reported. The pilot
logic resolves them later.

For a hit at end lane ``l`` of block ``B``, symbol 0 of the X word lies at
lane ``(l - 63) mod P`` of the block ``floor((l - 63) / P)`` blocks after
``B`` (0, -1 or -2). When several lanes of one block hit, the lowest lane
wins.

Search
^^^^^^

The search runs on every block in search mode. It needs the same result in two
consecutive superframes:

1. A hit (normal or swap) in block ``B`` is recorded with its lane and swap
   flag, and a countdown of ``BLOCKS_PER_SF`` - 1 is started.
2. Hits in the following blocks are ignored while the countdown runs. It
   decrements once per block.
3. In the block ``BLOCKS_PER_SF`` blocks after ``B``, a hit at the same lane
   with the same swap flag pulses ``frm_found``. The record is kept and the
   countdown restarts, so ``frm_found`` pulses once per superframe for as long
   as search mode lasts and the hits continue.
4. In that block, a hit elsewhere replaces the record (back to step 1), and no
   hit at all clears it.

A block in track mode clears the record. With ``frm_found`` the unit drives:

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``frm_offset``
     - Lane of X sync symbol 0, ``(l - 63) mod P``
   * - ``frm_sf_bidx``
     - Blocks from the block that held X sync symbol 0 to the block that
       completed the hit (0 to 2)
   * - ``frm_swap``
     - 1 for a swap hit

These three outputs hold their value until the next ``frm_found``. To align
the stream, you must move the data so that lane ``frm_offset`` of the block
``frm_sf_bidx`` blocks before the completing block becomes lane 0 of a block
with index 0, and exchange the equalizer outputs when ``frm_swap`` is 1. The
sequencer computes the new block index from this count (see the control
unit's alignment rule). The sequencer is expected to leave
search mode at ``frm_found``.

Lock and loss of frame
^^^^^^^^^^^^^^^^^^^^^^

In track mode the sync word is checked once per superframe. The check is made
on the block that carries ``TAG_ALIGNED`` and the block index
``floor(63 / P)`` (1 when P is 32, otherwise 0), which holds the last sync
symbol. It passes when that block has a normal hit at end lane ``63 mod P``.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Check passes
     - ``frm_locked`` is set and the miss count is cleared
   * - Check fails
     - The miss count is incremented
   * - Miss count reaches ``max(reg_frm_loss_n, 1)``
     - ``frm_lost`` pulses, ``frm_locked`` is cleared, the miss count restarts at 0
   * - Search-mode block
     - ``frm_locked`` and the miss count are cleared
   * - ``frm_align_step``
     - ``frm_locked`` is cleared

Slip correction
^^^^^^^^^^^^^^^

In an aligned block the pilot of sub-block ``j`` (lanes ``32j`` to
``32j + 31``) sits at lane ``32j`` and has the pilot number
``k = TAG_BIDX * (P / 32) + j``. The unit computes the raw quadrant ``a_k``
of every pilot against the pilot table, separately for X and Y.

Each polarization has its own correction state ``c`` (0 to 3, reset to 0).
For sub-block ``k`` the unit takes votes from pilots ``k - 1``, ``k`` and
``k + 1``. A vote is present only when its pilot is in a block that carries
``TAG_ALIGNED``. Pilots ``k - 1`` and ``k + 1`` can lie in the previous and
the next block on the input, and across a superframe boundary. The decision
for sub-block ``k``:

1. If vote ``k`` is present and equals a present vote ``k - 1`` or
   ``k + 1``, then ``c_k = a_k``.
2. Otherwise, if votes ``k - 1`` and ``k + 1`` are both present and equal,
   then ``c_k = a_(k-1)``.
3. Otherwise ``c_k = c_(k-1)``, the state of the sub-block before.

Sub-blocks are decided in order, lane 0 first, and the state carries from the
last sub-block of one aligned block to the first of the next. An isolated
wrong pilot is outvoted. A slip that happens between pilots ``k - 1`` and
``k`` shows on pilots ``k`` and ``k + 1``, so it is removed from sub-block
``k`` on, which is the first pilot after the slip. Symbols between the slip
and that pilot stay rotated.

Every symbol of sub-block ``k`` leaves the unit multiplied by ``j^(-c_k)``:

.. list-table::
   :header-rows: 1

   * - ``c``
     - Output (I, Q)
   * - 0
     - (I, Q)
   * - 1
     - (Q, -I)
   * - 2
     - (-I, -Q)
   * - 3
     - (-Q, I)

Negation saturates, so -(-512) gives 511. Blocks without ``TAG_ALIGNED``
leave unrotated and do not change ``c``.

``frm_slip_count`` goes out with every block and holds the number of
corrections in it. A correction is a sub-block whose ``c_k`` differs from the
state of the sub-block before it, and X and Y are counted separately, so the
count is at most 2 SB with SB = P/32 sub-blocks per block. The count is
zero unless ``frm_locked`` was high in the previous cycle. The first
correction after alignment sets the initial quadrant, happens before the sync
check and is therefore not counted.

The count follows the vote, which sees only the net rotation between pilots.
A change of ``c`` by two quadrants is one correction. Two slips between the
same two pilots give one correction, or none when they cancel, and slips in
neighbouring pilot periods can also end in one correction. Slips with at least
one pilot period without a slip between them are counted one by one, also
when they fall into one block.

``frm_pilot_err`` is the number of pilot bit errors in the output block after
correction, summed over the pilots of both polarizations. For a pilot with
``d = (a_k - c_k) mod 4`` the count is 0 for ``d`` = 0, 2 for ``d`` = 2 and
1 otherwise. ``frm_pilot_valid`` is asserted with every output block that
carries ``TAG_ALIGNED``.

Pilot sums
^^^^^^^^^^

For the monitor's pilot-aided SNR, the unit sums two terms over the pilots
of every block that carries ``TAG_ALIGNED``, separately for X and Y. The
pilot of sub-block ``j`` has the bits ``(bI, bQ)`` of the pilot table and
the signs ``sI = (-1)^bI`` and ``sQ = (-1)^bQ``. Let ``(I, Q)`` be that
pilot (lane ``32j``) as it arrives on ``cpr_x`` or ``cpr_y``, and
``(I', Q')`` the same pilot after slip correction on ``frm_x`` or
``frm_y``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Value
   * - ``frm_pevm_corr_x``, ``frm_pevm_corr_y``
     - Sum over j of ``sI I' + sQ Q'``, two's complement
   * - ``frm_pevm_pow_x``, ``frm_pevm_pow_y``
     - Sum over j of ``I^2 + Q^2``, unsigned
   * - ``frm_pevm_valid``
     - The block carries ``TAG_ALIGNED`` and its ``frm_pilot_err`` is zero

The sums are exact. The correlation uses the known pilot and no decision,
so the noise of a pilot is measured to the sent point. The power is taken
before the correction, which leaves it unchanged apart from the saturated
negation of -512.

A block with a pilot bit error after correction (``frm_pilot_err`` not
zero) drives ``frm_pevm_valid`` low. Such a pilot was outvoted by its
neighbours, so its sub-block usually keeps a wrong quadrant, which is a slip
counted by ``MON_PILOT_ERR`` and not additive noise. Left in, one such
pilot would add the error power of 2 SNR ordinary pilots, with SNR the linear
pilot SNR (about 90 pilots at 16.5 dB). The condition also drops
the rare QPSK pilot that noise alone pushed into the next quadrant, which
raises the pilot SNR by about 0.25 dB at 8 dB Es/N0 and by less than 0.02 dB
from 11 dB up. In the other formats the pilot sits at least three grid units
from an axis, where this does not happen. The terms of a block with
``frm_pevm_valid`` low are not specified.

Alignment monitor
^^^^^^^^^^^^^^^^^

A timing slip of one symbol moves every pilot to lane 1 or to lane 31 of its
sub-block. The monitor computes raw quadrants at three offsets ``o`` of -1, 0
and +1 lanes from each pilot position. Offset -1 of sub-block 0 is lane P-1
of the previous block on the input. For every pilot ``k`` from 1 to 255 of a
superframe, a match is counted when ``a_k`` at offset ``o`` equals
``a_(k-1)`` at the same offset, for X and Y separately. This comparison does
not depend on the absolute quadrant. The three totals ``C(-1)``, ``C(0)`` and
``C(+1)`` range from 0 to 510 per superframe.

The totals are evaluated on the aligned block with index ``BLOCKS_PER_SF`` - 1
when every block of that superframe from index 0 on carried ``TAG_ALIGNED``.
The evaluation is skipped when that block is in search mode or when
``frm_locked`` was low in the cycle before the result would appear.

.. list-table::
   :header-rows: 1

   * - Winner
     - Condition
     - ``frm_align_dir``
   * - +1
     - ``C(+1) > C(0)``, ``C(+1) >= C(-1)`` and ``C(+1) >= 256``
     - 1
   * - -1
     - ``C(-1) > C(0)``, ``C(-1) > C(+1)`` and ``C(-1) >= 256``
     - 0

When a neighbour wins, ``frm_align_step`` pulses. Direction 1 means the
pilots arrive one symbol late, so the integer delay must be reduced by two
samples. Direction 0 means they arrive one symbol early and the delay must
grow by two samples. ``frm_align_dir`` holds its value until the next step.

Ports
-----

The slip count is ``W_SLIP`` = clog2(2 SB + 1) bits wide, which is 2, 3 and 4
bits at P = 32, 64 and 128.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``cpr_x``, ``cpr_y``
     - in
     - ``W_SYM_BUS``
     - Carrier-recovered symbols
   * - ``cpr_tag``
     - in
     - ``W_TAG``
     - Block tag
   * - ``seq_frm_search``
     - in
     - 1
     - Search mode for the block on the input
   * - ``reg_frm_loss_n``
     - in
     - 4
     - Missed sync words before loss of frame
   * - ``frm_x``, ``frm_y``, ``frm_tag``
     - out
     - as input
     - Corrected symbols and their tag
   * - ``frm_found``
     - out
     - 1
     - Pulse, superframe found twice
   * - ``frm_offset``
     - out
     - ``W_LANE``
     - Lane of X sync symbol 0
   * - ``frm_sf_bidx``
     - out
     - ``W_BIDX``
     - Blocks back to the block holding X sync symbol 0
   * - ``frm_swap``
     - out
     - 1
     - X sync word found on the Y input
   * - ``frm_locked``
     - out
     - 1
     - Level, sync word confirmed in track mode
   * - ``frm_lost``
     - out
     - 1
     - Pulse, loss of frame
   * - ``frm_slip_count``
     - out
     - ``W_SLIP``
     - Quadrant corrections in the output block, X and Y together
   * - ``frm_align_step``, ``frm_align_dir``
     - out
     - 1
     - Pulse and direction of an alignment step
   * - ``frm_pilot_err``, ``frm_pilot_valid``
     - out
     - ``W_PERR``, 1
     - Pilot bit errors of the output block
   * - ``frm_pevm_corr_x``, ``frm_pevm_corr_y``
     - out
     - ``W_PEVM_CORR`` = 14
     - Pilot correlation of one block
   * - ``frm_pevm_pow_x``, ``frm_pevm_pow_y``
     - out
     - ``W_PEVM_POW`` = 22
     - Pilot power of one block
   * - ``frm_pevm_valid``
     - out
     - 1
     - The pilot terms belong to an aligned block

Timing
------

Let ``t`` be the cycle in which a block is on ``cpr_x``/``cpr_y``. The block
leaves on ``frm_x``/``frm_y`` in cycle ``t + 5``, together with its
``frm_slip_count``, ``frm_pilot_err`` and ``frm_pilot_valid``. Results of the
sync correlator for the words ending in that block (``frm_found``, the sync
check and therefore ``frm_locked`` and ``frm_lost``) appear in cycle
``t + 5``. The alignment step for a superframe appears in cycle ``t + 5`` of
its last block. The pilot terms of the block appear on ``frm_pevm_*`` in
cycle ``t + 8``, the cycle in which the carrier recovery unit drives the EVM
sums of the same block.
The latency includes one block of look-ahead, because the last sub-block of a
block needs the first pilot of the next block for its vote.

Reset
-----

``rst_n`` clears the search record, ``frm_locked``, the miss count, the
correction states, the monitor totals, the correlator symbol history (all
sign bits 0), the tag pipeline and every status output, ``frm_pevm_valid``
included. The symbol pipeline
is not reset, so ``frm_x`` and ``frm_y`` carry unknown values until the first
block after reset reaches them, and their tag is zero until then.
