Soft demapper
=============

The demapper (``msl_demap``) turns every symbol of a block into 4-bit max-log
LLRs and sends the block to the FEC as one AXI4-Stream beat. It searches the
whole constellation of the active format, and the bit label of every point
comes from a table that software writes, so any labelling can be used.

Settings
--------

The demapper keeps its own active copy of three fields of ``reg_stg_cfg`` and
loads it when the block on ``frm_x``/``frm_y`` carries ``TAG_COMMIT``. That
block and every later one use the new values. Each pipeline stage takes the
new values when the commit block reaches it, so blocks still in the pipeline
finish with the old ones. The active copy resets to zero, which is the reset
value of the staging set.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits of ``reg_stg_cfg``
     - Meaning
   * - Format
     - ``[CFG_FMT_LSB +: 2]``
     - ``FMT_QPSK``, ``FMT_QAM16``, ``FMT_QAM32``, ``FMT_QAM64``
   * - Scale of format ``f``
     - ``[CFG_DMP_SCALE_LSB + 6f +: 6]``
     - Unsigned LLR scale, one per format
   * - Labels
     - ``[CFG_DMP_LABEL_LSB +: 616]``
     - Bit label of every point of every format

Within the label field, the label of point ``n`` of a format with ``b`` bits
per symbol is ``[LBL_<fmt>_OFS + b*n +: b]``. Label bit ``i`` is the bit whose
LLR goes into slot ``i`` of the symbol.

.. list-table::
   :header-rows: 1

   * - Format
     - Points
     - Bits ``b``
     - Offset
     - Grid unit ``G``
   * - QPSK
     - 4
     - 2
     - ``LBL_QPSK_OFS`` = 0
     - 128
   * - 16QAM
     - 16
     - 4
     - ``LBL_QAM16_OFS`` = 8
     - 64
   * - 32QAM
     - 32
     - 5
     - ``LBL_QAM32_OFS`` = 72
     - 48
   * - 64QAM
     - 64
     - 6
     - ``LBL_QAM64_OFS`` = 232
     - 40

A format that the build does not support (64QAM in the small build) has no
points, so every LLR of such a block is 0.

Point order
-----------

A point has odd grid coordinates ``(u, v)`` and sits at ``G*(u + jv)`` symbol
LSBs. Points are numbered row by row, starting with the row of the most
negative ``v``, and from the most negative ``u`` to the most positive inside a
row. For the square formats with ``m`` points per row (2, 4 or 8), point ``n``
has ``u = 2*(n mod m) - (m-1)`` and ``v = 2*floor(n/m) - (m-1)``. 32QAM uses
the same scan over the 6 by 6 grid and skips the four corners with
``|u| = |v| = 5``.

.. list-table::
   :header-rows: 1

   * - 32QAM row ``v``
     - ``u`` values
     - Points ``n``
   * - -5
     - -3, -1, 1, 3
     - 0 to 3
   * - -3
     - -5 to 5
     - 4 to 9
   * - -1
     - -5 to 5
     - 10 to 15
   * - 1
     - -5 to 5
     - 16 to 21
   * - 3
     - -5 to 5
     - 22 to 27
   * - 5
     - -3, -1, 1, 3
     - 28 to 31

For QPSK this gives point 0 at (-1,-1), point 1 at (+1,-1), point 2 at (-1,+1)
and point 3 at (+1,+1).

LLR calculation
---------------

For a received symbol ``y = yI + j*yQ`` (10-bit components) the metric of
point ``n`` is

.. code-block:: none

   D(n) = G*(u*u + v*v) - 2*u*yI - 2*v*yQ

which is ``(|y - s|^2 - |y|^2) / G`` for the point ``s``. ``D`` is exact in
16-bit two's complement, so no rounding or saturation takes place up to this
point. For every label bit ``i`` below ``b``, two minima are taken over the
points of the active format:

.. code-block:: none

   D1(i) = min of D(n) over the points whose label bit i is 1
   D0(i) = min of D(n) over the points whose label bit i is 0
   delta(i) = D1(i) - D0(i)

A set with no points has the minimum 32767. The 17-bit difference is scaled
by the format's own scale ``K``, rounded half up and saturated:

.. code-block:: none

   llr(i) = min(7, max(-7, floor((delta(i)*K + 512) / 1024)))

