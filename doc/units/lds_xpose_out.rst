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
     - Side table write of one segment for all lanes and both polarizations, with the cut and the foreign flag of every lane on the last write.
   * - ``slip_xout_end``
     - in
     - ``end_wr_t``
     - End check and drift flag of the last segment of every lane and both polarizations, written with ``ctl.last``.
   * - ``xin_xout_tail``
     - in
     - ``tail_t``
     - Tail status of the next superframe to be read (``valid``, ``miss``).
   * - ``pll_xout_head``
     - in
     - ``sof_head_t``
     - Head phase of the latest sof head, ``ph(h)`` per polarization, with a pulse when it is written.
   * - ``xout_skew_out``
     - out
     - ``out_t``
     - Natural-order output, S beats per superframe.
   * - ``xout_skew_hdr``
     - out
     - ``sf_hdr_t``
     - Header of the superframe on ``xout_skew_out``, changes with its sof beat.
   * - ``xout_mon_stat``
     - out
     - ``xout_stat_t``
     - Failed end check of lane LANES - 1 per polarization (``end_fail``), one cycle after the pop.

Buffer layout
-------------

Each buffer is LANES banks of single-port RAM with S_MAX words of 96 bits. A word holds p'' and q'' of X in bits 47:0 and of Y in bits 95:48, each ``pq_t`` with q above p and Q above I. Symbol j of sub-block k is placed in bank (j + k) mod LANES at address k S/LANES + j div LANES, as in the input transposer. In lane cycle j the lane words are rotated by j and each bank is written at its own address. Natural-order beat b is read at address b of every bank, and slot i takes the word of bank (i + b div (S/LANES)) mod LANES. One bank of both buffers, with its port flops, is the slice ``lds_xpose_out_bank`` (see Memories in the lds_xpose_in chapter).

Each buffer also holds a side table, the tag fields it needs (``hdr``, ``sb_miss`` and N, which is derived from ``hdr`` when the tag is stored) and the erase bit of the miss count. The side table keeps a 2-bit turn and an erase bit for every polarization, lane and segment, a cut of SEG_W + 1 bits (0 to SEG_MAX) for every polarization and lane, a foreign bit for every lane, an end fail bit and a drift bit for every polarization and lane, the 9-bit end phase of lane LANES - 1 for each polarization, and a clean bit for every lane. It lives in flops. The turns, erase bits, cuts and clean bits of one lane in both buffers sit in a slice of their own (``lds_xpose_side``), and the unit selects the row of a sub-block from the slices by buffer and lane. The foreign bits, end fail bits, drift bits, end phases and tag fields stay in the unit. Entries of segments at or above N of the superframe are stale and are never used.

Write side
----------

After reset the first superframe goes to buffer 0, and the buffer toggles at every ``ctl.first``. The tag is stored at ``ctl.first``. A side write goes to the buffer of the superframe that the lanes are writing, which is the one whose ``ctl.first`` came last, counting a ``ctl.first`` in the same cycle. It sets turn and erase of segment ``seg`` for every lane and both polarizations. A write marked ``last`` also sets the cut of every lane and both polarizations and the foreign bit of every lane, the OR of its two ``foreign`` bits. The clean bit of a lane is set by a write of segment 0 that carries no erase bit of the lane in either polarization, and cleared by any write that carries such an erase bit or, when marked ``last``, a cut below N. After the last write it is therefore set exactly when lds_slip erased no segment of the lane by a side write. The lock flag and the drift flag of the last segment travel in the end write and leave the clean bit as they are. Every segment of the superframe must be written no later than the cycle of its ``ctl.last``, and segments that are not written keep old contents. A write on ``slip_xout_end`` arrives in the cycle of ``ctl.last`` and sets the end fail bits, the drift bits and the end phases of the same buffer.

Tail status
-----------

The tail status erases sub-block LANES - 1 (interface chapter). It is produced by lds_xpose_in, which sees the aligned stream and knows which superframes it accepted. For every accepted superframe whose eof beat was written, lds_xpose_in issues exactly one ``xin_xout_tail`` pulse, in superframe order. The status is made by the first ``TAIL_HEADS`` = 3 sub-block heads of the next superframe, and it is decided in one of these input cycles of lds_xpose_in:

