Design review
=============

The architecture was reviewed against the requirements before design work started, by working concrete cases through it. A second review later worked six more cases through the plan. Every fault found is listed below with its fix and the test or run that covers it. Where the covering test is not yet in the suite, the row says so, and the known-issues list in the README carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Full-rate input at S = 512. Each ping-pong buffer is busy S write and S read cycles, so two buffers have no slack, and a negotiated handoff drops one superframe in five (one in three with one handoff cycle).
     - high
     - Fixed schedule. The lanes read from the cycle after the last write lands, the lane pipeline has one fixed latency and never stalls, and xpose_out reads from the cycle after the last lane write. Assertions check buffer ownership.
     - ``dv/unit/xpose_pair`` (back-to-back superframes at full rate, both S, zero drops), the transposer proof ``dv/formal/xpose``
   * - DR2
     - A slip turn applied after C is wrong under imbalance. With phi_e = 10 degrees, eps_g = 0.1 and C the inverse of W, the 16-QAM point (-3, 3) leaves as (-1.96, 3.19) without noise. BPS unwrap had the same fault.
     - high
     - The BPS outputs p'' = C R(phi) y and q'' = C J R(phi) y. Unwrap and slip turns select p'', q'', -p'' or -q''. xpose_out stores both.
     - ``dv/unit/bps_lane`` (unwrap), ``dv/unit/xpose_pair`` (turn selection), ``dv/top/top_directed8`` cases ``phase_step`` and ``slip_pilot`` (every LLR against the model)
   * - DR3
     - The BPS window at a lane's seam sums symbols of the next superframe (M = 48, outputs 488 to 511), and a change of M makes two superframes leave in the same cycles.
     - high
     - Window clipped at sub-block edges, two banks of running sums alternating at every sub-block start, a fixed output delay for every M, B and range, unwrap restarted per sub-block.
     - ``dv/unit/bps_lane`` (seam, change of M, B and range)
   * - DR4
     - W1C and snapshot deferred to a superframe boundary cannot act while fsync hunts, so irq cannot be cleared after a loss of lock.
     - high
     - W1C and snapshot act on the APB write, and a set in the same cycle wins over the clear.
     - ``dv/unit/regs`` (clear during hunt, clear against a set in the same cycle, snapshot while unlocked)
   * - DR5
     - The skew FIR's look-ahead at a superframe end depends on what sits in the look-ahead register after a tvalid gap, so outputs 125 to 127 of the last beat cannot match a model.
     - high
     - Every superframe edge is a FIR edge with zero padding.
     - ``dv/unit/skew`` (gaps straddling superframe boundaries), ``dv/top/top_lanes8`` gap cases
   * - DR6
     - A symbol deletion at position 400 of sub-block 125 (S = 512, P = 128) leaves 112 shifted symbols in a sub-block whose own pilots all matched.
     - high
     - Segment erasure on a failed opening or closing pilot, and the residual of the last segment stated in the interface specification.
     - ``dv/unit/slip`` (``fail_pilot``), ``dv/top/top_directed8`` case ``deletion``, which passes in QPSK since the tail rule (SR2)
   * - DR7
     - Lagged pilot products carry the frequency offset, so phase checks of single lagged products fail at 1 GHz and under the 140 MHz tone.
     - high
     - Lag-1 products add coherently, longer lags are combined by magnitude with one sum per lag, and no check judges the phase of one lagged product.
     - ``dv/unit/fsync`` cases ``edge_plus`` and ``edge_minus`` (+/-2 GHz with the tone over a whole tone period, scaled so the slope matches, lock kept)
   * - DR8
     - Reacquisition in QPSK with a hunt on sub-block 0 alone gives hundreds of false hits per superframe, and an FOE from the verify heads alone has 295 MHz sigma.
     - high
     - The hunt combines the heads of the first four sub-blocks with sub-block 0's in-body pilots. The FOE accumulates every head from the hit to the next superframe start.
     - ``dv/unit/fsync`` case ``false_hit`` and the rate measured by its generator (no pass in 2,492,280 QPSK candidates at 9.8 dB)
   * - DR9
     - C updated once per superframe moves too slowly to converge within 2^18 symbols.
     - high
     - C updates every 16 lane clocks, each from a stated lane-symbol index.
     - ``dv/unit/iqest`` case ``converge``, float-model convergence test
   * - DR10
     - The ideal BPS alone costs 11.4% of BER at +/-pi/4 and 5.9% at +/-pi/8 (B = 32, M = 48) in AWGN, against the 10% AWGN acceptance.
     - medium
     - The AWGN acceptance runs at +/-pi/8, B = 32, M = 48, and the floating-point model publishes a loss budget per stage.
     - ``doc/loss_budget.rst``, float-model AWGN test
   * - DR11
     - The centered window needs p' and q' delayed by about 30 symbols per lane, which the window RAM cannot supply.
     - medium
     - A per-lane delay of p' and q' in the memory plan.
     - ``dv/unit/bps_lane`` (the delay of p' and q' sets the fixed latency checked in every case)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR12
     - Replacing C by C R(a) and the PLL phase by theta + a leaves the slicer input unchanged, so nothing restores a. On the tone's steepest slope the mean loop error keeps one sign, LMS rotates C, and C misses the 2% limit at a = 0.02 rad.
     - high
     - C is kept symmetric. Both off-diagonal terms take the mean of their two gradients, in the RTL and both models, and the PLL phase absorbs the rotation.
     - ``dv/unit/iqest`` (every C entry against the model, which updates both off-diagonal terms alike), float-model convergence test
   * - DR13
     - After a relock at a carrier 1.5 GHz higher, the seed rule gives the old mean minus the FOE change, about -0.18 rad per symbol, which the lanes cannot pull in, and every later seed inherits the error.
     - high
     - Every integrator starts from zero in the first superframe after a lock. The previous mean and the FOE correction apply only between superframes of the same lock.
     - ``dv/unit/pll_lane`` (a second first superframe after a lock), ``dv/top/top_directed8`` case ``relock`` (+1.5 GHz)
   * - DR14
     - A commit that halves S lets the superframe after the dropped one overwrite the output buffer while the last long superframe is still being read.
     - high
     - The first and the second superframe after a commit that halves S are dropped. The interface specification states it.
     - ``dv/unit/xpose_pair`` cases ``full_rate_half`` and ``commit``, ``dv/top/top_directed8`` case ``halve_s``
   * - DR15
     - In QPSK a symbol shift inside sub-block 125 turns later segments by random quarter turns without failing any pilot, and the sub-block leaves without the erasure flag.
     - high
     - A sub-block is also erased when the head check of the next sub-block misses. The last sub-block of a superframe keeps a residual, which the interface specification lists.
     - ``dv/unit/xpose_pair`` (erasure from the next head). A next head that passes by chance after the shift let wrong segments through in QPSK until the tail rule (SR2), and ``dv/top/top_directed8`` case ``deletion`` passes since.
   * - DR16
     - A commit from M = 48 to 16 needs two window-RAM reads per clock while the old bank drains and the new one starts dropping.
     - high
     - The first superframe carrying a new M is dropped, so the old windows drain before the new M starts. An assertion in the BPS checks that the lanes were idle.
     - ``dv/unit/xpose_pair`` case ``commit``, ``dv/top/top_directed8`` case ``commit_m`` (drop count), BPS checker
   * - DR17
     - The last segment of a sub-block has no closing pilot in its lane. Ignoring a lone turned pilot leaves a slip standing, and trusting it lets noise turn good segments (about 5e-4 BER in QPSK at BER 1e-3).
     - high
     - The last segment takes its opening pilot's turn and is erased when that turn differs from the previous segment's, so a slip is corrected and a noise error is flagged, never left as unflagged garbage.
     - ``dv/unit/slip`` case ``last_segment``

Slip and erasure rules
----------------------

