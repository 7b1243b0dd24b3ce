Timing recovery
===============

The timing unit (``msl_timing``) delays both polarizations by one timing
phase per block. The phase comes from an NCO register that holds an integer
delay D and a fractional phase mu. A four-tap Farrow interpolator applies the
phase to every sample of the four real lanes (X real, X imaginary, Y real,
Y imaginary). The timing error from the dispersion unit closes a second-order
loop whose integral path leaves on ``tim_freq_corr`` for the sampling-clock
synthesizer and whose proportional path steps the NCO.

In this section, block t is the block that is on ``ing_x`` and ``ing_y`` in
cycle t, and sample n of block t (n = 0 to S-1) has the sequence index
m = tS + n on each real lane. Right shifts of signed values are arithmetic.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``ing_x``, ``ing_y``
     - in
     - 20S each
     - Complex input samples
   * - ``ing_valid``
     - in
     - 1
     - Not used. Block validity travels in the tag.
   * - ``reg_stg_cfg``
     - in
     - 744
     - Staging settings, fields ``CFG_TIM_KP`` and ``CFG_TIM_KI``
   * - ``seq_tim_apply``
     - in
     - 1
     - Copies the timing fields of ``reg_stg_cfg`` into the active gains
   * - ``seq_tag``
     - in
     - W_TAG
     - Block tag, registered into ``tim_tag``
   * - ``seq_tim_loop_en``
     - in
     - 1
     - Loop enable for the TED of the same cycle
   * - ``seq_delay_adj``, ``seq_delay_adj_en``
     - in
     - W_TDLY, 1
     - Signed integer delay step in samples, positive adds delay
   * - ``reg_tim_delay``, ``reg_tim_phase``, ``reg_tim_load``
     - in
     - W_TDLY, 16, 1
     - NCO load value (signed D, unsigned mu) and load strobe
   * - ``cdc_ted``, ``cdc_ted_valid``
     - in
     - 24, 1
     - Signed timing error and its strobe
   * - ``tim_x``, ``tim_y``
     - out
     - 20S each
     - Interpolated complex samples
   * - ``tim_tag``
     - out
     - W_TAG
     - ``seq_tag`` of the previous cycle
   * - ``tim_freq_corr``
     - out
     - 24
     - Signed sampling-clock frequency correction
   * - ``tim_range_err``
     - out
     - 1
     - The last NCO update went past a range limit
   * - ``tim_status``
     - out
     - 32
     - NCO state, see below

W_TDLY is log2(S) + 2 (10 bits in the large build, 9 in the small build and
8 at P = 32). A block leaves on ``tim_x`` and ``tim_y`` exactly L_TIM = 9
cycles after it was on ``ing_x`` and ``ing_y``.

NCO
---

The NCO register T is a signed number of samples with 24 fraction bits. The
integer delay is D = T >> 24 and the phase is mu = (T >> 8) mod 65536, so the
eight lowest bits of T are finer than the phase and only accumulate small
steps. The range of T is

.. code-block:: text

   TMIN = -32 * 2^24
   TMAX = (S + 32) * 2^24 - 1

so D covers 0 to S-1 for block alignment plus 32 samples of tracking on
either side. T resets to 0.

Three kinds of event change T. Each is taken from the ports in one cycle c.

.. code-block:: text

   step = (ted * 2^8 + 2^(kp-1)) >> kp   if cdc_ted_valid and seq_tim_loop_en, kp > 0
        = ted * 2^8                      if cdc_ted_valid and seq_tim_loop_en, kp = 0
        = 0                              otherwise
   adj  = seq_delay_adj                  if seq_delay_adj_en, else 0
   Tn   = reg_tim_delay * 2^24 + reg_tim_phase * 2^8   if reg_tim_load
        = T - step + adj * 2^24                        otherwise
   T    = Tn                 if TMIN <= Tn <= TMAX
        = Tn mod 2^24        otherwise

