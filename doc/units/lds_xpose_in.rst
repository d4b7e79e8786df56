lds_xpose_in
============

The input transposer turns the natural-order stream from lds_foe into lane order, so that lane k receives symbol j of sub-block k in the clock of lane index j. It holds two buffers. One is written while the lanes read the other, and the roles swap at every superframe.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 16 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``foe_xin_nat``
     - in
     - ``nat_t``
     - De-rotated natural-order beats.
   * - ``foe_xin_hdr``
     - in
     - ``sf_hdr_t``
     - Header, valid with the sof beat.
   * - ``foe_xin_abandon``
     - in
     - ``logic``
     - Lock lost before the eof of the superframe in progress.
   * - ``xin_pll_next_buf``
     - out
     - ``logic``
     - The buffer that a sof accepted in this cycle is written to.
   * - ``xin_pll_accept``
     - out
     - ``logic``
     - Pulse in the cycle of an accepted sof beat.
   * - ``xin_pll_ctl``
     - out
     - ``lane_ctl_t``
     - Lane-order control, ``buf_id`` is the buffer being read.
   * - ``xin_pll_data``
     - out
     - ``beat_t``
     - Element k of each polarization is lane k.
   * - ``xin_pll_tag``
     - out
     - ``sf_tag_t``
     - Tag of the superframe in the lanes, valid from ``ctl.first`` until the next ``ctl.first``.
   * - ``xin_xout_tail``
     - out
     - ``tail_t``
     - Tail status of every written superframe, one pulse each, in order (lds_xpose_out chapter).
   * - ``xin_mon_stat``
     - out
     - ``xin_stat_t``
     - One-cycle event pulses for the monitor.

Buffer layout
-------------

Each buffer is LANES banks, and every bank is a single-port RAM of S_MAX words of 40 bits that holds both polarizations of one symbol (X in bits 19:0, Y in bits 39:20, each as Q above I). With B = S/LANES beats per sub-block, symbol j of sub-block k is placed in bank (j + k) mod LANES at address k B + j div LANES.

A natural-order beat b carries symbols (b mod B) LANES + i of sub-block k = b div B, for i = 0 to LANES - 1. All of them sit at address b, and slot i goes to bank (i + k) mod LANES. The beat is therefore rotated by k and written at address b of every bank.

In lane cycle j, lane k needs bank (j + k) mod LANES at address k B + j div LANES. Every bank is read once at its own address, and the read word of bank (k + j) mod LANES is rotated back to lane k.

Schedule
--------

Cycle numbers below count from the input cycle t of a beat at ``foe_xin_nat``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Write of beat b
     - Lane read, eof beat at t
   * - t
     - accept decision, sub-block index
     -
   * - t + 1
     - rotation by k
     -
   * - t + 2
     - write lands at address b
     - read sequencer at j = 0
   * - t + 3
     -
     - RAM read of j = 0
   * - t + 6
     -
     - ``xin_pll_ctl`` with ``first`` and j = 0

The lanes read a buffer from the cycle after its last write lands and run S cycles without a bubble, with ``ctl.valid`` high, j = 0 to S - 1, ``first`` on j = 0 and ``last`` on j = S - 1. ``ctl.first`` therefore appears exactly 6 cycles after the input cycle of the eof beat, and S + 5 cycles after the sof beat when the superframe arrives without gaps. Gaps in the input delay the read by the same number of cycles.

The accept rules below make sure that the lanes have always finished the previous superframe by then, so the read never waits. At full rate with a fixed S, the first write of superframe n + 2 lands in the cycle after the lanes issued the last read of superframe n from the same buffer.

Accepting a superframe
----------------------

Writing starts only at a sof beat. A sof beat in cycle t is accepted unless one of these holds, in which case the whole superframe is dropped:

.. list-table::
   :header-rows: 1

   * - Condition at the sof beat
     - Reason
   * - ``s_half`` or ``bps_m`` of its header differs from that of the previous sof beat seen since reset
     - first superframe after a commit of S or M
   * - the previous sof beat was dropped by the row above and had S halved (``s_half`` 1 after 0)
     - second superframe after a commit that halves S
   * - its S is S_MAX/2, the last completely written superframe had S = S_MAX, and fewer than S_MAX cycles have passed since the cycle after that superframe's eof beat
     - no input buffer is free

The reference for the first two rows is the previous sof beat whether it was accepted, dropped or abandoned, so a commit drops one superframe (two when S halves) and not every later one. The first sof after reset has no predecessor and is accepted.

A sof beat whose header has ``first_after_lock`` is exempt from the first two rows when no superframe was completely written since reset, or when at least S_MAX cycles have passed since the cycle after the eof beat of the last completely written one. That is the free-buffer condition of the third row, and the lanes have then read no symbol for at least S_MAX/2 cycles when the new superframe reaches them, so a new S or M cannot meet anything of the previous superframe. An exempt sof beat is still the reference of the first two rows for the next one, and it never makes the second row drop its successor. A commit of S or M made while unlocked therefore costs no superframe once the lock has been lost for that long.

