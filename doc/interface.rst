Interface specification
=======================

Lodestone-CPR takes one beat of LANES symbols per polarization per clock from the polarization-demultiplexing equalizer and delivers, for every input symbol of every superframe it processes, one output slot of six LLRs with a pilot flag and an erasure flag. The block runs on one clock (``clk``) with one asynchronous active-low reset (``rst_n``). LANES is 128 in the product, so one beat is 5,120 input bits. The layout build uses LANES = 8 and the transposer proof LANES = 4. The performance figures of this specification hold at LANES = 128, except the QPSK erasure case of the slip chapter, which states its own size. The layout build is not characterized on the impairment set, where at LANES = 8 in QPSK at 10.43 dB with the tone's peak in the window two of four runs erased 38% and 76% of the data slots while following every rule. Every property below is stated for a general LANES, and S_MAX is 512 in every shipped build.

The arithmetic of each unit is specified in the unit chapters under ``doc/units``. This chapter fixes everything that is seen at the ports and registers.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock, 400 MHz nominal.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous assert, active low. Deassertion must be synchronous to ``clk`` and is synchronized by the integrator.
   * - ``s_axis_tvalid``
     - in
     - 1
     - Input beat valid. Gaps of any length are allowed. There is no ``tready``.
   * - ``s_axis_tdata``
     - in
     - 2 x LANES x 20
     - Input beat, packed as below.
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid. There is no ``tready``, and the sink must take every beat.
   * - ``m_axis_tdata``
     - out
     - 2 x LANES x 36
     - Six 6-bit LLRs per slot, packed as below.
   * - ``m_axis_tuser``
     - out
     - 2 x LANES x 2
     - Pilot and erasure flag per slot.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a superframe.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Byte strobes. A byte whose strobe is low keeps its old value.
   * - ``pprot``
     - in
     - 3
     - Accepted and ignored.
   * - ``prdata``
     - out
     - 32
     - Read data, valid in the access phase.
   * - ``pready``
     - out
     - 1
     - High in every access phase outside reset, so every transfer has zero wait states.
   * - ``pslverr``
     - out
     - 1
     - Error response, valid with ``pready``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled sticky status bits.

Beat packing
~~~~~~~~~~~~

Polarization X sits in the low half of each bus and Y in the high half. Within a polarization, slot i occupies the i-th field from the least significant end, and slot i carries symbol i of the beat in natural order.

.. list-table::
   :header-rows: 1

   * - Bus
     - Field of polarization ``pol`` (0 = X, 1 = Y) and slot ``i``
   * - ``s_axis_tdata``
     - I at bit ``20 (pol LANES + i)``, Q 10 bits higher, both two's complement.
   * - ``m_axis_tdata``
     - LLR ``b`` (0 to 5) at bit ``36 (pol LANES + i) + 6 b``, two's complement.
   * - ``m_axis_tuser``
     - Pilot flag at bit ``2 (pol LANES + i)``, erasure flag one bit higher.

Signal scale
~~~~~~~~~~~~

The upstream equalizer delivers each format on its own fixed grid. The odd-integer constellation unit is 2^g least significant bits of the input, with g = 6 for QPSK, 5 for 16-QAM and 4 for 64-QAM. A 16-QAM point (3, -1) therefore arrives as (96, -32). Inputs outside the 10-bit range are the upstream block's clipping and are processed as they arrive.

Framing
-------

A superframe holds LANES sub-blocks of S symbols, so it is exactly S beats long, and S is S_MAX or S_MAX/2 (512 or 256). Sub-block k occupies beats k S/LANES to (k+1) S/LANES - 1 of its superframe. Symbol n of a sub-block is a pilot when n is 0, 1, 2 or 3 (the head) or a nonzero multiple of P, with P = 32, 64 or 128. Both polarizations carry pilots at the same positions.

A pilot is a QPSK symbol at the outer-ring amplitude o of the active format (o = 1, 3 and 7 in grid units for QPSK, 16-QAM and 64-QAM). Its bits come from the LFSR of polynomial x^15 + x^14 + 1. The state s (15 bits) steps as ``s = {s[13:0], s[14] ^ s[13]}``, and each step yields its new bit 0. The LFSR is loaded from SEED at every superframe start and steps four times at every pilot position, in natural symbol order: the first two bits are the I and Q bits of X, the next two those of Y. Bit value 1 gives +o and 0 gives -o. The LFSR state at the start of sub-block k is the state before its first head pilot.

Symbol mapping
~~~~~~~~~~~~~~

Data symbols use the square constellations with the same Gray labelling on I and Q. A component with m bits (m = 1, 2 or 3) takes the level 2l - 2^m + 1, with l from 0 to 2^m - 1, and carries the Gray code ``l ^ (l >> 1)``, most significant bit first. The I bits come first in a symbol's label, then the Q bits. For 16-QAM the label ``b0 b1 b2 b3`` places I at level index l with ``b0 b1 = gray(l)``.

Output slots
------------

Each input symbol of a processed superframe yields exactly one output slot, in natural order, S beats per superframe, with ``m_axis_tlast`` on the last beat. Superframes leave in the order they entered.

.. list-table::
   :header-rows: 1

   * - Slot
     - LLRs
     - Pilot flag
     - Erasure flag
   * - data, not erased
     - max-log LLRs of the symbol label in fields 0 to 2m - 1, zero above
     - 0
     - 0
   * - data, erased
     - all zero
     - 0
     - 1
   * - pilot
     - all zero
     - 1
     - as the segment it opens

An LLR is positive when bit 0 is the more likely value, and is clipped to the symmetric range -31 to +31. The arithmetic is given in the demapper chapter.

Erasure
~~~~~~~

A slot is erased when any of these holds for its sub-block k and polarization:

