lds_xpose_out
=============

The output transposer is the mirror image of lds_xpose_in. The lanes write their p'' and q'' in lane order into one of two buffers, and the buffer is read in natural order once the superframe is complete. On readout each slot takes the quarter turn that lds_slip found for its segment, and receives its pilot and erasure flags.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 16 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``slip_xout_ctl``
     - in
     - ``lane_ctl_t``
     - Lane-order control. ``buf_id`` is not used.
   * - ``slip_xout_pq``
     - in
     - ``lanes_pq_t``
     - p'' and q'' per lane and polarization.
   * - ``slip_xout_tag``
     - in
     - ``sf_tag_t``
     - Tag, taken at ``ctl.first``.
   * - ``slip_xout_side``
     - in
     - ``side_wr_t``
     - Side table write of one segment for all lanes and both polarizations.
   * - ``xout_skew_out``
     - out
     - ``out_t``
     - Natural-order output, S beats per superframe.
   * - ``xout_skew_hdr``
     - out
     - ``sf_hdr_t``
     - Header of the superframe on ``xout_skew_out``, changes with its sof beat.

Buffer layout
-------------

Each buffer is LANES banks of single-port RAM with S_MAX words of 96 bits. A word holds p'' and q'' of X in bits 47:0 and of Y in bits 95:48, each ``pq_t`` with q above p and Q above I. Symbol j of sub-block k is placed in bank (j + k) mod LANES at address k S/LANES + j div LANES, as in the input transposer. In lane cycle j the lane words are rotated by j and each bank is written at its own address. Natural-order beat b is read at address b of every bank, and slot i takes the word of bank (i + b div (S/LANES)) mod LANES.

Each buffer also holds a side table and the tag fields it needs (``hdr`` and ``sb_miss``). The side table keeps a 2-bit turn and an erase bit for every polarization, lane and segment, and lives in flops.

Write side
----------

After reset the first superframe goes to buffer 0, and the buffer toggles at every ``ctl.first``. The tag is stored at ``ctl.first``. A side write goes to the buffer of the superframe that the lanes are writing, which is the one whose ``ctl.first`` came last, counting a ``ctl.first`` in the same cycle. It sets turn and erase of segment ``seg`` for every lane and both polarizations. Every segment of the superframe must be written no later than the cycle of its ``ctl.last``, and segments that are not written keep old contents.

Schedule
--------

Cycle numbers count from the cycle c in which ``slip_xout_ctl.last`` is at the input.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - c + 1
     - last lane write lands
   * - c + 2
     - beat 0 addressed, side table row of sub-block 0 selected
   * - c + 3
     - RAM word, segment of each slot
   * - c + 4
     - rotation by the sub-block index
   * - c + 5
     - turn, negation, flags
   * - c + 6
     - ``xout_skew_out`` with ``sof`` and beat 0

A readout runs S beats at one per clock and never stalls, with ``valid`` high, ``beat`` = 0 to S - 1, ``sof`` on beat 0 and ``eof`` on beat S - 1, which is ``tlast`` for the sink. The first beat leaves 6 cycles after ``ctl.last``, and S + 5 cycles after ``ctl.first`` because the lanes run without a bubble. The buffer is free again after its last beat is addressed, and the accept rules of lds_xpose_in make sure that the lanes never write a buffer before that.

Slot value
----------

For beat b, sub-block k = b div (S/LANES) and slot i, the symbol index within the sub-block is n = (b mod (S/LANES)) LANES + i and its segment is s = n div P. The turn t of polarization pol, lane k and segment s selects the slot value.

.. list-table::
   :header-rows: 1

   * - t
     - Slot value
   * - 0
     - p''
   * - 1
     - q''
   * - 2
     - -p''
   * - 3
     - -q''

Negation is done per component and saturates to 12 bits, so -(-2048) gives 2047.

Flags
-----

The pilot flag of slot i is set when n < 4 or n mod P = 0, with S and P from the tag's configuration. The erasure flag of polarization pol is set when any of these holds:

- ``sb_miss[k]`` of the tag;
- k < LANES - 1 and ``sb_miss[k + 1]``;
- the side table erase bit of polarization pol, lane k and segment s.

A pilot slot therefore carries the erasure of the segment it opens. ``xout_skew_hdr`` takes the tag's ``hdr`` with the sof beat and holds it until the next one.
