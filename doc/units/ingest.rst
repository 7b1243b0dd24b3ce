Ingest
======

The ingest unit (``msl_ingest``) takes the four 8-bit ADC lanes and delivers
one complex sample stream per polarization. Each lane is first delayed by its
own programmable skew through a four-tap Farrow filter. The DC estimate of the
lane is then subtracted, and a Gram-Schmidt stage per polarization removes the
correlation between I and Q and equalizes their power. Every step works on all
S samples of a block in the same cycle, and nothing stalls.

In this section, block t is the block that is on the ADC ports in cycle t, and
sample n of block t (n = 0 to S-1, lane 0 the earliest) has the sequence index
m = tS + n. All right shifts of signed values are arithmetic, so ``>>``
truncates toward minus infinity.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 14 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``adc_xi``, ``adc_xq``, ``adc_yi``, ``adc_yq``
     - in
     - 8S each
     - ADC codes, signed, sample k at bits [8k+7:8k]
   * - ``adc_valid``
     - in
     - 1
     - Block valid. Low means loss of signal.
   * - ``reg_stg_cfg``
     - in
     - 744
     - Staging settings. Only the ingest fields are used.
   * - ``seq_ing_apply``
     - in
     - 1
     - Copies the ingest fields of ``reg_stg_cfg`` into the active settings
   * - ``ing_x``, ``ing_y``
     - out
     - 20S each
     - Complex samples, lane k real part (I) at [20k+9:20k] and imaginary
       part (Q) at [20k+19:20k+10]
   * - ``ing_valid``
     - out
     - 1
     - Copy of ``adc_valid`` of the block
   * - ``ing_sat``
     - out
     - 4
     - Per-lane saturation flags of the block (bit 0 XI, 1 XQ, 2 YI, 3 YQ)

The lanes are numbered 0 (XI), 1 (XQ), 2 (YI) and 3 (YQ) throughout. A block
leaves on ``ing_x``, ``ing_y``, ``ing_valid`` and ``ing_sat`` exactly
L_ING = 11 cycles after it was on the ADC ports.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Use
   * - ``CFG_ING_SKEW``, lane l
     - 10 at 55 + 10l
     - Skew of lane l. Bits [9:6] are the integer part I (0 to 15
       samples) and bits [5:0] the fraction f in units of 1/64 sample.
   * - ``CFG_ING_DC_SHIFT``
     - 4 at 6
     - Leak shift k of the DC estimators
   * - ``CFG_ING_GS_SHIFT``
     - 4 at 10
     - Step shift s of the Gram-Schmidt estimators

The unit keeps an active copy of these fields. The copy is loaded from
``reg_stg_cfg`` at the clock edge that ends a cycle with ``seq_ing_apply``
high, and block t uses the copy loaded by the last apply in a cycle not
later than t. So the block on the ADC ports in the apply cycle is the first
block that uses the new values, in every step below, including the samples of
earlier blocks that its skew filter reaches back to. The active copy resets
to the reset values of the register specification (skew 0, DC shift 8 and
GS shift 8).

Input and saturation
--------------------

The input code a(m) of lane l is the ADC code when ``adc_valid`` is high in
cycle t, and 0 when it is low. A block with ``adc_valid`` low is called lost.
The saturation flag of lane l for block t is 1 when the block is not lost and
at least one of its S codes on that lane is -128 or +127. The flags leave on
``ing_sat`` with the block, and ``ing_valid`` is ``adc_valid`` of the block.

Skew filter
-----------

Each lane is delayed by its integer part I plus a fixed one sample, and then
by the fraction f through a piecewise-parabolic Farrow filter (alpha = 1/2).
The weights are computed from f whenever the active copy changes.

.. code-block:: text

   W0 = f * (f - 64)
   W1 = 8192 - f * (f + 64)
   W2 = f * (192 - f)
   y(m) = W0 * (a(m - I) + a(m - I - 3)) + W1 * a(m - I - 1) + W2 * a(m - I - 2)

The weights have 13 fraction bits (W1 = 8192 is unity). They sum to 8192, so
y(m) is the code at position m - 1 - I - f/64 in units of 2^-13 ADC LSB, and a
skew of 0 gives y(m) = 8192 a(m - 1). Because the fixed sample is the same on
every lane, only the differences between the skew settings matter. The filter
reaches at most 18 samples back into the previous block. Codes before the
first block after reset are 0.

DC removal
----------

Each lane has its own leaky DC estimator, a 26-bit signed accumulator ``acc``
that holds the mean code in units of 2^-16 ADC LSB. It is updated once per
block from the block sum of the input codes.

