Frequency offset
================

The frequency unit (``msl_freq``) removes the carrier frequency offset from
both polarizations. A numerically controlled oscillator (NCO) gives every
symbol lane its own phase, and each symbol is multiplied by the conjugate
phasor read from a sine table. The frequency word comes from one of two
estimators. A blind fourth-power differential estimator acquires the offset
over the full range of 2.5 GHz either way in three stages of growing symbol
lag, and a pilot-aided estimator tracks it once the frame is found. Both feed
one shared CORDIC.

The frequency unit owns the carrier frequency. The equalizer keeps the
common phase of its taps pinned (see the equalizer specification) and the
carrier phase recovery follows the phase. The tracking estimator only pairs
pilots that the equalizer filtered with the same taps, so a turn of the taps
between blocks cannot pull the frequency word away from the carrier.

In this section block t is the block on the input ports in cycle t, and a
value "registered in cycle c" is visible from cycle c + 1. Right shifts of
signed values are arithmetic, so ``>>`` truncates toward minus infinity.
``sat_n(v)`` clamps v to the n-bit two's-complement range. Phases are in
turns, so they wrap by design.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 14 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``eq_x``, ``eq_y``
     - in
     - 20P each
     - Equalizer output symbols, lane k real part at [20k+9:20k]
   * - ``eq_tag``
     - in
     - W_TAG
     - Block tag
   * - ``ing_sat_eq``
     - in
     - 1
     - ADC saturation flag of the block on ``eq_x`` (see "Outlier clip")
   * - ``reg_stg_cfg``
     - in
     - 744
     - Staging settings. Only ``FMT``, ``KC``, ``KP`` and ``KI`` are used.
   * - ``seq_frq_mode``
     - in
     - 2
     - 0 HOLD, 1 COARSE, 2 TRACK (3 behaves as HOLD)
   * - ``frq_x``, ``frq_y``
     - out
     - 20P each
     - Derotated symbols
   * - ``frq_tag``
     - out
     - W_TAG
     - Tag of the block on ``frq_x``, unchanged
   * - ``frq_ph``
     - out
     - 16G
     - Phase removed from lane k < G of the block on ``frq_x``, at [16k+15:16k]
   * - ``frq_est``
     - out
     - 32
     - Frequency word F, sign-extended

A block leaves on ``frq_x``, ``frq_y``, ``frq_tag`` and ``frq_ph`` exactly
L_FRQ = 4 cycles after it was on the input.

NCO and derotation
------------------

The NCO holds a 24-bit phase θ (unit 2^-24 turn) and the frequency word F
(24-bit signed, unit 2^-24 turn per symbol). The word applied to block t is
Fa(t) = F(t-1), the value F held one cycle earlier. Lane k of block t gets

  ph_k = ((θ(t) + k Fa(t)) mod 2^24) >> 8

as a 16-bit phase (unit 2^-16 turn), and θ(t+1) = (θ(t) + P Fa(t)) mod 2^24.
The NCO advances every cycle whatever the tag says, so the phase is continuous
from the last lane of one block to lane 0 of the next.

The sine table has 1,024 points per turn. Point a (0 to 1023) is taken at the
middle of its interval, so the index is the top 10 bits of the phase and needs
no rounding:

  a = ph >> 6, C(a) = round(16384 cos(2π(a + 0.5)/1024)), S(a) = round(16384 sin(2π(a + 0.5)/1024))

``round`` is to the nearest integer. No value lies within 0.0009 of a tie, and
the hardware holds only the quarter table T(i) = S(i) for i = 0 to 255, so
C and S range from -16384 to 16384. A symbol u + jv is derotated as

  re = sat_10((u C + v S + 8192) >> 14), im = sat_10((v C - u S + 8192) >> 14)

which rounds half up. ``frq_ph`` carries ph_k of lanes 0 to G-1.

Estimators
----------

Both estimators use the fourth power of a symbol u + jv (10-bit), computed in
16-bit steps with saturation. Every step rounds half up, because truncation
would bias the angle of the small QPSK products:

  a = sat_16((u² - v² + 4) >> 3), b = sat_16((u v + 2) >> 2)

  qr = sat_16((a² - b² + 2^13) >> 14), qi = sat_16((a b + 2^12) >> 13)

