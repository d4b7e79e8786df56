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
     - ``dv/unit/slip`` (``fail_pilot``), ``dv/top/top_directed8`` case ``deletion``, which still fails in QPSK (known issue)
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
     - ``dv/unit/xpose_pair`` (erasure from the next head). ``dv/top/top_directed8`` case ``deletion`` shows that a next head which passes by chance after the shift still lets wrong segments through in QPSK, so the case stays open (known issue)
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
     - ``python3 dv/model/loss_budget.py``, ``test_awgn_at_acceptance_settings``, which still fails (known issue)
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
