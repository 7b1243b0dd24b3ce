Carrier phase recovery
======================

The carrier phase recovery unit (``msl_cpr``) estimates the carrier phase of
every 32-symbol sub-block with principal-component phase estimation (PCPE)
and derotates the symbols by it. It follows the multi-format circuit of
*Multi-Format Carrier Phase Recovery Using a Programmable Circuit*, Section 2,
which builds on Diniz et al., *Low-complexity carrier phase recovery based on
principal component analysis for square-QAM modulation formats*. One circuit
serves QPSK, 16QAM, 32QAM and 64QAM. A control block masks the unused low bits
of the estimator for the lower formats, and magnitude scaling lifts the inner
ring so that 32QAM can be estimated too. For 32QAM and 64QAM two
decision-directed refinement passes follow the PCPE stage and correct its
phase by less than an eighth of a turn. The unit also makes the decisions for
lanes 0 to G-1 and returns the decision-directed error of the PCPE stage to
the equalizer and the EVM sums of its output to the monitor.

The two polarizations are estimated separately with the same arithmetic.
Block t is the block on the input ports in cycle t, SB = P/32 is the number of
sub-blocks per block, and D = 4/SB. Right shifts of signed values are
arithmetic (truncation toward minus infinity), and ``sat_n(v)`` clamps v to the
n-bit two's-complement range.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``frq_x``, ``frq_y``
     - in
     - 20P each
     - Symbols after frequency derotation
   * - ``frq_tag``
     - in
     - W_TAG
     - Block tag
   * - ``frq_ph``
     - in
     - 16G
     - Phase removed by ``msl_freq`` from lanes 0 to G-1
   * - ``reg_stg_cfg``
     - in
     - 744
     - Staging settings. Only ``FORMAT`` and ``CPR_A`` are used.
   * - ``cpr_x``, ``cpr_y``
     - out
     - 20P each
     - Derotated symbols
   * - ``cpr_tag``
     - out
     - W_TAG
     - Tag of the block on ``cpr_x``
   * - ``cpr_phase_x``, ``cpr_phase_y``
     - out
     - 16 each
     - Phase of sub-block 0 of the block on ``cpr_x``
   * - ``cpr_err_x``, ``cpr_err_y``
     - out
     - 24G each
     - Decision-directed error of lanes 0 to G-1, lane k real part at [24k+11:24k]
   * - ``cpr_err_valid``
     - out
     - 1
     - TAG_VALID of the block whose error is on ``cpr_err_x``
   * - ``cpr_evm_err_x``, ``cpr_evm_err_y``
     - out
     - 32 each
     - Error power of lanes 0 to G-1 of one block
   * - ``cpr_evm_ref_x``, ``cpr_evm_ref_y``
     - out
     - 32 each
     - Decision power of the same lanes
   * - ``cpr_evm_valid``
     - out
     - 1
     - TAG_VALID of the block whose sums are on the EVM ports

.. list-table:: Latency in cycles from the input ports
   :header-rows: 1

   * - Output
     - Latency
     - Large (P = 128)
     - Small (P = 64)
     - P = 32
   * - ``cpr_x``, ``cpr_y``, ``cpr_tag``, ``cpr_phase_*`` (L_CPR)
     - 79 + 3D
     - 82
     - 85
     - 91
   * - ``cpr_err_*`` (L_CPR_ERR)
     - 31 + D
     - 32
     - 33
     - 35
   * - ``cpr_evm_*``
     - L_CPR + 8
     - 90
     - 93
     - 99

The PCPE stage derotates a block 27 + D cycles after it entered (L_PCPE), and
each refinement pass adds L_REF = 26 + D cycles. The latencies do not depend
on A or on the format, because the symbol delay line is sized for A = 256 and
the refinement passes run, gated, in every format. The equalizer sees the
error of a block L_FRQ + L_CPR_ERR = 36, 37 or 39 cycles after the block left
it, in the large, small and P = 32 builds, because the error is taken from
the PCPE stage and not after the refinement.

Settings
--------

