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

The candidate search of ``lds_fsync`` and the barrel rotators and banks of both transposers each span every lane in one module, so these units are synthesized whole.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Command
     - Build
     - Runs
   * - ``make synth``
     - LANES = 8
     - ``lane_pll``, ``lane_bps``, ``lane_headphase``, ``lane_skew``, ``lane_demap``, the twelve units, and ``top_l8`` (``lds_top`` around the lane and slice abstracts)
   * - ``make synth SYN_RUNS=top_l8_units``
     - LANES = 8
     - ``lds_top`` around the unit abstracts of an earlier ``make synth``, which times the paths between units in minutes
   * - ``make synth SYN_RUNS=full``
     - LANES = 128
     - ``lane_pll``, ``lane_bps``, ``lane_foe``, ``lane_slip``, ``lane_headphase``, ``lane_skew``, ``lane_demap``, the units with the prefix ``full_`` (``lds_iqest`` inside ``full_pll``), and ``full`` (``lds_top`` around the unit abstracts)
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
     - 48,640
     - Pilots of sub-block 0 are added at most stages, so every stage is read and written every beat. The later heads wait in three ``lds_delay_line`` instances, which are RAM at LANES = 8 (30, 30 and 62 words of 608 bits) and flops at LANES = 128 (1, 1 and 3 beats).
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
   * - ``lds_xpose_out`` side table
     - 24,576
     - A segment is written across every lane in one beat and a lane's row is read in another. The single-port macros have no write mask, so a RAM would need a read-modify-write of each row.

Transposer bank ports
---------------------

Both transposers reach their banks through ``lds_xpose_banks``, whose chip enable, write enable and address flops drive the macro pins with no logic between. Many of these flops hold the same value in every bank. The enables are common to all banks of a buffer, and the low address bits (the symbol index above the lane bits) are common on writes and on reads. Synthesis merges identical flops, and at LANES = 128 a merged flop drives the pins of 256 macros without a buffer, because the floorplan stage inserts none. Each bank therefore keeps its own port flops in its own ``always_ff`` blocks marked ``keep``. Yosys leaves cells with ``keep`` apart, but it still merges identical bits of one register, so the copies must sit in separate blocks.

Lane commands
-------------

``lds_bps`` and ``lds_slip`` each form one command for all their lanes. The command leaves registers with one copy per group of lanes, 8 lanes (16 lane instances) in ``lds_bps`` and 16 lanes in ``lds_slip``, so at LANES = 128 there are 16 and 8 copies. Every copy sits in its own ``always_ff`` blocks marked ``keep``, as the transposer bank ports do. A copy is loaded from the command of the next cycle, which each unit forms from the next state of its own control and from the next-cycle ports of the unit before it, so the lanes see the same command in the same cycle as before. The unit chapters give the details.

Results at LANES = 8
--------------------

The table lists every run of ``make synth`` on commit 7c06648, with these exceptions. ``lane_pll``, ``fsync``, ``foe``, ``pll``, ``slip``, ``xpose_out`` and ``mon`` were repeated on commit 6d27a61, which holds the recovery changes of the lock detector, the guard segments, the mixed FOE word, the verify with one miss and the lane command copies (``make synth SYN_RUNS=fsync`` and ``make synth SYN_RUNS="lane_pll slip lane_slip xpose_out mon pll foe"``, two streams side by side with other jobs, so their run times are not given). After that commit the acquisition reference and the agreement check of ``lds_foe_update`` and the restart of a lost lane in ``lds_pll_seed`` changed and were not synthesized again. ``bps`` was repeated with the lane command copies (``make synth SYN_RUNS=bps`` on commit 4487dbd). ``demap`` and ``top_l8_units`` were run on commit 1d12c96 before the change to the transposer bank ports and were not repeated. The files of lds_demap did not change since apart from the shared package and the pilot generator, whose old and new forms were proven equivalent with Yosys. Cells, area and macros include every abstracted block, and the slack is the worst setup slack at the slow corner. The run time covers synthesis, the floorplan and the timing report of the run, and not the writing of its abstract. ``iqest`` is the estimator on its own, and ``pll`` contains it again.

The ``pll``, ``skew`` and ``demap`` rows were measured before the head phase tables, the skew FIRs and the demap datapath moved into their slices, and these units were not synthesized again around the slice abstracts. The slice runs ``lane_headphase`` and ``lane_skew`` were made on commit bb2e681 (``make synth SYN_RUNS="lane_pll lane_headphase lane_skew lane_demap pll skew demap"`` with ``NUM_CORES=2``, stopped after ``lane_skew``), beside other jobs at a load of about 35 on 8 cores, so the run time of ``lane_skew`` is long. That stream also repeated ``lane_pll`` with the figures of the table, and its largest process peaked at 1.06 GB (``/usr/bin/time -v``). ``lane_demap`` was run on the same commit as a stream of its own (``make synth SYN_RUNS=lane_demap``) beside that one. The worst path of ``lane_skew`` runs from a window input through a product and the first pair sum of a FIR, and that of ``lane_demap`` from a slot error to its square in the EVM terms. The largest process of the ``lane_demap`` stream peaked at 0.90 GB.