- when the first valid beat after the eof beat is a sof beat, the status is decided with the first beat of sub-block ``TAIL_HEADS`` - 1 of that superframe, and ``miss`` is the OR of the ``sb_miss`` of its ``TAIL_HEADS`` heads;
- when the first valid beat is any other beat, or an abandon or another sof beat comes before that head, the status is decided with it and ``miss`` is set;
- when the status is not decided within 2S - S/LANES cycles of the eof beat, it is decided 2S - S/LANES + 1 cycles after the eof beat with ``miss`` set.

A single head of the next superframe matches random data by chance about once in 30 (fsync chapter), which is too often for a sub-block that only the tail status can erase after a symbol shift. Three heads bring that chance to about 3e-5.

S is that of the superframe whose eof beat was written. A sof beat is never the first valid beat of a framing in lds_fsync, because a new framing always starts with valid beats that carry no sof, whether it comes from a hunt hit or from a switch. A hunt hit or a loss of lock between the eof beat and the third head therefore always gives a miss, and the tail status can never come from another framing. The pulse is registered in lds_xpose_in, so it leaves on ``xin_xout_tail`` one cycle after the decision, and goes straight to lds_xpose_out.

lds_xpose_out delays each pulse by 2 cycles and writes it into a FIFO of four entries together with the phase on ``pll_xout_head``, and pops one at the first beat of sub-block LANES - 1 of every readout, in the cycle in which it selects that side table row, which is 4 cycles before that beat leaves (c + 2 against c + 6 in the schedule below). The FIFO is cleared by reset. An abandoned or dropped superframe gets no pulse, because it is never read.

The pulse of a superframe always arrives before its pop. Let E be the cycle in which its eof beat leaves lds_fsync. Without gaps the first output beat leaves S + 78 cycles later (the measured latency of 2S + 86 from the first input beat, minus the S - 1 beats of the superframe and the 9 cycles of lds_fsync), and the row of sub-block LANES - 1 is selected at E + S + 78 + S - S/LANES - 4 = E + 2S - S/LANES + 74. The latest pulse concerns a beat that leaves lds_fsync at E + 2S - S/LANES, or is made by the timer one cycle later. It reaches the FIFO through the lds_foe pipeline, the pulse register of lds_xpose_in and the FIFO write, which must take less than the 74 cycles left. It does, because lds_foe and the lanes together take 67 of the 86 cycles (lds_fsync 9, the input transposer 6 after the eof beat, the output transposer S + 5 after ``ctl.first``, less the S - 1 beats of the superframe). Gaps inside the superframe delay E and the readout alike, and gaps after it only shorten the time left to the head, which the limit already covers. At most three superframes have a pulse and no pop at the same time. The end-to-end latency does not change.

The head phase of a pulse without a miss is that of the sof beat that opened its superframe. With τ the cycle of the tap of that beat, lds_pll puts the new phase on ``pll_xout_head`` with its ``valid`` at τ + 11 and holds it until the next sof head. The pulse comes with a later beat of the same superframe and is written 2 cycles after it reaches lds_xpose_out, so the held phase is still that of its own sof. The bound checker ``lds_tail_head_chk`` asserts that every write of a pulse without a miss comes no earlier than the last ``pll_xout_head.valid`` and before the next one, and the whole-design folders ``top_lanes8`` and ``top_modes8`` bind it. The delay uses 2 of the cycles left above. A sof beat whose head missed still makes a phase, and a pulse with a miss takes whatever phase is held, because its sub-block is erased whole. Two sof heads are at least S cycles apart, so the held phase is never that of a later superframe.

At the pop the end check of lane LANES - 1 is completed for each polarization as ``e' = (end phase + ph(h0)) mod 512``, with ph(h0) the phase of the popped entry. It fails when 64 <= e' < 448, or 56 <= e' < 456 in 64-QAM (slip chapter), or when the end fail bit of lane LANES - 1 is set, which carries the lock flag of its last segment.