The differential product of a later fourth power q1 and an earlier one q0 is

  wr = (qr1 qr0 + qi1 qi0 + 2^12) >> 13, wi = (qi1 qr0 - qr1 qi0 + 2^12) >> 13

with both results exact in 20 bits. The block sum D of all pairs below is
exact in 26 bits. The scaling keeps every point of every format (up to
magnitude 400) clear of the saturation, which only clips noise peaks.

Ring windows
------------

The fourth moment of a dense constellation is small against its energy (0.19
of the squared energy for 32QAM and 0.68 for 16QAM), so a fourth-power sum
over every symbol carries too much self-noise for a blind estimate. The coarse
estimator therefore keeps only the symbols whose radius places them on a ring
of points at odd multiples of 45 degrees, where every fourth power points the
same way, and gives a fourth power of zero for the others. These are the rings
at 2 and 18 grid units squared for 16QAM and 32QAM, and at 2, 18 and 98
for 64QAM. In QPSK every symbol is kept.

The windows are set against the measured symbol power, because the output
level of the equalizer during acquisition can lie well away from the grid of
the format (the acquisition harness shows the power of 32QAM 15 to 25% below
the grid after RDE), and a fixed window then catches the wrong rings. The
level is measured on the input block. For lanes 0 to 15 of both polarizations
r2 = u² + v² is formed as a 20-bit unsigned value, and the block power E is
the sum of r2 over these 32 symbols. E of block t reaches the
level accumulator in cycle t + 8, and is added when block t has TAG_VALID.
The sixteenth block so added sets the level Lv to the sum of the 16 values,
and the accumulator starts again. Lv is visible from the next cycle. Reset
clears it, and until the first level is set every 16QAM and 64QAM symbol
falls in the outer window and no 32QAM symbol is kept.

The symbols that are classified are those of the output block, because the
coarse pairs are taken after derotation (see below), and r2 is formed from the
derotated symbol. Output block t is classified with the ``FMT`` held in cycle
t, so a block with TAG_COMMIT is still classified with the previous format,
and with the value of Lv visible in cycle t + 1. Each edge of a window is

  edge = (m Lv) >> 14

with m in the table below, which is m/32 of the mean symbol power. A symbol
is kept when r2 lies inside a window (low edge ≤ r2 < high edge, a missing
edge is no bound), and the last step of its fourth power then uses the shift
n of that window:

  qr = sat_16((a² - b² + 2^(n-1)) >> n), qi = sat_16((a b + 2^(n-2)) >> (n-1))

A symbol outside every window gives qr = qi = 0. With n = 14 these are the
formulas above. The shifts bring the kept rings of a format to fourth powers
of similar size, so the inner ring is not lost in the rounding of the
differential product.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 22 10

   * - Format
     - Ring (grid units squared)
     - Low edge m
     - High edge m
     - n
   * - QPSK
     - every symbol
     - none
     - none
     - 14
   * - 16QAM
     - 2
     - none
     - 13
     - 8
   * -
     - 18
     - 44
     - none
     - 14
   * - 32QAM
     - 2
     - none
     - 6
     - 7
   * -
     - 18
     - 26
     - 32
     - 12
   * - 64QAM
     - 2
     - none
     - 3
     - 8
   * -
     - 18
     - 12
     - 15
     - 12
   * -
     - 98
     - 69
     - none
     - 15

At the grid level the windows are below about 4 grid units squared for the
inner ring, about 16 to 20 for the ring of 18, and above 14 (16QAM) or 90
(64QAM) for the outer ring. They are narrower than the decision regions of
the rings, because a symbol of a neighbouring ring that falls inside a window
adds a fourth power that points elsewhere. The ring windows apply to the
coarse estimator only. The tracking estimator always uses the QPSK row,
because the pilots are QPSK.

Only the pairs with both symbols kept contribute, which is about one pair in
4 for 16QAM, one in 16 for 32QAM and one in 28 for 64QAM. You should therefore
raise KC while a dense format is acquired, to 8 for 16QAM and 64QAM and to 10
for 32QAM.

Pairs and block sums
--------------------