You change the format and the window through the shadowed settings. The unit
loads them from ``reg_stg_cfg`` when a block with TAG_COMMIT is on the input,
and that block and all later ones use them. Each block carries its own format and A through the pipeline. The
window A is 32 (``CPR_A`` + 1) symbols, so a window holds n = ``CPR_A`` + 1
sub-blocks. Both reset to QPSK and A = 32. The small build does not support
64QAM, but a format code 3 that reaches it is still processed with the 64QAM
grid and the 8-bit estimator.

Estimator input and masks
-------------------------

Each input symbol u + jv (10-bit) is cut to the estimator wordlength CPR_W
(9 bits in the large and P = 32 builds, 8 in the small build) by
``t = u >> (10 - CPR_W)``. The control block then clears the low
CPR_W - E bits, where E is the effective wordlength of the format capped at
CPR_W.

.. list-table::
   :header-rows: 1

   * - Format
     - E
     - L (CPR_W = 9)
     - L (CPR_W = 8)
     - Shift k
   * - QPSK
     - 5
     - 0
     - 0
     - 1
   * - 16QAM
     - 8
     - 64
     - 32
     - 1
   * - 32QAM
     - 8
     - 56
     - 28
     - 3
   * - 64QAM
     - 9
     - 48
     - 24
     - 1

The masked value is a bitwise AND of the two's-complement word. If it equals
-2^(CPR_W-1), it is replaced by -2^(CPR_W-1) + 2^(CPR_W-E), so that both
parts stay within the symmetric range and every product below fits its word.

The masked bits are gated both ways the reference circuit uses. A masked
register bit is loaded only while its mask bit is set or while it still holds
a one (then it loads zero), so it is clock-gated at zero for lower formats.
Masked bits of the intermediate products are ANDed with the mask before they
are registered. The mask travels with its block, so a format change never
leaves a stale masked bit visible.

Magnitude scaling
-----------------

For each masked symbol u + jv the unit forms
m = max(\|u\|, \|v\|) + (min(\|u\|, \|v\|) >> 1). When m < L (strictly less), both
parts are shifted left by k. Scaling affects the estimate only, never the
symbols that are derotated. The threshold keeps the inner ring of each QAM
format (the four points (±1, ±1) for 32QAM). QPSK has L = 0 and is never
scaled.

The lifted parts are carried in CPR_W + 1 bits and are never clamped. A
lifted part is below L 2^k. For 32QAM it is at most 432 with CPR_W = 9,
because the mask leaves only even parts and 54 is the largest even part below
56, and at most 216 with CPR_W = 8, so every lifted part fits. A clamp square to the axes would pull the estimate of a turned
constellation toward the axes, because the inner ring's parts at 45° are 0
and 34 before the lift. For example, with CPR_W = 9 and 32QAM, a symbol with
u = 56 and v = 0 is on L and stays, u = 24 and v = 24 (the inner ring)
becomes 192 and 192, and u = 54 and v = 0 becomes 432 and 0.

The 32QAM shift is 3 rather than 2 because the cross constellation has no
corner points. Its outer points carry most of the fourth-power sum with a
spread of phases, so with a shift of 2 the estimate keeps a self-noise of
several degrees rms at A = 96 even without noise. That leaves an error floor
on a clean channel and costs about 1 dB at a BER of 1e-2. With a shift of 3
the inner ring dominates the sum.

Covariance terms
----------------

The squared symbol z and the two covariance terms of the squared-symbol cloud
that fix its principal axis are, with SH = 4 CPR_W - 24 (12 or 8):

  zr = (u² - v²) >> 2, zi = (u v) >> 1

  p = (zr² - zi²) >> SH, q = (zr zi) >> (SH - 1)

zr and zi fit in 2 CPR_W bits, and p and q are exact in 23 bits. p is the
difference of the two variances and q the covariance times two, so the trace
of the covariance matrix, which does not move the axis, is not formed. The
sums Σp and Σq over the 32 symbols of each sub-block are exact in 28 bits.