.. code-block:: text

   sum = a(tS) + a(tS + 1) + ... + a(tS + S - 1)
   x   = sum * 2^(16 - log2(S))
   acc = acc + (x >> k) - (acc >> k)

Here k is the DC shift active for block t. The update is skipped when block t
is lost or its saturation flag on that lane is set. With k = 0 the accumulator
holds the mean of the last block. The value is bounded by 2^23 + 2^k in
magnitude, so it never wraps.

The value subtracted from every sample of block t is ``dcq = acc >> 3``, taken
from the accumulator as it stands after the update of block t - 3. The
accumulator resets to 0.

.. code-block:: text

   d(m) = y(m) - dcq
   v(m) = sat10((d(m) + 2^11) >> 12)

The result v is in units of 1/2 ADC LSB, rounded half up and saturated to
[-512, 511]. A full-scale ADC code of +-128 therefore becomes +-256, which
leaves 6 dB of headroom for the skew filter overshoot, the DC offset and the
Gram-Schmidt gain.

Gram-Schmidt orthogonalization
------------------------------

Each polarization has a correlation coefficient c (16-bit signed, 14 fraction
bits, reset 0) and a Q gain g (16-bit unsigned, 14 fraction bits, reset 16384,
which is 1.0). With i = v of the I lane and q = v of the Q lane of the same
sample:

.. code-block:: text

   qo = sat11((q * 2^14 - c * i + 2^13) >> 14)
   qg = sat10((g * qo + 2^13) >> 14)

The polarization output is i as the real part and qg as the imaginary part.
Note that qo rounds the difference q - c i half up as a whole, and that qo is
saturated to [-1024, 1023] before the gain is applied.

Both coefficients are estimated from the first 32 samples of each block
(n = 0 to 31), with s the GS shift active for block t.

.. code-block:: text

   rc = sum over n of i(n) * qo(n)
   rg = sum over n of (i(n) * i(n) - qg(n) * qg(n))
   c  = sat16(c + ((rc + 2^(s + 7)) >> (s + 8)))
   g  = satu16(g + ((rg + 2^(s + 7)) >> (s + 8)))

``sat16`` limits to [-32768, 32767] and ``satu16`` to [0, 65535]. The update
of both coefficients is skipped when block t is lost or either lane of the
polarization has its saturation flag set for block t. Block t is multiplied
by the c that stands after the update of block t - 9, and by the g that stands
after the update of block t - 10. The sums are exact (rc fits in 27 bits and
rg in 25 bits).

The step taken per block is the sum over 32 samples divided by 2^(s + 8) and
rounded half up, so the adaptation rate scales with the signal power. A
truncated step would bias both loops by half an LSB per block. They would
then settle with an I-Q correlation near 0.2 and a Q gain near 0.87, an
image about 18 dB below the signal that the equalizer cannot remove.

The g loop sees its own update ten blocks later and the c loop nine. Near
the target the loop gain per block is about P_q / 2^(s + 16) for g and
P_i / 2^(s + 17) for c, where P_i and P_q are the mean squares of i and qg
over the estimation samples. A loop that waits ten blocks is unstable above
a gain of 0.165, and one that waits nine above 0.185. A full-scale square
wave (P = 65,536) therefore needs s of 3 or more, and at the loading of the
large-build testbench (P_q about 10,600) the g loop is at that edge at s = 0
and rings. Keep s at 3 or more. The estimators adapt from the release of
reset, before any apply, so s resets to 8. There the g loop has a time
constant of about 1,600 blocks at that loading, and a gain error of 20% falls
below 2% in about 6,000 blocks.

Reset and loss of signal
------------------------

The reset state holds the reset active settings, zero DC accumulators, c = 0,
g = 16384, ``ing_valid`` low and ``ing_sat`` zero. The skew filter history
resets to zero codes. During the first L_ING cycles after reset the sample
outputs carry no block and their value is undefined. A lost block enters the
pipeline as zero codes, freezes every estimator, and leaves with ``ing_valid``
low. Its output samples are still computed, so they show minus the DC
estimate plus whatever the skew filter reaches from the neighbouring blocks.

Implementation notes
--------------------

The estimator recursions each close with one adder in a one-cycle loop. The
DC update adds the three terms through a carry-save stage, and the
Gram-Schmidt updates add a registered step that is computed in the cycle
before. The block sums are pipelined adder trees with two adder levels per
stage. Every broadcast from an estimator to the sample lanes (``dcq``, c and
g) leaves a register of its own.