The coarse estimator (COARSE) works on the output block, in two groups of 16
lanes of each polarization: lanes 0 to 15 and lanes G to G + 15, with
G = min(P/2, 32). G is 32 in the large and small builds, and at P = 32 the
two groups make up the whole block. The stage S of the estimator (A, B or
C, below) chooses the pairs. Each stage has a longer lag than the
one before, which divides the noise of the word by that lag, and its range
still covers the error left by the stage before. The block contributes when
its TAG_VALID is set.

.. list-table::
   :header-rows: 1
   :widths: 8 36 10 10 18 18

   * - Stage
     - Pairs (earlier, later), both polarizations
     - Pairs
     - Lag
     - Range (units of F)
     - Word step
   * - A
     - (k - 1, k) and (G + k - 1, G + k) for k = 1 to 15
     - 60
     - 1
     - ±2^21
     - 16ψ
   * - B
     - (k - 4, k) and (G + k - 4, G + k) for k = 4 to 15
     - 48
     - 4
     - ±2^19
     - 4ψ
   * - C
     - (k, G + k) for k = 0 to 15
     - 32
     - G
     - ±2^21/G
     - ψ >> (log2 G - 4)

The angle of D is 4 times the lag times the residual offset in turns per
symbol, so the word step of a stage is 16ψ divided by its lag. In both builds
the range of stage C is ±65,536 units (0.24 GHz large and 0.12 GHz small),
the pull-in range of the tracking estimator. The lag-1 pairs of stage A
resolve residuals within 0.125 turn per symbol.

Stage A is needed for the range, but its word is the noisiest, because the
equalizer has not settled when COARSE starts and every pair carries the noise
of two symbols against a lag of one. The pairs of stages B and C carry the
same noise against lags of 4 and G, so they divide the error of the word by
those lags and bring it well inside the pull-in range of the tracking
estimator and the phase recovery.

The tracking estimator (TRACK) works on the output block and uses the pilot
lanes 32j (j = 0 to P/32 - 1), whose fourth power does not depend on the pilot
data. Its pairs are pilots (j-1, j) of the same block, for j = 1 to P/32 - 1,
both polarizations. That is 6 pairs per block in the large build and 2 in the
small build. The taps of the equalizer change only between blocks, so these
pairs see the carrier offset left by the NCO and nothing of the taps.

At P = 32 a block holds one pilot, so the only pair is the last pilot of the
previous output block with pilot 0 of this block. It is used only when the
previous output block had TAG_VALID and TAG_ALIGNED set, otherwise it adds
zero. This pair also sees any turn of the taps between the two blocks, which
the phase pin of the equalizer keeps to a dither around a fixed point.

The block contributes when its own TAG_VALID and TAG_ALIGNED are set. The
angle of D is then 128 times the residual offset in turns per symbol.

Accumulation and update
-----------------------

The mode input is registered once, so mode(c) is ``seq_frq_mode`` of cycle
c - 1. The block sums of output block t reach the accumulator in cycle t + 15
for both modes, together with their contribute flag. The COARSE sum of block
t is formed with the pairs of the stage S held in cycle t. The sum of the
mode in force, mode(c), is the one used. In cycle c:

1. If mode(c) is HOLD, or mode(c) differs from mode(c-1), the accumulator,
   the block count and the blank count are cleared. When mode(c) is COARSE
   and mode(c-1) is not, the blank count is loaded with 16 instead, and F,
   Fi and D are cleared in the same cycle.
2. Otherwise, if the blank count is not zero, it is decremented and no block
   is added.
3. Otherwise a contributing block is added. When the count including this
   block reaches or exceeds N = 2^min(KC, 10) blocks, the sum including this
   block is passed to the CORDIC together with the mode, and the accumulator
   and count are cleared. A smaller KC committed while a count is running
   therefore ends that count at the next contributing block.
   The accumulator is 36 bits, so it never overflows. A COARSE sum passed
   to the CORDIC also loads the blank count with 32.

The blank count keeps the next stage clear of the old word. The first block
derotated with a word set by a result in cycle c + 16 is block c + 18, and
its sum reaches the accumulator in cycle c + 33, the first cycle after the
32 blank cycles. In the same way the first block derotated with the word
cleared on entry into COARSE in cycle c reaches the accumulator in cycle
c + 17, after 16 blank cycles.

