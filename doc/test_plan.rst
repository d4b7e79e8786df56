Test plan
=========

The block is verified by unit testbenches under ``dv/unit`` and by the top-level testbench ``dv/tb/tb_top.sv``, which runs from ``dv/top/top_lanes8``, ``dv/top/top_directed8`` and ``dv/top/top_modes8`` at LANES = 8 and from ``dv/top/top_lanes128`` at the product size. Every test compares against a bit-accurate or floating-point model written from the specification. The tables below name, for each feature and corner case, the test folder and case that exercises it and the cover point that shows it was reached. Cover points are ``cover property`` statements in ``dv/sva/lds_cover.sv``, bound to ``lds_top``, so they are counted in top-level runs only. A dash means that no cover point exists for the item.

Coverage
--------

``make coverage`` runs ``scripts/coverage.sh``. It builds every folder under ``dv/unit`` and every folder under ``dv/top`` whose file list sets a reduced LANES (``top_lanes8`` and ``top_directed8``) with the flags of ``dv/run_test.sh`` plus ``--coverage-line --coverage-user``, runs every case with its own data file, merges the data of the passing cases with ``verilator_coverage`` and counts the files under ``rtl/`` only. Results and lists of missed lines and branches are written to ``build/coverage`` (``report.txt``, ``missed.txt``, ``merged.info``).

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
     - A ``cover property`` in ``dv/sva/lds_cover.sv`` is hit when its count in the merged data is at least 1.

The target is 90% for line and for branch coverage over the whole of ``rtl/``, and every cover point must be hit. Data from a failing case is not merged. Excluded lines are listed in ``dv/coverage/exclusions.txt``, one range per row with its reason, and are left out of both figures.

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
   * - First superframe after a lock blanked at the demap output
     - ``demap`` (``qam16``, ``edge``), ``top_directed8/relock`` (blanking check), every ``top_directed8`` case against the model
     - ``-``
   * - Superframe abandoned when lock is lost
     - ``fsync/loss``, ``xpose_pair/abandon``
     - ``sf_abandoned``
   * - Drop of the first superframe after a commit of S
     - ``xpose_pair/commit``, ``xpose_pair/gaps``, ``top_directed8/halve_s``, ``top_modes8`` (``s_double``, ``s_halve``, ``s_double_gaps``, ``s_halve_gaps``)
     - ``drop_commit_s``
   * - Drop of the first superframe after a commit of M
     - ``xpose_pair/commit``, ``bps_lane/mchange``, ``top_directed8/commit_m``, ``top_modes8`` (``m_16_48``, ``m_48_16``, ``m_load``)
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
   * - Integrator seed from the own sample and the trend, trend stopped after a drop or a change of S, seed and trend at their limits
     - ``pll_lane`` (``trend_gap``, ``seed_limits``, ``reset``)
     - ``-``
   * - Estimation of C, freeze and load
     - ``iqest`` (``converge``, ``freeze_load``), ``top_directed8`` (``iq_adaptive``, ``iq_frozen``), ``top_modes8`` (``c_freeze``, ``c_load``, ``m_load``)
     - ``-``
   * - BPS with 32 and 16 test phases
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``), ``top_modes8`` (``b16_on``, ``b16_off``)
     - ``bps_phases_32``, ``bps_phases_16``
   * - BPS over +/-pi/4 and +/-pi/8
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``), ``top_modes8`` (``narrow_on``, ``narrow_off``)
     - ``bps_wide``, ``bps_narrow``
   * - Slip corrected at the next pilot
     - ``slip`` (``step``, ``seam``, ``last_segment``), ``top_directed8/phase_step``
     - ``slip_corrected``
   * - Pilot failed and segment erased
     - ``slip`` (``wrong_pilot``, ``fail_pilot``), ``top_directed8/deletion``
     - ``pilot_failed``, ``segment_erased``
   * - Segment and tail rules on the worked examples
     - ``slip/table``
     - ``-``
   * - Tail status of the last sub-block, FIFO and turn-edge slots
     - ``xpose_pair``, ``xpose_props``, ``top_lanes8`` (``tail_flush``, ``tail_held``)
     - ``-``
   * - Segments erased by noise alone in QPSK
     - ``top_directed8/qpsk_erasure``
     - ``-``
   * - Skew equalizer adaptation, freeze and load
     - ``skew`` (``tau10``, ``tau20``, ``qpsk``, ``qam64``, ``freeze_load``), ``top_modes8`` (``skew_freeze``, ``skew_load``)
     - ``-``
   * - Skew tap saturation
     - ``skew/saturate``, ``top_modes8`` (``skew_saturate``, ``skew_saturate_level``, ``skew_saturate_20db``, ``skew_saturate_level_20db``)
     - ``skew_saturated``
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
     - ``iqest/saturate``, ``top_modes8`` (``c_saturate``, ``c_saturate_level``)
     - ``c_saturated``
   * - Slip one symbol before a pilot
     - ``slip/before_pilot``, ``top_directed8/slip_pilot``
     - ``slip_corrected``
   * - LFSR seed change mid-stream
     - ``fsync/seed_change``, ``top_lanes8/seed_change``, ``top_directed8`` (``seed_commit``, ``seed_foreign``)
     - ``-``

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