.. list-table::
   :header-rows: 1
   :widths: 22 16 14 10 18 20

   * - Run
     - Cells
     - Area (um2)
     - Macros
     - Slack (ps)
     - Run time (s)
   * - ``lane_pll``
     - 22,291
     - 2,614
     - 0
     - +438.3
     - -
   * - ``lane_bps``
     - 54,410
     - 7,264
     - 4
     - +473.8
     - 621
   * - ``lane_headphase``
     - 349
     - 54
     - 0
     - +1718.0
     - 197
   * - ``lane_skew``
     - 123,876
     - 14,951
     - 0
     - +412.6
     - 2,920
   * - ``lane_demap``
     - 114,840
     - 13,687
     - 0
     - +803.6
     - 3,917
   * - ``regs``
     - 9,165
     - 1,143
     - 0
     - +1074.6
     - 33
   * - ``fsync``
     - 403,087
     - 61,822
     - 30
     - +264.0
     - -
   * - ``foe``
     - 161,808
     - 20,536
     - 0
     - +498.7
     - -
   * - ``xpose_in``
     - 21,513
     - 25,384
     - 32
     - +1041.9
     - 42
   * - ``pll``
     - 406,315
     - 48,192
     - 0
     - +438.3
     - -
   * - ``iqest``
     - 12,047
     - 1,430
     - 0
     - +1006.4
     - 48
   * - ``bps``
     - 876,470
     - 117,134
     - 64
     - +304.6
     - 34
   * - ``slip``
     - 44,520
     - 5,460
     - 0
     - +950.2
     - -
   * - ``xpose_out``
     - 48,591
     - 50,973
     - 32
     - +1472.2
     - -
   * - ``skew``
     - 295,691
     - 36,275
     - 0
     - +786.6
     - 1940
   * - ``demap``
     - 248,757
     - 30,076
     - 0
     - +771.6
     - 2,175
   * - ``mon``
     - 15,148
     - 2,136
     - 0
     - +350.0
     - -
   * - ``top_l8_units``
     - 2,478,358
     - 392,729
     - 158
     - +285.6
     - 38

Results at LANES = 128
----------------------

The full-size runs below were made with the transposer bank ports described above and the loop limit of ``syn/common.mk``. The lane runs do not depend on LANES. ``lane_pll`` and ``lane_bps`` are the runs of the table above.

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
     - 6,850
     - 794
     - 0
     - +887.0
     - -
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
     - 821,852
     - 99,048
     - 0
     - +845.3
     - 1,654
   * - ``full_foe``
     - 1,181,255
     - 149,188
     - 0
     - +626.0
     - 532

The ``lane_slip``, ``full_bps`` and ``full_slip`` rows were measured with the lane command copies described above, ``lane_slip`` on commit 6d27a61 with the weak-pilot guard of the slip chapter (the ``full_slip`` run read the abstract of the lane before that rule, 5,961 cells and +845.9 ps on commit 4c17473) and the two units on the RTL of commit 4487dbd with ``make synth SYN_RUNS=full_bps`` and ``make synth SYN_RUNS=full_slip``. Those runs shared the machine with other jobs at a load of about 20 on 8 cores, so their run times are longer than those of the other rows. The largest process of ``full_bps`` peaked at 0.63 GB of resident memory and that of ``full_slip`` at 0.85 GB (``/usr/bin/time -v``).

Both units pass. The worst path of ``full_bps`` starts at a command copy that synthesis merged with the identical valid flop of a pipeline stage, so that one copy drives its 16 lane inputs and two gates of the control. The ``bps`` run at LANES = 8 ends on the same path. The worst path of ``full_slip`` is a data input of a lane abstract. Without the copies, ``full_bps`` failed by -31138.2 ps and ``full_slip`` by -1379.1 ps, because single nets of the command drove 256 to 260 and 128 lane pins with no buffer.

``full_foe`` was run on the same RTL with ``make synth SYN_RUNS=full_foe`` after ``make synth SYN_RUNS=lane_foe``, which gave the ``lane_foe`` figures of the table again. Its largest process peaked at 0.98 GB. The worst path runs from a copied window sum to its weighted term in ``lds_foe_window``.

