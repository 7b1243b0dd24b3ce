Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Each row gives the failing case,
its severity, the fix now in the design and the test or run that covers it.
"Not yet covered" means that the test does not exist yet. The same table is
kept for later changes to the architecture.

.. list-table::
   :header-rows: 1
   :widths: 30 8 35 27

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One LLR beat leaves per block at full duty, so an output FIFO never
       drains. Every cycle of TREADY low takes an entry for good, and later
       stalls drop blocks, possibly the one with TLAST.
     - high
     - No output FIFO. A beat that meets TREADY low is held, blocks arriving
       meanwhile are dropped and counted, the next beat carries the gap flag,
       and beats that are not held keep the fixed latency.
     - ``demap_p32`` (TREADY low for one cycle, in bursts and on TLAST; held beat, drops, gap flag and the fixed latency of every unheld beat)
   * - Small build, roll-off 0.1, carrier offset +2.5 GHz. The roll-off band
       moves about 10 bins, and a Godard detector on fixed bins keeps about
       5 % of its gain before the offset is known.
     - high
     - The detector sums the roll-off bins widened on each side by the bins
       that 2.5 GHz moves the spectrum.
     - ``cdc_ted_small`` and ``cdc_ted_large`` are registered but have not run (build time). A P = 32 run of the same testbench held the detector gain within 1 % of its zero-offset value at +/-2.5 GHz.
   * - A 2.5 GHz offset through the full dispersion span adds about 10
       samples of delay, beyond a tracking range of 2 samples.
     - high
     - The integer delay tracks 32 samples either way around the alignment
       point.
     - ``timing_p32``, ``timing_small``, ``timing_large`` (loads at both ends of the range, and loads and steps past it with their range pulse). ``top_loops_cd_edge_p32`` relocks after a carrier step from -1.25 to +1.25 GHz with full-span dispersion, and the NCO and sampling clock add 5.224 samples against a bank change of 5.208.
   * - A 20 ppm sampling-clock offset ramps the NCO out of a narrow range
       after a few hundred blocks, and the receiver relocks forever.
     - high
     - The loop is split. Its integral path drives the synthesizer port and
       the NCO carries only the proportional path and the residual phase.
     - ``model_self_test`` (the C model of channel, ingest, timing and dispersion unit cancels a 20 ppm clock offset). No closed-loop RTL run yet.
   * - A one-symbol timing slip stays inside the range. Pilots leave lane 0
       and the slip logic applies wrong rotations while LLRs stay valid.
     - medium
     - An alignment monitor correlates pilots at lane offsets -1, 0 and +1
       every superframe, drops LLR valid, moves the delay by two samples and
       counts the event.
     - ``frame_p32``, ``frame_small``, ``frame_large`` (one-symbol slip in each direction)
   * - A commit armed for superframe 1000 with frame loss at 995. The count
       restarts from lock, never reaches 1000 and the shadows stay locked.
     - high
     - The superframe timer counts through loss of lock. Loss of lock or a
       re-phase cancels the pending commit with a sticky status bit. Software
       can cancel, and apply-now serves before the first lock.
     - ``ctrl_commit``, ``ctrl_random`` and the ``msl_seq`` proof of ``make formal``
   * - An APB-only reset with a commit pending returns the shadows to their
       defaults while the commit stays armed.
     - high
     - All configuration, shadow, staging and commit state is in the core
       reset group. The APB reset clears the bus interface only.
     - ``ctrl_reset_bus`` (bus reset with a commit pending). The top-level ``top_reset_bus_p32`` has not run.
   * - Units copy the live shadow long after the boundary, so a shadow write
       for the next commit leaks into the current epoch.
     - medium
     - Shadows are copied to a staging set at the decision point and units
       load from staging. A new arm is refused while a commit is travelling.
     - ``ctrl_commit`` and the ``msl_regs`` proof of ``make formal`` (staging changes only at the stage event)
   * - A fixed one-block ingest lead with an integer delay of 128 samples
       leaves old-skew samples in the first block after the boundary.
     - medium
     - Ingest and interpolator settings switch three blocks ahead. The
       blocks before a boundary that may mix settings are specified.
     - ``ctrl_commit`` (apply strobes and tags in the stated cycles). No top-level run yet.
   * - Layout of the equalizer, demapper and dispersion units at P = 32
       needs several hundred thousand cells each.
     - high
     - Layout runs on leaf modules under 40,000 cells and on the control
       units whole, from one configuration and one SDC. Cross-lane
       broadcasts are registered.
     - not yet covered (``make pnr`` does not exist yet)
   * - DC and Gram-Schmidt updates place two 32-bit adds in series in a
       one-cycle loop.
     - medium
     - Delayed or carry-save recursions.
     - not yet covered. The recursions are written in delayed form, but no synthesis or timing run exists.
   * - The CPR and equalizer delay lines read and write every cycle, which a
       one-port macro cannot do.
     - medium
     - 1R1W register-file macros, paired one-port macros or flops.
     - ``eq_*`` tests through ``msl_ram_1r1w`` and its bound checker. The macro mapping is not simulated.
   * - Re-acquiring in every full-width top-level test exceeds the CI
       budget.
     - medium
     - Acquire once per build, start later tests from a saved state or run
       them at P = 32.
     - not yet met. The top-level tests run at P = 32 and are left out of CI because one build takes about 30 minutes.
   * - A swap is armed and software writes the inactive dispersion bank in
       the gap between the decision point and the actual swap, corrupting
       either the old or the new epoch with no error.
     - high
     - Writes to either bank are refused from arming until the new select
       is in use at the coefficient multiplier. A status bit shows when the
       inactive bank is writable again.
     - ``ctrl_cd_bank``
   * - With the matched filter in the dispersion banks, a 2.5 GHz offset
       leaves the Godard detector about 2 % of its gain in the small build.
     - high
     - The banks hold dispersion compensation only, flat to the signal edge
       plus 2.5 GHz. The equalizer does the matched filtering.
     - ``cdc_ted_small`` and ``cdc_ted_large`` are registered but have not run (build time). A P = 32 run of the same testbench held the detector gain within 1 % of its zero-offset value at +/-2.5 GHz.
   * - A dispersion-bank change at 2.5 GHz offset steps the timing by about
       five symbols in one block, pilots mismatch and the frame is lost.
     - high
     - Software adds a linear phase to the new bank that keeps the group
       delay at the measured offset. The calculation is specified.
     - ``model_self_test`` checks the group delay kept across a bank change computed by the channel generator. No RTL swap at the offset limits yet.
   * - ``apb_rst_n`` falls just before a clock edge during a shadow write.
       The interface flops clear asynchronously inside the setup window of
       core registers, which take a partial or metastable value.
     - high
     - Each reset assertion is synchronized to ``clk``. The isolation signal
       of the group entering reset forces the crossing signals idle before
       its flops clear.
     - ``reset_sync``, ``ctrl_reset_core``, ``ctrl_reset_bus``
   * - A 16-bit superframe number wraps every 8.7 ms, so a commit armed
       6 ms late is accepted as a future one and applied 8.7 ms late.
     - medium
     - The superframe counter and commit number are 32 bits and a commit is
       accepted only for 1 to 2^31 - 1 superframes ahead.
     - ``ctrl_commit`` (a commit 5 superframes late and one 2^31 ahead are both refused)