Stage A measures the offset against the word in force, so the word is
cleared on entry into COARSE. Stage A then always measures the absolute
offset, which is at most 0.081 turn per symbol at 2.5 GHz in the small build
and inside its range of 0.125. Without the clear, a relock after the carrier
has moved by more than 2^21 units from the last word would alias in stage A
and repeat the same alias in every retry.

A sum passed to the CORDIC is strong when its index n (step 1 of the CORDIC
below) is 10 or more. A weak sum gives no result. It sets no COARSE word,
gives no TRACK steps and does not advance the count of TRACK results, and the
window it ended is lost. The threshold comes from the precision of the
CORDIC. From n = 10 the angle error stays below 160 LSB of ψ (80 units of F
in TRACK), inside the residual bound, and it roughly doubles for each bit
below that. A zero sum reads as ψ = 72,726 (0.277 turn) because every
iteration takes the y ≥ 0 branch, so a signal dropout would otherwise step
the word the same way in every window. Note that a pilot of magnitude 85 or
less already rounds every pair product to zero.

The CORDIC result ψ (below) of a strong sum passed in cycle c is ready in cycle
c + 16 and is used only if mode(c + 16) equals the mode passed with the sum.
A COARSE sum also carries the stage S of cycle c, and its result is used only
if S in cycle c + 16 is still that stage. A result from before a short exit
from COARSE therefore never moves the word with the step of another stage. A result
that is ready in the cycle of an entry into COARSE is dropped, because the
clear of the entry takes precedence, and S stays at A.

A COARSE result in cycle c + 16 sets F and the integral word Fi both to
sat(F + step), with the word step of the stage S held in that cycle, and
clears the drift word D. The shift of stage C truncates. The same cycle
advances S from A to B or from B to C, and S stays at C for every later
result, so the word is refined once per window of stage C until COARSE ends.
S is a 2-bit register, and it is registered as A in every cycle in which
mode(c) is not COARSE. A weak sum leaves S unchanged, so its stage runs again.

When every block contributes, F holds the word of stage C from
3 · 2^min(KC, 10) + 97 cycles after the first cycle of COARSE (3,169 cycles
at KC 10). You should set the dwell of the FRQ step of the sequencer
(``SEQ_STEP5``) to at least 3 · 2^min(KC, 10) + 200 cycles and never below
1,000, so that the frame search starts with the word of stage C. That is
3,272 cycles for 32QAM at KC 10.

A TRACK result is turned into two steps in cycle c + 16 and added to the loop
in cycle c + 17. The extra cycle keeps the clip and the shifts out of the
cycle that adds three terms. With r = ψ >> 1 and n the number of TRACK results
taken before this one since TRACK was entered:

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Step
     - Pull-in (n < 8)
     - Hold (n ≥ 8)
   * - Frequency step s
     - r >> KP
     - clip(r) >> KI
   * - Drift step d
     - 0
     - (clip(r) · 2^8) >> min(2 KI + 2, 31)

In cycle c + 17, if mode(c + 17) is TRACK, the loop is updated as

  Fi ← sat(Fi + s + (D >> 8)), D ← sat_20(D + d)

where the old value of D is used on the right. Otherwise the steps are
dropped. The count of results n is a 4-bit count that saturates at 8 and is
cleared in every cycle in which mode(c) is not TRACK. It advances in cycle
c + 16, so a result taken in the cycle after the eighth already uses the hold
row.

D is a 20-bit signed word in units of 2^-8 of F per update, so it holds up to
2,048 units per update. Because an update spans 2^min(KC, 10) blocks, D is
rescaled whenever a commit changes that window length (see below). It learns
the drift of the carrier and adds it to Fi at every update, which leaves no
steady lag behind a linear drift. During the pull-in D is applied but not
learnt, so a drift learnt before a HOLD is still followed when TRACK is
entered again. Only a COARSE result and reset clear it.

The drift gain 2^-(2 KI + 2) is tied to KI rather than given its own field.
With a proportional gain g = 2^-KI and a drift gain g²/4 the loop stays
critically damped (ζ = 1 in the continuous approximation) for every KI, so
one gain trades noise against speed as before and a change of KI needs no
second setting.

