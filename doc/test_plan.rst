Test plan
=========

The block is verified by unit testbenches under ``dv/unit`` and by the top-level testbench ``dv/tb/tb_top.sv``, which runs from ``dv/top/top_lanes8`` and ``dv/top/top_directed8`` at LANES = 8 and from ``dv/top/top_lanes128`` at the product size. Every test compares against a bit-accurate or floating-point model written from the specification. The tables below name, for each feature and corner case, the test folder and case that exercises it and the cover point that shows it was reached. Cover points are ``cover property`` statements in ``dv/sva/lds_cover.sv``, bound to ``lds_top``, so they are counted in top-level runs only. A dash means that no cover point exists for the item.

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
     - A ``cover property`` in ``dv/sva/lds_cover.sv`` is hit when its count in the merged data is at least 1.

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
     - ``fsync/loss``, ``fsync/false_hit``, ``top_directed8`` (``relock``, ``relock_noise``)
     - ``lock_lost``
   * - Superframe abandoned when lock is lost
     - ``fsync/loss``, ``xpose_pair/abandon``
     - ``sf_abandoned``
   * - Drop of the first superframe after a commit of S
     - ``xpose_pair/commit``, ``xpose_pair/gaps``, ``top_directed8/halve_s``
     - ``drop_commit_s``
   * - Drop of the first superframe after a commit of M
     - ``xpose_pair/commit``, ``bps_lane/mchange``, ``top_directed8/commit_m``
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
     - ``pll_lane`` (``qpsk``, ``qam16``, ``qam64``)
     - ``pll_joint``
   * - Estimation of C, freeze and load
     - ``iqest`` (``converge``, ``freeze_load``), ``top_directed8`` (``iq_adaptive``, ``iq_frozen``)
     - ``-``
   * - BPS with 32 and 16 test phases
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``)
     - ``bps_phases_32``, ``bps_phases_16``
   * - BPS over +/-pi/4 and +/-pi/8
     - ``bps_lane`` (``wide32``, ``narrow16``, ``seam``)
     - ``bps_wide``, ``bps_narrow``
   * - Slip corrected at the next pilot
     - ``slip`` (``step``, ``seam``, ``last_segment``), ``top_directed8/phase_step``
     - ``slip_corrected``
   * - Pilot failed and segment erased
     - ``slip`` (``wrong_pilot``, ``fail_pilot``), ``top_directed8/deletion``
     - ``pilot_failed``, ``segment_erased``
   * - Skew equalizer adaptation, freeze and load
     - ``skew`` (``tau10``, ``tau20``, ``qpsk``, ``qam64``, ``freeze_load``)
     - ``-``
   * - Skew tap saturation
     - ``skew/saturate``
     - ``skew_saturated``
   * - LLRs of every format, scaling and clipping
     - ``demap`` (``qpsk``, ``qam16``, ``qam64``, ``edge``)
     - ``llr_clipped``
   * - Every format carried end to end
     - ``top_lanes8`` (16-QAM cases), ``top_directed8`` (``accept_qpsk``, ``accept64``)
     - ``format_qpsk``, ``format_qam16``, ``format_qam64``
   * - Both S
     - ``top_lanes8/smoke`` (S = 256), ``top_lanes8/accept16`` (S = 512), ``top_directed8/halve_s``
     - ``s_half``, ``s_full``
   * - Every P
     - ``top_lanes8/gaps`` (P = 32), ``top_lanes8/smoke`` (P = 64)
     - ``p_32``, ``p_64``, ``p_128``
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
     - ``fsync/gaps_boundary``, ``top_lanes8/gaps``
     - ``gap_at_boundary``
   * - Large imbalance driving C toward saturation
     - ``iqest/saturate``
     - ``c_saturated``
   * - Slip one symbol before a pilot
     - ``slip/before_pilot``, ``top_directed8/slip_pilot``
     - ``slip_corrected``
   * - LFSR seed change mid-stream
     - ``fsync/seed_change``, ``top_lanes8/seed_change``, ``top_directed8`` (``seed_commit``, ``seed_foreign``)
     - ``-``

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

``lds_top`` has no procedural code and carries no coverage points. 10 of the 28 cover points are hit by passing cases (``hunt_hit``, ``lock_gained``, ``reset_in_traffic``, ``llr_clipped``, ``format_qpsk``, ``format_qam64``, ``s_full``, ``p_64``, ``bps_wide``, ``bps_phases_32``), so the cover-point check fails. With the data of the failing top-level cases added, 22 are reached. ``bps_narrow``, ``bps_phases_16``, ``p_128``, ``pll_joint``, ``c_saturated`` and ``skew_saturated`` are reached by no top-level case, because every top-level vector set uses P = 32 or 64, the wide 32-phase BPS, separate phase detectors and imbalance and skew that stay clear of saturation.

Missed branches
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Location
     - Reason
   * - ``rtl/lib/lds_pilot_gen.sv`` 91 and 93, ``rtl/lds_skew.sv`` 157, ``rtl/lds_fsync_hunt.sv`` 132, ``rtl/lds_demap.sv`` 41
     - Reached only when LANES is at least 16 or 32. The unit tests run at 2 to 8 lanes, and the 128-lane top folder is too slow to build with coverage.
   * - ``rtl/lds_pll_lane.sv`` 230 and 232, ``rtl/lds_pll_seed.sv`` 75 and 77
     - The PLL integrator and its seed never reach their clamp.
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

