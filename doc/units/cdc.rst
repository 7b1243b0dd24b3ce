Chromatic dispersion compensation
=================================

The ``msl_cdc`` unit removes chromatic dispersion from both polarizations by
overlap-save filtering in the frequency domain. Every cycle it takes one block
of S complex samples per polarization from the timing unit. It joins the block
to the previous one, transforms the N = 2S samples with an N-point FFT,
multiplies every bin by a coefficient of the active bank, transforms back with
an N-point IFFT and keeps the last S samples. A Godard timing error detector
works on the compensated spectrum of both polarizations and feeds the timing
loop.

The transforms are fully parallel and pipelined, so a new pair of transforms
starts every cycle for each polarization and nothing stalls. Both polarizations
share one coefficient bank. Two banks are held in flops, and the select switches
between two blocks, so every block is filtered by exactly one bank.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large (P = 128)
     - Small (P = 64)
     - Reduced (P = 32)
   * - Samples per block S
     - 256
     - 128
     - 64
   * - Transform size N
     - 512
     - 256
     - 128
   * - Stages L = log2(N)
     - 9
     - 8
     - 7
   * - Detector half-width B (bins)
     - 24
     - 18
     - 15
   * - Detector adder levels D
     - 7
     - 7
     - 6
   * - Latency L_CDC (cycles)
     - 59
     - 53
     - 47
   * - Detector latency L_TED (cycles)
     - 41
     - 38
     - 34
   * - Bank select lag L_BANK (cycles)
     - 28
     - 25
     - 22

The bin spacing is the sample rate divided by N, which is 240 MHz in every
build.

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
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``tim_x``, ``tim_y``
     - in
     - W_SMP_BUS
     - Input block, S complex samples of W_SMP = 10 bits
   * - ``tim_tag``
     - in
     - W_TAG
     - Block tag of the input block
   * - ``reg_stg_cfg``
     - in
     - W_CFG
     - Staging settings, the unit reads bit CFG_CD_BANK_LSB
   * - ``reg_cd_wr_en``
     - in
     - 1
     - Coefficient write strobe
   * - ``reg_cd_wr_bank``
     - in
     - 1
     - Bank written
   * - ``reg_cd_wr_addr``
     - in
     - LOG2_NFFT
     - Bin written
   * - ``reg_cd_wr_data``
     - in
     - 2 x W_COEF
     - Coefficient, imaginary part in [31:16], real part in [15:0]
   * - ``cdc_x``, ``cdc_y``
     - out
     - W_SMP_BUS
     - Compensated block, S complex samples of 10 bits
   * - ``cdc_tag``
     - out
     - W_TAG
     - Tag of the output block, unchanged from the input
   * - ``cdc_ted``
     - out
     - W_TED
     - Timing error of one block, signed 24 bits
   * - ``cdc_ted_valid``
     - out
     - 1
     - ``cdc_ted`` belongs to a block whose tag had TAG_VALID set
   * - ``cdc_bank_active``
     - out
     - 1
     - Bank used at the coefficient multiplier in this cycle

Every output comes from a flop. Sample buses use the common packing, with the
real part of lane k at bits [(2k)W +: W] and the imaginary part at
[(2k+1)W +: W].

Arithmetic conventions
----------------------

Every value is a signed two's complement integer. Products and sums are exact
unless a rounding or saturation is named. Two operations are used throughout:

* ``rnd(v, k)`` is ``floor((v + 2^(k-1)) / 2^k)``, which is rounding half up
  (toward plus infinity on a tie). In hardware it is an add of 2^(k-1)
  followed by an arithmetic right shift by k.
* ``sat(v, w)`` clamps v to the range of a w-bit signed word,
  [-2^(w-1), 2^(w-1) - 1].

A complex value is handled as two components. Where a formula is written for
the real part (subscript r), the imaginary part (subscript i) follows the same
rule unless it is written out.

Overlap-save input
------------------

Let ``cur`` be the block on the input in cycle t and ``prev`` the block on the
input in cycle t - 1. The transform input for the block of cycle t is

.. code-block:: text

   x[n]     = prev[n]      n = 0 .. S-1
   x[S + n] = cur[n]       n = 0 .. S-1

for each polarization separately. A block whose tag does not have TAG_VALID
set enters as zeros, both as ``cur`` and later as ``prev``. The sample history
is not reset, but after reset and after every gap in the stream the first valid
block has a known history, so the output of the unit never depends on samples
that no unit specifies.

Forward FFT
-----------

