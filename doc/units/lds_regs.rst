lds_regs
========

lds_regs is the APB4 slave of the block. It holds the shadow and active configuration banks, the commit logic that moves one into the other, the sticky interrupt status with its enables and the ``irq`` output, and the read path of every register in the map of the interface chapter. The live counters, their snapshot registers and the C and tap readbacks sit in lds_mon, which lds_regs reads through a word index. Both modules are listed in ``rtl/regs.f`` together with the small package ``lds_regs_pkg`` that holds the word indices, the status bit positions and the counter sub-map.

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
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - logic
     - APB4 control.
   * - ``paddr``
     - in
     - [11:0]
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata``, ``pstrb``
     - in
     - [31:0], [3:0]
     - Write data and byte strobes.
   * - ``pprot``
     - in
     - [2:0]
     - Ignored.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - [31:0], logic, logic
     - APB4 response.
   * - ``regs_fsync_cfg_active``
     - out
     - cfg_t
     - Active bank. Its load bits are always 0.
   * - ``regs_fsync_cfg_stamp``
     - out
     - cfg_t
     - Configuration that a superframe starting in this cycle carries.
   * - ``fsync_regs_sf_start``
     - in
     - logic
     - fsync starts a superframe in this cycle and takes the stamp.
   * - ``fsync_regs_locked``
     - in
     - logic
     - fsync is locked or has a superframe in progress (fsync chapter).
   * - ``fsync_regs_stat``
     - in
     - fsync_stat_t
     - Only ``state`` is used, for STATUS.
   * - ``foe_regs_stat``
     - in
     - foe_stat_t
     - ``word`` for FOE_WORD and ``out_of_range`` for STATUS.
   * - ``mon_regs_event``
     - in
     - [9:0]
     - Set pulses of IRQ_STATUS bits 0 to 9 from lds_mon.
   * - ``mon_regs_rdata``
     - in
     - [31:0]
     - lds_mon read data for the word at ``regs_mon_word``.
   * - ``regs_mon_snapshot``
     - out
     - logic
     - SNAPSHOT write in its access phase.
   * - ``regs_mon_word``
     - out
     - [5:0]
     - Word index (address bits 7:2) of the current request.
   * - ``irq``
     - out
     - logic
     - Level interrupt.

APB access
----------

Every transfer completes with zero wait states. lds_regs takes the address, direction, data and strobes of a request in its setup phase, and answers in the access phase from these registered values, so no path runs from an APB input to ``prdata`` or ``pslverr``. The APB4 rules that the request is stable from setup to access and that every access phase follows a setup phase are therefore relied on.

``pready`` comes from a flop that is cleared by reset and set at the first clock edge with ``rst_n`` high. It is high in every access phase outside reset, because an access phase can start at the earliest in the second cycle after reset. ``pslverr`` is asserted only in an access phase, and ``prdata`` carries the read data in the access phase of a read and zero otherwise. A write takes effect at the clock edge that ends its access phase.

A write merges the strobed bytes into the current value of the register, and the merged value is what is checked and stored. A shadow write with every strobe low therefore leaves the register unchanged, and is refused only while a commit is pending. Reserved bits read as zero.

.. list-table:: Accesses that return PSLVERR, always without effect
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Cases
   * - Read or write outside the map
     - 0x008, 0x00C, 0x02C, 0x048 to 0x07C, 0x0B8 to 0x0FC, 0x118 to 0x11C, 0x130 to 0x13C, 0x178 to 0x17C, 0x200 to 0x20C, 0x22C, 0x248 to 0x27C, and 0x2B8 upwards
   * - Write to a read-only register
     - ID, BUILD, STATUS, FOE_WORD, C_READ, TAP_READ, the counters and the active bank
   * - Write to a shadow register
     - while a commit is pending (including the cycle in which it is applied), or when the merged value holds a refused field value
   * - Write to COMMIT with bit 0 set and strobe 0 high
     - while a commit is pending

A read of SNAPSHOT returns zero without an error. A write to SNAPSHOT or COMMIT whose bit 0 is clear, or whose strobe 0 is low, has no effect and no error.

Commit
------