Window
------

The window of sub-block j holds the sub-blocks j - lb to j + la, with
lb = (n - 1) >> 1 and la = n >> 1, where n comes from the setting carried by
sub-block j (so A = 96 is centred and A = 256 reaches three back and four
ahead). A sub-block i in that range is left out when its TAG_EPOCH differs from
that of sub-block j, or its TAG_VALID differs. Near a commit the window is
therefore cut to the sub-blocks of its own epoch. This is exact as long as two
commits are at least eight sub-blocks apart. The window sums X = Σp and Y = Σq
are exact in 31 bits and are built as a three-level adder tree over eight
masked inputs.

Phase estimate
--------------

The CORDIC defined for the frequency offset unit, with N_IT = 10 and 31-bit
inputs, gives ψ, the angle of X + jY in
units of 2^-18 turn. The raw phase is r = ψ >> 4 in units of 2^-16 turn,
between -8192 and 8191, which is a quarter of ψ. For every square QAM format
the fourth-power cloud lies at 4φ + π, so the carrier phase is r + 8192 modulo
a quarter turn.

Estimate accuracy
-----------------

This section describes the PCPE stage alone, before the refinement, except
for its last paragraph and table. The window sum is a fourth-power statistic of the lifted symbols. Every point
that does not lie on a diagonal of the grid adds a term whose angle is not four
times the carrier phase, so the estimate carries a self-noise that does not
fall with Es/N0. Without noise and at A = 96, its rms error on one
polarization is about 1.3° for 16QAM, 0.4° for 32QAM and 2.5° for 64QAM, and it
falls with the square root of A. The outer points of 64QAM cross a decision
boundary at a rotation of about 8°, so at A = 96 the 64QAM BER levels off at
high Es/N0 once this error and the phase-noise tracking error dominate. A
larger A lowers that level at the cost of phase-noise tracking. The 32QAM
estimate rests on the lifted inner ring, one symbol in eight, so at low Es/N0
its error is set by the additive noise on those symbols instead.

The number of inner-ring symbols in a window follows the data. At A = 96 a
window holds one inner-ring payload symbol or none with a probability of
about 6e-5, which is about once in 34 superframes over both polarizations.
Its estimate then rests on the outer points and can be off by 10 to 15
degrees, which takes outer points across a decision boundary. 32QAM at
A = 96 therefore has an error floor of its own even on a clean channel, in
bursts of up to about 20 symbols within one sub-block. The probability falls
to about 1e-6 at A = 128 and to about 2e-8 at A = 160.

Short windows leave an error floor at the receiver output too, refinement
included. The table gives the payload BER of the chained model, which is
bit-exact with the RTL, on AWGN at Es/N0 60 dB without phase noise, after a
cold start at the given A. Most errors lie in a sub-block whose phase is
more than 6 degrees off. 32QAM at A = 32 and 64QAM at A = 32 and 64 level
off above 1e-5, so even without phase noise they do not reach the receiver
performance figures that the interface specification gives for A = 96.

.. list-table:: Payload BER on a clean channel
   :header-rows: 1

   * - Format
     - A
     - Large build
     - Small build
   * - 16QAM
     - 32
     - 3.6e-6
     - 5.0e-6
   * - 16QAM
     - 64, 96
     - no error in 5.0e7 bits
     - no error in 5.0e7 bits
   * - 32QAM
     - 32
     - 1.5e-3
     - 1.5e-3
   * - 32QAM
     - 64
     - 1.0e-6
     - 2.8e-6
   * - 32QAM
     - 96
     - no error in 6.3e7 bits
     - no error in 6.3e7 bits
   * - 64QAM
     - 32
     - 7.6e-3
     - not supported
   * - 64QAM
     - 64
     - 5.4e-5
     - not supported
   * - 64QAM
     - 96
     - 1.5e-6
     - not supported

Unwrapping
----------