The completed check is counted for lds_mon. In the cycle after the pop, ``xout_mon_stat.end_fail[pol]`` is 1 when the check of polarization pol failed and the popped tail status is not a miss, and it is 0 in every other cycle. A check whose tail status is a miss is not counted. Its sub-block is erased whole, and a tail status from a timer pulse or from a beat other than a sof has no head phase of its own. lds_slip counts the failed end checks of lanes 0 to LANES - 2 whatever the head that follows, so after a missed head only the last lane goes uncounted. Each superframe read out adds at most one count per polarization.

The same result, the failed check of polarization pol with a tail status that is not a miss, is also held from the pop until the next pop, and reset clears it. It erases head pilots 0 to 2 of sub-block 0 of the next superframe read out (Flags). That is the head that completed the check, unless the input transposer dropped the superframe that carried it, and then three pilot slots of a later superframe are erased needlessly.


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

- ``sb_miss[k]`` of the tag and lane k is not confirmed;
- k < LANES - 1, ``sb_miss[k + 1]`` and lane k + 1 is not confirmed;
- k = LANES - 1 and the popped tail status is a miss;
- the superframe holds at least ``MISS_LIMIT`` = max(2, LANES/8) unconfirmed misses, which are the set bits of ``sb_miss`` whose lane is not confirmed;
- the side table erase bit of polarization pol, lane k and segment s;
- s is at least the cut of polarization pol and lane k;
- k < LANES - 1 and lane k + 1 or, for k < LANES - 2, lane k + 2 shows foreign pilots (shifted lanes below);
- k = LANES - 1 and lane k shows foreign pilots, or the phase check e' of its end check, completed at the pop, fails in either polarization;
- the end check of polarization pol and lane k failed, and s >= N - 2, or N > 2 and n is S - 2P - 2 or S - 2P - 1, where the end check of k = LANES - 1 is the one completed at the pop;
- k > 0, the end check of polarization pol and lane k - 1 failed, and n < 3;
- k = 0, the completed end check of polarization pol and lane LANES - 1 of the superframe read out before failed with a tail status that was not a miss, and n < 3;
- s = N - 1 and the drift bit of polarization pol and lane k is set. It erases the last segment alone, in every lane, and leaves the clean bit, the end check and the tail status as they are;
- s + 2 < N and the turn of polarization pol and lane k changes between segments s + 1 and s + 2 (the guard segment);
- s >= 1, the turn changes between segments s - 1 and s, and n mod P is 0, 1 or 2;
- s >= 2, the turn changes between segments s - 2 and s - 1, segment s - 1 is erased by its erase bit or the cut, and n mod P is 0, 1 or 2;
- s + 3 < N, the turn changes between segments s + 2 and s + 3, and n mod P is P - 2 or P - 1;
- T_u differs from T_(u+1) for some u with 0 <= u < s, and k = LANES - 1 or the clean bit of lane k + 1 is not set (turn without a clean next lane). T_u is the turn of polarization pol, lane k and segment u, and both the turns and the clean bit are read from the buffer that is being read out.

A pilot slot therefore carries the erasure of the segment it opens, except for the opening pilot of a segment that follows a change of turn. A turn changes only after an erased segment that may hold symbols of both quarters (slip chapter). Its pilots are single symbols, and the last pilot of the old turn may have read it by noise after a slip, so the segment before the erased one is a guard segment and is erased whole. lds_slip erases the first segment of the new turn itself when its opening pilot is weak, for the same reason on the other side of the slip. The last four rules cover the skew FIR, which reaches three symbols to each side. Wrong-quarter symbols can lie anywhere from the opening pilot of the guard segment to the end of the erased segment, or to the end of the first segment of the new turn when lds_slip erased that one too. They reach the two data slots before the opening pilot of the guard segment and the first three slots of the next segment that is not erased, which are its opening pilot and two data slots. The pilot is erased as well, so that neither the noise estimate of lds_demap nor the skew update uses it. The rules do not cover the head pilots of the next sub-block, which reach the last three symbols of a sub-block, except after a failed end check. Those head pilots are erased for a second reason as well. A step at head pilot 1, 2 or 3 fails the end check of the sub-block before it, and the lane of the stepped head starts in the new phase (lds_pll chapter), so the head pilots before the step leave a quarter or a half turn off. Unerased, such a pilot enters the noise estimate of lds_demap at the squared distance of a quarter or half turn, far above that of any clean pilot, and the LLRs of the next superframe shrink (design review SH2). The superframe edge is a FIR edge, but a step can lie in the sof head all the same, which is why the completed check of lane LANES - 1 reaches sub-block 0 of the next superframe. A failed end check marks a change of turn after the last pilot, so segment N - 2 is its guard segment. N is S/P of the tag. ``xout_skew_hdr`` takes the tag's ``hdr`` with the sof beat and holds it until the next one.

