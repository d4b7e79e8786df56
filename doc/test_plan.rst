Test plan
=========

The block is verified by unit testbenches under ``dv/unit`` and by the top-level testbench ``dv/tb/tb_top.sv``, which runs from ``dv/top/top_lanes8``, ``dv/top/top_directed8`` and ``dv/top/top_modes8`` at LANES = 8 and from ``dv/top/top_lanes128`` at the product size. Every test compares against a bit-accurate or floating-point model written from the specification. The tables below name, for each feature and corner case, the test folder and case that exercises it and the cover point that shows it was reached. Cover points are ``cover property`` statements in the bound checkers of ``dv/sva``. Those of ``lds_cover.sv`` are bound to ``lds_top`` and are counted in top-level runs only. The unit checkers carry six more (``cand_switch_locked`` in ``lds_fsync_chk``, ``end_check_failed`` and ``last_segment_drifted`` in ``lds_slip_chk``, ``head_miss_forgiven`` and ``load_carried_past_drop`` in ``lds_xpose_chk``, ``off_diagonal_held`` in ``lds_pll_chk``). Every checker of ``dv/sva`` is bound in the unit folders of its unit and in the three top-level folders at LANES = 8, so their assertions also run under top-level traffic. ``top_lanes128`` binds none of them, to keep the build time of the product size down. A dash means that no cover point exists for the item.

Coverage
--------