Every sub-block phase is kept within π/4 (8192) of the previous one. With r'
the raw phase of the sub-block before, d = r - r' lies in -16383 to 16383,
and the correction is c = -1 when d ≥ 8192, c = +1 when d < -8192, and 0
otherwise. The 2-bit quadrant count Q_j = Q_(j-1) + c_j is a prefix sum modulo
4, and the unwrapped phase, as a 16-bit word, is

  φ_j = (r_j + 8192 + 16384 Q_j) mod 65536

For sub-block 0, r' and Q_(-1) are the unwrap state, which holds the raw
phase and quadrant count of the last sub-block of the most recent block with
TAG_VALID set. Only a valid block updates the state, so unwrapping runs on
across blocks, epochs and commits, and an invalid block is derotated from the
state without changing it.

Derotation
----------

The input symbols u + jv of sub-block j are derotated by a phase φ with the
sine table of the frequency offset unit (a = φ >> 6, C(a), S(a)):

  re = sat_10((u C + v S + 8192) >> 14), im = sat_10((v C - u S + 8192) >> 14)

This is done three times on every symbol, always from the input symbols. The
PCPE stage derotates by the unwrapped phase φ_j, giving y0. The first
refinement pass derotates by φ1_j, giving y1. The second pass derotates by
φ2_j, giving the output on ``cpr_x`` and ``cpr_y``. ``cpr_phase_x`` and
``cpr_phase_y`` show φ2_0 of each polarization with the block on ``cpr_x``.

Decisions
---------

A symbol y = re + j im is decided on the grid of its block's format, with
g = GRID_QPSK, GRID_QAM16, GRID_QAM32 or GRID_QAM64 and the largest
coordinate M = 1, 3, 5 or 7. For each part, n = 2 floor(y / 2g) + 1 clamped
to [-M, M], so a value exactly on a threshold goes to the upper point. For
32QAM a result with \|n_re\| = \|n_im\| = 5 is a missing corner, and it is
moved to the nearer point: n_im becomes ±3 (same sign) when
\|re\| ≥ \|im\|, otherwise n_re does. The decision is d = g n. Both
refinement passes, the equalizer error and the EVM sums use this rule.

Refinement
----------

The PCPE estimate rests on a fourth-power statistic, and for 32QAM it rests
mostly on the few inner-ring symbols of a window. Two decision-directed passes
therefore follow it in 32QAM and 64QAM. Each pass decides every symbol
derotated by the phase before it, correlates the input symbols with those
decisions over the same window as the PCPE sums, and moves the phase toward
the angle of that correlation. Pass 1 decides y0 and gives φ1, pass 2 decides
y1 and gives φ2.

The pass works in the input frame. For every symbol, t = t_re + j t_im is the
estimator input of the same symbol after truncation and masking (see
Estimator input and masks, before magnitude scaling), and n is the decision
coordinate pair of the symbol derotated by the phase before the pass. Each
symbol gives

  a = t_re n_re + t_im n_im, b = t_im n_re - t_re n_im

the real and imaginary parts of t conj(n). Because every term is in the input
frame, the sub-blocks of a window add coherently even though each was
derotated by its own phase. a and b are exact in 13 bits. Their sums over the
32 symbols of each sub-block are exact in 18 bits, and the window sums
X_r = Σa and Y_r = Σb are formed over exactly the window of the PCPE sums
(the same n, lb, la and the same exclusion of sub-blocks of another epoch or
validity), exact in 21 bits. A pass also leaves out every sub-block i whose
phase before the pass differs from that of the centre sub-block j by a
quarter of a quadrant or more, that is when ((φ'_i - φ'_j) mod 65536, taken
as a signed 16-bit value) is 4096 or more, or -4096 or less, with φ' = φ for
pass 1 and φ1 for pass 2. Each term lies near the phase its sub-block was
decided with, so across an unwrap slip the two sides of a window are a
quadrant apart and would pull the correction of every sub-block near the slip
half way between them, where the pilots cannot remove it. With the cut, a
sub-block takes its correction only from sub-blocks within a quarter quadrant
of its own phase, so the two sides of a slip no longer pull each other and the
slip stays a whole quadrant that the frame unit corrects. A sub-block next to
a sudden carrier step can still be pulled by a neighbour whose phase lies
between the two sides, by up to about 13 degrees in the small build.