Lane k is confirmed when its own clean bit is set and N is at least 8, so a missed head of a sub-block whose pilots all pass with one turn in both polarizations erases neither that sub-block nor the one before it (interface chapter). This holds for lane LANES - 1 as well. Its clean bit is final with the last side write of its own superframe, so ``sb_miss[LANES - 1]`` is confirmed by that bit in the flags above and in the miss count. Only a change of turn in lane LANES - 1 never has a clean next lane (Turns without a clean next lane), because that would take the clean bit of sub-block 0 of the next superframe. The tail status is used as it is.

A sub-block with pilots in all-zero input is never confirmed, because zero pilots fail (slip chapter, Pilot check) and a failed pilot erases a segment by the segment rule, which clears the clean bit.

Turns without a clean next lane
-------------------------------

A change of turn in lane k is kept without further erasure only when the clean bit of lane k + 1 is set. Otherwise segment s of the lane and polarization is erased whenever T_u differs from T_(u+1) for some u with 0 <= u < s, so the erasure starts at the first segment of the new turn and runs to the end of the sub-block. Only changes between segments of the sub-block count. The turn of segment 0 comes from the head decision and is never compared with a turn before it, so a lane whose turn is not 0 from segment 0 on erases nothing by this rule. Lane LANES - 1 has no clean next lane, so every change of turn in it is erased to the end. The rule applies in every format and uses only the side table row of lane k and the clean bit of lane k + 1 in the same buffer. The turn is still applied to every slot as in the slot value table, and the rule only adds the erasure flag. Segment u, in which the turn changes, and the guard segment u - 1 are already erased by the rules above, so the whole sub-block from segment u - 1 on is then erased, for any N.

A symbol shift inside a sub-block moves data or, for a shift of a multiple of P, other pilots under its later in-body pilots. Displaced pilots and QPSK data pass with a random turn, and a 16-QAM or 64-QAM data symbol does so with a chance of 1/4, because a quarter of its points lie beyond the pass margin on both components. When the pilots after the shift share one turn other than the old one from some pilot on, with at least two pilots after that one, the tail rule of the slip chapter takes them for a slip. The head check of the next sub-block, which is meant to erase such a sub-block, itself matches by chance about once in 30 shifts. The shift also moves every later sub-block of the superframe, so lane k + 1 holds data or displaced pilots under all of its pilots. It is clean only when its head decision passes and all its N - 1 in-body pilots agree with it in both polarizations, a chance of (13/64 4^-(N-1))^2 in QPSK (1.5e-10 at N = 8) and less in 16-QAM and 64-QAM. A real slip in lane k leaves lane k + 1 clean unless noise or another event erased one of its segments, so the rule costs a slip the rest of its sub-block only in that case and in the last lane. The clean bit of sub-block 0 of the next superframe is written too late for the readout of lane LANES - 1, which therefore never has a clean next lane. The residuals and the cost are given in the interface chapter.

The flag of a lane without a clean next lane is registered with its side table row (c + 2 to c + 3 in the schedule above), and the first change of turn is found from the row in the same stage as the guard segments. Like the guard segments, these erasures are not counted in ``seg_erased``.

Shifted lanes
-------------

A lane shows foreign pilots when lds_slip set its foreign flag (slip chapter) in either polarization. In QPSK lds_slip writes no foreign flag for a lane and polarization that its lock detector flagged in every segment before the last, so the lanes that pull in after a relock do not erase the lanes before them. A symbol shift in lane k moves every later sub-block, so lanes k + 1 and k + 2 read data or displaced pilots under all their pilots and show foreign pilots unless, in both polarizations, the head decision passes and every in-body pilot escapes the test by chance. A shift in lane k whose own pilots and the head check of sub-block k + 1 pass by chance is therefore erased with the whole of lane k. The second lane is needed at N = 4, where lane k + 1 alone stays quiet after about one QPSK shift in 2,000 (interface chapter). Lane LANES - 2 has only lane LANES - 1 after it.

