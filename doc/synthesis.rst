Synthesis and timing
====================

``make synth`` synthesizes the design with the stock OpenROAD flow on ASAP7 and times it at the slow corner (``CORNER = WC``) with the 2.5 ns clock of ``syn/constraints.sdc``. Every run stops after the floorplan, where the flow has sized and swapped cells but placed nothing. Timing at that stage has no wire parasitics, and the reset net is not yet buffered, so only data pins are timed.

Hierarchy
---------

The PLL and BPS lanes do not depend on LANES, and at LANES = 8 the design already holds 32 of them, so each lane type is synthesized once on its own. Its run writes a timing model of its ports (OpenSTA ``write_timing_model``) and an abstract LEF, and every run that contains the lane reads the lane as a macro through these two files. A parent run therefore times every path into and out of a lane against the lane's own input setup and clock-to-output delays, and the lane run times the paths inside the lane.

The full-size design (LANES = 128) is built the same way with one more level. Each unit is synthesized at LANES = 128 around the lane abstracts and is itself abstracted, and ``lds_top`` is then synthesized around the unit abstracts. The top run times the paths between units. The cells, area and macros of a run include those of every abstracted block, taken from the block's own run and multiplied by its instance count. The worst setup slack of a run is the lower of its own and that of every abstracted block.

Two units are arrays of a lane module that does not depend on LANES. ``lds_foe_lane`` holds the sine lookup and de-rotator of one lane and ``lds_slip_lane`` the pilot checks of one lane. The runs ``lane_foe`` and ``lane_slip`` synthesize them once, and ``full_foe`` and ``full_slip`` read them as abstracts.

Three more units keep their per-lane state in slices of fixed size, which are synthesized once and read as abstracts at both sizes.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 48

   * - Slice
     - Run
     - Instances at LANES = 128
     - Contents
   * - ``lds_headphase_lane``
     - ``lane_headphase``
     - 128 in ``lds_pll``
     - The entries of one lane in both head phase tables, for both polarizations.
   * - ``lds_skew_slice``
     - ``lane_skew``
     - 32 in ``lds_skew``
     - The four FIRs (X I, X Q, Y I, Y Q) of four slots.
   * - ``lds_demap_slice``
     - ``lane_demap``
     - 32 in ``lds_demap``
     - The data delay, slot flags, LLRs, blanking and EVM terms of four slots.

Logic that spans the lanes stays in the unit: the head pilot sums and their angle, the tap adaptation, the look-ahead window, the LLR scale, the noise estimate and the sums over the beat. A signal that the unit forms once for all its slices (the head table select, the taps, the FIR issue strobe, the LLR scale and the blanking flag) is passed as its value for the next cycle, and every slice registers its own copy. A unit net therefore drives one flop per slice and never the datapath of a slice, and the slices see the same values in the same cycles as before. The first stage of the demap slice is loaded in every cycle and read only under its valid bit, so that the input valid of the unit drives no data enables.

``lds_fsync`` and both transposers are built around slices whose size does not depend on LANES. ``lds_fsync_lane`` holds the lag products, pattern sums and threshold test of one lane of the hunt. ``lds_xpose_in_bank`` and ``lds_xpose_out_bank`` each hold one bank of both buffers with its port flops and its four macros, and ``lds_xpose_side`` holds the side table row and clean bits of one lane of ``lds_xpose_out``. The runs ``lane_fsync``, ``lane_xpose_in``, ``lane_xpose_out`` and ``lane_xpose_side`` synthesize them once, and the unit runs at both sizes read them as abstracts. A bank slice carries its macros into its abstract, because the port flops must drive the macro pins with no logic between and this path is then timed inside the slice run. The macros of a bank are counted in the macro total of every run that reads it. The candidate chain of each hunt lane sits in a head and a body slice (``lds_fsync_chain_head``, ``lds_fsync_chain_body``), which ``make pnr`` lays out as blocks. They and the delay lines of the later heads hold S_MAX/LANES stages per lane, the depth of the coarse history also depends on LANES, and the barrel rotators and address logic of the transposers span every lane, so ``make synth`` keeps these in their units.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Command
     - Build
     - Runs
   * - ``make synth``
     - LANES = 8
     - ``lane_pll``, ``lane_bps``, ``lane_headphase``, ``lane_skew``, ``lane_demap``, ``lane_fsync``, ``lane_xpose_in``, ``lane_xpose_out``, ``lane_xpose_side``, the twelve units, and ``top_l8`` (``lds_top`` around the lane and slice abstracts)
   * - ``make synth SYN_RUNS=top_l8_units``
     - LANES = 8
     - ``lds_top`` around the unit abstracts of an earlier ``make synth``, which times the paths between units in minutes
   * - ``make synth SYN_RUNS=full``
     - LANES = 128
     - ``lane_pll``, ``lane_bps``, ``lane_foe``, ``lane_slip``, ``lane_headphase``, ``lane_skew``, ``lane_demap``, ``lane_fsync``, ``lane_xpose_in``, ``lane_xpose_out``, ``lane_xpose_side``, the units with the prefix ``full_`` (``lds_iqest`` inside ``full_pll``), and ``full`` (``lds_top`` around the unit abstracts)
   * - ``make synth SYN_RUNS="pll top_l8"``
     - as listed
     - the named runs only, which need the abstracts of their blocks from an earlier run

Each run leaves its log, worst path and summary in ``build/syn/<run>/``, and the command prints one PASS or FAIL line per run and writes a table of cells, area, macros and worst setup slack to ``build/syn/report_<runs>.txt``. A run fails on negative setup slack, on a missing abstract and on any flow error.

Flop arrays
-----------

Every array above 4,096 bits that is read one word at a time sits behind ``lds_ram_sp`` or ``lds_ram_1r1w``. ``lds_delay_line`` holds a fixed delay of enabled beats. Past 16 beats it keeps the words in a 1R1W RAM and reads each slot in the cycle it is rewritten, and below that it is a chain of flops, because the shallowest 1R1W macro has 32 words and a shallow, wide line would use a few rows of many macros.

The arrays below stay in flops at LANES = 128.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Array
     - Bits at LANES = 128
     - Reason
   * - ``lds_fsync_hunt`` candidate chain up to stage B_MAX
     - 66,560
     - Pilots of sub-block 0 are added at most stages, so every stage is read and written every beat. The later heads wait in three ``lds_delay_line`` instances, which are RAM at LANES = 8 (30, 30 and 62 words of 832 bits) and flops at LANES = 128 (1, 1 and 3 beats).
   * - ``lds_fsync_hunt`` coarse history
     - 7,680
     - Every age is read in the same beat to form the lag products.
   * - ``lds_demap_slice`` data delay and slot flags
     - 54,144 (1,692 per slice)
     - Eight beats of 1,536 data bits and thirteen stages of 12 flag bits in each slice, each stage advanced by its own valid bit. One 1R1W RAM for the data of all slices would take 134 macros at a quarter of their depth.
   * - ``lds_xpose_in`` superframe tags
     - 5,268
     - Each buffer's tag is read whole at the first lane beat.
   * - ``lds_headphase_lane`` head phase tables
     - 10,240 (80 per lane)
     - Both tables hold one phase per lane, and a table is read for every lane in the same beat. Each lane keeps its entries in its own flops with explicit write enables, so synthesis infers no memory.
   * - ``lds_xpose_side`` side table, one slice per lane
     - 24,576
     - A segment is written across every lane in one beat and a lane's row is read in another. The single-port macros have no write mask, so a RAM would need a read-modify-write of each row.

Transposer bank ports
---------------------

Both transposers reach their banks through ``lds_xpose_banks``, which instantiates one bank slice per bank. The chip enable, write enable and address flops of the slice drive the macro pins with no logic between. Many of these flops hold the same value in every bank. The enables are common to all banks of a buffer, and the low address bits (the symbol index above the lane bits) are common on writes and on reads. Synthesis merges identical flops, and at LANES = 128 a merged flop drives the pins of 256 macros without a buffer, because the floorplan stage inserts none. Each bank therefore keeps its own port flops in its own slice, and inside the slice each buffer has its own ``always_ff`` blocks marked ``keep``. Yosys leaves cells with ``keep`` apart, but it still merges identical bits of one register, so the copies must sit in separate blocks. A unit run reads the slices as abstracts and cannot merge flops across them.