The third row is the condition for a free buffer. At full rate a halving commit drops exactly two superframes of S_MAX/2, and the third superframe starts exactly S_MAX cycles after the cycle following the last long eof, so the row then drops nothing extra. It only drops when superframes after the commit were abandoned early, and it keeps the lanes and the output transposer from overlapping in that case. Without a halving, a buffer is always free at a sof because the lanes read every buffer on the fixed schedule.

``xin_pll_accept`` is high in the cycle of an accepted sof beat, and ``xin_mon_stat.sf_dropped`` in the cycle of a dropped one. Beats of a dropped superframe are ignored.

Abandon and completion
----------------------

The superframe being written completes with its eof beat, which pulses ``xin_mon_stat.sf_written`` in its input cycle, and is then read on the schedule above.

``foe_xin_abandon`` while a superframe is being written releases its buffer, and the superframe is never read. ``xin_mon_stat.sf_abandoned`` pulses in that cycle. The beat of that cycle is not written, and a sof beat in the same cycle is judged as a new superframe. An abandon while nothing is being written has no effect, so a dropped superframe is never counted twice. A sof beat that arrives while a superframe is still being written abandons the old one in the same way.

Buffer selection
----------------

After reset the next buffer is 0. It toggles at every accepted sof and returns to the released buffer on an abandon, so a released buffer is reused by the next accepted superframe and buffers complete and are read in strict alternation. ``xin_pll_next_buf`` shows the buffer that a sof accepted in the same cycle is written to, including the released one in an abandon cycle.

Tag
---

Each buffer holds the ``sf_tag_t`` of its superframe. ``hdr`` is taken from ``foe_xin_hdr`` at the sof beat, and ``sb_miss[k]`` and ``sb_lfsr[k]`` from the first beat of sub-block k (``sb_first``). The tag is copied to ``xin_pll_tag`` in the cycle ``ctl.first`` appears and held until the next ``ctl.first``.

A dropped sof beat whose header has ``first_after_lock`` sets a carry flag, and the next accepted sof beat takes ``hdr.first_after_lock`` as its own flag OR the carry flag, which it then clears. Reset clears the carry flag. An abandon leaves it as it is, because the framing that follows an abandon flags its own first superframe. So the first superframe that reaches the lanes after a lock always carries the flag, also when the superframe that lds_fsync flagged was dropped, and lds_pll and lds_demap need no knowledge of drops.

The load requests ``hdr.cfg.iq_load`` and ``hdr.cfg.skew_load`` are carried in the same way, each with a carry flag of its own, and also past an abandon, because nothing after an abandon repeats them. A load flag is set by a dropped sof beat whose header has the request, and by an abandon of the superframe being written when its tag has the request, whether ``foe_xin_abandon`` or a new sof beat abandons it. The next accepted sof beat takes each request as its own bit OR the flag, and clears the flag. That includes a sof beat in the cycle of the abandon, which takes the request of the superframe it abandons. When that sof beat is dropped, the flag keeps the request for the next accepted one. Reset clears both flags.

.. list-table::
   :header-rows: 1

   * - Header field
     - Dropped sof beat
     - Abandoned superframe
   * - ``first_after_lock``
     - carried
     - not carried
   * - ``cfg.iq_load``, ``cfg.skew_load``
     - carried
     - carried
   * - every other field
     - not carried
     - not carried

Every other field of the tag comes from the accepted sof beat alone. A carried load therefore loads the ``iq_c`` or ``skew_taps`` of the superframe that it joins, which is the bank of the latest commit, and a carried request and the superframe's own request make one load. The freeze bits are levels that every superframe carries. ``foe_delta`` is not carried, and the lds_pll chapter gives the seed of the superframe after a drop.

Tail status
-----------

The eof beat of a written superframe leaves its tail status pending. The first valid beat after it, the first ``TAIL_HEADS`` = 3 heads of the superframe that it opens when it is a sof beat, an abandon or a sof beat before the last of them, or the end of the window of 2S - S/LANES cycles, with S of the superframe whose eof beat was written, decide the status as the lds_xpose_out chapter gives, and the pulse leaves on ``xin_xout_tail`` one cycle later. A second eof beat cannot arrive while a status is pending, because the head of sub-block 2 of a superframe comes before its eof beat, and an abandon or a sof beat that cuts the superframe decides the status as well.

Memories
--------

The RAM wrappers ``lds_ram_sp`` and ``lds_ram_1r1w`` take the parameters DEPTH and WIDTH. A read returns its word in the cycle after the address is presented. The single-port wrapper reads when ``ce`` is high and ``we`` is low, and its read data is undefined after a write or an idle cycle. The 1R1W wrapper returns the old word when the read address is written in the same cycle.

