lds_mon
=======

lds_mon collects the statistics of every unit. One input stage registers, per cycle, the increment of each counter and accumulator, the event vector for the sticky status bits, the current C and skew taps, and the snapshot request from lds_regs. Behind it sit the live counters and their snapshot registers. Software reads only the snapshot registers, so a set of values read after one SNAPSHOT write always belongs to one period.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset.
   * - ``fsync_mon_stat``
     - in
     - fsync_stat_t
     - Lock and head-check pulses.
   * - ``foe_mon_stat``
     - in
     - foe_stat_t
     - Out-of-range level.
   * - ``xin_mon_stat``
     - in
     - xin_stat_t
     - Written, dropped and abandoned superframes.
   * - ``pll_mon_stat``
     - in
     - pll_stat_t
     - Squared phase error and symbol count per superframe.
   * - ``iq_mon_stat``
     - in
     - iq_stat_t
     - Current C and saturation pulses.
   * - ``slip_mon_stat``
     - in
     - slip_stat_t
     - Slip, pilot failure and erased-segment counts per cycle.
   * - ``xout_mon_stat``
     - in
     - xout_stat_t
     - Failed end checks of the last lane per polarization.
   * - ``skew_mon_stat``
     - in
     - skew_stat_t
     - Current taps and saturation pulses.
   * - ``demap_mon_stat``
     - in
     - demap_stat_t
     - EVM sums, pilot bit errors and clip counts per beat.
   * - ``demap_mon_sf_out``
     - in
     - logic
     - The last beat of a superframe left ``m_axis``.
   * - ``regs_mon_snapshot``
     - in
     - logic
     - SNAPSHOT write in its access phase.
   * - ``regs_mon_word``
     - in
     - [5:0]
     - Word index within 0x100 to 0x1FC.
   * - ``mon_regs_event``
     - out
     - [9:0]
     - Set pulses of IRQ_STATUS bits 0 to 9.
   * - ``mon_regs_rdata``
     - out
     - [31:0]
     - Read data of the word at ``regs_mon_word``, zero outside C_READ, TAP_READ and the counters.

The fields ``fsync_mon_stat.state`` and ``reacquired``, ``foe_mon_stat.word`` and ``update``, ``iq_mon_stat.update`` and ``demap_mon_stat.noise_var`` have no counter and are not used.

No counter shows the superframes that the miss count of lds_xpose_out erases whole. Their head misses are counted in SB_MISS, but their slots do not reach SEG_ERASED.

Counters
--------

Every counter is 32 bits wide and every accumulator 48 bits. All are unsigned, start at zero after reset and saturate at their maximum. An accumulator takes two words, the low 32 bits at the lower address and bits 47:32 in bits 15:0 of the next word. Each counter adds, every cycle, the increment listed below (one for a pulse, the value for a count). A value of a stat port in cycle t is added at the end of cycle t + 1.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Increment per cycle
   * - 0x180
     - SF_WRITTEN
     - ``xin_mon_stat.sf_written``
   * - 0x184
     - SF_DROPPED
     - ``xin_mon_stat.sf_dropped``
   * - 0x188
     - SF_ABANDONED
     - ``xin_mon_stat.sf_abandoned``
   * - 0x18C
     - SF_OUT
     - ``demap_mon_sf_out``
   * - 0x190
     - LOCK_GAINED
     - ``fsync_mon_stat.lock_gained``
   * - 0x194
     - LOCK_LOST
     - ``fsync_mon_stat.lock_lost``
   * - 0x198
     - SB_MISS
     - ``fsync_mon_stat.sb_miss``
   * - 0x19C
     - EVM_SF
     - ``demap_mon_stat.sf_done``
   * - 0x1A0
     - SLIPS_X
     - ``slip_mon_stat.slips[0]``
   * - 0x1A4
     - SLIPS_Y
     - ``slip_mon_stat.slips[1]``
   * - 0x1A8
     - PILOT_FAIL_X
     - ``slip_mon_stat.pilot_fail[0]``
   * - 0x1AC
     - PILOT_FAIL_Y
     - ``slip_mon_stat.pilot_fail[1]``
   * - 0x1B0
     - SEG_ERASED
     - ``slip_mon_stat.seg_erased[0] + seg_erased[1] + xout_mon_stat.end_fail[0] + end_fail[1]``
   * - 0x1B4
     - PILOT_BIT_ERR_X
     - ``demap_mon_stat.pilot_bit_err[0]``
   * - 0x1B8
     - PILOT_BIT_ERR_Y
     - ``demap_mon_stat.pilot_bit_err[1]``
   * - 0x1BC
     - LLR_CLIP
     - ``demap_mon_stat.llr_clip[0] + llr_clip[1]``
   * - 0x1C0
     - C_SAT
     - ``iq_mon_stat.sat[0] + sat[1]``
   * - 0x1C4
     - SKEW_SAT
     - ``skew_mon_stat.sat[0] + sat[1]``
   * - 0x1C8
     - PLL_SYM_X
     - ``pll_mon_stat.count[0]`` when ``pll_mon_stat.valid``
   * - 0x1CC
     - PLL_SYM_Y
     - ``pll_mon_stat.count[1]`` when ``pll_mon_stat.valid``
   * - 0x1D0, 0x1D4
     - PLL_ERR_X
     - ``pll_mon_stat.err_sq[0]`` when ``pll_mon_stat.valid``
   * - 0x1D8, 0x1DC
     - PLL_ERR_Y
     - ``pll_mon_stat.err_sq[1]`` when ``pll_mon_stat.valid``
   * - 0x1E0, 0x1E4
     - EVM_ERR_X
     - ``demap_mon_stat.evm_err[0]``
   * - 0x1E8, 0x1EC
     - EVM_ERR_Y
     - ``demap_mon_stat.evm_err[1]``
   * - 0x1F0, 0x1F4
     - EVM_REF_X
     - ``demap_mon_stat.evm_ref[0]``
   * - 0x1F8, 0x1FC
     - EVM_REF_Y
     - ``demap_mon_stat.evm_ref[1]``