In every cycle c in which mode(c) is TRACK, F is registered as the value Fi
holds in that cycle, so F follows Fi one cycle later. Here sat clamps to the
range -2^21 to 2^21 - 1 (a quarter of the 24-bit range, which is 0.125 turn
per symbol). In HOLD, F, Fi and D keep their values. ``frq_est`` shows F.

The clip limits r to the range -B to B - 1, where the bound B depends on the
format (``FMT``) as shown below. The largest move of F in one hold update is
(B >> KI) + abs(D >> 8), and one update moves D by at most B 2^-(2 KI + 2) units
of F per update (128 at KI = 3 for QPSK).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Format
     - B (units of F)
     - Largest step s in hold
   * - QPSK
     - 32,768
     - 4,096 at KI = 3
   * - 16QAM
     - 16,384
     - 2,048 at KI = 3
   * - 32QAM
     - 8,192
     - 1,024 at KI = 3
   * - 64QAM
     - 4,096
     - 512 at KI = 3

KC sets how many blocks are averaged per update in both modes. A dense format
needs a larger KC while it is acquired (see the ring windows). The gains and
the format are loaded from ``reg_stg_cfg`` in the cycle a block with
TAG_COMMIT is on the input. The accumulator and the loop filter use the
loaded values from the next cycle on, because the estimator sums of that block
reach them later than that in any case.

When a commit in cycle c changes the window length, so that
e = min(KC_new, 10) - min(KC_old, 10) is not zero, D is rescaled in cycle
c + 1, the cycle in which the new KC takes effect. The rescale acts on the
value of D after any update of that cycle (a TRACK update or the clear of a
COARSE result), in every mode:

  D ← sat_20(D · 2^e) for e > 0, D ← D >> -e for e < 0

The right shift truncates like every other shift of the loop, which costs
less than 2^-8 of a unit of F per update. The drift that D adds per symbol is
therefore kept across the change, apart from this rounding and the
saturation.

Loop dynamics
-------------

Because r equals the residual offset in units of F, the pull-in is a
first-order loop that removes the fraction 2^-KP of the residual at each
update. The hold phase is a second-order loop with the proportional gain
g = 2^-KI and the drift gain k = 2^-(2 KI + 2).

The first block derotated with a new word reaches the accumulator 35 cycles
after the last block of the window that produced it (16 for the CORDIC, 1 for
the steps, 3 to apply F and 15 to the block sum). With N = 2^KC contributing
blocks per update and N > 35, a window therefore sees the previous word on
its first a = 35/N of the blocks, so the measured residual of update m is

  r(m) = Fc(m) - (a W(m-1) + (1 - a) W(m))

where W(m) is the word set at the end of window m - 1 and Fc the carrier
offset averaged over the window. The open-loop gain from r to the word seen by
the estimator is

  L(z) = (g (z - 1) + k) / (z - 1)² · ((1 - a) + a z^-1)

The margins of the hold loop at the 35-cycle latency are listed below. At the
recommended KC = 6 and KI = 3 the phase margin is 68 degrees at a crossover of
0.127 rad per update, the gain margin 23 dB, and the slowest closed-loop pole
lies at 0.947 (a time constant of 19 updates).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - KC
     - KI = 2
     - KI = 3
     - KI = 4
   * - 4
     - 37°
     - 56°
     - 66°
   * - 5
     - 53°
     - 64°
     - 70°
   * - 6
     - 61°
     - 68°
     - 72°
   * - 7 or more
     - 64° or more
     - 70° or more
     - 73° or more

You should keep the phase margin above 45 degrees, which rules out KI = 2
with KC = 4. The drift integrator raises the rms of the word against pilot
noise by 12% over a first-order loop with the same KI.

The loop is specified for KI from 2 to 6 and for KC of 6 or more while it
tracks. Outside that range the loop is not designed to work. At KI = 0 the
phase margin falls to 21 degrees at KC = 6 and the loop is unstable at
KC = 5 or less. From KI = 8 the truncating shifts bias the steady residual
by about 2^(2 KI - 7) units, beyond the 256-unit bound. At KC = 5 or less the
latency spans more than half a window, so the pull-in no longer halves the
residual at each update.