The forward transform is the FFT core described below, applied to
``v0[m] = 32 x[rev(m)]``, where ``rev(m)`` reverses the L bits of m. The factor
32 (a left shift by 5) gives every sample five fractional bits, so the input
word of the core is 16 bits and never exceeds 16,384 in magnitude per
component. The core output is in natural order, and ``X[k]`` for bin k lies at
frequency k/N of the sample rate (bins k >= N/2 are negative frequencies).

FFT core
~~~~~~~~

The core is an iterative radix-2 decimation-in-time FFT with L stages. Its
words are 16-bit complex values. Stage s (s = 0 .. L-1) maps the array
``v_s`` to ``v_(s+1)``. With half-span h = 2^s, every pair of indices

.. code-block:: text

   i  = g * 2h + j        g = 0 .. N/(2h) - 1,  j = 0 .. h-1
   i2 = i + h

forms one butterfly with inputs ``a = v_s[i]``, ``b = v_s[i2]`` and twiddle
``w = T[j * 2^(L-1-s)]`` from the table below. With the stage shift ``sh``
(0 or 1, set by the scaling schedule), the butterfly computes

.. code-block:: text

   p_r = b_r * w_r - b_i * w_i
   p_i = b_r * w_i + b_i * w_r
   v_(s+1)[i]_r  = sat(rnd(a_r * 2^14 + p_r, 14 + sh), 16)
   v_(s+1)[i2]_r = sat(rnd(a_r * 2^14 - p_r, 14 + sh), 16)

and the same for the imaginary parts with ``a_i`` and ``p_i``. The products and
sums fit in 32 bits. The result is ``v_L`` in natural order.

Each product is formed as two 16x8 halves, one for the signed high byte of the
twiddle and one for its unsigned low byte. Both halves are registered in the
first butterfly cycle and added, with the high half weighted by 2^8, in the
second. A whole 16x16 constant product did not meet 480 MHz at the slow corner.
The split changes no result and no latency.

Twiddle table
~~~~~~~~~~~~~

``T[t]`` for t = 0 .. N/2 - 1 holds exp(-j 2 pi t / N) in signed 16-bit words
with 14 fractional bits:

.. code-block:: text

   T[t]_r = floor( cos(2 pi t / N) * 16384 + 0.5)
   T[t]_i = floor(-sin(2 pi t / N) * 16384 + 0.5)

No entry of the 512-point table lies within 4.7e-4 of a rounding tie, so double
precision ``cos`` and ``sin`` give the exact table. The tables of the smaller
builds are the 512-point table taken at every 512/N-th entry. The table is held
in ``rtl/cdc/msl_fft_twiddle.vh`` and generated by
``rtl/cdc/gen_twiddle.py``.

Scaling schedule
~~~~~~~~~~~~~~~~

In the forward FFT every stage has sh = 1, so the result is
``X = DFT(32 x) / N``. Each stage at most keeps the largest magnitude of its
inputs (plus the rounding and a twiddle gain of at most 1.00005). The input
magnitude is at most 16,384 times the square root of 2, which is 23,170, so the
forward FFT never saturates, even at full-scale input (a constant of -512 in
both components, for example, gives X[0] = -16,384 - 16,384j).

In the inverse FFT every stage has sh = 0. The inverse transform keeps the five
fractional bits of the input scaling, and its words hold values up to 1,023
samples before they saturate, which is twice the input full scale. The inverse
transform can only saturate when the filter gain exceeds 1 or when the
circular convolution of the block has peaks above twice full scale. Its
stages round only the products with twiddles other than 1 and -j, so the
rounding adds no bias that the unscaled stages would accumulate.

Coefficient multiply
--------------------

Coefficients are signed 16-bit words with 14 fractional bits (1.0 is 16,384),
real and imaginary part, for bin k in natural order. The compensated bin is

.. code-block:: text

   q_r = X[k]_r * H[k]_r - X[k]_i * H[k]_i
   q_i = X[k]_r * H[k]_i + X[k]_i * H[k]_r
   Y[k]_r = sat(rnd(q_r, 14), 16)
   Y[k]_i = sat(rnd(q_i, 14), 16)

where ``H`` is the bank selected for the block (see below). ``q`` needs 33 bits
before the rounding.

Inverse FFT and output
----------------------

The inverse transform is the same FFT core applied to the swapped spectrum.
With ``swap(z) = Im(z) + j Re(z)``, which exchanges the two components without
any arithmetic,

.. code-block:: text

   u[m] = swap(Y[rev(m)])        core input, m = 0 .. N-1
   y    = swap(core output)      inverse FFT schedule (sh = 0 in every stage)