- the fsync check of the head of sub-block k missed and the pilots of sub-block k do not confirm it;
- k < LANES - 1, the fsync check of the head of sub-block k + 1 missed and the pilots of sub-block k + 1 do not confirm it;
- k = LANES - 1 and the tail status of the superframe is a miss;
- the pilots of sub-block k + 1 or k + 2 of the superframe show a symbol shift in either polarization, or k = LANES - 1 and the pilots of sub-block k show one or the phase part of its end check fails in either polarization (shifted lanes, lds_xpose_out chapter). Pilots show a shift when the head decision fails, or an in-body pilot passes in another turn than the head decision with the guard margin in QPSK or does not pass with the head turn in 16-QAM and 64-QAM. In QPSK a polarization whose lock detector flagged every segment before the last shows no shift. Every slot of the sub-block is erased in both polarizations;
- the superframe holds at least max(2, LANES/8) heads whose fsync check missed and that the pilots of their own sub-block do not confirm. Every slot of the superframe is erased;
- lds_slip erased its segment, because one of its pilots failed or, in 64-QAM, passed turned by about 12 degrees or more (a loose pilot), its opening and closing pilots disagree (which includes the segment in which a slip occurred), in 64-QAM the BPS of its lane turned by 64/512 turn or more (32/512 with ``BPS.NARROW``) inside it, or fitted the constellation worse on average than 27/20 of the reference lanes over the superframe before, a bound lowered for the first and last segment of the sub-block, whose BPS window is clipped (drift, which also erases the last segment of the sub-block alone), it is the first segment of a new turn and its opening pilot passed without the guard margin, the last segment carries an unconfirmed turn, the pilots of the sub-block show a symbol shift before it, or the phase of the lane at the end of its sub-block differs from the head phase of the next head by about 1/8 turn or more, 7/64 turn in 64-QAM (the slip chapter gives the rules and the bounds);
- the PLL lane of sub-block k and the polarization did not track the carrier during the segment, which shows as too many large phase errors in it or, in QPSK, in an earlier segment of the lane or since the start of the first superframe after a lock, in either case not yet followed by two quiet segments in a row, or at P = 32 in the next segment (the lock detector of the lds_pll chapter gives the bounds). A flagged last segment is erased with the slots of a failed end check;
- in 16-QAM and 64-QAM, the segment is the last of the sub-block and the integrator sample of the lane departed from the median of its lane group in this superframe and in the superframe that the lanes processed before it, departed beyond the far bound, or half the lanes of its group or more departed, by the rules of the lds_pll chapter (Departed lanes). The segment is erased with the slots of a failed end check;
- the slot lies in a guard segment, which is the segment before an erased segment after which the turn changes, or segment N - 2 after a failed end check;
- the slot lies in segment s, the turns of its lane and polarization satisfy T_u != T_(u+1) for some u with 0 <= u < s, and k = LANES - 1 or lds_slip erased a segment of sub-block k + 1 by its segment rule, its tail rule or a lock flag of segments 0 to N - 2 in either polarization (turns without a clean next lane, lds_xpose_out chapter). The turn of segment 0 is never compared with an earlier one, and the turn is still applied to the slot;
- the skew FIR reaches the slot from a change of turn, from its guard segment or from a failed end check (the lds_xpose_out chapter gives the slots);
- the slot is head pilot 0, 1 or 2 of a sub-block and the end check of the sub-block before it in the stream failed. For sub-block 0 that is the end check of the last sub-block of the superframe read out before, completed with the next sof head that lds_fsync delivered, and only when the tail status was not a miss. That head is the head of this sub-block unless the input transposer dropped the superframe between them, and after a drop the check says nothing about a step in the head that it erases. These pilots lie in the old phase when a step lies inside the head;
- the superframe carries ``first_after_lock`` in its header, because it is the first after a lock that the input transposer accepts, or because the FOE word that de-rotates it failed the agreement check of the lds_foe chapter. Every slot of it is erased, pilots included, and its LLRs are zero.

A phase step of a quarter or half turn (a slip) lies in segment s when the first symbol in the new phase, x, satisfies s P < x <= (s + 1) P, so a step at a pilot symbol belongs to the segment before it. For s <= N - 4 the step is corrected from the next pilot. Segment s and the guard segment s - 1 are erased, the turn applies from the pilot at (s + 1) P, and segment s + 1 leaves without the erasure flag, apart from its first three slots, when that pilot passes with the guard margin of the slip chapter. Otherwise segment s + 1 is erased as well, and the output is unerased from the pilot at (s + 2) P. For s = N - 3 and N - 2 the turn also applies from the next pilot, but the tail rule needs two later pilots to confirm a change, so the output is erased from segment s - 1 to the end of the sub-block. For s = N - 1 the end check erases segments N - 2 and N - 1 and head pilots 0 to 2 of the next sub-block. A step at head pilot 1, 2 or 3 lies in segment 0 of its sub-block. The head phase of that sub-block is taken from the pilots in the new phase (lds_pll chapter), so its lane starts in the phase of its data, and the end check of the sub-block before it erases as for a step at pilot 0. That includes the head pilots before the step, which leave in the old phase, in sub-block 0 of a superframe as well. In sub-block 0 no end check completed with their own head reaches them after a tail status that is a miss or after a dropped superframe. They then leave in the old phase with the pilot flag and without the erasure flag unless the sub-block is erased for another reason, and lds_demap leaves them out of the noise estimate because they are decided in another quadrant (lds_demap chapter). The first superframe after a lock or a reset has no end check before its sof head either. It is erased whole, but its pilots feed the noise estimate, which leaves them out in the same way. Segment 0 is erased when the head decision fails or disagrees with the pilot at P. This is how use case 4 is read: after the pilot that follows the step no slot is in the wrong quarter without the erasure flag, and for a step in the first N - 3 segments the output is usable from that pilot whenever it is not weak. In QPSK at the acceptance SNR about 4.4 % of the pilots are weak, and in 16-QAM and 64-QAM every passing pilot has the guard margin. In every format a step is also erased to the end of its sub-block, instead of being corrected from the next pilot, when it lies in the last sub-block of a superframe or the next sub-block has a segment erased by lds_slip (turns without a clean next lane). The share of steps usable from the next pilot is therefore about 0.96 (N - 3)/N (LANES - 1)/LANES in QPSK and (N - 3)/N (LANES - 1)/LANES in 16-QAM and 64-QAM, less the steps whose next sub-block is not clean. The directed phase-step cases place their step in a sub-block whose next sub-block is clean (test plan).

The first superframe after a lock is erased because its frequency word comes from the few heads seen between the hit and its start (four at LANES = 8) and its PLL integrators start from a correction of that word that is only known at its end. The erasure is applied by lds_demap at its output stage, behind every other unit. The skew equalizer, the IQ estimator, the noise estimate and the lane integrator seeds therefore adapt on the superframe as on any other, the skew equalizer and the noise estimate on the slots that lds_slip and lds_xpose_out leave unerased, and lds_mon counts its EVM, pilot bit errors, LLR clips and slips.

lds_fsync sets ``first_after_lock`` in the header of the first superframe that it starts in each framing. That superframe normally starts in lock, and at LANES = 8 it starts while fsync still verifies when a missed head has delayed the lock (fsync chapter). When the input transposer drops that superframe (a commit of S or M made while unlocked, or no free buffer), it moves the flag to the next superframe it accepts, so the blanking and the zero start of the PLL lanes (lds_pll chapter) apply to the first superframe that reaches the lanes after the lock. A commit of S or M made while unlocked drops the first superframe after the lock only when that superframe starts less than S_MAX cycles after the last written superframe (the input transposer chapter). Every such drop, and every drop for want of a free buffer, delays the first superframe with data by one superframe beyond the reacquisition bound below. lds_foe also sets the flag in the header of a superframe whose FOE word failed the agreement check of the lds_foe chapter, so that the superframe is erased and its lanes restart as after a lock.

The pilots of sub-block k confirm it when N = S/P is at least 8 and lds_slip erased no segment of sub-block k by its segment rule, its tail rule or a lock flag of segments 0 to N - 2 in either polarization. Without lock flags this holds exactly when the head decision and every in-body pilot of the sub-block pass with one turn in each polarization. A symbol shift anywhere before the in-body pilots of a sub-block puts data under them, so a confirmed sub-block and the one before it are taken as aligned although the head check missed. The miss still counts in the lock state of lds_fsync. The tail status is never confirmed, because the pilots of the next superframe's sub-block 0 are checked too late for the readout of sub-block LANES - 1. A pilot that reads zero fails in every format, and so does a QPSK pilot of low-level noise (lds_slip chapter, Pilot check). A loss of signal that covers a pilot position of a lane in a polarization therefore confirms no missed head and leaves the segments on both sides of that pilot erased, whether the lock holds or not. A loss that covers no pilot position of a lane, such as a dropout shorter than P between two pilots, leaves its slots in that lane without the erasure flag.

In QPSK every pilot read at shifted positions passes with a random turn. The four head pilots give one turn with a chance of 13/64 and each in-body pilot agrees with it with a chance of 1/4, so a shifted sub-block is confirmed in both polarizations with a chance of (13/64 4^-(N-1))^2. That is 1.5e-10 at N = 8 and smaller at N = 16, whether the head check of the sub-block matches by chance or not. A shift that leaves head pilots 0 to 2 in place (a deletion or insertion at head symbol 3) keeps the head decision at the old turn, so only the in-body pilots read data, and the chance rises to 4^-2(N-1) (3.7e-9 at N = 8). With only pilots 0 and 1 in place the head decision keeps the old turn with a chance of 7/16 per polarization. Without the confirmation the chance is that times the chance match of the head check (about 0.03 at CHECK_THR 96), which is still negligible. At N = 4 (1.0e-5) and N = 2 (2.6e-3) the confirmation would be weak, so a missed head always erases there.

