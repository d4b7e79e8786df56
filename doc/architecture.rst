Architecture
============

The block is one clock domain. Natural-order beats of LANES symbols per polarization enter lds_fsync, which finds the superframe, aligns it to lane 0 and checks every sub-block head. lds_foe removes the coarse frequency offset. lds_xpose_in writes each superframe into one of two buffers and reads it back in lane order, so that lane k carries sub-block k at one symbol per clock. The lane pipeline (lds_pll with lds_iqest, lds_bps, lds_slip) has one fixed latency and never stalls. lds_xpose_out turns the lane results back into natural order and applies the slip corrections and erasures on readout. lds_skew and lds_demap work in natural order and drive the output stream. lds_regs and lds_mon hold the registers, counters and interrupt.

Units and their boundaries
--------------------------

Every boundary is a packed struct of ``lds_pkg``. Signals are named source, destination and meaning.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Unit
     - Takes
     - Gives
   * - lds_regs
     - APB4, the superframe-start pulse and lock state of fsync, the monitor counters
     - active configuration, the configuration stamped on a starting superframe, ``irq``
   * - lds_mon
     - the statistics structs of every unit
     - counters, accumulators, sticky events and readback for lds_regs
   * - lds_fsync
     - ``s_axis``, active and stamp configuration
     - aligned natural-order stream (``nat_t``) with the sub-block check results and LFSR states, the superframe header (``sf_hdr_t``), hit, lock and abandon
   * - lds_foe
     - the fsync stream
     - de-rotated stream with the FOE change in the header, and the raw head tap (``head_tap_t``) for the head-phase estimator
   * - lds_xpose_in
     - the de-rotated stream
     - lane-order data (``lane_ctl_t``, ``beat_t``) and the superframe tag (``sf_tag_t``), the accept pulse and the next buffer
   * - lds_pll
     - lane data, head tap, tag
     - p' and q' per lane and polarization (``lanes_pq_t``), C readback
   * - lds_bps
     - p' and q'
     - p'' and q''
   * - lds_slip
     - p'' and q''
     - the same, delayed, and side-table writes (``side_wr_t``)
   * - lds_xpose_out
     - lane results and side-table writes
     - corrected natural-order stream (``out_t``) with pilot and erasure flags
   * - lds_skew
     - the corrected stream
     - the equalized stream
   * - lds_demap
     - the equalized stream
     - ``m_axis``

Configuration travels with the data. A superframe's configuration is stamped by fsync at its start, held in the header and then in the tag of the transposer buffer, and every unit reads the configuration of the superframe it is working on.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Product (LANES = 128)
     - Layout build (LANES = 8)
   * - xpose_in
     - 2 x 128 banks of 512 x 40
     - 2 x 8 banks of 512 x 40
   * - xpose_out
     - 2 x 128 banks of 512 x 96
     - 2 x 8 banks of 512 x 96
   * - BPS window
     - 256 lanes of 48 rows of B distances, 1R1W
     - 16 lanes
   * - BPS delay of p' and q'
     - 256 lanes
     - 16 lanes
   * - fsync hunt candidates between the later heads
     - flops (1, 1 and 3 beats of 9,728 bits)
     - 1R1W, 30, 30 and 62 x 608

Every array above 4,096 bits that is read one word at a time goes through ``lds_ram_sp`` or ``lds_ram_1r1w``, which map to the ASAP7 fakeram (single port, no write mask) and fakeregfile (1R1W) macros under synthesis. The wider arrays that stay in flops are listed with their reasons in ``doc/synthesis.rst``.