The CORDIC with N_IT = 10 and 21-bit inputs gives the angle ψ_r of
X_r + jY_r in units of 2^-18 turn. The correction of sub-block j is

  e = ((ψ_r >> 2) - φ_j) mod 65536, taken as a signed 16-bit value

  c = min(max(e, -8127), 8127), or c = 0 when X_r = Y_r = 0

and the pass phase is (φ_j + c) mod 65536. Note that both passes measure the
correction from the PCPE phase φ_j and not from the pass before. The limit is
8127 and not 8191 because the derotation reads the sine table at φ >> 6, so
the rotation applied can differ from the PCPE rotation by up to 63 units more
than c. With 8127 it stays below an eighth of a turn (at most 127 table
steps), so a pass never moves a symbol into another quadrant. The unwrap and its quadrant count, the
pilot slip handling of the frame unit and the equalizer error all stay those
of the PCPE stage.

In QPSK and 16QAM both passes are off and c = 0, so the output is y0 and
φ2 = φ. The refinement takes the block's format mask as the estimator does.
The product registers of a pass load only while the block's format enables
it (or while they still hold a one, to clear it), and a, b and the
decisions are ANDed with the enable before they are registered, so the pass
logic does not toggle in QPSK and 16QAM.

The reference circuit has no such pass. The PCPE stage is kept as the
reference describes it, and the passes are added after it because the
requirements' penalty and accuracy targets for 32QAM and 64QAM are not met by
the PCPE estimate alone (see the verification document, section
Implementation penalty). Two passes are used because one does not meet the
penalty budget. With
floating-point stand-ins of the passes and the frequency offset given, on AWGN
with 200 kHz of phase noise (``make penalty PENALTY_ARGS="--channels phase
--phase-stages cprdd cprdd2"``), one pass leaves 32QAM 2.04 dB (large) and
1.79 dB (small) from theory at BER 1e-3 against 1.5 dB allowed, and 64QAM
levels off near 6e-5. Two passes give 0.93 dB and 1.12 dB for 32QAM and
0.71 dB for 64QAM, with 1.7e-5 at 28 dB.

Error and EVM
-------------

Lanes 0 to G-1 of y0 are decided. With e = y0 - d (11 bits) and
θ_k = (``frq_ph`` of lane k + φ_0) mod 65536, a = θ_k >> 6, the error sent to
the equalizer is

  err_re = sat_12((e_re C - e_im S + 8192) >> 14), err_im = sat_12((e_re S + e_im C + 8192) >> 14)

which is y_eq - d exp(j(φ_frq + φ_cpr)) in the equalizer frame, rounded half
up, with the PCPE phase φ_0.

Lanes 0 to G-1 of the output (``cpr_x`` and ``cpr_y``) are decided again for
the EVM. With e = y - d, the EVM sums of one block and polarization are
Σ(e_re² + e_im²) and Σ(d_re² + d_im²) over those lanes, exact and
zero-extended to 32 bits.

Reset
-----

``rst_n`` clears the active settings, the unwrap state (r' = 0 and Q = 0),
the mask, enable and setting registers of the pipeline and every tag flop,
including the validity and epoch history of both refinement windows. Data flops
and the symbol delay line are not reset. Outputs before the pipeline has
filled carry the reset tag, so ``cpr_err_valid`` and ``cpr_evm_valid`` stay
low. The symbols, phases and sums of a block without TAG_VALID are not
specified.

The window history keeps TAG_VALID and TAG_EPOCH of every sub-block in reset
flops, so a sub-block that entered before a reset never joins the window of a
valid block. The unwrap state carries the quadrant of every valid block into
all later phases, so a valid input block with unspecified symbols would leave
a quadrant offset that only the pilots remove. The dispersion unit takes every
invalid block as zeros for this reason, so the first valid blocks after reset
have a known history in every unit.