A transmitter that sends a foreign seed puts foreign pilots under every head and pilot position of its superframe. Every head check then matches only by chance, at q = 0.0302 per head on random QPSK symbols at CHECK_THR 96 (fsync chapter), and every pilot passes with a random turn, so a sub-block whose own head and next head both match by chance is left to pilot rules that read nothing. At LANES = 8 the drop needs an excess of L misses, so a lock without earlier misses is dropped with the eighth head of such a superframe when all eight miss ((1 - q)^8 = 78 % at CHECK_THR 96), and the superframe is abandoned. When at least one head matches, the framing outlasts the superframe and the miss count erases it whole instead.

The head pilots come from the LFSR, which restarts from SEED at every superframe, so for a given pair of SEED and foreign seed, S and P the head checks of a foreign superframe do not change from one superframe to the next, apart from heads that noise moves across the threshold. The chance of escape therefore belongs to the seed pair. A pair whose superframe has at most one miss at LANES = 8 escapes the count in every superframe it is sent, and every other pair is caught in every superframe. For independent heads the chance would be q^8 + 8 q^7 (1 - q), which is 1.8e-10 at CHECK_THR 96, 9.0e-7 at 80 and 3.9e-4 at 64 (q from the fsync chapter). The table gives the pairs that escape among all 32,766 foreign seeds, for the SEEDs of the acceptance cases at LANES = 8, from the model's head check without noise (``python3 dv/model/foreign_seeds.py --seed SEED --s 512``, which prints every P and CHECK_THR of the table). The counts depend on S/P only, so S = 256 gives the N = 8 and N = 4 rows at P = 32 and 64.

.. list-table:: Foreign seeds whose superframe escapes the miss count, LANES = 8, S = 512, without noise
   :header-rows: 1

   * - SEED, P
     - CHECK_THR 64
     - CHECK_THR 80
     - CHECK_THR 96
     - Fewest misses at CHECK_THR 96
   * - 0x7FFF, 32
     - 21 (6.4e-4)
     - 0
     - 0
     - 4
   * - 0x7FFF, 64
     - 26 (7.9e-4)
     - 0
     - 0
     - 4
   * - 0x7FFF, 128
     - 93 (2.8e-3)
     - 4 (1.2e-4)
     - 0
     - 2
   * - 0x5555, 32
     - 27 (8.2e-4)
     - 0
     - 0
     - 4
   * - 0x5555, 64
     - 34 (1.0e-3)
     - 0
     - 0
     - 4
   * - 0x5555, 128
     - 49 (1.5e-3)
     - 0
     - 0
     - 3

The protection against a foreign seed is stated for CHECK_THR 96 and above, where no foreign seed escapes for these SEEDs. Independently of the head checks, the pilots of a foreign superframe show a shift in nearly every sub-block, so the erasure of shifted lanes erases every sub-block whose next sub-block shows it, and the last sub-block when it shows it itself. At CHECK_THR 112 the fewest misses are 4 or more in every row. From CHECK_THR 128 on not even a true head without noise matches, because the comparison is strict, so the framing cannot lock. CHECK_THR is a register of 0 to 255, and at 80 or 64 the escaping pairs of the table remain, 1.2e-4 to 2.8e-3 of the foreign seeds. Noise lets a pair near the threshold escape in some superframes. The figures hold for the SEEDs of the table and were not enumerated for other SEEDs. The pilots can also confirm misses by chance, (13/64 4^-(N-1))^2 per sub-block at N of 8 or more.

From LANES = 16 on a foreign superframe is output only while its misses exceed its matches by less than L, and it escapes the count only with at most max(2, LANES/8) - 1 misses, which needs at least LANES - max(2, LANES/8) + 1 chance matches (15 of 16 heads at LANES = 16, 16 q^15 = 2.5e-22 at CHECK_THR 96 for independent heads). At LANES = 128 the lock is dropped long before the end of the superframe, which is abandoned. The count also erases a superframe that holds a symbol shift when enough of the heads after the shift miss without confirmation.

On clean traffic the count erases a superframe whose heads miss at least max(2, LANES/8) times without confirmation. A true QPSK head misses at a rate p of 3.9e-3 at the acceptance SNR under the impairment set (fsync chapter). At LANES = 8 and 16 and N of 4 or less, where no miss is confirmed, about C(LANES, 2) p^2 of the superframes are therefore erased whole, 4.2e-4 at LANES = 8 and 1.8e-3 at LANES = 16. At LANES = 8 the two misses already erase 3.5 of the eight sub-blocks on average, so the count erases about 2.4e-4 of all segments beyond them in QPSK. At N of 8 or more only misses that the pilots do not confirm count, and in 16-QAM and 64-QAM the pilots lie at far higher SNR. At LANES = 128 the limit of 16 lies far beyond the 0.5 misses expected per superframe. The bit-accurate model gave the following on clean traffic with the impairment set at LANES = 8 and S = 512, counted over every output superframe but the first and the last (``python3 dv/model/erasure_causes.py CASE --snr SNR --p P --superframes 300 --seed 11``, 150 superframes for 16-QAM and 64-QAM).

.. list-table:: Miss count on clean traffic at the acceptance SNR, LANES = 8
   :header-rows: 1

   * - Case, Es/N0, P
     - Heads missed
     - Not confirmed
     - Superframes erased whole
   * - ``top_dir_accept_qpsk``, 10.43 dB, 128
     - 4 of 2,376
     - 4
     - 0 of 297
   * - ``top_dir_accept_qpsk``, 10.43 dB, 64
     - 7 of 2,376
     - 0
     - 0 of 297
   * - ``top_accept_16qam``, 17.17 dB, 128
     - 0 of 1,176
     - 0
     - 0 of 147
   * - ``top_dir_accept_64qam``, 25.58 dB, 128
     - 0 of 1,176
     - 0
     - 0 of 147

These runs are too short to show the rate of whole erasures, which rests on the miss rate above. With the 4 unconfirmed misses of 2,376 heads at P = 128 it would be 8e-5 per superframe.

A longer run at 9.8 dB, below the acceptance SNR, with P = 128 (N = 4, where no miss is confirmed) measures the rate itself. Over 2,994 superframes (six runs of ``python3 dv/model/erasure_causes.py top_dir_accept_qpsk --snr 9.8 --p 128 --superframes 502 --seed SEED`` with SEED 11, 101, 201, 301, 401 and 501) 123 of 23,952 heads missed (p = 5.1e-3) and 3 superframes were erased whole, 1.0e-3 per superframe (2.1e-4 to 2.9e-3 at 95 %). C(8, 2) p^2 gives 7.4e-4 from the measured miss rate, and 2.3e-3 from the miss rate of 9.1e-3 that the fsync chapter gives at 9.8 dB and P = 64. At 10.43 dB the derived figure is the 4.2e-4 above.