``ted``, ``seq_delay_adj`` and ``reg_tim_delay`` are two's complement. A load
in cycle c overrides the TED step and the adjustment of the same cycle.
Events of different cycles are applied in cycle order, one update per cycle.
kp is the proportional gain shift active for cycle c. The step is in units of
2^-24 sample, so kp = 8 moves the phase by one LSB of mu per unit of
``cdc_ted``. It is subtracted, so a positive ``cdc_ted`` removes delay, which
matches the dispersion unit's detector (a late signal gives a positive
error).

The events of cycle c are first used by block c + 3. Block t is therefore
interpolated with the T that results from the events of all cycles up to
t - 3.

Range error
-----------

An update whose result Tn lies outside [TMIN, TMAX] is a range error. The
NCO does not stay at the limit. It restarts with D = 0 and keeps the
fraction of Tn (``Tn mod 2^24``, taken as a non-negative number), so mu and
the eight fine bits are those of the update. A load of a delay outside the
range is a range error in the same way and leaves D = 0 with the loaded
phase. ``tim_range_err`` is high in cycle c + 4 exactly when the update for
cycle c was a range error, and low otherwise.

The sequencer treats the pulse as a loss of lock and acquires again from its
timing step. Zero is the integer delay from which a cold start aligns the
frame, so the alignment step of the relock, which adds up to S - 2 samples,
stays inside the range. An NCO left at the limit would be pushed past it
again by that step. The restart repeats or drops samples at that block
boundary, as any jump of D does. The integral path F is not changed by a
range error, because it holds the sampling-clock offset, which the relock
needs again.

Interpolator
------------

Block t uses D and the six most significant bits of its phase,
u = mu >> 10. The weights and the interpolated sample of each real lane are

.. code-block:: text

   W0 = u * (u - 64)
   W1 = 8192 - u * (u + 64)
   W2 = u * (192 - u)
   y(m)   = W0 * (x(m - D + 1) + x(m - D - 2)) + W1 * x(m - D) + W2 * x(m - D - 1)
   out(m) = sat10((y(m) + 2^12) >> 13)

The output is rounded half up and saturated to [-512, 511]. The weights are
the piecewise-parabolic Farrow filter with alpha = 1/2 and sum to 8192, so
out(m) is the input at position m - D - u/64. With u = 0 the output is exactly
x(m - D) when no saturation occurs.

Every sample of block t uses the same D and u. The interpolator reaches from
the last 33 samples of block t - 2 to the first 33 samples of block t + 1,
which is why L_TIM includes one block of look-ahead. A jump of D by a
load or an adjustment repeats or drops samples at that block boundary.

Frequency correction
--------------------

The integral path accumulates the same TED with its own gain shift ki in a
36-bit register F that has 12 fraction bits below the port LSB.

.. code-block:: text

   stepi = (ted * 2^12 + 2^(ki-1)) >> ki   if cdc_ted_valid and seq_tim_loop_en, ki > 0
         = ted * 2^12                      if cdc_ted_valid and seq_tim_loop_en, ki = 0
         = 0                               otherwise
   F     = sat36(F - stepi)
   tim_freq_corr = F >> 12

F resets to 0, is not changed by a load or an adjustment, and is held while
the loop is disabled. A TED in cycle c changes ``tim_freq_corr`` from cycle
c + 3. One LSB is 2^-34 of the nominal sample rate, and a
positive value asks for a higher sampling frequency. The range is therefore
about +-488 ppm. The loop assumes a synthesizer that applies a new value as a
frequency step after a pure delay of at most 64 cycles, with no further
filtering.

Gains and loop delay
--------------------

The gain shifts kp (``CFG_TIM_KP``, 5 bits at 14) and ki (``CFG_TIM_KI``,
5 bits at 19) are loaded from ``reg_stg_cfg`` at the edge that ends a cycle
with ``seq_tim_apply`` high. A TED in that cycle already uses the new gains.
They reset to kp = 2 and ki = 0, the reset values of ``CFG_TIM``.