Lane LANES - 1 has no next lane in time. It is erased whole when it shows foreign pilots itself or the phase check e' of its end check fails, and the tail status of three heads covers a shift after its last in-body pilot. The lock flag in the end fail bit of the lane still erases only the slots of a failed end check.

The erasure applies to every slot of the lane in both polarizations and is not counted in ``seg_erased``. A real slip in lane k + 1 or k + 2 costs lane k as well, and a slip in lane LANES - 1 that its pilots see costs that whole lane. The foreign flags are stored per buffer and lane, ORed over both polarizations, with the side write marked ``last``. The erasure of lane k is formed from the flags of lanes k + 1 and k + 2 of the buffer and joins the sub-block erasure when the side table row is selected (c + 2), as the completed end check of lane LANES - 1 does.

Miss count
----------

The unconfirmed misses of a superframe are counted once, by a registered adder tree (``lds_sum_tree``) of four-input stages. A side write marked ``last`` in cycle w stores the buffer it wrote (``count_buf_q``), and in cycle w + 1, when the clean bits of that buffer are final, the tree takes its unconfirmed misses from the stored tag and clean bits of that buffer. From then on the count does not depend on the write buffer. A ``ctl.first`` in cycle w + 1 switches the lanes to the other buffer while the tree runs, but it changes neither the tag nor the clean bits that the tree counts, because both are written only to the new buffer. The tree ends in cycle w + 1 + D, its sum is compared with ``MISS_LIMIT`` in that cycle, and the result is written into the erase bit of the stored buffer at the end of it.

.. list-table::
   :header-rows: 1

   * - LANES
     - Tree stages D
     - ``MISS_LIMIT``
     - Result in cycle
   * - 4
     - 1
     - 2
     - w + 2
   * - 8, 16
     - 2
     - 2
     - w + 3
   * - 32
     - 3
     - 4
     - w + 4
   * - 64
     - 3
     - 8
     - w + 4
   * - 128
     - 4
     - 16
     - w + 5

There is one erase bit per buffer. It is cleared only by reset, not at ``ctl.first``, and every count rewrites the bit of its own buffer. The last side write comes no later than the cycle of ``ctl.last`` (c), and the bit is applied in the flag stage of the first beat, c + 5. The result is therefore in time at every LANES. Only at LANES = 128 with the last write at c does the tree end in the flag stage itself, and only then is the compare taken from the tree directly, on condition that the stored buffer is the one being read. lds_slip writes its last segment P - 4 cycles before ``ctl.last``, so in the whole design the bit is always stored before it is used. The bit is taken with the first beat of a readout and held for its other beats, because the lanes can write the next superframe into the buffer, and count it, while the last beats are still in the readout pipeline. The tail status is not counted, because it belongs to the next superframe.

``MISS_LIMIT`` is 2 up to LANES = 16. At LANES = 16 a limit of 3 would cut the superframes of clean QPSK traffic erased whole at N of 4 or less from C(16, 2) p^2 = 1.8e-3 to C(16, 3) p^3 = 3.3e-5 (p as in the interface chapter), but a symbol shift in sub-block 13 leaves only the heads of sub-blocks 14 and 15 to miss, and the count would no longer see it. At LANES = 128 the count does not act. Clean traffic misses about 0.5 heads per superframe against a limit of 16, and a shifted or foreign superframe loses its lock after about L / (1 - 2q) heads (fsync chapter), long before its 16th miss, so it is abandoned.

The bound checker ``lds_miss_count_chk`` asserts that the count of a buffer has ended by the flag stage of its first beat, that the tree writes the bit of the buffer of the last side write, and that every readout uses a count made after the tag of its own superframe was stored. Its cover points see a count at or above the limit, a count one short of it, and a count with a confirmed miss left out. The formal proof of the transposer pair (``dv/formal/xpose``, LANES = 4 and S_MAX = 8) checks the erasure of every tracked slot against the count of its superframe with the limit of 2, but N is below 8 there, so no miss is confirmed.