A KC committed while the unit tracks keeps the learnt drift, because D is
rescaled with the window length. What remains is the lead of the word. A
loop that updates once per window sets the word to the carrier offset at
about the middle of the next window, so under a drift the word leads by half
a window of drift. A change from δ1 to δ2 units of drift per update (see
the tracking performance below) shifts the lag averaged over an update by
about (δ1 - δ2)/2, which then decays with the time constant of the loop. The
lag averaged over an update stays within (δ1 - δ2)/2 + 16 units. Under a
drift of 1e12 Hz/s a change from 10 to 6 gives 273 units (large) and 546
units (small) at the change. The small build then exceeds the residual bound
for a few updates, so you should make such a change there while the carrier
drift is small. Under a static offset the change has no visible
effect, which is the case of the return from the acquisition KC of a dense
format to 6 after lock. A left shift saturates only when the drift per new
window exceeds 2,048 units, which at 1e12 Hz/s is never reached in either
build (1,165 units per update in the small build at KC = 10).

Tracking performance
--------------------

The figures below hold for the recommended gains KC = 6, KP = 1 and KI = 3.
One unit of F is 3,662 Hz in the large build and 1,831 Hz in the small build.

The residual offset after the hand-over must stay within 256 units
(1.53e-5 turn per symbol, 0.94 MHz large and 0.47 MHz small). A phase ramp of
2.36e-5 turn per symbol across the widest window (A = 256) costs 64QAM
0.1 dB at a BER of 1e-3, so the bound leaves room for the noise of the word.

The pilot pairs span 32 symbols, so the tracking estimator is unambiguous for
residuals within 65,536 units (1/256 turn per symbol). With KP = 1 each of
the 8 pull-in updates halves the residual, so any hand-over inside that range
is brought within 256 units, apart from noise, after 8 updates of 2^KC
blocks. That is 512 blocks, which is 8 superframes in the large build and 4
in the small build. Because about half of each window still carries the old
word, a hand-over at the edge of the range is left within about 220 units
after the 8 pull-in updates, still inside the bound. The pull-in depends only
on the residual left by the coarse estimate, so the same figures hold at
-2.5, 0 and +2.5 GHz.

The loop is built for a linear carrier drift of 1e12 Hz/s, which it follows
with no steady lag. A drift of R Hz/s moves the offset by
δ = R 2^KC / (480e6 u) units per update, where u is the unit of F in Hz.
That is 36.4 units large and 72.8 small at 1e12 Hz/s. When a drift starts,
the lag of the word behind the carrier rises for about 15 updates to at most
7 δ (6.74 δ by the loop equation above, measured on every block) and then
decays with the time constant above. After 128 updates from the start of the
drift the lag, averaged over an update, is within 16 units on a noiseless
channel (the angle resolution of the CORDIC and the rounding of s and D), and
the noise of the word is then the only residual. At 1e12 Hz/s the transient
peak is 245 units large, inside the residual bound, and 490 units small,
which exceeds the bound for about 36 updates (4.9 µs) after the onset. A
real drift builds up gradually, so a step in the drift rate is the worst
case. The same transient, of the other sign, follows when a drift stops.

A faster drift is followed, also with no steady lag, as long as the transient
peak 7 δ stays inside the clip B and δ fits D. For 64QAM (large) and 32QAM
(small) that holds up to about 1.6e13 Hz/s, and D alone would allow 5.6e13 Hz/s
large and 2.8e13 Hz/s small. Beyond that the clip slows the loop, and once
the lag approaches half the estimator range the phase recovery fails, the
frame unit misses sync words and the sequencer relocks through the coarse
estimator. The word is clamped and is never driven by a turn of the taps, so
it cannot run away.

Word wander
-----------

The wander of the word is the rms of F minus the carrier offset over the hold
phase, in units of F, with no drift. It must stay within the bound of the
densest format of each build at that format's Es/N0 for a BER of 1e-3, with
AWGN and the recommended gains.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 20 32

   * - Build
     - Format
     - Es/N0
     - Wander bound
     - Reason
   * - Large
     - 64QAM
     - 22.5 dB
     - 256 units
     - The residual bound
   * - Small
     - 32QAM
     - 19.4 dB
     - 430 units
     - 1.7 times the 64QAM bound