A block on the timing input in cycle t leaves the unit at t + L_TIM. The
dispersion unit returns its TED L_TED cycles after the block reaches its
input, as the dispersion compensation specification states, and the first
block to use that TED enters the timing unit three cycles later. The
proportional loop delay is therefore L_TIM + L_TED + 3 cycles, and the
integral path adds the synthesizer delay to it. The proportional gain per
block (the TED gain times 2^-kp) must stay well below the inverse of that
delay, and the integral gain must be much smaller again.

Choosing the gains
------------------

On the acceptance channel the detector of the dispersion unit peaks at
about 390 for a timing error of half a sample, so its slope near lock is
about 1,200 per sample. The proportional path can therefore move the NCO by
at most 390 x 2^-(16+kp) sample per cycle. A sampling-clock offset moves the
signal by S times that offset per cycle until the integral path has taken it
up. Where the proportional path cannot follow, the phase slips by whole
symbols and the integral path pulls in only on the mean error of the slips,
which is several times slower. ki = 0 is the largest integral gain.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Large build
     - Small build
   * - Drift at 20 ppm (sample per cycle)
     - 5.1e-3
     - 2.6e-3
   * - Largest proportional step at kp = 1 and kp = 2 (sample per cycle)
     - 3.0e-3, 1.5e-3
     - 3.0e-3, 1.5e-3
   * - Proportional loop delay (cycles)
     - 53
     - 50
   * - Loop gain times loop delay at kp = 1 and kp = 2 (rad)
     - 0.50, 0.25
     - 0.47, 0.23
   * - Pull-in of 20 ppm to within 0.5 ppm at kp = 2, ki = 0 (cycles)
     - 6,770 to 9,420
     - 1,820 to 3,260
   * - The same at kp = 1, ki = 0 (cycles)
     - 1,580 to 3,060
     - not faster than kp = 2

The pull-in figures come from 24 cold starts of each build (``make
acquisition``, and ``ACQ_ARGS_128="kp=1 dwell2=3000"`` for kp = 1). In one
small-build draw the noise of the integral path took the clock past 0.5 ppm
again after 8,520 cycles. The equalizer cannot converge on a slipping phase,
so the timing step must last until the offset left is inside the hold-in
range of the proportional path. That range is 5.8 ppm at kp = 2 and 11.6 ppm
at kp = 1 in the large build, and 11.6 ppm at kp = 2 in the small build, so
it is reached well before the 0.5 ppm of the table. In the large build
kp = 1 shortens the pull-in about threefold. kp = 0 rang on the loop delay
and pulled in more slowly than kp = 1 in the draw that was tried. In the
small build kp = 1 raises the NCO jitter by about 40% without a faster
pull-in, so keep kp = 2 there (0.0138 against 0.0099 sample rms on average
over eight draws at +2.5 GHz, ``kp=1 track_kp=1`` in the acquisition harness).

The integral path keeps the clock through a loss of lock and a range error,
so a relock needs no pull-in. After the first lock you can therefore shorten
the dwell of the timing step to a few hundred cycles, and in the large build
you can commit kp = 2 if the cold start used kp = 1, which lowers the NCO
jitter by about 7%.

Status
------

``tim_status`` is a registered copy of the NCO state without the eight fine
bits.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Content
   * - [15:0]
     - mu of the block that was on ``ing_x`` two cycles earlier
   * - [25:16]
     - D of that block, two's complement, sign-extended to 10 bits
   * - [26]
     - ``tim_range_err`` of the same cycle
   * - [27]
     - ``seq_tim_loop_en`` of the previous cycle
   * - [31:28]
     - Zero

Tag
---

``tim_tag`` takes ``seq_tag`` at every clock edge. The sequencer drives the
tag of a block in the cycle before that block appears on ``tim_x``, so the
tag and the block leave together.

Reset
-----

Reset sets T = 0, F = 0, ``tim_range_err``, ``tim_status`` and ``tim_tag``
to zero and the gains to kp = 2 and ki = 0. The sample outputs are undefined in the first
L_TIM + 2 cycles after reset, because the interpolator history is not reset.
