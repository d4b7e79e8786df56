Synthesis and timing
====================

``make synth`` synthesizes the design with the stock OpenROAD flow on ASAP7 and times it at the slow corner (``CORNER = WC``) with the 2.5 ns clock of ``syn/constraints.sdc``. Every run stops after the floorplan, where the flow has sized and swapped cells but placed nothing. Timing at that stage has no wire parasitics, and the reset net is not yet buffered, so only data pins are timed.

Hierarchy
---------

The PLL and BPS lanes do not depend on LANES, and at LANES = 8 the design already holds 32 of them, so each lane type is synthesized once on its own. Its run writes a timing model of its ports (OpenSTA ``write_timing_model``) and an abstract LEF, and every run that contains the lane reads the lane as a macro through these two files. A parent run therefore times every path into and out of a lane against the lane's own input setup and clock-to-output delays, and the lane run times the paths inside the lane.

The full-size design (LANES = 128) is built the same way with one more level. Each unit is synthesized at LANES = 128 around the lane abstracts and is itself abstracted, and ``lds_top`` is then synthesized around the unit abstracts. The top run times the paths between units. The cells, area and macros of a run include those of every abstracted block, taken from the block's own run and multiplied by its instance count. The worst setup slack of a run is the lower of its own and that of every abstracted block.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Command
     - Build
     - Runs
   * - ``make synth``
     - LANES = 8
     - ``lane_pll``, ``lane_bps``, the twelve units, and ``top_l8`` (``lds_top`` around the lane abstracts)
   * - ``make synth SYN_RUNS=top_l8_units``
     - LANES = 8
     - ``lds_top`` around the unit abstracts of an earlier ``make synth``, which times the paths between units in minutes
   * - ``make synth SYN_RUNS=full``
     - LANES = 128
     - ``lane_pll``, ``lane_bps``, the units with the prefix ``full_`` (``lds_iqest`` inside ``full_pll``), and ``full`` (``lds_top`` around the unit abstracts)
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
   * - ``lds_demap`` data delay
     - 49,152
     - Eight beats of 6,144 bits. A 1R1W RAM of that shape would take 134 macros at a quarter of their depth.
   * - ``lds_demap`` flags delay
     - 6,766
     - Seventeen stages of 398 bits, each advanced by its own valid bit.
   * - ``lds_xpose_in`` superframe tags
     - 5,268
     - Each buffer's tag is read whole at the first lane beat.
   * - ``lds_headphase`` head phase tables
     - 10,240
     - Both tables hold one phase per lane, and a table is read for every lane in the same beat.
   * - ``lds_xpose_out`` side table
     - 24,576
     - A segment is written across every lane in one beat and a lane's row is read in another. The single-port macros have no write mask, so a RAM would need a read-modify-write of each row.