SEG_ERASED counts a failed end check of lanes 0 to LANES - 2 whatever the head that follows, and of lane LANES - 1 only when the tail status of its superframe is not a miss (lds_xpose_out chapter).

The PLL phase-error variance of a polarization is PLL_ERR divided by PLL_SYM, both in the units of the PLL chapter. The EVM of a polarization is the square root of EVM_ERR divided by EVM_REF. Both sums run over the same slots, so the EVM needs no symbol count. EVM_SF counts the superframes whose EVM sums are complete.

Snapshot
--------

SNAPSHOT passes through the same input stage as the statistics. In the cycle after its access phase every snapshot register takes the value of its live counter, and every live counter is loaded with its increment of that cycle, all at one clock edge. A value on a stat port in the cycle of the SNAPSHOT access phase therefore starts the new period, and a value one cycle earlier is the last one in the snapshot. The snapshot registers are stable from the second cycle after the access phase until the next SNAPSHOT, which is before the next access phase can read them.

Events
------

IRQ_STATUS bits 0 to 9 are set from the registered values below. Bit 10 (commit applied) comes from lds_regs.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Event
     - Set when
   * - 0
     - lock gained
     - ``fsync_mon_stat.lock_gained``
   * - 1
     - lock lost
     - ``fsync_mon_stat.lock_lost``
   * - 2
     - superframe dropped
     - ``xin_mon_stat.sf_dropped``
   * - 3
     - superframe abandoned
     - ``xin_mon_stat.sf_abandoned``
   * - 4
     - slip corrected
     - any ``slip_mon_stat.slips`` nonzero
   * - 5
     - pilot failed
     - any ``slip_mon_stat.pilot_fail`` nonzero
   * - 6
     - FOE out of range
     - ``foe_mon_stat.out_of_range`` (a level, so the bit sets again after a clear while it stays high)
   * - 7
     - C saturated
     - any ``iq_mon_stat.sat``
   * - 8
     - skew tap saturated
     - any ``skew_mon_stat.sat``
   * - 9
     - LLR clipped
     - any ``demap_mon_stat.llr_clip`` nonzero

Readback
--------

C_READ (0x120 to 0x12C) shows ``iq_mon_stat.c`` in the layout of C_X0 to C_Y1, and TAP_READ (0x140 to 0x174) shows ``skew_mon_stat.taps`` in the layout of SKEW_TAP, both registered once. The unused upper bits of each tap field read as zero.

``mon_regs_rdata`` is a combinational function of ``regs_mon_word`` and the registers behind it, so lds_regs can return the word in the access phase with no wait state. The words are selected through a table indexed by the word address, which gives a balanced mux of six levels on this path to ``prdata``.

Reset
-----

Reset clears the input stage, every live counter and every snapshot register. C_READ and TAP_READ read zero until the first cycle after reset has registered the inputs.