Lane commands
-------------

``lds_bps`` and ``lds_slip`` each form one command for all their lanes. The command leaves registers with one copy per group of lanes, 8 lanes (16 lane instances) in ``lds_bps`` and 16 lanes in ``lds_slip``, so at LANES = 128 there are 16 and 8 copies. Every copy sits in its own ``always_ff`` blocks marked ``keep``, as the transposer bank ports do. A copy is loaded from the command of the next cycle, which each unit forms from the next state of its own control and from the next-cycle ports of the unit before it, so the lanes see the same command in the same cycle as before. The unit chapters give the details. The hunt of ``lds_fsync`` keeps one copy of its beat strobe, its pilot patterns and HUNT_THR per group of 8 lanes in the same way (16 copies at LANES = 128). The strobe copies load from ``s_axis_tvalid``, and the threshold copy is taken in the beat of the finished metric and multiplied one stage later in the lane slice, so every lane uses the same values in the same beat.

``lds_pll`` keeps one copy of its lane control, of its sample picks and of its lost-lane write per group of 8 lanes (16 lane instances, 16 copies at LANES = 128), and ``lds_iqest`` keeps one copy of C per group. The lane control holds every control and configuration input of the lanes already decoded, ``LOCK_BOUND`` and ``LOCK_LIMIT`` included, and is loaded from the value that the unit forms from the next state of its control and configuration pipeline. A copy of C takes the next value of C under its enable. The input register of every PLL lane loads in every cycle, so ``xin_pll_ctl.valid`` reaches no lane, as the input valid of ``lds_demap`` reaches no slice. The lds_pll chapter gives the details. The nets below still reach every lane or head phase slice of ``lds_pll`` at LANES = 128.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Net
     - Reaches
     - Reason
   * - ``sample`` of ``lds_pll_seed``
     - the enables of the 26-bit seed sample of every lane and polarization
     - It is formed from the pipeline and known a cycle ahead, but its copies belong inside ``lds_pll_seed`` and were not made.
   * - ``first_q``, ``offset_q``, ``lock_start_q`` and ``window_start_q`` of ``lds_pll_seed``
     - the seed select and the seed adder of every lane
     - They are registers loaded at ``ctl.first`` from the tag and the FOE ports, and could be copied per group inside ``lds_pll_seed`` in the same way. Not done.
   * - head phase write strobe and ``write_phase``
     - the write decode and the data inputs of every head phase slice
     - The strobe is the output valid of ``lds_cordic`` and the phase its angle less the offset, both in the cycle of the write, so neither is known a cycle ahead outside ``lds_cordic``.
   * - sub-block and table of the head phase write
     - the write decode of every head phase slice, formed in ``lds_headphase``
     - They are known a cycle ahead, but the decode also takes the strobe above, so copies of them alone would not shorten that path.
   * - head table read select (``read_table_next``)
     - one flop in every head phase slice
     - It is formed from ``xin_pll_accept`` and ``xin_pll_ctl.buf_id`` of the same cycle, and drives no logic in the slice.

Results at LANES = 8
--------------------

Every LANES = 8 run of ``make synth`` passes. The table gives the figures of each run on the commit in its row, which is the last commit before the RTL that the run reads changed, or a later one. The runs were made with ``make synth SYN_RUNS=<runs>`` and ``NUM_CORES`` of 1 or 2, beside layout runs and tests, so the table gives no run times. Cells, area and macros include every abstracted block, and the slack is the worst setup slack at the slow corner. ``iqest`` is the estimator on its own, and ``pll`` contains it again.

.. list-table::
   :header-rows: 1
   :widths: 24 16 14 10 16 20

   * - Run
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Commit
   * - ``lane_pll``
     - 22,337
     - 2,622
     - 0
     - +490.3
     - ec2ba12
   * - ``lane_bps``
     - 55,393
     - 7,397
     - 4
     - +640.7
     - 6e4d5ee
   * - ``lane_headphase``
     - 349
     - 54
     - 0
     - +1718.0
     - ec2ba12
   * - ``lane_skew``
     - 123,876
     - 14,950
     - 0
     - +412.6
     - 78e178d
   * - ``lane_demap``
     - 114,840
     - 13,687
     - 0
     - +803.6
     - a39e817
   * - ``lane_fsync``
     - 17,383
     - 1,987
     - 0
     - +421.6
     - bedb439
   * - ``lane_slip``
     - 9,741
     - 1,119
     - 0
     - +803.4
     - a39e817
   * - ``lane_xpose_in``
     - 542
     - 2,871
     - 4
     - +1663.3
     - cd685c7
   * - ``lane_xpose_out``
     - 1,002
     - 5,734
     - 4
     - +1663.3
     - cd685c7
   * - ``lane_xpose_side``
     - 823
     - 132
     - 0
     - +1680.1
     - cd685c7
   * - ``regs``
     - 9,165
     - 1,143
     - 0
     - +1074.6
     - 78e178d
   * - ``fsync``
     - 425,391
     - 69,611
     - 39
     - +0.7
     - 08ced13
   * - ``foe``
     - 164,000
     - 20,798
     - 0
     - +491.4
     - 3b24b69
   * - ``xpose_in``
     - 22,047
     - 25,460
     - 32
     - +1104.8
     - cd685c7
   * - ``pll``
     - 463,459
     - 55,087
     - 0
     - +208.2
     - 3b24b69
   * - ``iqest``
     - 11,493
     - 1,366
     - 0
     - +874.5
     - e74e99f
   * - ``bps``
     - 892,198
     - 119,267
     - 64
     - +304.6
     - 6e4d5ee
   * - ``slip``
     - 76,216
     - 9,049
     - 0
     - +772.1
     - a39e817
   * - ``xpose_out``
     - 50,620
     - 51,228
     - 32
     - +1328.0
     - a39e817
   * - ``skew``
     - 305,217
     - 37,454
     - 0
     - +412.6
     - 78e178d
   * - ``demap``
     - 268,663
     - 32,517
     - 0
     - +803.6
     - a39e817
   * - ``mon``
     - 16,822
     - 2,265
     - 0
     - +954.2
     - cd685c7
   * - ``top_l8``
     - 2,516,163
     - 398,292
     - 158
     - +288.9
     - 78e178d

``iqest`` reads the estimator with the 18-bit saturating sum of C of commit e74e99f (``make synth SYN_RUNS=iqest`` with ``NUM_CORES=2``, 325 s, largest process 0.37 GB). Its worst path runs through 22 levels from the lane error input ``pll_iq_j`` to a copy of C. The ``pll`` row of commit 32ef22e of the integration branch read that estimator and the pair test of the head phase in a stage of its own (``make synth SYN_RUNS="lane_pll lane_headphase pll"`` with ``NUM_CORES=2``, 886 s for ``pll``). Its worst path runs through 35 levels from ``xin_pll_ctl`` to the seed offset of ``lds_pll_seed``.

``top_l8``, the 8-lane top around the lane and slice abstracts, was made on commit 78e178d, before the changes of ``lds_fsync``, ``lds_foe``, ``lds_iqest``, ``lds_headphase``, ``lds_pll``, ``lds_pll_lane``, ``lds_pll_seed``, ``lds_bps``, ``lds_bps_lane``, ``lds_slip``, ``lds_slip_lane``, ``lds_xpose_in``, ``lds_xpose_out``, ``lds_demap`` and ``lds_top`` that followed it, and its worst path lies in a lane command copy of lds_bps. ``top_l8_units``, the top around the unit abstracts, was last run on commit 1d12c96, before the transposer bank ports, with 2,478,358 cells and +285.6 ps. Neither was repeated on the present RTL. A row whose commit is later than c46b1f8 reads the mend of that commit applied to c46b1f8, alone or together with the other commit named in the row. The runs of ``lane_fsync`` and ``fsync`` on commit bedb439 held the balance test of the hunt heads, in which a candidate also fails when its weakest head carries less than a tenth of the energy of its four heads (``make synth SYN_RUNS="lane_fsync fsync" NUM_CORES=2``, 55 s and 652 s, largest process 1.85 GB). Each candidate of the chain and of the delay lines now carries the energy sum of its heads and its weakest head energy (28 bits) in place of one flag, 104 bits a lane in all, so ``fsync`` has 287,796 cells of its own against 247,161 in the earlier row (commits 894ad0c and 7950632) and 39 macros against 30. The worst path of ``fsync`` still runs from the active configuration (``regs_fsync_cfg_active``) through 22 levels into the back pointer of a hunt lane slice, with +6.3 ps against +21.1 ps. Its end point is an input pin of the lane abstract, so the slack moves with the input setup of the lane. On commit 5f66f85, with a bound of a sixteenth taken by a shift, the same unit logic gave +2.4 ps. The worst path of ``lane_fsync`` runs from the lag product of a following slot (``ahead_lag``) through 21 levels to a head sum. ``foe`` reads the cancellation of the update in flight at a hit of commit fae3382 (``make synth SYN_RUNS=foe``, 2,367 s, largest process 1.10 GB), and its worst path runs from a class sum to a weighted term of ``lds_foe_window``. The largest process of a LANES = 8 run, where it was measured, stayed between 0.32 GB and 1.85 GB.