``full_pll`` failed in synthesis on the RTL of the table (``make synth SYN_RUNS=full_pll`` after ``make synth SYN_RUNS=lane_pll``), because Yosys took the two head phase tables of ``lds_headphase`` (2 x 5,120 bits at LANES = 128) as one memory above ``SYNTH_MEMORY_MAX_BITS`` (6,144 bits). The tables are now held in the 128 instances of ``lds_headphase_lane`` with explicit write enables. ``full_pll`` was run again on commit bb2e681 around the ``lane_pll`` and ``lane_headphase`` abstracts (``make synth SYN_RUNS=full_pll`` with ``NUM_CORES=2``). It now completes and fails timing with a worst setup slack of -7982.5 ps, with 5,969,064 cells and 704,703 um2 in all (217,896 cells and 28,632 um2 of its own), no macros and a run time of 5,517 s beside other jobs. Yosys peaked at 1.65 GB. The worst path runs from the configuration pipeline of ``lds_pll`` to the ``lock_bound`` input of every PLL lane, through one gate that drives 771 pins and one that drives 512 pins with no buffer. The control and configuration inputs of the PLL lanes need copies per group of lanes, as the lane commands of ``lds_bps`` and ``lds_slip`` have, and that change was not made.

``full_regs`` (+1099.5 ps) and ``full_mon`` (+596.0 ps) passed in an earlier run on older RTL and were not repeated. ``full_fsync`` was not started, because at LANES = 8 it already takes 31 minutes and its logic grows with LANES. ``full_skew`` and ``full_demap`` now read the slice abstracts, so their own logic is the part that spans the lanes, and they have no figure yet. ``full_xpose_out`` was started again on the same RTL and stopped after 26 minutes, while Yosys was still checking the elaborated design, so it has no figure. ``full`` needs every unit abstract and was not run.

Layout
------

``make pnr`` takes units of the LANES = 8 build through the whole stock OpenROAD flow, from synthesis to the routed and filled block. The 8-lane top is about 2.5 million cells, far more than the flow routes on one machine, so the units below about 40,000 cells are laid out one by one: ``lds_pll_lane``, ``lds_regs``, ``lds_mon``, ``lds_iqest``, ``lds_xpose_in`` and ``lds_slip``. ``PNR_RUNS`` selects some of them (for example ``make pnr PNR_RUNS="regs mon"``). Every run uses ``syn/block/config.mk`` and ``syn/constraints.sdc``, the same files as ``make synth``, with a core utilization of 30% and a placement density of 0.55. The SDC gives every data input and output a maximum delay of 20% and a minimum delay of 2% of the 2.5 ns period.

The routed block is timed at the slow (``WC``) and fast (``BC``) corners with propagated clocks and the parasitics extracted from the routing, and the reset pins are timed as well. A run passes when every signal net is routed, the detailed router leaves no violation, and no setup or hold slack is negative at either corner. The ``lds_regs`` run also simulates its routed netlist in Icarus with the ASAP7 cell models (``dv/gate/lds_regs_gate_tb.sv``). The flops start unknown, every input but the clock and reset is held low, and every output must be known in the last cycle of reset and in each of the eight cycles after it. Each run leaves its logs and ``final.txt`` in ``build/pnr/<run>/`` and one row in ``build/pnr/report_<runs>.txt``.

The clock tree delays the capture clock by more than the 50 ps minimum input delay, so every input bit that goes straight into a flop needs a hold buffer. ``lds_mon`` has 1,155 such endpoints and reached the stock limit of hold buffers (20% of the instances) after 3,297 buffers, with hold still failing by 117 ps. The repair after clock tree synthesis therefore runs from ``syn/cts_repair.tcl`` with a limit of 50%. The ``lane_pll``, ``regs`` and ``iqest`` figures below were taken before this change, and those runs stayed below the stock limit.

The figures below were measured with the transposer bank ports described above. Every run listed routed all its nets and ended with no router violation.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 14 14 14 16

   * - Run
     - Cells
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Run time (min)
   * - ``lane_pll``
     - 21,953
     - +374.6
     - +33.0
     - +1249.0
     - +22.7
     - 30
   * - ``regs``
     - 10,482
     - +496.9
     - +18.3
     - +1207.7
     - +21.2
     - 18
   * - ``iqest``
     - 12,250
     - +844.9
     - +31.9
     - +1456.5
     - +27.7
     - 19

``mon`` fails. With the larger limit its hold repair closes with 6,981 buffers (22.5% more cell area), and global routing then stops with 1,588 overflows on an average use of 18% of the routing resources, so the failure is local congestion. A lower layer adjustment or core utilization for this block was not tried. ``xpose_in`` fails in detailed placement, where 40 cells find no legal site among its 32 macros, and the macro placement was not tuned. The ``slip`` run was stopped before it finished, and ``lane_bps`` (54,479 cells) and the larger units were not laid out.
