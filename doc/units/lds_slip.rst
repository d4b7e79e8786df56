lds_slip
========

lds_slip checks every pilot of every lane and polarization on the BPS output, decides per segment which quarter turn the output needs and whether the segment must be erased, and writes these decisions into the side table of ``lds_xpose_out``. The data pass through unchanged with a latency of one cycle. Every lane runs its own pilot LFSR, because the pilots of sub-block k depend on the LFSR state at the start of that sub-block (``sb_lfsr[k]`` of the tag). The pilot position, the segment count and the side-table write control are common to every lane and are placed once.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 16 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset.
   * - ``bps_slip_ctl``
     - in
     - lane_ctl_t
     - Lane control, common to every lane.
   * - ``bps_slip_pq``
     - in
     - lanes_pq_t
     - p'' and q'' per lane and polarization.
   * - ``bps_slip_tag``
     - in
     - sf_tag_t
     - Superframe tag, valid from ``bps_slip_ctl.first``.
   * - ``slip_xout_ctl``
     - out
     - lane_ctl_t
     - ``bps_slip_ctl`` delayed by one cycle.
   * - ``slip_xout_pq``
     - out
     - lanes_pq_t
     - ``bps_slip_pq`` delayed by one cycle.
   * - ``slip_xout_tag``
     - out
     - sf_tag_t
     - The input tag, loaded when ``slip_xout_ctl.first`` is asserted.
   * - ``slip_xout_side``
     - out
     - side_wr_t
     - Side-table writes, one segment of every lane and polarization per write.
   * - ``slip_mon_stat``
     - out
     - slip_stat_t
     - Event counts per cycle and polarization.

The format, P and S of a superframe are taken from ``bps_slip_tag.hdr.cfg`` in the cycle of ``bps_slip_ctl.first``.

Pilot reference
---------------

The LFSR of lane k is loaded with ``sb_lfsr[k]`` at symbol 0 and steps four times at every pilot position n of the sub-block (n = 0, 1, 2, 3 and every nonzero multiple of P below S), as in the interface chapter. The four new bits are, in order, the I and Q bits of X and the I and Q bits of Y. A bit of 1 gives ``+o 2^g`` and a bit of 0 gives ``-o 2^g``, with o the outer level and g the grid shift of the format. This gives the pilot t = (t_I, t_Q) of each polarization.

Pilot check
-----------

The four candidates of a pilot are the BPS output turned by k quarter turns, c_0 = p'', c_1 = q'', c_2 = -p'' and c_3 = -q'', with exact negation. Their distances to the pilot are

``e_k = |c_k,I - t_I| + |c_k,Q - t_Q|``.

The pilot's turn k is the k with the smallest e_k, and among equal distances the lowest k. The pilot passes when both components of c_k lie on the pilot's side by at least the pass margin A of the format, ``c_k,I sgn(t_I) >= A`` and ``c_k,Q sgn(t_Q) >= A``, and fails otherwise.

.. list-table::
   :header-rows: 1

   * - Format
     - A in input least significant bits
     - A in grid units
   * - QPSK
     - 0
     - 0
   * - 16-QAM
     - 48
     - 1.5
   * - 64-QAM
     - 64
     - 4

A component exactly at the margin passes, and for QPSK a zero component passes whatever the sign of the pilot. The margin leaves a true pilot 1.5 grid units of noise per component in 16-QAM and 3 grid units in 64-QAM. A 16-QAM data symbol that is not an outer corner fails with every turn, and so does a 64-QAM symbol with a component of magnitude 1 or 3. The largest failing level, 1 in 16-QAM and 3 in 64-QAM, lies 0.5 and 1 grid unit inside the margin. A 64-QAM symbol whose components both have magnitude 5 or 7 passes.

A QPSK pilot cannot fail while q'' is exactly p'' turned by a quarter turn, which holds when C is a multiple of the identity. One candidate then lies in the pilot's quadrant, axes included, and every candidate at the same or a smaller distance lies there too. Where C or rounding makes q'' differ from that turn, a QPSK symbol close to an axis can fail. A symbol shift in QPSK is caught by the head checks of lds_fsync instead.

The four head pilots (n = 0 to 3) give one decision for the head. Each passing head pilot votes for its own k. The head's k is the turn with the most votes, the lowest k among equal counts, and the head passes when that turn has at least three votes. A failing head pilot does not vote.

Segments and turns
------------------

Segment s (s = 0 to N - 1, N = S/P) covers symbols s P to (s + 1) P - 1 of its sub-block. It is opened by the head for s = 0 and by the pilot at s P otherwise, and it is closed by the pilot at (s + 1) P for s < N - 1. The last segment has no closing pilot in its lane. With k_s the turn of the opening pilot of segment s and ``T_-1 = 0``, the applied turn is

- ``T_s = k_s`` when s < N - 1 and k_s = k_(s+1),
- ``T_s = T_(s-1)`` when s < N - 1 and k_s differs from k_(s+1),
- ``T_N-1 = k_N-1`` for the last segment.

A segment is erased when its opening pilot or its closing pilot fails. The last segment is also erased when ``k_N-1`` differs from ``T_N-2``. The turns and the erasure flags are kept per lane and polarization. The turn is applied on readout by ``lds_xpose_out``, which selects p'', q'', -p'' or -q'' for T = 0, 1, 2 or 3.

Side-table writes
-----------------

A write carries one segment number for every lane and polarization. Segment s < N - 1 is written 3 cycles after its closing pilot at (s + 1) P entered on ``bps_slip_pq``. The last segment is written one cycle after segment N - 2. So every write of a superframe lands between its ``slip_xout_ctl.first`` and its ``slip_xout_ctl.last``, and a superframe gets exactly N writes, in segment order.

Statistics
----------

``slip_mon_stat`` gives per polarization the number of lanes with each event in one cycle. The counts of a side write appear two cycles after the write, and a failed head is counted five cycles after its fourth pilot entered.

.. list-table::
   :header-rows: 1

   * - Field
     - Counted
   * - ``slips``
     - segments written with a turn that differs from the previous segment's turn (``T_-1 = 0`` for segment 0)
   * - ``pilot_fail``
     - failed in-body pilots, and failed heads counted once per head
   * - ``seg_erased``
     - segments written with the erasure flag

Checks
------

The bound checker ``lds_slip_chk`` asserts the one-cycle latency of control and data, that every side write of a superframe lands no later than the cycle of its ``slip_xout_ctl.last``, that the segment numbers of one superframe are written in order with none missing, and that a write never happens outside a superframe.