Carrier frequency ownership
---------------------------

The frequency unit now owns the carrier frequency. Its tracking detector uses
only pilot pairs inside one block, where both pilots were filtered by the same
taps, and its loop has a pull-in gain for the first eight updates and a hold
gain after them. The equalizer's decision-directed update carries a phase pin
that holds the common tap phase at a quarter-turn point. This change was
reviewed in the same way as the plan, by a reviewer who had only the
requirements and the changed design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 35 27

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A carrier drift of 1e12 Hz/s leaves a lag of 291 units (2^-24 turn
       per symbol) large and 583 small, over the 256-unit residual bound.
       The pilots still line up, so no loss of lock ends the penalty.
     - medium
     - Open. The specification states the drift followed within the bound
       (8.8e11 Hz/s large, 4.4e11 Hz/s small) and the lag at 1e12 Hz/s. A
       drift integrator in the loop filter would remove the lag.
     - ``make acquisition`` (drift case of the ``loops`` scenario), ``top_loops_converge_*``
   * - One corrupted estimate, such as pilots during an ADC saturation burst
       weighted by the fourth power, moves the word by up to 8,192 units at
       the hold gain and takes about 19 updates to recover.
     - medium
     - In hold, the reading is clipped to 16,384, 8,192 and 4,096 units for
       16QAM, 32QAM and 64QAM before the hold gain. QPSK is not clipped,
       because its healthy readings fill the detector range at its lowest
       Es/N0.
     - ``freq_steps_*`` (a burst that reaches the clip) and the assertion
       ``a_hold_clip``
   * - The 34-cycle delay from the derotator to the loop filter leaves about
       half of each 64-block window on the old word, so eight pull-in updates
       from the range edge leave 180 to 220 units rather than 255.
     - medium
     - The latency and the residual it leaves are stated in the frequency
       unit's specification. The measured pull-in reached 256 units within
       1 to 5 superframes.
     - ``freq_steps_*``, ``make acquisition``
   * - A window derotated before the coarse word took effect is counted as
       the first pull-in update, worst case 334 units after eight updates.
     - low
     - None. The coarse word has settled for many windows before TRACK in
       every sequencer path.
     - ``make acquisition``
   * - The hold noise exceeds 256 units at the lowest Es/N0 of QPSK and
       16QAM, and in the small build at 22.5 dB (198 to 447 units rms).
     - low
     - The bound is stated at the 64QAM reference point, which binds only the
       large build. A tapered pull-in gain is a possible refinement.
     - ``make acquisition``
   * - A switch from HOLD back to TRACK while locked restarts the pull-in.
     - low
     - None. The sequencer passes through HOLD only on a relock through the
       frame step, where a new pull-in is wanted.
     - ``ctrl_cold``
   * - The pin holds the sum of the two row phases, so a phase bias on one
       polarization only turns the rows apart at half its size.
     - low
     - None in the design. A static bias of 0.3 rad and ramps of 2.93e-6 and
       2.44e-5 turn per symbol on Y only keep both rows and their difference
       within 0.049 rad per interval, but the faster ramp moves the rows
       apart by 0.008 to 0.025 rad per interval, which is listed.
     - ``top_taps_ybias_*``, ``top_taps_yramp_*``, ``top_taps_yramp_edge_*``
   * - The determinant sign stage of the pin adds 34-bit words, over one
       32-bit add per stage.
     - low
     - Each centre-tap product drops its two low bits, so every add of the
       turn stages is at most 32 bits.
     - ``eq_pin_*``, ``eq_random_*``
   * - At P = 32 the only pilot pair crosses the block boundary and sees the
       tap updates.
     - low
     - The sequencer's TRACK step runs the equalizer in decision-directed
       mode, so the pin holds the taps during the pull-in. The boundary pair
       sees the pin's dither as noise, which the specification states.
     - ``freq_steps_p32``, ``top_taps_p32``
   * - Drift integrator, every pilot of a window zero or small (a signal
       dropout of 64 blocks or more): the estimator sum is zero and the
       CORDIC returns 0.277 turn, so each such QPSK hold window steps the
       word by 4,095 units and D by 128 units per update in one direction.
       Sixteen windows wind D to its limit, a false lock 131,072 units away.
       The same angle in COARSE sets F outside the range.
     - high
     - A sum whose highest set bit is below bit 10 gives no result (no
       COARSE word, no TRACK steps, no pull-in count). At bit 10 the CORDIC
       is within 152 LSB of the angle, about 76 units of F, and every bit
       lower doubles the error.
     - ``freq_dropout_p32`` (``make test``), ``freq_dropout_small``
   * - Drift integrator, KC committed from 10 to 6 while tracking a drift of
       1e12 Hz/s in the large build: D counts units per update, so the drift
       applied grows 16 times and the lag peaks at 3,460 units (6,924 small).
     - high
     - D is shifted by the change of min(KC, 10) in the cycle the new KC
       takes effect, after that cycle's own update. A lag of about half the
       change of the drift per update remains, because the word runs half a
       window ahead of the carrier, and the specification bounds it.
     - ``freq_kc_change_p32``, ``freq_kc_change_small``
   * - KI at the ends of its field: unstable at KI = 0 with KC of 5 or less,
       a steady bias of about 2^(2 KI - 7) units from the truncating shifts
       from KI = 8, and a runaway to the clamp once the clip bound is at or
       below 2^KI.
     - medium
     - The specification limits KI to 2 to 6 and KC to 6 or more while
       tracking. Rounding the steps to nearest is not made.
     - ``freq_drift_*``, ``freq_wander_*`` at KI = 3
   * - Pull-in with KC of 5 or less: the 35-cycle latency is more than half a
       window, and a hand-over at 65,000 units enters hold at 12,923 units
       (KC = 4).
     - medium
     - The specification limits KC to 6 or more while tracking.
     - ``freq_steps_*`` at KC = 6
   * - A saturation burst straddling two pull-in windows moves the word by
       64,226 units, because the pull-in is not clipped, and the next reading
       can alias to a false lock.
     - medium
     - Open, listed in the known issues.
     - not yet covered
   * - Small build, a drift of 1e12 Hz/s at every relock: a COARSE result
       clears D and the pull-in does not learn it, so the lag peaks near
       490 units for about 36 updates, above the 256-unit bound.
     - medium
     - The transient is the specified second-order step response and is
       listed. The drift the bound holds through a relock is 1.0e12 Hz/s
       large and 0.5e12 Hz/s small.
     - ``freq_drift_small``
   * - Hand-over at the range edge leaves 260 to 297 units after the eight
       pull-in updates, not about 220, and a HOLD with a learnt drift longer
       than about 240 us (large) or 120 us (small) leaves the lag beyond the
       pull-in range. The old-word share of a window is 34/N, not 35/N.
     - low
     - Listed. The sequencer passes through HOLD only on a relock through the
       frame step.
     - ``make acquisition``