Within a folder the vectors are made while the model is built, and the cases then run side by side. Folders with the same file list and flags share one build, which is made once per run. The product-size folder starts first. Lint, elab and formal wait until its model is built, because they would otherwise hold slots on the longest path. The folders at reduced size run with coverage counters, so the coverage merge follows them without a build of its own, and the mutants follow the merge and take the vectors of the test run when the generator and the model are unchanged.

Every step adds its wall and CPU seconds and the load average to ``times.tsv`` in its build folder (``build/<folder>``, ``build/lint``, ``build/elab``, ``build/formal``, ``build/mutants``), and ``.ci/run`` writes the step totals to ``build/ci_times.tsv``. The machine was shared with other builds while the figures below were taken, so the wall times are inflated by the load average given with them (8 means a fully used machine). The CPU seconds are the better guide.

Product-size build
~~~~~~~~~~~~~~~~~~

Verilator 5.052 inlines the functions of a lane module (for example ``err_mag`` and ``round_z`` in ``lds_bps_lane``) into every instance with temporaries numbered per instance. The code of the 256 instances of ``lds_bps_lane`` therefore cannot be merged, and the LANES = 128 model came to 302 MB of C++ in 363 files, 206 MB of it in 256 near-identical copies of the BPS lane. The product-size folder is now verilated with ``--hierarchical`` and ``scripts/hier_blocks.vlt``, which make ``lds_bps_lane`` and ``lds_slip_lane`` blocks of their own that are compiled once. The model is then 92 MB in 106 files. ``lds_pll_lane`` stays flat, since ``lds_pll_chk`` reads ``phase_q`` inside it, and its instances still take 23 MB. A ``/*verilator no_inline_task*/`` in those functions would remove the copies in every build, but the configuration file cannot set it (Verilator rejects ``no_inline`` for functions there). Verilation runs with ``--verilate-jobs 4`` and holds four slots while it does. Both product-size cases give the same bit-error counts as the flat build.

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

The figures below are wall and CPU seconds of single steps, from ``times.tsv`` of a run of ``.ci/run`` from a fresh clone with an empty HOME and ``CI_JOBS=4`` unless a row says otherwise. The load average stood between 25 and 33 throughout, so a step got about a quarter of a core per slot and its wall time is three to five times its CPU time.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall
     - CPU
     - Note
   * - Vectors ``top_lanes128``
     - 294 s
     - 73 s
     - two cases, made while the model builds (83 s wall, 60 s CPU at load 9)
   * - Vectors ``top_directed8``, ``top_lanes8``, ``fsync``
     - 110 s, 41 s, 71 s
     - 27 s, 11 s, 18 s
     -
   * - Vectors of the other unit folders
     - 7 to 16 s
     - 2 to 4 s
     -
   * - Verilation ``top_lanes128``
     - 297 s
     - 75 s
     - lanes as blocks, four threads (flat build 222 s wall, 159 s CPU)
   * - Verilation ``top_lanes8`` with counters
     - 193 s
     - 48 s
     -
   * - Verilation of the unit folders
     - 1 to 98 s
     - 0.1 to 23 s
     - ``fsync`` the largest
   * - Compile ``top_lanes8``
     - 403 s
     - 165 s
     - plain, ``-Os``, two jobs, before the change
   * - Compile ``top_lanes8`` with counters at ``-O0``
     - 160 s
     - 121 s
     - ``make test``-style run with ``JOBS=2``
   * - Compile of the unit folders with counters
     - 70 to 517 s
     - 18 to 120 s
     - ``xpose_pair`` the largest
   * - Cases of ``top_lanes128``
     - 54 s, 55 s
     - 28 s, 28 s
     - ``accept16``, ``awgn`` on the block build
   * - Cases of ``top_lanes8``
     - 1 to 3 s
     - 0.2 to 0.5 s
     - plain ``-Os`` build
   * - Cases of ``top_lanes8`` with counters at ``-O0``
     - 7 to 46 s
     - 1.4 to 8.8 s
     -
   * - Model self-tests (pytest)
     - 31 s
     - 7.5 s
     -
   * - One mutant (``m01`` against ``dv/unit/regs``, ``-O0``)
     - 94 s
     - 27 s
     - build and three cases
   * - Lint ``lds_l8`` with Verilator, slang on both builds
     - 94 s, 11 s, 5 s
     - 17 s, 2.2 s, 1.0 s
     - Verilator lint of ``lds.f`` needs 6 GB
   * - Proofs ``fsync``, ``nco``
     - 4 s, 6 s
     - 0.7 s, 1.3 s
     -

The product-size acceptance cases run in full in CI, 2^20 symbols per polarization each, so every figure they measure is measured by ``make test`` and by CI alike and no stimulus is shortened. A further product-size case adds its own run of about 30 s of CPU beside the others and its vectors, about 35 s of CPU, to the generator, which runs while the model builds. Cases added to ``dv/top/top_lanes128/cases`` share the one build as long as ``tb.f`` is unchanged.