The segment rule, the tail rule and the tail status of the last sub-block extend the slip rules of DR6, DR15 and DR17. The changed rules were then read by a reviewer who had only the requirements and the specification and who worked concrete cases through them. The rows SR1 to SR4 are the rules and the faults that led to them. The rows RV3 to RV12 and A4 to A6 are the reviewer's findings on these rules. Findings of the same review on frame synchronization and carrier recovery are not part of this table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - A pi/2 step at symbol 100 of sub-block 3 in 16-QAM with P = 64. The opening pilot of the segment shows the old turn and the closing pilot the new one, so the segment kept the old turn without erasure, and its slots from the step to the next pilot left in the wrong quarter. The directed test had left those slots out of its count.
     - high
     - A segment takes its opening pilot's turn only when its opening and closing pilots pass with the same turn. Every other segment is erased and keeps the previous turn, so the segment that holds a slip is flagged. The directed test counts every slot.
     - ``dv/unit/slip`` (``step``, ``before_pilot``, ``table``), ``dv/top/top_directed8`` (``phase_step``, ``slip_pilot``)
   * - SR2
     - A QPSK symbol deletion at symbol 200 of sub-block 3. The in-body pilots after it hold data symbols that pass with random turns, the head check of sub-block 4 passed by chance, and segments 4 to 6 left in the wrong quarter without erasure (DR15).
     - high
     - Tail rule. The first break in the pilot outcomes of a sub-block stands as a slip only when at least two later pilots and every later pilot confirm it, and otherwise the sub-block is erased from the segment before the break to its end. A lone pilot between two agreeing ones is skipped in 16-QAM and 64-QAM only.
     - ``dv/unit/slip`` (``table``, every worked example of the slip chapter in QPSK, 16-QAM and 64-QAM), ``dv/top/top_directed8`` (``deletion``)
   * - SR3
     - A shift in sub-block LANES - 1 has no head of a next sub-block in its superframe, and neither has the last superframe before a loss of lock, a long gap or the end of the stream. Such a sub-block left unerased whenever its own pilots let the shift through.
     - high
     - Tail status. lds_xpose_in takes the head check of the first valid beat after each written eof beat, when that beat is a sof within 2S - S/LANES cycles, and a miss otherwise. lds_xpose_out pops it from a FIFO of four entries with the row of sub-block LANES - 1 and erases that sub-block on a miss. Checker assertions cover the FIFO and the pending status.
     - ``dv/unit/xpose_pair`` (next head, stray beats, gaps, end of stream), ``dv/formal/xpose``, ``dv/unit/xpose_props``, ``dv/top/top_lanes8`` (``tail_flush``, ``tail_held``)
   * - SR4
     - A failed last pilot gave the last segment an arbitrary turn. It counted as a slip and turned erased slots that the skew FIR carries into their neighbours.
     - low
     - A failed last pilot keeps the previous turn (finding A6).
     - ``dv/unit/slip/table``, ``test_slip_rules.py``
   * - RV3
     - At LANES = 128, S = 256 and L = 1, a deletion after the last pilot of sub-block 127 drops the lock, the shifted stream relocks, and its first sof arrives within 2S - S/LANES cycles with a matching head, so sub-block 127 would leave unerased.
     - medium
     - No change of behaviour. The sof of the next superframe of the old framing leaves before the lock drops and carries the missed check, and a new framing always starts with valid beats in the verify state, which give a miss. The interface named "the next superframe's sof beat" and now names the first valid beat after the eof beat.
     - ``dv/unit/xpose_pair`` (stray valid beats before the next sof give a miss), ``dv/formal/xpose``. A top-level relock case at L = 1 was not added.
   * - RV4
     - In QPSK a pilot turned by noise erases the sub-block from the segment before it. At a BER of 1e-3 that is 1.7 % of the slots at S = 512 and P = 32, against 0.38 % for the segment rule alone, and the figure was stated nowhere.
     - medium
     - The slip chapter gives the expected erased fraction for every N and a limit of 2 % at S = 512 and P = 64. Skipping a lone QPSK pilot when the next head check matched was not taken, because that check comes after the side table is written and can pass by chance after a shift. The loss budget counts erased slots by hard decision and was not changed.
     - ``dv/top/top_directed8`` (``qpsk_erasure``, 14 of 1,408 segments or 0.99 % under ``make test``, equal to the model)
   * - RV5
     - A slip one symbol before a pilot in 64-QAM with 0.2 T skew. The erased slip segment keeps the old turn, its last symbol is in the wrong quarter, and the skew FIR carries it into the two unerased data slots after the pilot (h[5] and h[6]), raising their error rate from about 1e-3 to 0.35.
     - medium
     - lds_xpose_out also erases the closing pilot and the two data slots after a segment after which the turn changes, and the two data slots before its opening pilot. The skew update is skipped on an erased centre slot, so an update window reaches a wrong-quarter symbol only when a slip follows its opening pilot within two symbols and the next pilot fails as well. Skipping every window that touches an erased slot in lds_skew was not done, and the head pilots of the next sub-block can still reach the last symbols of an erased last segment.
     - ``dv/unit/xpose_pair`` (random turns), ``test_slip_rules.py``, ``test_float_model.py``, ``dv/top/top_directed8`` (``phase_step``, ``slip_pilot``)
   * - RV12
     - The tail budget assumed that the row of sub-block LANES - 1 is selected 3 cycles before its first beat leaves, while the schedule selects it 4 cycles before, so the slack is 74 cycles and not 75.
     - low
     - One figure, 4 cycles and 74 cycles of slack, in the schedule and the budget.
     - ``dv/unit/xpose_pair``, FIFO assertions (never popped empty)
   * - A4
     - The window 2S - S/LANES could use the S of the ending or of the next superframe when S changes at the boundary.
     - low
     - The S of the superframe whose eof beat was written.
     - ``dv/unit/xpose_pair`` (``commit``, ``random``)
   * - A5
     - ``seg_erased`` counted lanes with a cut, and one lane can count twice at the last write.
     - low
     - The field counts erasure events, holds up to 2 LANES per cycle, and the slip chapter says so.
     - ``dv/unit/slip`` (event totals against the testbench's own count)
   * - A6
     - The last segment took the turn of a failed last pilot.
     - low
     - As SR4.
     - as SR4

Third review
------------

The changed rules of frame sync, the frequency estimate and the erasure of the first superframe after a lock were read by a reviewer who had only the requirements and the specification, and who worked concrete cases through them. The first rows below are the rules changed before that review, with the case that led to each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR18
     - A noise-only cut or a foreign seed: chance matches of the head check (25% of heads at CHECK_THR 64) clear the miss count in LOCK, so the lock is held, the FOE word creeps and wrong segments leave without erasure.
     - high
     - In LOCK a match takes back one miss instead of clearing the count, and the count is 0 when the lock is gained. The drop comes exactly when the excess of misses over matches reaches L. CHECK_THR is raised to 96, where random data matches 3% of heads.
     - ``dv/formal/fsync`` (the four drop properties), ``lds_fsync_chk``, ``dv/unit/fsync`` (reference with the same rule), model tests of ``test_bitacc_sync.py``, ``dv/top/top_directed8`` cases ``relock_noise`` and ``seed_foreign``
   * - DR19
     - At the old reset values (K 3, HUNT_THR 96, CHECK_THR 64) about one false hunt hit in 64 survives verify.
     - medium
     - Reset values K 4, L 8, HUNT_THR 104, CHECK_THR 96. The false-lock rate is estimated in the fsync chapter and measured by ``dv/model/false_lock.py``.
     - ``dv/unit/regs`` (reset values), ``dv/unit/fsync`` (false-hit and true-head miss limits at the new thresholds), ``test_false_lock_bound_holds_where_events_count``
   * - DR20
     - The first superframe after a lock runs on a frequency word from four heads (LANES = 8) and on integrators started from zero, and carries wrong segments without erasure (``commit_m``, ``foe_minus2g``).
     - high
     - That superframe leaves wholly erased with zero LLRs. The FOE acquisition stays pending until the end of the first tracked superframe, so the second superframe after lock runs on a word from every head since the hit.
     - ``dv/top/top_directed8`` (every LLR and flag against the model, and the ``relock`` blanking check), ``test_acquisition_spans_the_first_superframe_after_lock``
   * - RV1
     - No unit erased the first superframe after a lock. Erasing it at lds_xpose_out would also have stopped the skew update and the noise estimate on it.
     - high
     - lds_demap blanks it at its output stage, behind the skew update, the noise estimate and the monitor increments, which all take it as a normal superframe. lds_mon counts it.
     - ``dv/unit/demap`` cases ``qam16`` and ``edge``, ``lds_demap_chk``, ``dv/top/top_directed8`` case ``relock`` (every slot of that superframe erased with zero LLRs, skew taps and noise estimate moved during it), every directed case against the model
   * - RV2
     - A transmitter change without a commit at LANES = 8, S = 512: the old lock needs an excess of eight misses (at least 7 B + 8 beats), the first new superframe is decided before the drop, and the first superframe with data starts up to 3.6 S after the change.
     - high
     - The bound is stated from where it holds: less than 3 S after the later of the return and the drop (``lock_lost``), or after a reset. Counted from the change it is 3 S + (L - 3 + 2c) S / LANES. Meeting 3 S from the change needs L <= 3, which drops a true QPSK lock about every 3 s at the acceptance SNR, so the reset value L = 8 is kept and the trade is documented. The test limits are strict (below 3 S) and taken from the requirement.
     - ``test_reacquisition_after_a_framing_jump`` (both bounds, new framing swept over a superframe, LANES = 8 and 128), ``dv/top/top_directed8`` cases ``relock``, ``relock_noise``, ``seed_foreign`` and ``deletion``
   * - RV7
     - For B < 12 the first verified head is not sub-block 4, so at LANES = 128 the lock is gained at beat 32 (S = 256) and 44 (S = 512), not 22 and 36.
     - low
     - The timing uses h0 = max(4, 3 + ceil(12 / B)) and the condition (h0 + K - 1) B + 8 < S in the fsync chapter and the interface.
     - ``test_lock_is_gained_at_the_stated_beat`` (LANES = 8 and 128, both S)
   * - RV8
     - K = 15 at LANES = 8: verify crosses two boundaries with the acquisition pending, and the FOE accumulator sums up to 28 heads, beyond its 27-bit range.
     - low
     - A_acc and the angle input are widened to 25 + log2(LANES) bits, which holds every acquisition (at most four superframes, fewer than 4 LANES heads). The FOE checker asserts the head count.
     - ``test_acquisition_with_the_largest_k_fits_the_accumulator``, ``lds_foe_chk``
   * - RV9
     - The false-lock figure took E at its mean and called the result a bound, and quoted it per hunt, while a hunt without signal examines 5.12e10 candidates per second.
     - low
     - The figure is called an approximation, with the reasons, and is also given as about 0.4 false locks per second of hunting without the programmed framing at LANES = 128. A false lock in noise is dropped before its first superframe after lock ends at LANES = 128, and that superframe is erased at LANES = 8.
     - ``dv/model/false_lock.py`` and ``test_false_lock_bound_holds_where_events_count`` (measured rates under the approximation), ``false_lock.py --noise`` (rates on noise alone, 4e-4 false locks per 1e10 candidates from the measured match rate). No run over 1e10 candidates was made.
   * - A1
     - The loss count on entry to LOCK was not stated, and with K 4 and L 8 one reading drops after four misses.
     - low
     - The state table sets the count to 0 when the lock is gained, as the RTL and both models do.
     - ``dv/formal/fsync`` (no drop before L misses since the lock)
   * - A3
     - "Reacquires" could mean the first superframe without any erasure flag or the first that carries data, and its start event was open.
     - low
     - Reacquired means that a superframe leaves that is not wholly erased. Erasures inside it by a head check or lds_slip are normal operation. The start event is given with RV2.
     - ``dv/top/top_directed8`` key ``clean_from_beat``, ``test_directed_recovery``

Carrier-recovery rules
----------------------

The PLL seed, the C update and the skew update were changed after the first RTL, together with the register settings of the acceptance cases. The first four rows give the fault each change removes. The changed rules were then read by a reviewer who had only the requirements and the specification and worked concrete cases through them. Rows CR5 to CR8 are that reviewer's findings on these rules.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR1
     - Every lane starts from the lane mean of the previous superframe. On the steepest slope of the 140 MHz tone the mean is up to about 60 MHz stale for the last sub-blocks, which leaves 64-QAM with a BER floor near 2e-3 in the floating-point model.
     - high
     - Each lane starts from its own integrator sample plus the change of the lane mean over one superframe period, corrected by the FOE change.
     - ``test_seed_is_own_sample_plus_trend``, ``test_seed_saturates``, ``dv/unit/pll_lane`` (every lane against the model, case ``seed_limits`` at both limits)
   * - CR2
     - C is updated with the de-rotated input as regressor, so it settles at the minimum mean-square C, whose diagonal is 0.980 in 16-QAM at 16.5 dB. With that rule and the lane-mean seed, imbalance of 0.2 and 20 degrees diverges (C 39% from its target after 12 superframes, 66% of the slots erased).
     - high
     - The slicer decision is the regressor, so each gradient term is the error times an odd level and a shift.
     - ``test_c_is_not_shrunk_by_noise``, ``dv/unit/iqest`` (every C against the model), convergence-range table of the lds_iqest chapter
   * - CR3
     - The sign-error skew update with the input as regressor pulls the centre tap about 1% below 1024 in 16-QAM at 16.5 dB.
     - medium
     - The decisions of the window inputs are the regressor.
     - ``test_skew_update_uses_neighbour_decisions``, ``test_skew_centre_tap_is_not_shrunk_by_noise``, ``dv/unit/skew`` (every tap against the model)
   * - CR4
     - At the register defaults (PLL.KP = 4, PLL.KI = 10, separate detectors) the floating-point model is 1.216 times the closed-form 16-QAM BER in AWGN.
     - medium
     - The acceptance cases set PLL.KP = 5, PLL.KI = 11, PLL.JOINT, BPS.NARROW, B = 32 and M = 48, which give 1.081 over 8 superframes.
     - ``python3 dv/model/loss_budget.py``, ``test_awgn_with_the_profile_without_phase_noise`` (floating-point model at the profile without laser phase noise, passes), ``top_lanes128/awgn`` (fails, known issue)
   * - CR5
     - Lanes process superframe n at S = 512, n + 1 and n + 2 are dropped by a commit that halves S, and n + 3 runs at S = 256. The trend formed at n + 3 spans 114,560 symbols and misses two FOE changes, and the seed of n + 4 applies it over 32,528 symbols, about 49 MHz too much on the steepest slope.
     - medium
     - Every ``sof`` tap is numbered modulo 256 and the number travels with the head table. A trend is formed only when a superframe's number follows the previous processed one and S is unchanged. Otherwise T is kept, halved or doubled with S. Setting T to 0 instead, as the finding proposed, was worse in the bit-accurate model (1.8e-2 against 4.8e-4 in n + 4, table in the lds_pll chapter).
     - ``test_trend_is_held_across_a_gap_or_a_change_of_s``, ``test_numbers_wrap_at_256``, ``dv/unit/pll_lane`` case ``trend_gap``, bit-accurate 64-QAM run at LANES = 128 with S halved at the steepest slope. The RTL was not run at that size.
   * - CR6
     - The seed text said that a lane's own sample lags its next start by one period less 16 symbols. The lag is one period less S - 16 symbols (3600 at LANES = 8 and S = 512).
     - low
     - Sentence corrected. The rule was right.
     - none needed
   * - CR7
     - The skew chapter said the decisions of the unequalized window inputs lie well inside the decision regions at 0.2T. In 64-QAM about 19% of them are wrong at 22.5 dB.
     - low
     - The claim is replaced by measured figures: 2.4% wrong in 16-QAM at 17.17 dB and 17.3% in 64-QAM at 25.58 dB, with convergence to within 0.025 of the least-squares taps.
     - ``test_skew_converges_in_64qam_at_0_2t``
   * - CR8
     - The convergence-range table of lds_iqest compares C with the analytical target at 22 dB, while the requirement compares it with the floating-point model's converged C at the acceptance SNR, which the chapter did not show.
     - ambiguity
     - The chapter states the acceptance measure: 0.36% (X) and 1.16% (Y) after 2^18 symbols per polarization in ``qam16_impaired``.
     - ``test_c_reaches_the_float_model_in_2_18_symbols``

Frequency estimate review
-------------------------

The coarse frequency estimate was found to be biased by transmitter imbalance and skew, and its rule was changed (the lds_foe chapter). The changed chapter was then read by a reviewer who had only the requirements and the specification, and who worked concrete cases through it. The first row is the fault that led to the change, and the rows FR1 to FA2 are the review's findings. Row FE2 is a fault of the PLL seed that the changed estimate brought out.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FE1
     - 10 % and -8 % gain imbalance, noiseless, 0 Hz, LANES = 8: the head products of mixed pilot parity carry a fixed angle error that depends only on the pilot pattern, so the acquisition word is off by up to 4917 words (SEED 24826) and tracking converges to a window error of the same size. Skew adds an error of the same order.
     - high
     - The coarse sum is balanced by pilot parity, which removes the imbalance error exactly, and a lag-P product with the first in-body pilot refines the word around a separate coarse word where a gate shows that the alias is safe.
     - ``test_coarse_word_is_exact_under_imbalance``, ``test_unbalanced_sum_fails_by_thousands_of_words``, ``test_refined_word_removes_skew_error``, ``dv/unit/fsync`` (every beat and word against the reference)
   * - FR1
     - lds_foe sees the configuration only in ``fsync_foe_hdr``, which is loaded with sof. The beats between a hit and the first sof have no known P or format, so the far pilot lane and the gates of the first acquisition were undefined (LANES = 128, 110 heads, refined with the P of an old header).
     - high
     - Far products are taken only from the first sof after a hit, with P from that header, and the format and P of an update come from the header of the superframe that ends. Without far products no refinement is used. The lds_fsync interface is unchanged.
     - ``test_first_window_has_no_far_products``, ``dv/unit/fsync`` case ``loss`` (reacquisition against the reference). No case commits P while unlocked.
   * - FR2
     - The tracking gate judged the reference c by one window: just after an acquisition of twelve QPSK heads (LANES = 8, P = 64), or always with SHIFT = 0 (LANES = 128, P = 128), c is one noisy window and the refined target can be an alias 800 or 400 MHz away.
     - high
     - A flag R marks c as settled: set at acquisition by the acquisition gate, kept while the steady state of c, about 2^(SHIFT+1) - 1 windows, passes that gate, and set after 2^(SHIFT+1) tracked updates. The tracking refinement needs R.
     - ``test_tracking_refinement_waits_for_a_settled_coarse_word``, ``test_tracking_refinement_is_off_with_an_unaveraged_coarse_word``, ``dv/unit/fsync`` cases ``hunt_qpsk`` (R not set) and ``track_off`` (SHIFT = 0, LANES = 8). The LANES = 128 case was run on the model only.
   * - FR3
     - 2.6 GHz at P = 64: the clamped c is 12288 words below the true word, refine(c) picks the alias 36864, w leaves the limit and ``out_of_range`` is cleared.
     - medium
     - c is a 20-bit word that is not limited, so the refined target follows the true offset and every update limits w.
     - ``test_offset_beyond_the_capture_range_stays_limited`` (P = 32, 64, 128, plus and minus 2.6 GHz), ``dv/unit/fsync`` case ``clamp``
   * - FR4
     - Zp is not balanced by parity, so the refined word keeps a constant bias from transmitter imbalance, up to the mixed-pair angle divided by P (521 words at P = 64 for 10 % gain imbalance).
     - low
     - Not balanced, because that doubles the window sums. The bias and its bound are stated, and the measured bias is 163 words or less.
     - ``test_refined_word_bias_under_imbalance_is_bounded``, the estimate error table of the lds_foe chapter
   * - FR5
     - At LANES = 8 with P = 128 the acquisition gate needs 26 heads, which a verify crossing one boundary (K = 5 to 12) does not reach.
     - low
     - The chapter says two boundaries (K >= 13).
     - ``test_acquisition_gate_at_p128_needs_two_boundaries``
   * - FA1
     - The alias interval of refine() was given as "within 2^19/P" but is half open.
     - low
     - Stated as [-2^19/P, 2^19/P).
     - ``test_refinement_holds_within_the_alias_limit``
   * - FA2
     - The update pulse could be read to include the rule that changes nothing, the CORDIC latency was not tied to a configuration, and the format of an update had no source.
     - low
     - The pulse is for the acquisition and tracking rules. The angles are two sequential units started together, and the format comes with P from the header.
     - ``dv/unit/fsync`` (the word of every head tap and sof against the reference). No test checks the update pulse, and the lds_cordic instance table does not list the two lds_foe units.
   * - FE2
     - LANES = 8, a lock inside the hunted superframe: the first word after lock comes from the few heads before it and can be 3000 to 5000 words off, and its superframe runs from zero integrators that do not follow that error. The acquisition corrects the word at the end of that superframe, but the second superframe was seeded from those integrators less 256 foe_delta, thousands of words off. Segments of the second superframe were wrong or erased (``top_directed8/commit_m``, and 453 erased slots in the second output superframe of ``top_modes8/s_double``).
     - high
     - The first two superframes in the lanes after a lock start from zero, and a trend is only formed from two consecutive superframes that both started from a seed. The start from the word correction (row SL1) later replaced the zero start and keeps this case covered.
     - ``test_first_superframe_after_a_lock_starts_from_its_correction``, ``test_second_superframe_dropped_after_a_lock``, ``dv/unit/pll_lane`` case ``trend_gap``, the assertion ``first_after_lock_from_correction``, ``make test`` cases ``top_directed8/commit_m`` and ``foe_minus2g`` (no wrong segment) and ``top_modes8/s_double`` (no erased slot in the second output superframe)

Trend after a lock
------------------

The trend of the PLL seed in the superframes after a lock was changed after the RTL (the lds_pll chapter). The first row is the fault that led to the change. The changed rule was then read by a reviewer who had only the requirements and the specification, and who checked it with a floating-point loop of its own. Rows AC1 to AC3 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TL1
     - LANES = 128, ``qam64_impaired`` over five superframes, lock in the first and the tone's steepest slope at the start of the fourth. The trend stays 0 until the fourth superframe after the lock forms it from two means, so the third and the fourth start a whole period of frequency change behind (seed errors of 45 and 57 MHz rms). Lanes that start that far off pull in late or not at all, and C stays 5% to 6% (Frobenius) from its target because the decisions are poor. The unerased BER of the second to fourth superframes after the lock is 1.29e-2, against the floating-point model's 3.41e-3 over the first to fourth (``top_lanes128/accept64``).
     - high
     - Until two seeded superframes have passed, T is the lane slope of the superframe just sampled, ``sat((G_hi - G_lo) >>> (log2(LANES) - 2), 26)``. The floating-point model uses the same slope in its first two superframes.
     - ``test_trend_after_a_lock_is_the_lane_slope``, ``python3 dv/model/seed_trend.py``, the bit-exact comparison of every ``top_lanes128`` case. ``top_lanes128/accept64`` stayed above its limit while the second superframe after a lock started from zero, and passes since SL1.
   * - AC1
     - LANES = 8, S = 512, lock on the steepest slope of the tone. The slope is the difference of two sums of four lane samples with about 9 MHz rms of jitter each, so it has about 13 MHz rms, against a change of 2.5 MHz per period (1.2 MHz at S = 256). The rule made the seeds of the third and fourth superframes after a lock worse than T = 0.
     - medium
     - The lane slope is used from 64 lanes on, and T = 0 stays below that. The chapter gives the crossover (near 24 lanes at S = 512 and 38 at S = 256) and the LANES = 8 figures of the bit-accurate model.
     - ``test_trend_after_a_lock_is_the_lane_slope`` (T = 0 at LANES = 8), ``dv/unit/pll_lane`` at LANES = 8. The seed errors at LANES = 8 come from a bit-accurate run outside the test suite.
   * - AC2
     - The chapter gave the frequency change over one period on the steepest slope as about 37 MHz, while 2 pi x 35 kHz x 140 MHz x 1.28 us is 39.4 MHz, and the seed errors quoted for T = 0 exceed one period without a reason.
     - low
     - 39 MHz, and a sentence on why the seed errors grow beyond one period.
     - none needed
   * - AC3
     - The slope had no worked example, so the rounding of a negative difference, the saturation and the split of the lanes were left to the reader.
     - low
     - The chapter splits the lanes by index and gives an example at LANES = 128 with a positive and a negative difference.
     - ``test_trend_after_a_lock_is_the_lane_slope`` (the example values and both saturation limits in the model). The RTL slope exists only at LANES >= 64, so it is checked by the bit-exact comparison of every ``top_lanes128`` case, which all pass through a lock, and its saturation is reached by no RTL test.

Reacquisition from a held lock
------------------------------

Counted from a transmitter change while the old framing was still locked, reacquisition could exceed three superframes, because the new framing was hunted only after the old lock was dropped by L misses. The hunt now verifies a candidate framing while locked and switches to it (the Candidate framing section of the lds_fsync chapter). The changed chapter was read by a reviewer who had only the requirements and the specification, and who worked concrete cases through it. The first row is the fault that led to the change, and the rows CF2 to CF8 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CF1
     - LANES = 8, S = 512, a deletion of 589 symbols just after the head of sub-block 2 of a locked superframe. The lock is dropped 520 beats after the jump, and the first superframe with data enters 1845 beats after it, against a limit below 1536. Before the change the chapter guaranteed 3 S only from the drop.
     - high
     - A hit in LOCK is taken as a candidate and checked by a second head check. The candidate replaces the framing after K matches while the old framing has an excess of three misses, or after the old lock is dropped. The bound from the change is stated with its arithmetic.
     - ``dv/unit/fsync`` cases ``jump_locked`` and ``seed_locked``, ``test_reacquisition_after_a_framing_jump``
   * - CF2
     - A hit in LOCK whose decision meets a result of the locked framing (t0 - t_old = -3 mod B, one offset in two at LANES = 128 and S = 256) could be read as lost under "a check result takes precedence over a hit". With LANES = 128, S = 256 and t0 = E + 2 the next hit comes a superframe later and data start 770 beats after the change.
     - high
     - The hit is taken as the candidate in the same decision as a result, also a result that drops the lock, and that candidate is held into HUNT. The model and the RTL already did so. The proof states it.
     - ``test_reacquisition_for_every_offset_of_the_old_framing`` (every residue mod B at LANES = 128 for both S, residue -3 at LANES = 8), ``dv/formal/fsync`` (a hit in LOCK is taken whatever the result)
   * - CF3
     - After a switch at LANES = 8 the hit comes after the close beat, so the first superframe with data runs on a word from seven or eight heads, which replaces a tracked and refined word.
     - low
     - Stated in the lds_foe chapter with a limit. Keeping the tracked word across a switch needs a flag to lds_foe and is not built.
     - ``dv/unit/fsync`` case ``jump_locked`` (word within 8,000 of the true offset, FM3)
   * - CF4
     - The interface said the LANES = 128 bound needs nothing more, while the chapter needs a free candidate slot and a successful hunt and verify.
     - low
     - The interface lists the conditions with the probability of a taken slot.
     - Text only
   * - CF5
     - A switch decided at candidate beat S - 1 makes the next beat a sof of the new framing. When that decision forms old beat 0, the old eof was the last valid beat, and the new head would decide the tail status of the old superframe.
     - low
     - No switch is made at candidate beat S - 1. The first beat after a switch is never a sof, so the tail status of an old superframe is a miss. The deadline of the bound moves to candidate beat S - 2.
     - ``dv/formal/fsync`` (no switch at the last candidate beat), ``dv/unit/fsync`` (reference with the same rule). No case reaches that beat.
   * - CF6
     - The switch was stated at a count "of K", while K can change during a held candidate.
     - low
     - At least K.
     - ``dv/formal/fsync`` (K free on every cycle)
   * - CF7
     - Reset of the candidate was not stated.
     - low
     - Reset clears the candidate and its count.
     - ``dv/unit/fsync`` (every case starts from reset)
   * - CF8
     - A switch onto a sof would carry the hit and the sof on one beat, which lds_foe does not state.
     - low
     - Removed with CF5.
     - As CF5

Head-miss confirmation and the carried lock flag
------------------------------------------------

The in-lock head check missed far more true QPSK heads under the impairment set than the fsync chapter stated, and the first superframe after a lock could be dropped with its flag. The rules that replace them were read by a reviewer who had only the requirements and the specification and who worked concrete cases through them. HM1 to HM4 are that reviewer's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HM0
     - QPSK at 9.8 dB with the impairment set, S = 512, P = 64: the head check at CHECK_THR 96 misses 9.1e-3 of true heads (skew 0.1T is the largest part), and each miss erases two sub-blocks, so ``top_directed8/qpsk_erasure`` erased 4.26 % of its segments against 2 %.
     - medium
     - A missed head erases nothing when N is at least 8 and every pilot of its own lane passes with one turn in both polarizations. The miss still counts in LOCK. Lowering CHECK_THR in lock was rejected because it raises the chance match of a shifted head.
     - ``top_directed8/qpsk_erasure``, ``dv/unit/xpose_pair`` cases ``drop_first`` and ``random``, ``test_missed_head_confirmed_by_the_pilots_of_its_lane``
   * - HM5
     - The superframe that carries ``first_after_lock`` is dropped at the input transposer (a commit of S or M made while unlocked), so the next superframe is neither blanked nor started from zero.
     - medium
     - lds_xpose_in moves the flag from a dropped superframe to the next one it accepts.
     - ``dv/unit/xpose_pair`` case ``drop_first``, ``test_dropped_first_superframe_hands_its_flag_on``
   * - HM1
     - LANES = 8, M committed while unlocked: the first superframe after the lock is dropped, and with the carried flag the one after it is blanked, so data comes 3 S or more after the return of the signal.
     - medium
     - The first superframe after a lock skips the two commit rows of lds_xpose_in when it starts at least S_MAX cycles after the last written superframe. A drop that still happens costs one superframe, as the interface states.
     - ``dv/unit/xpose_pair`` case ``drop_first`` (a new M and a halved S taken at once, twice), ``test_dropped_first_superframe_hands_its_flag_on``. No top-level case commits M while unlocked after a long loss.
   * - HM2
     - The slip chapter set the 2 % limit at 10.43 dB, and the only check runs at 9.8 dB, where the model's mean is 2.49 %.
     - medium
     - The chapter states the limit as the case measures it (its SNR, seeds and window) and gives the model's means at both SNRs. At 9.8 dB the case passes on its own seeds and not on every draw.
     - ``top_directed8/qpsk_erasure``. No test measures the mean at 10.43 dB, which is a model figure of the slip chapter.
   * - HM3
     - A deletion inside the head keeps the head decision, so the in-body pilots alone confirm the shifted sub-block, with a chance of 4^-2(N-1) (3.7e-9 at N = 8) rather than 1.5e-10.
     - low
     - The interface gives the worse chance and words the residual for a sub-block whose in-body pilots all lie after a shift.
     - ``test_shifted_qpsk_sub_block_confirms_by_chance`` (the head and in-body chances at N = 4 for deletions at head symbols 1, 2 and 3 and for a whole shift)
   * - HM4
     - The clean bit had no rule for a write of segment 0 that carries an erase bit.
     - low
     - The bit is set only by a segment-0 write without an erase bit.
     - ``dv/unit/xpose_pair`` (random erase bits in every segment, segment 0 included)

End check review
----------------

A slip after the last in-body pilot of a sub-block was read by no pilot of its lane and left its slots in the wrong quarter without erasure. The end check of the slip chapter was added for it, and the changed chapters were then read by a reviewer who had only the requirements and the specification, and who worked concrete cases through them. The first row is the fault that led to the rule, and the rows TS1 to TA1 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TE1
     - ``top_lanes128/foe_plus2g_64qam``: output superframe 2, X, sub-block 115, segment 7 left wrong without erasure after a slip behind the last in-body pilot. In the bit-accurate model such slips occur at about 8e-4 per sub-block in 64-QAM at 25.58 dB.
     - high
     - The end check compares the phase of each lane at symbol S - 1 with the head phase of the next head, and a difference of 1/8 turn or more erases the last segment. The last sub-block of a superframe uses the first head of the next one, which comes with the tail status.
     - ``top_lanes128/foe_plus2g_64qam`` (no wrong segment), ``test_slip_after_the_last_pilot_is_erased_to_the_end_of_the_sub_block`` (sub-blocks 3 and 7, 16-QAM and QPSK), ``dv/unit/slip`` case ``end_check``, ``dv/unit/xpose_pair`` (random end results and head phases)
   * - TS1
     - The phase written with a tail pulse had no slack, and the lds_pll and lds_xpose_out chapters could be read one cycle apart. The FIFO would then take the head phase of the same superframe, 3,584 symbols away at LANES = 8, and erase the last segment of lane LANES - 1 in about three superframes of four.
     - medium
     - Both chapters give one cycle, τ + 9 for a tap at τ, in which the phase and ``valid`` appear on ``pll_xout_head`` and the delayed pulse is written, and a checker asserts that every write of a pulse without a miss falls in a cycle of ``valid``.
     - the assertion ``a_tail_head_phase`` of ``lds_tail_head_chk``, ``dv/unit/xpose_pair`` (a new random head phase for every sof), ``test_no_false_end_check``
   * - TS2
     - The false end checks were promised but not given, with no limit or test.
     - low
     - The slip chapter gives the measured checks per format at the acceptance SNRs and a limit of 1e-4 per sub-block, with QPSK also at M = 16 and 48.
     - ``test_no_false_end_check`` on the three acceptance cases at LANES = 8, which cannot resolve the limit itself
   * - TS3
     - The example row with e = 63 used k* = 57, which no test phase set produces.
     - low
     - The row uses ph(h') = 235 and k* = 58.
     - ``test_end_check_examples``, ``dv/unit/slip`` case ``end_check`` (e = 63 and 64)
   * - TS4
     - A slip at S - 5 found by the end check reaches the head pilots 0 to 2 of the next sub-block through the skew FIR, and they stayed unerased for the noise estimate and the skew update.
     - low
     - A failed end check of lane k < LANES - 1 also erases head pilots 0, 1 and 2 of sub-block k + 1.
     - ``dv/unit/xpose_pair``, ``test_end_check_erases_the_last_two_segments_and_two_slots_before_them``
   * - TS5
     - A slip found only by the end check left no count or interrupt.
     - low
     - Failed end checks count in SEG_ERASED. lds_slip counts lanes 0 to LANES - 2 in ``seg_erased``, and lds_xpose_out counts lane LANES - 1 in ``xout_mon_stat`` when the tail status is not a miss. No interrupt is added, because a failed end check turns no segment and noise alone erases up to 2 % of the segments in QPSK, so a bit on SEG_ERASED would be set in nearly every superframe.
     - ``dv/unit/slip`` (event counts against the model), ``dv/unit/xpose_pair`` (last-lane count in every readout), ``dv/unit/regs`` (SEG_ERASED increment, and IRQ_STATUS against the model with random SEG_ERASED increments), ``top_modes8`` and ``top_directed8`` (SEG_ERASED against the bit-accurate model)
   * - TS6
     - The transposer proof did not say how the new inputs are driven.
     - low
     - The proof ties them so that every end check passes, and says that the end check is left to simulation.
     - ``dv/formal/xpose``, ``dv/unit/xpose_pair``
   * - TA1
     - The bound was stated twice in different words (e = 448 passes), ph() was written with ambiguous precedence, D and its hold time were given in two chapters, and the head pulse was said to come on a change.
     - low
     - The bound is given once in the slip chapter, ph() and D once in the lds_pll chapter with brackets, the hold time once, and the pulse comes with every write.
     - ``test_end_check_examples`` (e = 447, 448)

Start after a lock
------------------

The start of the PLL integrators in the first two superframes after a lock was changed after the RTL (the lds_pll chapter). The first row is the fault that led to the change. The changed rule was then read by a reviewer who had only the requirements and the specification and who worked its cases by hand, without a loop simulation. Rows SB1 to SB4 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SL1
     - LANES = 128, ``top_lanes128/accept64`` (64-QAM at 25.58 dB, impairment set, 2^18 symbols per polarization from the second superframe after the lock, steepest slope of the tone in the window). The second superframe after the lock starts every integrator from zero while its residual carrier is 16 to 52 MHz, more than the 64-QAM loop pulls in. Lanes that miss stay off because each lane seeds itself from its own sample. The RTL, equal to the bit-accurate model, gives 1.30e-2 against 1.98e-3 of the floating-point model on the same slots, a ratio of 6.56 against 1.35.
     - high
     - The first superframe after a lock starts every integrator from ``256 corr``, with ``corr`` the word correction that lds_foe prepares by that superframe's eof beat and hands to lds_pll on ``foe_pll_correction``. The second starts from its own samples less ``256 foe_delta``, and less ``256 corr`` as well when a superframe was dropped in between. The rule applies at every LANES.
     - ``python3 dv/model/seed_trend.py``, ``test_first_superframe_after_a_lock_starts_from_its_correction``, ``test_second_superframe_dropped_after_a_lock``, ``dv/unit/pll_lane``, ``top_lanes128/accept64`` (RTL 6405 errors on 3072132 counted bits, 2.085e-3, against 6079 of the floating-point model, ratio 1.054)
   * - SB1
     - A first superframe after a lock that follows an abandoned superframe, whose predecessor in the lanes was itself a first superframe after a lock (loss of lock, a framing switch, or a false lock at LANES = 8). It matched both the start from the correction and the zero start of a second superframe that does not continue the first, and the chapter's sentence on abandoned superframes chose zero. Its successor would then start thousands of words from the corrected word at LANES = 8, which is FE2.
     - medium
     - The flag of the new superframe decides first, whatever the lanes processed before. The zero start is gone (SB2), and the chapter states that an abandoned superframe is always followed by a first superframe of a new lock.
     - ``test_first_superframe_after_an_abandon_starts_from_its_correction``, ``dv/unit/pll_lane`` case ``qam16`` (a first superframe after lock followed by a drop and another first superframe after lock), the assertion ``first_after_lock_from_correction``
   * - SB2
     - LANES = 128, 64-QAM at 25.58 dB, lock on the steepest slope, a commit of M applied at the start of the second superframe after the lock, so that it is dropped. The next superframe in the lanes started from zero, which is SL1 again. In the bit-accurate model over three runs its seed error grows from 78 to 189 MHz rms over the next four superframes, with BERs of 2.9e-2 to 7.4e-2.
     - medium
     - lds_pll holds ``corr`` of the first superframe and takes it out, together with ``foe_delta``, from the seed of a second superframe that does not continue the first. The same case then gives seed errors of 43, 22, 17 and 15 MHz and BERs of 8.7e-3, 3.7e-3, 1.6e-3 and 1.1e-3 (the lds_pll chapter).
     - ``python3 dv/model/seed_trend.py --commit m``, ``test_second_superframe_dropped_after_a_lock``, ``dv/unit/pll_lane`` case ``trend_gap``. ``top_modes8/m_after_lock`` (bit-exact, no wrong segment). A commit of S could not be measured, because the channel of the script keeps S fixed.
   * - SB3
     - The correction was named c, which the lds_foe chapter uses for the coarse word and the lane arithmetic for ``cos_t``. Its value was defined by "ready", its reset value was not given, and a hit between the eof beat and the boundary was not covered.
     - low
     - Renamed ``corr``, defined by the update rule of the lds_foe chapter with 0 for "Otherwise" and after reset, and a sentence on the hit.
     - ``dv/unit/fsync`` (every eof beat of every case against the reference, including ``track_off``, where it must read 0). No case resets between an eof beat and the next sof.
   * - SB4
     - The LANES = 128 figures of the zero start had no spread, and they differed from the figures of the single run given before. The QPSK range of the first word at LANES = 8 was missing.
     - low
     - The script prints the range over the runs, and the chapter gives it for six runs, where the two rules do not overlap. The first QPSK word at LANES = 8 is stated.
     - ``python3 dv/model/seed_trend.py --runs 6``

Carried load requests
---------------------

A load request of COMMIT travelled only with the first superframe that started at or after the apply, so a commit that also changed S or M lost its load when that superframe was dropped. lds_xpose_in now moves the requests past a dropped or abandoned superframe (the Tag section of its chapter). The changed rules were read by a reviewer who had only the requirements and the specification and who worked concrete cases through them. LC1 and LC2 are that reviewer's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC0
     - LANES = 8, locked at S = 256. One commit doubles S and sets LOAD_C (or LOAD_SKEW) with the freeze bits. The first superframe that carries the request is dropped, the next one carries the active bank without it, and C_READ keeps the C adapted before the commit.
     - medium
     - The load requests are carried to the next superframe that lds_xpose_in accepts, past drops and abandons, and merged with its own requests.
     - ``top_modes8`` cases ``s_load_c``, ``s_load_skew``, ``m_load_both``, ``s_halve_load`` and ``load_abandon`` (C_READ and TAP_READ against the loaded values and every LLR against the model), ``dv/unit/xpose_pair`` (random load bits on every header, drops and abandons)
   * - LC1
     - A halving commit with LOAD_C and C1 drops two superframes. A second commit without a load, which changes C to C2, is applied before the request reaches the lanes, so C2 is loaded and C1 never is. The table of meeting requests named only a later commit with a load.
     - low
     - The interface names the case in its table of meeting requests and tells software to keep C and the taps unchanged until C_READ or TAP_READ shows the load. Carrying the values was rejected because it costs a copy of C and of the tap bank.
     - ``top_modes8`` cases ``carry_commit_dropped`` and ``carry_commit_accepted`` (the second commit applied at the start of the second dropped superframe and of the first accepted one, C_READ and TAP_READ against the values of the second commit), ``dv/unit/xpose_pair`` (a carried request merged into a header with other C and taps). C1 is not watched during the stream, because the watch reads cannot run beside register writes.
   * - LC2
     - A superframe that holds a request is abandoned by a new sof beat without ``foe_xin_abandon``. The text named only ``foe_xin_abandon`` as setting the flag.
     - low
     - The Tag section names both kinds of abandon, and a dropped sof beat in the abandon cycle leaves the flag set.
     - ``dv/unit/xpose_pair`` case ``abandon`` (a request abandoned by a new sof beat is taken by that superframe, and once more by the next one when that superframe is dropped for a new M) and case ``random`` (requests carried past both kinds of abandon)

C saturation review
-------------------

An input far below its level drove the diagonal of C to its limit and let the off-diagonal terms walk until C was rank one, and the update rule of lds_iqest was changed (the lds_iqest chapter). The changed chapter was then read by a reviewer who had only the requirements and the specification, and who checked the rule with a model of the update written from the chapter. The first row is the fault that led to the change, and the rows IQ1 and IQ2 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IS1
     - QPSK at 17 dB with the input at 0.2 of its level, IQ MU 4 and 10% imbalance. c00 and c11 stay at 32767, c01 and c10 of X walk to 32767 as well, and C ends rank one. 39 segments leave with more than a quarter of their bits wrong and no erasure, because the QPSK pilot checks still pass.
     - high
     - c01 and c10 are held in every update in which c00 or c11 saturates. The bit-accurate model now leaves no such segment at 15, 16 and 17 dB with IQ MU 4 or 8, with det C between 3.96 and 4.00.
     - ``top_directed8/level_qpsk``, ``test_low_level_qpsk_keeps_c_full_rank``, ``test_off_diagonal_held_while_a_diagonal_term_saturates``, ``dv/unit/iqest`` cases ``saturate`` and ``saturate_edge``, the checker properties ``off_diagonal_held_on_diagonal_clip`` and ``off_diagonal_stepped_otherwise``
   * - IQ1
     - The chapter did not define when an element saturates, and its prose described a held state that lasts while the diagonal is pinned. With c00 at 32767 and a step of 0, or with c00 at 32760 and a step of +7, the two readings give different off-diagonal terms.
     - low
     - An element saturates when c + D lies outside the range before the clip. A step of 0 at a limit, or one that lands exactly on it, is not a saturation, and the prose now describes the same per-update rule.
     - ``dv/unit/iqest`` case ``saturate_edge``, whose generator requires at least one step of 0 at the limit, one held step, one step back into range and one step landing exactly on the limit, with every C compared with the model
   * - IQ2
     - The reason given against holding the whole update (the same decisions at a lower gain) holds only for QPSK.
     - low
     - The chapter says that the lower gain also moves the inner thresholds of 16-QAM and 64-QAM.
     - none needed

Guard segments
--------------

A slip with a pilot turned by noise next to it left a segment in the wrong quarter without erasure, and guard segments were added on either side of every change of turn (the slip and lds_xpose_out chapters). The changed chapters were then read by a reviewer who had only the requirements and the specification, and who recomputed the worked examples with a model of the rules written from the chapters. The first two rows are the fault that led to the rule and its mirror case, and rows SS1 to SS4 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GS1
     - ``top_directed8/stress_step_qpsk``: DP-QPSK at 10.41 dB, S = 512, P = 32, a -pi/2 step at symbol 218 of sub-block 4. The pilot at 192 of Y reads the new turn by a symbol error (an I component of +8 against a sent -1), so outcomes 0 to 5 show turn 0 and outcomes 6 to 15 turn 1, all passing. The segment rule erases segment 5 and turns segment 6 from symbol 192, the tail rule takes the break at 6 as a confirmed slip, and the end check passes. Symbols 195 to 217, which lie before the step, leave turned by a quarter with 23 of 58 bits wrong and no erasure.
     - high
     - lds_slip also erases a segment after segment 0 that takes a new turn from a weak opening pilot, one that passes without the guard margin G (24 least significant bits in QPSK, the pass margin in 16-QAM and 64-QAM). The pilot at 192 is weak.
     - ``top_directed8/stress_step_qpsk``, ``dv/unit/slip`` case ``guard``, ``test_guard_erases_a_step_segment_misplaced_by_one_pilot``, ``test_strong_first_pilot_of_a_new_turn_leaves_its_segment``
   * - GS2
     - The mirror case, found by working the rule through: a slip in segment s whose closing pilot at (s + 1) P reads the old turn by a symbol error. Segment s keeps the old turn without erasure, and its symbols from the slip to the closing pilot leave in the wrong quarter, with the same chance of about p/2 per slip in QPSK.
     - high
     - Where the turn changes after segment j, lds_xpose_out erases segment j - 1 whole, with the two data slots before it. lds_slip cannot flag that segment, because it writes it before the pilot that shows the change is checked.
     - ``test_guard_erases_a_step_segment_misplaced_by_one_pilot``, ``dv/unit/xpose_pair`` (random sparse turn changes)
   * - SS1
     - GS2 in segment N - 2 makes no change of turn. A -pi/2 slip at symbol 400 in QPSK at P = 64 with the last pilot at 448 read as the old turn leaves every outcome at turn 0, so no guard acts, the end check erases only segment 7 and the two slots before it, and symbols 400 to 445 leave in the wrong quarter. This is 1/N of the slips, and half of them at N = 2.
     - high
     - A failed end check also erases segment N - 2 as its guard segment, with the two data slots before it. The extra cost is one segment per failed end check.
     - ``test_end_check_erases_the_last_two_segments_and_two_slots_before_them``, ``dv/unit/xpose_pair`` (random end results)
   * - SS2
     - The first version erased the segment after the first pilot of a new turn in every case, so after an injected step no output was usable before the second pilot after it (up to 2P symbols), and the chapters did not say how use case 4 ("corrected within P symbols") is judged.
     - medium
     - That segment is erased only when its opening pilot is weak, so about 95 % of the slips in QPSK at the acceptance SNR and every slip in 16-QAM and 64-QAM are usable from the next pilot. The interface chapter states the outcome of a step and the reading of use case 4.
     - ``top_directed8/phase_step`` and ``slip_pilot`` (segment check and every LLR against the model), ``dv/unit/slip`` case ``guard``, ``test_phase_step_corrected_at_next_pilot``
   * - SS3
     - The refreshed erasure table fell against the old one, although the guard can only add erasures.
     - low
     - The old table came from an earlier version of the model. Both columns were rerun in one model with and without the guard, and the difference is the guard column alone. The chapter defines an erased segment by its opening slot, as ``qpsk_erasure`` counts it.
     - ``python3 dv/model/erasure_causes.py`` (cause column of the guard)
   * - SS4
     - The guard rule had no s >= 1, and the interface list of cases left in the wrong quarter did not name a slip next to two turned pilots.
     - low
     - Both are stated.
     - none needed

Lane lock detector
------------------

A QPSK lane that starts far from the carrier after a lock at LANES = 8 does not pull in, and where its frequency error lies near a multiple of 1/(P T) its pilots still read the right quarter while the data between them turn. The lock detector of the lds_pll chapter was added for it, together with its OR in lds_slip and in the completed end check of lds_xpose_out. The changed chapters were then read by a reviewer who had only the requirements and the specification, and who worked concrete cases through them with scripts of its own. The first row is the fault that led to the change, and the rows LR1 to LR5 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LD1
     - QPSK at 10.43 dB, S = 256, P = 64, LANES = 8 (``top_directed8/stress_lock_qpsk``). The second FOE word after the lock is 15,955 words off, the lanes never pull in, and 73 segments in 9 output superframes leave with more than a quarter of their bits wrong and no erasure. The recovery stress of the bit-accurate model found such segments in 98 of 1,992 draws at LANES = 8, 800 of the 1,549 segments in segment 0 of a sub-block.
     - high
     - Every PLL lane counts per segment the symbols with a large phase error and flags the segment at a limit per format and P. The flag is ORed into the segment erasure of lds_slip, and for the last segment into the end fail bit. In the bit-accurate model the case leaves no wrong segment, and ``top_directed8/qpsk_erasure`` keeps 28 erased segments of 1,408.
     - ``top_directed8/stress_lock_qpsk``, ``python3 dv/model/lock_detect.py``, ``dv/unit/pll_lane`` cases ``lock_qpsk`` and ``lock_qam16``
   * - LR1
     - QPSK at 10.43 dB, LANES = 8. A lane that turns through the first half of segment 0 and then locks in the quarter of the head leaves more than a quarter of the bits wrong while counting fewer than the limit, at every P. A wholly turning segment at P = 32 is missed about one time in six, because e follows sin(phi) and a turning lane counts 0.34 P, not 0.375 P.
     - high
     - The QPSK limits at P = 64 and 128 were lowered from 16 and 32 to 14 and 24, as far as the in-lock counts at 9.8 dB allow. The chapter now gives the turning count, the miss chance of a wholly turning segment per P and the turning fraction from which a pull-in segment is flagged, and the interface lists the pull-in segment as a residual. The recovery stress was rerun with the detector (lds_pll Results). The band is not closed, and no directed case of a lane that pulls in inside segment 0 was written.
     - ``python3 dv/model/lock_detect.py`` (stress draws with and without the detector)
   * - LR2
     - A 64-QAM lane that turns counts e beyond 32768 in about 12% of its symbols and a 16-QAM lane in about 45%, against limits of 0.31 to 0.63 P in 64-QAM and 0.53 to 0.69 P in 16-QAM at P = 32 and 64. Near a frequency error of 2^20/P the pilots of such a lane pass, so neither rule erases it.
     - medium
     - The detector is off in 64-QAM and in 16-QAM at P = 32 and 64, and the interface lists these lanes as a residual. At P = 128 the 16-QAM limit of 48 stays, which flags the 12 wrong segments of the failing stress draws. No bound on the start error of a 16-QAM or 64-QAM lane is given.
     - ``dv/unit/pll_lane/lock_qam16`` (detector flags at P = 128, none at P = 32, where lane 6 departs once and is restarted without a flag by the departure check of DL1)
   * - LR3
     - The lock flag of lane LANES - 1 was counted in ``seg_erased`` by lds_slip, and the completed end check of lds_xpose_out, which includes it, is counted again when ``xout_mon_stat.end_fail`` counts that check.
     - low
     - lds_slip counts the fail bits of lanes 0 to LANES - 2 only, as before the detector, so the flag of the last lane is counted once, with the completed end check.
     - ``dv/unit/slip`` (event counts of every case, with random lock flags)
   * - LR4
     - The fail bit of the end write now carries the end check or the lock flag, while the bound on false end checks and ``test_no_false_end_check`` speak of the end check.
     - low
     - The end check stays the phase check, and the slip chapter says that its bounds and its rate of false checks concern that check alone. The lock flag of the last segment is counted with the other added erasures in the lds_pll Results.
     - ``test_no_false_end_check`` (reads the phase check only)
   * - LR5
     - A flagged segment s < N - 1 does not erase the closing pilot and the two data slots after it, which the skew FIR reaches from its last symbols, while a turn change and a flagged last segment do.
     - low
     - None. The side table keeps one erase bit per segment, and the cause would need 4,096 more flops at LANES = 128. A lane that does not track flags a run of segments, so the leak falls on the three slots after the run, with the weight of the outer FIR taps. The slip chapter says so.
     - none

Reacquisition word review
-------------------------

At LANES = 8 the second FOE word after a lock in QPSK was the coarse angle of about eleven heads, and its noise was of the size of the pull-in range of the lanes. The unrefined words now mix the coarse angle with the angle of a balanced span sum (the lds_foe chapter). The changed chapter was then read by a reviewer who had only the requirements and the specification, and who worked concrete cases through it. The first row is the fault that led to the change, with the options that were weighed, and the rows FM2 to FM4 are the review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FM1
     - QPSK at 10.43 dB, LANES = 8, S = 256, P = 64, impairment set, no event (``top_directed8/stress_lock_qpsk``). The second word is 15,955 words (779 MHz) above the carrier, the lanes start there and never pull in, and 73 segments in nine superframes leave wrong without erasure with 74 to 88 % of the slots erased. Over 40 draws of that channel the second word is 6,283 words rms with 9 draws beyond 8,192 words, and over the recovery stress nine draws reacquired later than three superframes.
     - high
     - Unrefined words with far products are m = rnd(A_c + A_s, 2), with A_s the angle of the balanced sum of the pilot 3 and pilot 0 products. A plain span sum has less noise but carries the imbalance error of its mixed pairs, which in the recovery stress moved the unrefined words at P = 128 by thousands of words and added wrong segments. A longer acquisition would erase one more superframe after every lock, while draws of the stress that are on time reacquire at up to 0.9995 of the three-superframe limit. A reseed of the lanes from a later word needs a word far better than the pilots of a few superframes give at LANES = 8, because refinement in QPSK at P = 64 needs 52 heads, about six superframes. Faster tracking does not reach lanes that seed themselves. Of the nine late draws, five reacquire at the same time with either word, because their lock itself comes late.
     - ``top_directed8/stress_lock_qpsk``, ``test_bitacc_foe.py`` (mixed word), ``dv/unit/fsync`` (every word against the reference), ``python3 dv/model/foe_acquire.py``. The fix is partial: about one QPSK lock in eleven at LANES = 8 still gives a second word beyond 8192 words (FM2).
   * - FM2
     - The chapter's own figures leave the failure of FM1 open at a stated rate, while FM1 cited only the directed case, whose seeds now pass. Over 200 draws of its channel 18 second words lie beyond 8192 words, and in 300 draws of the recovery stress two QPSK draws after a switch of lds_fsync carry 74 wrong segments without erasure. The lds_pll chapter gave the rms of the word as its limit.
     - high
     - The Reacquisition at LANES = 8 section gives the residual rate, what the output does then, the recovery stress under both rules and the nine late draws under m, and the residual is in the known-issues list. The lds_pll sentence gives the rms and the largest word. A directed case with a forced second word was not made, because the RTL word cannot be forced from the stream. The forced runs of the model are in the chapter.
     - ``python3 dv/model/foe_acquire.py --runs 200 --words-only`` and ``--force E`` (model only), ``test_second_word_after_a_lock_has_less_noise_than_the_coarse_angle``. No test bounds the residual rate.
   * - FM3
     - The ``jump_locked`` limit of 17,300 words allows a word after a switch from which the chapter says the lanes never pull in (15,000 words), and the chapter called the switch case "a few percent" without a figure.
     - medium
     - The limit is the pull-in bound of the chapter, 8,000 words, and the chapter gives the noise of a seven-head word relative to the eleven-head figure.
     - ``dv/unit/fsync`` case ``jump_locked``
   * - FM4
     - The chapter said that rows of the Estimate error table where the rule does not act did not change, while they differ from the earlier table (the first word at LANES = 128 with the channel was 774 / 1473 and is now 909 / 1419).
     - low
     - The earlier table had been measured on an earlier state of the model. The model just before m gives the new figures with the same command, and the chapter says so.
     - ``dv/model/foe_bias.py`` with the stated command, run on the model before and after m for that row

Verify with one miss
--------------------

A single missed head check dropped a framing in VERIFY, and a candidate framing while locked, so a QPSK reacquisition at LANES = 8 came one superframe late whenever one of its checks missed. A framing and a candidate now survive one miss at K up to 7, after which they need K + 1 consecutive matches, and a second miss drops them. A superframe can start in VERIFY after the miss, and a candidate that has missed can switch into VERIFY at its beat S - 2, so that the delayed lock still falls in the first superframe after the hunted one (the State machine, Candidate framing and Superframes sections of the lds_fsync chapter). The changed chapter was then read by a reviewer who had only the requirements and the specification and who worked concrete cases through it. The first row is the fault that led to the change, VM2 to VM6 are the review's findings on the first version of the rule, which needed K matches, or K + 1 with one miss, without asking them to be consecutive, and VM7 was found afterwards.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VM1
     - QPSK at 0.4 dB below the acceptance SNR, S = 256, P = 64, LANES = 8, 62 symbols deleted while locked. The lock is lost, the hunt hits at the next superframe start and verify passes two head checks and misses the third. The framing is dropped, the next hit comes one superframe later, and the first superframe with data starts 1,020 beats after the deletion against a limit of 768.
     - medium
     - The rule with one miss above. Its false-lock rate at the reset values is 5.4e-7 per superframe of hunting at LANES = 128 by the approximation of the False lock section, below one in a million, so no reset value changes.
     - ``dv/unit/fsync`` cases ``verify_miss``, ``verify_abandon`` and ``jump_locked_miss``, ``dv/formal/fsync``, ``lds_fsync_chk``, ``dv/top/top_directed8`` case ``stress_late_qpsk``
   * - VM2
     - K = 4 and the results match, match, miss, match, match, match. The first rule locked here with never more than three matches in a row, against the requirement that the state machine never locks without K consecutive matches.
     - high
     - After its miss a framing or candidate clears its count and needs K + 1 consecutive matches, so every lock ends a run of at least K. The extra match keeps the false-lock factor at 1.05 (a restart to K would give 2, which puts P at 1.03e-6). At K of 8 or more a miss drops the framing, because a verify of up to 2K + 1 checks could then carry the acquisition of lds_foe past four superframes.
     - ``dv/formal/fsync`` (K consecutive matches for every lock), ``test_one_miss_in_verify_starts_the_next_superframe``, ``test_a_miss_at_k_of_eight_drops_the_framing``
   * - VM3
     - LANES = 8, S = 512. A superframe starts in VERIFY and the lock comes at its beat 72. A COMMIT of S_HALF at its beat 20 applied at once, because fsync was not locked, and the active bank, which the framing follows while not locked, changed S within the superframe.
     - medium
     - ``fsync_regs_locked`` is also asserted while a superframe is in progress, so lds_regs holds the commit pending until the next superframe start. A restart of the hunt does not drop a framing in VERIFY.
     - ``test_commit_waits_for_the_end_of_a_superframe_started_in_verify`` on the bit-accurate model. No RTL case commits while a superframe started in VERIFY is in progress.
   * - VM4
     - A commit of K between the miss and the lock could be read against a need latched at the miss or against the current K.
     - low
     - The need is K, or K + 1 after the miss, with K of the active bank at each result, as for every other use of K.
     - ``dv/formal/fsync`` (K free on every cycle). No case changes K during a verify.
   * - VM5
     - At p = 7.1e-3 and LANES = 8 a false candidate switches into VERIFY and replaces a true lock with an excess of three misses about once in 17 days, which costs a reacquisition. The rate was stated for S = 256 only and was missing from this table.
     - low
     - The chapter gives the rate for both S and states its cost. It is the price of keeping the bound from a transmitter change when a head of the new framing misses. Allowing the switch into VERIFY only from HUNT would need the old lock dropped by candidate beat S - 2, which L = 8 does not give.
     - Estimate in the False lock section only. No measurement of this rate was made.
   * - VM7
     - ``top_modes8/load_abandon`` (16-QAM, S = 256, a cut of 1,536 symbols). After the signal returns, a hunt hit on another framing enters VERIFY and misses its first check. With hits ignored in VERIFY, the true hit 70 beats later was lost, the false framing was dropped by its second miss, and the lock came one superframe late, so no superframe from sent superframe 5 on left unerased. This was found by the top-level test after the review, not by the reviewer.
     - medium
     - A hit replaces a framing in VERIFY that has missed, unless it names that framing (State machine section).
     - ``top_modes8/load_abandon``, ``test_hit_on_the_verifying_framing_does_not_restart_it``, ``dv/formal/fsync``
   * - VM6
     - A sentence of the False lock section lost its end, and the interface tied the commit drop of the first superframe after a lock to the lock instead of the start of that superframe.
     - low
     - Both sentences corrected.
     - none needed

Second review of the recovery rules
-----------------------------------

The guard segments, the lock detector, the mixed FOE word and the verify with one miss were changed after their first review, and the changed chapters were read again by a reviewer who had only the requirements and the specification. The rows below are that reviewer's findings and what was done with them after the four changes were merged. The recovery stress figures quoted here are model runs of ``dv/model/recovery_stress.py`` over 403 draws at LANES = 8 (the 98 draws that failed before these changes and 300 others).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-A
     - The interface said that every step is usable from the next pilot when that pilot is strong. A step in segment N - 3 or later is confirmed by fewer than two later pilots, so the tail rule erases the output to the end of the sub-block, and at N = 8 in QPSK only about 60 % of steps are usable from the next pilot.
     - medium
     - The interface states the outcome by the segment of the step, and the usable share as about 0.96 (N - 3)/N in QPSK.
     - ``top_directed8/phase_step`` (one position). A sweep of the step over every segment was not written.
   * - R2-B
     - A step at a pilot symbol was described one segment off.
     - low
     - The interface defines the segment of a step by the first symbol in the new phase.
     - none
   * - R2-C
     - A pilot before a slip turned by noise into the new quarter that still passes with the guard margin leaves the next segment wrong without erasure, and the residual list did not name it.
     - low
     - Named in the interface list with its chance (about 1e-5 per slip at a symbol error rate of 2e-3, 4e-6 at the margins measured at 10.43 dB).
     - none. A model test at the guard margin was not written.
   * - L2-A
     - A QPSK lane that pulls in partway through a segment in the quarter of its opening pilot can leave the segment wrong without a flag, and the band was stated three ways.
     - high
     - The interface refers to the band of the lds_pll chapter. The second criterion proposed by the review (a run of large errors, or a count over the first half of segment 0) was not tried. In the 403 stress draws no QPSK segment was left wrong without erasure, but the chance per pull-in is not given. Open, listed in the README.
     - ``python3 dv/model/recovery_stress.py`` (model only). No directed pull-in case.
   * - L2-B
     - Two 64-QAM stress draws at P = 128 left segment 0 wrong with the lanes in lock.
     - medium
     - With the mixed FOE word these draws and ``top_directed8/stress_steady_64qam`` leave no wrong segment. The cause inside the lane was not traced.
     - ``top_directed8/stress_steady_64qam``
   * - L2-C
     - In 16-QAM at P = 32 and 64 and in 64-QAM the detector is off, and no bound keeps those lanes away from a frequency error near 2^20/P.
     - medium
     - Three 16-QAM draws at P = 64 of the stress landed near the alias after a relock and left wrong segments. Their cause was the refinement around the coarse angle, fixed by AR1, and the three draws and ``top_directed8/stress_alias_16qam`` now leave none. No bound on the start error of a 16-QAM or 64-QAM lane is given, and the residual stays listed in the interface.
     - ``top_directed8/stress_alias_16qam``
   * - L2-D
     - On the detector's own branch the lock flag of the last lane was counted nowhere.
     - low
     - Since the merge lds_xpose_out counts the completed end check of the last lane with its lock flag.
     - ``dv/unit/xpose_pair`` (count of the last lane in every readout), SEG_ERASED readback of ``top_directed8``
   * - L2-E
     - A segment flagged by the detector does not erase the closing pilot and the two slots after it, which the skew FIR reaches.
     - low
     - None. The leak falls on the three slots after a flagged run, and its pilot enters the noise estimate of lds_demap once per run.
     - none
   * - F2-A
     - With the mixed word alone the QPSK stress draws with wrong segments did not get fewer, and draw 1021 went from late to 46 wrong segments.
     - high
     - Together with the lock detector no QPSK draw of the 403 leaves a wrong segment without erasure. About one QPSK lock in eleven at LANES = 8 still starts from a far word and is erased until its lanes pull in.
     - ``python3 dv/model/recovery_stress.py``, ``top_directed8/stress_jump_qpsk`` and ``stress_relock_qpsk``
   * - F2-B
     - No directed case held a far word after a switch.
     - medium
     - ``top_directed8/stress_jump_qpsk`` (draw 1739) and ``stress_relock_qpsk`` (draw 1121) replay such words.
     - those cases
   * - F2-C
     - The largest second word was given as 570 MHz while the stress showed 590 to 780 MHz after a switch.
     - low
     - The lds_pll chapter gives both figures with their sources.
     - none needed
   * - F2-D
     - The limit of ``fsync/jump_locked`` (8,000 words) is exceeded by about one switch word in six.
     - low
     - None. The case checks one draw whose word is 1,370 words off.
     - ``dv/unit/fsync`` case ``jump_locked``
   * - V2-A
     - The reacquisition bound was promised with one miss also at K of 8 or more, where a miss drops the framing.
     - medium
     - The interface and the fsync chapter allow no miss at K of 8 or more.
     - none. No case verifies at K = 8 with a miss.
   * - V2-B
     - "When it reaches the need" could be built as an equality, which stalls the lock after K is lowered during a verify.
     - low
     - The table says "at least", as the RTL compares.
     - none. No case lowers K during a verify.
   * - V2-C
     - The reason given for dropping at K of 8 or more did not bind at K = 8.
     - low
     - The fsync chapter gives the eight heads of a superframe started in VERIFY at LANES = 8 as the reason, and the lds_foe bound from K = 10.
     - none needed

Acquisition reference
---------------------

At LANES = 8 the acquisition refined around the coarse angle of a window of seven to eleven heads, which in 16-QAM at P = 64 passes the gate while lying beyond the alias limit. The acquisition now refines around the mixed word (the Acquisition reference section of the lds_foe chapter). The changed chapter has not been read by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR1
     - 16-QAM at 17.08 dB, S = 256, P = 64, LANES = 8, a framing jump of 1,178 symbols (``top_directed8/stress_alias_16qam``). The window after the switch holds seven heads and its A_c is 8,449 words above the carrier, so the refined word lands 16,384 words (800 MHz) above it. The pilots pass, the lock detector is off in 16-QAM at P = 64, and 18 segments leave wrong without erasure in the bit-accurate model. The same happens to the second word after a first lock (11 heads, 9,265 words).
     - high
     - The acquisition sets c to m and refines around m, whose error was -296 words in this window. Tracking still steps c toward A_c. Of the options weighed, keeping the tracked word across a switch (CF3) does not reach the second word after a first lock, and a 16-QAM lock statistic at P = 64 needs a false rate that the impairment set does not yet allow (LR2).
     - ``top_directed8/stress_alias_16qam``, ``test_acquisition_refines_around_the_mixed_word``. The ``dv/unit/fsync`` reference follows the new rule, but its vectors are the same under either rule, so no unit case tells them apart.

The acquisition reference of AR1 was then read by a reviewer who had only the requirements and the specification, and who checked its figures with a model of the chapter written for the purpose (random pilot bits and its own stand-in for the transmitter skew). Its findings follow. An agreement check of the two references was measured in the bit-accurate model and is not part of the design, because it removed aliased words on one channel and none on another, where it left 12 % of the seven-head windows unrefined.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-A
     - 16-QAM at 17.2 dB, LANES = 8, S = 256, P = 64, the seven-head window after a switch of lds_fsync. In the reviewer's model m lay beyond the alias limit in 41 of 40,000 windows and A_c in 39, in 29 of them m outside while A_c was inside, so the refined word then lands 800 MHz off and the lanes leave wrong segments without erasure, because the lock detector is off in 16-QAM at P = 64.
     - high
     - None built at first. Refining only where both references give the same word cut the aliased words to 12 of 40,000 in the reviewer's model, and from 5 to 1 of 6,300 and from 2 to 2 of 8,400 windows in two channels of the bit-accurate model, the second with the skew bias of the coarse sum at 0.2T (a study run outside the repository). The check was built later in another form (AG1 below).
     - ``top_directed8/stress_alias_16qam`` (one window where A_c lies outside)
   * - AR-B
     - With SHIFT = 0 every tracked update refines around the A_c of its own window, which at seven heads can lie beyond the alias limit as above.
     - high
     - None at first, because SHIFT = 0 is not the reset value and the chapter's gates were set for SHIFT = 4. The agreement check now covers these updates (AG2 below).
     - none
   * - AR-C
     - The chapter gave the slow move of c as the cause of the slow recovery after an aliased word, while c is back inside the limit after one to three updates and it is w that needs about twelve updates to come back within 8,000 words.
     - low
     - The chapter gives both times.
     - none needed
   * - AR-D
     - The Verification section did not name the new reference, and the vectors of ``dv/unit/fsync`` are the same under either rule.
     - low
     - None. Only ``top_directed8/stress_alias_16qam`` tells the two rules apart.
     - ``top_directed8/stress_alias_16qam``

Agreement check
---------------

The agreement check of AR-A was built into the update of lds_foe and both models (the Agreement check section of the lds_foe chapter). Its form differs from the study of AR-A, for the reasons in AG3 to AG5. A reviewer who read only the requirements and the specification then found AG6 to AG8. The chapter as changed for them has not been read again by a reviewer. AG9 to AG11 follow the first failure found without forcing it, in the recovery stress, and have not been reviewed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AG1
     - 16-QAM at 17.2 dB, LANES = 8, S = 256, P = 64, the seven-head window after a switch of lds_fsync (AR-A). m lies beyond the alias limit, the acquisition refines around it, and the word lands 16,384 words (800 MHz) off while the lanes start from it.
     - high
     - A refined word of one window is used only when m lies in the inner half of its alias interval or a second word (A_c, or the current word when that is a refined word) refines to the same word, and the word of A_c is used when the current word confirms it. Otherwise the superframe is erased through ``first_after_lock`` and the word is acquired again.
     - ``test_a_refined_current_word_decides_between_the_two_estimates``, ``test_reference_in_the_inner_half_of_its_interval_passes_alone``. No directed case holds such a window, because m never lay beyond the limit in the runs of the lds_foe chapter. The erasure after a failed check runs in ``top_directed8/alias_fail`` and ``top_lanes128/foe_fail_16qam``, which force the failure.
   * - AG2
     - 16-QAM at 17.17 dB, S = 256, P = 64, LANES = 8, SHIFT = 0 (AR-B). Each tracked update refines around the coarse angle of its own seven heads, and in the bit-accurate model 15 of 1,080 tracked words landed 16,384 words off (the table of the lds_foe chapter). The lane seeds follow ``foe_delta``, so the draws run in full (15 and 45 of ``dv/model/foe_agree.py``) left no segment wrong, but the tracked word itself was wrong for a superframe.
     - medium
     - The current word, refined in the previous update, outvotes the aliased coarse angle, and the update takes the word of m.
     - ``top_directed8/alias_track``, ``test_current_word_outvotes_an_aliased_coarse_angle``
   * - AG3
     - The check of AR-A alone (refine only where m and A_c agree, erase otherwise) fails every update in which m and A_c disagree, 16 of 1,200 on the channel of AG2 and 64 of 600 with a skew of 0.2T, where the coarse angle carries a bias of about 3,800 words. It also fails the window after the switch in ``top_directed8/stress_alias_16qam``, whose coarse angle is 8,449 words off, and with that rule the erased superframe of draw 1519 brings data 781 beats after the jump against 768.
     - high
     - m in the inner half of its interval (phase over P symbols within a quarter turn of F) passes alone, and the current word decides between m and A_c. ``stress_alias_16qam`` keeps its word from m.
     - ``test_reference_in_the_inner_half_of_its_interval_passes_alone``, ``top_directed8/stress_alias_16qam``
   * - AG4
     - A vote of the current word without a condition: at 0.2T skew the first word of a lock, the unrefined coarse angle of some of the same heads, lay on the same alias as the coarse angle of the second window (16,189 and 9,561 words off) and outvoted a correct m (930 words off).
     - high
     - The current word votes only when the last applied update took a refined target.
     - ``test_a_refined_current_word_decides_between_the_two_estimates``
   * - AG5
     - The inner-half rule applied to the reference of the rule, which is A_c in tracking with SHIFT = 0: at a skew of 0.2T, A_c lay 12,444 to 13,460 words off in four of 540 tracked windows, in the inner half of the next interval, and passed an aliased word although m was within 6,539 words.
     - high
     - The inner half is tested on m in both rules, and A_c only confirms or, with the current word, replaces it.
     - ``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --set '{"snr_db": 17.17, "skew": 0.2}'``
   * - AG6
     - 16-QAM, LANES = 8, P = 64, skew 0.2T. A transmitter switch with a new SEED while locked moves the carrier from -8,000 to +8,384 words. The switch kept the refined word -8,000 through the first superframe after lock, and refine(w) at its end lay exactly one alias off. With m off by -8,192 to -4,096 words and A_c more than 8,192 words below the carrier, the first three cases failed and the fourth took refine(A_c), the aliased word, on an unflagged superframe. Every move of 8,192 to 24,576 words (0.4 to 1.2 GHz) at P = 64 puts refine(w) one alias off, about 5 % per such switch in the reviewer's estimate. The chapter did not say whether reset or a hit cleared the flag of a refined word.
     - high (data corruption)
     - The flag V of the second word is cleared at reset and by every hit, a switch of lds_fsync included, and the Word updates section says so. On the switch row of the lds_foe chapter the check still failed none of 270 updates and passed no aliased word, so the change cost no false trigger there.
     - ``test_hit_clears_the_second_word`` (fails on the model without the change), ``python3 dv/model/foe_agree.py foe_switch_16qam --shift 4 --runs 30 --superframes 42``. No directed case moves the carrier at a SEED switch.
   * - AG7
     - A failed check could repeat, so reacquisition had no bound. After a failed check of the second word of a lock the window was cleared, and the next acquisition used the seven heads of the flagged superframe with no refined second word, which fails again with a chance near 0.11 at 0.2T skew (64 of 600 disagreeing updates in the lds_foe chapter). One repeat already misses the three superframes of use case 6.
     - high
     - The window of a failed update is carried over when the flagged superframe has the same S and P and the copy held fewer than 2 LANES heads, and the refined m of the failed update becomes the second word of the next check. With the check of the second word forced to fail in 60 draws at 0.2T skew, the next acquisition held 19 heads and passed in all 60 with no aliased word. The design gives no bound on repeats, so the miss against use case 6 is listed in ``dv/known_issues.txt`` and the README.
     - ``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --runs 60 --superframes 12 --force-fail 1 --set '{"snr_db": 17.17, "skew": 0.2}'``, ``test_failed_check_erases_the_next_superframe_and_acquires_again``, ``top_directed8/alias_fail``
   * - AG8
     - The lds_foe chapter gave ten tracked windows per draw where the rows count one acquisition and nine tracked windows, and 2,670 checked updates where its table sums to 2,686.
     - low
     - Both figures corrected.
     - none
   * - AG9
     - 16-QAM at 16.77 dB, LANES = 8, S = 256, P = 64, 40 symbols deleted while locked (draw 10985, ``top_directed8/stress_agree_16qam``). After the relock m of eleven heads lies 4,863 words (237 MHz) above the offset in the outer half of its interval, A_c refines to the next alias, and the hit has cleared V. The check fails although refine(m) is right, one more superframe is erased, and data enters 991 beats after the deletion against 768 in the directed case. In the bit-accurate model the second word of a lock fails this way in 1, 3 and 6 of 400 draws at 17.17, 15 and 14 dB with a skew of 0.2T, and switch windows in 2 of 540 at 15 dB.
     - high
     - A hit keeps the tracked word of the old lock as v3 when K and V are set, with the SEED copy of K. An acquisition whose check has no other second word takes refine(m) when the SEED is unchanged, v3 lies in the inner half of its own interval and refine(v3) equals refine(m). ``top_directed8/stress_agree_16qam`` then brings data within its limit (Directed recovery cases in the residual error cases chapter). With v3 at the carrier the failures of the second word fall to 0, 1 and 1 of 400 (the remaining two have an aliased m), those of the switch windows to 0, and no aliased word passes.
     - ``top_directed8/stress_agree_16qam`` (fails without the vote, model and RTL), ``test_relock_with_the_same_seed_is_checked_against_the_old_tracked_word``, ``test_relock_vote_needs_the_same_seed_and_an_unmoved_carrier``, ``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --runs 400 --superframes 3 --moves --set '{"snr_db": 15, "skew": 0.2}'``
   * - AG10
     - A carrier that moves at a relock with the same SEED (KW4) leaves v3 off by the move. Taken as a plain second word, v3 after a move of about a whole alias (0.6 to 1.0 GHz at P = 64) lies on the neighbouring alias and confirms refine(A_c) wherever A_c is aliased in that direction, which is how the windows of AG9 fail. In the one failing window of the 17.17 dB run A_c lies 9,170 words above the carrier, and in draw 10985 9,558 words above it.
     - high (data corruption)
     - v3 never confirms A_c, and it votes only from the inner half of its own interval with the far angle of the new window. A v3 moved by about a whole alias can then confirm only an m on its own alias, that is an aliased m that the check would fail without v3. In the move cases of 0.4 to 1.2 GHz (8,192 to 24,576 words in steps of 1,024, both signs, no other second word) 8 of 13,600 pass an aliased word at 15 dB and at 14 dB, all from the one draw with an aliased m, and none at 17.17 dB. The residual is stated in the lds_foe chapter. A move below the alias limit leaves v3 on the right alias and passes no aliased word.
     - ``test_tracked_word_of_the_old_lock_votes_for_m_alone``, ``test_relock_vote_needs_the_same_seed_and_an_unmoved_carrier``, ``--moves`` of ``dv/model/foe_agree.py``. No directed case moves the carrier at a 16-QAM relock.
   * - AG11
     - AG7 left the repeats of a failed check unbounded, so no reacquisition time held after a failure.
     - high
     - A flag E, set by a failed update and cleared by every other applied update and by a hit, stops the next check from failing: where no case passes it takes refine(m), which after a carried window is the m of 18 or 19 heads. A failure therefore costs exactly one superframe. In 460 draws with the second word forced to fail (60 at 17.17 dB, 200 at 15 dB and 200 at 14 dB, skew 0.2T) the carried check passed on its own every time, so E never acted.
     - ``top_directed8/alias_retry`` (votes of the carried check refused, model and RTL), ``test_check_right_after_a_failure_takes_m``

Restart of a lost lane
----------------------

At LANES = 8 a QPSK acquisition word from seven to twelve heads without refinement can be 12,000 to 16,000 words off. The lanes of the superframes after it never pull in, because each seed follows the lane's own sample, and the lock detector erases their segments until tracking has moved the word close enough.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RL1
     - Recovery stress at LANES = 8, QPSK draws 1021 (a deletion, no data afterwards), 5359 (a commit of M, 768 beats against a limit of 768), 5514 (a framing jump, 908.5 beats against 768) and 5790 (a seed commit, 1,024 beats against 768).
     - high
     - A lane whose lock detector flagged every segment before the last restarts the next superframe from ``256 win``, the target of the FOE update of that superframe less its word, which lds_foe supplies on ``foe_pll_window``. In the bit-accurate model 5359, 5514 and 5790 reach data within the limit, and 1021 reaches data after 843.9 beats, still beyond its limit of 768.
     - ``test_lost_lane_restarts_from_the_window``, ``test_lanes_that_do_not_track_are_erased`` (draw 1021 brings data), ``dv/unit/pll_lane`` case ``lock_qpsk`` (five lane starts from the window), ``python3 dv/model/recovery_stress.py --first N --count 1`` for the four draws. No unit case checks ``foe_pll_window`` against the model, and draw 1021 stays late.

Departed lanes
--------------

In 64-QAM, and in 16-QAM below P = 128, the lock detector is off, and a lane that does not track can leave its last segment wrong with every pilot passing and the end check inside its bound. A lane whose integrator sample departs from the centre of its lane group now restarts from that centre, and its last segment is erased when the departure repeats, is far or leaves no majority in the group (Departed lanes in the Integrator seed section of the lds_pll chapter). The changed chapter was then read by a reviewer who had only the requirements and the specification, and who worked concrete cases through it. The first row is the fault that led to the change, and rows DL2 to DL4 are findings of that review. The fixes of DL2 and DL3 changed the centre from the mean to the median and the erasure from every departure to the three cases of the chapter. Rows DL6 to DL15 come from a second independent reading of the specification against the requirements, after those fixes. The fixes of DL6 and DL7 added a restart bound inside the pull-in and the restart of a group with half its lanes off from the FOE target. Rows DL16 to DL18 record the measurement of the flags against the data they erase, the gains at which the check runs, and the measured chance of the residual of DL11.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DL1
     - 64-QAM at 25.08 dB, S = 512, P = 32, LANES = 8, a foreign seed for one superframe (``top_directed8/stress_drift_64qam``, draw 5571 of the recovery stress). After the relock lane 3 of X seeds itself 47 MHz below the other lanes, turns by more than a quarter, and the BPS takes a wrong test phase after the last in-body pilot, so segment 15 of sub-block 3 leaves 35 degrees off with 62 of 186 bits wrong and no erasure. Draw 2328 (64-QAM, P = 128) leaves a segment wrong the same way, with lanes up to 150 MHz from their mean for ten superframes. A tighter end bound would fail 1.6e-3 to 2e-2 of the good last segments.
     - high
     - Superseded by DL2 (the median replaces the mean) and DL3 (a first departure no longer erases). In 16-QAM and 64-QAM a lane whose sample at S - 16 lies more than 37.5 MHz from the mean of its group of up to 16 lanes has its last segment flagged and starts the next superframe from the group mean. Of the criteria weighed, this one reuses the nodes of the seed adder tree and needs no divide. The sample alone cannot separate a lane that will turn from a noisy lane in lock, so the rule also erases the last segment of 4.4e-4 of the sub-blocks of clean 64-QAM traffic at 25.58 dB (6 of 13,632 in the bit-accurate model), which is listed in the README. In the bit-accurate model both draws leave no wrong segment with the rule, and in ``top_lanes128`` the RTL passes with BER ratios of 1.072 for ``accept16`` (8,796 errors on 8,203,380 counted bits) and 1.056 for ``accept64`` (6,418 errors on the 3,072,132 bits counted before the change).
     - ``top_directed8/stress_drift_64qam``, ``dv/unit/pll_lane`` cases ``drift_qam64`` and ``drift_qam16``, cover points ``departed_erase`` and ``departed_restart``, ``python3 dv/model/lock_detect.py --departures`` (draws 5571 and 2328 and the false departures)
   * - DL2
     - LANES = 8, 64-QAM, lanes 0 to 2 of X at 2,200 words (107 MHz) and lanes 3 to 7 at 0. The group mean is 825 words, so lanes 0 to 2 lie 1,375 words and lanes 3 to 7 lie 825 words (211,200, beyond 196,608) from it, and all eight depart. Five good last segments are erased, and every lane restarts 825 words (40.3 MHz) off, beyond the 64-QAM pull-in of about 35 MHz. The next superframe then holds a group that is off as a whole, which the rule never sees.
     - high
     - The centre of a group is the median of its samples, the mean of the two middle ones, and every last segment of a group is erased when G/2 or more of its lanes depart. In the example the median is 0, lanes 0 to 2 depart and restart from 0, and lanes 3 to 7 keep their seeds and segments. The median stays with any majority of the group, and a group without a majority inside the bound is erased whole, because its lanes that did not depart may be off too. Its departed lanes still restart from the median. A first rule that kept the own seed of every departed lane of a group in which G/2 or more lanes depart was not taken, because draw 2328 of the recovery stress then left the last segment of lane 7 of X wrong without erasure in superframe 9, where the restarts are what draw the lanes together. With the median, draws 2328 and 5571 leave no wrong segment in the bit-accurate model. The median costs 120 compares of 26-bit samples with a flop each, 16 population counts and two 16-way selects per group of 16 lanes, and moves the departure bits to 5 cycles after the sample at every LANES.
     - ``dv/unit/pll_lane`` case ``drift_group_qam64`` (three lanes of X 2,400 words off, six lanes of Y split 1,000 words either side), ``test_departure_from_the_group_median``, ``test_departed_lanes_are_erased_and_restarted`` (draws 5571 and 2328), ``top_directed8/stress_drift_64qam``
   * - DL3
     - In 64-QAM the rule erases the last segment of about 4.4e-4 of the sub-blocks of clean traffic, above the 1e-4 per sub-block that the slip chapter allows for false end checks. The bound was measured at KI = 10 and 11 only, while KI is a field of the superframe configuration, and a smaller KI spreads the samples (15 of 16 lanes departed in one superframe of the ``qam16`` unit case at KI = 6). Measured again over 31,680 sub-blocks at LANES = 8 (30 seed sets at every P), the group mean would have erased about 3.1e-3 of them (98).
     - medium
     - A first departure restarts the lane without erasing its last segment. The segment is erased when the lane also departed in the superframe before, when it departs beyond ``DRIFT_ERASE`` (75 MHz), or when G/2 or more lanes of its group depart. On clean traffic a lane in lock is nearly always back in its group at the next sample, so the restart costs no erasure there. Over the same sub-blocks the rule restarts 130 lanes and erases 14 last segments (4.4e-4), 1 at P = 32 and 64 together and 13 at P = 128, 11 of them in the first three superframes after the lock, so 3 in 31,680 (9.5e-5) outside that pull-in. In 16-QAM at 17.17 dB no lane departed at P = 32 and 64 in 14,080 sub-blocks, and at P = 128 the check added 3 flags in 7,040 to those of the lock detector. The flags in the pull-in after a lock are counted apart from the end-check rate. The rate at KI other than 10 and 11 is still not measured, and no bound for other KI has been set.
     - ``python3 dv/model/lock_detect.py --departures --rates`` (the rates of the lds_pll chapter), ``dv/unit/pll_lane`` cases ``drift_qam64`` (a repeated departure), ``drift_qam16`` and ``drift_group_qam64`` (far and group erasures). No test runs the rule at other KI.
   * - DL4
     - A lane that departs by d moves its group mean by d/G, so at G = 8 a lane is caught only when it lies more than 768 x 8/7 words (42.9 MHz) from its seven neighbours, and at G = 16 more than 40.0 MHz from its fifteen. A 64-QAM lane 35 to 42.9 MHz off is beyond the pull-in, is not flagged, and can leave its last segment wrong.
     - medium
     - With the median of DL2 a lane moves the centre by at most half the gap between the two middle samples, so it restarts when it lies about 37.5 MHz from the other lanes at every G. The band from the pull-in of about 35 MHz to that bound remains and is listed as a residual in the interface chapter. Since DL3 a first departure below 75 MHz no longer erases the last segment of its own superframe. That segment is wrong only when the lane turned within it, while the wrong segments of DL1 lie in the superframe after a far-off start, which the restart prevents. In draw 2328 six first departures of 38 to 67 MHz restarted without erasure and left no wrong segment, and draws 10000 to 10059 of the recovery stress pass with the rule.
     - ``python3 dv/model/lock_detect.py --departures --first 2328 --count 1``, ``FIRST=10000 COUNT=60 LANES=8 scripts/stress.sh``. No directed test holds a lane that turns within the superframe of its first departure.
   * - DL5
     - The agreement check of the lds_foe chapter and the departure check were written apart, and both changed the erasure list and the residual text of the interface chapter. A merge that kept one side would have dropped the other cause of an erased superframe or segment.
     - low
     - The erasure list names both causes of ``first_after_lock`` (a lock and a failed agreement check) and the departure of a lane as its own item, and both residual paragraphs are kept.
     - Every case of ``dv/top/top_directed8``, which compares every flag with the bit-accurate model that carries both rules.
   * - DL6
     - When about half a group is off together, the median falls between the two clusters. With lanes 0 to 3 of eight at 360,000 and lanes 4 to 7 at 0, R is 180,000 and no lane departs, so the off lanes are never caught while the clusters lie less than 75 MHz apart. Beyond 75 MHz (lanes 0 to 3 at 700,000) every lane departs and restarts from R = 350,000, about 67 MHz from both clusters and beyond the 64-QAM pull-in.
     - high
     - When G/2 or more lanes of a group restart (by the bound of DL7), the restarting lanes start from ``256 win``, the FOE target from which a lost lane restarts, instead of the median. With the restart bound of 25 MHz this covers two clusters more than 50 MHz apart. Below 50 MHz apart no lane of such a group restarts, and up to 75 MHz no last segment is erased, which stays a residual in the interface chapter and the README. Draws 2328 and 5571 of the recovery stress still leave no wrong segment and none is late.
     - ``dv/unit/pll_lane`` case ``drift_group_qam64`` (the six split lanes of Y restart from the window), ``test_far_lane_restarts_from_the_median_or_the_window``, ``test_restart_bound_lies_inside_the_departure_bound``, ``FIRST=2328 COUNT=1 LANES=8 scripts/stress.sh`` and ``FIRST=5571``.
   * - DL7
     - Restart and erasure share ``DRIFT_BOUND``. A 64-QAM lane that starts 35 to 37.5 MHz off is never restarted, and a lane far off whose previous sample stayed inside the bound by noise or by the bias of the median departs for the first time when it already turns, so its last segment is not erased.
     - high
     - A lane restarts when it lies more than ``DRIFT_RESTART = 131072`` (512 words, 25 MHz) from its median, inside the pull-in, because a restart from the median of lanes in lock costs a lane in lock nothing. ``DRIFT_BOUND`` and ``DRIFT_ERASE`` stay for the erasure. The restarts on clean traffic are counted in the lds_pll chapter. Lanes off together still raise the restart distance (DL8).
     - ``test_restart_bound_lies_inside_the_departure_bound``, ``dv/unit/pll_lane`` cases ``drift_qam16`` (a lane that restarts without departing) and ``drift_group_qam64``, ``top_directed8/stress_drift_64qam``.
   * - DL8
     - The chapter stated the bound of 37.5 MHz for any lane. It holds for one lane off only. Lanes off together in the same direction move the median toward them through the spread of the lanes in lock.
     - medium
     - The Departed lanes section and the interface residual give the calculated distances from which m lanes off together depart, with Gaussian samples of 9.5 MHz rms in lock: about 38, 40, 45 and 49 MHz for m = 1, 3, 6 and 7 at G = 16, about 39, 42 and 45 MHz for m = 1 to 3 at G = 8, and 75 MHz without noise at m = G/2. The residual band is widened to match.
     - Calculation only. No test holds several lanes off by less than these distances.
   * - DL9
     - The false erasures of the check, 14 in 31,680 sub-blocks of 64-QAM (4.4e-4) and 3 in 7,040 of 16-QAM at P = 128 (4.3e-4), exceed the 1e-4 per sub-block that the slip chapter allows for false end checks. The figure of 9.5e-5 left out the superframes of the pull-in after a lock, for which the slip chapter makes no exception, and three events cannot show a rate below 1e-4.
     - medium
     - The rates are stated with exact Poisson 95 % intervals (64-QAM 2.4e-4 to 7.4e-4, 16-QAM at P = 128 8.8e-5 to 1.2e-3) as a miss of the allowance in the lds_pll chapter, the interface residuals and the README. The superframes of the pull-in are counted. The rule is not changed.
     - ``python3 dv/model/lock_detect.py --departures --rates`` (the counts of the lds_pll chapter).
   * - DL10
     - The bounds were set at KI = 10 and 11 only, while KI is a field of the PLL register, and the chapter did not say which KI the check supports.
     - medium
     - The check is specified in 16-QAM and 64-QAM at KI = 10 and 11 only. At other KI it runs with the same bounds, and its false restarts and erasures and the lanes it catches are not specified (lds_pll chapter, interface residuals and README).
     - None at other KI, as in DL3.
   * - DL11
     - A lane that turns within the superframe of its first departure below 75 MHz leaves its last segment wrong without erasure, and neither a rate nor a test covers it.
     - medium
     - Listed as a residual against use case 6 in the lds_pll chapter, the interface residuals and the README. Its rate was not measured.
     - None.
   * - DL12
     - The chapter said that the flags of the last segment were registered one cycle after the departure bits, which reads as the lock flag itself, while the lock flag is written 19 cycles after the sample.
     - low
     - The text now reads that a per-lane erase bit, registered 6 cycles after the sample, is ORed into the lock flag of segment N - 1 when that flag is written with symbol S - 1, 19 cycles after the sample, which is what ``lds_pll_seed`` and ``lds_pll_lane`` do.
     - ``dv/unit/pll_lane`` case ``drift_group_qam64`` and ``top_directed8/stress_drift_64qam`` compare the flags with the bit-accurate model.
   * - DL13
     - The widths of ``v[G/2 - 1] + v[G/2]`` and ``g[k] - R[k]`` were not given, and the far test was written as a departure by more than ``DRIFT_ERASE``.
     - low
     - Both are formed in 27 bits and cannot wrap, and the far test reads ``|g[k] - R[k]| > 393216``, as the departure test reads ``|g[k] - R[k]| > 196608``.
     - ``dv/unit/pll_lane`` case ``drift_group_qam64`` (far departures against the model).
   * - DL14
     - The median of G/2 - 1 and G/2 is undefined for G of 1 or 2, and the chapter did not bound LANES.
     - low
     - lds_pll is built only for LANES a power of two of at least 8, and the elaboration of ``lds_pll_seed`` stops otherwise, so G is 8 or 16.
     - Elaboration check in ``lds_pll_seed``.
   * - DL15
     - Wording. The interface named the superframe before as "the one before" and the lds_pll chapter as the one the lanes processed before. The overview said "half its group" where the rule is half or more. The chapters did not say that a loss of lock leaves the departure bits, and DL1 still stated the rule with the mean.
     - low
     - Both chapters name the superframe that the lanes processed before, the overview and the README say half or more of its group, the Departed lanes section says that neither a loss of lock nor ``hdr.first_after_lock`` clears a departure bit, and DL1 is marked superseded.
     - Reviewed text only.
   * - DL16
     - KI below 10 in a 16-QAM or 64-QAM superframe. The samples of lanes in lock spread 20.5 MHz rms at KI 9 and 76 MHz at KI 8 in 64-QAM, against 10.2 MHz at KI 10, so the check restarts lanes in lock and flags right last segments, 12 of 1,056 sub-blocks at KI 9 and 602 of 1,056 at KI 8 (64-QAM, P = 128), and 80 of 1,056 at KI 8 in 16-QAM at P = 64.
     - medium
     - The check runs only at KI of at least ``DRIFT_KI_MIN`` = 10, taken with the format at the sample, and no lane departs, restarts or is flagged below it. Bounds scaled with the spread would lie beyond the 64-QAM pull-in. The register description and the interface residuals ask software to keep KI at 10 or more in 16-QAM and 64-QAM. At KI 12 and 14 no lane departed. Supersedes the fix of DL10.
     - ``test_departure_check_is_off_below_ki_10``, ``dv/unit/pll_lane`` case ``qam16`` (its superframe at KI 6 departs lanes without the rule, which changes its expected outputs), ``python3 dv/model/lock_detect.py --departures --audit --ki K``
   * - DL17
     - The rates of DL3 and DL9 count flags, not false erasures. An erased slot carries zero LLRs, so whether a flagged segment held right data was never judged.
     - medium
     - ``lock_detect.py --departures --audit`` judges every last segment on the hard decisions of the demapper input and counts a flag as false only on a segment with at most a quarter of its bits wrong. At KI 10 with the impairment set, over 72,960 sub-blocks at LANES = 8 and 128, 15 flags erased right segments (2.1e-4, 95 % interval 1.2e-4 to 3.4e-4) and one a wrong segment, 13 of the 15 in the second to fourth superframe after a lock (9 from the group rule, 5 from the far rule, 1 repeated) and 2 in the 57,984 sub-blocks from the fifth on (3.4e-5). LANES = 128 gave none in 30,720. Rules evaluated on the same samples either keep more than 1e-4 or leave the one wrong segment without erasure, so the rule is unchanged and the rate stays a miss of the allowance in the lds_pll chapter, the interface residuals and the README. Supersedes the fix of DL9.
     - ``python3 dv/model/lock_detect.py --departures --audit`` (the Judged flags section of the lds_pll chapter)
   * - DL18
     - The residual of DL11, a lane that turns within the superframe of a first departure below 75 MHz, had no rate.
     - medium
     - Measured, not closed. On the clean channels of DL17 and in 40 recovery stress draws in 16-QAM and 64-QAM, 230 first departures left no wrong last segment, below 1.6e-2 per first departure and 4.6e-5 per lane and superframe at 95 %, which cannot show one in a million per event. A flag at every first departure would add 2.3e-3 per sub-block on clean traffic, and no other signal in lds_pll separates the lanes. The residual stays listed with these bounds. Supersedes the fix of DL11.
     - ``python3 dv/model/lock_detect.py --departures --audit`` on the clean channels and ``--first N --count 1`` on the 40 stress draws of the lds_pll chapter. Draw 11268 of the recovery stress at LANES = 128 later left one such segment, now the directed case ``top_lanes128/stress_depart_64qam``, which passes because the 64-QAM end bound of row LP2 erases that segment.

Loose 64-QAM pilots
-------------------

In 64-QAM the lock detector is off, the departure check judges only the last segment and only beyond its bounds, and a lane that stops tracking drifts while its pilots still pass in one quarter. lds_slip now takes a 64-QAM pilot turned by about 12.4 degrees or more as failed in its segment rule and fails the 64-QAM end check from 7/64 turn (Loose pilots and End check in the lds_slip chapter). The rows record the failing cases and the cost. LP5 to LP7 come from a reader who had only the requirements and the specification and ran the bit-accurate model of the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LP1
     - LANES = 128, 64-QAM at 25.58 dB with the impairment set, S = 512, P = 64, KP 5, KI 11, joint mode, M 48, ``BPS.NARROW``. The PLL lane of sub-block 37 of X drifts 20 to 40 degrees from the carrier over the sub-block while its phase errors stay those of a lane in lock. The BPS holds its outermost test phase from symbol 256 on, and segment 7 leaves with 100 of its 378 data bits wrong, its opening pilot 14 degrees off and its end sum -54, inside 1/8 turn. Three seed sets of eight superframes left 7 such segments in the bit-accurate model, in segments 3 to 7 of their sub-blocks.
     - high
     - A passing 64-QAM pilot is loose when the magnitudes of the components of its chosen candidate differ by 48 lsb or more, and the segment rule takes it as failed. The 64-QAM end check fails for 56 <= e < 456. Counts of phase errors beyond wider bounds and runs of large errors did not separate the drifting lanes, and a flag on the BPS test phase at its edge erased 1 % to 2 % of the segments of the channel. The rules cost two magnitude differences with their compares per pilot, three flops per lane and polarization and a second pair of end bounds. 0.11 % to 0.16 % more segments are erased on this channel.
     - ``top_lanes128/track_64qam`` (fails without the rule in the model), ``dv/unit/slip`` cases ``loose_pilot`` and ``end_check``, ``test_loose_64qam_pilot_erases_both_segments_and_keeps_the_rules_that_use_passing_pilots``, ``test_end_check_examples_64qam``, ``python3 dv/model/lock_detect.py --tight``
   * - LP2
     - Draw 11268 of the recovery stress at LANES = 128 (``top_lanes128/stress_depart_64qam``). After a first departure of 42 MHz the BPS unwrap of lane 90 of Y falls back after the last in-body pilot, and segment 15 leaves with 74 of 186 bits wrong and an end sum of exactly -64 (448), which passes the bound of 1/8 turn.
     - high
     - The 64-QAM end bound of LP1. The residual of DL18 remains for lanes whose last symbol stays within 7/64 turn.
     - ``top_lanes128/stress_depart_64qam``
   * - LP3
     - Draw 11209 of the recovery stress at LANES = 128 (``top_lanes128/stress_resize_64qam``). After a commit that doubles S, the lanes start from their last samples plus one period of trend although two to three periods have passed, 38 to 56 MHz off. Segment 9 of sub-block 107 of X lies between two pilots that pass in turn 0 and are turned by 16 and 18 degrees.
     - medium
     - The loose pilots of LP1 erase the segment, and 67 more segments of the run than before. Open: the seed still misses the periods that passed, and a trend added once per elapsed period, which mended the draw in a scratch model, was not built.
     - ``top_lanes128/stress_resize_64qam``
   * - LP4
     - The loose pilots and the 64-QAM end bound also erase segments that hold at most a quarter of their bits wrong, and no rate per sub-block is known for them on clean traffic.
     - medium
     - Measured, not closed. On the channel with the reset registers at LANES = 128 they erased 4 more of 24,576 segments, and at LANES = 8 (``erasure_causes.py --format 64qam --snr 25.58``, seeds 11 and 101) 6 more of 15,104 from 3 loose pilots in 944 sub-blocks, about 3e-3 per sub-block. No 64-QAM end sum reached the new bound there. That is 0.04 % of the segments, but it would not meet the 1e-4 per sub-block allowed for false end checks if that allowance were applied to the pilot rules. A higher bound leaves the wrong segments of LP1 whose pilots lie 49 to 53 lsb apart. 16-QAM and QPSK are unchanged.
     - ``python3 dv/model/lock_detect.py --tight``, ``python3 dv/model/erasure_causes.py``
   * - LP5
     - A 64-QAM end sum e' of 448 in sub-block LANES - 1. The lds_xpose_out chapter completed the end check of the last lane with 64 <= e' < 448 in every format, while the slip chapter and the model use 56 <= e' < 456 in 64-QAM.
     - medium
     - Text: the lds_xpose_out chapter gives the 64-QAM bounds.
     - ``dv/unit/xpose_pair`` (targets 55, 56, 455 and 456)
   * - LP6
     - 64-QAM at 25.58 dB with the impairment set, LANES = 8, S = 512, P = 64, seeds 11, 101, 201, 301, 401 and 501 of 62 superframes. An end sum from 1/16 to 7/64 turn passes the end check while its last segment leaves degraded. With the reset registers (``--format 64qam`` and ``top_dir_accept_64qam``, 11,328 sub-blocks) 26 such segments left without erasure, 9 of them with 8 to 75 of 378 bits wrong (seed 401, superframe 34, X, lane 2: e = 49 and 75 bits). With the acceptance registers (``top128_track_64qam`` at LANES = 8, 5,664 sub-blocks) one left with 129 bits wrong (seed 401, superframe 20, Y, lane 0: e = 35), a wrong segment without erasure. Over 322 seeds of that case 30 last segments left wrong in 295,219 completed end checks whose last segment no rule erases (1.0e-4 per sub-block), with 95 to 133 bits wrong, and none with the reset registers (84,683 checks) or in seven other 64-QAM cases of ``dv/tests/cases``.
     - high
     - The 7/64 bound stays, and the wrong last segments are now erased by the drift rule of the slip chapter, which judges the last segment from the last in-body pilot to symbol S - 1 as it judges the others. These segments come from lanes that drift beyond the test phases of ``BPS.NARROW``, whose BPS angle walks 46/512 to 62/512 turn inside the segment, beyond the walk bound of 32/512 with NARROW set. A drifting last segment is erased alone, without the guard segment and the other slots of a failed end check, so the end check and its rate of false checks are unchanged. The segment of seed 401 (superframe 20, Y, lane 0) is erased, and 25 more segments of that run, 19 of them with under 2 % of their bits wrong. The bounds on d and the lean of the last pilot were not built. Open: 2 false end checks of the 7/64 bound itself in the 16,992 sub-blocks of the three runs in the 64-QAM end check table of the lds_slip chapter (1.2e-4, 95 % interval 1.4e-5 to 4.3e-4), which do not show that bound within the allowance.
     - ``python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 8 --set '{"superframes": 62}' --case-seeds 401``, ``python3 dv/model/erasure_causes.py CASE --snr 25.58 --superframes 62 --seed SEED --end-table`` and ``--drift-table`` (End check in the lds_slip chapter, table below), ``test_end_table_bins_and_the_checks_a_bound_of_a_sixteenth_turn_would_add``, ``test_drift_bounds_need_d_and_the_lean_on_one_side_inside_the_end_bound``, ``top_lanes128/track_draw28_64qam`` (a wrong last segment at LANES = 128)
   * - LP7
     - The interface chapter gave 2 of 1,416 64-QAM sub-blocks as not clean, from runs before the loose pilots. A loose pilot is a segment erasure, so it makes its lane unclean for the lane before it, and at 3 loose pilots in 944 sub-blocks the share is about three times that.
     - low
     - Text: the interface chapter gives the share measured with the loose pilots.
     - Not covered

The drift bounds of LP6 were measured on superframes 1 to 59 of runs of 62 superframes at LANES = 8 and 25.58 dB with ``python3 dv/model/erasure_causes.py CASE --lanes 8 --snr 25.58 --superframes 62 --seed SEED --drift-table``, which counts the completed end checks whose last segment no rule erases. A false end check fails a last segment with fewer than 2 % of its bits wrong, a degraded one holds 2 % to a quarter, and a wrong one more than a quarter. The pairs were chosen on the seeds up to 141 with the acceptance registers and up to 25 with the reset registers, and the other rows were run with the pairs fixed.

.. list-table:: Drift bounds on 64-QAM end checks, LANES = 8, 25.58 dB, impairment set
   :header-rows: 1
   :widths: 34 11 9 23 23

   * - CASE and seeds
     - End checks
     - Wrong
     - 42 and 50: erased, false, degraded
     - 38 and 40: erased, false, degraded
   * - ``top128_track_64qam``, acceptance registers, seeds 11, 101, 201, 301, 401, 501 and 2 to 41
     - 41,127
     - 5
     - 5, 0, 31
     - 5, 6, 48
   * - the same, seeds 42 to 141
     - 90,912
     - 9
     - 8, 0, 56
     - 9, 7, 110
   * - the same, seeds 142 to 241
     - 90,861
     - 10
     - 9, 1, 48
     - 10, 19, 108
   * - the same, seeds 242 to 321
     - 72,319
     - 6
     - 6, 1, 72
     - 6, 13, 113
   * - ``top_dir_accept_64qam`` and ``--format 64qam``, reset registers, seeds 11, 101, 201, 301, 401, 501 and 2 to 25
     - 54,576
     - 0
     - 0, 0, 6
     - 0, 2, 9
   * - the same, seeds 26 to 41
     - 30,107
     - 0
     - 0, 2, 0
     - 0, 3, 0
   * - ``top_dir_stress_drift_64qam``, ``top_dir_stress_foreign_64qam``, ``top_dir_stress_steady_64qam``, ``top_dir_stress_track_64qam``, ``top128_stress_resize_64qam``, ``top_dir_range_kp5_64qam`` and ``top_dir_range_ki12_64qam`` at their own SNR and superframes, their own seeds and seed 1007
     - 1,242
     - 0
     - 0, 0, 0
     - 0, 0, 0

On the rows run with the pairs fixed, the pair of 42 and 50 erased 15 of the 16 wrong segments and added 4 false end checks in 193,287 checks (2.1e-5 per sub-block, 95 % interval 5.6e-6 to 5.3e-5), within the allowance. The two wrong segments that it leaves over all rows held 99 and 95 of 378 bits wrong (seed 135, superframe 58, Y, lane 1: d 45, e 22, lean 18, and seed 153, superframe 52, X, lane 3: d 38, e 21, lean 37). The pair of 38 and 40 erased every wrong segment but added 35 false end checks on the same rows (1.8e-4, 95 % interval 1.3e-4 to 2.5e-4), above the allowance. ``top128_stress_depart_64qam`` does not run at LANES = 8, and ``top_dir_stress_trend_64qam`` starts in another format.

Turns without a clean next lane
-------------------------------

After a QPSK symbol shift the tail rule could take random pilot turns for a slip, and only a head check that matched by chance kept the turned segments from leaving without erasure. A change of turn now needs the next lane to be clean, in every format (Turns without a clean next lane in the lds_xpose_out chapter). UT1 records the fault and the first fix. UT2 to UT9 come from an independent reading of the specification, which worked cases through the rule from the requirements and the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UT1
     - QPSK at 10.43 dB, S = 512, P = 64, a deletion or insertion of 1 to 64 symbols inside a sub-block. The in-body pilots after the shift read data and pass with one turn other than the head's, which the tail rule accepts as a slip, and the head check of the next sub-block matches by chance. The turned segments leave without erasure in 166 of 300,000 shifts (5.5e-4) of ``python3 dv/model/shift_residual.py``, far above one in a million per event. Erasing a lane from its first change of turn when segment 0 of the next lane was erased still left 1.7e-5.
     - high
     - In QPSK every segment after the first change of turn of a lane and polarization is erased unless the clean bit of the next lane is set, and always in the last lane. The shift leaves the next lane wholly shifted, which is clean with a chance of (13/64 4^-(N-1))^2, 1.5e-10 at N = 8. In the same 300,000 shifts no turned segment leaves without erasure and no next lane is clean. A real slip loses the rest of its sub-block when its next lane is not clean (share in the interface chapter) or it lies in the last lane. UT3 extends the rule to every format. The residual of a sub-block wholly after a shift, whose lane starts on a wrong quarter without any change of turn, is not changed (interface chapter).
     - ``top_directed8/shift_turn_qpsk`` (its segment check fails in the model without this rule, the miss count of row FP1 and the erasure of shifted lanes of row SL1, each of which erases the turned segments alone), ``dv/unit/xpose_pair`` (random turns, cuts and erase bits in every format against the testbench's own reference, with confirmed and unconfirmed QPSK turns), ``test_turns_before_an_unclean_lane_are_erased_from_the_new_turn_on``, ``python3 dv/model/shift_residual.py --shifts 50000 --seed N`` for N = 1 to 6, ``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`` for the cost.
   * - UT2
     - The flag rule said that the turn "changes between two segments before s". Read strictly, a change between segments u and u + 1 erases only from segment u + 2, so the first segment of the new turn would leave without the flag, and whether a turn of segment 0 other than 0 counts as a change from an earlier turn was not stated.
     - high
     - The rule now reads T_u != T_(u+1) for some u with 0 <= u < s, which is what ``turned_o2`` in the RTL, ``turns_before_unclean`` in both models and the pair testbench compute, so the erasure starts at segment u + 1. The turn of segment 0 is never compared with an earlier one, so a lane turned from segment 0 on erases nothing by this rule.
     - ``test_turns_before_an_unclean_lane_are_erased_from_the_new_turn_on`` (segment 3 is the first erased, a lane with turn 2 from segment 0 erases nothing), ``dv/unit/xpose_pair`` against the testbench's own reference, ``top_directed8/slip_last_lane``.
   * - UT3
     - The chapter kept the rule off in 16-QAM and 64-QAM because most shifted pilots fail there. A shift of exactly P (inside the stress range of 1 to 64 symbols at P = 32 and 64) puts displaced pilots under every in-body pilot, and they pass with random turns. At S = 512, P = 64 and the acceptance SNRs a shift of 64 left turned segments without erasure in 16 of 50,000 16-QAM shifts (3.2e-4) and 13 of 50,000 64-QAM shifts (2.6e-4), about 5e-6 per random shift (``python3 dv/model/shift_residual.py --format FORMAT --length 64 --shifts 50000 --seed 3``).
     - high
     - The rule applies in every format, in ``lds_xpose_out``, both models, the pair testbench and the specification. The same runs leave no turned segment without erasure, and the next sub-block was clean in none of them. On traffic without events the rule erased no segment beyond the other rules at 17.17 dB in 16-QAM and 25.58 dB in 64-QAM, where 0.21 % and 0.14 % of the sub-blocks were not clean (``python3 dv/model/erasure_causes.py --superframes 62 --format FORMAT --snr SNR --seed SEED``, SEED 11, 101 and 201).
     - ``dv/unit/xpose_pair`` (the rule in every format), ``top_directed8`` (``slip_last_lane``, ``slip_unclean_next``, both 16-QAM, and ``stress_foreign_64qam``, whose turned segment after a foreign seed is now erased and which passes), ``test_a_step_without_a_clean_next_lane_is_erased_to_the_end_of_its_sub_block``, the ``shift_residual.py`` and ``erasure_causes.py`` runs above.
   * - UT4
     - "A change of turn stands only when" could be read as reverting the turn, while the slot value table keeps applying it.
     - medium
     - The chapter states that the turn is still applied to every slot and that the rule only adds the erasure flag. The design was not changed.
     - ``dv/unit/xpose_pair``, which checks every slot value against the turn of its segment whatever its flag.
   * - UT5
     - Slots that a shift moved and left in the right quarter leave without erasure when the head check of the next sub-block matches by chance and the pilots around them pass with the old turn. The interface chapter said such a slot is not counted as wrong, which conflicts with use case 6, and gave no rate. Measured per random shift inside a sub-block: 9.5e-3 in QPSK, 3.9e-3 in 16-QAM and 3.4e-3 in 64-QAM (``python3 dv/model/shift_residual.py --format FORMAT --shifts 50000``).
     - medium
     - None in the design. The rates are given in the residual tables of the interface chapter and in the README known issues as an open data-corruption residual, far above one in a million per shift.
     - ``shift_residual.py`` (segments with moved symbols), no test.
   * - UT6
     - Use case 4 asks a step corrected within P symbols, but a step in the last sub-block of a superframe or before a sub-block that is not clean is erased to the end of its sub-block instead, and the test plan did not say where the directed steps lie.
     - medium
     - The interface chapter states which steps are erased instead of corrected. The test plan states that ``phase_step`` lies in sub-block 3, whose next sub-block is clean, and two directed cases cover the other two places.
     - ``top_directed8/slip_last_lane`` (step in sub-block 7), ``top_directed8/slip_unclean_next`` (step in sub-block 3, a zeroed pilot in sub-block 4), both checking every LLR and flag against the model, and ``test_a_step_without_a_clean_next_lane_is_erased_to_the_end_of_its_sub_block``.
   * - UT7
     - "Unconfirmed turn" already names the last-segment rule of lds_slip, and a "confirmed lane" needs N >= 8 for a missed head, while the new rule holds at every N.
     - low
     - The rule is named turns without a clean next lane everywhere, with ``next_unclean_o2`` in the RTL and ``turns_before_unclean`` in both models.
     - Review of the chapters, the models and ``dv/unit/xpose_pair``.
   * - UT8
     - The cost figures disagreed. 3.7 % and 6.0 % counted sub-blocks with a segment erased by any cause, while the clean bit covers side-write erasures only, ``shift_residual.py --place slip`` gave 1.1 % and 2.4 %, and the runs used seeds 11, 101 and 201 only.
     - low
     - ``erasure_causes.py`` prints the share of sub-blocks that are not clean directly, and the interface chapter states this one figure with its command. The slip runs are lower because they carry no lock flags, imbalance or phase noise. The slip chapter gives the erased share of the same runs.
     - ``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED``, ``top_directed8/qpsk_erasure``.
   * - UT9
     - The flag rule named neither the source of the format nor the buffer whose clean bit of lane k + 1 is read.
     - low
     - The format no longer matters, because the rule holds in every format. The turns and the clean bit are both read from the buffer that is being read out, which the chapter now states.
     - ``dv/unit/xpose_pair``, whose reference takes the turns and clean bits of the superframe being read out while the lanes write the next one.

Foreign pilots in lock
----------------------

At LANES = 8 a framing that stays locked can carry a whole superframe whose transmitter used a foreign seed. Its pilots pass with random turns, so the pilot rules decide on noise wherever the head checks of a sub-block and of the next one match by chance. A superframe with at least max(2, LANES/8) unconfirmed head misses is now erased whole by lds_xpose_out (Miss count in the lds_xpose_out chapter, Erasure in the interface chapter). Rows FP2 to FP13 come from an independent reading of the requirements and the specification of the rule.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FP1
     - 64-QAM at 25.52 dB, S = 512, P = 128, LANES = 8, the foreign seed 0x755F for one superframe (``top_directed8/stress_foreign_64qam``, draw 10293 of the recovery stress). Heads 2 and 3 match by chance and the other six miss, so no head check erases sub-block 2, and at N = 4 no miss can be confirmed. Its three in-body pilots pass with one half turn in X, which the tail rule takes as a slip, and the end check erases segments 2 and 3 only, so segment 1 leaves with 365 of 738 bits wrong and no erasure.
     - high
     - Every slot of a superframe with at least max(2, LANES/8) unconfirmed misses is erased. Rules inside lds_slip were weighed first (no slip taken in a superframe with a miss, an unconfirmed half turn erased, the end check extended back to the turn), but under a foreign seed the head decision and the first in-body pilot already agree on a random turn in about 5% of sub-blocks per polarization, which no rule on the later pilots sees. A foreign superframe at LANES = 8 escapes the count with a chance of 1.8e-10 at CHECK_THR 96 (3.8e-4 at CHECK_THR 64). The count erases about 4.2e-4 of clean QPSK superframes at LANES = 8 and N of 4 or less, and fewer at N of 8 or more, where confirmed misses do not count.
     - ``top_directed8/stress_foreign_64qam`` (RTL and model), ``test_miss_count_erases_the_superframe``, ``test_directed_recovery`` with the same case, ``lds_miss_count_chk``, ``python3 dv/model/erasure_causes.py CASE --snr SNR --p P`` (misses, unconfirmed misses and superframes erased whole)
   * - FP2
     - Two meanings of "confirmed". The Unconfirmed turns section calls lane LANES - 1 never confirmed, while the Flags section confirms a missed head of lane LANES - 1 by its own clean bit, so it was open whether ``sb_miss[LANES - 1]`` counts.
     - medium
     - The Flags section states that a missed head of every lane, LANES - 1 included, is confirmed by the lane's own clean bit at N of 8 or more, both in the flags and in the count, as ``unconfirmed`` of the RTL, which feeds both the flags and the count, and ``xpose_out.unconfirmed`` of the model do, and that only a change of turn in lane LANES - 1 is never confirmed. The section on turns without a clean next lane, renamed after row UT7, now says that lane LANES - 1 never has a clean next lane, which names the turn rule and not the confirmation of heads.
     - ``dv/unit/xpose_pair`` (the testbench confirms every lane by its own clean bit and compares every flag), ``test_miss_count_erases_the_superframe``
   * - FP3
     - Which buffer the tree counts was not stated. The last side write may come at c, and the next ``ctl.first`` can switch the write buffer at c + 1 while the tree runs to c + 5.
     - medium
     - No hazard. The RTL stores the buffer of the write marked ``last``, the tree takes the tag and clean bits of that buffer one cycle later and writes that buffer's bit, and the compare is taken from the tree directly only when that buffer is the one being read. The chapter states this. ``lds_miss_count_chk`` now also asserts that the tree writes the buffer of the last side write and that every readout uses a count made after its own tag was stored.
     - ``a_miss_count_buffer``, ``a_miss_count_own`` and ``a_miss_count_in_time`` in ``dv/unit/xpose_pair`` (every case writes the last segment with ``ctl.last``, and ``full_rate`` starts the next superframe in the cycle after it) and ``dv/formal/xpose``. The direct path is used only at LANES = 128, which no test folder builds. A run of the ``xpose_pair`` testbench with ``+define+LDS_LANES=128`` (cases ``full_rate`` and ``random``, 6 superframes at the limit) passed once and is not part of the test list.
   * - FP4
     - The escape chance of a foreign superframe was given per superframe. The LFSR restarts from SEED at every superframe, so at high SNR the head matches are fixed for a pair of true and foreign seed, S and P, and a pair with at most one miss escapes in every superframe.
     - medium
     - All 32,766 foreign seeds were enumerated without noise with the model's head check for the SEEDs of the acceptance cases (0x7FFF and 0x5555), S = 512 and P of 32, 64 and 128. At CHECK_THR 96 no pair escapes and every foreign superframe misses at least 2 heads (at least 4 at N of 8 or more). The interface chapter gives the figures per seed pair in a table.
     - ``python3 dv/model/foreign_seeds.py --seed SEED --s 512`` (checks its table of head results against direct calls of the head check)
   * - FP5
     - CHECK_THR is a register, and the foreign-seed figure was stated as if it were fixed at 96. At 64 the escape chance is 3.8e-4 per superframe.
     - medium
     - The interface chapter states the figure for CHECK_THR 96 and above and gives the escaping pairs at 80 (up to 4 of 32,766, at N = 4) and 64 (21 to 93). The register range is not changed.
     - ``python3 dv/model/foreign_seeds.py --seed SEED --s 512``
   * - FP6
     - The reacquisition rule counts the first superframe that is not wholly erased, and the count can erase the first superframe with data whole, which a stress check would report as a late reacquisition.
     - medium
     - The Reacquisition section of the interface chapter lists this exception with the rate of whole erasures on clean traffic.
     - No test. The rate rests on the measurement of FP7.
   * - FP7
     - The cost on clean traffic was only derived.
     - low
     - Measured in the bit-accurate model at 9.8 dB, N = 4, LANES = 8: 3 of 2,994 superframes erased whole (1.0e-3) at a measured miss rate of 5.1e-3, against 7.4e-4 derived from that rate. The interface chapter gives both.
     - ``python3 dv/model/erasure_causes.py top_dir_accept_qpsk --snr 9.8 --p 128 --superframes 502 --seed SEED``, six seeds
   * - FP8
     - Numbers were missing: the tree depth from LANES = 4 to 64, ``MISS_LIMIT`` at LANES = 4, and whether the transposer proof models the flag.
     - low
     - The Miss count section gives a table of tree stages, limit and result cycle for every LANES, and states that the proof models the flag at LANES = 4 with the limit of 2 but without confirmation, because N is below 8 there.
     - ``dv/formal/xpose``
   * - FP9
     - The test plan had no row for the count, and no cover point showed it at the limit, one short of it, or with confirmed misses left out.
     - low
     - A row in the test plan and three cover points in ``lds_miss_count_chk``. The ``xpose_pair`` testbench counts these superframes and fails when ``random`` has none at or one short of the limit or ``drop_first`` none held below it by a confirmed miss.
     - ``miss_count_at_limit``, ``miss_count_one_short``, ``miss_count_confirmed`` (``xpose_pair``)
   * - FP10
     - lds_mon has no counter of superframes erased whole.
     - low
     - Stated as a limitation in the lds_mon chapter. No register was added.
     - No test.
   * - FP11
     - Interface wording. "The framing outlasts such a superframe" is false when all eight heads miss (78 % at CHECK_THR 96), "LANES - limit + 1 chance matches" ignored the earlier drop, and "2.4e-4 of the erased segments" meant all segments.
     - low
     - The three sentences are corrected.
     - No test.
   * - FP12
     - Timing wording. It was open whether the erase bit is cleared at ``ctl.first``, and "tree ends" and "ready" had no exact cycles.
     - low
     - The bit is cleared only by reset and rewritten by every count. The Miss count section gives the cycle of the result for each LANES from the cycle of the last side write, and when the direct path is used.
     - ``a_miss_count_in_time``, ``a_miss_count_own``
   * - FP13
     - The reason for a limit of 2 at LANES = 16 was not given, nor that the count does not act at LANES = 128.
     - low
     - The Miss count section gives both. A limit of 3 would cut whole erasures of clean traffic at LANES = 16 from 1.8e-3 to 3.3e-5 and lose shifts in sub-block 13 only.
     - No test.

Kept word after a relock
------------------------

At LANES = 8 a QPSK relock acquired its FOE word from the seven or eight heads of one superframe, and that word could lie beyond the pull-in of the lanes although the carrier had not moved. An acquisition in QPSK now keeps the tracked word of the same SEED unless m lies 24,576 words or more from it (Kept word in the lds_foe chapter). An independent reading of the changed chapters against the requirements and the specification alone found KW4 to KW11. The chapters as changed for them have not been read again independently. The carried acquisition window, the clear of K by a long gap and the rule on missed heads were added afterwards for KW4, KW7 and KW8 (KW12 to KW14), and they have not been read independently either.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - KW1
     - QPSK at 10.09 dB, LANES = 8, S = 256, a commit of P = 128, then 48 symbols inserted while locked (draw 10501, ``top_directed8/stress_insert_qpsk``). The acquisition after the switch takes m of seven heads, -2,709 words, about 9,400 words (460 MHz) below the carrier, the lanes of the first superframe with data do not track and are erased, and data enters 857.75 beats after the insertion against 768. Draws 1021 (a deletion, P = 64, m 15,336 words off) and 1079 (a framing jump, P = 128, S = 512) are late the same way.
     - high
     - An unrefined QPSK acquisition keeps w when w is the word of the last tracked update, that update had the SEED of the superframe that ends, and ``|m - w| < 24576``. Refinement was weighed and does not reach these windows: the acquisition gate needs 205 heads at P = 128 and 52 at P = 64, the tracking gate never opens at P = 128 at LANES = 8, and the tracking refinement waits 2^(SHIFT+1) updates while draw 10501 relocks eight updates after its lock. A longer acquisition would erase one more superframe. In the bit-accurate model draw 10501 brings data after 601.75 beats, 1021 after 587.9 and 1079 after 1,119.1 against 1,536, and no other verdict of draws 1000 to 1299 changes.
     - ``top_directed8/stress_insert_qpsk`` (fails without the rule), ``test_switch_in_qpsk_keeps_the_tracked_word``, ``test_keep_needs_the_same_seed_qpsk_and_an_unrefined_window``, ``test_keep_bound``, ``test_late_qpsk_relocks_of_the_recovery_stress_are_on_time``, the assertion on a kept word in ``lds_foe_chk``
   * - KW2
     - A carrier that moves at a relock while SEED stays, for example a switch to another transmitter with the same SEED, by 8,000 to about 24,000 words. m sees the move, but it lies within the bound, so the old word is kept and the lanes start off by the move.
     - medium
     - No change of the bound, because m of seven heads has about 5,900 words rms of noise and a tighter bound drops the kept word in the draws that need it (m 15,336 words off in draw 1021). The rule is limited to QPSK, where the lock detector erases lanes that do not track, and a change of SEED disables it. The residual (reacquisition later than three superframes after such a move) is stated in the lds_foe and interface chapters.
     - No test. No case moves the carrier at a relock.
   * - KW3
     - Soon after a lock the tracked word still carries most of the error of the word acquired at the lock. In draw 1270 the kept word lay 5,704 words off where m lay 1,705 words off, two tracked updates after the lock.
     - low
     - None. Such a tracked word already de-rotated the superframes before the relock, and the kept word was further off than m in six of 17 keeps of the stress without a change of verdict. A rule that also tested the tracked word against the far angle of the window (phase over P symbols within a quarter turn) was measured and not taken, because it rejected the tracked word of draw 1079, 2,884 words off, and that draw stayed late.
     - ``python3 dv/model/recovery_stress.py --first 1270 --count 1``, ``dv/unit/fsync`` case ``jump_locked`` (kept word 4,370 words off, m 1,370, within the limit of 8,000)
   * - KW4
     - A carrier that moves by 0.4 to 1.2 GHz at a relock with the same SEED is kept at the old word in most draws (about 76 % at 1 GHz from the noise of m), the lanes of the first superframe with data start off by the move and are erased, and data comes at least a superframe late, against the three superframes of use case 6. KW2 left this residual without a test, a rate or a known issue.
     - high
     - The keep probability against the size of the move is stated in the lds_foe chapter, and the interface chapter states the delay. ``top_directed8/insert_move_qpsk`` moves the carrier by 1 GHz at the insertion of ``stress_insert_qpsk``. The acquisition keeps 6,846 with the carrier at 26,624 and m at 15,688, and data enters 857 beats after the insertion against 768 in the bit-accurate model, with and without the rule, because m is also beyond the pull-in of the lanes. A decision that keeps the word only when the lane-mean frequency of the first superframe after the lock agrees with it was weighed and not built. The carried acquisition window of KW12 then brought data 601 beats after the insertion with or without the keep, and the case passes. A move is still kept at the old word with the probabilities above, and data comes in time only where the target of the carried window lies within the pull-in of the lanes.
     - ``top_directed8/insert_move_qpsk``, ``directed.recovery_report("top_dir_insert_move_qpsk", 8)`` of ``dv/model/directed.py``, ``test_first_tracked_window_after_a_relock_holds_the_acquisition_heads``
   * - KW5
     - The interface chapter said that every QPSK relock without a change of SEED keeps the tracked word. The rule acts only when the hit comes after the close beat of its superframe, because an acquisition at the end of the superframe of the hit has no far products and clears K.
     - medium
     - Both chapters state the condition. At LANES = 8 the hit of every switch of lds_fsync meets it, and the hit of a lock after a hunt meets it only when the verify ends after the close beat of the hunted superframe.
     - ``dv/unit/fsync`` case ``jump_locked`` (a switch that keeps). No case checks a hit before the close beat that does not keep, beyond the equality of model and RTL in the relock cases of ``top_directed8``.
   * - KW6
     - "R is clear" could be read as the flag held before the acquisition or as the value that the acquisition sets.
     - medium
     - The condition is written as ``J >= 1`` and ``H G < P^2`` for the window of the acquisition, which is the test on ``far_q`` and ``gate_q`` in lds_foe_update and the gate test of the model.
     - ``test_keep_needs_the_same_seed_qpsk_and_an_unrefined_window``
   * - KW7
     - K never expires. With FOE.TRACK at 0 no update clears it, and a gap of ``tvalid`` of any length leaves it set, so a switch long after the last tracked update keeps a word that may no longer follow the carrier.
     - medium
     - Every boundary that ends a tracked superframe without an applied update clears K, so FOE.TRACK = 0 clears it at the end of the first superframe that has it cleared. A clear at every boundary without a tracking update would not be sound, because it would clear K at the boundary between the hit of a switch and the first superframe after the lock and so disable the rule. A gap of ``tvalid`` was left open at first and is closed by KW13.
     - ``dv/unit/fsync`` cases ``jump_late`` (keeps), ``jump_track_off`` (the same stream with FOE.TRACK cleared, no keep) and ``jump_gap``
   * - KW8
     - K and the SEED copy can be set by a tracking update whose window holds missed heads, for example data in place of heads after an early insertion, whose m is random.
     - medium
     - Left open at first and closed by KW14, which reads ``sb_miss`` of the beats of lds_fsync.
     - ``dv/unit/fsync`` case ``jump_miss``
   * - KW9
     - At SHIFT = 0 the tracked word is the word of one window, so keeping it gains nothing, and at SHIFT = 4 60 % of the error of the word acquired at the lock remains after eight updates.
     - medium
     - A tracking update at SHIFT = 0 clears K instead of setting it. The chapter gives the error of the tracked word against its age, ``(1 - 2^-SHIFT)^n`` of the acquisition error plus the noise of about ``2^(SHIFT+1) - 1`` windows.
     - ``dv/unit/fsync`` case ``jump_shift0``, ``test_no_tracked_word_is_kept_at_shift_zero``. A keep that needs 2^SHIFT tracked updates since the lock was weighed and not built, because draw 1021 keeps a word four updates after its lock and brings data 843.9 beats after its deletion against 768 without the keep. A young tracked word far off now costs a superframe only when the carried target of KW12 lies beyond the pull-in as well.
   * - KW10
     - The chapter said that a kept acquisition sets ``out_of_range`` again from the unchanged w, which can be read as clearing it or as leaving it as it was.
     - low
     - A kept acquisition clears ``out_of_range``, even with w at -40960 or 40960, as ``result_oor`` of lds_foe_update and the clamp of the model do.
     - Reviewed against the RTL and the model. No case sets ``out_of_range`` before a keep.
   * - KW11
     - "Kept window" (the window carried across a failed agreement check, AG7) and "kept word" named two different rules.
     - low
     - The window across a failed check is now called the carried window in the lds_foe chapter and in AG7.
     - None
   * - KW12
     - ``top_directed8/insert_move_qpsk`` (KW4): the kept word (7,107) and the seven-head m (15,688) both lie beyond the pull-in of the lanes with the carrier at 26,624, the lanes of the first superframe after the lock are lost, and the lanes of the next restart from the target of its own seven heads (36,573), which is 10,000 words off again. Data enters 857 beats after the insertion against 768.
     - high
     - In QPSK the window of the last acquisition of a lock is carried into the first tracking update when the copy held fewer than 2 LANES heads and S and P stay, as the window of a failed check already was, so the restart target of the lost lanes sums 14 or 15 heads at LANES = 8 after a switch (Carried acquisition window in the lds_foe chapter). The carried target is 24,009, and data enters 601 beats after the insertion. A carry in every format was measured first and not taken, because it moved the words of 16-QAM and 64-QAM onto other paths without changing a verdict, and the lane of ``top_directed8/stress_drift_64qam`` then no longer departed, so that case lost its failure without the departure check. Over the 101 draws that carry QPSK among draws 1000 to 1299 of the recovery stress no verdict or recovery time changes, the target of the first tracking update after an acquisition falls from 5,321 to 3,183 words rms and from 15 to 2 of 143 beyond 8,192 words, and the steady-state erasure goes from 1,154 to 1,188 of 27,840 segments, with draws changing either way.
     - ``top_directed8/insert_move_qpsk``, ``test_first_tracked_window_after_a_relock_holds_the_acquisition_heads``, every switch of ``dv/unit/fsync``. ``test_tracking_refinement_is_off_with_an_unaveraged_coarse_word`` skips the carried window, and ``test_refined_word_removes_skew_error`` and ``test_far_pilot_on_the_close_beat_is_left_out`` hold the tracked 16-QAM windows of eight heads, which are not carried.
   * - KW13
     - KW7: a gap of ``tvalid`` of any length left K set.
     - medium
     - S_MAX consecutive cycles without a valid beat on ``fsync_foe_nat`` clear K, as long as a superframe of S_MAX beats at full rate, which is the time a tracked superframe without an update already clears K for. The update reads K within 37 cycles of its close beat, so a gap that starts after the close beat acts on the next acquisition.
     - ``dv/unit/fsync`` case ``jump_gap``, ``test_long_gap_clears_the_kept_word`` (S_MAX cycles clear, S_MAX - 1 do not), the assertion on a long gap in ``lds_foe_chk``
   * - KW14
     - KW8: a tracking update whose window held data in place of missed heads could set K.
     - medium
     - A tracking update of a superframe with a missed head leaves K and the SEED copy as they were, so only a superframe whose heads all matched sets K. A kept word carries the steps of such updates, at most 2^-SHIFT of the error of each m. Clearing K there was measured and not taken: over draws 1000 to 1082 of the recovery stress it removed all eight keeps and made draw 1021 late again (843.9 beats against 768), because an insertion or a deletion leaves missed heads in the tracked superframe before the switch.
     - ``dv/unit/fsync`` case ``jump_miss`` (its generator checks that the stream without the missed head keeps), ``test_tracked_superframe_with_a_missed_head_leaves_k``, the assertion on a missed head in ``lds_foe_chk``

Shifted lanes
-------------

After a symbol shift the slots that only moved and kept their quarter carry data of other positions. They left without erasure whenever the head check of the next sub-block matched by chance and the pilots around them passed with the old turn. A lane is now erased whole when one of the next two lanes of its superframe shows foreign pilots, and the last lane when it shows them itself or the phase part of its end check fails, and the tail status takes the first three heads of the next superframe (Shifted lanes and Tail status in the lds_xpose_out chapter, the foreign flag in the lds_slip chapter). SL1 records the fault, SL2 to SL6 the choices made for the fix, and SL7 a fault of the rule after a relock. The changed chapters have not been read by a reviewer who had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SL1
     - QPSK at 10.43 dB, S = 512, P = 64, LANES = 8, a deletion or insertion of 1 to 64 symbols inside a sub-block. The head check of the next sub-block matches by chance in about 3 % of the shifts, and a segment with moved symbols then leaves without erasure in 9.9e-3 of all shifts, 4.2e-3 with the miss count (``python3 dv/model/shift_residual.py --shifts 50000 --seed 1``). 16-QAM and 64-QAM leave 1.5e-3 and 1.4e-3 with the miss count. In ``top_directed8/shift_moved_qpsk`` 38 moved data slots of Y leave without erasure.
     - high
     - lds_slip sets a foreign flag per lane and polarization when the head decision fails or an in-body pilot lies where noise does not put a pilot of the head turn (QPSK: strong in another turn, 16-QAM and 64-QAM: failing the head turn). Lane k is erased whole when lane k + 1 or k + 2 shows one. A shift moves every later sub-block, so those lanes read data under all their pilots. No shift of the runs left a moved or wrong segment without erasure, and the derived residual is below 1e-6 per shift at P = 32, 64 and 128 and LANES = 8 and 128 (interface chapter).
     - ``top_directed8/shift_moved_qpsk`` (its moved check fails without the rule), ``test_moved_symbols_after_a_qpsk_shift_leave_erased``, ``test_a_lane_is_erased_whole_after_foreign_pilots_in_one_of_its_next_two_lanes``, ``test_foreign_pilots``, ``dv/unit/slip`` (the foreign flag of every case against the testbench's own model), ``dv/unit/xpose_pair`` (random foreign flags against the testbench's reference), the runs of ``shift_residual.py`` listed in the interface chapter.
   * - SL2
     - A QPSK sub-block wholly after a shift whose own head check and the next one match by chance leaves its segments on a random quarter (2.0e-5 per shifted sub-block).
     - high
     - The next lane of such a sub-block is shifted as well, so the rule of SL1 erases it. None of 40,000 shifted sub-blocks at P = 64 and 128 left a segment without erasure (``--place whole``).
     - As SL1, ``python3 dv/model/shift_residual.py --place whole --p P --shifts 20000``.
   * - SL3
     - A shift in lane LANES - 1 after its last in-body pilot is seen only by the tail status and the end check. The tail status was one head, which matches random data by chance in about 3 % of the shifts, and the end check passes in both polarizations in about 1 of 16.
     - high
     - The tail status takes the first three heads of the next superframe, all of which must match, with the beat of the third within 2S - S/LANES cycles of the eof beat (q^3 = 2.2e-5 by chance). Lane LANES - 1 is also erased whole when it shows foreign pilots or the phase part of its end check fails. On clean QPSK traffic the three heads erase the last sub-block about three times as often as one head did (3p, with p the head miss rate).
     - ``test_tail_status``, ``dv/unit/xpose_pair`` (the tail status of three heads with gaps, abandons and sofs), ``dv/formal/xpose`` (the reference tail status of three heads), ``lds_tail_head_chk``.
   * - SL4
     - At N = 4 (P = 128 at S = 512) lane k + 1 alone has three in-body pilots per polarization, so a shifted lane whose head decision passes shows no foreign pilot with a chance of 0.28^6 = 4.8e-4, which with the 4.2e-3 of SL1 leaves about 2e-6 per shift.
     - medium
     - Lane k + 2 is read as well, which is wholly shifted too and multiplies by at most another 4.8e-4. Only lane LANES - 2 has one lane after it. The end check of lane k + 1 was weighed instead, but its fail bit carries the lock flag of the last segment, which erased 0.4 % to 0.6 % of the QPSK segments at 10.43 dB in two of three seeds (``erasure_causes.py``).
     - As SL1, ``--p 128``.
   * - SL5
     - The rule costs a real slip in lane k + 1 or k + 2 the whole of lane k, and a foreign flag set by a pilot that noise turned with the guard margin costs two lanes.
     - medium
     - Accepted. On clean traffic with the impairment set at LANES = 8 and S = 512 on commit cd685c7, the rule alone erased 0.40 % of the QPSK segments at 10.43 dB (seeds 11, 101 and 201), 0.21 % of the 16-QAM segments at 17.17 dB (seed 11) and none in 64-QAM at 25.58 dB (seeds 11, 101 and 201). Its share of the QPSK erasures from noise alone, which exceed the 2 % of the slip chapter on average at 9.8 dB, is given in the Tail rule section of that chapter.
     - ``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`` (the shifted lanes cause), ``top_directed8/qpsk_erasure``.
   * - SL6
     - The bit checks of the directed testbench compare each slot with the bits sent at its place in the stream, which move with a deleted or inserted symbol, so they cannot see a moved slot.
     - medium
     - The moved check marks the data slots whose symbol does not sit at its own place in a sent superframe and requires them to leave erased.
     - ``top_directed8/shift_moved_qpsk``.
   * - SL7
     - QPSK at 10.15 dB, S = 256, P = 64, LANES = 8, 21 symbols deleted in the fourth superframe (draw 11203 of the recovery stress, ``top_directed8/stress_pull_qpsk``). After the relock the lanes pull in and fail pilots in other turns than their heads, so their foreign flags erase the lanes before them, and a superframe whose lanes track is erased whole. Data leave 991.6 beats after the deletion against the limit of 768. Draws 11317 (1,763.1 against 1,536) and 11321 (768.0 against 768) are late the same way.
     - high
     - In QPSK a lane and polarization whose lock detector flagged every segment before the last raises no foreign flag. The lock flag of the last segment comes after the last side write and is not used. A rule that took any flagged segment was weighed first and passes the three draws, but a lane that starts from the head phase of data, as the lanes after a shift do, is flagged in some segment while it pulls in. In the bit-accurate PLL lanes at 10.43 dB with the head phase of one superframe drawn at random this happened in 5.6 % (P = 128) to 26 % (P = 32) of the lanes at N of 4 or more, and in ``top_dir_insert_move_qpsk`` that rule held down every foreign flag of the shifted lanes. Flags in every segment before the last were seen in 8 of 5,120 such lanes at P = 64 and S = 256 (N = 4), in none at P = 128 and S = 512 and in none of 15,360 at N of 8 or more (``lock_detect.py --random-head``). At N = 2 the rule rests on segment 0 and held down 6.4 % of them, which is left open. On clean traffic no lane was flagged in any segment of superframes 1 to 11 (``erasure_causes.py``, seeds 11, 101 and 201 at 10.43 dB), so the rule does not change the erasure there (0.78 %, 1.28 % and 3.84 % of the segments with it and without it). The derived shift residual stays below 1e-6 per shift (interface chapter). Over draws 11000 to 11399 at LANES = 8 (``FIRST=11000 COUNT=400 LANES=8 scripts/stress.sh``) the three draws pass, no other verdict changes, and the erased share of steady state in QPSK at P = 64 falls from 546 to 535 of 11,808 segments. The rule costs one flop per lane and polarization in lds_slip.
     - ``top_directed8/stress_pull_qpsk`` (late without the rule in the model), ``test_lanes_pulling_in_after_a_relock_keep_their_data``, ``test_lock_flags_in_every_segment_before_the_last_keep_the_qpsk_foreign_flag_down``, ``dv/unit/slip`` (random lock flags and lanes flagged in every segment before the last, against the testbench's own model), recovery stress draws 11000 to 11399 at LANES = 8.

Tracking window bound and seed trend
------------------------------------

Two draws of the recovery stress at LANES = 8 from draw 11000 on left 64-QAM segments wrong without erasure while the framing stayed locked. Both end in lanes that run about one alias (2^20/P words) or more off the carrier, which the pilots cannot see and which neither the lock detector (off in 64-QAM) nor the departure check (all lanes of a group off together) catches. FT1 is fixed in lds_foe and FT2 in the trend of lds_pll_seed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FT1
     - 64-QAM at 25.33 dB, S = 256, P = 64, SHIFT = 4, SEED 633 sent for one superframe in lock (draw 11405, ``top_directed8/stress_track_64qam``). The coarse angle of the foreign window is 403,426, so the tracking step moves c from 7,165 to 31,931, beyond the alias limit of 8,192 words, and every later target refines onto the alias at 22,528. After the foreign superframe half the lanes of Y lie more than 25 MHz from their median, so the whole group restarts from that target and runs one alias off, and 18 segments, most of them segment 0, leave wrong without erasure. The word itself walks from 6,131 to 12,237.
     - high
     - A tracking update whose coarse angle lies 32,768 words or more from c is dropped like an update without heads (Step bound in the lds_foe chapter). Guards that need the head misses of lds_fsync in lds_foe, or an agreement check at SHIFT of 1 or more, were not taken, because the bound acts on the coarse angle alone and touches no other rule.
     - ``top_directed8/stress_track_64qam`` (fails without the bound, model and RTL), ``test_foreign_window_in_lock_leaves_c_inside_the_alias_limit``, ``test_step_bound_drops_a_tracking_window_far_from_c``, ``python3 dv/model/track_guard.py`` with and without ``--no-step-bound``
   * - FT2
     - QPSK at 10.21 dB, S = 256, P = 64, a commit of the format to 64-QAM at the fourth superframe and a cut later (draw 11077, ``top_directed8/stress_trend_64qam``). The QPSK acquisition word lies about 6,000 words below the carrier. Six of eight lanes of X are lost in the first superframe after the lock, restart in the second from a window target 9,000 words off, are lost again, and the first 64-QAM superframe restarts them from a target near the carrier. The trend T of that pair of superframes is -4,800 words, which is no change of the carrier but the jump of the restarts. In 64-QAM the lanes cannot pull in from there, so each sample repeats the seed error and T renews itself, and the lane seeds fall by about 4,500 words per superframe (from -4,800 in the fifth output superframe to -36,000 in the twelfth). The lanes turn by half a turn or more per segment, the BPS follows part of it through its unwrap, and wherever the error passes near a multiple of 2^20/P the pilot at P reads the quarter of the head, so segment 0 of 19 sub-blocks leaves wrong without erasure in superframes 4 to 14.
     - high
     - T of a polarization is held over every superframe that started one of its lanes from ``256 win`` (Trend after a restart in the lds_pll chapter). In lds_pll_seed each lane group ORs its window starts into a flop in every cycle, and the OR of these flops, registered at ``ctl.first``, disables the register of T. A trend cleared beyond max(512, 16 LANES) words (``--trend bound``) also mends the draw but was not taken, because it lets a smaller jump into T. A restart from the group median still moves T by its jump divided by LANES.
     - ``top_directed8/stress_trend_64qam`` (passes with and without the hold on the present model, whose only window start in the draw comes while T is 0), ``dv/unit/pll_lane`` cases ``lock_qpsk`` and ``drift_group_qam64`` (expected outputs change with the hold), ``test_trend_is_held_over_a_window_start``, assertion ``window_start_registered`` of ``lds_pll_chk``, ``FIRST=11000 COUNT=400 LANES=8 scripts/stress.sh`` and ``python3 dv/model/lock_detect.py --departures --audit`` with and without the hold
   * - FT3
     - The bound also drops a genuine window whose coarse angle lies far from c, such as a QPSK window of seven heads at LANES = 8 in the tail of its noise (about 9,400 words rms), or one after a kept word that left the carrier up to 24,576 words off. A carrier more than 32,768 words from c is never tracked until the next acquisition.
     - low
     - None. A dropped window costs one update, and c comes from every acquisition, so c lies that far off only after an acquisition word of the same size. In draws 11000 to 11399 the bound dropped 38 of 3,587 tracking windows, every one in a draw with a framing jump, a foreign seed, a deletion, an insertion or a cut.
     - ``python3 dv/model/track_guard.py`` (applied tracking updates with and without the bound)
   * - FT4
     - A dropped window clears K like any tracked superframe without an update, so a relock in the superframe after a foreign one does not keep the tracked word.
     - low
     - None. The tracked word of a foreign window is not trusted, and the acquisition then takes m as before the kept word.
     - Reviewed against lds_foe, which clears K on ``boundary && tracked_q && !apply``, and the model. No case relocks right after a foreign superframe.

Held lock flags
---------------

At LANES = 8 about one second FOE word after a QPSK lock in eleven lies more than 8,192 words from the carrier, and the lanes of the superframes after it turn until the word has been tracked close enough. The count of the lock detector misses a turning QPSK segment with a chance of about 0.19 at P = 32, so such locks left wrong segments without erasure far more often than once in a million. The flag is now held in QPSK (Held flags in the lds_pll chapter). The changed chapters were later read from the specification alone (Reading of the PLL lane rules below).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HF1
     - QPSK at 10.39 dB, S = 256, P = 32, LANES = 8, 45 symbols inserted in the fourth superframe (draw 11065 of the recovery stress, ``top_directed8/stress_turn_qpsk``). After the first lock the second FOE word is 19,025 where the carrier lies near 1,800. Lane 0 of X turns through output superframe 1 and counts 8, 16, 8 and 14 in segments 0 to 3 of sub-block 0, and segment 2, below the limit of 9, leaves with more than a quarter of its bits wrong and no erasure.
     - high
     - In QPSK every lane is suspect from the first symbol of a superframe that carries ``hdr.first_after_lock`` and from every segment whose count reaches ``LOCK_LIMIT``, and stays suspect until two segments in a row count at most ``LOCK_CLEAR`` (3, 8 and 16 at P = 32, 64 and 128). Every segment that closes while the lane is suspect is flagged, except the second of those two. At P = 32, where lds_slip reads the flag of segment s 5 cycles after segment s + 1 closes, a count of s + 1 at the limit also flags s. The lost-lane restart still reads the count flags alone. Hysteresis at a lower limit, a run of large errors, a window of two segments and the distance of the integrator from the FOE target were weighed. A lower limit next to a flag still misses a turning segment that counts below that limit, a window of two segments can use the next segment only at P = 32, a run of large errors is short in a lane that turns by several quarters per segment, and at LANES = 8 the FOE target is itself thousands of words off in the locks that need the rule. None of them was built into the model. The held flag costs 3 flops per lane and polarization. In the bit-accurate model it leaves none of about 101,000 turning segments that the pilots cannot see unflagged, adds no erasure on ``top_dir_qpsk_erasure``, and makes draw 11321 of the recovery stress late at exactly its limit, because the segments in which lanes pull in after the relock are erased (lds_pll Results).
     - ``top_directed8/stress_turn_qpsk`` (fails without the rule in the model), ``dv/unit/pll_lane`` case ``lock_qpsk`` (held flags and a flag set by the next segment), ``test_held_flags_of_qpsk``, ``test_next_segment_flags_the_one_before_at_p32_only``, ``test_held_flags_erase_the_turning_segment_of_draw_11065``, the assertion ``held_flags_segment`` of ``lds_pll_chk``, ``python3 dv/model/lock_detect.py --turning`` and ``--false-erasures --held``

Reading of the PLL lane rules
-----------------------------

These rows come from a reading of the specification alone, in which the held lock flags of QPSK, the seed trend held over a window start and the departure check below KI 10 were worked through by hand with concrete cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RP1
     - QPSK, S = 512, P = 32, a suspect lane whose segments 5 and 6 both turn by a quarter and count 3 and 2. Segment 6 clears the bit and is not flagged, and it leaves unflagged when segment 7 counts below 9. The Held flags results of the lds_pll chapter counted a miss only for a turning segment after the clear and left out the clearing segment itself, which put the chance of a miss per lock about twenty times too low.
     - medium
     - Text changed in the lds_pll chapter, whose Results section now counts the clearing segment. The chance of a miss per lock stays below one in a million at every P, so the rule is unchanged.
     - Worked case: suspect lane, counts 3 and 2 at P = 32. No test holds a clearing segment that turns.
   * - RP2
     - S = 256, P = 64 (N = 4), a lane after a symbol shift that counts 20, 10 and 5 in segments 0 to 2. Segment 1 is held, and segment 2 does not clear the bit because segment 1 counted more than 8, so the lane is flagged in every segment before the last and its QPSK foreign flag is held down by the rule of the lds_slip chapter, which reads ``pll_slip_lock`` with the held flags. With the count alone only segment 0 was flagged and the foreign flag stayed. The held-down rates of the shift residual in the interface chapter (1.6e-3 at N = 4, none at N of 8 or more, 6.4 % at N = 2, ``lock_detect.py --random-head``) were measured before the held flags, so the derived residual of about 7.6e-7 per shift no longer rests on a measurement.
     - medium
     - Open. Either the random-head rates are measured again with held flags and the shift residual restated, or lds_slip takes the copy of the count flag that the lost-lane write already uses, which is a design change of lds_pll and lds_slip and would have to keep ``top_directed8/stress_pull_qpsk`` passing.
     - Worked case: shifted lane at N = 4 with counts 20, 10 and 5. No test runs a shift into a lane held by the count of its first segment.
   * - RP3
     - LANES = 8, T = 48 at S = 512, the next superframe halves S and starts lane 3 of X from ``256 win`` as a lost lane. The hold leaves T at 48 in place of the halving to 24, so the superframe after it starts every lane of X with the change of a whole S = 512 period, about 19.5 MHz too much on the steepest slope of the tone at LANES = 128. The same holds for a doubling, where T stays at half its scaled value.
     - low
     - Open. The hold would have to replace only the trend formed from the means and keep the scaling at a change of S, in lds_pll_seed and both models.
     - Worked case: halving of S with a lost lane. ``pll_lane/trend_gap`` halves and doubles S, and no case of the specification combines that with a window start.
   * - RP4
     - LANES = 8, 64-QAM, three lanes of a group restart from the median, each 100 MHz from it. The mean moves by 3 x 100/8 = 37.5 MHz, beyond the pull-in, while the text asked the lanes to "lie together more than about 280 MHz" from the median, which reads as each lane at 280 MHz.
     - low
     - Text changed in the lds_pll chapter (Trend after a restart) and the interface residuals: the distances of the lanes that restart from the median must add up to more than about 280 MHz (eight times the pull-in), for example three lanes at about 93 MHz each.
     - Worked case: three lanes 100 MHz off. Calculation only.
   * - RP5
     - QPSK, S = 256, P = 32, LANES = 8. Lane 2 of Y turns through the first superframe after a lock with counts 6, 7, 5, 8, 6, 7, 5 and 8, never 9 or more and never two counts of 3 or less in a row, so it enters the next superframe suspect, and its segment 0 there is flagged at a count of 6. The erasure list of the interface chapter named only an earlier segment with too many large errors, which this lane never had.
     - low
     - Text changed in the Erasure list of the interface chapter, which now names the start of the first superframe after a lock as a second source of a held flag.
     - Worked case: lane 2 of Y. ``dv/unit/pll_lane`` case ``lock_qpsk`` (31 segments held below the limit).
   * - RP6
     - QPSK, P = 64, counts 20, 5 and 4 in segments 0 to 2. Segment 2 closes while the lane is suspect and clears the bit, so it is not flagged, while the Checks section said that ``held_flags_segment`` asserts a flag on every segment that closes while the lane is suspect.
     - low
     - Text changed in the Checks section of the lds_pll chapter, which now excepts the segment that clears the bit, as the Held flags section does.
     - Worked case: counts 20, 5 and 4. The assertion ``held_flags_segment`` itself was not read.
   * - RP7
     - A QPSK superframe at P = 128 ends with a suspect lane whose last segment counts 12, and the next QPSK superframe, at P = 32, counts 2 in segment 0. Against ``LOCK_CLEAR`` of P = 128 the count of 12 is quiet and segment 0 clears the bit, while against that of P = 32 it is not. The rule did not say which value applies.
     - low
     - Text changed in the Held flags section: each count is taken against ``LOCK_CLEAR`` of the P of its own superframe, which is what the one-bit record of the last quiet segment implies.
     - Worked case: P = 128 then P = 32. No test changes P while a lane is suspect.
   * - RP8
     - The Held flags section gave 0.19, 0.012 and below 1e-3 as the share of turning QPSK segments that a count alone misses. These are the binomial tails of a uniform phase (Binomial(32, 0.34) at most 8 gives 0.189), while the measured lanes of the same section give 0.046 to 0.053 of the segments turning by a quarter or more below the limit at P = 32, and 6.0 to 6.7 % of the turning and wrong segments unflagged.
     - low
     - Text changed: the figures are marked as calculated for a lane with a uniform phase. The opening of the Held lock flags section of this review also rests on the calculated 0.19.
     - Worked case: binomial tails at P = 32, 64 and 128 against the table of the Held flags section.
   * - RP9
     - A 64-QAM superframe at KI 9. The lds_pll chapter and DL16 say that the register description asks software to keep KI at 10 or more, while the PLL row of the register table only said that the check runs at KI 10 to 15.
     - low
     - Text changed in the PLL row of the register table, which now says that KI should be kept at 10 or more in 16-QAM and 64-QAM. KI below 10 is still accepted and not refused.
     - Worked case: KI 9 in 64-QAM. ``test_departure_check_is_off_below_ki_10``.
   * - RP10
     - The interface residuals read that below KI 10 the samples spread beyond the bounds, "so no lane departs". A spread beyond the bounds would make lanes in lock depart, and none departs because the check is off there.
     - low
     - Text changed in the interface residuals: the check is off because the samples spread, and no lane departs, restarts or is flagged there.
     - Reviewed text only.
   * - RP11
     - The judged false erasures of the departure check (2.1e-4 per sub-block, DL17) and the rates of DL18 were measured at KI 10, while the acceptance registers of the loss budget and the profile without laser phase noise use KI 11, and the Loop gains table has no row at KI 11. The interface residual did not say at which KI its rate holds.
     - low
     - Text changed in the interface residuals, which now give the rate at KI 10. The rate at the acceptance KI of 11 is open and would need ``python3 dv/model/lock_detect.py --departures --audit --ki 11`` on the clean channels of the Judged flags section.
     - Worked case: KI 11 of the acceptance registers against the KI of the measurement. Not run.
   * - RP12
     - LANES = 128, lane 37 of X is lost and starts from ``256 win``, no lane of Y does. The rule holds T of X only, while the interface residual said the trend is held over a superframe "whose lanes restarted" from the window target, which reads as all lanes and both polarizations.
     - low
     - Text changed in the interface residuals: the trend of a polarization is held over a superframe that started any of its lanes from the window target.
     - Worked case: one lost lane of X. ``test_trend_is_held_over_a_window_start``.
   * - RP13
     - 64-QAM at KI 12 with a pull-in assumed below 25 MHz (not measured). A lane 22 MHz from its median keeps its own seed because it lies inside ``DRIFT_RESTART``, and a lane 30 MHz off restarts from the median. The Loop gains section said only that a lane between its pull-in and 37.5 MHz is missed more often, which mixes the erasure bound with the restart bound.
     - low
     - Text changed in the Loop gains section: such a lane leaves its last segment unerased more often there, and one between its pull-in and 25 MHz is not restarted. The pull-in at KI 12 and above is still not measured.
     - Worked case: lanes 22 and 30 MHz off at KI 12. Not measured.
   * - RP14
     - DL16 is covered by a superframe at KI 6 in ``dv/unit/pll_lane`` case ``qam16``, but the Results table of the lds_pll chapter lists that case without a superframe below KI 10, so the specification shows no test in which the check is off by KI.
     - low
     - Open (text). The Results row of ``qam16`` should name its superframe at KI 6 once the case has been checked.
     - ``dv/unit/pll_lane`` case ``qam16`` as named by DL16.
   * - RP15
     - Reset in the middle of a superframe. The Reset section of the lds_pll chapter lists the seed samples, means, trends and ``corr_kept``, and other sections the lost, departure and restart bits, but no section says what reset does to the window-start flops of the groups and the hold bit of T. The hold bit is registered again at every ``ctl.first`` before it is used, so no output depends on it, but the requirements ask for control state to be reset.
     - low
     - Open (text). The Reset section should name both once the RTL has been checked against it.
     - Worked case: reset in the middle of a superframe. ``pll_lane/reset``.
   * - RP16
     - LANES = 128. The seed timing said that "each lane group" ORs the window starts of its lanes, while the chapter has lane groups of 8 for the control copies (16 groups) and departure groups of G = 16 (8 groups per polarization). Only the OR of LANES/G bits that follows shows which is meant.
     - low
     - Text changed: each group of G lanes ORs the window starts of its lanes.
     - Reviewed text only.

The flop count of the held flags (11 per lane and polarization, 2,816 at LANES = 128), the 5 cycles by which segment s + 1 reaches the flag of segment s at P = 32, the Poisson shares of quiet segments in lock (0.946, 0.995 and 0.9999), the counts and Poisson intervals of DL17 and DL18 and the departure bounds in words and MHz were recomputed and agree with the text.

Reading of the shifted-lane rules
---------------------------------

These rows come from a reading of the specification alone, in which cases were worked by hand through the written rules for the erasure of shifted lanes, the hold-down of the QPSK foreign flag, the tail status of three heads and the derived shift residual.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RX1
     - QPSK, LANES = 8, S = 512, P = 64. Lane 5 of X is flagged by its lock detector in segments 0 to 6 and its head decision fails, and Y is clean. By the erasure list of the interface chapter the pilots of lane 5 showed a shift, so lanes 3 and 4 were erased whole, while by the lds_slip chapter lane 5 writes no foreign flag for X and neither lane is erased.
     - medium
     - Text. The erasure list of the interface chapter now states that in QPSK a polarization whose lock detector flagged every segment before the last shows no shift.
     - Worked case: lane 5 of X held down. ``test_lock_flags_in_every_segment_before_the_last_keep_the_qpsk_foreign_flag_down``, ``dv/unit/slip`` (lanes flagged in every segment before the last).
   * - RX2
     - 16-QAM, head turn 0, the pilot at 64 passes with turn 1. The interface chapter said that a 16-QAM pilot shows a shift when it fails the head turn, which can be read as a failed outcome only. The lds_slip chapter sets the flag for every pilot that does not pass with the head turn, and the chance of 15/16 in the derivation counts both cases.
     - low
     - Text. The interface chapter now says "does not pass with the head turn".
     - Worked case: a 16-QAM pilot passing in another turn. ``test_foreign_pilots``.
   * - RX3
     - The lds_slip chapter said that a shifted lane is flagged while it pulls in only in its first segments. The interface chapter gives lanes after a shift flagged in every segment before the last in 8 of 5,120 trials at S = 256 and P = 64 (N = 4) and 329 of 5,120 at N = 2.
     - low
     - Text. The lds_slip chapter now says "nearly always only in its first segments" and refers to the interface chapter for the rates.
     - Worked case: N = 4 at S = 256 and P = 64. The ``lock_detect.py --random-head`` runs of the interface chapter.
   * - RX4
     - The derivation takes the hold-down of X and of Y as independent, (0.28^3 + 1.6e-3)^2. At N = 4 and LANES = 8 with a shift in sub-block 6, a lane 7 held down in both polarizations at once with the measured 1.6e-3 is quiet with 1.6e-3 + 0.28^6 = 2.1e-3, which makes the term of sub-block LANES - 2 7.5e-3 x 2.1e-3 = 1.6e-5 and the residual 2.2e-6 per shift, above 1e-6. The specification gives neither the count of lanes held down in both polarizations nor whether the joint phase detector was on in the runs.
     - medium
     - Open. ``lock_detect.py --random-head`` would have to report the lanes held down in both polarizations, with and without the joint phase detector, and the derivation would have to use that joint rate.
     - Worked case: sub-block 6 shifted, lane 7 held down in X and Y.
   * - RX5
     - (0.28^3 + 1.6e-3)^2 is 5.55e-4, printed as 5.6e-4, and 0.28^30 is 2.6e-17, printed as 2.7e-17.
     - low
     - Text. The interface chapter now gives 5.5e-4 and 2.6e-17. The figures after them (4.2e-6 and 7.6e-7) follow from the exact value and stand.
     - Worked case: the arithmetic of the derivation.
   * - RX6
     - The chance that one head matches shifted data by chance is 0.028 in the term of sub-block LANES - 1 and in SL3 (q^3 = 2.2e-5), about one in 30 and 3e-5 in the lds_xpose_out chapter, 0.0302 in the fsync chapter, and 3.1e-2 to 3.4e-2 after the QPSK shifts of the runs that the derivation rests on. With 0.034 the term of sub-block LANES - 1 is 9.8e-3 x 0.034^2 / 4 = 2.8e-6, and the residual at N = 4 and LANES = 8 is 8.7e-7 instead of 7.6e-7.
     - medium
     - Open. The derivation should take the chance measured after QPSK shifts, with 3.4e-2 as its upper value, and SL3 and the lds_xpose_out chapter should give the same figure. Whether the residual stays below 1e-6 then depends on RX4 and RX7.
     - Worked case: a shift in sub-block 7 at P = 128 whose three tail heads match by chance.
   * - RX7
     - The second residual is added as 3.5 x 4.3e-7 / 8, which spreads the 3.5 sub-blocks that lie wholly after a random shift evenly over the eight positions. Sub-block LANES - 2 lies wholly after every shift in sub-blocks 0 to 5, 6 of 8 shifts, which gives 0.75 x 4.3e-7 = 3.2e-7 and, with the 7.6e-7 of the first residual and the held-down quiet chance, about 1.1e-6. Only the miss count brings the term back down. At LANES = 8 and N = 4 the superframe keeps its data only when at most one head between the shift and sub-block 6 misses, in practice after a shift in sub-block 4 or 5, which gives about 0.25 x 9.0e-4 x 5.5e-4 = 1.2e-7. The text names neither, and the paragraph on held-down flags leaves this term at 4.8e-4. With RX6 the total is about 1e-6.
     - medium
     - Open. The term should be derived with the miss count and the held-down quiet chance, or the second residual measured per superframe, and the margin to 1e-6 stated from that.
     - Worked case: LANES = 8, N = 4, sub-block 6 wholly after a shift in sub-block 2 (erased by the miss count) and in sub-block 4 or 5 (kept).
   * - RX8
     - The hold-down rate at N = 4 (1.6e-3) was measured at S = 256 and P = 64, but the rates that it multiplies (7.5e-3 and 9.8e-3) come from runs at S = 512 and P = 128, where no lane was held down. No shift was run at S = 256.
     - low
     - Open. A run of ``shift_residual.py`` at S = 256 and P = 64 for sub-blocks 6 and 7 would give the rates of the configuration that is held down.
     - Worked case: N = 4 at S = 256 and P = 64.
   * - RX9
     - The lds_xpose_in chapter said that the window of 2S - S/LANES cycles takes S of "that superframe", which reads as the next superframe. With an eof beat of S = 512 at LANES = 8 and a next superframe of S = 256 after a commit, the window is 960 cycles by the lds_xpose_out and interface chapters and 480 by that reading.
     - low
     - Text. The lds_xpose_in chapter now takes S of the superframe whose eof beat was written.
     - Worked case: S halved between the eof beat and the next sof beat. ``dv/unit/xpose_pair`` (tail status with gaps, abandons and sofs).
   * - RX10
     - The lds_xpose_out chapter said that the pulse comes with the beat of the third head, or 2S - S/LANES + 1 cycles after the eof beat when no pulse has come within 2S - S/LANES cycles, while lds_xpose_in registers the pulse one cycle after its decision. LANES = 8, S = 512, third head 960 cycles after the eof beat: read as the pulse on ``xin_xout_tail``, it comes at 961, so no pulse has come within 960 cycles and the timer gives a second pulse at 961.
     - low
     - Text. The bullets of the lds_xpose_out chapter now give the cycle in which the status is decided, and the pulse leaves one cycle later, as in the lds_xpose_in chapter.
     - Worked case: third head at exactly 2S - S/LANES. ``dv/formal/xpose`` (reference tail status of three heads), ``lds_tail_chk``.
   * - RX11
     - The hold-down of the QPSK foreign flag had no row in the test plan and no cover point, and ``lds_slip_chk`` asserts nothing about it, so no RTL run shows that a held-down flag was reached.
     - medium
     - Text. The test plan has a row with the tests that SL7 names. Open: a cover point in ``lds_slip_chk`` for a last side write in QPSK whose foreign flag is set by its pilots and held down.
     - Worked case: QPSK, N = 8, segments 0 to 6 flagged and a strong pilot in another turn. ``dv/unit/slip``, ``top_directed8/stress_pull_qpsk``.
   * - RX12
     - SL1 gave 1.1e-2 and 4.4e-3 for ``shift_residual.py --shifts 50000 --seed 1``, for which the table of the interface chapter gives 9.9e-3 and 4.2e-3, and SL4 cites 4.2e-3 as the figure of SL1.
     - low
     - Text. SL1 now gives 9.9e-3 and 4.2e-3.
     - Worked case: QPSK at P = 64 and LANES = 8. The run named in SL1.
   * - RX13
     - The README gave the derived shift residual as 7e-7 per shift at N = 4 and LANES = 8, the value before the hold-down, and did not say that no residual is derived at N = 2.
     - low
     - Text. The README now gives 7.6e-7 and says that no residual is derived at N = 2, where the hold-down rests on segment 0 alone.
     - Worked case: N = 2 at S = 256 and P = 128.
   * - RX14
     - 16-QAM at S = 512 and P = 128 (N = 4), where the lock detector is on. After a relock the lanes that pull in fail their pilots with the head turn, so their foreign flags erase the two lanes before them, as in SL7 for QPSK. The specification keeps every 16-QAM and 64-QAM foreign flag without a reason or a measured relock at that setting.
     - low
     - Open. The reason should be stated, or a 16-QAM relock at P = 128 measured for late data.
     - Worked case: 16-QAM relock at P = 128. Recovery stress draws 11000 to 11399 at LANES = 8 (SL7).


Reading of the FOE rules of the relock
--------------------------------------

The rows below come from a reading of the requirements and the specification alone, in which the rules of AG9 to AG11, KW12 to KW14, FT1, FT3 and FT4 and the Reacquisition section of the interface chapter were worked through by hand on concrete cases, without the RTL, the models or a run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RF1
     - LANES = 8, S = 256, QPSK, a switch whose hit comes at beat 232 (K = 4). The acquisition copies heads 0 to 192 of the first superframe after the lock (seven). The window is carried, so it also takes the head at beat 224 after that close point and heads 0 to 192 of the next superframe, 15 in all. At S = 512 the switch window holds eight heads and the carried one 16, and after a second word of eleven heads the window across a failed check holds 11 + 1 + 7 = 19. The chapter gave 14 or 15 after a switch and 18 or 19 and 14 or 15 after a failure, figures that no case reaches.
     - low
     - Text: the Carried acquisition window and Agreement check sections of the lds_foe chapter give 15 or 16 after a switch and 19 and 15 at S = 256 after a failure, and say that the heads after the close point of the acquisition are part of the carried window. KW12 keeps the figure as it was recorded.
     - Worked case: switch at S = 256 and 512, failed second word at S = 256. ``top_directed8/insert_move_qpsk`` and ``top_directed8/alias_retry`` (15 heads) and the forced failures of ``dv/model/foe_agree.py`` (19 heads) give the worked counts.
   * - RF2
     - LANES = 8, S = 256, P = 64, QPSK. The window carried into the first tracking update holds far products of two superframes, while the chapter said that a tracking window is one superframe and that Zp therefore never mixes two values of P. A commit of P = 128 at that boundary is safe only because the carry needs the S and P of the superframe that ends.
     - low
     - Text: the Head products section names the condition on S and P of the carry as the reason.
     - Worked case: carry with and without a commit of P.
   * - RF3
     - LANES = 8, P = 128, first lock in QPSK at S = 256. The carried window of the first tracking update holds 19 heads, and 1024 H = 19,456 passes the tracking gate of 16,384, which the chapter said never opens there. R stays clear, because the acquisition (880 against 16,384) cleared it and the age is 1 against 2^(SHIFT+1), so the target is still m.
     - low
     - Text: the consequences of the gates and the Kept word section say that only the carried window can pass the gate at P = 128 and that no tracking update is refined there.
     - Worked case: R, age and gate of the first tracking update after a QPSK acquisition at P = 128.
   * - RF4
     - LANES = 8, S = 512, K = 4, a lock after a hunt. The hit comes with beat 3B + 12 = 204, the close beat 464 copies heads 256 to 448 (four), and the boundary that ends the hunted superframe applies an acquisition without far products, which cannot keep and clears K. The same holds at S = 256 (hit at 108, three heads at the close beat 208), at LANES = 128 (hit at beat 18 or 24) and with a verify that runs into the next superframe. The interface and lds_foe chapters said that a lock after a hunt keeps when its verify ends after the close beat, a condition that KW5 also gives and that never lets a word be kept.
     - medium
     - Text: both chapters now say that a lock after a hunt never keeps the word, because its hit comes before the last close beat of the hunted superframe.
     - Worked case: hunt lock at both S and both LANES. No named test checks that such a lock does not keep.
   * - RF5
     - LANES = 8, S = 256, QPSK, SHIFT = 4. A tracked superframe without a missed head has a gap of 1,000 cycles after its beat 230, past the close beat 208. The gap clears K at its 512th cycle, and the tracking update at the boundary, whose window of heads 0 to 192 ended before the gap, sets K again. A switch whose hit falls after the close beat of the next superframe then keeps a word that was not tracked across the gap, which KW13 was meant to stop.
     - medium
     - Open. A flag set by the gap clear and cleared at the next close beat, which stops the update at the boundary from setting K, would be needed in lds_foe and both models. Text: the Kept word section states the case.
     - Worked case: gap between the close beat and the boundary. ``test_long_gap_clears_the_kept_word`` and ``dv/unit/fsync`` case ``jump_gap`` place their gaps after the last tracked update.
   * - RF6
     - LANES = 8, S = 256. lds_fsync sends no valid beat from the drop of a framing to the hit of the next. A hunt hit comes 3B + 13 input beats after the start of its superframe, so that interval lasts up to about S input beats plus the input gaps within it, and at S = 256 a drop followed by 256 cycles of gaps before the hit reaches S_MAX cycles (at S = 512 a few cycles of gaps do). K is then cleared, the hit clears D, and v3 does not vote in the acquisition after that relock. A gap that comes after the hit clears K but not D, so v3 still votes after a gap of any length there, held back only by its inner-half test.
     - low
     - Text: the Kept word section states that the interval from the drop to the hit counts toward the S_MAX cycles and clears D through K. Open: a gap after the hit would have to clear D as well to treat both gaps alike.
     - Worked case: relock after a drop at S = 256 with gaps. No named test relocks after a drop with v3.
   * - RF7
     - LANES = 8, QPSK, P = 128, SHIFT = 4, w = c = 0. A foreign superframe has A_c = 20,000, inside the step bound, and A_s = 400,000, so m = rnd(420,000, 2) = 105,000. The gate is closed, so T = m and w moves by rnd(105,000, 4) = 6,563 words (320 MHz) while c moves by 1,250. The step bound limits c, not w. Its heads missed, so K stays set (KW14), and a relock in the next superframe can keep that word. FT4 holds only for the fifteen foreign windows in sixteen that the bound drops.
     - low
     - Open. A bound on ``T - w`` in tracking would be needed, or a clear of K by a superframe whose heads mostly missed, which goes against KW14. A kept word that far off is caught as in KW4, through the lock detector of QPSK and the carried target.
     - Worked case: foreign window inside the bound with an unrefined target. ``dv/unit/fsync`` case ``foreign_track`` covers a dropped window in 16-QAM only.
   * - RF8
     - LANES = 8, QPSK, S = 256, P = 64. A relock with the same SEED moves the carrier 30,000 words from w = 0. The seven-head m lies 6,000 words low at 24,000, inside the keep bound, so the word is kept and c = 0. The carried window has A_c = 33,000 and is dropped by the step bound, ``foe_pll_window`` is 0, K is cleared, and the lost lanes restart from the kept word again. The chapter said that a kept word leaves the carrier at most 24,576 words from c, which holds for m and not for the carrier. By a normal approximation from the noise figures of the chapter (m 5,900 words rms, the A_c of 15 heads about 6,400), a move of 1 GHz keeps in 76 % of relocks and then loses the carried target in about 3 %, and a move of 1.2 GHz in 50 % and about 10 %. These figures were not measured.
     - medium
     - Text: the Step bound section gives the distance of the carrier from a kept c, the Carried acquisition window section says that the bound applies to the carried update and what a drop leaves, and the Reacquisition section of the interface chapter names the drop as a cause of late data. Open: the first tracking update after a kept acquisition would have to be exempt from the bound, or the bound measured from m of the acquisition, to close the case.
     - Worked case: move of 30,000 words kept and dropped. ``top_directed8/insert_move_qpsk`` (1 GHz, carried window applied).
   * - RF9
     - LANES = 8, QPSK, P = 64, SHIFT = 0. c is the coarse angle of the previous window, so ``A_c - c`` carries the noise of two seven-head windows, about 13,300 words rms, and a window with A_c = 21,000 after one with -12,000 is dropped with the carrier at 0. By calculation the bound drops about 1.4 % of the genuine windows there, where the chapter said that it lies far outside the noise.
     - low
     - Text: the Step bound section gives the noise and the drop rate at SHIFT = 0, marked as calculated.
     - Worked case: two seven-head windows at SHIFT = 0. The QPSK row at SHIFT = 0 of the agreement table (two runs) saw no drop.
   * - RF10
     - 16-QAM, LANES = 8, S = 256, P = 64, 15 dB. The second word fails with m 9,000 words above the carrier, in the outer half of the next interval, so v2 is the aliased refine(m) and E is set. The carried m of 19 heads passes whatever the check finds: on v2 anywhere on the wrong alias, alone in the inner half, and on E otherwise. With v3 the only failures left at 15 and 14 dB (one in 400 each) had an aliased m, so this unmeasured follow-up is the only case in which a failure occurs there. An aliased word that passes starts the lanes one alias off on an unflagged superframe, where the lock detector is off. The interface chapter did not list E among the ways an aliased word leaves without erasure.
     - medium
     - Text: the interface chapter lists the check right after a failure. Open: the follow-up checks of the natural failures with an aliased m have to be measured, and a rate given.
     - Worked case: aliased failure and its carried check. ``top_directed8/alias_retry`` (E with every vote refused and a correct m), ``test_check_right_after_a_failure_takes_m``.
   * - RF11
     - Draw 10985 without the vote of v3 brings data 991 beats after the deletion in AG9 and 992.125 beats in the Agreement check section of the lds_foe chapter. The two figures cannot both be the result of the same run.
     - low
     - Text. They are two runs. On commit cd685c7 ``python3 dv/model/recovery_stress.py --lanes 8 --first 10985 --count 1`` gives 992.125 beats without the vote and 736.125 with it, counted from the event of the draw in fractions of a beat. ``directed.recovery_report`` of ``dv/model/directed.py`` on ``top_dir_stress_agree_16qam``, the draw without its later quarter turn, gives 991 and 735, counted in whole input beats as its testbench counts them. The runs without the vote replace ``foe.relock_vote`` by a function that returns None. AG9 and the lds_foe chapter now name the run that each figure comes from.
     - Worked case: comparison of AG9 with the chapter.
   * - RF12
     - LANES = 8, 16-QAM, a relock with eleven heads. The acquisition at the end of the first superframe after the lock holds far products, so it clears D, and its own check must read D as set for v3 to vote. The chapter did not say whether the check reads D and E before or after the update that changes them.
     - low
     - Text: the Word updates section says that the check reads D and E as they were before the update.
     - Worked case: D through the two acquisitions of a relock. ``top_directed8/stress_agree_16qam``, which the specification says fails without the vote.
   * - RF13
     - SHIFT = 4, c = 7,165 and a foreign A_c of -524,288 give a step of rnd(-531,453, 4) = -33,216, more than the 2^15 words that the Step bound section gave as the largest step of c.
     - low
     - Text: "up to about 2^15 words".
     - Worked case: largest step of c.

Step inside the head
--------------------

A phase step whose first symbol in the new phase is a head pilot other than pilot 0 was found on noise-free 64-QAM traffic, and the head-phase rule was changed (Head phase in the lds_pll chapter). HS2 and HS3 come from a reader who had only the requirements and the specification and ran the bit-accurate model of the change. HS4 was found by running the -1.5 GHz case of HS2 on other noise seeds. SH1 comes from a later verifier who worked from the specification alone, with the bit-accurate model, and was then measured in the model, and SH2 was found while SH1 was reproduced. SH3 to SH6 were found by running the other paths by which a head pilot in another quadrant can leave unerased through the bit-accurate model after SH2 was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HS1
     - 64-QAM, LANES = 8, S = 512, P = 128, KP 7, KI 12, noise-free grid values. A quarter turn at head pilot 2 of sub-block 1 puts two head pilots in each phase, so the head phase lies 45 degrees from the data after the step. The lane is still pulling in when the pilot at P passes with the guard margin, and 66 unerased data bits after that pilot left wrong (S = 256 and P = 32 with every register at reset and steps in every third sub-block left 2, and 1 with the steps at head pilot 1).
     - high
     - The head phase sums the pilots from the last one that lies atan(4) or more from the pilot before it, so the lane starts in the phase of its data, and takes out the de-rotation advance at the mean position of those pilots. Misses of the test by noise and false starts are calculated in the lds_pll chapter. The end check of the sub-block before the step erases its last two segments, as for a step at pilot 0.
     - ``top_directed8/head_step64``, ``head_step64_single``, ``head_step1_64``, ``head_step3_64``, ``head_step16``, ``head_step_qpsk``, ``pll_lane/head_step_qam64``, ``pll_lane/head_step_qpsk``, ``test_head_phase_starts_after_a_step_in_the_head``.
   * - HS2
     - The step of HS1 at a carrier offset of 2 GHz and 25.58 dB. The pair test compared raw head samples, which turn by 14 degrees per symbol at 2 GHz, against a bound centred on zero, so a quarter step against the rotation read as about 76 degrees and was missed in 10 of 24 heads and polarizations at 2 GHz in the model. With noise seed 23 it was missed in both polarizations, and segment 3 of sub-block 1 of Y left 201 of its 762 data bits wrong without erasure. Calculated miss chances without the turn (``python3 dv/model/head_step.py --untuned --offset 1 1.5 2``) are 2e-4 at 1 GHz, 3.8e-2 at 1.5 GHz and 0.51 at 2 GHz in 64-QAM, and 0.12 to 0.50 in 16-QAM over the same offsets.
     - high
     - The pair product is turned back by the frequency word of the tap to first order before the test (Head phase in the lds_pll chapter), which centres the bound on the carrier advance. The calculated miss chances from 1 to 2 GHz are then close to those at zero offset, 9.2e-3 to 1.0e-2 against 9.0e-3 in 16-QAM at 17.17 dB, and none in 2e7 pairs in 64-QAM at 25.58 dB. The products are registered before the turn and the test, and the sums and offsets for every first pilot are formed beside the test, so the head phase still reaches its table 11 cycles after the tap.
     - ``top_directed8/head_step_2g_64`` and ``head_step_m1g5_64`` (both leave a wrong segment without erasure in the model without the turn), ``pll_lane/head_step_2g_qam64``, ``pll_lane/head_step_m1g5_qam16``, ``test_head_phase_finds_a_quarter_turn_against_the_carrier_advance``
   * - HS3
     - A step at head pilot 2 or 3 in 64-QAM without noise. With the lane started in the new phase, head pilots 0 and 1 vote against pilots 2 and 3, and the in-body pilots disagree with the head turn, so the foreign flag erases sub-blocks k - 1 and k - 2 whole in both polarizations (``head_step3_64``).
     - low
     - Open. The cost is stated in the README. A head decision that votes only pilots i0 to 3 would avoid it and was not built.
     - ``top_directed8/head_step64``, ``head_step3_64``
   * - HS4
     - The channel of ``top_directed8/head_step_m1g5_64`` (64-QAM, 25.58 dB, -1.5 GHz, S = 512, P = 128, KP 7, KI 12, M 42, B16, NARROW) with other noise seeds, in the bit-accurate model with the turned pair test. Noise seed 351 leaves 166 of the 762 counted bits of segment 3 of sub-block 0 of X wrong without erasure in the superframe two after the step, and noise seed 3188 leaves 117 and 106 of 762 in segments 2 and 3 of sub-block 6 of Y in the superframe of the step. Neither sub-block holds the step, and both stay under the quarter of the segment check. Nine of about 230 seeds were run this way, and four more left 41 to 62 wrong bits in a segment.
     - medium
     - The drift rule of the slip chapter. With B16 and NARROW set the walk bound is 32/512 turn, and the BPS angle of the segment of seed 3188 walks 60/512, so that segment is erased. The segment of seed 351 is the last of its sub-block, which the rule now judges as well. With the rule, noise seeds 351, 3188 and 400 to 405 leave no unerased segment or window with more than a quarter of its bits wrong. The 35 partly wrong segments of the clean runs of PS1 whose angle moves at most 44/512 turn were not run again with the misfit part of the rule.
     - ``python3 dv/model/step_probe.py --case dv/tests/cases/top_dir_head_step_m1g5_64qam.json --noise-seeds 351 3188 400 401 402 403 404 405``, ``top_directed8/head_step_m1g5_64``
   * - SH1
     - 64-QAM at 25.58 dB, LANES = 8, S = 256, P = 128, the impairment set at -1.5 GHz, one -pi/2 step at head pilot 2 of sub-block 6 of the fifth superframe (``top_dir_head_step_imp_64qam``). The step turns one lag-1 product of each polarization and the span and far products of that head by a quarter, which moved A_c by 8,276 words and A_s / 3 by 7,939 words in that tracking window of seven heads. Its target lay 8,605 words below the word (581 without the step). Every lane of Y restarted from that target, and lane 0 of Y left segments 0 and 1 of the next superframe wrong without erasure. Of 300 random single steps at head pilot 1 or 2 of sub-blocks 1 to 7 in the same channel (S = 256 or 512, P = 64 or 128, random data, noise and phase seeds), two failed in this way.
     - high
     - A head is left out of the FOE window whole, far product included, when the same stripped lag-1 product of both polarizations has ``|Im| > 2 Re`` and no other product of the head does (Stepped heads in the lds_foe chapter). The carrier turns a product by at most 14.1 degrees inside the capture range, so no word is needed. A test that left out a head for any product apart also removed the heads that read data after a deletion, and with them the refined tracking update before the relock of draw 10985 (``stress_agree_16qam``), which then came one superframe late, so the pattern keeps such heads as before. Two 23-bit adders per product, six bits of pattern logic and two flops, no cycle added. A QPSK head with a step is still kept in 13 % to 43 % of cases. Both failing draws pass, and none of the 300 draws fails with the rule. A step between pilot 3 and the far pilot is not seen and moves a refined word by at most about 400 words at P = 32 (calculated). Bounding each head's contribution was not taken, because a quarter-turned product of full size is inside any bound that a clean head passes.
     - ``top_directed8/head_step_imp64`` (fails on the model without the rule), ``test_head_with_a_step_is_left_out_of_the_tracking_window``, ``test_step_test_bound_is_exact``, ``test_step_test_sees_every_quarter_and_half_step_inside_the_range``, ``test_frequency_estimate_leaves_out_a_head_with_a_step``
   * - SH2
     - The channel of SH1 with one +pi/2 step at head pilot 1 of sub-block 0, the head of the sof beat, of the fourth superframe (symbol 6845) in place of its step. Segment 0, and sometimes segment 1, of one to eight lanes of the next superframe failed the segment check of ``top_directed8``, applied to the bit-accurate model, with 33 of noise seeds 100 to 139, and with none of them without the step. With noise seeds 100 to 109 the same step failed 8 times at 0 Hz, 10 times without transmitter imbalance and skew and 5 times at +1.5 GHz, and a -pi/2 step failed twice. These segments carried zero LLRs rather than decisions in a wrong quarter, because the judge of ``step_probe.py`` without ``--zero-counts``, which leaves zero LLRs out, found none of them with noise seeds 100 to 109.
     - high
     - Fixed. The lane of a head with a step at head pilot 1, 2 or 3 starts in the new phase (HS1), so the head pilots before the step leave a quarter or half turn off. In sub-blocks 1 to LANES - 1 the failed end check of the sub-block before erases head pilots 0 to 2. The completed end check of lane LANES - 1 failed as well, but its erasure stopped at the superframe edge, so head pilot 0 of sub-block 0 left unerased and entered the noise estimate of lds_demap. With noise seed 100 the estimate of the stepped superframe was 21,952 in X and 22,147 in Y against 822 and 1,998 with the step at head pilot 0, and about half of the unerased data LLR bits of the next superframe, which that estimate scales, were zero. With the same seed at P = 64 and 32 and in 16-QAM at 17.17 dB the estimate rose 7 to 16 times as well, and about 30 %, 10 % and 1.4 % of those LLR bits were zero, which stayed below the segment check. Steps at head pilot 2 or 3 of sub-block 0 passed because the head decision erased segment 0. The failed completed check of lane LANES - 1, after a tail status that is not a miss, is now held from the pop and erases head pilots 0 to 2 of sub-block 0 of the next superframe read out in the same polarization (End check in the slip chapter, Flags in the lds_xpose_out chapter, Erasure in the interface chapter), in the RTL, the bit-accurate model and the floating-point model. One flop per polarization. The leave-out rule of SH3 covers this case as well, and the erasure is kept because it also takes those pilots out of the skew update. With the rule the estimates of the stepped superframe in the four settings above lie within 7 % of those with the step at head pilot 0, and at most 0.5 % of the LLR bits of the next superframe are zero. At LANES = 128 one such pilot among the 320 pilots of the estimate at S = 256 and P = 128 would about double it (calculated, not run). These figures were measured in the bit-accurate model by reading the estimate of lds_demap for each superframe (a wrapper not kept in the repository).
     - ``top_directed8/head_step_sof64`` (noise seed 102, 14 segments failed before the rule on the RTL and the model), ``xpose_pair`` (random fail bits of lane LANES - 1 and random end results in every case, five of the seven cases fail without the rule), ``test_step_at_head_pilot_1_of_the_sof_head_leaves_its_pilot_0_erased``, ``test_end_check_of_the_last_lane_reaches_the_next_sof_head``, ``xpose_pair`` (five of its seven cases fail without the erasure), and ``python3 dv/model/step_probe.py --case dv/tests/cases/top_dir_head_step_sof_64qam.json --zero-counts --noise-seeds 100 ... 139`` (33 seeds with a failed segment before the rule, none after it)
   * - SH3
     - The step of SH2 at head pilot 1 of the sof head of the first superframe after the lock (symbol 2749, ``top_dir_head_step_lock_64qam``, noise seed 106). That superframe leaves blanked, but lds_demap takes its noise estimate from it, and no end check precedes its sof head, so head pilot 0 entered the estimate a quarter turn off. The first superframe with data failed the segment check in 15 segments, which carried zero LLRs. With the erasure of SH2 and without the rule below, 9 of noise seeds 100 to 120 failed (``python3 dv/model/step_probe.py --case FILE --zero-counts --noise-seeds 100 ... 120`` with ``leave_out`` of ``dv/model/bitacc/demap.py`` cleared).
     - high
     - Fixed. lds_demap leaves out of the noise estimate every pilot whose hard decision disagrees with its known bits (Noise variance in the lds_demap chapter), one gate per candidate slot in ``lds_demap.sv``. The figures of that chapter give the cost in QPSK, where noise alone moves about one pilot in 1,800 across an axis and leaving them out lowers the mean squared error by 0.31 % at 10.43 dB. None of noise seeds 100 to 120 fails with the rule.
     - ``top_directed8/head_step_lock64`` (fails on the RTL and the model without the rule), ``demap/turned`` (pilots of the window turned by a quarter, fails on the RTL without the rule), ``test_noise_estimate_leaves_out_a_pilot_in_another_quadrant``
   * - SH4
     - The step of SH2 with a gap of 600 cycles in tvalid from input beat 870, after the sof beat of the stepped superframe and before its second head, so that the tail status of the superframe before is a miss (``top_dir_head_step_gap_64qam``, noise seed 102). After a miss the end check of the last lane is not completed, so the erasure of SH2 does not reach head pilot 0 of sub-block 0, and 14 segments of the next superframe failed the segment check with zero LLRs (noise seed 100: 1).
     - high
     - Fixed by the rule of SH3.
     - ``top_directed8/head_step_gap64`` (fails on the RTL and the model without the rule)
   * - SH5
     - The step of SH2 one superframe later (symbol 8893), with a commit of M from 32 to 16 that reaches the superframe at symbol 6844, which the input transposer drops (``top_dir_head_step_drop_64qam``, noise seed 103). The end check held at the pop belongs to the head of the dropped superframe, so head pilot 0 of the stepped head stayed unerased, and 24 segments of the next superframe failed the segment check with zero LLRs. Noise seeds 102 and 103 failed, 100 and 101 did not.
     - high
     - Fixed by the rule of SH3. The held check then erases three pilot slots of the superframe read out after the drop, which costs no data.
     - ``top_directed8/head_step_drop64`` (fails on the RTL and the model without the rule)
   * - SH6
     - ``top_directed8/head_confirm`` (16-QAM at 20 dB, head pilot 0 of sub-block 3 negated). The pilots of the lane confirm the sub-block, so the negated pilot leaves unerased by design and entered the noise estimate, which rose from 1,930 (X) and 1,433 (Y) to 14,039 and 13,500, so the LLRs of the next superframe shrank seven to nine times. The case passed its segment check. ``head_confirm_qpsk`` rose from 1,370 and 1,092 to 7,241 and 6,020.
     - medium
     - Fixed by the rule of SH3. The estimate after the negated pilot is 1,439 and 1,213.
     - ``top_directed8/head_confirm`` and ``head_confirm_qpsk`` (RTL equal to the model with the rule), ``demap/turned``


Hunt energy floor
-----------------

A loss of signal that the equalizer delivers as all-zero input let hunt candidates pass that lay mostly in the zeros, and reacquisition after such a loss could come one superframe late. Every head of a candidate must now carry an energy of at least 6 and at least a tenth of the energy of its four heads (the Hunt section of the lds_fsync chapter). HE2 comes from a reader who had only the requirements and the specification and ran the bit-accurate model of the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HE1
     - LANES = 128, 16-QAM on grid values without noise, S = 256, P = 64, SYNC at reset, the fourth superframe (input beats 768 to 1023) replaced by zeros. The lock is dropped with beat 790. The candidate of beat 1018, lane 36, has three of its heads and all its in-body pilots in the zeros and passes on the six products of its last head. Its framing is in VERIFY without a result when the true start of beat 1024 is hit, so that hit is ignored, and the first superframe with data starts at beat 1792, 3 S after the return, against a bound of less than 3 S. At LANES = 8 the same stimulus in QPSK with data seed 12 gives a false hit from a window with three heads in the zeros, whose second miss drops it in the decision of the true hit, so that hit is lost as well.
     - medium
     - A floor of 6 on the energy of each of the four heads, 1/64 of a head at the QPSK pilot level and a quarter of a head at 0.2 of that level, so a candidate with a head in zeros never passes. A higher floor is not used, because at 0.2 of the level with imbalance a true head often has only 12. A floor on E as a whole was rejected, because a window half in zeros at the full level carries more energy than a whole window at 0.2 of the level. Hits in VERIFY before the first result are still ignored, and the Reacquisition sections of the interface and lds_fsync chapters state the chance that a false hit on signal hides the true one as a condition of the bound. One flop per candidate stage and three per lane in the threshold pipeline.
     - ``top_lanes128/zero_return`` and ``top_directed8/zero_return`` (both late without the floor in the model, and the second also on the RTL without it), ``dv/unit/fsync`` case ``zero_return``, ``python3 dv/model/false_lock.py --heads 200000 --candidates 2000000 --seed 11`` (the figures of the False lock section are unchanged), ``python3 dv/model/low_level.py top_dir_level_qpsk --snr 17 10.43 --superframes 250 --heads`` (no true head at 0.2 of the level below 10)
   * - HE2
     - ``top_dir_zero_return_qpsk`` with the cut superframe filled with Gaussian noise of 8 LSB per component instead of zeros. False candidates in the noise have head energies of 7 to 16, pass the floor and the ratio, and hold VERIFY, so data came 3S after the return with 4 of 7 noise seeds, and with 2 of 4 seeds in ``top128_zero_return_16qam``. At LANES = 128 with 16-QAM and QPSK, P = 64 and 128 and noise of 10 LSB, candidates of beat 1018 or 1019 whose first three heads lie in the noise pass on the products of their last head in the same way.
     - medium
     - Every head must also carry at least a tenth of the energy of the four heads (``10 Eh_k >= Eh_0 + Eh_1 + Eh_2 + Eh_3``). A bound of 1/16 rejected every false candidate after noise of 8 to 12 LSB. From 20 LSB on it kept some, because it lets the strongest head hold 13/16 of the head energy and carry a pass alone, and with QPSK, P = 128, noise of 20 LSB and data and noise seed 18 the data came 3S after the return. A bound of 1/12 is the loosest that makes a pass on one head impossible at the reset HUNT_THR, and it still kept false candidates at 26 and 28 LSB, whose noise heads added a coherent sum. 1/10 kept none, and the weakest of four true heads at 0.2 of the level holds at least 0.113 of their sum. Each chain stage holds the sum of the head energies and the weakest head (28 bits instead of the 1-bit floor flag), and each lane slice compares them in the second stage of its threshold test, so the decision beat is unchanged.
     - ``top_directed8/noise_return`` (late on the model and the RTL without the balance test), ``dv/unit/fsync`` case ``noise_return`` (fails on the RTL without it), model tests ``test_hunt_needs_every_head_above_a_tenth_of_the_four`` and ``test_reacquisition_after_low_level_noise`` (the seed-18 run fails at 1/16), ``python3 dv/model/noise_return.py --seeds 40 --sigma 8 10 12 16 20 24 26 28 32`` (table in the Hunt section of the lds_fsync chapter), ``python3 dv/model/low_level.py top_dir_level_qpsk --snr 9.8 --superframes 6000 --heads``, ``python3 dv/model/false_lock.py --heads 200000 --candidates 2000000 --seed 11`` (figures unchanged)

Phase-step probe
----------------

Quarter and half steps at every pilot position class were passed through the bit-accurate model at LANES = 8 with ``dv/model/step_probe.py`` (test plan, Phase-step probe), and each finding was run on the RTL as a ``top_directed8`` case. PS1 to PS4 come from a reader who had only the requirements and the specification. PS5 to PS8 come from a second reading of the fix of PS3 and of the balance test of HE2, with the bit-accurate model only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PS1
     - 64-QAM at 25.58 dB with the impairment set, from 0 Hz to 1.5 GHz either way. After a quarter step in a segment before the last, some lanes return to the right quarter 20 to 90 symbols later, before the next pilot. The opening and closing pilots of the segment then agree, no rule erases it, and the symbols from the step to the return leave wrong without erasure. In ``step_pull_64qam`` segment 4 of X leaves 132 of its 378 counted bits wrong, while the interface chapter erases the segment of a step and its guard segment. Use case 4 is met, because the output is right from the next pilot. Of the 312 steps of the ``--single`` runs at 0 Hz and P = 128 one symbol after the middle and the last in-body pilot, 6 failed with the impairment set, none without the imbalance and 3 without the skew, so the imbalance, which breaks the quarter symmetry of the constellation at the slicers, is the likely cause of the turn back. The lane traces of the probe show that the BPS makes the turn back. In every such segment with NARROW clear the PLL phase stays within 11/512 turn of the line between the two pilots, while the winning test phase crosses the edge of the +/-pi/4 range and the unwrap count steps, so the BPS angle walks about a quarter turn.
     - high
     - The drift rule of the slip chapter. A 64-QAM segment is erased when the BPS angle of its lane (``bps_slip_angle``) lies 64/512 turn or more from its value at the opening pilot at any symbol up to the closing pilot, 32/512 with NARROW set, or when its mean misfit is at least 27/20 of the mean misfit of lanes 0 to 7 of its polarization over the superframe before. The turn back of these lanes walks the angle about a quarter turn, so the walk erases the segment of ``step_pull_64qam``. Each lane and polarization holds the angle of the opening pilot, a walk flag, a 12-bit misfit sum and the closed flag (23 flops, about 5,900 at LANES = 128), and lds_bps_lane carries the 5-bit misfit of the winning test phase beside its angle (100 flops per lane). lds_pll_lane does not change.
     - ``top_directed8/step_pull_64qam`` (fails without the rule in the model and the RTL), ``dv/unit/slip`` case ``drift``, ``test_walk_from_the_opening_pilot_drifts_a_segment_from_its_bound``, ``test_no_wrong_segment_leaves_unerased``
   * - PS2
     - As PS1 with the step one symbol after the last in-body pilot at P = 128. In ``step_end_pull_64qam`` the lane of X leaves segment N - 1 in the wrong quarter up to symbol S - 1 (371 of 762 bits wrong), and its end check passes, which the slip chapter allows only where noise moves e inside the bounds. The lane of Y erases the same step.
     - high
     - The drift rule judges the last segment as well, from the last in-body pilot to symbol S - 1. The lane of X walks the BPS angle 92/512 turn inside the last segment, beyond the bound of 64/512 with NARROW clear, so the segment is erased, alone. The drift flag of the last segment travels in the end write (``drift``) and lds_xpose_out erases segment N - 1 with it.
     - ``top_directed8/step_end_pull_64qam`` (fails without the rule in the model and the RTL), ``dv/unit/slip`` case ``drift``, ``dv/unit/xpose_pair`` (drift bits), ``test_no_wrong_segment_leaves_unerased``
   * - PS3
     - QPSK at 10.43 dB, P = 64, a loss of signal delivered as all-zero input from symbol 256 of a superframe while locked. A QPSK pilot with a zero component passed, so the zero pilots of the silent sub-blocks passed in turn 0 and, at N = 8, confirmed the heads that the fsync check missed. The silent slots left without the erasure flag and with zero LLRs until the lock was dropped, while use case 6 asks for the erasure flag on output during recovery. At P = 128 (N = 4) they were erased, and in 16-QAM a zero pilot failed. At S = 256 and P = 32 with SYNC L of 9 or more the lock holds through a zero superframe, and in ``top_directed8/silence_n8_qpsk`` (L = 12) its 3,430 data slots left without the erasure flag.
     - medium
     - Fixed. The QPSK pass margin is one least significant bit, so a pilot component must lie strictly on the pilot's side and a zero pilot fails in every turn (slip chapter, Pilot check). Every rule that takes a passing pilot (head vote, segment rule, tail rule, guard segments, foreign flag and the confirmation of missed heads) is mended by that one check. ``top_directed8/qpsk_erasure`` erases 24 of 1,408 segments with a margin of 0 and of 1 alike, within the limit of 28 (``python3 dv/top/top_directed8/gen.py DIR qpsk_erasure``, ``model_erased_segments``), and the model's mean over the five seeds of the slip chapter (Tail rule) moves from 2.84 % to 2.88 % at 9.8 dB and from 1.43 % to 1.41 % at 10.43 dB (``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED``).
     - ``top_directed8/silence_qpsk``, ``top_directed8/silence_n8_qpsk``, ``dv/unit/slip`` case ``silence``, ``test_slip_pilot.py``
   * - PS4
     - 64-QAM at 25.58 dB with the impairment set, 300 MHz and a skew of 0.15T to 0.2T, the top of the range in the requirements. The skew taps do not converge. At LANES = 8, 30 % to 100 % of the slots are erased, and the unerased data carry a hard-decision BER of 2.6e-2 to 3.6e-2 at 0.15T and 8e-2 to 1.3e-1 at 0.18T and 0.2T. In the model at LANES = 128 and 0.2T, output superframes 1 and 2 erase 86 % and 90 % of the slots, and the rest carry a BER of 0.10. At 0.12T the BER falls from 6.7e-3 to 3.2e-3 over three superframes, and 16-QAM at 0.2T and 17.17 dB leaves 5e-3 to 6e-3. The floating-point model on the channel of ``qam64_impaired`` at 0.2T and LANES = 8 over six superframes erases 81 % and leaves a BER of 0.106 on the rest (``python3 dv/model/float_model.py`` on that case file with the skew changed), so the limit lies in the method rather than in the fixed-point chain.
     - high
     - Open. No case asserts a BER bound for 0.2T in 64-QAM, and the segment check passes such data.
     - Not covered (model runs only)
   * - PS5
     - ``top_dir_silence_qpsk`` at LANES = 8 with its silence replaced by 66 symbols from stream symbol 10,187 (symbols 62 to 127 of sub-block 3 of superframe 2, over the pilot at 64 only), delivered as Gaussian noise of 2 LSB per component. The noise pilot passed whenever both components rounded to nonzero values and took the head turn with a chance of 1/4. 66 slots of X left without the erasure flag with noise seed 4, and one polarization escaped in 5, 7, 10, 7 and 5 of 24 seeds at 1, 2, 3, 5 and 10 LSB.
     - medium
     - Fixed. A QPSK pilot must also reach a side sum of 32, half the pilot level (slip chapter, Pilot check). No seed escapes at any of those noise levels. Margins of 4 to 16 were measured as well and rejected, because each one breaks the limit of ``qpsk_erasure``.
     - ``top_directed8/silence_noise_qpsk`` (a wrong segment without erasure in the model under the former rule), ``dv/unit/slip`` case ``silence`` (faint pilots, fails on the former RTL), ``test_qpsk_pilots_pass_off_the_axes_and_away_from_the_origin``
   * - PS6
     - ``top_directed8/qpsk_erasure`` with a QPSK margin of 0. The specification gave 21 erased segments of 1,408 for it, but the model of the base gives 24, the same as with a margin of 1.
     - low
     - Fixed in the slip chapter (noise erasures) and in PS3, which now give 24 with the command that measures it.
     - ``python3 dv/top/top_directed8/gen.py DIR qpsk_erasure``
   * - PS7
     - ``top_dir_silence_qpsk`` with a silence of 50 symbols from stream symbol 10,195 (symbols 70 to 119 of sub-block 3, between the pilots at 64 and 128) as zeros or as noise of 1 or 2 LSB. No pilot lies in the loss, so 50 to 100 slots leave without the erasure flag, while the interface chapter said that every slot of a silent sub-block is erased.
     - low
     - Specified. The interface chapter (Erasure) and the slip chapter (Pilot check) now limit the claim to a loss that covers a pilot position of the lane, and state that a dropout shorter than P between two pilots leaves its slots without the erasure flag. No detector outside the pilots was added.
     - Not covered (model runs only)
   * - PS8
     - ``top128_zero_return_16qam`` in QPSK, S = 256, P = 64, with a second dropout of 3 zero symbols over head pilots 0 to 2 of sub-block 0, 1 or 2 of the first superframe after the return. The weakest head then holds 64 of 1,216, below a tenth, so the true candidate fails the balance test, and data follow 3 superframes after the first return instead of 2.
     - low
     - Specified. The Reacquisition section of the fsync chapter states that such a superframe fails the balance test and that R is the first beat whose symbols all carry the signal, which lies after the dropout. Counted from there, the bound holds.
     - Not covered (model runs only)

64-QAM drift
------------

A 64-QAM lane whose phase moves inside a segment, beyond the BPS test phases or back after a step, left its pilots in one quarter and its last symbol inside the end bound, and the segment left wrong without erasure. lds_slip now erases a 64-QAM segment whose BPS angle walks from its value at the opening pilot, or whose BPS misfit is high against the reference lanes of the superframe before (Drift in the lds_slip chapter, which gives the cost on clean traffic).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DF1
     - LANES = 128, the acceptance channel of ``top128_track_64qam`` (64-QAM, 25.58 dB, S = 512, P = 64, KP 5, KI 11, joint mode, M 48, ``BPS.NARROW``, 300 MHz) in one noise draw of eight superframes. In the superframe that starts at input beat 2048, segment 4 of sub-block 42 of X leaves 100 of its 378 data bits wrong. The lane does not track, and its winning test phase climbs to 31, the last with NARROW, by symbol 176, falls to 14 inside segment 4 (symbols 264 to 304) and returns to 31. The pilots at 256 and 320 pass in turn 0, inside the loose bound. Other noise draws of the channel leave such segments before the last and as the last segment of their sub-block.
     - high
     - The drift rule. The fall from test phase 31 to 14 turns the angle by 34/512 turn, beyond the walk bound of 32/512 with NARROW set, and a lane held at its outermost test phase raises its misfit. The draw of the failing case was not reproduced, and nine draws of the same channel that left wrong segments, among them draw 28, whose angle walks only 22/512 turn and which the misfit erases, leave none with the rule.
     - ``top_lanes128/track_draw28_64qam`` and ``track_draw79_64qam`` (both fail without the rule in the model and the RTL), ``python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 128 --set '{"noise_seed": N}'``, ``test_misfit_drifts_a_segment_from_its_ratio_to_the_reference``

Review of the drift rule
------------------------

These rows come from a review of the drift rule with the bit-accurate model alone, in which stimuli were spliced into the acceptance channel and the reference R, the segment misfits and both parts of the rule were logged. RD1, RD2 and RD4 are fixed in the model, the RTL and the slip chapter. RD3 is stated in the slip chapter (Drift).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RD1
     - ``top128_track_draw28_64qam`` at LANES = 128 with zeros on both polarizations at stream symbols 65,606 to 65,705 (symbols 70 to 169 of lane 0 in the first superframe after the lock). R of that superframe rises from 43,627 to 46,093 (5-bit misfit), and the wrong last segment of X, lane 74 in the next superframe (103 of 378 bits wrong), leaves without erasure. Forty zero symbols in lane 5 are enough, and one zero sub-block among lanes 0 to 7 raised R by 30 % with noise seed 2.
     - high
     - Fixed. At every segment close R ranks the segment sums of lanes 0 to 7 and adds only the four in the middle, with 2^k = 4 S / P (slip chapter, Drift). With ``python3 dv/model/lock_detect.py --case top128_track_draw28_64qam --lanes 128 --silences SILENCES`` (7-bit misfit), R of X in the superframe of the zeros rises by 0.6 % for the zeros of the case, by 0.5 % for zeros on symbols 70 to 109 of lane 5 and by 0.1 % for a zero sub-block in lane 3, and by 0.2 % for that sub-block with noise seed 2 (``--set '{"noise_seed": 2}'``). The sum of every symbol of lanes 0 to 7 rises by 5.6 %, 2.8 %, 22 % and 22 % in the same runs. The wrong segment is erased in all of them. Zero sub-blocks in lanes 2 and 6 raise R by 4.8 %, and in lanes 1, 4 and 7 by 50 %, so a loss in three or more reference lanes within one segment still raises the bound. A reference in which each segment that the drift rule flags adds the mean segment sum of the reference before was tried first and left the segment unerased, because no misfit judges the first superframe after a lock.
     - ``top_lanes128/track_draw28_gap_64qam`` (fails with the sum of every symbol in the model and the RTL), ``slip/drift_reference`` (fails on the RTL with that sum), ``test_lost_reference_lanes_leave_the_misfit_bound``, ``test_the_reference_keeps_the_middle_segment_sums_of_lanes_0_to_7``
   * - RD2
     - ``top128_track_64qam`` at LANES = 8, ten superframes. The BPS window is clipped at both ends of the sub-block, and the mean misfit per segment reads 8.26, 9.17, 9.17, 9.04, 9.07, 9.15, 9.18 and 8.29 (5-bit misfit), so segments 0 and 7 face a bound about 10 % higher against their own statistic. The segment of RD1 is a last segment.
     - medium
     - Fixed. Segments 0 and N - 1 drift by their misfit when 20 F_s reaches E = B - floor(B M / (8 P)), B being the bound of the inner segments, because a window that fills to 3/4 on average over the M/2 symbols next to an end scales their misfit by about 1 - M / (8 P) (slip chapter, Drift). On clean traffic the mean misfit of the edge segments lies within 0.015 of that factor at 0.1T and up to 0.057 below it without skew, for M of 16, 32 and 48 and P of 32, 64 and 128 (table and command in the slip chapter). Noise draw 178 of ``top128_track_64qam`` at LANES = 128 left the last segment of sub-block 74 of X in output superframe 1 unerased with more than a quarter of its bits wrong against the inner bound, and the edge bound erases it. The cost table of the slip chapter adds 86 instead of 72 segments at 25.58 dB and 0.1T, and 59 instead of 49 without skew.
     - ``top_lanes128/track_draw178_64qam`` (fails with the inner bound on every segment in the model and the RTL), ``slip/drift_edge`` and ``slip/drift_edge_ratio`` (fail on the RTL with the inner bound), ``test_edge_segments_drift_from_a_bound_lowered_by_their_clipped_window``
   * - RD3
     - ``top128_track_64qam`` at LANES = 8, 25.58 dB. A commit with ``LOAD_C`` of identity C and both freezes set erased 29 of 128 segments of its superframe through the drift rule, all right, and R rose by 26 %. An input level scaled by 0.9 or 1.1 from a superframe on erased 43 or 77 of its 128 segments, and R of the next superframe rose by 29 % or 44 %.
     - low
     - Specified in the slip chapter. R is kept across such changes, and the chapter states that the superframe of the change can lose many right segments and that the misfit part is weaker in the next.
     - Not covered (model runs only)
   * - RD4
     - ``top128_track_64qam`` with skew 0 instead of 0.1T. The mean misfit of the reference falls to about a third, the 5-bit misfit moved in steps of about a quarter of its mean, and the rule erased 4.4 % of the segments at LANES = 128 and up to 7 % at LANES = 8, nearly all right. ``lock_detect.py --tight --drift`` with ``"skew": 0.0`` and 62 superframes, seed 11, added 484 segments, every one with under 2 % of its bits wrong.
     - high
     - Fixed. The misfit drops three bits and saturates at 127 (lds_bps chapter), and a segment must also lie ``FIT_FLOOR`` = 12 above the reference mean (slip chapter, Drift). With the ranked reference of RD1 the same run adds 5 segments, and the LANES = 8 runs of the cost table at 25.58 dB add 49 of 23,040 without skew and 72 with 0.1T. At LANES = 128 without skew, seed 11 adds 11 of 12,288. These figures precede the edge bound of RD2. The wrong segments of ``step_pull_64qam``, ``step_end_pull_64qam``, draws 28 and 79 and the LP6 segment of seed 401 are still erased.
     - ``slip/drift`` (the floor decides), ``slip/drift_ratio`` (the ratio decides), ``test_the_reference_keeps_the_middle_segment_sums_of_lanes_0_to_7``, ``test_misfit_drifts_a_segment_from_its_ratio_to_the_reference``, the cost table of the slip chapter

Anchored word after a relock
----------------------------

At LANES = 8 with P = 128 a 64-QAM relock acquires its FOE word from the unrefined mixed word of seven heads, which transmitter skew can move beyond the pull-in of the lanes, and data then comes later than three superframes. A rule was built by which an unrefined 16-QAM or 64-QAM acquisition after a relock with the same SEED took the refined mixed word where the tracked word of the old lock refined to the same word and both lay within 3/4 of the alias limit of it (the anchored word). AN1 is the fault that led to the rule, and AN2 to AN4 record the limits that runs of the bit-accurate model found. AN3 led to the bound. The rule with its hardware paragraph, these rows and the rule in the bit-accurate model were later read by a reviewer who had only the requirements, the specification and the bit-accurate model, and who ran ``dv/model/relock_rate.py`` with carrier moves at 0.15T and 0.2T. That review found RA1 (Review of the anchored word and the edge bound below), and the rule was withdrawn from the RTL, the bit-accurate model and the unit reference, so that the FOE behaves as it did before the rule. The lateness is listed in the known issues and described in the lds_foe chapter (Unrefined word at P = 128). The options ``--no-anchor``, ``--no-reach`` and ``--alias`` of ``relock_rate.py`` named in these rows and in RA1 left the script with the rule. AN5 was found in the withdrawal.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AN1
     - Draw 10373 of the recovery stress at LANES = 8: 64-QAM at 25.5 dB, S = 256, a commit from P = 32 to P = 128, then a framing jump of 1,519 symbols that lds_fsync takes over by a switch. The seven-head mixed word after the switch lies 1,880 words above the 300 MHz offset, the 64-QAM lanes do not pull in, the departure, slip and pilot rules erase their output, and data comes 990 beats after the jump against 768, in the model and the RTL. Over 120 framing jumps in 64-QAM at S = 256 and P = 128 (``python3 dv/model/relock_rate.py --fmt 64qam --count 120``) 23 came late, and 4 of 60 in 16-QAM. The mixed word of such a window lay 1,631 words above the carrier on average, against 666 words at S = 512 (``--s 512``) and 42 words below it without skew (``--set '{"skew": 0.0}'``).
     - high
     - Open. A rule that refined the word around the old tracked word was built and withdrawn, because of RA1. With it and the bound of AN3 the 64-QAM and 16-QAM runs of 120 jumps brought 7 and 9 late (1 and 3 without the bound), and the draw brought data 478 beats after the jump. Without it 23 and 13 of 120 come late on the present model, as before the rule, and the draw brings data 990 beats after the jump (table of the lds_foe chapter, Unrefined word at P = 128). An inner-half test on the tracked word, as in the vote of v3, was weighed and not built, because the skew error of the tracked words at 0.1T (1,631 words on average) lies close to the inner-half bound of 2,048 words at P = 128. A coarse sum balanced against skew (AN3) would remove the cause. Listed in the known issues.
     - ``top_directed8/stress_jump_64qam`` (late in the model and the RTL, a known issue), ``fsync/jump_unrefined`` (the unrefined word after the switch against the reference), ``test_unrefined_64qam_relock_comes_late_without_wrong_output``, ``dv/model/relock_rate.py``
   * - AN2
     - A carrier that moves at a relock with the same SEED (KW4) in 16-QAM, S = 256 and P = 128. Where the mixed word of the new window also lies beyond the alias limit on the side of the old tracked word, both refine to the same wrong alias and the anchored word lies 8,192 words (400 MHz) off. With moves of -3,000, -5,000 and -8,192 words (``relock_rate.py --fmt 16qam --count 40 --move WORDS --no-reach``) this happened in 1 of 18, 3 of 5 and 1 of 1 anchored draws, and with the bound of AN3 in none of 7, 2 of 3 and none of 0. No draw left a segment wrong, because the lock detector is on in 16-QAM at P = 128. In 64-QAM no anchored word lay off with moves of plus or minus 3,000, 5,000 and 8,192 words, 82 anchored draws without the bound and 43 with it, because its mixed word lies inside the alias limit.
     - medium
     - Withdrawn with the rule (AN1). Without it the acquisition takes the unrefined m, which carries its own error and no alias step, and lanes that do not pull in are erased. A lane that starts one alias off keeps its pilots in place, so the lock detector and the 64-QAM drift rule are what erase it.
     - Not covered (model runs only)
   * - AN3
     - A skew of 0.15T to 0.2T, S = 256 and P = 128. The mixed word of the relock window lies 3,435 words above the carrier on average in 64-QAM at 0.2T and 3,861 in 16-QAM, and m and v3 carry errors of the same sign, so both can lie beyond the alias limit and agree on the wrong alias. Without a bound on them the anchored word lay one alias off in 3 of 76 anchored 64-QAM draws and 7 of 66 16-QAM draws at 0.2T, and in 4 of 79 16-QAM draws at 0.15T, of 120 each (``relock_rate.py --set '{"skew": 0.2}' --no-reach``). In 64-QAM draw 98 at 0.2T the lanes started one alias off and two segments left wrong without erasure, where the design without the rule brought data late and left none. That is unflagged wrong output in place of late data.
     - high
     - The bound that m and v3 must both lie within 3/4 of the alias limit of their common refined word (3,072 words at P = 128) was built, and with it no anchored 64-QAM word lay off at 0.1T, 0.15T or 0.2T. It did not hold against a carrier move at the relock (RA1), and it was withdrawn with the rule (AN1). Without the rule no run of the lds_foe chapter leaves a segment wrong or a moved slot unerased, and 75 and 105 of 120 64-QAM jumps come late at 0.15T and 0.2T. A coarse sum balanced against skew as it is against imbalance would remove the cause, and was not designed.
     - ``top_directed8/jump_reach_64qam`` (draw 98, which left two wrong segments with the rule and without the bound in the model, and leaves none without the rule), ``test_aliased_64qam_relock_at_02t_leaves_no_wrong_segment``, ``dv/model/relock_rate.py``
   * - AN4
     - A first lock at LANES = 8, S = 256 and P = 128 has no tracked word, and its second word of eleven heads carries the same kind of skew error (1,011 words on average in 64-QAM at 0.1T). Data came later than three superframes after the first input beat in 1 of 60 first locks in 64-QAM, 3 of 40 in 16-QAM and 4 of 40 in QPSK (``relock_rate.py --first-lock``), with second words 2,359 to 2,534 words off in the late 16-QAM and 64-QAM draws. A framing jump inside the first tracked superframe of a lock, whose missed heads leave K clear, is not anchored either (draw 57 of the 64-QAM run of AN1).
     - medium
     - Open, listed in the known issues. On the model without the rule the same runs again bring 1, 3 and 4 first locks late, and the eleven-head second word of a first lock lay 1,295 words above the carrier on average in 64-QAM (the 1,011 words above are those of the eleven-head words after a jump that was hunted again).
     - Not covered (model runs only)
   * - AN5
     - A hit whose beat reaches lds_foe right after exactly S_MAX idle cycles, with K and V set before the gap (``dv/unit/fsync`` case ``jump_gap_hit``, 16-QAM at P = 64). K is cleared at the end of the cycle in which the idle count reaches S_MAX, so the hit in that cycle saw K set and set D, while the Kept word section of the lds_foe chapter, the bit-accurate model and the unit reference clear K first and hold no relock word. The anchor flag of AN1 had its own test of the idle count, and the same timing in D, which is older than the rule, was found by reading when the flag was withdrawn. ``lds_foe_chk`` fails the case on that RTL. Whether an output of the case differed was not measured, because the assertion stops the run.
     - low
     - Fixed. A hit sets D only while the idle count is below S_MAX.
     - ``fsync/jump_gap_hit`` (the assertion of ``lds_foe_chk`` that a hit after a long gap leaves D clear), ``fsync/jump_gap_hit_short`` (one idle cycle less, where the reference holds the relock word)

Review of the ranked reference and the superframe-edge pilots
-------------------------------------------------------------

The ranked misfit reference of RD1 and the erasure of the sof head pilots of SH2 were read by a reviewer who had only the requirements, the specification and the bit-accurate model, and who spliced stimuli into the model and logged R, the segment misfits, the tail status, the held end check and the noise estimate of lds_demap per superframe (wrappers not kept in the repository). The bound ``max(ceil(27 R / 2^k), 20 (ceil(R / 2^k) + 12 P))`` agrees with the two conditions of the model for 600,000 random pairs of R and F_s over LANES of 2 to 128 and every S and P, and R is the same for every order of equal sums. The Drift text was read against ``fit_reference``, ``reference_shape`` and ``drift`` for the scale 2^k, the settings that void R, the first superframe after a lock and the last segment, and the held end check against the model for a reset, a change of P and the two polarizations, and no fault was found there. Gaps of 100 and 400 cycles at the superframe edge were run and keep the erasure of SH2. The cost rows at 25.58 dB with 0.1T and without skew were rerun with the command of the slip chapter and gave exactly the figures of its table before the bound of the edge segments (72, 63, 40 and 58, and 49, 44, 42 and 41). RR1 to RR3 concern the ranked reference and SE1 to SE4 the sof head pilots.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR1
     - ``top128_track_draw28_64qam`` at LANES = 128 with zeros on symbols 192 to 255 of sub-blocks 2 and 6 of the first superframe after the lock (stream symbols 66,752 and 68,800, 64 each). R of X rises by 1.4 %, from 90,448 to 91,707, and the wrong last segment of lane 74 of X in the next superframe (103 of 378 bits wrong) leaves without erasure. Without the loss its mean misfit lies only 1.9 % above the ratio bound (1.376 times the reference mean against 1.35), and its walk stays below the bound, so any rise of R beyond that lets it through. The same 64 symbols in sub-blocks 1, 4 and 7 raise R by 7.6 %, as zeros, and by 6.7 % as noise of 2 LSB, and the segment leaves with 107 of 378 bits wrong in both runs. The same symbols in sub-block 3 alone raise R by 0.2 %, and the segment is erased. In the runs of the Drift section with whole zero sub-blocks in lanes 2 and 6, or 1, 4 and 7, the misfit part does not flag the segment either (1.300 and 0.925 times the reference mean). It is erased there only because the loss changes the path of the lane, and its walk then reaches the bound.
     - high
     - Fixed by the lower bound E of segments 0 and N - 1 (RD2, slip chapter, Drift), because the segment is the last of its sub-block. At M = 48 and P = 64 E lies 9.4 % below B, and the segment now leaves erased in every run of this row, by its misfit alone in the runs with zeros. Its 20 F_s lies 12.5 % above E without the loss, 9.3 % above with the zeros in sub-blocks 2 and 6 (R of X 91,707), 9.8 % with noise of 2 LSB there (91,816), 3.3 % with the zeros in sub-blocks 1, 4 and 7 (97,281) and 5.1 % with the noise there (96,591). A loss that raised R of X by about 12.5 % would still let it through. With the whole zero sub-blocks of the Drift section its 20 F_s lies 6.2 % above E in lanes 2 and 6 (R of X 94,830) and 24 % below E in lanes 1, 4 and 7 (136,006), where only its walk erases it, as before the lower bound. The margins were logged by a wrapper of the model that is not kept in the repository.
     - ``top_lanes128/track_draw28_64qam`` without the loss. With the loss model runs only: ``python3 dv/model/lock_detect.py --case top128_track_draw28_64qam --lanes 128 --silences '[[66752, 64], [68800, 64]]'`` and ``--silences '[[66240, 64], [67776, 64], [69312, 64]]'`` print ``0 wrong left []``.
   * - RR2
     - LANES = 4, ``top128_track_64qam`` with ``--set '{"superframes": 6}'``. G is 4 and one sum is dropped at each end, so a zero sub-block in lane 1 of the fourth superframe raises R formed over it by 10.7 % (39,289 to 43,479 in X), and zero sub-blocks in lanes 1 and 2 raise it by 124 % (to 88,240). The Drift section states that a loss in one or two reference lanes leaves R nearly unchanged, which holds at G = 8 only.
     - low
     - Fixed in the text. The Drift section gives the limit per G, with the figures of this row.
     - Model runs only: ``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 4 --set '{"superframes": 6}' --silences '[[6656, 512]]'`` and ``--silences '[[6656, 512], [7168, 512]]'``
   * - RR3
     - ``top128_track_64qam`` at LANES = 8 over ten superframes. R formed over the first superframe after the lock is 88,385 and 87,692, against 73,688 to 77,579 from the third on (about 17 % higher), and 79,200 and 78,761 over the second. In ``top128_track_draw28_64qam`` at LANES = 128 it is 90,448 in X against 82,542 over the second superframe. The second superframe after a lock is therefore judged against a bound about 10 % to 17 % above that of steady traffic. The Drift section gives the ratio of the kept sums to the mean only from the third superframe on. No wrong segment was found that this alone lets through, and the segment of RR1 lies in such a superframe.
     - low
     - Fixed in the text. The Drift section states it with the figures of this row, and why R is still formed over that superframe.
     - Model runs only: ``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 8 --set '{"superframes": 10}' --silences '[]'``
   * - SE1
     - ``top_dir_head_step_sof_64qam`` with S = 512 and P = 64 (N = 8) and its step a half turn at head pilot 1 of sub-block 0 of the fourth superframe (stream symbol 12,989). The fsync check of that sof head misses, so the tail status of the superframe before is a miss and no end check is held. The pilots of sub-block 0 all pass with one turn and confirm the miss, so nothing erases head pilot 0, which leaves half a turn off. The noise estimate of the superframe is 19,657 in X and 17,668 in Y against 931 and 502 without the step, and 44 % and 36 % of the unerased data LLR bits of the next superframe are zero (none without the step). Noise seeds 100 to 109 all fail alike, and so does S = 256 with P = 32 (18,521 and 18,177). With quarter steps the sof head check misses in 1 (+pi/2) and 5 (-pi/2) of noise seeds 100 to 111 at -1.5 GHz, with estimates of 7,900 to 11,200 and 3 % to 8 % zero LLR bits in the next superframe, and in none at 0 Hz. At N = 2, as in SH2, the miss is not confirmed and sub-block 0 is erased whole.
     - high
     - Fixed by the rule of SH3, which leaves the turned pilot out of the noise estimate. With noise seeds 100 to 109 at S = 512 and P = 64 the estimate of the superframe of the step is 607 to 845 in X and 614 to 754 in Y (618 and 712 with seed 102), at most 0.1 % of the unerased data LLR bits of the next superframe are zero, and no segment fails the segment check. At S = 256 and P = 32 the estimates are 827 to 1,158 and 640 to 1,202, with at most 0.5 % zero. With the quarter steps the sof head check misses in the same 6 of 48 runs, the estimates stay within 502 to 1,041 and at most 0.2 % are zero. Head pilot 0 still leaves turned without the erasure flag in all of these runs, as a pilot slot (interface chapter, Erasure).
     - ``top_directed8/head_half_sof64`` (noise seed 102), which fails with 10 wrong segments on the RTL of commit bc71828, before the erasure of SH2 and the rule of SH3. ``python3 dv/model/step_probe.py --case dv/tests/cases/top_dir_head_half_sof_64qam.json --zero-counts --noise-seeds 100 101 102 103 104 105 106 107 108 109`` finds no wrong segment, and 8 of the 10 seeds fail with the rule switched off in the model (``demap.leave_out``). S = 256 and the quarter steps are model runs only.
   * - SE2
     - ``top_dir_head_step_sof_64qam`` as it is (S = 256, P = 128, the quarter step of SH2), with a tvalid gap of 420 cycles before input beat 860, which lies in sub-block 0 of the fourth superframe. The third head of that superframe comes more than 2S - S/LANES cycles after the eof beat, so the timer makes the tail status a miss and no end check is held. The sof head check matches, so sub-block 0 is not erased, and head pilot 0 leaves a quarter off. The estimate is 21,141 in X and 24,224 in Y (21,952 and 22,147 with noise seed 100, the figures of SH2 before its fix), and 45 % and 53 % of the unerased data LLR bits of the next superframe are zero. With a gap of 400 cycles the tail status matches and the pilot is erased. Any N fails this way, and the interface chapter allows gaps of any length.
     - high
     - Fixed by the rule of SH3 (SH4 is this case with a gap of 600 cycles). With gaps of 420, 440 and 600 cycles before input beat 860 and noise seeds 100 to 109, head pilot 0 still leaves a quarter off without the erasure flag, the estimates are 647 to 2,859 in X and 692 to 2,241 in Y (934 and 807 with seed 102), at most 2.4 % of the unerased data LLR bits of the next superframe are zero, and no segment fails the segment check. Seed 107 gives 2,859 in X with a gap of 400 cycles as well, where the pilot is erased, and 1,615 and 3,750 without any step.
     - ``top_directed8/head_step_gap64``. The gaps and seeds of this row are model runs only.
   * - SE3
     - ``top_dir_head_step_sof_64qam`` with a commit of M (32 to 40) made in the second superframe, so that the third superframe is dropped, and noise seed 100. The end check of the last lane of the second superframe is completed with the sof head of the dropped superframe and held for the fourth, whose sof head carries the step. Head pilot 0 of the fourth superframe leaves a quarter off, its estimate is 21,979 in X and 23,698 in Y, and 46 % and 51 % of the unerased data LLR bits of the fifth superframe are zero. The lds_xpose_out chapter names only the opposite case, pilots erased needlessly after a drop. The interface chapter (Erasure) says that the check is completed with the head of the sub-block that it erases, which a drop makes untrue.
     - medium
     - Fixed by the rule of SH3 (SH5 is this case with M going to 16 and noise seed 103), and the interface chapter (Erasure) now states the drop case. With the commit to M = 40 and noise seeds 100 to 109 one superframe is dropped in every run, head pilot 0 of the stepped head leaves a quarter off without the erasure flag in 7 of them, the estimates are 575 to 1,020 in X and 677 to 1,850 in Y, at most 2.3 % of the unerased data LLR bits are zero, and no segment fails the segment check.
     - ``top_directed8/head_step_drop64``. M = 40 and the seeds of this row are model runs only.
   * - SE4
     - ``top_dir_head_step_sof_64qam`` with its step at head pilot 1 of the sof head of the first superframe after the lock (stream symbol 2,749) and noise seed 102. No end check comes before that head. The superframe is blanked, but lds_demap takes its estimate from it, 21,646 in Y, and 46 % of the unerased data LLR bits of Y in the second superframe after the lock are zero. The first superframe after a reset has no end check before it either, which was not run.
     - medium
     - Fixed by the rule of SH3 (SH3 is this case with noise seed 106). With quarter and half steps at stream symbol 2,749 and noise seeds 100 to 109 the superframe leaves blanked, the estimates taken from it are 688 to 2,000 in X and 916 to 1,905 in Y (1,296 and 1,409 with seed 102 and a quarter step), at most 1.6 % of the unerased data LLR bits of the second superframe after the lock are zero, and no segment fails the segment check. With a one-cycle reset in the third superframe of the same channel and the step at head pilot 1 of the sof head of the first superframe after the reset (stream symbol 8,893), at most 2.2 % are zero and no segment fails. Seed 108 with a quarter step leaves 69 % and 56 % of the second and third superframes after the lock erased, the estimate of the third is 6,656 in X, and 8.0 % of the unerased data LLR bits of X in the fourth are zero, without a wrong segment. The same channel without the step erases none of them. The cause was not traced.
     - ``top_directed8/head_step_lock64``. The other seeds and the reset are model runs only.

Review of the anchored word and the edge bound
----------------------------------------------

The anchored word of the lds_foe chapter as it then stood (AN1 to AN4, since withdrawn) and the lower bound E of the edge segments in the Drift section of the slip chapter (RD2) were read by a reviewer who had only the requirements, the specification and the bit-accurate model, and who did not read the RTL. The only RTL runs were ``top_directed8/jump_move_64qam``, which RA1 added, and ``top_directed8/jump_reach_64qam``, which passed. The conditions of the anchor, the load of A by a hit, its clear by every applied update with far products and the bound of 3/4 of the alias limit agree with ``prepare`` and ``run`` of ``dv/model/bitacc/foe.py``, and the three-bit test of the hardware paragraph selects exactly the interval of ``near``. QPSK, a change of SEED, a hit after a gap of S_MAX cycles, a relock inside the first tracked superframe, two hits before an acquisition with far products and a commit of S or P were followed through the rules and the model code, and they gave no fault beyond AN4. At LANES = 128 every acquisition window with far products holds far more than the 26 heads of the 16-QAM and 64-QAM gate at P = 128, so the rule cannot act there. These cases were read and not run. Two framing jumps one and two superframes apart, made by a wrapper of ``relock_rate.py`` on draws 0 to 59 of 64-QAM at 0.1T and 0.2T, gave 14 to 51 anchored acquisitions per run, none beyond the alias limit, and no wrong segment or moved slot with or without the rule. The 64-QAM row at 0.2T of the first table of the Anchored word section, since removed with the rule, was run again with its command and gave its figures (79 late of 120, 36 anchored, no anchored word beyond the alias limit).

``E = B - floor(B M / (8 P))`` agrees with ``misfit_bounds`` of ``dv/model/bitacc/slip.py``. The window of the lds_bps chapter is clipped for M/2 symbols at the start of a sub-block and M/2 - 1 at its end, so the expected share is lower by 1/(4 P) in segment 0 and higher by as much in segment N - 1, which explains part of the difference between the two in the table of the Drift section. The 0.1T columns of that table for M = 48 with P = 32 and for M = 16 with P = 128 were run again with its command and gave its figures. With ``BPS.NARROW`` clear, with ``BPS.B16`` set, and with both, the same two settings put the edge segments within 0.012 of the factor at 0.1T (0.805 to 0.823 against 0.812, and 0.978 to 0.991 against 0.984). The cost row at 25.58 dB and 0.1T was run again with its command and gave 86 added segments, 77 (53) of them with under 1/16 (2 %) of their bits wrong, in 71 sub-blocks, as in the table. In the same setting the edge bound raises the erasures of segments 0 and 7 from 0 and 7 to 6 and 15, against 10.8 on average for an inner segment. The segment counts per position, with the drift rule off, with E and with E = B, were taken by a wrapper of the model that is not kept in the repository. In the first superframe with a reference, which faces the raised R of RR3, neither bound added a segment in the runs of RE2.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RA1
     - 64-QAM, S = 256, P = 128 and a skew of 0.2T, with the carrier moved by -3,000 words (146 MHz) at a framing jump with the same SEED (KW4), draws 0 to 119 of ``python3 dv/model/relock_rate.py --fmt 64qam --count 120 --set '{"skew": 0.2}' --move -3000``. The tracked word of the old lock carries the skew error of its own windows, so after a move against the sign of that error v3 lies about 6,000 words above the new carrier, in the upper alias interval, and an m whose skew error exceeds 5,120 words agrees with it there. 11 draws were anchored, and 7 of their words lay one alias (8,192 words) above the carrier. In draw 108 m lies 5,882 words and v3 6,070 words above the carrier, the anchored word lies 8,188 words off, and two segments leave wrong without erasure. The same draw without the rule (``--no-anchor``) leaves no wrong segment, so the rule puts unflagged wrong output in place of late data (use case 6). With a move of -5,000 words 6 of 7 anchored words lay one alias off, and draw 29 left one segment wrong without erasure against none without the rule. With -2,000, -4,000 and -6,000 words 3 of 11, 4 of 5 and 5 of 6 lay off, without a wrong segment. At S = 512 and -3,000 words none of 16 anchored words in 60 draws lay off (``--s 512 --count 60``). In 16-QAM at 0.2T and -3,000 words 6 of 15 anchored words lay off, without a wrong segment, and in 64-QAM at 0.15T and -3,000 words none of 7 did. The moves of the Anchored word section and of AN2 were run at 0.1T only, where m lies 1,631 words above the carrier on average, against 3,435 words at 0.2T.
     - high
     - Fixed by withdrawing the rule (AN1). Before that it gained little in these runs (104 late of 120 against 108 without it at -3,000 words, and 106 against 107 at -5,000). The m of the words one alias off lay 5,115 to 7,894 words above the carrier, so neither a bound on m of half the alias limit nor a tighter bound on both would have refused all of them. Without the rule the same runs bring 108 and 107 of 120 late and leave no segment wrong and no moved slot unerased.
     - ``top_directed8/jump_move_64qam`` (draw 108 with the move at -3,000 words), which failed in the model and the RTL alike with the rule, with segment 0 of lane 7 wrong without erasure in X (279 of 744 bits) and Y (324 of 744), and passes without it. ``test_aliased_64qam_relock_at_02t_leaves_no_wrong_segment`` runs the same draw in the model. The other figures of this row are model runs only (the commands of this row).
   * - RE1
     - S = 256 and P = 128 (N = 2), M = 48 with ``BPS.NARROW`` set, 64-QAM at 25.58 dB and 0.1T, ``top128_track_64qam`` at LANES = 8 over 62 superframes with case seeds 11, 101 and 401. Both segments are edge segments, so R is formed from edge sums alone and already carries the clipped window, and E lowers it once more. Where the ratio decides, each segment then drifts by its misfit at 27/20 (1 - M / (8 P)) of its own mean, 1.29 at M = 48, where an inner segment of a longer sub-block faces 1.35 of the reference mean. The drift rule adds 55 of 5,664 segments with E against 50 with E = B, and 4 against 3 without skew. No wrong segment is left with either.
     - low
     - None. The cost is five segments in 5,664. The Drift section does not state that at N = 2 the reference holds edge segments only.
     - Model runs only, by the wrapper named above.
   * - RE2
     - S = 512 and P = 32 (N = 16), M = 48, 64-QAM at 25.58 dB and 0.1T, ``top128_track_64qam`` at LANES = 8 over 62 superframes with case seeds 11, 101 and 401. The drift rule erases segment 0 in 36 and segment 15 in 42 of 2,832 sub-blocks with ``BPS.NARROW`` set, and 40 and 43 with it clear, against 25.1 and 22.6 on average for an inner segment, which is 1.4 to 1.9 times as often. With E = B the edge segments were erased 0 to 5 times. Of these 161 added edge segments, 152 have under 2 % of their bits wrong. Their mean misfit lies within 0.01 of the factor with the same settings and the command of the table of the Drift section (0.804 and 0.810, and 0.813 and 0.806), so the surplus comes from the wider spread of a segment sum over clipped windows and not from the factor. Without skew, where the floor decides, the edge segments were erased less often than the inner ones (25 and 25 against 38.1 on average). With M = 32 and P = 32 at 0.1T segment 15 was erased in 15 of 2,832 sub-blocks against 3.3 for an inner segment, and in 10 with E = B as well. The Drift section says that the lower bound puts the edge segments on a par with the inner ones. That holds for their mean and not for their erasure rate, and its cost table covers P = 64 only. At P = 32 and M = 48 with ``BPS.NARROW`` set the drift rule as a whole adds 430 of 45,312 segments at 0.1T and 583 without skew (0.95 % and 1.29 %), against 0.37 % and 0.26 % at P = 64 in that table, and 382 and 581 of them have under 2 % of their bits wrong.
     - low
     - None. The edge bound adds 73 and 80 segments of 45,312 here (0.16 % and 0.18 %), far inside the 2 % of segments that the QPSK erasures from noise are allowed. The statement of the Drift section should be limited to the mean.
     - Model runs only, by the wrapper named above.