This equals the unnormalized inverse DFT, so ``y`` is the circular convolution
of x with the impulse response of H at 32 times sample scale. Output lane n of
the block is

.. code-block:: text

   out[n]_r = sat(rnd(y[S + n]_r, 5), 10)      n = 0 .. S-1

and the same for the imaginary part. Outputs ``y[0 .. S-1]`` are dropped. The
filter is a linear convolution over the kept samples when its impulse response
is confined to taps 0 to S.

Godard timing error detector
----------------------------

The detector pairs bins one symbol rate apart, which is N/2 bins at two samples
per symbol. It sums over the roll-off bins around plus and minus half the
symbol rate, widened on each side by the bins a 2.5 GHz carrier offset moves
the spectrum. The half-width is

.. code-block:: text

   B = ceil(P / 10) + 11

where P/10 is the roll-off half-width in bins at roll-off 0.1, and 11 bins
cover 2.5 GHz at 240 MHz per bin. With ``Yx`` and ``Yy`` the compensated spectra
of the two polarizations,

.. code-block:: text

   c = 3N/4 + m,   d = N/4 + m,   m = -B .. B
   e(pol, m) = Y[c]_i * Y[d]_r - Y[c]_r * Y[d]_i      (= Im{Y[c] conj(Y[d])})
   E = sum over pol in {x, y} and m of e(pol, m)
   cdc_ted = sat(rnd(E, 10), 24)

Each term is exact in 33 bits and E is exact in 40 bits, so the order of the
sum does not matter. A signal that arrives late by tau samples relative to the
grid on which its symbol centres fall on even output lanes gives a positive
mean error proportional to sin(pi tau). The timing loop must therefore reduce
its delay when ``cdc_ted`` is positive. The gain scales with the signal power
in the roll-off bins.

The bins c and d of both polarizations are selected by wiring in ``msl_cdc``,
and the detector (``msl_cdc_ted``) receives only these 4(2B + 1) bins. That is
196 bins in the large build and 148 in the small build.

The error of the block that entered in cycle t is on ``cdc_ted`` in cycle
t + L_TED, and ``cdc_ted_valid`` is the TAG_VALID bit of that block's tag. When
``cdc_ted_valid`` is low, ``cdc_ted`` still carries the error of that block.

Coefficient banks
-----------------

Bank 0 and bank 1 each hold N coefficients. A write with ``reg_cd_wr_en`` high
in cycle w stores ``reg_cd_wr_data`` at bin ``reg_cd_wr_addr`` of bank
``reg_cd_wr_bank``. The write is registered once before it reaches the bank, so
the new value is in the bank from cycle w + 2 on.

The block of cycle t reads its coefficients from the bank in cycle t + 3L, so it
uses every write made in cycle t + 3L - 2 or earlier. Software writes only the
inactive bank and the register file refuses other bank writes, but the timing
above holds for any write.

Bank select
-----------

The select of the block of cycle t is

.. code-block:: text

   sel(t) = reg_stg_cfg[CFG_CD_BANK_LSB]   if tim_tag[TAG_PRE] is set in cycle t
   sel(t) = sel(t - 1)                      otherwise

TAG_PRE is used alone, without TAG_VALID. The block that carries TAG_PRE is the
first one filtered by the new bank. Its history half (the block before it) is
filtered by the new bank as well, which is what makes the swap hitless: every
output block comes from one bank.

``cdc_bank_active`` in cycle c equals sel(c - L_BANK), the select of the block
at the coefficient multiplier in that cycle. Once it equals the staged select,
no block in the pipeline uses the other bank, so the other bank can be written
again.

Latency and tags
----------------

The block on the input in cycle t leaves on ``cdc_x`` and ``cdc_y`` in cycle
t + L_CDC, with L_CDC = 6L + 5. The pipeline is one input register, 3L cycles
of forward FFT (three per stage), three cycles of coefficient multiply, 3L
cycles of inverse FFT and one output register. ``cdc_tag`` in cycle t + L_CDC
is ``tim_tag`` of cycle t, unchanged. The detector latency is L_TED = 3L + 7 + D
with D = ceil(log2(4B + 2)) adder levels, and L_BANK = 3L + 1.

Reset
-----

While ``rst_n`` is low the unit resets its control state:

.. list-table::
   :header-rows: 1

   * - State
     - Reset value
   * - Bank select sel
     - 0
   * - Every coefficient of both banks
     - 1.0 (real 16,384, imaginary 0)
   * - Registered coefficient write
     - none pending
   * - Tag pipeline, ``cdc_tag``
     - 0
   * - ``cdc_ted_valid``
     - 0
   * - ``cdc_bank_active``
     - 0