Carrier recovery refinement
---------------------------

The carrier recovery lost its 32QAM lift clamp and gained two
decision-directed refinement passes after the PCPE stage, in 32QAM and 64QAM.
A reviewer who had only the requirements and the changed design worked cases
through it, and the plan's own review had raised the first row.

.. list-table::
   :header-rows: 1
   :widths: 30 8 35 27

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32QAM on the acceptance channel. Every LLR would be derotated by the
       PCPE phase plus a decision-directed correction, which the reference
       circuit does not have, at about 1,000 more real multipliers a pass in
       the large build, with no target shown to fail with PCPE alone.
     - medium
     - The PCPE stage was first brought to the reference: the lift clamp was
       removed, and the lift and L were chosen again in the twin (k = 3 with
       L = 56 and 28 stays). 32QAM still missed its penalty budget, so the
       passes were added, and the specification records the departure and
       the figures.
     - ``make penalty`` (lift and threshold sweep, one and two passes)
   * - A refinement window that spans a quadrant slip of the PCPE unwrap.
       Each term lies near its own sub-block's phase, so the sums on the two
       sides are a quarter turn apart and the correction of every sub-block
       near the slip lands between them (45° at the slip, 5° to 43° around
       it), where the pilots cannot remove it. A floating-point model of the
       passes gave 77 to 220 symbol errors per polarization against 27 to 30
       with the PCPE stage alone.
     - high
     - Each pass leaves out of its window every sub-block whose phase before
       the pass is a quarter quadrant (4096) or more from the centre's. A
       sub-block next to a sudden step can still be pulled by a neighbour
       whose phase lies between the two sides, which is listed.
     - ``cpr_slip_large`` (eight 50° steps in 32QAM and 64QAM at A = 96 and
       256, output errors against those of the PCPE stage; it fails for
       32QAM at A = 96 with 157 against 143, and is listed), ``cpr_slip_p32``
       and ``cpr_slip_small`` (both pass)
   * - The correction limit of 8191 with the sine table read at φ >> 6. A PCPE
       phase of 63 modulo 64 and c = 8191 rotate exactly 128 table steps, an
       eighth of a turn, from the PCPE rotation, so a pilot lands on an axis.
     - low
     - The limit is 8127, so the applied rotation stays within 127 table
       steps of the PCPE rotation.
     - ``cpr_slip_large`` (directed vector at the limit, largest rotation 127
       table steps), ``msl_cpr_refine_sva``
   * - The interface document kept the old latency (L_CPR 28 and 29, L 134
       and 129, 125 at P = 32) after the passes added 54 to 60 cycles.
     - medium
     - The latency table now gives L_CPR 82 and 85 and L 188 and 185, and 185
       at P = 32.
     - ``top_e2e_p32`` and the other top-level tests, which check the latency
       of every beat
   * - With L = 188 in the large build, a commit travels into the second
       superframe after its boundary past the decision point, so a commit
       named three superframes after the last one is refused, against the
       interface document's advice for split bank moves.
     - low
     - The interface document asks for four superframes between the two
       commits of a split move in the large build.
     - ``ctrl_commit`` and ``ctrl_random``, whose model of the travel takes
       L_PIPE from the build
   * - The lift bound was stated as (L - 1) 2^k, which is 440 for 32QAM and
       not the 432 given.
     - low
     - The specification gives 432 because the mask leaves only even parts.
     - ``cpr_limit_exact_p32``, ``msl_cpr_cov_sva``