The outer 32QAM points lie at 5.83 grid units against 9.90 for 64QAM, and the
noise per dimension at the two Es/N0 points is within 3% in grid units, so
32QAM tolerates 1.7 times the phase ramp of 64QAM for the same penalty. The
pilots are QPSK at the mean symbol energy, so the wander depends only on
Es/N0 and the number of pilot pairs per block. The large build has 6 pairs
and the small build 2, so the word of the small build wanders about 1.7
times as far at the same Es/N0. The 200 kHz phase noise of the acceptance
channel adds about 3 units and is left out. To lower the wander you can
raise KI to 4 once the pull-in is over, which divides it by about 1.5 and,
with the drift integrator, costs no steady lag behind a drift.

Outlier clip
------------

The fourth-power detector weights every pair by the eighth power of its
magnitude. A few corrupted blocks (for example an ADC saturation burst during a
bank swap) can therefore dominate a window and give an arbitrary r anywhere in
the detector range. The clip bounds what one such result can do. In QPSK at
KI = 3 the word moves by at most 4,096 units in that update, and D by at most
128 units per update. The loop then brings the word back with its own
dynamics. A corrupted burst of up to 4 ADC blocks that carries no saturation
flag (buried in noise, so that its pilots give a strong estimate of random
angle) reaches at most two windows at KC = 6, so in QPSK hold it must move the
word by less than 8,704 units (two clipped steps and at most 512 from D), and
lock must be kept. The unclipped loop could move it by 16,384.

The bound of each format is set well above the noise of a healthy estimate at
the lowest Es/N0 at which the format is used, taken as 7.3, 13.2, 16.3 and
18.5 dB for QPSK, 16QAM, 32QAM and 64QAM (at or below a BER of 1e-2). The
small build is taken for the formats it carries because its noise is the
larger. Calculated with KC = 6 for pilots at the mean symbol energy, AWGN and a
200 kHz linewidth, the rms of r is then 10,200 units for QPSK (small), 2,200
for 16QAM (small), 1,340 for 32QAM (small) and 570 for 64QAM (large). Every
dense-format bound is therefore more than 6 times the rms. QPSK at 7.3 dB in
the small build spreads its healthy estimates over much of the detector
range, so its bound is half that range, 3.2 times the rms. That clips about
one healthy estimate in 700 at the lowest Es/N0, symmetrically, so it costs
no bias. QPSK at 7.3 dB tolerates a far larger residual than the bound of
256 units, so the word noise there is no concern.

Saturated windows
~~~~~~~~~~~~~~~~~

The clip does not act in the pull-in, where one corrupted reading moves the
word by half the detector range and a burst across two windows by up to
64,226 units. A TRACK window that holds a block with ADC saturation therefore
has its reading clipped in the pull-in as well.

The block tag has no free bit, so the top level carries the flag on a delay
line of fixed length beside the data. ``ing_sat_eq`` in cycle c is 1 when any
bit of ``ing_sat`` was 1 in at least one cycle from c - L_SAT - 6 to
c - L_SAT + 1, where L_SAT = L_TIM + L_CDC + L_EQ is the latency from the
ingest output to the frequency input (76 cycles large, 70 small and 64 at
P = 32). The block on ``eq_x`` in cycle c left the ingest unit in cycle
c - L_SAT. The flag is stretched over 8 blocks because a saturated ADC block
reaches the equalizer output from one block before its own (the look-ahead of
the interpolator) to five blocks after it (the skew filter, overlap-save and
the equalizer taps each reach one block back and the interpolator two), and
the pilot pair across blocks at P = 32 reaches one block further. Reset
clears the delay line, so cycles before reset count as unsaturated.

The flag of block t reaches the accumulator with its block sums, in cycle
t + 15. A window is tainted when the flag is set on any block that
contributes to it, including the block that ends it. A block that arrives
while the blank count runs is not added and does not taint the window. The
taint is cleared with the accumulator and travels with the sum through the
CORDIC. The taint changes only the TRACK results. A tainted TRACK result is
taken like any other and advances the count n, but its reading in the
pull-in is clipped to the QPSK bound of 32,768 units in every format,
written clip_T(r), which limits r to the range -32,768 to 32,767. The hold
phase keeps the clip(r) of the format:

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Step
     - Pull-in (n < 8), tainted
     - Hold (n ≥ 8), tainted or not
   * - Frequency step s
     - clip_T(r) >> KP
     - clip(r) >> KI
   * - Drift step d
     - 0
     - (clip(r) · 2^8) >> min(2 KI + 2, 31)