An array of at most 4,096 bits, or any array when ``LDS_RAM_BEHAVIOURAL`` is defined, is a behavioural array. A larger one is built from ASAP7 macros when ``LDS_ASAP7_MACROS`` is defined, and is behavioural otherwise. The wrapper tiles the macro that needs the fewest instances, and on a tie the smallest area, across depth and width. Unused high bits of the last tile are tied low.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros considered
   * - ``lds_ram_sp``
     - fakeram7_256x32, fakeram7_2048x39, fakeram7_64x256, fakeram7_256x256, fakeram_256x64, fakeram_256x128, fakeram_512x8
   * - ``lds_ram_1r1w``
     - fakeregfile_32x46, fakeregfile_64x64, fakeregfile_128x64

A bank of 512 x 40 bits becomes two fakeram_256x64, and the output transposer's 512 x 96 bits two fakeram_256x128. Bank b of both buffers is a slice of its own, ``lds_xpose_in_bank`` here and ``lds_xpose_out_bank`` in the output transposer, both built on ``lds_xpose_bank``. The slice holds the write data flops of the bank, the chip enable, write enable and address flops of each buffer, which drive the macro pins with no logic between, and the four macros. The unit forms the write and read address of every bank and rotates the data. Behavioural models of these macros are kept under ``rtl/lib/asap7`` for simulation and are not part of the synthesis list.

Checks
------

The checker ``lds_xpose_chk`` is bound to both transposers. It moves the fill completion and the read sequence to the RAM port cycle and tracks, per buffer, whether the reader owns it. A buffer is owned from the cycle after its last write lands until its last read.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_write_owned``
     - No RAM write to a buffer that the lanes or the readout own.
   * - ``a_read_unowned``, ``a_read_outside_run``
     - Reads only from an owned buffer and only within its read run.
   * - ``a_done_owned``
     - A buffer completes only while it is free, so no completed superframe is lost.
   * - ``a_start_once``
     - Exactly one read start per completed buffer.
   * - ``a_start_on_time``
     - The read starts in the cycle after the last write lands.
   * - ``a_run_overlap``
     - A read run starts only when the previous one ends.
   * - ``a_side_owned`` (output transposer)
     - No side write to a buffer under readout, except in its last read cycle, because the side table row of a beat is read in its port cycle.
   * - ``a_side_complete`` (output transposer)
     - Every segment of the superframe was written after its ``ctl.first`` and before the readout starts.

The checker ``lds_tail_chk`` is bound to both transposers. In lds_xpose_in it treats the pending tail status as a queue of one entry, and in lds_xpose_out it watches the FIFO of four.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_tail_overflow``
     - No write to a full queue, so a second eof beat never meets a pending status and no pulse is lost.
   * - ``a_tail_empty_pop``
     - No pop from an empty queue, so every readout finds the status of its superframe.
   * - ``a_tail_count``
     - The fill level never exceeds the depth.

Formal proof
------------

``dv/formal/xpose/xpose.sby`` checks the transposer pair at LANES = 4 and S_MAX = 8 with SymbiYosys. Identity lanes of two cycles connect the transposers, every side write carries turn 0, no erasure and no cut, q'' is zero, and ``xin_xout_tail`` goes straight from one transposer to the other. Every end write has no fail bit and an end phase of 0, and ``pll_xout_head`` holds phase 0, so every end check passes. The proof therefore covers the timing of the delayed tail status but not the end check, which ``dv/unit/xpose_pair`` runs in simulation with random end results and head phases. The environment produces any legal stream: superframes of either S and two M values that start at any time, gaps, stray beats outside superframes, sub-block misses and an abandon in any cycle. A reference of the accept rules and of the tail status, an output schedule and one tracked symbol give these assertions:

- ``xin_pll_accept`` equals the reference decision;
- the output is valid exactly in the S cycles that start S + 13 cycles after the eof beat of every written superframe, with beats 0 to S - 1 in order and ``sof`` and ``eof`` on the first and last;
- the tracked symbol, chosen by the solver at any written beat, slot and polarization, leaves at its beat and slot in that window with its value, its pilot flag and the sub-block erasure rule, which for sub-block LANES - 1 takes the reference tail status;
- that tail status is decided before the tracked symbol leaves (``a_tail_known``).

Every symbol can be the tracked one and every output slot has exactly one source position, so every symbol emerges exactly once, in order, at a fixed latency. The checkers above are part of the same proof.

The proof is a bounded model check from reset in two tasks. Task ``control`` runs 48 cycles with all symbol data zero, which covers the schedule, the accept rules, the ownership checks and the positions. Task ``data`` runs 38 cycles with each symbol component drawn from -1 and 0, which is enough to tell the tracked symbol from every other and covers the output of the first superframe of S = 8 or of four back-to-back superframes of S = 4. Registers without reset and RAM words start at zero in the proof, and the checker shows that no RAM word is read before it is written. Every header field other than S, M and P is zero in the proof, so the carried ``first_after_lock`` and load flags are not part of it. These, full-width data, turns, side table erasures and cuts are covered by the transposer pair testbench, and the test ``xpose_props`` runs the proof's harness and its assertions in simulation with full-width random data for 200,000 cycles per case.