A COMMIT write with bit 0 set makes the shadow bank pending and records its LOAD_C and LOAD_SKEW bits. The commit is applied in the first cycle in which it is pending and either ``fsync_regs_sf_start`` is high or ``fsync_regs_locked`` is low. While ``fsync_regs_locked`` is low this is the cycle after the access phase of the COMMIT write. In the apply cycle the whole shadow bank is copied to the active bank and pending clears, both at the same clock edge. The shadow bank cannot change while pending, so the active bank always receives exactly the bank that was written before the commit.

``regs_fsync_cfg_stamp`` is the shadow bank while a commit is pending and the active bank otherwise. A superframe that starts in the apply cycle therefore carries the new bank, and later superframes carry it from the active bank.

The load bits are not part of either bank. They are set in the stamp of exactly one superframe start, the first one at or after the apply. When the apply happens at a superframe start, that start carries them. When it happens while unlocked, they wait and are handed to the next superframe start, whatever the lock state then is. Load requests of several commits that are applied before the next superframe start are combined. When the input transposer drops or abandons the superframe that holds them, it moves them on to the next superframe it accepts (lds_xpose_in chapter), so lds_regs never repeats a load.

The apply sets IRQ_STATUS bit 10 (commit applied) through the same one-cycle stage as the events of lds_mon, so the bit is set at the end of the cycle after the apply.

Status and interrupt
--------------------

IRQ_STATUS bits 0 to 9 are set by ``mon_regs_event`` and bit 10 by the commit. Because lds_mon registers its inputs, an event on a stat port in cycle t sets its bit at the end of cycle t + 1. A W1C write whose access phase is cycle t is held in a register for one cycle as well and clears at the end of cycle t + 1. Both therefore meet in one update, in which the set wins. An event on a stat port in the cycle of the W1C access phase, or later, leaves the bit set, and an event one cycle earlier is cleared. Neither stage can be seen by software, because the next access phase is cycle t + 2 at the earliest.

``irq`` is the combinational OR of the bitwise AND of the IRQ_STATUS and IRQ_ENABLE flops. An IRQ_ENABLE write acts from the next cycle. ``irq`` rises in cycle t + 2 for an event on a stat port in cycle t and falls in cycle t + 2 for a W1C access phase in cycle t, unless the bit was set again.

STATUS bits 1:0 and 3 and FOE_WORD show ``fsync_regs_stat.state``, ``foe_regs_stat.out_of_range`` and ``foe_regs_stat.word`` registered once. STATUS bit 2 is the pending flag, as is COMMIT bit 0.

Reset
-----

Reset clears every flop of lds_regs. The shadow and active banks take the reset values of the interface chapter, with both load bits 0. ``pready``, ``pslverr`` and ``irq`` are low while ``rst_n`` is low. A transfer whose setup phase is in the first cycle after reset completes normally.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - What it covers
   * - ``dv/unit/regs``
     - lds_regs and lds_mon at LANES = 8 against a reference model in the testbench, cycle by cycle: every read, every PSLVERR, ``irq``, the active bank and the stamp. Directed parts cover reset values, byte strobes, refused values, read-only and unmapped writes, shadow writes while pending and in the apply cycle, commits while locked and unlocked, the load stamp, W1C during hunt and against events one cycle before to two cycles after, enables, snapshot against a counting event, saturation (reached on PLL_SYM and on the accumulators, because the 1-bit counters would need 2^32 cycles), reset in mid-transfer and a read that starts in the first cycle after reset. A random part runs 6,000 transfers under random stat traffic and lock changes. Three seeds are run.
   * - ``dv/sva/lds_regs_chk.sv``
     - Bound checker: APB handshake, zero wait states, PSLVERR only with PREADY, commit atomicity, the stamp and the ``irq`` level.
   * - ``dv/formal/commit``
     - SymbiYosys proof of commit atomicity by k-induction of depth 10 with the yices engine (``sby -f dv/formal/commit/commit.sby`` from the repository root). The wrapper keeps the shadow bank captured at the COMMIT write and proves that the pending flag follows the apply rule, that the active bank changes only in the cycle in which pending clears and then equals the captured bank as a whole, that the shadow bank equals the captured bank while pending, and that the stamp is the captured bank while pending and the active bank otherwise.