Coarse stages, saturation flag and pilot sums
---------------------------------------------

The coarse frequency estimate now runs in three stages of growing lag on the
derotated output, an ADC saturation flag travels beside the data and clips the
pull-in reading of a window that holds a saturated block, and the frame unit
and the monitor gained pilot-aided EVM sums. A reviewer who had only the
requirements and the changed design worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 35 27

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Small build, locked at +2.5 GHz (F near +1,365,000 units). The signal
       is lost and returns at -2.5 GHz. Nothing cleared F, and the coarse
       pairs are taken after derotation, so stage A saw a residual of
       -2,730,700 units, past its range of 2^21, and stage C settled on an
       alias 0.1875 turn per symbol from the carrier. Every retry repeated the
       same three results, so the receiver never relocked.
     - high
     - F, Fi and D are cleared on entry into COARSE and the blank count is
       loaded with 16, so stage A always measures the absolute offset.
     - ``freq_relock_p32``, ``freq_relock_small``, ``msl_freq_track_sva``
   * - 64QAM at KC = 8 at the default ADC gain, where most windows hold a
       saturated block, with a hand-over residual of 40,000 units. Every
       tainted reading was clipped to 4,095, so each pull-in update removed
       only 2,048 units and the hold loop then needed 118 updates (3.9 million
       symbols at P = 128) to reach 256 units.
     - medium
     - A tainted pull-in reading is clipped to the QPSK bound of 32,768 in
       every format. Two tainted windows still move F by at most 32,768 units,
       and each pull-in update at KP = 1 removes up to 16,384 units.
     - ``freq_tainted_pull_p32``, ``freq_tainted_pull_mid_p32``, ``msl_freq_track_sva``
   * - Large build with ``MON_INTERVAL`` = 512. After 2^32 intervals (76
       minutes) ``MON_EVM_COUNT`` stops at 2^32 - 1 like every ``MON_*``
       counter, so the count read before and after the sums always matches,
       and a read sequence that spans an interval copy passes the check.
     - medium
     - None yet, and listed. The count should wrap instead of saturating.
     - none
   * - QPSK at the BER 1e-2 point (7.33 dB). A pilot lands in a wrong
       quadrant with probability 2.0%, so 15% of the large-build blocks are
       left out and the pilots kept are those whose noise did not cross an
       axis. The pilot SNR then reads 0.39 dB high, and ``MON_INTERVAL`` = 512
       sums only about 1,740 pilots, below the 2,048 that the limit assumes.
     - low
     - The register specification states the bias and asks for an interval
       20% longer. The bias is listed.
     - ``top_monitor_p32`` and ``top_monitor_large`` (QPSK at 8 dB)
   * - A commit from QPSK to 16QAM lands in the middle of a monitor interval
       on a 20 dB channel. Half the pilots at each level read about 13 dB,
       and no rule said which ratio R applies.
     - low
     - The register specification states that such an interval gives no
       valid reading, and that you restart the interval by writing
       ``MON_INTERVAL`` after ``IRQ_STATUS.COMMIT_DONE``.
     - none, a documented rule
   * - A stage-C sum is in the CORDIC when the mode leaves COARSE and returns
       within 16 cycles. The mode matched, so the result was used, but S had
       been registered as A, so F moved by 16ψ instead of ψ >> 1.
     - low
     - A COARSE sum carries its stage, and its result is used only if S is
       still that stage.
     - ``freq_short_exit_p32``, ``freq_short_exit_small``
   * - Every build at 480 MHz. The stage select of each coarse pair fans out
       from the stage register through a buffer tree and shares one cycle
       with the pair's products, which need 1,787.9 ps of the 2,083 ps on
       their own. The unit timed at -166.9 ps large and -165.4 ps small and
       at P = 32, so the coarse products would be taken from operands that
       have not settled.
     - high
     - The selected lanes and their enable are registered in front of each
       pair, and the coarse block-sum tree adds its last two levels in one
       stage, so every cycle count of the unit is kept.
     - ``make synth SYNTH_TOP=msl_freq`` (128.2, 203.1 and 29.6 ps). The
       frequency unit tests fail on a copy with the registers and without the
       tree change. A copy that selects with the stage of one cycle later
       passes them, because every change of S falls inside the blank count.
   * - Large build at 480 MHz. The eight 16x16 products of the equalizer's
       pin determinant take the centre taps from the tap bank through the
       buffer tree that carries the taps to every lane, and the unit timed at
       -27.1 ps.
     - high
     - The centre taps are registered before the products and the turn pipe
       is one stage shorter, so the pin of a block is still formed from the
       taps that filter it.
     - ``make synth SYNTH_TOP=msl_equalizer`` (260.0, 156.9 and 228.4 ps),
       ``eq_*`` in every build. A copy with the turn pipe at its old length
       fails ``eq_pin_p32``, ``eq_dd_p32``, ``eq_random_p32`` and
       ``eq_pin_small``.