The pull-in bound is the same for every format, because the stage C word
can hand over a residual of up to 65,536 units, and a pull-in clipped to the
bound of a dense format would remove only B >> KP of it per update. With the
QPSK bound every tainted pull-in update at KP = 1 still removes up to 16,384
units, so the eight pull-in updates bring any residual of the tracking
range down as before.

A COARSE result ignores the taint. An ADC loaded for a low quantization
noise clips a noise peak now and then, and at the default gain of the test
channel most windows hold a saturated block. A COARSE window that gave no
result, or a TRACK window that gave no reading, would then stall the
acquisition. The clip keeps every window useful and bounds only what a window
can do.

The move of F caused by a tainted pull-in window is bounded as follows. The
clip holds the reading to -32,768 ≤ clip_T(r) ≤ 32,767, so abs(s) ≤ 32,768 >> KP
for every KP. The update adds s and D >> 8 to Fi, and the clamp sat
can only shorten that move because Fi always lies inside its range. F takes
the value of Fi one cycle later. A tainted pull-in window therefore moves F by
at most (32,768 >> KP) + abs(D >> 8), and a COARSE result clears D and the
pull-in does not learn it, so in the pull-in that follows acquisition the
move is at most 32,768 >> KP. A saturation burst across two pull-in windows
at KP = 1 then moves F by at most 32,768 units in every format, against
64,226 units unclipped. In the hold phase a tainted window moves F by at most
(B >> KI) + abs(D >> 8) like any other. The bound checker asserts
abs(ΔFi) ≤ max(32,768 >> KP, 1) + abs(D >> 8) for every pull-in update of a
tainted result and abs(ΔFi) ≤ max(B >> KI, 1) + abs(D >> 8) for every hold
update.

The move stays inside the range of 65,536 units of the tracking estimator
from a residual of up to 32,767 units, so the next reading cannot alias.
When most windows are tainted the pull-in reads like the hold phase with the
pull-in gain, which still halves any residual inside 32,768 units at each
update. A larger residual is then reduced by 32,768 >> KP per update.

CORDIC
------

The shared vectoring CORDIC takes a complex sum X + jY and returns its angle ψ
as an 18-bit signed number (unit 2^-18 turn). The same definition, with a
different iteration count N_IT, serves the phase estimator of ``msl_cpr``.

1. Normalize. Let o be the bitwise OR of X and Y, each first XORed with its
   own sign bit (one's-complement magnitude), and n the index of the highest
   set bit of o (n = -1 when o is zero). X and Y are shifted right by
   max(0, n - 16), so both lie in [-2^17, 2^17).
2. Pre-rotate. If the shifted X is negative, both are bit-inverted (-v - 1)
   and z starts at 2^17 (half a turn), otherwise z starts at 0.
3. Iterate for i = 0 to N_IT - 1 on 20-bit x and y and 18-bit z, which wraps.
   If y ≥ 0, x += y >> i, y -= x >> i and z += atan_i, otherwise
   x -= y >> i, y += x >> i and z -= atan_i. Both updates use the x and y
   from before the iteration.

atan_i = round(2^18 atan(2^-i)/(2π)) gives, for i = 0 to 15: 32768, 19344,
10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1. Steps 1 and 2
share one register stage and every iteration has its own, so the latency is
N_IT + 1 cycles. The frequency unit uses N_IT = 14 and 36-bit inputs.

Reset
-----

``rst_n`` clears θ, F, Fa, Fi, D, the pending TRACK steps, the accumulator,
the block count, the blank count, the stage S (A), the count of TRACK
results, the pending rescale of D, the registered mode (HOLD), the format and
its pipeline, the level Lv with its accumulator, count and window
edges, the taint of the window and its pipeline, and every tag flop in the
pipeline. It sets the gains to KC = 6, KP = 1 and KI = 3, the reset values of
``CFG_FRQ``, with the drift gain 2^-8 that KI = 3 gives, because the loop is unstable at KC = 0 and KI = 0 and may run
before the first commit. Data flops are not reset. An output block
before the pipeline has filled carries the reset tag, which has TAG_VALID
clear.