Coverage is counted in the test run itself. With ``COVERAGE=1``, ``dv/run_test.sh`` builds every folder under ``dv/unit`` and every top-level folder whose file list sets a reduced LANES with ``--coverage-line --coverage-user``, adds ``dv/sva/lds_cover.sv`` to the top-level builds and gives every case its own data file. The product-size folder carries the cover points only (``--coverage-user`` and ``lds_cover.sv``), because line counters in its 256 lanes would slow its build and runs. ``.ci/run`` sets ``COVERAGE=1`` for every folder, so the PASS and FAIL lines and the coverage data come from one build and one run per case. ``make coverage`` runs the same folders the same way and then ``scripts/coverage.sh --merge``, which merges the data of the passing cases of the run with ``verilator_coverage`` and counts the files under ``rtl/`` only. Results and lists of missed lines and branches are written to ``build/coverage`` (``report.txt``, ``missed.txt``, ``merged.info``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Metric
     - How it is counted
   * - Line
     - A source line is hit when its ``DA`` record in ``merged.info`` is at least 1. A line belongs to every coverage point whose span contains it and takes the largest count among them.
   * - Branch
     - Every decision outcome is one branch: the arms of ``if`` and ``else``, every ``else if`` arm, every ``case`` item and both arms of ``?:``. These are all Verilator points other than plain blocks, whether Verilator files them as line or branch points. The instances of one arm across lanes, generate blocks and builds count once and are hit when any of them is.
   * - Cover point
     - A ``cover property`` of a checker in ``dv/sva`` is hit when its count in the merged data, summed over every instance and build, is at least 1. Every name must be unique across ``dv/sva``.

The target is 90% for line and for branch coverage over the whole of ``rtl/``, and every cover point must be hit. Each figure gives one PASS or FAIL line (``coverage/line``, ``coverage/branch``, ``coverage/measured`` for shipped files without data) and each cover point one line of its own (``coverage/cover/<name>``). A missing report, an exclusion without a reason or a run without data is a FAIL line. Data from a failing case is not merged. Excluded lines are listed in ``dv/coverage/exclusions.txt``, one range per row with its reason, and are left out of both figures.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Feature
     - Test and case
     - Cover point
   * - Register banks, commit, interrupt, counter snapshot
     - ``regs`` (``seed1``, ``seed7``, ``seed42``), ``top_lanes8/regs``
     - ``-``
   * - Superframe hunt, verify and lock
     - ``fsync`` (``hunt_qpsk``, ``hunt_16qam``, ``hunt_64qam``), ``top_lanes8/smoke``
     - ``hunt_hit``, ``lock_gained``
   * - Loss of lock and reacquisition
     - ``fsync/loss``, ``fsync/false_hit``, ``top_directed8`` (``relock``, ``relock_noise``, ``seed_foreign``, ``deletion``), ``test_bitacc_sync.py``
     - ``lock_lost``
   * - Candidate framing verified while locked, switch to it
     - ``fsync/jump_locked`` (switch from LOCK), ``fsync/seed_locked`` (switch from HUNT after the drop), ``test_bitacc_sync.py`` (jump swept over a superframe and over the offsets of the old framing), ``dv/formal/fsync``
     - ``cand_switch_locked`` (``fsync/jump_locked``)
   * - One missed head in verify, superframe start in VERIFY, switch into VERIFY
     - ``fsync`` (``verify_miss``, ``verify_abandon``, ``jump_locked_miss``), ``top_directed8/stress_late_qpsk``, ``test_bitacc_sync.py``, ``dv/formal/fsync``
     - ``-``
   * - A hunt hit ignored in the decision that carries a result of the framing in VERIFY, and taken in VERIFY only after an earlier miss
     - ``top_directed8/verify_hit``, ``dv/formal/fsync``, ``lds_fsync_chk``
     - ``-``
   * - Kept FOE word after a switch, its clear by a long gap and the missed-head rule, and the carried acquisition window (lds_foe chapter)
     - ``fsync`` (``jump_locked``, ``jump_late``, ``jump_shift0``, ``jump_track_off``, ``jump_gap``, ``jump_gap_hit``, ``jump_gap_hit_short``, ``jump_miss``, ``seed_locked``, and every switch for the carried window), ``top_directed8/stress_insert_qpsk``, ``top_directed8/insert_move_qpsk``, ``test_bitacc_foe.py``
     - ``-``
   * - Unrefined FOE word of a 16-QAM or 64-QAM relock at P = 128, late data without wrong output (lds_foe chapter)
     - ``fsync/jump_unrefined``, ``top_directed8/stress_jump_64qam`` (late, a known issue), ``top_directed8/jump_reach_64qam`` and ``top_directed8/jump_move_64qam`` (a word beyond the alias limit at 0.2T, the second after a carrier move at the relock), ``test_bitacc_foe.py``, ``dv/model/relock_rate.py`` (model run outside CI)
     - ``-``
   * - First superframe after a lock blanked at the demap output
     - ``demap`` (``qam16``, ``edge``), ``top_directed8/relock`` (blanking check), every ``top_directed8`` case against the model
     - ``-``
   * - FOE agreement check of a refined word, and the erasure and new acquisition after a failed check
     - ``top_directed8`` (``alias_track``, ``alias_fail``, ``stress_alias_16qam``), ``top_lanes128/foe_fail_16qam``, ``test_bitacc_foe.py``, ``dv/model/foe_agree.py`` (model run outside CI)
     - ``foe_check_agreed``, ``foe_check_outvoted``, ``foe_check_failed``, ``foe_check_erased``
   * - First-after-lock flag moved past a dropped superframe, and a late first superframe taking a new S or M
     - ``xpose_pair/drop_first``, ``test_bitacc_lanes.py``
     - ``-``
   * - Load requests moved past a dropped or abandoned superframe, with the C and taps of the superframe that takes them
     - ``xpose_pair`` (``commit``, ``abandon``, ``random``), ``test_bitacc_lanes.py``, ``top_modes8`` (``s_load_c``, ``s_load_skew``, ``m_load_both``, ``s_halve_load``, ``carry_commit_dropped``, ``carry_commit_accepted``, ``load_abandon``)
     - ``load_carried_past_drop`` (``xpose_pair`` ``commit``, ``abandon``, ``gaps``, ``drop_first``, ``random``)
   * - Superframe abandoned when lock is lost
     - ``fsync/loss``, ``xpose_pair/abandon``
     - ``sf_abandoned``
   * - Drop of the first superframe after a commit of S
     - ``xpose_pair/commit``, ``xpose_pair/gaps``, ``top_directed8/halve_s``, ``top_modes8`` (``s_double``, ``s_halve``, ``s_double_gaps``, ``s_halve_gaps``, ``s_load_c``, ``s_load_skew``, ``s_halve_load``)
     - ``drop_commit_s``
   * - Drop of the first superframe after a commit of M
     - ``xpose_pair/commit``, ``bps_lane/mchange``, ``top_directed8/commit_m``, ``top_modes8`` (``m_16_48``, ``m_48_16``, ``m_load``, ``m_load_both``)
     - ``drop_commit_m``
   * - Coarse frequency estimate and tracking
     - ``fsync`` (``edge_plus``, ``edge_minus``), ``top_lanes8/accept16``
     - ``-``
   * - Transposition in and out, at full rate and with gaps
     - ``xpose_pair`` (``full_rate``, ``full_rate_half``, ``gaps``, ``random``), ``xpose_props``
     - ``-``
   * - PLL lanes, loop delay of 5 cycles
     - ``pll_lane`` (``qpsk``, ``qam16``, ``qam64``, ``delay``)
     - ``-``
   * - Joint phase detector
     - ``pll_lane`` (``qpsk``, ``qam16``, ``qam64``), ``top_modes8`` (``joint_on``, ``joint_off``)
     - ``pll_joint``
   * - Integrator seed from the own sample and the trend, trend stopped after a drop or a change of S, trend held over a start from the window target, seed and trend at their limits
     - ``pll_lane`` (``trend_gap``, ``lock_qpsk``, ``drift_group_qam64``, ``seed_limits``, ``reset``)
     - ``-``
   * - KP, KI, IQ MU and SKEW MU at the edges of their characterized ranges
     - ``top_directed8`` (``range_kp3_qpsk``, ``range_ki8_qpsk``, ``range_ki13_qpsk``, ``range_iq_mu4_qpsk``, ``range_skew_mu4_qpsk``, ``range_skew_mu15_qpsk``, ``range_kp6_16qam``, ``range_ki15_16qam``, ``range_iq_mu11_16qam``, ``range_kp5_64qam``, ``range_ki12_64qam``, ``range_iq_mu5_64qam``, ``range_skew_mu5_64qam``), ``dv/model/gain_range.py`` (model run outside CI)
     - ``-``
   * - Estimation of C, freeze and load
     - ``iqest`` (``converge``, ``freeze_load``), ``top_directed8`` (``iq_adaptive``, ``iq_frozen``), ``top_modes8`` (``c_freeze``, ``c_load``, ``m_load``, ``s_load_c``, ``m_load_both``, ``s_halve_load``)
     - ``-``
   * - Off-diagonal terms of C held while a diagonal term saturates, and C clipped without wrapping for every step of 17 bits
     - ``iqest`` (``saturate``, ``saturate_edge``, ``saturate_wide_step``), ``top_directed8/c_wrap``, with the rule asserted in ``lds_pll_chk``
     - ``off_diagonal_held`` (``iqest/saturate``, ``iqest/saturate_edge``)
   * - BPS with 32 and 16 test phases
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``), ``top_modes8`` (``b16_on``, ``b16_off``)
     - ``bps_phases_32``, ``bps_phases_16``
   * - BPS over +/-pi/4 and +/-pi/8
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``), ``top_modes8`` (``narrow_on``, ``narrow_off``)
     - ``bps_wide``, ``bps_narrow``
   * - Slip corrected at the next pilot, guard segments and weak pilots. ``phase_step`` places its step at symbol 100 of sub-block 3 of a superframe at LANES = 8, whose next sub-block is clean
     - ``slip`` (``step``, ``seam``, ``last_segment``, ``guard``), ``top_directed8`` (``phase_step``, ``stress_step_qpsk``)
     - ``slip_corrected``
   * - Step at head pilot 1, 2 or 3 in every format, the lane started in the new phase and every unerased data bit right
     - ``pll_lane`` (``head_step_qam64``, ``head_step_qpsk``), ``top_directed8`` (``head_step64``, ``head_step64_single``, ``head_step1_64``, ``head_step3_64``, ``head_step16``, ``head_step_qpsk``)
     - ``-``
   * - Head with a step inside it left out of the FOE window, the restart target of the lanes kept near the carrier
     - ``top_directed8`` (``head_step_imp64``), ``test_bitacc_foe.py``
     - ``-``
   * - Step inside the sof head, head pilots before the step erased by the end check of the last lane of the superframe before
     - ``top_directed8`` (``head_step_sof64``), ``xpose_pair`` (random fail bits of lane LANES - 1 and random end results, every case but ``gaps``), ``test_step_at_head_pilot_1_of_the_sof_head_leaves_its_pilot_0_erased``, ``test_end_check_of_the_last_lane_reaches_the_next_sof_head``
     - ``-``
   * - Step erased to the end of its sub-block instead of corrected, in the last sub-block of a superframe and before a sub-block with a segment erased by lds_slip
     - ``top_directed8`` (``slip_last_lane``, ``slip_unclean_next``), ``xpose_pair`` (every case)
     - ``slip_corrected``
   * - Pilot failed and segment erased
     - ``slip`` (``wrong_pilot``, ``fail_pilot``), ``top_directed8/deletion``
     - ``pilot_failed``, ``segment_erased``
   * - Zero pilots and QPSK pilots of weak noise of a loss of signal failed and never taken as a confirmation of a missed head, with the QPSK pass margin of one least significant bit and the pass sum of 32
     - ``slip`` (``silence``, ``qpsk_pass``), ``top_directed8`` (``silence_qpsk``, ``silence_n8_qpsk``, ``silence_noise_qpsk``), ``test_slip_pilot.py``
     - ``pilot_failed``
   * - Segment and tail rules on the worked examples
     - ``slip/table``
     - ``-``
   * - Loose 64-QAM pilot taken as failed by the segment rule, and the 64-QAM end bounds
     - ``slip`` (``loose_pilot``, ``end_check``), ``xpose_pair`` (end targets 55, 56, 455 and 456 with a random format), ``top_lanes128`` (``track_64qam``, ``stress_depart_64qam``, ``stress_resize_64qam``)
     - ``-``
   * - 64-QAM drift erases the segment, the last one alone, with and without a misfit reference, with the floor and with the ratio deciding the bound, reference lanes without signal leave the reference unraised, and segments 0 and N - 1 face the lowered edge bound
     - ``slip/drift``, ``slip/drift_ratio``, ``slip/drift_reference``, ``slip/drift_edge``, ``slip/drift_edge_ratio``, ``bps_lane`` (misfit of every case), ``xpose_pair`` (drift bits of the end write), ``top_directed8`` (``step_pull_64qam``, ``step_end_pull_64qam``), ``top_lanes128`` (``track_draw28_64qam``, ``track_draw79_64qam``, ``track_draw28_gap_64qam`` and ``track_draw178_64qam``), the model tests ``test_walk_from_the_opening_pilot_drifts_a_segment_from_its_bound``, ``test_misfit_drifts_a_segment_from_its_ratio_to_the_reference``, ``test_edge_segments_drift_from_a_bound_lowered_by_their_clipped_window``, ``test_the_reference_keeps_the_middle_segment_sums_of_lanes_0_to_7``, ``test_lost_reference_lanes_leave_the_misfit_bound``, ``test_drift_is_64qam_only_and_erases_with_the_segment_rule`` and ``test_bps_misfit_rises_beyond_the_outermost_test_phase``
     - ``last_segment_drifted`` (``slip`` ``drift``)
   * - Slip after the last in-body pilot (end check)
     - ``slip/end_check``, ``pll_lane`` (end phase difference and sof head phase of every case), ``bps_lane`` (turned phase of every case), ``xpose_pair`` (random end results and head phases, and the count of the last lane in every readout), ``regs`` (SEG_ERASED increment), ``top_modes8`` and ``top_directed8`` (SEG_ERASED against the model after every case without a reset, with two failed end checks of the last lane in ``tail_last`` and ``tail_last_qpsk``), the model tests ``test_slip_after_the_last_pilot_is_erased_to_the_end_of_the_sub_block`` and ``test_no_false_end_check``
     - ``end_check_failed`` (``slip`` ``end_check``, ``last_segment``, ``seam``, ``table``)
   * - Lane lock detector, held flags in QPSK, flags ORed into the side write and the end write
     - ``pll_lane`` (``lock_qpsk`` with held flags and a flag set by the next segment at P = 32, ``lock_qam16`` and the flags of every case at their write and at their read), ``slip`` (random flags in every case), ``xpose_pair`` (random fail bit of lane LANES - 1), ``top_directed8/stress_lock_qpsk`` and ``stress_turn_qpsk``, the assertion ``held_flags_segment`` of ``lds_pll_chk``, the model tests of ``dv/model/tests/test_lock_detect.py``
     - ``lock_flag_erased``
   * - Foreign flag of a QPSK lane and polarization held down when its lock detector flagged every segment before the last
     - ``slip`` (random lock flags and lanes flagged in every segment before the last), ``top_directed8/stress_pull_qpsk``, the model tests ``test_lanes_pulling_in_after_a_relock_keep_their_data`` and ``test_lock_flags_in_every_segment_before_the_last_keep_the_qpsk_foreign_flag_down``
     - ``-``
   * - Departure of a lane sample from its group median, restart from the median, last segment flagged at a repeated or far departure and in a group with half its lanes departed
     - ``pll_lane`` (``drift_qam64``, ``drift_qam16``, ``drift_group_qam64``, ``lock_qam16``), ``top_directed8/stress_drift_64qam``, with the flag asserted in ``lds_pll_chk``, and the model tests of ``dv/model/tests/test_lock_detect.py``
     - ``departed_erase``, ``departed_restart`` (``pll_lane/drift_qam64``, ``pll_lane/drift_qam16``)
   * - Tail status of the last sub-block, FIFO, guard segments and turn-edge slots
     - ``xpose_pair``, ``xpose_props``, ``top_lanes8`` (``tail_flush``, ``tail_held``), ``test_slip_rules.py`` (guard cases)
     - ``-``
   * - Segments erased by noise alone in QPSK
     - ``top_directed8/qpsk_erasure``
     - ``-``
   * - Missed head forgiven on a lane whose pilots all pass with one turn
     - ``xpose_pair`` (``drop_first``, ``random``), ``top_directed8/qpsk_erasure``
     - ``head_miss_forgiven`` (``xpose_pair`` ``drop_first``, ``random``)
   * - Miss count: a superframe with max(2, LANES/8) or more unconfirmed misses erased whole, one short of the limit not erased, confirmed misses left out of the count at N of 8 or more
     - ``xpose_pair`` (every case against the testbench's own count, ``random`` with counts at and one short of the limit, ``drop_first`` with a superframe held below the limit by confirmed misses), ``dv/formal/xpose`` (limit of 2 at LANES = 4), ``top_directed8/stress_foreign_64qam``, ``lds_miss_count_chk``
     - ``miss_count_at_limit``, ``miss_count_one_short``, ``miss_count_confirmed`` (``xpose_pair``)
   * - Skew equalizer adaptation, freeze and load
     - ``skew`` (``tau10``, ``tau20``, ``qpsk``, ``qam64``, ``freeze_load``, ``halve_s``), ``top_modes8`` (``skew_freeze``, ``skew_load``, ``s_load_skew``, ``m_load_both``, ``s_halve_load``)
     - ``-``
   * - Skew tap saturation
     - ``skew/saturate``, ``top_modes8`` (``skew_saturate``, ``skew_saturate_level``, ``skew_saturate_20db``, ``skew_saturate_level_20db``)
     - ``skew_saturated``
   * - Pilots decided in another quadrant left out of the noise estimate, after a step inside the sof head of the first superframe after a lock, after a tail status that is a miss, after a dropped superframe, and at a negated head pilot of a confirmed sub-block
     - ``demap/turned``, ``top_directed8`` (``head_step_lock64``, ``head_step_gap64``, ``head_step_drop64``, ``head_half_sof64``, ``head_confirm``, ``head_confirm_qpsk``), ``test_noise_estimate_leaves_out_a_pilot_in_another_quadrant``
     - ``-``
   * - LLRs of every format, scaling and clipping
     - ``demap`` (``qpsk``, ``qam16``, ``qam64``, ``edge``), ``top_modes8/llr_scale``
     - ``llr_clipped``
   * - Every format carried end to end
     - ``top_lanes8`` (16-QAM cases), ``top_directed8`` (``accept_qpsk``, ``accept64``), ``top_modes8`` (``fmt_16_64``, ``fmt_64_qpsk``, ``fmt_qpsk_16``)
     - ``format_qpsk``, ``format_qam16``, ``format_qam64``
   * - Both S
     - ``top_lanes8/smoke`` (S = 256), ``top_lanes8/accept16`` (S = 512), ``top_directed8/halve_s``, ``top_modes8`` (``s_double``, ``s_halve``)
     - ``s_half``, ``s_full``
   * - Every P
     - ``top_lanes8/gaps`` (P = 32), ``top_lanes8/smoke`` (P = 64), ``top_modes8`` (``p_32_64``, ``p_64_32``, ``p_64_128``, ``p_128_64``, ``p_32_128``, ``p_128_32``)
     - ``p_32``, ``p_64``, ``p_128``
   * - Run-time mode changes under traffic
     - ``top_modes8`` (every case)
     - ``drop_commit_s``, ``drop_commit_m``
   * - Reset under traffic
     - ``top_lanes8/reset``, ``top_directed8/reset64``, and the ``reset`` cases of ``pll_lane``, ``bps_lane``, ``skew`` and ``demap``
     - ``reset_in_traffic``
   * - Slip after the last in-body pilot of a middle and of the last sub-block
     - ``top_directed8`` (``tail_mid``, ``tail_last``, ``tail_mid_qpsk``, ``tail_last_qpsk``, ``tail_end``)
     - ``-``
   * - Missed head confirmed by the pilots of its lane at N = 8 and not at N = 4
     - ``top_directed8`` (``head_confirm``, ``head_confirm_qpsk``, ``head_confirm_n4``)
     - ``-``
   * - Change of turn after a symbol shift without a clean next lane, in every format
     - ``top_directed8/shift_turn_qpsk``, ``xpose_pair`` (every case)
     - ``-``
   * - Moved symbols after a symbol shift erased as a shifted lane, and the tail status of three heads
     - ``top_directed8/shift_moved_qpsk`` (moved check), ``slip`` (every case), ``xpose_pair`` (every case)
     - ``-``
   * - First superframe after a lock dropped by the input transposer
     - ``top_directed8`` (``drop_first``, ``unlocked_commit_m``, ``unlocked_commit_s``)
     - ``-``
   * - Reacquisition counted from a transmitter change while locked
     - ``top_directed8`` (``jump``, ``seed_change``, ``seed_jump``), and ``insert_move_qpsk`` (a 1 GHz carrier move at a switch with the same SEED)
     - ``-``
   * - Recovery draws of the model stress at LANES = 8 (wrong segments without erasure after a lock, a relock or a step, and late reacquisitions after a deletion and a framing jump)
     - ``top_directed8`` cases made from draws of the stress (``stress_lock_qpsk``, ``stress_step_qpsk``, ``stress_delete_16qam``, ``stress_steady_64qam``, ``stress_late_qpsk``, ``stress_jump_qpsk``, ``stress_relock_qpsk``, ``stress_alias_16qam``, ``stress_foreign_64qam``, ``stress_agree_16qam``, ``stress_track_64qam``, ``stress_trend_64qam``, ``stress_turn_qpsk`` and ``stress_cut_qpsk``), every one of which passes
     - ``-``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Corner case
     - Test and case
     - Cover point
   * - Frequency offset at the edge of capture
     - ``fsync`` (``edge_plus``, ``edge_minus``, ``clamp``), ``top_directed8`` (``foe_plus2g``, ``foe_minus2g``)
     - ``foe_out_of_range``
   * - tvalid gaps straddling a superframe boundary
     - ``fsync/gaps_boundary``, ``top_lanes8/gaps``, ``top_modes8`` (``s_double_gaps``, ``s_halve_gaps``)
     - ``gap_at_boundary``
   * - Large imbalance driving C toward saturation
     - ``iqest/saturate``, ``top_modes8`` (``c_saturate``, ``c_saturate_level``), ``top_directed8/level_qpsk``
     - ``c_saturated``
   * - Slip one symbol before a pilot
     - ``slip/before_pilot``, ``top_directed8`` (``slip_pilot``, ``slip_last_pilot_qpsk``)
     - ``slip_corrected``
   * - LFSR seed change mid-stream
     - ``fsync/seed_change``, ``top_lanes8/seed_change``, ``top_directed8`` (``seed_commit``, ``seed_foreign``, ``seed_change``, ``seed_jump``)
     - ``-``
   * - Tracked coarse angle beyond the alias limit at LANES = 128 and SHIFT = 0, mixed word in the inner half
     - ``top_lanes128/alias_tone_qpsk``
     - ``foe_check_outvoted``
   * - Symbol shift after the last in-body pilot whose next head matches by chance, moved slots without erasure
     - ``top_directed8/shift_moved_qpsk`` and ``shift_moved_rule_qpsk`` (moved check)
     - ``-``
   * - QPSK sub-block wholly after a shift whose own and next head checks match by chance
     - ``top_directed8/shift_whole_qpsk`` (moved check, erased by the pilots) and ``shift_whole_moved_qpsk`` (a lane a quarter off, erased as a shifted lane)
     - ``-``

Model stress
------------

``make stress`` passes random recovery events through the bit-accurate model and judges its output with the segment, moved and reacquisition checks of ``top_directed8``. It is a model run outside CI. ``scripts/stress.sh`` starts ``dv/model/recovery_stress.py --check`` once per draw, so that a crash or a time-out fails that draw alone, and prints one PASS or FAIL line per draw and a total line. A draw fails when it leaves a segment wrong or a moved data slot without erasure, when the first superframe with data after an event enters at or beyond three superframes, when it crashes and when it runs past its time limit. The sizes in ``LANES`` run one after the other, and the totals per cause and event of each size are written beside the per-draw files in ``build/stress/lanes<LANES>``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Variable
     - Default
     - Meaning
   * - ``FIRST``
     - 10000
     - number of the first draw
   * - ``COUNT``
     - 100
     - draws at each size
   * - ``LANES``
     - ``8 128``
     - sizes
   * - ``JOBS``
     - 3
     - draws run at once
   * - ``TIMEOUT``
     - 600 at LANES = 8, 3600 above
     - limit per draw in seconds

A draw is fixed by its number and size, so ``make stress LANES=8 FIRST=N COUNT=1`` repeats draw N alone. On the model of commit cd685c7 a draw took about 2 s of one core at LANES = 8 and about 10 s at LANES = 128 on average (the model time in the totals). ``python3 dv/model/stress_rules.py N --lanes L`` runs draw N once as it is and once with each rule of the bit-accurate model switched off, so that the rule behind a failure shows as the one whose absence makes the draw pass (``--list`` names the rules). The runs of the table below and of the results in the README used draws 1000 to 2399, 5000 to 5799 and 10000 to 12999 at LANES = 8 and 9000 to 9059, 10000 to 10299 and 11000 to 11299 at LANES = 128, so fresh draws start at 13000 and at 11300. The README of ``dv/top/top_directed8`` describes the draws and the rules, and the findings are kept as the ``stress_`` cases of ``top_directed8``. ``stress_lock_qpsk`` passes since the lock detector of the lds_pll chapter, ``stress_step_qpsk`` since the guard segments of lds_xpose_out and ``stress_foreign_64qam`` since its miss count. The cases that still fail are listed in ``dv/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Draws
     - Run
     - Found
   * - Format, SNR from the acceptance SNR to 0.5 dB below it, S, P, offset and seeds, with one or two of these events: quarter and half turns (anywhere, at the last symbols of a sub-block, one symbol before a pilot), deletions, insertions, framing jumps, noise-only cuts, SEED commits, foreign seeds without a commit, commits of S, M, P and format, and loads of C
     - 1,992 draws at LANES = 8, 60 at LANES = 128
     - At LANES = 8, wrong segments without erasure in 98 draws, 90 of them with an FOE word more than 200 MHz off after the lock, and reacquisition at or beyond 3 S in 9 QPSK draws. Nothing at LANES = 128.
   * - The same draws on the model of commit fdc6170
     - ``make stress``, 900 draws at LANES = 8 (10000 to 10799 and 10900 to 10999), 200 at LANES = 128 (10000 to 10199)
     - At LANES = 8 two draws fail. Draw 10293 (64-QAM, a foreign seed kept in lock) leaves one segment wrong without erasure (``stress_foreign_64qam``), and draw 10501 (QPSK, an insertion after a commit of P = 128) brings data 857.75 beats after the insertion against 768 (``stress_insert_qpsk``, on time at 601.75 beats since the kept FOE word of the lds_foe chapter). Nothing fails at LANES = 128, where the latest first superframe with data comes at 0.996 of the limit after a framing jump, and at 0.98 to 0.99 after deletions, insertions and cuts.
   * - The same draws on the model of commit 78e178d, with the departure check and the FOE agreement check
     - ``make stress``, 1,000 draws at LANES = 8 (10000 to 10999), 105 at LANES = 128 (10000 to 10104, a run of 300 stopped to fit the time)
     - At LANES = 8 three draws fail, 10293 and 10501 as before and 10985 (16-QAM), whose acquisition word after a deletion fails the agreement check, so data comes 992.125 beats after the deletion against 768 (``stress_agree_16qam``). Nothing fails at LANES = 128.
   * - The same draws on the model of commit ef501b5, with the miss count, the erasure of turns without a clean next lane, the kept FOE word and the median departure check
     - ``make stress``, 1,000 draws at LANES = 8 (10000 to 10999), 300 at LANES = 128 (10000 to 10299)
     - At LANES = 8 one draw fails, 10985, late as before (``stress_agree_16qam``). Draws 10293 and 10501 pass. Nothing fails at LANES = 128.
   * - Fresh draws on the model of commit 1f9bbe4, and on that model with the step bound of lds_foe
     - ``make stress``, 400 draws at LANES = 8 (11000 to 11399), and ``python3 dv/model/track_guard.py`` over 11000 to 11449 with and without the bound
     - At LANES = 8 draws 11065 (QPSK, one segment after an insertion, not analysed) and 11077 (``stress_trend_64qam``, a seed trend that runs away, open) leave segments wrong without erasure with and without the bound, and draw 11405 (``stress_track_64qam``, a foreign window in tracking) only without it. No reacquisition is late. LANES = 128 was not run.
   * - Draws 12400 to 12599 on the model of commit 1f9bbe4, before and after the lengthening of a draw whose stream ends before the limit of an event
     - ``FIRST=12400 COUNT=200 LANES=8 JOBS=2 scripts/stress.sh``, 200 draws at LANES = 8
     - Before, draw 12492 (QPSK, a commit of S = 256 at P = 128 and a cut of 8,147 symbols) fails without data after the cut, because its stream ends 439 beats after the return of the signal and 23 beats after the relock. Lengthened to 19 superframes it brings data 694.875 beats after the cut against 768 (``stress_cut_qpsk``), and all 200 draws pass. Of the 19 lengthened draws among 1 to 19999, run alone with ``python3 dv/model/recovery_stress.py --check --lanes 8 --first N --count 1``, six failed this way before (7011, 12492, 16965, 17800, 17845 and 17901) and all pass after.
   * - The same draws on the model of commit 2af41c5, and on that model with the held seed trend of lds_pll
     - ``FIRST=11000 COUNT=400 LANES=8 scripts/stress.sh`` on each model
     - At LANES = 8 draws 11203 (a deletion), 11317 (an insertion) and 11321 (a foreign seed), all QPSK, bring data late by the same beats on both models, and no segment leaves wrong without erasure. The hold lowers the segments erased in steady state from 3,061 to 2,931 of 95,072 (draws 11187 and 11317). LANES = 128 was not run.
   * - Draws 10000 to 10999 at LANES = 8 and 10000 to 10099 at LANES = 128, and the draws late or failing on the model of commit 415ea4d, on the model of commit cd685c7 (64-QAM end bound at 7/64 turn), judged with the moved check
     - ``make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=2``, ``make stress FIRST=10000 COUNT=100 LANES=128 JOBS=2``, each of draws 10840, 10860, 11814, 11845, 12329 and 12935 at LANES = 8 and 11056, 11209 and 11268 at LANES = 128 alone with ``COUNT=1``, and ``python3 dv/model/stress_rules.py N`` for every failing draw
     - At LANES = 8, 998 of 1,000 draws pass, and at LANES = 128 all 100. No draw leaves a segment wrong or a moved data slot without erasure, and the six listed LANES = 8 draws leave none with any one rule switched off either. A first pass of both runs without the moved check gave the same verdicts and totals. The six listed LANES = 8 draws still bring data late by the beats of commit 415ea4d, and each passes with one rule switched off. Draw 10840 (QPSK, a framing jump) brings data 857.125 beats after the jump against 768. The unrefined acquisition after the jump ends at -2,067 words with the carrier near 6,144, about 400 MHz or half an alias off at P = 64, and tracking keeps the word there. Without the step bound of lds_foe the window across the jump (coarse angle -179,217 against c of 13,848) is applied first, its refined word of 5,961 lies near the carrier by chance and the acquisition keeps it, so data come 601.125 beats after the jump. The bound drops that window as intended, and the delay comes from the acquisition word. Draw 10860 (QPSK, a commit of S and a jump) brings data 1964.75 beats after the jump against 1536. The lanes of the second superframe after the relock pull in and fail pilots in other turns in seven of eight lanes, so the erasure of shifted lanes erases it whole, as in design review SL7. Without that rule, or without the carried QPSK acquisition window, after which no lane of that superframe shows foreign pilots, data come 1452.75 beats after the jump. Draw 11814 (QPSK, a commit from S = 512 to 256 at P = 128) brings data exactly 768 beats after the commit. Its lanes pull in during segment 0 of the first superframe after the commit, and at N = 2 the held lock flags, which clear only after two quiet segments, erase segment 1 as well, so that superframe leaves wholly erased. Without held flags data come 512 beats after the commit. Draws 11845 (QPSK, a foreign seed, 768 beats after the return of the own seed against 768) and 12329 (QPSK, an insertion, 785.5 against 768) erase the whole superframe after the first one after the relock, and without the carried QPSK acquisition window that superframe leaves with data (512 and 529.5 beats). In both the word after the relock lies 8,800 to 13,600 words (430 to 660 MHz) above the 6,144 of the 300 MHz offset. Draw 12935 (64-QAM, a foreign seed) brings data 2048 beats after the return of the own seed against 1536. After the relock nearly every lane shows foreign pilots in every superframe to the end of the stream while the word lies 3,500 to 4,000 words (170 to 190 MHz) above that of the offset, so the erasure of shifted lanes erases those superframes whole but one, which leaves 20 % of its slots. Without the rule 12 % to 56 % of each leave, and data come 1024 beats after the return. The three LANES = 128 draws pass. The latest data of a passing draw came at 0.9985 of the limit at LANES = 8 (draw 10480, a deletion) and at 0.9964 at LANES = 128 (draw 10034, a framing jump).
   * - Draws 10000 to 10999 at LANES = 8 on the model of commit d6123f2 (hunt balance test, QPSK pilot side sum, 64-QAM drift rule)
     - ``make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=2``
     - 997 of 1,000 draws pass, and no draw leaves a segment wrong or a moved data slot without erasure. Draws 10840 and 10860 bring data late as on commit cd685c7, and draw 10373 (64-QAM at 25.5 dB, S = 256, P = 32, a commit of P and a framing jump) brings data 990.375 beats after the jump against 768, which was not analysed. LANES = 128 was not run on this model.
   * - Draws 10000 to 10999 and 11000 to 11199 at LANES = 8 and 10000 to 10099 at LANES = 128 on the model of commit 576cc88 (ranked reference, edge bound, pilot leave-out of the noise estimate, held end check of the last lane, no anchored FOE word)
     - ``make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=2``, ``make stress FIRST=11000 COUNT=200 LANES=8 JOBS=3``, ``make stress FIRST=10000 COUNT=100 LANES=128 JOBS=3``
     - At LANES = 8, 997 of 1,000 and 200 of 200 draws pass, and at LANES = 128 all 100, the latest at 0.996 of the limit (draw 10034, a framing jump). No draw leaves a segment wrong or a moved data slot without erasure. Draws 10840 and 10860 are late as before, and draw 10373 brings data 990.375 beats after the jump against 768, because the unrefined seven-head FOE word at P = 128 carries the skew error (``stress_jump_64qam``, Unrefined word at P = 128 in the lds_foe chapter).

Phase-step probe
----------------

``dv/model/step_probe.py`` passes quarter and half steps (+pi/2, -pi/2 and pi in turn) through the bit-accurate model at LANES = 8 with the impairment set at the acceptance SNR of each format, and judges each output superframe with the segment check of ``top_directed8`` and each step with a window check from the step to the next pilot. Its runs placed 15,648 steps in 1,143 runs, with no failure in QPSK (3,692 steps) or 16-QAM (3,692). These were one step to a superframe of each of 16 position classes (head pilots 0 to 3, one symbol before and after the middle in-body pilot, before, at and after the last in-body pilot, inside each of the last three segments, the third and the last symbol of a sub-block, and two steps in sub-block LANES - 1) for every format, P of 32, 64 and 128 and offsets of 0, +/-1 and +/-1.5 GHz (``--sparse --seeds 1 2 3 4 5 6``, at S = 256 ``--sparse --s 256 --seeds 1 2 3``, with loop gains, step sizes and BPS settings drawn inside their ranges ``--sparse --registers --seeds 1 2 3``, in 64-QAM ``--sparse --formats 64qam --p 64 128 --seeds 7 8 ... 30``), three steps to a superframe (``--seeds 1 2 3``), 72 special runs with two steps in one sub-block, steps in neighbouring sub-blocks, steps at a pilot, steps in the beat of a tvalid gap across a superframe boundary, steps right after a relock and 64-QAM at 0.2T skew with large imbalance (``--special --seeds 1 2 3 4``), and 156 runs of four steps of one class at 0 Hz in 64-QAM (``--single CLASS --quarters Q --formats 64qam --p P --offsets 0 --seeds 1 2 ... 39`` for after_pilot at P = 64 and 128, after_last at P = 128 and before_last at P = 64). In 64-QAM 29 of 8,264 steps left a wrong segment (23) or only a wrong window (6) without erasure, at every offset including 0 Hz: 11 after the middle pilot, 9 after the last in-body pilot, 7 inside the last three segments and 1 at the last symbol, where the lane returned to the right quarter before the next pilot or its end check passed (design review PS1 and PS2, ``top_directed8`` cases ``step_pull_64qam`` and ``step_end_pull_64qam``), and 1 at S = 256 and P = 128 in the sub-block before a step at head pilot 1 at -1.5 GHz (HS2). No step at head pilots 1 to 3 failed at +/-1.5 GHz. The 64-QAM runs at 0.2T skew pass only because nearly every slot is erased (PS4). Each run writes one line with ``--out FILE``, and ``--summary FILE ...`` prints the totals per format and class. With ``--turn-bound N`` each run also applies a rule, not built, that erases a segment with a pilot on both sides when the BPS angle of its lane moves N/512 turn or more from its value at the opening pilot (N/2 with NARROW set), and the summary lists the wrong segments that it catches and misses and the other segments that it erases (design review PS1 and HS4). ``--clean`` runs the grid without steps, and ``--accept-registers`` sets KP 5, KI 11, JOINT 1, M 48 and NARROW 1 in place of the reset values. ``--case FILE --noise-seeds N ...`` judges one case file once per noise seed. The judge leaves LLRs of zero out, and ``--zero-counts`` takes them as the bit 0, as the directed testbench does.

Product size
------------

The use cases are measured at LANES = 128 by ``dv/top/top_lanes128``, whose README gives the stimulus and limits of each case. Every case also compares every LLR and flag with the bit-accurate model. ``make test`` runs ``accept64`` and ``accept_qpsk`` over 2^18 symbols per polarization, and ``dv/top/top_lanes128/run_full.sh`` runs every acceptance case over the 2^20 symbols that the requirements state.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requirement
     - Case
   * - Use case 1, BER at the model's 1e-3 SNR and AWGN
     - ``accept16``, ``awgn``
   * - Use case 2
     - ``accept64``, ``accept_qpsk``
   * - Use case 3, C and the frozen-C penalty
     - ``iq_adaptive``, ``iq_frozen``
   * - Use case 4 and frequency offset at the edge of capture
     - ``foe_plus2g_16qam``, ``foe_minus2g_16qam``, ``foe_plus2g_64qam``, ``foe_minus2g_64qam``
   * - Use case 6, reset under traffic, during hunt and during verify
     - ``reset_traffic``, ``reset_hunt``, ``reset_verify``

Gate level
----------

``make gate`` runs the ``tail_flush`` case of ``dv/top/top_lanes8`` with the synthesized netlists of the LANES = 8 units and lanes in place of their RTL, with the ASAP7 cells taken from their Liberty functions and the SRAM macros from the models in ``dv/gate/top``. The testbench compares every LLR and flag with the bit-accurate model, and each run starts twice from random state. ``GATE_RUNS`` selects the netlists. ``dv/gate/top/README.rst`` describes the flow and lists the netlists that were run and their results. The whole 8-lane netlist has not been run, and a build of seven small netlists at once already ran out of memory in verilation.

Excluded lines
--------------

Verilator 5.052 never counts an ``if`` arm or ``case`` item that leaves a function through ``return``, even when it is taken. In the merged data of ``iqest``, for example, ``step_clamp`` is entered 6,930 times and falls through to its last ``return`` 6,914 times, while both of its clamp arms read 0. Such arms are excluded, and their values are checked by the unit tests that compare every output with the model. The macro-selection functions of the RAM wrappers only run at elaboration, and one arm of ``lds_cordic`` is constant for the shipped parameters. The rows are in ``dv/coverage/exclusions.txt``.

Results
-------

The figures below are from one run of ``.ci/run`` from a fresh clone with an empty HOME, which merged the data of every passing case of the unit folders, of ``top_lanes8``, ``top_directed8`` and ``top_modes8``, and the cover points of the passing product-size cases. Cases listed in ``dv/known_issues.txt`` fail and their data is not merged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - lds_bps
     - 397
     - 98.5%
     - 170
     - 97.1%
   * - lds_demap
     - 434
     - 100.0%
     - 164
     - 99.4%
   * - lds_foe
     - 566
     - 97.3%
     - 159
     - 92.5%
   * - lds_fsync
     - 606
     - 100.0%
     - 229
     - 99.1%
   * - lds_iqest
     - 90
     - 100.0%
     - 29
     - 100.0%
   * - rtl/lib
     - 168
     - 97.0%
     - 77
     - 96.1%
   * - lds_mon
     - 112
     - 100.0%
     - 34
     - 100.0%
   * - lds_pll
     - 377
     - 98.4%
     - 162
     - 96.9%
   * - lds_regs
     - 223
     - 100.0%
     - 92
     - 100.0%
   * - lds_skew
     - 209
     - 99.0%
     - 70
     - 95.7%
   * - lds_slip
     - 288
     - 100.0%
     - 94
     - 100.0%
   * - lds_xpose_banks
     - 16
     - 100.0%
     - 7
     - 100.0%
   * - lds_xpose_in
     - 167
     - 100.0%
     - 75
     - 100.0%
   * - lds_xpose_out
     - 245
     - 100.0%
     - 89
     - 100.0%
   * - Total
     - 3898
     - 99.1%
     - 1451
     - 97.9%

``lds_top`` has no procedural code and carries no coverage points. All 34 cover points of ``dv/sva/lds_cover.sv`` and of the unit checkers were hit by passing cases of that run (commit f138d74), among them ``lock_flag_erased`` of the lock detector. An unhit cover point fails CI on its own line.

Missed branches
---------------

The table below was written for an earlier coverage run and names the misses found then. The list of the run above is ``build/coverage/missed.txt`` (67 lines and branches), which includes the new FOE and PLL seed logic, and its entries were not yet reviewed one by one.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Location
     - Reason
   * - ``rtl/lib/lds_pilot_gen.sv`` 91 and 93, ``rtl/lds_skew.sv`` 157, ``rtl/lds_fsync_hunt.sv`` 132, ``rtl/lds_demap.sv`` 39
     - Reached only when LANES is at least 16 or 32. The unit tests run at 2 to 8 lanes, and the 128-lane top folder is too slow to build with coverage.
   * - ``rtl/lds_pll_lane.sv`` 230 and 232
     - The PLL integrator never reached its clamp in the last coverage run. That run predates the per-lane seed and the ``pll_lane/seed_limits`` case, which drives seeds and trends to both limits, and coverage was not rerun since.
   * - ``rtl/lds_fsync_check.sv`` 31, 43, 64 and 97
     - The head-check stages never see a cycle without a beat.
   * - ``rtl/lds_foe_angle.sv`` 87
     - The fold for y >= 0 of that quadrant is not reached.
   * - ``rtl/lds_headphase.sv`` 185
     - A sof tap never meets an accept in the same cycle.
   * - ``rtl/lds_bps_lane.sv`` 348
     - No test rotation reads past the end of the coefficient table.

Code inside generate branches that are not elaborated at the tested sizes is not counted at all, so the figures describe the design at 2 to 8 lanes.

CI time
-------

``.ci/run`` runs lint, elab, test, coverage, formal and mutants side by side in one pool of job slots, one per core (``CI_JOBS`` sets another size). The pool follows the job-server protocol of GNU make, so every compiler job of a Verilator makefile, every case, vector generator, lint check and proof holds exactly one slot, and ``sby`` draws from it as well. ``make test`` and the other targets make a pool of their own (``JOBS``, or ``TEST_JOBS`` times ``VERILATOR_JOBS``) unless they are started from a make that has one.

Within a folder the vectors are made while the model is built, and the cases then run side by side. Folders with the same file list and flags share one build, which is made once per run. The product-size folder starts first. Lint, elab and formal wait until its model is built, because they would otherwise hold slots on the longest path. The folders at reduced size run with coverage counters and are compiled at ``-O0``, which takes less than a third of the compile time of ``-Os`` with counters and leaves their cases short. The mutants follow them and take the vectors of the test run when the generator and the model are unchanged. The coverage merge waits for every folder, the product size included.

Every step adds its wall and CPU seconds and the load average to ``times.tsv`` in its build folder (``build/<folder>``, ``build/lint``, ``build/elab``, ``build/formal``, ``build/mutants``), and ``.ci/run`` writes the step totals to ``build/ci_times.tsv``. The machine was shared with other builds while the figures below were taken, so the wall times are inflated by the load average given with them (8 means a fully used machine). The CPU seconds are the better guide.

Product-size build
~~~~~~~~~~~~~~~~~~

Verilator 5.052 inlines the functions of a lane module (for example ``err_mag`` and ``round_z`` in ``lds_bps_lane``) into every instance with temporaries numbered per instance. The code of the 256 instances of ``lds_bps_lane`` therefore cannot be merged, and the LANES = 128 model came to 302 MB of C++ in 363 files, 206 MB of it in 256 near-identical copies of the BPS lane. The product-size folder is now verilated with ``--hierarchical`` and ``scripts/hier_blocks.vlt``, which make ``lds_bps_lane`` and ``lds_slip_lane`` blocks of their own that are compiled once. The model is then 92 MB in 106 files. ``lds_pll_lane`` stays flat, since ``lds_pll_chk`` reads ``phase_q`` inside it, and its instances still take 23 MB. A ``/*verilator no_inline_task*/`` in those functions would remove the copies in every build, but the configuration file cannot set it (Verilator rejects ``no_inline`` for functions there). Verilation runs with ``--verilate-jobs 4`` but holds one slot, because a step that gathers several slots one at a time waits behind every smaller job of the run. On commit 5e42680, where this build came in, both product-size cases of that time (``accept16`` and ``awgn``) gave the same bit-error counts as the flat build.

The choices were measured on ``dv/top/top_lanes128`` by running the verilator command of ``dv/run_test.sh`` without ``--build`` and then ``/usr/bin/time make -f Vtb.mk -j4``, and by running the case binary under ``/usr/bin/time``.

.. list-table::
   :header-rows: 1

   * - Build
     - C++ files
     - Verilation (wall)
     - Compile, 4 jobs (wall, CPU)
     - Case ``accept16`` (wall, CPU)
     - Load
   * - flat, ``-Os`` (before)
     - 363 files, 302 MB
     - 222 s
     - stopped after 348 s, 302 s, with 52 of 363 objects built
     - not run
     - 14 to 21
   * - lanes as blocks, ``-Os``
     - 106 files, 92 MB
     - 259 s
     - 433 s, 371 s
     - 54 s, 28 s
     - 21 to 23
   * - lanes as blocks, ``--verilate-jobs 4``, ``-O1``
     - 106 files, 92 MB
     - 84 s
     - 438 s, 352 s
     - 114 s, 31 s
     - 12 to 28

``-O1`` saves 5% of the compile and costs 10% of every run, so the C++ optimization stays at the Verilator default (``-Os``). On the largest file of the model (``Vtb___024root__3.cpp``, 4.4 MB) ``-O0`` takes 6.1 s of CPU against 11.5 s at ``-O1`` and 20.1 s at ``-Os``. A full build at ``-O0`` and ``--output-split-cfuncs`` were not measured. The plain build has no tracing and no coverage counters.

Steps
~~~~~

The figures below are wall and CPU seconds from ``times.tsv`` of one run of ``.ci/run`` from a fresh clone with an empty HOME and ``CI_JOBS=4``, unless a row says otherwise. The load average stood between 14 and 33 during the run, so a slot got well under one core and wall times are two to four times the CPU times. In that run the reduced sizes were compiled at ``-Os`` and the product-size folder had no cover points. Both were changed after it, as the rows marked ``-O0`` show.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall
     - CPU
     - Note
   * - Vectors ``top_lanes128``
     - 294 s
     - 73 s
     - two cases, made while the model builds
   * - Verilation ``top_lanes128``
     - 297 s
     - 75 s
     - lanes as blocks, four threads (flat build 222 s wall, 159 s CPU)
   * - Compile ``top_lanes128``
     - 1554 s
     - 454 s
     - in the shared slots
   * - Cases ``top_lanes128`` (``accept16``, ``awgn``)
     - 83 s, 142 s
     - 32 s, 41 s
     -
   * - Vectors ``top_directed8``, ``top_lanes8``, ``fsync``
     - 110 s, 41 s, 71 s
     - 27 s, 11 s, 18 s
     - the other unit folders 7 to 16 s wall, 2 to 4 s CPU
   * - Verilation ``top_directed8``, ``top_lanes8`` with counters
     - 172 s, 193 s
     - 48 s, 48 s
     -
   * - Compile ``top_directed8``, ``top_lanes8`` with counters, ``-Os``
     - 838 s, 1311 s
     - 397 s, 407 s
     - plain ``top_lanes8`` before the change, two jobs: 403 s, 165 s
   * - Compile ``top_lanes8`` with counters, ``-O0``
     - 160 s
     - 121 s
     - ``COVERAGE=1 JOBS=2 dv/run_tests.sh dv/top/top_lanes8``
   * - Cases ``top_directed8`` (16), ``top_lanes8`` (12) with counters, ``-Os``
     - 66 s, 34 s in all
     - 22 s, 11 s in all
     - longest case 7 s wall
   * - Cases ``top_lanes8`` (12) with counters, ``-O0``
     - 409 s in all
     - 75 s in all
     - longest case 46 s wall
   * - Compile ``top_directed8``, ``top_lanes8`` with counters, ``-O0``, second run
     - 164 s, 140 s
     - 111 s, 97 s
     - cases 98 s and 52 s of CPU in all, longest 17 s wall
   * - Unit folders with counters, ``-Os``
     - 47 to 932 s per build
     - 18 to 232 s per build
     - ``fsync`` the largest, ``iqest`` shares the build of ``pll_lane``, cases under 2 s each
   * - Model self-tests (pytest)
     - 31 s
     - 7.5 s
     -
   * - Lint (four checks)
     - 634 s
     - 140 s
     - Verilator on ``lds.f`` 283 s wall, 119 s CPU
   * - Elab
     - 291 s
     - 80 s
     -
   * - Formal (four proofs)
     - 585 s
     - 151 s
     - ``commit`` and ``xpose`` about 170 s wall each
   * - Coverage merge
     - 2 s
     - 1 s
     -
   * - Mutants (30 rows, ``-O0``)
     - 656 s
     - 875 s
     - 29 s of CPU per row on average, longest row 55 s wall

.. list-table::
   :header-rows: 1

   * - Whole run
     - Wall
     - CPU
     - Result
   * - ``.ci/run`` before the job pool, steps one after another, no coverage, recorded with commit 1dd351d
     - 44 min
     - not recorded
     - not recorded
   * - ``.ci/run`` at ``CI_JOBS=4``, load 14 to 33, reduced sizes at ``-Os``
     - 50 min 13 s
     - 61 min (57 min user, 3.5 min system)
     - 204 passed, 14 failed (7 known issues, 7 cover points)
   * - ``.ci/run`` at ``CI_JOBS=4``, load 8 to 16
     - 17 min 30 s
     - 45 min (42 min user, 3 min system)
     - 204 passed, 14 failed (7 known issues, 7 cover points)
   * - ``.ci/run`` at its default of 8 slots, load about 6 to 9, after the merge of every unit change and the mode-change folder
     - 9 min 24 s
     - 53 min (49.6 min user, 3.3 min system)
     - 371 passed, 5 failed (5 known issues)
   * - ``bash .ci/run`` at commit 7853692 from a fresh clone with an empty HOME, 8 cores, load average 11 to 15 beside synthesis, a layout run and other test runs
     - 44 min 19 s
     - not recorded
     - 674 passed, 4 failed
   * - ``bash .ci/run`` at commit 5969ec6 from a fresh clone with an empty HOME, 8 cores, beside two layout runs, load average 8.65 at the end
     - 18 min 22 s
     - 81 min (75 min user, 5.5 min system)
     - 697 passed, 4 failed (4 known issues)

Of the four failures of the run at commit 7853692, ``top_lanes128/awgn`` is listed in ``dv/known_issues.txt``. ``top_modes8/load_abandon`` and ``top_modes8/p_commit_loss`` failed because their eight-superframe streams ended before the clean superframe that they look for, once the energy floor of the hunt moved their lock one superframe later. Commit e694032 gives each a ninth superframe, and both then pass. The fourth was the model test of the step bound, whose unbounded run no longer showed the fault under the head-phase pair test. Commit d20c898 starts every head from pilot 0 in that run, and the test then passes. Since commit 7853692 the RTL has changed only by moving the end-check bounds into one ``lds_pkg`` function with unchanged behaviour (commit 5b825a2), and the top-level file lists take the checkers from ``dv/sva/lds_chk.f``. The load on the machine makes the wall time of that run no measure of a quiet machine.

The product-size folder alone, run as ``COVERAGE=1 JOBS=4 dv/run_tests.sh dv/top/top_lanes128`` from a fresh clone at a load average of 8 to 9, took 3 min 32 s: vectors 71 s beside verilation 71 s (74 s CPU), compile 107 s (416 s CPU in four slots), then ``accept16`` 33 s and ``awgn`` 28 s side by side.

In the second run, made from the committed scripts, the step totals were: test of the reduced sizes 458 s wall (847 s CPU), product-size folder 507 s (502 s), lint 241 s (153 s), elab 167 s (90 s), formal 241 s (155 s), coverage merge 3 s and mutants 592 s (936 s). The first run used 61 minutes of CPU in four slots on a machine loaded two to four times over. Its longest path is the product-size folder (vectors and verilation side by side, compile, cases), at about 600 s of CPU of which the compile spreads over all slots.

``accept16``, ``awgn``, ``accept64_full`` and ``accept_qpsk_full`` run in full in CI, 2^20 symbols per polarization each. ``accept64`` and ``accept_qpsk`` run the same channels over 2^18 symbols per polarization, and ``make accept`` runs every product-size case with those two at 2^20 symbols per polarization as well. A further product-size case adds its own run of 30 to 40 s of CPU beside the others and its vectors, about 35 s of CPU, to the generator, which runs while the model builds. Cases added to ``dv/top/top_lanes128/cases`` share the one build as long as ``tb.f`` is unchanged.