After reset both banks are the identity filter, so the unit passes each block
through with only the rounding of the transforms. The sample pipeline is not
reset. ``cdc_x``, ``cdc_y`` and ``cdc_ted`` are unspecified for the first
L_CDC cycles (L_TED for ``cdc_ted``) after ``rst_n`` rises, and ``cdc_tag`` and
``cdc_ted_valid`` are zero there. From then on every output follows the rules
above. The tags are zero while ``rst_n`` is low, so the first block after
reset has a zero history. A coefficient write in a cycle with ``rst_n`` low is
lost.

Computing a bank
----------------

A bank holds dispersion compensation only. Matched filtering is left to the
equalizer. With the normalized frequency of bin k

.. code-block:: text

   nu(k) = k / N          k < N/2
   nu(k) = k / N - 1      k >= N/2

a fiber with accumulated dispersion D L (s/m) at wavelength lambda multiplies
the signal spectrum by exp(-j theta nu^2), with

.. code-block:: text

   theta = pi * lambda^2 * D * L * fs^2 / c

and fs the sample rate (122.88 GS/s large, 61.44 GS/s small). The bank that
compensates it, delayed by d samples, is

.. code-block:: text

   H[k] = exp(+j theta nu(k)^2 - j 2 pi nu(k) d)     |nu(k) fs| <= f_pass
   H[k] = 0                                          otherwise
   f_pass = 1.1 * Rs / 2 + 2.5 GHz

stored as ``floor(16384 Re(H) + 0.5)`` and ``floor(16384 Im(H) + 0.5)``. The
passband is flat to the signal edge (roll-off 0.1) plus 2.5 GHz for the
carrier offset. The usual bulk delay is d = S/2, which centres the impulse
response in the S + 1 taps that overlap-save keeps free of wrap-around. The
dispersion that fits within that span is limited by the impulse response
length, about ``|theta| / pi`` samples.

Group delay across a bank change
--------------------------------

The group delay of the bank above at normalized frequency nu is
``d - theta nu / pi`` samples. A signal with carrier offset f0 sits at
nu0 = f0 / fs, so its delay through the filter depends on theta unless you
correct it. When you replace a bank (theta, d) by a bank with theta', choose
the delay of the new bank as

.. code-block:: text

   d' = d + (theta' - theta) * nu0 / pi

with f0 the carrier offset measured by the frequency unit. The total group
delay at f0 is then unchanged and the timing loop sees no step. The value d' is
usually not an integer, and the linear phase must use nu(k) as defined above
(not k/N), to avoid a phase step at bin N/2.

A move of dispersion larger than one bank change allows is made in steps, as
the interface specification describes (section "Settings and commit"). Each
step is a bank change of its own, so compute its d' from the bank it
replaces and from the offset measured before you write it.

Verification
------------

Three testbenches cover the unit. Each runs in the large, small and reduced
builds where ``dv/tests.list`` names it.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Checks
   * - ``dv/units/fft``
     - Forward and inverse cores on impulses, full-scale tones, constants,
       alternating and random full-scale samples, Gaussian samples and
       saturating spectra. Every result is compared bit for bit with the
       reference model, and a NumPy post-check compares it with
       ``numpy.fft``.
   * - ``dv/units/cdc``
     - The whole unit against the reference model every cycle: identity
       traffic after reset, bank loads under traffic, swaps during full-scale
       bursts, random swaps and writes to both banks with full-range
       coefficients, and a reset in mid-traffic with writes during and right
       after it. With both banks at reset it also checks the output against
       the delayed input without the model.
   * - ``dv/units/cdc_ted``
     - The detector S-curve on a dispersed QPSK signal from the channel
       generator, compensated by a bank, at carrier offsets of 0 and plus and
       minus 2.5 GHz.

The NumPy limits per real component are listed below, in output LSBs of the
core. The forward maximum is a worst-case bound, the other limits follow from
a rounding noise model with margin.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - Forward, largest error
     - 1.21 L
   * - Forward, rms error
     - 1.0
   * - Inverse, largest error
     - 4 sqrt(N)
   * - Inverse, rms error
     - 0.5 sqrt(N)

The S-curve test fits A sin(pi (t - t0)) to the mean detector output at
timings t of 0, 0.5, 1 and 1.5 samples. Without offset, t0 must lie within
0.1 samples of 0 with a positive slope. At both offset edges A must stay at
0.6 or more of its value without offset.