Excluded lines
--------------

Verilator 5.052 never counts an ``if`` arm or ``case`` item that leaves a function through ``return``, even when it is taken. In the merged data of ``iqest``, for example, ``step_clamp`` is entered 6,930 times and falls through to its last ``return`` 6,914 times, while both of its clamp arms read 0. Such arms are excluded, and their values are checked by the unit tests that compare every output with the model. The macro-selection functions of the RAM wrappers only run at elaboration, and one arm of ``lds_cordic`` is constant for the shipped parameters. The rows are in ``dv/coverage/exclusions.txt``.

Results
-------

The figures below are from one run of ``make coverage`` on the unit folders and the two 8-lane top folders, made while the top-level testbench's APB driver and the model's frame-sync timing were still being fixed. Every unit case passed. Of the top-level cases only ``top_lanes8/regs``, ``top_directed8/accept_qpsk`` and ``top_directed8/reset64`` passed in that run, so the data of the other 23 top-level cases is not merged. The top-level cases have passed since, apart from those in ``dv/known_issues.txt``, but coverage has not been measured again, so the cover-point count below is that of the earlier run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - lds_bps
     - 362
     - 100.0%
     - 139
     - 99.3%
   * - lds_demap
     - 418
     - 100.0%
     - 151
     - 99.3%
   * - lds_foe
     - 240
     - 98.8%
     - 68
     - 98.5%
   * - lds_fsync
     - 455
     - 100.0%
     - 174
     - 97.1%
   * - lds_iqest
     - 91
     - 100.0%
     - 27
     - 100.0%
   * - lds_mon
     - 111
     - 100.0%
     - 34
     - 100.0%
   * - lds_pll
     - 280
     - 97.9%
     - 119
     - 95.8%
   * - lds_regs
     - 223
     - 100.0%
     - 92
     - 100.0%
   * - lds_skew
     - 208
     - 100.0%
     - 66
     - 98.5%
   * - lds_slip
     - 179
     - 100.0%
     - 69
     - 100.0%
   * - lds_xpose_in
     - 144
     - 100.0%
     - 66
     - 100.0%
   * - lds_xpose_out
     - 154
     - 100.0%
     - 55
     - 100.0%
   * - rtl/lib
     - 167
     - 98.2%
     - 72
     - 95.8%
   * - Total
     - 3032
     - 99.6%
     - 1132
     - 98.5%

``lds_top`` has no procedural code and carries no coverage points. 10 of the 28 cover points are hit by passing cases (``hunt_hit``, ``lock_gained``, ``reset_in_traffic``, ``llr_clipped``, ``format_qpsk``, ``format_qam64``, ``s_full``, ``p_64``, ``bps_wide``, ``bps_phases_32``), so the cover-point check fails. With the data of the failing top-level cases added, 22 are reached. ``bps_narrow``, ``bps_phases_16``, ``p_128``, ``pll_joint``, ``c_saturated`` and ``skew_saturated`` were reached by no top-level case of that run. The cases of ``top_modes8``, which were added later and are not part of these figures, set those modes.

Missed branches
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Location
     - Reason
   * - ``rtl/lib/lds_pilot_gen.sv`` 91 and 93, ``rtl/lds_skew.sv`` 157, ``rtl/lds_fsync_hunt.sv`` 132, ``rtl/lds_demap.sv`` 41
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