Reset settings
--------------

Every estimator and loop setting resets to a stable value, in the
shadow and staging registers and in the active copy of each unit. A reviewer
who had only the requirements and the changed specification worked the
reset values through every estimator and loop, and measured them in the C
model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 35 27

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Clean 16QAM on the ADC ports from the reset release while software
       programs the registers for about 90 cycles. The Gram-Schmidt
       estimators adapt from reset at the reset shift s = 0, where the g loop
       is unstable at that loading, so g swings between 7,540 and 21,638.
       At the applied s = 8 it needs thousands of blocks to return, the
       equalizer converges on the distorted signal, and the receiver locks
       with a payload BER of 6.6% to 28% in both builds. A core reset in
       mid-traffic with the signal kept on relocks with errors or not at
       all.
     - high
     - ``GS_SHIFT`` resets to 8. The frequency unit's active gains, which
       reset to KC = KI = 0 where the loop is unstable, and the timing gains
       and equalizer step size codes, which reset to the largest steps,
       reset to the register reset values, which a ``START`` before an apply
       uses.
     - ``msl_commit_chain_chk`` and the ``msl_chain`` proof, which check
       every unit's active settings against the staging reset set from the
       first cycle after reset. The ``top_live_unshaped_*`` tests in all
       three builds replay both cases, 16QAM and QPSK, and fail on the tree
       before the fix. After it every draw passes except one QPSK draw of
       four in three of them (a known issue).
       ``top_live_unshaped_start_qam16_p32`` and
       ``top_live_unshaped_start_qpsk_p32`` run in the CI tier.
   * - Software applies without writing ``CFG_ING``, so ``DC_SHIFT`` stays
       at its reset value of 0. Each block then has the mean of a single
       earlier block subtracted, which adds noise 21 dB below the signal in
       the large build, and the BER of large-build 64QAM at 22.5 dB rises
       from 2.3e-3 to 2.2e-2.
     - medium
     - ``DC_SHIFT`` resets to 8, the value of the testbench's cold starts.
     - ``ctrl_regs`` and ``top_regs_p32`` (reset value of every register).
       The BER figures come from the chained model in a copy of the penalty
       harness that skips the ``CFG_ING`` write, which is not kept.
   * - A chain of floating-point twins started before an apply ran the
       ingest, timing and equalizer twins at zero settings, so the twin's g
       swung between 7,877 and 22,368 where the fixed model stayed within
       1% of unity, and the equalizer twin gave no valid LLR in 3 million
       symbols.
     - low
     - The twins take the reset set from the same definition as the fixed
       model.
     - ``make accuracy`` applies before it starts, so no run covers it
   * - A ``START`` before any apply runs the frequency hold loop at the
       reset KI = 3 with the drift gain of KI = 0 (shift 2), where the
       closed-loop poles lie at abs(z) = 1.11, and the RTL leaves the C model,
       which derives the drift gain from KI.
     - medium
     - The drift shift resets to the value that the reset KI gives (8).
     - ``a_drift_gain`` in the frequency loop checker, bound in every
       frequency unit and top-level test. The old reset line in a copy of
       the tree stops ``freq_random_p32`` in cycle 45.