The heads that follow sub-block LANES - 1 in the stream are the first heads of the next superframe. The tail status of a superframe is a match when the first valid beat to leave lds_fsync after the eof beat of this superframe is a sof beat, in lock, and the fsync checks of the first three heads of that superframe all match, with the beat of the third head at most 2S - S/LANES cycles after that eof beat, S of this superframe, and no abandon or other sof beat before it. In every other case it is a miss, so a new framing, which starts with valid beats in the verify state, never gives the tail status. Because lds_fsync delays the sof and eof beats of one framing by the same number of cycles after the input beats that complete them, the limit applies equally between those input beats. A loss of lock after the superframe, a longer gap before the next one and the end of the stream therefore erase sub-block LANES - 1, so the last sub-block never leaves unconfirmed. A next superframe that is dropped still gives its head checks. On clean traffic the three heads raise the share of last sub-blocks erased by the tail status from p to about 3p (p as above).

Apart from a false lock (about 6e-7 per superframe of hunting in QPSK at the acceptance SNR, see the fsync chapter), the rules leave a slot in the wrong quarter, or a slot that a symbol shift moved, without the erasure flag only in these cases:

- two slips inside one segment cancel, so that both of its pilots agree;
- two neighbouring pilots on the same side of a slip are turned by noise, so that the change of turn is placed two segments away from the slip (the slip chapter gives the chance);
- in QPSK, the pilot just before a slip is turned by noise into the new quarter and still passes with the guard margin, so the segment after it keeps its turn without erasure (about 1e-5 per slip at a symbol error rate of 2e-3, and about 4e-6 at the margins measured at 10.43 dB);
- a slip happens after the last in-body pilot of a sub-block and noise hides it from the end check, or a second slip in the same segment undoes it before the last symbol of the sub-block;
- a symbol shift in sub-block k leaves moved symbols, in the wrong quarter or in the right one, and the head check that erases the sub-block (the next sub-block's, or the tail status) passes by chance, the miss count stays below its limit, and the pilots of sub-blocks k + 1 and k + 2 of the superframe (only k + 1 for k = LANES - 2) show no shift in either polarization. For k = LANES - 1 all three heads of the tail status match by chance, and neither the pilots of the sub-block nor the phase part of its end check show the shift. The chances are given below;
- a sub-block that lies wholly after a symbol shift in QPSK, or whose pilots carry a foreign seed in any format while the framing stays locked, passes its own head check and the next one by chance, its superframe holds fewer unconfirmed misses than the miss count needs, and the pilots of the next two sub-blocks, or of the sub-block itself when it is the last, show no shift by chance. Those pilot positions hold data, displaced pilots or foreign pilots as well, so the chance per sub-block is at most that of the previous item.

The shift residuals were measured at S = 512 and at the acceptance SNR of each format (10.43 dB in QPSK, 17.17 dB in 16-QAM and 25.58 dB in 64-QAM) with ``python3 dv/model/shift_residual.py --format FORMAT --p P --lanes LANES --shifts SHIFTS --seed SEED``. It passes random shifts through the bit-accurate pilot decision, head decision, foreign flag, segment rule, tail rule and end check of lds_slip, the head erasure, the miss count, the erasure of turns without a clean next lane and of shifted lanes of lds_xpose_out, the tail status of three heads and the head check of lds_fsync. Each trial deletes or inserts 1 to 64 symbols, as the recovery stress does, or exactly ``--length`` symbols, at a uniform position after the head of a sub-block drawn from 0 to LANES - 1 (``--sub-block`` fixes it) or just before it (``--place whole``), and adds Gaussian noise. The shifted sub-block and the three after it are simulated, the sub-blocks of the next superframe after the last lane, and every later head of the superframe misses with the chance that the run measures on noisy random data at its start. Each lane starts from its own head phase on the nearest quarter of the carrier and is otherwise recovered ideally, so phase noise, the tone, imbalance and the lock detector are left out, and so is the loss of lock that abandons most shifted superframes at LANES = 128. A segment counts when it holds a moved symbol or lies in the wrong quarter and leaves without erasure. No segment left in the wrong quarter in any run under the rules before the miss count, which already held the erasure of turns without a clean next lane, so the table gives the moved segments.

.. list-table:: Shifts that leave a segment with moved symbols without erasure
   :header-rows: 1
   :widths: 31 23 23 23

   * - Format, P, LANES, seed and shifts
     - Before the miss count
     - With the miss count
     - With shifted lanes and the tail of three heads
   * - QPSK, 64, 8, seed 1, 50,000
     - 497, 9.9e-3
     - 208, 4.2e-3 (3.6e-3 to 4.8e-3)
     - 0, below 7.7e-5
   * - QPSK, 32, 8, seed 2, 20,000
     - 244, 1.2e-2
     - 82, 4.1e-3
     - 0, below 1.9e-4
   * - QPSK, 128, 8, seed 3, 20,000
     - 179, 9.0e-3
     - 73, 3.7e-3
     - 0, below 1.9e-4
   * - QPSK, 128, 8, sub-block 6 only, seed 15, 20,000
     - 150, 7.5e-3
     - 150, 7.5e-3
     - 0, below 1.9e-4
   * - QPSK, 128, 8, sub-block 7 only, seed 14, 20,000
     - 195, 9.8e-3
     - 195, 9.8e-3
     - 0, below 1.9e-4
   * - QPSK, 64, 128, seed 7, 20,000
     - 212, 1.1e-2
     - 43, 2.2e-3
     - 0, below 1.9e-4
   * - QPSK, 128, 128, seed 13, 20,000
     - 149, 7.5e-3
     - 26, 1.3e-3
     - 0, below 1.9e-4
   * - 16-QAM, 64, 8, seed 4, 20,000
     - 77, 3.9e-3
     - 30, 1.5e-3
     - 0, below 1.9e-4
   * - 16-QAM, 128, 8, seed 8, 20,000
     - 89, 4.5e-3
     - 40, 2.0e-3
     - 0, below 1.9e-4
   * - 16-QAM, 64, 8, shifts of exactly 64, seed 6, 20,000
     - 179, 9.0e-3
     - 45, 2.3e-3
     - 0, below 1.9e-4
   * - 64-QAM, 64, 8, seed 5, 20,000
     - 64, 3.2e-3
     - 27, 1.4e-3
     - 0, below 1.9e-4
   * - 64-QAM, 32, 8, seed 9, 20,000
     - 65, 3.3e-3
     - 25, 1.3e-3
     - 0, below 1.9e-4
   * - QPSK, 64, 8, wholly shifted sub-block, seed 11, 20,000
     - 1, 5.0e-5 (in the wrong quarter)
     - 0, below 1.9e-4
     - 0, below 1.9e-4
   * - QPSK, 128, 8, wholly shifted sub-block, seed 12, 20,000
     - 0, below 1.9e-4
     - 0, below 1.9e-4
     - 0, below 1.9e-4

The 95 % intervals are given in parentheses or as upper bounds. The head check of the next sub-block matched by chance after 3.1e-2 to 3.4e-2 of the QPSK shifts and 2.0e-2 to 2.6e-2 of the 16-QAM and 64-QAM shifts, and about a third of those left a moved segment before the erasure of shifted lanes. The miss count removes most shifts in early sub-blocks at LANES = 8 and nearly all but the last 16 sub-blocks at LANES = 128, and leaves sub-blocks LANES - 2 and LANES - 1 as before, where only one head or the tail status follows.

The runs bound the residual only to about 1e-4 per shift, so it is derived from the chance that the pilots of a shifted lane show nothing. QPSK is the worst case. A QPSK data symbol read at a pilot position passes with the guard margin in another turn than the head decision with a chance of about 0.72 (3/4 for the turn and 0.96 for the margin at 10.43 dB), so a shifted lane whose head decision passes shows no foreign pilot in either polarization with a chance of at most 0.28^(2(N - 1)): 4.8e-4 at N = 4, 1.8e-8 at N = 8 and 2.6e-17 at N = 16. The head decision itself passes on data with a chance of 13/64 per polarization, but the chance match of the head check that the shift needs makes it likely, so it is taken as 1. In 16-QAM and 64-QAM a data symbol fails the head turn with a chance of 15/16, and a displaced pilot (a shift of a multiple of P) with a chance of 3/4, so their residuals are lower. No lane after a shift was quiet in more than 4 of 20,000 trials in any run (2e-4, unconditioned on the head check).

- Sub-blocks 0 to LANES - 3: the rate of the middle column (at most 4.2e-3) times the quiet chances of the next two lanes, at most 4.2e-3 (4.8e-4)^2 = 1e-9 per shift at N = 4.
- Sub-block LANES - 2: 7.5e-3 at N = 4 (sub-block 6 row) times 4.8e-4, 3.6e-6 per shift in that sub-block.
- Sub-block LANES - 1: 9.8e-3 at N = 4 (sub-block 7 row, made with a tail of one head) times the chance that the other two tail heads match as well, (0.028)^2 = 7.9e-4, times about 1/4 for the phase part of the end check, which must pass in the polarization that the old end check did not test, 1.9e-6 per shift in that sub-block.

Per random shift that gives about 3.6e-6/8 + 1.9e-6/8 = 7e-7 at N = 4 and LANES = 8, below 1e-6 with little margin, and 2.4e-7 at N = 8 and 16, where the sub-block LANES - 2 term vanishes. At LANES = 128 the two last sub-blocks carry 1/64 of the shifts, about 4e-8. A sub-block wholly after the shift (the second residual) passes its own and the next head check by chance in 7.5e-4 to 9.0e-4 of the shifted sub-blocks (``--place whole``), and its next two lanes are shifted as well, so it leaves at most 9.0e-4 times 4.8e-4 = 4.3e-7 per shifted sub-block in sub-block LANES - 2 at N = 4 and far less elsewhere. A superframe at LANES = 8 that holds one shift therefore leaves a moved or wrong segment with a chance of about 7e-7 plus 3.5 times 4.3e-7/8, below 1e-6.

In QPSK a lane and polarization flagged by its lock detector in every segment before the last raises no foreign flag (lds_slip chapter). ``shift_residual.py`` leaves the lock detector out, so its runs do not change with this rule, and the derivation above must also allow for next lanes that their flags hold down. A lane after a shift takes its head phase from data and starts up to an eighth of a turn from the carrier. Through the bit-accurate PLL lanes at 10.43 dB, with the head phase of the third superframe after a lock drawn at random (``python3 dv/model/lock_detect.py --random-head --p P --snr 10.43 --seeds 1 2 ... 20``, 5,120 lanes and polarizations per P and S), such a lane was flagged in every segment before the last in 8 trials at P = 64 and S = 256 (N = 4, 1.6e-3), in none at P = 128 and S = 512 (N = 4) and in none of 15,360 at N of 8 or more. No lane was flagged in any segment in the settled superframes before and after it. With 1.6e-3 per lane and polarization the quiet chance of a lane at N = 4 rises from 4.8e-4 to (0.28^3 + 1.6e-3)^2 = 5.5e-4, the term of sub-block LANES - 2 to 4.2e-6 and the residual to about 7.6e-7 per shift at LANES = 8, still below 1e-6. At N of 8 or more it stays about 2.4e-7. At N = 2 (S = 256, P = 128) the rule rests on segment 0 alone, and 329 of the 5,120 lanes (6.4 %) were held down, so a lane after a shift there is quiet with about 0.33 per polarization instead of 0.28, and no residual is derived for N = 2. A shift in a superframe in which the lanes still pull in after a lock is not covered either, because its next lanes may be flagged throughout.

A real quarter-turn slip loses the rest of its sub-block to the erasure of turns without a clean next lane when the next sub-block is not clean, and in every slip of the last sub-block of a superframe. The share of sub-blocks that are not clean is printed by ``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED``, which runs the bit-accurate model of the whole design with the impairment set at LANES = 8 and counts superframes 1 to 59. On commit cd685c7 with SEED 11, 101, 201, 301 and 401 it is 80 of 2,360 sub-blocks (3.4 %) in QPSK at 10.43 dB and 155 of 2,360 (6.6 %) at 9.8 dB. With ``--format 16qam --snr 17.17`` and ``--format 64qam --snr 25.58`` and SEED 11, 101 and 201 it is 3 of 1,416 (0.21 %) and 4 of 1,416 (0.28 %), the 64-QAM share with the loose pilots of the slip chapter. A slip outside the last sub-block loses the rest of its sub-block with that chance. In the same runs the rule alone erased 5 segments, all in QPSK at 9.8 dB. Runs of ``shift_residual.py --place slip`` give lower shares (1.1 % and 2.4 % in QPSK), because they carry no lock flags, imbalance or phase noise.

A lane that does not track the carrier is caught by its pilots, by its lock detector or, in 16-QAM and 64-QAM, by the departure of its integrator sample from its group median. The pilots miss it when its frequency error is near a multiple of 1/(P T). In 64-QAM they also catch a lane that drifts beyond the test phases of lds_bps, when the output at a pilot is turned by about 12 degrees or more (loose pilots) or the end check reaches 7/64 turn, and the drift rule of lds_slip catches one whose output stays within those bounds but whose BPS angle walks or whose BPS misfit rises inside a segment, the last segment included (Drift in the lds_slip chapter). A lane that drifts less leaves its segment degraded but normally in the right quarter. In QPSK the lock detector holds its flag from the start of the first superframe after a lock and from every segment that reaches ``LOCK_LIMIT`` until two segments in a row count at most ``LOCK_CLEAR``, and at P = 32 a segment that reaches the limit also flags the segment before it. A turning or partly turning QPSK segment then leaves unflagged only when its lane settled on two segments in a row while it turned, or when a lane that had settled starts to turn in a segment that counts below the limit and, at P = 32, is followed by another. None of the turning or partly turning segments measured in the lds_pll chapter left unflagged, and no rate is given for a lane that starts to turn while settled, which happens only when a superframe after the first after a lock starts a lane far from the carrier. The detector misses 16-QAM at P = 32 and 64, and 64-QAM, where it is off. The departure check restarts a lane whose sample at symbol S - 16 lies more than 25 MHz from its group median, from that median or, when half its group or more restarts, from the FOE target. It erases only the last segment of a superframe, and only when the lane lies more than 37.5 MHz from the median for the second time in a row, lies more than 75 MHz from it, or does so with half its group or more. Lanes that are off together pull the median toward them, so with six or seven of 16 lanes off together they restart only from about 33 to 37 MHz, and a 64-QAM lane beyond the pull-in limit of about 35 MHz can then stay off and leave its last segment wrong. With half the group off together and less than 50 MHz from the other half, no lane restarts, and up to 75 MHz no last segment is erased. It also misses a lane that turns within the superframe of a first departure below 75 MHz, which was not seen in 230 first departures (below 1.6e-2 per first departure at 95 %, lds_pll chapter) and left one wrong last segment in the 300 draws 11000 to 11299 of the recovery stress at LANES = 128 before the 64-QAM end bound erased it (``top_lanes128/stress_depart_64qam``), a lane that runs off after that sample, the segments before the last of the superframe in which it departs, and a group whose lanes are off together in the same direction. On clean traffic at the acceptance SNRs and KI 10 it erases right last segments in about 2.1e-4 of the sub-blocks, above the 1e-4 per sub-block allowed for false end checks, 13 of the 15 measured in the second to fourth superframe after a lock (lds_pll chapter). The check runs only at KI of 10 or more, because below KI 10 the samples of lanes in lock spread beyond its bounds. No lane departs, restarts or is flagged there, and a 16-QAM or 64-QAM lane that does not track is caught only by its pilots, the end check and, in 16-QAM at P = 128, the lock detector. Software should therefore keep KI at 10 or more in 16-QAM and 64-QAM. The rates measured over the recovery stress of the bit-accurate model are given in the lds_pll chapter. The trend of the integrator seed of a polarization is held over a superframe that started any of its lanes from the FOE window target, but a restart from the group median moves it by the jump of the restarted lanes divided by LANES. By calculation, at LANES = 8 a 64-QAM group whose lanes that restart from the median lie more than about 280 MHz from it in sum can then run away together, and its segments leave wrong without erasure wherever the error passes near a multiple of 2^20/P words (Trend after a restart in the lds_pll chapter).

An FOE word a whole alias (2^20/P words) away from the carrier turns the data between pilots while the pilots, which lie P symbols apart, see no turn. Where such a word would start the PLL lanes, as the second word after a lock or the word after a switch of lds_fsync does, the lanes follow it and the lock detector cannot be relied on. The agreement check of the lds_foe chapter lets a refined word of one window through only when its mixed estimate lies in the inner half of its alias interval or a second word confirms the interval, and erases the superframe otherwise. An aliased word still leaves without erasure when the mixed estimate is off by more than one and a half alias limits, when a second word lies on the same alias, when the check right after a failed one takes it with no second word, or when the word comes from a tracking update with SHIFT of 1 or more, which is not checked. A tracking window whose coarse angle lies 32,768 words or more from the coarse word is not applied, so that one superframe sent with a foreign seed while the framing stays locked cannot carry the coarse word past the alias limit. A foreign window within that distance by chance (about one in sixteen) moves it by at most 2^15 / 2^SHIFT words. The lds_foe chapter gives the measured rates.

Which superframes are output
----------------------------

The block outputs a superframe when fsync starts it (in lock, or in verify after a missed head, see the fsync chapter), the input transposer accepts it and fsync keeps the framing until its last beat has entered. Everything else is counted, never output:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Counter
   * - Superframe starts while no input buffer is free
     - dropped whole
     - ``SF_DROPPED``
   * - First superframe carrying a committed S or M that differs from its predecessor's
     - dropped whole
     - ``SF_DROPPED``
   * - Second superframe after a commit that halves S
     - dropped whole
     - ``SF_DROPPED``
   * - Framing dropped or replaced before the last beat of a superframe entered
     - abandoned, nothing of it is output
     - ``SF_ABANDONED``

With a fixed S and M, full-rate input without gaps drops nothing. The two commit rules exist because a shorter S or a different BPS window would otherwise make the next superframe's lane results or window reads overlap those of the previous one.

Configuration
-------------

Every run-time mode sits in a shadow bank of registers. Writing COMMIT makes the whole shadow bank pending. The pending bank is copied to the active bank in one cycle. While fsync is locked or has a superframe in progress, that is the next superframe start that fsync makes, and otherwise it is the cycle after the COMMIT write. fsync starts a superframe in the second cycle after the cycle in which the input beat holding its symbol 0 is accepted, so a COMMIT whose access phase is at most one cycle after that beat applies to that superframe. A superframe carries a copy of the active configuration from its start to its last output beat, and every unit applies the configuration of the superframe it is working on, so a mode change takes effect at exactly one superframe boundary at every unit.

The two load requests of COMMIT (``LOAD_C`` and ``LOAD_SKEW``) travel with the first superframe that starts at or after the apply. The IQ estimator loads C before the first symbol of that superframe in the lanes, and the skew equalizer loads the taps before its first beat. The values loaded are C and the taps of the configuration that the superframe carries.

When the input transposer drops or abandons the superframe that holds a request, the request moves on to the next superframe that it accepts, and again from there if that one is abandoned. Every request is therefore applied exactly once, by the first superframe at or after the apply that the input transposer writes completely, also when the commit changes S or M. Requests that meet on one superframe are merged into one load of each kind. A request carried from an earlier commit and a request of a later commit thus make a single load with the values of the later commit, which that superframe carries. A carried request of one kind and a new request of the other are both applied. A reset clears every carried request.

A load is applied only when that superframe reaches the lanes, which for a halving commit is the third superframe that starts at or after the apply, and later when a superframe is abandoned. Its values are read from the configuration of that superframe, and the load is seen only in C_READ and TAP_READ. A later commit should therefore keep C and the skew taps of the shadow bank unchanged until these registers have moved to the loaded values, which they show exactly when the freeze bits were committed with the load.

Freeze bits are configuration. A frozen estimator keeps its value and ignores its updates for every superframe that carries the bit.

Register map
------------

All registers are 32 bits wide. Reserved bits read as zero and ignore writes. An access to an address outside the map returns PSLVERR with no effect. A write to a read-only register returns PSLVERR with no effect.

Shadow bank
~~~~~~~~~~~

Each shadow register reads back its shadow value. Its active value reads at the same offset plus 0x200. A write while a commit is pending returns PSLVERR and has no effect, and so does a write whose value is out of range for a field, as listed.

.. list-table::
   :header-rows: 1
   :widths: 10 14 40 16 20

   * - Offset
     - Name
     - Fields
     - Reset
     - Refused values
   * - 0x010
     - FRAME
     - [1:0] FMT (0 QPSK, 1 16-QAM, 2 64-QAM), [4] S_HALF, [9:8] P_SEL (0 P = 32, 1 P = 64, 2 P = 128)
     - FMT 1, S_HALF 0, P_SEL 1
     - FMT 3, P_SEL 3
   * - 0x014
     - SEED
     - [14:0] SEED
     - 0x7FFF
     - 0
   * - 0x018
     - SYNC
     - [3:0] K, [7:4] L, [15:8] HUNT_THR, [23:16] CHECK_THR
     - K 4, L 8, HUNT_THR 104, CHECK_THR 96
     - K 0, L 0
   * - 0x01C
     - FOE
     - [0] TRACK, [7:4] SHIFT
     - TRACK 1, SHIFT 4
     -
   * - 0x020
     - PLL
     - [3:0] KP, [11:8] KI, [16] JOINT
     - KP 4, KI 10, JOINT 0
     -
   * - 0x024
     - BPS
     - [5:0] M, [8] B16, [9] NARROW
     - M 32, B16 0, NARROW 0
     - odd M, M below 16 or above 48
   * - 0x028
     - IQ
     - [3:0] MU, [8] FREEZE_X, [9] FREEZE_Y
     - MU 8, freezes 0
     -
   * - 0x030
     - C_X0
     - [15:0] c00, [31:16] c01 of polarization X
     - 0x0000_4000
     -
   * - 0x034
     - C_X1
     - [15:0] c10, [31:16] c11 of X
     - 0x4000_0000
     -
   * - 0x038
     - C_Y0
     - as C_X0 for Y
     - 0x0000_4000
     -
   * - 0x03C
     - C_Y1
     - as C_X1 for Y
     - 0x4000_0000
     -
   * - 0x040
     - SKEW
     - [3:0] MU, [8] FREEZE
     - MU 10, FREEZE 0
     -
   * - 0x044
     - DEMAP
     - [7:0] LLR_SCALE, [31:16] NOISE_DEFAULT
     - LLR_SCALE 64, NOISE_DEFAULT 0x0400
     -
   * - 0x080 to 0x0B4
     - SKEW_TAP
     - Tap t = 14 pol + 7 dim + n (dim 0 = I, 1 = Q, n = 0 to 6) sits at 0x080 + 4 (t div 2), bits [11:0] for even t and [27:16] for odd t
     - 1024 for n = 3, zero otherwise
     -

Range of the loop gains and step sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

KP and KI of PLL and MU of IQ and SKEW accept every value of their fields. The design is characterized over the values below for each format. Any other value is accepted and leaves the output unspecified, because a loop can then diverge or fall behind the impairment set and data can leave wrong without erasure.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - QPSK
     - 16-QAM
     - 64-QAM
   * - PLL KP
     - 3 to 5
     - 4 to 6
     - 4 to 5
   * - PLL KI
     - 8 to 13
     - 10 to 15
     - 10 to 12
   * - IQ MU
     - 4 to 15
     - 5 to 11
     - 5 to 8
   * - SKEW MU
     - 4 to 15
     - 5 to 10
     - 5 to 10

In 16-QAM and 64-QAM the range of KI starts at 10 because the departure check of the PLL lanes runs only from KI 10 on (lds_pll chapter), although KI 8 and 9 meet the conditions below in 16-QAM. Above the upper edges of IQ MU and SKEW MU, C and the skew taps move too slowly from their reset values for the BER condition. Larger values after C and the taps have converged were not characterized. The profile without laser phase noise (KP 7 and SKEW MU 12 in 16-QAM) lies outside these ranges, because it was chosen for a channel without laser phase noise and tone.

A value is in the range when the bit-accurate model, with every other register at reset, S = 512 and P = 64, meets these conditions:

- no segment leaves with more than a quarter of its counted bits wrong and without erasure,
- the first superframe with data is at most the third after the first superframe after the lock, and every later superframe carries data,
- counted from the second superframe after the lock, the hard-decision BER of the unerased data is at most 1.25 times that of the reset values, and the erased share of the output slots at most 2 points above theirs.

The model was run at LANES = 8 on three channels of ten superframes per format and value, at the acceptance SNR of the format (10.43, 17.17 and 25.58 dB) with the impairment set, the 300 MHz offset, the tone at its steepest slope in mid-stream and a quarter turn at a random symbol of the sixth superframe. Every edge and the value beyond it were run again at LANES = 128 on one channel of five superframes. IQ MU 12 in 16-QAM failed the BER condition there (1.33 against 1.22 at LANES = 8) and is left out. KP 6 and KI 14 in QPSK, KI 9 in 64-QAM, SKEW MU 4 in 16-QAM and 64-QAM and SKEW MU 11 in 16-QAM passed there but not at LANES = 8, and are left out as well. KP 5 in 64-QAM missed the erased share at LANES = 8 by 0.3 points on the three channels and met every condition on three more (``--seeds 4 5 6``) and at LANES = 128 on two channels, so it is kept. KI 13 to 15 in 64-QAM passed at LANES = 8 but failed the BER condition at LANES = 128 (1.36, 6.9 and 8.1 times, the last two with 23% and 34% of the slots erased), and a second channel gave the same verdicts for KI 12 and 13. Every other verdict was the same. On the same channels 30 dB above the acceptance SNR (``--snr-offset 30``) every edge left no segment wrong without erasure and brought data in time. The other edges with the least margin are KP 3 in QPSK (a BER ratio of 1.23 at LANES = 8 and 1.24 at LANES = 128) and IQ MU 11 in 16-QAM (1.13 and 1.23). ``python3 dv/model/gain_range.py`` prints the verdict of every value of every field and format at LANES = 8, and ``python3 dv/model/gain_range.py --lanes 128 --seeds 1 --superframes 5 --field FIELD --formats FORMAT --values VALUE ...`` runs the product size.

Operating profiles
~~~~~~~~~~~~~~~~~~

Two sets of loop and window registers have been characterized for 16-QAM. The acceptance profile is the setting of the impaired acceptance cases (1 MHz linewidth, the 140 MHz tone, imbalance and skew). The profile without laser phase noise is meant for a link whose carrier phase changes only by a residual frequency offset. It lowers the proportional gain of the PLL and the LMS step sizes of C and of the skew taps, which trades tracking speed for less loop and adaptation noise. Software selects a profile by writing the four registers below and COMMIT. Every other register, FRAME and SEED included, is unaffected.

.. list-table::
   :header-rows: 1
   :widths: 12 28 30 30

   * - Register
     - Field
     - Acceptance profile
     - Without laser phase noise
   * - PLL
     - KP, KI, JOINT
     - 5, 11, 1
     - 7, 11, 1
   * - BPS
     - M, B16, NARROW
     - 48, 0, 1
     - 48, 0, 1
   * - IQ
     - MU
     - 8
     - 10
   * - SKEW
     - MU
     - 10
     - 12

With IQ MU 10 and SKEW MU 12, C and the skew taps move four times more slowly than with the acceptance profile, so the convergence of C within 2^18 symbols is stated for the acceptance profile only. A link that starts with a large imbalance or skew should converge with the acceptance profile first.

The profile without laser phase noise was chosen on the floating-point model, with AWGN only at 16.54 dB and no carrier offset, on four channels with the data and noise seeds (11, 12), (21, 22), (31, 32) and (41, 42). The ``awgn`` case of the product-size testbench and the model tests use seeds 1 and 2, so they took no part in the choice. The figure of merit was the BER over all four channels, five superframes each after the first, divided by the closed-form 16-QAM BER. The candidates were compared in three steps, each keeping the best of the step before: 20 pairs of loop gains (KP 5 to 8, KI 11 to 15) with the acceptance BPS and step sizes, five BPS settings (B = 32 over +/-pi/8 with M = 48, 40 and 32, B = 32 over +/-pi/4 and B = 16 over +/-pi/8, with M = 48), and nine pairs of step sizes (IQ MU 8 to 10, SKEW MU 10 to 12). Every candidate and its figure is listed in the loss budget chapter, section "Profile without laser phase noise", which ``python3 dv/model/awgn_profile.py`` writes. Several of the lower gains (KP 7 with KI 13 to 15, and KP 8 with KI 11) lose lanes in the first superframes of the floating-point model, whose first frequency estimate is coarser than that of lds_foe, so four pairs of lower gains were run in the bit-accurate model instead, on the channel of seeds 11 and 12 (fixed-point loss chapter, section "Lower loop gains"). None of them was better than the profile by more than the noise of the count.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C44_5331
   * - 0x004
     - BUILD
     - RO
     - [15:0] LANES, [31:16] S_MAX
   * - 0x100
     - COMMIT
     - RW
     - Write [0] COMMIT, [1] LOAD_C, [2] LOAD_SKEW. Read [0] pending. A write with COMMIT set while pending returns PSLVERR. A write with COMMIT clear has no effect.
   * - 0x104
     - STATUS
     - RO
     - [1:0] sync state (0 hunt, 1 verify, 2 lock), [2] commit pending, [3] FOE out of range
   * - 0x108
     - IRQ_STATUS
     - W1C
     - Sticky bits: [0] lock gained, [1] lock lost, [2] superframe dropped, [3] superframe abandoned, [4] slip corrected, [5] pilot failed, [6] FOE out of range, [7] C saturated, [8] skew tap saturated, [9] LLR clipped, [10] commit applied
   * - 0x10C
     - IRQ_ENABLE
     - RW
     - One enable per IRQ_STATUS bit. Not shadowed, acts at once. Reset 0.
   * - 0x110
     - SNAPSHOT
     - WO
     - Writing [0] copies every counter into its snapshot register and clears the live counter, in one cycle.
   * - 0x114
     - FOE_WORD
     - RO
     - [17:0] current FOE frequency word, two's complement, in units of 2^-20 turns per symbol
   * - 0x120 to 0x12C
     - C_READ
     - RO
     - Current C, in the layout of C_X0 to C_Y1
   * - 0x140 to 0x174
     - TAP_READ
     - RO
     - Current skew taps, in the layout of SKEW_TAP
   * - 0x180 to 0x1FC
     - counters
     - RO
     - Snapshot registers, listed in the monitor chapter
   * - 0x210 to 0x2B4
     - active bank
     - RO
     - Active value of the shadow register at the offset minus 0x200

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle
     - Outcome
   * - Shadow write and the commit taking effect
     - The write is refused with PSLVERR, because the commit is pending in that cycle.
   * - COMMIT write and a superframe start
     - The commit becomes pending and takes effect at the next superframe start, or in the next cycle while fsync is neither locked nor has a superframe in progress.
   * - W1C of a status bit and an event that sets it
     - The bit stays set.
   * - SNAPSHOT write and a counting event
     - The snapshot holds the count before the event, and the live counter restarts at the event's increment.
   * - IRQ_ENABLE write and a set
     - The level of ``irq`` follows the new enable from the next cycle.
   * - Load request carried past a dropped or abandoned superframe and a load of a later commit
     - One load is made, by the first superframe at or after the later apply that the input transposer writes completely, with the values of the later commit.
   * - Load request carried past a dropped or abandoned superframe and a later commit without a load
     - The carried request loads C or the taps of the later commit.

Counters saturate at their maximum and never wrap.

Reset
-----

There is one clock domain and one reset. While ``rst_n`` is low every flop of control state is cleared, ``pready``, ``pslverr``, ``m_axis_tvalid``, ``m_axis_tlast`` and ``irq`` are low, input beats are ignored and the registers hold their reset values. RAM contents are not cleared and are never read before they are written.

In the first cycle with ``rst_n`` high the block accepts an input beat, which fsync takes as the first beat of its hunt, and an APB transfer may start its setup phase. The access phase of that transfer completes with zero wait states.

A reset in mid-traffic loses every superframe in flight without output. Reacquisition then starts from the first beat after reset.

Reacquisition
-------------

The block has reacquired when a superframe leaves that is not wholly erased. After a reset, a loss of lock or a return of the signal, that superframe starts less than three superframes (3 S input beats) after the later of these input beats: the first beat of restored signal (the first input beat whose symbols all carry the signal), and the beat with which the old lock was dropped (``lock_lost``), or the first beat after the reset. The hunted superframe is not output, the next one is the first after lock and leaves wholly erased, and the one after it carries data. This holds whenever ``(h0 + K - 1) S / LANES + 8 < S``, with h0 = max(4, 3 + ceil(12 LANES / S)), which is true at the reset values of SYNC for both S at LANES = 8 and 128, provided the hunt of the first superframe after that beat succeeds and at most one of its verifying checks misses at K up to 7, and none at K of 8 or more. The hunt fails when no candidate of that superframe passes, or when a false hit for a candidate that starts in the (h0 - 3) S / LANES - 3 input beats before it holds verify while the true hit comes. A loss of signal upstream can deliver all-zero input or low-level noise. A candidate with a head in zeros never passes, and one with heads in noise passes only when every head carries a tenth of the head energy, which no false candidate around a return of the signal did in the model runs of the fsync chapter (Hunt). Only false hits on signal therefore count, after a loss delivered as zeros or as noise alike. They come with a probability of about 1.3e-3 per reacquisition at LANES = 128 and S = 256 with P = 128 (fsync chapter, Reacquisition). A lock needs K consecutive matching heads, or K + 1 after one miss (at K up to 7), and a second miss drops the framing. When one miss carries the verify past the hunted superframe (at LANES = 8), fsync starts the next superframe while it still verifies, and that superframe is the first after lock as usual. When the FOE word acquired at the end of the first superframe after the lock fails the agreement check of the lds_foe chapter, the next superframe is erased as well, and data follows one superframe later than the bound. The check after a failure never fails, so this costs one superframe and no more. After a relock without a change of SEED, the refined tracked word of the old lock, where there is one, takes part in the check, which then fails only where the mixed estimate of the window is aliased or the carrier has moved. In QPSK, a relock whose hit comes after the close beat of its superframe (lds_foe chapter), as the hit of every switch of lds_fsync does at LANES = 8, keeps the tracked FOE word of the old lock when the SEED has not changed and the mixed word of the relock lies within 24,576 words of it (Kept word in the lds_foe chapter). A lock after a hunt never keeps it, because its hit comes before the last close beat of the hunted superframe, and neither does any other relock whose hit comes before the close beat. A carrier that moves by 0.4 to 1.2 GHz at a relock that keeps the word starts the lanes of the first superframe after the lock from the old word. Its lost lanes restart in the next superframe from the target of a window that also holds the heads of the acquisition (Carried acquisition window in the lds_foe chapter), and data can still come later than the bound when that target lies beyond the pull-in of the lanes or the step bound of the lds_foe chapter drops that window (``top_directed8/insert_move_qpsk`` brings data in time). In 16-QAM and 64-QAM at LANES = 8 with P = 128 the word acquired at the end of the first superframe after a lock is not refined, and transmitter skew leaves it with an error that is fixed for a given SEED, S and P and can lie beyond the pull-in of the 64-QAM lanes. Where it does, the lanes stay lost and their output is erased, and data comes later than the bound, after a relock or a first lock alike (Unrefined word at P = 128 in the lds_foe chapter). The measured rates at S = 256 and a skew of 0.1T are 23 in 120 framing jumps in 64-QAM and 13 in 120 in 16-QAM, and 1 in 60 and 3 in 40 first locks, and they are higher at 0.15T and 0.2T. The miss count (Erasure) erases the first superframe with data whole when max(2, LANES/8) or more of its heads miss without confirmation, at about the rate it has on clean traffic (4.2e-4 per superframe in QPSK at the acceptance SNR, LANES = 8 and N of 4 or less, and 1.8e-3 at LANES = 16). Data then follows one superframe later than the bound, and a check of the bound reports a late reacquisition.

The same bound holds from a transmitter change while the old framing is still locked, such as a symbol deletion, a framing jump or a new SEED whose superframes start elsewhere. The change is counted from the first input beat from which the input follows the new framing with the SEED, S and P of the active bank. While locked, fsync keeps hunting and verifies a new framing beside the locked one, and it takes the new framing over as soon as that framing has K consecutive matching heads (K + 1 after one miss) and the old one has an excess of three misses. A new framing with one miss that is still short of its lock at the end of its first superframe is taken over into verify at that point, under the same condition on the old one. As for any reacquisition, the hunt of the first new superframe must succeed and at most one of its checks may miss (none at K of 8 or more). The candidate slot must also be free when the new framing is found. A false candidate holds it at a given beat with a probability of about 5.6e-4 at LANES = 8 and 1.9e-3 at LANES = 128 (fsync chapter). At LANES = 8 at most two of the first seven old heads after the change may match by chance, and at LANES = 128 the chance matches do not matter. Such a takeover pulses ``lock_lost``, and ``lock_gained`` with the lock, and abandons the superframe in progress. The fsync chapter gives the timing and the probabilities.

Latency
-------

The end-to-end latency, from the first beat of a superframe at ``s_axis`` to its first beat at ``m_axis``, is fixed for a given S and is at most 2S + 160 cycles when the superframe's beats arrive without gaps.