A positive LLR favours bit value 0. The value -8 is never produced. Slots
from ``b`` up to ``LLR_SLOTS - 1`` hold 0. Because ``delta`` is
``(|y - s1|^2 - |y - s0|^2) / G``, the LLR equals the natural log-likelihood
ratio when ``K = 1024 * G / N0``, with ``N0`` the noise power per complex
symbol in squared symbol LSBs.

AXI4-Stream output
------------------

Each block becomes one beat. The beat is valid when ``seq_llr_en`` was high
and the tag carried ``TAG_VALID`` and ``TAG_ALIGNED`` in the cycle the block
was on the input. A block from before the alignment step can still be in
flight when the sequencer locks, and it never becomes a beat.
Symbols are interleaved in slot order ``m = 2l + p`` for lane ``l`` and
polarization ``p`` (0 for X, 1 for Y), which is the payload order of the
frame.

.. list-table::
   :header-rows: 1

   * - Signal
     - Bits
     - Content
   * - ``m_axis_tdata``
     - ``[(m*LLR_SLOTS + i)*4 +: 4]``
     - LLR of label bit ``i`` of symbol slot ``m``, two's complement
   * - ``m_axis_tuser``
     - ``[m]``, ``m`` = 0 to 2P-1
     - 1 when symbol slot ``m`` is payload
   * -
     - ``[2P+1:2P]`` (``TUSER_FMT_LSB`` = 2P)
     - Active format of the block
   * -
     - ``[2P+9:2P+2]`` (``TUSER_BIDX_LSB`` = 2P+2)
     - Tag block index
   * -
     - ``[2P+10]`` (``TUSER_SFS``)
     - ``TAG_SFS`` of the block
   * -
     - ``[2P+11]`` (``TUSER_GAP``)
     - One or more blocks were dropped before this beat
   * - ``m_axis_tlast``
     - 1
     - Tag block index is ``BLOCKS_PER_SF`` - 1

A symbol is payload when its block carries ``TAG_ALIGNED``, its lane ``l``
is not a pilot lane (``l mod 32`` is not 0) and its position
``TAG_BIDX * P + l`` in the superframe is 64 or more. LLRs are computed for
every symbol, including pilots and sync symbols, and the mask tells them
apart.

The output carries one block per cycle with no spare beat, so the sink must
hold ``m_axis_tready`` high while LLRs are enabled. When it does, a block on
the input in cycle ``t`` is on the output in cycle ``t + 10`` (``L_DMP``).

Backpressure
^^^^^^^^^^^^

A beat that meets ``m_axis_tready`` low is held unchanged, as AXI4-Stream
requires, until the sink accepts it. In every cycle that ends with the beat
still held, a valid block arriving at the output stage is dropped. Each drop
asserts ``dmp_drop`` for one cycle in the following cycle and sets a pending
gap. The next valid block that reaches the output is delivered with
``TUSER_GAP`` set, and the pending gap is then cleared. Invalid blocks are
neither delivered nor counted as drops. A block arriving in the cycle its
predecessor is accepted is loaded at once, so every beat that is not held
keeps the latency of 10 cycles. The held beat itself leaves later, and its
TLAST and block index are unchanged.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``frm_x``, ``frm_y``
     - in
     - ``W_SYM_BUS``
     - Corrected symbols
   * - ``frm_tag``
     - in
     - ``W_TAG``
     - Block tag
   * - ``reg_stg_cfg``
     - in
     - ``W_CFG``
     - Staging settings
   * - ``seq_llr_en``
     - in
     - 1
     - LLR output enable for the block on the input
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Handshake
   * - ``m_axis_tdata``
     - out
     - ``W_TDATA``
     - LLRs
   * - ``m_axis_tuser``
     - out
     - ``W_TUSER``
     - Payload mask, format, block index, superframe start, gap
   * - ``m_axis_tlast``
     - out
     - 1
     - Last block of a superframe
   * - ``dmp_drop``
     - out
     - 1
     - Pulse per dropped block

Reset
-----

``rst_n`` clears the active settings, the pipeline valid flags, the pending
gap and every output, so ``m_axis_tvalid`` and ``dmp_drop`` are low from the
first cycle of reset. The symbol and metric registers of the pipeline are not
reset. A beat is
only presented after a valid block has passed the whole pipeline, which takes
10 cycles after the first enabled block.