The ``pll`` row of commit a349adf holds the pair test of the head phase turned back by the frequency word of the tap, whose products, partial sums and offsets for every first pilot are registered in the second stage and turned, tested and selected in the third (``make synth SYN_RUNS="lane_pll lane_headphase pll" NUM_CORES=2``, 831 s for ``pll``, largest process 0.84 GB). ``lane_pll`` and ``lane_headphase`` gave the figures of their rows again. The worst path of ``pll`` runs through 42 levels from a registered pair product to the tag of the chosen first pilot in ``lds_headphase``, with 112,175 cells of its own. The ``foe`` row of commit a761f5d holds the test that leaves a head with a step inside it out of the window (``make synth SYN_RUNS="lane_foe foe" NUM_CORES=2``, 928 s, largest process 0.88 GB). Its worst path ran through 38 levels from a head weight to a window term in ``lds_foe_window``, with 165,343 cells, 21,022 um2 and +541.5 ps. The row now holds commit f3ed47a, which forms the stripped lag-1 products once for the sums and the step test instead of twice. It was synthesized with ``make synth SYN_RUNS="lane_foe foe" NUM_CORES=2`` on commit 702fb5e, whose RTL is that of f3ed47a, beside one layout run at a load average of about 3.5 (539 s for ``foe``, 39 s for ``lane_foe``, largest process 1.11 GB). ``lane_foe`` gave the figures of its earlier runs again (8,351 cells, +1118.4 ps). ``foe`` has 104 cells more than before and its worst path runs through 40 levels from a class sum to a window term in ``lds_foe_window``.

The ``foe`` row of commit 33a3fd7 holds the relock flag that a hit after exactly S_MAX idle cycles leaves clear (design review AN5), one term more than commit f3ed47a, whose row had 165,447 cells, 20,987 um2 and +514.6 ps. It was made with ``make synth SYN_RUNS="lane_foe foe" NUM_CORES=1`` beside a CI run (13 min for both, largest process 1.11 GB), and ``lane_foe`` gave the figures of its row again. The worst path runs through 41 levels from a head weight to a window term in ``lds_foe_window``. The anchored word that two earlier commits of this unit held was withdrawn before this run, and the run on its RTL (commit 3063562, 166,404 cells, +523.2 ps) stands for no present RTL.

The ``fsync`` row of commit 08ced13 and the ``foe`` and ``pll`` rows of commit 3b24b69 read the modules split out for the layout (Layout below), ``lds_fsync_chain_head`` and ``lds_fsync_chain_body``, ``lds_foe_product`` and ``lds_foe_weight``, and ``lds_headphase_pair`` and ``lds_headphase_angle``. They were made with ``make synth SYN_RUNS="lane_fsync fsync"``, ``SYN_RUNS="lane_foe foe"`` and ``SYN_RUNS="lane_pll lane_headphase pll" NUM_CORES=2``. The worst path of ``pll`` runs from the FOE tap input through 41 levels into a pair product of ``lds_headphase_pair``, which forms its product in the cycle of the tap (Head phase in the lds_pll chapter). That of ``fsync`` is still the path from the active configuration into a hunt lane slice, and its +0.7 ps is the smallest slack of the LANES = 8 runs.

The rows of commit a39e817 read the present RTL of ``lds_slip``, ``lds_slip_lane``, ``lds_xpose_out`` and ``lds_demap``. In lds_slip the 64-QAM misfit reference is formed at every segment close from the middle ranks of the reference lanes, and segments 0 and N - 1 of a sub-block are judged against a bound lowered by their clipped BPS window. ``lds_slip_lane`` passes its running misfit sum to that reference (``lane_ref_fit``) and takes its drift verdict from one function for a segment closed at a pilot and for the last segment. ``lds_xpose_out`` holds the failed end checks of the last lane for head pilots 0 to 2 of the next superframe, and ``lds_demap`` leaves a pilot decided in another quadrant out of the noise estimate. The runs were made with ``make synth SYN_RUNS="lane_slip slip lane_xpose_out lane_xpose_side xpose_out lane_demap demap full_slip" NUM_CORES=2`` (44 min in all), beside two layout runs and, towards the end, a CI run and another synthesis. The run time is that of the script for each run, and the memory is the peak resident set of the largest step in its flow logs. The largest process of the command was the Yosys step of ``slip`` at 1.12 GB (``/usr/bin/time -v``). ``make gate GATE_RUNS="slip xpose_out"`` and ``make gate GATE_RUNS=demap`` pass on seeds 1 and 2 with the netlists of these runs (``dv/gate/top/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 14 42

   * - Run
     - Run time (s)
     - Largest process (GB)
     - Cells of its own
     - Worst path
   * - ``lane_slip``
     - 62
     - 0.36
     - 9,741
     - From ``ctl_lane_cmd`` through 22 levels into the distance stage.
   * - ``slip``
     - 410
     - 1.12
     - 76,216
     - From ``bps_slip_pq`` through 26 levels into the distance stage of a lane.
   * - ``lane_xpose_out``
     - 23
     - 0.32
     - 1,002
     - From a macro output through 2 levels to ``read_data``.
   * - ``lane_xpose_side``
     - 27
     - 0.32
     - 823
     - From ``write_seg`` through 7 levels to a clean flag.
   * - ``xpose_out``
     - 87
     - 0.50
     - 36,020
     - From ``slip_xout_ctl`` through 4 levels to the buffer select of a side table slice.
   * - ``lane_demap``
     - 521
     - 0.90
     - 114,840
     - From ``slot_err_q`` through 33 levels to an EVM term.
   * - ``demap``
     - 183
     - 0.51
     - 38,983
     - In ``lane_demap``. Its own worst path runs from the noise sum (``noise_acc_q``) through 30 levels to the noise estimate, with +873.9 ps.
   * - ``full_slip``
     - 955
     - 0.83
     - 72,476
     - In ``lane_slip``. Its own worst path is a data input of a lane abstract, with +816.6 ps (Results at LANES = 128).

``lane_xpose_out``, ``lane_xpose_side`` and ``lane_demap`` gave the figures of their earlier rows again, since their source files did not change, and the rows of the two slices keep commit cd685c7. ``lane_slip`` has 243 cells fewer than on commit 6e4d5ee, with +803.4 ps against +887.3 ps. ``slip`` has 4,561 cells more, with +772.1 ps against +824.7 ps, and ``xpose_out`` has 68 cells more of its own than in the run of commit 85e80b8, with the same slack. ``demap`` has 354 cells more than on commit 78e178d, whose ``lds_demap`` differs only in the pilot leave-out, and the worst slack of the unit moves from its own logic (+802.5 ps) into the slice.

The same three lds_slip runs had been made on commit 9499492, with the ranked reference but before the edge bound (``make synth SYN_RUNS="lane_slip slip full_slip" NUM_CORES=2``, 22 min in all, largest process 1.13 GB). ``lane_slip`` gave the figures above, ``slip`` had 75,740 cells and +810.1 ps, its worst path running from ``bps_slip_pq`` through 22 levels into the distance stage of a lane, and ``full_slip`` had 1,317,647 cells and +803.4 ps. The edge bound therefore adds 476 cells to ``slip``. ``lane_bps`` was synthesized again on a later commit with the lane RTL of commit 6e4d5ee (``make synth SYN_RUNS=lane_bps NUM_CORES=2``, 229 s, largest process 0.57 GB) and gave the figures of its row again, with its worst path from ``ctl_lane_cmd`` through 30 levels to ``best_s6``.

The rows of commit cd685c7 read the present RTL of ``lds_xpose_in``, the bank and side table slices and ``lds_mon``. ``lane_slip``, ``slip`` and ``xpose_out`` were made on that commit as well, with the loose 64-QAM pilots of ``lds_slip_lane`` and the end bounds, which ``lds_slip_lane`` and the check of the last lane in ``lds_xpose_out`` take from one function of ``lds_pkg``, with the 64-QAM bound at 7/64 turn. The runs were made with ``make synth NUM_CORES=2 BUILD=build_syn`` beside four layout runs, at a load average of up to 17 on 8 cores, in three commands. The first, with ``SYN_RUNS="lane_slip slip xpose_out"``, failed ``xpose_out`` because its new build folder held no abstracts of the bank and side table slices. The second took ``SYN_RUNS="lane_xpose_out lane_xpose_side xpose_out"`` and the third ``SYN_RUNS="lane_xpose_in xpose_in mon"``. The run time is that of the script (synthesis, floorplan and timing report), and the memory is the peak resident set of the largest step in the flow logs.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 56

   * - Run
     - Run time (s)
     - Largest process (GB)
     - Worst path
   * - ``lane_slip``
     - 39
     - 0.35
     - From ``bps_lane_pq`` through 24 levels into the distance stage.
   * - ``slip``
     - 190
     - 0.78
     - From ``bps_slip_pq`` through 20 levels into the distance stage of a lane.
   * - ``lane_xpose_out``
     - 21
     - 0.32
     - From a macro output through 2 levels to ``read_data``.
   * - ``lane_xpose_side``
     - 19
     - 0.32
     - From ``write_seg`` through 7 levels to a clean flag.
   * - ``xpose_out``
     - 71
     - 0.50
     - From ``slip_xout_ctl`` through 5 levels to the buffer select of a side table slice.
   * - ``lane_xpose_in``
     - 20
     - 0.32
     - From a macro output through 2 levels to ``read_data``.
   * - ``xpose_in``
     - 46
     - 0.41
     - From ``foe_xin_nat`` through 9 levels to ``xin_mon_stat``.
   * - ``mon``
     - 59
     - 0.41
     - From ``regs_mon_word`` through 10 levels to ``mon_regs_rdata``.

``lane_slip`` gave the figures of its run on commit fc18dd7 again, now with its end bound taken from ``lds_pkg``. The source files of both bank slices, the side table slice, ``xpose_in`` and ``mon`` are those of the commits of their earlier rows, and the runs gave the same figures again. ``slip`` has 329 cells fewer and ``xpose_out`` 123 fewer than on the 64-QAM rules of commit fc18dd7, with +926.7 ps against +914.1 ps and +1306.1 ps against +1308.0 ps.

Commits 85e80b8 and ef2edff add the drift rule of 64-QAM (the walk of the BPS angle and the BPS misfit of each segment against the reference lanes, with the drift flags on the end write to ``lds_xpose_out``) and the two QPSK pilot tests for a lost signal: a pass margin of one LSB on each side, so that a pilot with a zero component fails, and a side sum of at least 32, half the pilot level. ``xpose_out`` was made on commit 85e80b8, whose ``lds_xpose_out`` is that of ef2edff, with ``make synth SYN_RUNS="lane_slip lane_xpose_out lane_xpose_side slip xpose_out" NUM_CORES=2`` (largest process 0.86 GB), and ``lane_xpose_out`` and ``lane_xpose_side`` gave the figures of their rows again. ``lane_slip`` and ``slip`` were made on commit ef2edff with ``make synth SYN_RUNS="lane_slip slip" NUM_CORES=2`` (largest process 1.04 GB). Both commands ran beside two layout runs.

.. list-table::
   :header-rows: 1
   :widths: 18 12 14 56

   * - Run
     - Run time (s)
     - Cells of its own
     - Worst path
   * - ``lane_slip``
     - 43
     - 9,691
     - From ``bps_lane_pq`` through 23 levels into the distance stage.
   * - ``slip``
     - 264
     - 72,044
     - From ``bps_slip_pq`` through 21 levels into the distance stage of a lane.
   * - ``xpose_out``
     - 61
     - 35,952
     - From ``slip_xout_ctl`` through 4 levels to the buffer select of a side table slice.

``slip`` has 22,070 cells more than on commit cd685c7. On the way, commit f2269ed (pass margin only) gave 53,155 cells and +937.6 ps, and commit 85e80b8 (pass margin and drift rule) 63,783 cells and +944.4 ps, with ``lane_slip`` at 8,633 cells and +796.7 ps. The margin accounts for 3,181 cells because the margins before it (0, 48 and 64) had their four low bits at zero in every format, so synthesis had removed those bits from the command copies and from the pilot comparisons of every lane. The side sum adds 1,058 cells to ``lane_slip``.

Commit 6e4d5ee widens the BPS misfit to 7 bits with 3 low bits dropped (``FIT_W`` and ``FIT_SHIFT`` of ``lds_pkg``) and adds a floor to the misfit bound of lds_slip, registered in two stages. ``lane_slip``, ``slip``, ``lane_bps`` and ``bps`` were synthesized on it with ``make synth SYN_RUNS="lane_slip slip" NUM_CORES=2`` (14 min beside a layout and a CI run, largest process 1.05 GB) and ``make synth SYN_RUNS="lane_bps bps" NUM_CORES=2`` (4 min, 0.58 GB), and ``make gate GATE_RUNS="slip xpose_out"`` passed on seeds 1 and 2 with the netlists of that commit. The worst path of ``slip`` ran from ``bps_slip_pq`` through 24 levels into the distance stage of a lane. On commit ef2edff, with the 5-bit misfit, ``slip`` had 72,044 cells and +907.5 ps and ``lane_slip`` 9,691 cells and +893.8 ps, and on commit 4c78182 ``lane_bps`` had 54,951 cells and +626.8 ps.

Commit 4c78182 adds the misfit output of the BPS lane, the least window sum of the winning test phase, which travels through the variable delay beside the phase index to the drift rule of lds_slip (``make synth SYN_RUNS="lane_bps bps" NUM_CORES=2``, 204 s and 23 s, largest process 0.58 GB). ``lane_bps`` had 541 cells more than on commit 78e178d, and its worst path ran from ``ctl_lane_cmd`` through 29 levels to ``best_s6``, the least window sum of stage 6. ``bps`` has 5,910 cells of its own, and its worst path was the command copy merged with a pipeline valid flop (Lane commands above), 2 levels to ``pipe_q``.

Results at LANES = 128
----------------------

The full-size runs below were made with the transposer bank ports described above and the loop limit of ``syn/common.mk``. The lane runs do not depend on LANES. ``lane_bps`` is the run of the table above, and the full-size runs used ``lane_pll`` as it was before the lane group copies.

.. list-table::
   :header-rows: 1
   :widths: 22 16 14 10 18 20

   * - Run
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Run time (s)
   * - ``lane_foe``
     - 8,351
     - 1,022
     - 0
     - +1118.4
     - 45
   * - ``lane_slip``
     - 9,741
     - 1,119
     - 0
     - +803.4
     - 62
   * - ``full_xpose_in``
     - 277,546
     - 393,880
     - 512
     - +1001.2
     - 989
   * - ``full_bps``
     - 13,943,792
     - 1,862,027
     - 1,024
     - +304.6
     - 643
   * - ``full_slip``
     - 1,319,324
     - 154,380
     - 0
     - +803.4
     - 955
   * - ``full_foe``
     - 1,181,255
     - 149,188
     - 0
     - +626.0
     - 532

The ``lane_slip`` and ``full_slip`` rows were made on commit a39e817 in the command of the LANES = 8 rows of that commit (Results at LANES = 8), and ``full_slip`` read the ``lane_slip`` abstract of the same command. Its largest process peaked at 0.83 GB. The unit has 72,476 cells of its own, and its 128 lanes hold the rest. On commit 9499492, before the edge bound, ``full_slip`` had 1,317,647 cells and +803.4 ps (655 s, largest process 0.83 GB). The ``full_bps`` row was measured with the lane command copies described above on the RTL of commit 4487dbd with ``make synth SYN_RUNS=full_bps``, which shared the machine with other jobs at a load of about 20 on 8 cores, so its run time is longer than those of the other rows. Its largest process peaked at 0.63 GB of resident memory (``/usr/bin/time -v``).

Both units pass. The worst path of ``full_bps`` starts at a command copy that synthesis merged with the identical valid flop of a pipeline stage, so that one copy drives its 16 lane inputs and two gates of the control. The ``bps`` run at LANES = 8 ends on the same path. The worst slack of ``full_slip`` lies in ``lane_slip``, and its own worst path runs from ``bps_slip_pq`` straight to a data input of a lane abstract, with +816.6 ps. Without the copies, ``full_bps`` failed by -31138.2 ps and ``full_slip`` by -1379.1 ps, because single nets of the command drove 256 to 260 and 128 lane pins with no buffer.

``full_foe`` was run on the same RTL with ``make synth SYN_RUNS=full_foe`` after ``make synth SYN_RUNS=lane_foe``, which gave the ``lane_foe`` figures of the table again. Its largest process peaked at 0.98 GB. The worst path runs from a copied window sum to its weighted term in ``lds_foe_window``.

``full_pll`` failed in synthesis on the RTL of the table (``make synth SYN_RUNS=full_pll`` after ``make synth SYN_RUNS=lane_pll``), because Yosys took the two head phase tables of ``lds_headphase`` (2 x 5,120 bits at LANES = 128) as one memory above ``SYNTH_MEMORY_MAX_BITS`` (6,144 bits). The tables are now held in the 128 instances of ``lds_headphase_lane`` with explicit write enables. ``full_pll`` was run again on commit bb2e681 around the ``lane_pll`` and ``lane_headphase`` abstracts (``make synth SYN_RUNS=full_pll`` with ``NUM_CORES=2``). It now completes and fails timing with a worst setup slack of -7982.5 ps, with 5,969,064 cells and 704,703 um2 in all (217,896 cells and 28,632 um2 of its own), no macros and a run time of 5,517 s beside other jobs. Yosys peaked at 1.65 GB. The worst path runs from the configuration pipeline of ``lds_pll`` to the ``lock_bound`` input of every PLL lane, through one gate that drives 771 pins and one that drives 512 pins with no buffer. The control and configuration inputs of the PLL lanes now come from copies per group of lanes (Lane commands), and ``full_pll`` was not run again with them.

A stream on commit fdc6170, before the slices, the FOE agreement check and the departure check, repeated the lanes that did not change and three units (``make synth SYN_RUNS="lane_foe lane_slip lane_bps full_regs full_mon"`` and then ``SYN_RUNS="full_slip full_bps"``, with ``NUM_CORES=2`` beside other jobs). ``lane_foe`` (8,351 cells, +1118.4 ps), ``lane_slip`` (6,850 cells, +887.0 ps) and ``lane_bps`` (54,410 cells, +473.8 ps) gave the figures of their earlier runs again. ``full_regs`` passes with 9,133 cells, 1,146 um2 and +1099.5 ps, and ``full_mon`` with 15,734 cells, 2,202 um2 and +312.4 ps, on the lds_mon of that commit, which the readback table of the lds_mon chapter has since replaced. ``full_slip`` passed with 937,122 cells and 111,339 um2 in all and a worst setup slack of +879.6 ps. ``full_bps`` was still running when the machine was shut down and has no figure from that commit.

With the copies of the lane control and of C per group of 8 lanes (Lane commands above), ``full_pll`` was run again on commit 402ca84 (``make synth SYN_RUNS="lane_pll lane_headphase full_pll"`` with ``NUM_CORES=2``, 4,299 s for ``full_pll`` beside layout runs and tests). It passes with 6,245,550 cells and 739,582 um2 in all (469,550 cells, 32,409 flops and 59,390 um2 of its own), no macros and a worst setup slack of +369.9 ps, which lies in the lanes. Its own worst path has +461.1 ps and 31 levels, from ``xin_pll_ctl`` to a group copy of C in lds_iqest. That commit holds the median of the departure check but not its restart bound, whose population count of each group was not synthesized at any size.

``full_skew`` and ``full_demap`` read the slice abstracts, so their own logic is the part that spans the lanes. Both were started on commit bb2e681 after ``full_pll`` and were stopped unfinished, so they have no figure. ``full`` needs every unit abstract and was not run.

``full_fsync`` was run around the lane slices with ``make synth SYN_RUNS=full_fsync`` after ``make synth SYN_RUNS=lane_fsync`` on commit 071d9f5 and has no figure. The kernel stopped Yosys for lack of memory after 14 minutes, at 7.3 GB of resident memory, as it began to map the design to gates, while a layout run and other synthesis jobs held most of the 23 GB of the machine. What the unit keeps at LANES = 128 is mostly the candidate chain of 640 stages, the delay lines of the later heads and the coarse history. On that commit the chain added its in-body terms through 3,200 conditional adders for each of the I and Q parts of W and for E, one per term of every pilot period. Commit 3125f0d shares one adder per beat slot between the periods, which leaves 1,920 of each (120 instead of 200 at LANES = 8), and was not synthesized at LANES = 128. The chain of each lane now sits in a head and a body slice, which hold S_MAX/LANES stages and therefore depend on LANES, and these slices were not synthesized at LANES = 128.

``full_xpose_out`` was started around its bank and side table slices with ``make synth SYN_RUNS=full_xpose_out`` on commit 071d9f5 (the transposer RTL of bc90f35). Yosys passed the checks of the elaborated design, where the flat run had stopped, and was still in technology mapping with ABC after an hour at a load of 20 to 35, with its largest process at 1.4 GB, so the run has no figure here. ``full_xpose_in`` was not run again with its bank slices, so its row is the flat run described above.

Layout
------

``make pnr`` takes every unit of the LANES = 8 build through the whole stock OpenROAD flow, from synthesis to the routed and filled block, and times each routed block with extracted parasitics at the slow (``WC``) and fast (``BC``) corners with propagated clocks, the reset pins included. The 8-lane top is about 2.5 million cells, far more than the flow routes on one machine, and ``lds_top`` holds no logic of its own besides the wiring between the units. A unit below about 40,000 cells is laid out whole. A larger unit is laid out unit by unit: its lanes, its slices and the parts named below are laid out as blocks of their own, and the run of the unit places them as macros around the rest of its logic and routes over them. ``PNR_RUNS`` selects runs (for example ``make pnr PNR_RUNS="regs mon"``), and ``PNR_KEEP=1`` continues each named run from the stages it already has. Every run uses ``syn/block/config.mk`` and ``syn/constraints.sdc``, the same files as ``make synth``.

A block that a parent places routes on M2 to M5 and ends its power grid on M5 (``syn/pdn_block.tcl``), whose stripes are its power pins. ``lds_xpose_out_bank`` routes on M2 to M6 with the usual grid and its pins on M6, because on M2 to M5 global routing overflowed at the pins of its four macros, and ``lds_bps_lane``, which holds four such macros as well, does the same. After a block passes, the run writes its abstract view and a timing model of its ports at each corner (the ORFS target ``do-generate_abstract``). The parent leaves the block's module out of its sources, so that synthesis takes the block from its model, times it with the model of the same corner, and joins it to its grid with its M6 stripes (pins on M5) or M7 stripes (pins on M6) in ``syn/pdn_parent.tcl``. A parent fails at once when a block it places has not passed in the same build folder, so the table of ``syn/run_pnr.sh`` lists every block before its parent.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Runs
     - How
   * - lds_regs, lds_mon, lds_xpose_in, lds_slip
     - ``regs``, ``mon``, ``xpose_in``, ``slip``
     - Whole. ``slip`` holds its 8 lanes and ``xpose_in`` its 8 bank slices with their 32 macros. ``lane_slip`` and ``lane_xpose_in`` lay out the lane and the bank slice alone.
   * - lds_xpose_out
     - ``xpose_out`` around ``lane_xpose_out`` and ``lane_xpose_side``
     - 8 bank slices with their four macros each and 8 side table rows as blocks.
   * - lds_foe
     - ``foe`` around ``lane_foe``, ``foe_product``, ``foe_weight`` and ``foe_update``
     - 8 lanes, the 10 head pilot products of lds_foe (``lds_foe_product``), the 4 weighted sums of lds_foe_window (``lds_foe_weight``) and the update with its angles as blocks. The parent holds the rest of lds_foe and lds_foe_window and the NCO. The products and weighted sums do not grow with LANES, so a reduced size would not shrink them.
   * - lds_pll
     - ``pll`` around ``lane_pll``, ``iqest``, ``pll_seed``, ``headphase_pair`` and ``headphase_angle``
     - 16 lanes, the C estimate, the seeds, the 6 pilot pair tests of lds_headphase (``lds_headphase_pair``) and its 2 angle CORDICs (``lds_headphase_angle``) as blocks. The parent holds the rest of lds_pll and lds_headphase and the 8 head phase table lanes, which ``lane_headphase`` lays out alone.
   * - lds_bps
     - ``bps`` around ``lane_bps``
     - 16 lanes with their four register-file macros each as blocks, on a grid. The parent holds the command copies and the valid pipeline of the unit (about 6,000 cells).
   * - lds_skew
     - ``skew`` around ``skew_fir`` and ``skew_lms``
     - 8 FIRs (``lds_skew_fir``) and 4 tap updates (``lds_skew_lms``) as blocks. The parent holds the rest of lds_skew and the tap copies of its 2 slices.
   * - lds_demap
     - ``demap`` around ``lane_demap``
     - Slices at a reduced size of one slot (``LDS_DEMAP_SLOTS=1``, set in ``syn/block/config.mk`` for these two layout runs only), 8 of them at LANES = 8. A slice of four slots has about 115,000 cells. Each slot holds the whole LLR, pilot and EVM logic of the product's slot, and only the valid, scale and blank flops of the slice drive one slot instead of four. The product, ``make synth`` and every test keep slices of four.
   * - lds_fsync
     - ``fsync`` around ``lane_fsync``, ``fsync_chain_head``, ``fsync_chain_body`` and ``fsync_check``
     - 8 hunt lanes, the candidate chain of each lane in a head and a body slice (``lds_fsync_chain_head``, ``lds_fsync_chain_body``) and the 2 checks as blocks. The parent holds the rest of the hunt, lds_fsync_cand, lds_fsync_state and lds_fsync with the 39 register file macros of the delay lines.

Blocks and parents are single modules of the RTL, and the splits above were made for the layout at module boundaries that keep every function and latency of the unit. The head and body chains, the pilot products and the weighted sums carry the registers and values of the code they replace. The pair tests keep the values and the latency of the head phase, but form their products a cycle earlier from the raw samples and register their test results (Head phase in the lds_pll chapter). The tests of their units and the top level give the same results as before.

Constraints
~~~~~~~~~~~

The SDC gives every input and output, the APB ports, ``irq`` and ``rst_n`` included, a maximum delay of 20% and a minimum delay of 2% of the 2.5 ns period, both against ``clk``. The flops of the neighbouring units sit on the same clock tree as the block, so a delay taken from the ideal clock edge would put the launch of every input ahead of the capture flops by the tree latency (100 to 200 ps in lds_regs and lds_mon) and call for a hold buffer on nearly every input bit. After clock tree synthesis, ``syn/cts_repair.tcl`` therefore finds the earliest flop of the unit at each corner and reads the SDC again with every port delay referred to the clock at that flop (``-reference_pin`` with an offset). The flops of a routed block sit behind its clock pin on the block's own clock tree, so in a parent each block pin counts with the delay from that pin to the block's earliest flop at the same corner. The block's own run measures this delay on its routed netlist and writes it to its ``final.txt`` (``earliest_flop_ps_WC`` and ``earliest_flop_ps_BC``), and ``syn/run_pnr.sh`` hands it to the parent. The SDC holds one value of each delay for both corners, so the reference is one clock pin with one offset. Of all clock pins, ``syn/cts_repair.tcl`` takes the one whose offset puts the reference at the earliest flop at one corner and leaves the smallest gap before it at the other, and the run log prints the earliest flop and the reference at each corner. Where the earliest flop lies in a block whose delay to its earliest flop differs between the corners, that gap can reach the difference (68.7 ps for ``lane_xpose_side``, 134.7 ps at the slow corner and 66.0 ps at the fast one). An early reference makes hold at the inputs and setup at the outputs harder and the other two checks easier by the gap. The maximum delays are taken from the late arrival at the reference pin, which lies up to about 10 ps after the early arrival that the offset is measured on. Only pins that launch data count as flops: the write clocks of register-file macros are left out, and a routed block whose model has no clock-to-output arc stops the run. The stock repair of setup and hold then runs on these constraints, and the flow carries them to the routed block. Setup at the inputs is optimistic by the clock skew between the earliest flop and the capturing flop, about 25 ps in lds_regs at the slow corner and within the 50 ps setup uncertainty, and more in a parent, whose blocks have clock trees of their own. Synthesis and the floorplan stage use ideal clocks, so the change leaves every figure of ``make synth`` as it was.

Settings of single runs are keyed by the run name in ``syn/block/config.mk``, each with its reason.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Run
     - Setting
     - Reason
   * - every run
     - ``CORE_UTILIZATION = 30``, ``PLACE_DENSITY = 0.55``
     - Default of the blocks.
   * - ``xpose_in``
     - ``MACRO_PLACE_HALO = 4 4``, ``CORE_UTILIZATION = 45``, ``PLACE_DENSITY = 0.45``, ``PDN_TCL = syn/pdn.tcl``
     - With a halo of 2 um, 40 cells found no legal site among the 32 bank macros in detailed placement. With 6 um at 30% the run placed and passed global routing, and its detailed router passed 17.8 GB in the first fifth of its first pass. A halo of 4 um still leaves 4 um of rows between two macros, and 45% halves the area of rows.
   * - ``slip``
     - ``CORE_UTILIZATION = 60``, ``CORE_ASPECT_RATIO = 3``, ``PLACE_DENSITY = 0.72``, ``PDN_TCL = syn/pdn.tcl``
     - At 30% and at 50% the detailed router passed 11.5 GB in its first pass. A square die at 57% or 65% is too small for the 4,107 pins of the unit. A core three times as tall as it is wide has 15% more edge than a square of the same area, which holds the pins at 60%.
   * - ``lane_bps``, ``lane_xpose_in``, ``lane_xpose_out``, ``xpose_in``, ``xpose_out``, ``fsync``, ``foe``, ``skew``, ``bps``
     - ``HOLD_SLACK_MARGIN = 20``
     - Flops drive the data pins of the macros with no logic between, and the macros ask for 50 ps of hold at both corners. Repaired to zero margin on placement parasitics, the routed ``lane_xpose_out`` missed hold by 6.1 ps and ``lane_bps`` by 16.6 ps at the fast corner.

The memory of the detailed router grows with the core area, not only with the cell count. The platform grid joins the M1 and M2 rails of each row with V1 cuts at minimum pitch along their whole length, about 100 cuts per um2 of rows, and every work tile of the router takes in the rail shapes and cuts of its region. The first pass of ``lane_fsync`` at 30% (6,400 um2 of core, 663,397 V1 cuts) grew from 0.8 GB to 5.4 GB across the core, and its router peaked at 5.9 GB. At 50% ``slip`` has 10,811 um2 of core and 1,160,746 V1 cuts, and its router held 9.6 GB at 70% of the first pass. ``syn/pdn.tcl`` is the platform grid with one V1 cut every 0.54 um of rail, which the M2 rail, tied to the M5 stripes, makes sufficient for the current of a row. On ``lane_headphase`` placed in a core of 1,980 um2 (``CORE_UTILIZATION=3``), it cut the V1 cuts from about 105 to 4 per um2, and the growth of the router's memory over its first pass from 940 MB to 590 MB (peaks of 1.36 GB and 1.01 GB). The large runs therefore take this grid and a higher utilization with a matching placement density.

Pass criteria
~~~~~~~~~~~~~

A run passes when every signal net is routed, the detailed router leaves no violation, no setup or hold slack is negative at either corner, every shape of VDD and VSS joins its grid (OpenROAD ``check_power_grid``), the clock arrival at its earliest flop is known at both corners, its routed netlist passes the reset check below, and, for a block that a parent places, its abstract and both timing models are written. The reset check of a parent compiles the routed netlists of its blocks with its own. Each run leaves its logs, ``status.txt`` (commit, stage reached, wall time, result) and ``final.txt`` (figures of the last stage reached) in ``build/pnr/<run>/``. The command prints one PASS or FAIL line per run and ``scripts/pnr_table.sh`` writes the table of the runs to ``build/pnr/table_<runs>.md``. A figure that a run did not reach is printed as FAIL.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

Every run simulates its routed netlist in Icarus with the ASAP7 cell models, through ``dv/gate/<module>_gate_tb.sv`` and its file list ``dv/gate/<module>_gate_tb.f``. A run without these files fails. Each testbench holds every input but the clock and reset low, and the checker ``dv/gate/lds_gate_check.sv`` starts with every flop unknown, holds reset for four cycles, and releases it between clock edges. The control outputs must be known in the last cycle of reset and in each of the eight cycles after it. The blocks without a reset (``lane_foe``, ``lane_bps``, ``lane_fsync`` and ``lane_xpose_side``) have no control output, and their outputs must be known once the inputs have flushed through them. The testbenches of ``lane_bps``, ``lane_fsync``, ``lane_xpose_side`` and ``lane_headphase`` drive some inputs, as listed below, because with every input low these blocks would never load.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Run
     - Outputs checked
     - Outputs not checked
   * - ``regs``
     - every output
     -
   * - ``mon``
     - every output
     -
   * - ``iqest``
     - every output
     -
   * - ``lane_pll``
     - ``lane_lock``
     - Lane data. The phase and integrator are loaded at the first symbol of every sub-block.
   * - ``lane_slip``
     - side table and statistics outputs
     - ``lane_end_fail`` and ``lane_end_sum``, which every end check writes before lds_slip reads them with its own end valid.
   * - ``lane_foe``
     - ``out_data`` after 16 cycles
     -
   * - ``lane_bps``
     - both outputs after 128 cycles, with every enable of the command high, both rams written at a new row and read at an older one in every cycle, both banks cleared in every cycle, the unwrap restarted every 32 cycles and random symbols
     -
   * - ``xpose_in``
     - buffer select, accept, lane control, tail status, statistics
     - Lane data and tag, read from the buffers under ``xin_pll_ctl.valid``.
   * - ``slip``
     - lane control, side table writes, end valid, statistics
     - Symbols, tag and the end check results, which travel with their valid.
   * - ``xpose_out``
     - valid, sof, eof, statistics
     - Beat index, pilot and erasure flags, symbols and header, loaded with a valid beat.
   * - ``lane_headphase``
     - ``head_phase``, with table 0 written in every cycle and table 1 never written, so that the output is known only while the reset table select points at table 0
     -
   * - ``lane_fsync``
     - every output after 4 cycles, with every beat valid
     -
   * - ``lane_xpose_in``, ``lane_xpose_out``
     - ``port_we``, ``port_re``
     - ``read_data``, which comes from the macros and is read only after a write.
   * - ``lane_xpose_side``
     - both rows and both clean flags after 32 cycles, in which one segment is written in every cycle from the release of reset, alternating between the buffers
     -

The bank updates of the ``lane_bps`` testbench step through add only, drop only, both and neither. In the netlist the next value of some running-sum bits reconverges on the old sum, and under a clear Icarus resolves an unknown old bit for only one of the two new values. With every add and drop flag held high and zero symbols, 96 of the 768 sum bits of the routed netlist of commit bc71828 stay unknown and the outputs with them, although the clear sets those bits in the logic.

Flops without reset
~~~~~~~~~~~~~~~~~~~

Control state is reset. ``lock_count_q`` and ``lock_q`` of ``lds_pll_lane`` decide the erasure flags of a superframe and are reset, so the lane has its own ``rst_n``. The other ``always_ff`` blocks without reset in ``rtl/`` were read for registers that decide a valid, flag, ``pready``, ``irq`` or status. Each falls in one of the groups below, so that it is written before any output depends on it.

- Pipeline registers written in every cycle, such as the gates and ages of ``lds_foe_update`` and the ``load_q`` copies of ``lds_bps``, hold known values a few cycles after the first clock edge in reset and are read only under a reset valid.
- Registers loaded with their valid and read only under the reset valid that follows them, such as the block steps of ``lds_iqest`` (applied under ``step_valid_q``), the flag pipelines of ``lds_skew`` and ``lds_demap``, the pilot and erasure flags of the output stage of ``lds_xpose_out``, and the end check results of ``lds_slip_lane``.
- Tables written while a superframe is written and read only while it is read out, such as the side table, ``clean_q``, ``end_fail_q`` and ``held_q`` of ``lds_xpose_out``, the tags of ``lds_xpose_in`` and the head phase tables of ``lds_headphase``.
- Lane datapaths that stand still until their command enables them, such as ``lds_bps_lane``.

The groups rest on reading the RTL. Only the blocks laid out here are checked in simulation from unknown state, mostly with low inputs. The head phase tables and the side table are checked only in that they become known once written, and the read of a stale entry by the unit around them is not checked this way.

Results
~~~~~~~

The table gives the last run of each block and the commit of the RTL it read. The runs were made with ``make pnr PNR_RUNS=<runs>`` and ``NUM_CORES`` of 2 to 4, beside synthesis and tests at a load of 10 to 55 on 8 cores, so the wall times are long. The flat runs of the table pass. ``lane_bps`` is the flat run of commit cf025ba, and ``make pnr`` now lays the lane out as a block of ``bps`` on M2 to M6 instead. The block runs and parents of the unit-by-unit layout, and the parents that do not pass yet, are listed with their figures in the README (Synthesis and layout). The figures of a run that stopped before the final stage are those of the last stage it reached.

.. list-table::
   :header-rows: 1
   :widths: 11 6 8 7 8 13 11 6 7 7 6 8

   * - Run
     - Result
     - Stage reached
     - Cells
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Unrouted nets
     - Router violations
     - Reset check
     - Wall time (min)
     - Commit
   * - ``iqest``
     - PASS
     - 6_final
     - 11,178
     - 1,369.8
     - +600.4 / +1325.9
     - +42.7 / +38.0
     - 0
     - 0
     - pass
     - 55
     - e74e99f
   * - ``lane_foe``
     - PASS
     - 6_final
     - 8,109
     - 1,012.2
     - +849.1 / +1438.8
     - +40.5 / +36.4
     - 0
     - 0
     - pass
     - 45
     - 78e178d
   * - ``lane_slip``
     - PASS
     - 6_final
     - 9,636
     - 1,122.1
     - +485.3 / +1258.6
     - +52.8 / +37.2
     - 0
     - 0
     - pass
     - 17
     - cf025ba
   * - ``regs``
     - PASS
     - 6_final
     - 10,085
     - 1,245.7
     - +662.4 / +1206.3
     - +39.3 / +31.1
     - 0
     - 0
     - pass
     - 32
     - 78e178d
   * - ``lane_pll``
     - PASS
     - 6_final
     - 21,687
     - 2,591.2
     - +282.9 / +1187.5
     - +41.5 / +39.8
     - 0
     - 0
     - pass
     - 44
     - a761f5d
   * - ``mon``
     - PASS
     - 6_final
     - 16,961
     - 2,353.8
     - +630.7 / +1054.5
     - +30.3 / +31.9
     - 0
     - 0
     - pass
     - 27
     - 78e178d
   * - ``lane_headphase``
     - PASS
     - 6_final
     - 431
     - 59.5
     - +1595.8 / +1792.5
     - +26.8 / +37.1
     - 0
     - 0
     - pass
     - 6
     - 40bf21e
   * - ``lane_xpose_in``
     - PASS
     - 6_final
     - 723
     - 2,889.4
     - +1404.7 / +1615.1
     - +15.9 / +15.4
     - 0
     - 0
     - pass
     - 29
     - 40bf21e
   * - ``lane_xpose_side``
     - PASS
     - 6_final
     - 1,067
     - 152.2
     - +1519.9 / +1760.6
     - +102.2 / +51.6
     - 0
     - 0
     - pass
     - 24
     - 40bf21e
   * - ``lane_fsync``
     - PASS
     - 6_final
     - 17,437
     - 2,001.6
     - +181.1 / +872.6
     - +86.0 / +50.4
     - 0
     - 0
     - pass
     - 16
     - bedb439
   * - ``lane_xpose_out``
     - PASS
     - 6_final
     - 1,796
     - 5,805.3
     - +1388.2 / +1609.3
     - +34.4 / +17.0
     - 0
     - 0
     - pass
     - 26
     - cd685c7
   * - ``xpose_in``
     - PASS
     - 6_final
     - 29,715
     - 26,185.5
     - +722.1 / +1124.7
     - +63.3 / +17.1
     - 0
     - 0
     - pass
     - 94
     - a761f5d
   * - ``slip``
     - PASS
     - 6_final
     - 76,532
     - 9,209.2
     - +539.0 / +1284.6
     - +47.6 / +18.9
     - 0
     - 0
     - pass
     - 102
     - a39e817
   * - ``lane_bps``
     - PASS
     - 6_final
     - 53,223
     - 7,352.3
     - +283.0 / +1135.9
     - +63.4 / +1.6
     - 0
     - 0
     - pass
     - 60
     - cf025ba

The ``lane_xpose_out`` row was made on commit cd685c7 with ``make pnr PNR_RUNS="lane_slip lane_xpose_out lane_fsync" NUM_CORES=2``, and the rows of commit a761f5d with ``make pnr PNR_RUNS=xpose_in NUM_CORES=2`` and ``make pnr PNR_RUNS=lane_pll NUM_CORES=2``, each beside other layout runs, synthesis and tests. Their router peaks were 4.1 GB (``lane_xpose_out``) and 7.0 GB (``lane_pll``).

The ``lane_slip`` row reads commit cf025ba, whose ``lds_slip_lane`` is that of commit a39e817 (``make pnr PNR_RUNS=lane_slip NUM_CORES=2``, 17 min beside the layout of ``slip`` and other jobs). Its detailed router left 2,557 violations after the first pass and none after the repair passes, at a peak of 3.6 GB. The worst setup path at the slow corner runs from ``ctl_lane_cmd`` through 22 levels into the distance stage. On commit 6e4d5ee the lane had passed with 9,819 cells and +567.5 / +1316.9 ps of setup slack (25 min, largest process 3.8 GB), and on commit ef2edff with +558.0 / +1324.4 ps.

``lane_xpose_out`` passes hold at the fast corner with +17.0 ps, with the hold repair margin of 20 ps of the runs with macros (Settings of single runs). Repaired to zero margin on placement parasitics, it had missed hold by 6.1 ps at the fast corner on commit c46b1f8, from a bank port flop to a data pin of a macro, whose hold time is 50 ps at both corners.

``slip`` passes on commit a39e817 with the settings of its row in Settings of single runs (60%, a core three times as tall as wide and the thinned rail vias). It was run with ``make pnr PNR_RUNS=slip NUM_CORES=4`` beside synthesis, a CI run and other layout runs, and took 102 minutes. The die holds the 4,235 pins of the present unit, and global routing has no overflow. The detailed router left 18,978 violations after its first pass and none after the repair passes. The routing step took 65 minutes, 55 of them in the detailed router, whose peak was 14.2 GB. On commit cd685c7, before the QPSK pass margin and side sum, the 64-QAM drift rule, the ranked reference and the edge bound, which take the unit from 49,974 to 76,216 cells in synthesis, the router had ended with no violation after 87 minutes at a peak of 10.0 GB. The worst setup path at the slow corner runs from ``bps_slip_tag`` through 25 levels into the distance stage of a lane. Earlier runs at 30% and 50% on the dense grid passed 11.5 GB in the first pass of the router, and at 57% and 65% in a square die the flow stopped in pin placement.

Three layouts of ``slip`` on earlier RTL have no result. On commit ef2edff the run reached the second repair pass of the detailed router with 2,279 violations at 12.3 GB, and stopped when the process that had started it ended. On commit bc71828, whose RTL is that of 6e4d5ee (``make pnr PNR_RUNS=slip NUM_CORES=4``), the run was stopped in the first pass of the detailed router, and on commit 9499492 in global routing. Each of these two was stopped to free memory for another layout run, because the RTL of lds_slip had moved on.

``lane_bps`` passes on commit cf025ba, whose lane RTL is that of the present commit, with the hold repair margin of 20 ps (``make pnr PNR_RUNS=lane_bps NUM_CORES=4``, 60 minutes beside other jobs). Its detailed router left 12,448 violations after the first pass and none after six repair passes, 35 minutes in, at a peak of 16.5 GB. The worst setup path at the slow corner runs from ``ctl_lane_cmd`` through 29 levels to ``best_s6`` with +283.0 ps. Hold at the fast corner passes with +1.6 ps on a path from a flop of the distance stage (``dist_s4``) straight to a data pin of the window macro, whose hold time is 50 ps, so routing takes up nearly all of the 20 ps margin that was repaired on placement parasitics. The reset check of the run passes with the present testbench, which repeats the lane command field for field.

The run before it, on commit bc71828 with the same lane RTL and no margin (``make pnr PNR_RUNS=lane_bps NUM_CORES=4``, 71 minutes), routed every net with no router violation and missed hold by 16.6 ps at the fast corner on the same kind of path into the window macro, as ``lane_xpose_out`` had before the margin. Its reset check failed because Icarus could not read ``lds_bps_pkg``, and its routed netlist passes the present testbench with the Icarus command of ``syn/run_pnr.sh`` run by hand. Its router peaked at 16.5 GB. A first run of that commit with ``NUM_CORES=2`` had been stopped in the second pass of the detailed router, with 12,307 violations after the first pass and the router at 12.9 GB, to leave memory for a layout of ``slip``, and was started again with four threads.

``xpose_out`` has no routed layout. On commit a761f5d it was stopped in global placement to leave memory for a CI run. On commit f3ed47a it was run with the settings of ``xpose_in`` (``make pnr PNR_RUNS=xpose_out NUM_CORES=2``) beside synthesis, a smaller layout run and tests. It passed placement, clock tree synthesis and global routing with no overflow, with 88,298 instances and 53,463 um2 (44,943 um2 in the 32 bank macros) at 47% utilization and a worst setup slack of +762.7 ps and hold slack of +19.8 ps at the flow's own corner after global routing. The detailed router ended its first pass after 57 minutes with 16,633 violations and 15.8 GB, and the run was stopped 7 minutes into the first repair pass at a peak of 16.2 GB, 102 minutes after its start. It therefore has no figure at the final stage and no reset check, and its router held more memory than that of ``xpose_in`` (11.0 GB) with the same settings. The testbenches of ``dv/gate`` were also run by hand on the synthesized netlists (``1_2_yosys.v`` of the flow) of ``regs``, ``mon``, ``xpose_in``, ``lane_pll``, ``lane_slip``, ``iqest``, ``lane_foe``, ``lane_xpose_out`` and ``lane_fsync``, and all pass, which shows that they run against a netlist and does not replace the check of a routed block. Those runs were made while the checker ran a 2 ns clock and released reset and sampled the outputs at the clock edge, because its half period was held in a ``time`` constant, and they have not been repeated with the 2.5 ns clock and the sampling a quarter period after the edge. The reset checks inside the layout runs made before commit aebf1c3 ran with that checker too, which holds for every row of the table but ``lane_slip`` and ``lane_bps``. Of those, the routed netlist of ``slip`` was checked again by hand with the present checker and passes, and the others were not. The testbench of ``lane_bps`` passes on the routed netlist of ``lds_bps_lane`` from commit bc71828, whose lane RTL is that of the present commit, and on the synthesized netlist of the present commit (``make synth SYN_RUNS=lane_bps NUM_CORES=2``), with the Icarus command of ``syn/run_pnr.sh`` run by hand. That of ``xpose_out`` has not run against any netlist.
