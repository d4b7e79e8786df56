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
   * - ``bps_slip_angle``
     - in
     - angles_t
     - Phase turned by the BPS for the pair on ``bps_slip_pq``, per lane and polarization.
   * - ``bps_slip_fit``
     - in
     - fits_t
     - Misfit of the BPS for the pair on ``bps_slip_pq``, per lane and polarization (lds_bps chapter).
   * - ``pll_slip_end``
     - in
     - angles_t
     - End phase difference of the PLL lanes, held from the last symbol of a superframe (lds_pll chapter).
   * - ``pll_slip_lock``
     - in
     - lock_flags_t
     - Lock flags of the PLL lanes, one for the even and one for the odd segments (lds_pll chapter).
   * - ``bps_slip_next_ctl``
     - in
     - lane_ctl_t
     - The value ``bps_slip_ctl`` will have in the next cycle.
   * - ``bps_slip_next_cfg``
     - in
     - cfg_t
     - The value ``bps_slip_tag.hdr.cfg`` will have in the next cycle.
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
     - Side-table writes, one segment of every lane and polarization per write. The last write of a superframe is marked ``last`` and carries the cut and the foreign flag of every lane and polarization.
   * - ``slip_xout_end``
     - out
     - end_wr_t
     - Result of the end check and drift flags of the last segments, one write per superframe in the cycle of ``slip_xout_ctl.last``.
   * - ``slip_mon_stat``
     - out
     - slip_stat_t
     - Event counts per cycle and polarization.

The format, P and S of a superframe are taken from ``bps_slip_tag.hdr.cfg`` in the cycle of ``bps_slip_ctl.first``.

The pilot positions, the segment count and the other commands of the lanes (``slip_cmd_t``) are decoded one cycle ahead, from ``bps_slip_next_ctl`` and ``bps_slip_next_cfg``, which ``lds_bps`` drives from the stage before its output register. The command reaches the lanes from registers, one copy for every group of ``CMD_GROUP`` = 16 lanes, so that each copy drives 16 lanes (one group when LANES is 16 or fewer). Each copy sits in its own ``always_ff`` block marked ``keep``, because synthesis would otherwise merge the identical flops into one.

The lanes therefore see in every cycle the command decoded from ``bps_slip_ctl`` and ``bps_slip_tag`` of that cycle, in every field they read, and every cycle in this chapter counts from ``bps_slip_ctl`` as before. This holds as long as the next-cycle ports lead ``bps_slip_ctl`` by exactly one cycle and ``bps_slip_ctl`` is zero in the first cycle after reset. ``lds_bps`` meets both, because its output stage is reset. The fields decoded from the symbol itself (``pilot``, ``first``, ``qam``, ``level``, ``margin``, ``segments`` and ``end_check``) have no reset and the check pipeline fields reset to zero. In the first cycle of a reset the symbol fields still hold the decode of the interrupted cycle, which at most loads pipeline registers of a lane that are rewritten before they are read.

Pilot reference
---------------

The LFSR of lane k is loaded with ``sb_lfsr[k]`` at symbol 0 and steps four times at every pilot position n of the sub-block (n = 0, 1, 2, 3 and every nonzero multiple of P below S), as in the interface chapter. The four new bits are, in order, the I and Q bits of X and the I and Q bits of Y. A bit of 1 gives ``+o 2^g`` and a bit of 0 gives ``-o 2^g``, with o the outer level and g the grid shift of the format. This gives the pilot t = (t_I, t_Q) of each polarization.

Pilot check
-----------

The four candidates of a pilot are the BPS output turned by k quarter turns, c_0 = p'', c_1 = q'', c_2 = -p'' and c_3 = -q'', with exact negation. Their distances to the pilot are

``e_k = |c_k,I - t_I| + |c_k,Q - t_Q|``.

The pilot's turn k is the k with the smallest e_k, and among equal distances the lowest k. The pilot passes when both components of c_k lie on the pilot's side by at least the pass margin A of the format, ``c_k,I sgn(t_I) >= A`` and ``c_k,Q sgn(t_Q) >= A``, and their sum on that side reaches the pass sum D, ``c_k,I sgn(t_I) + c_k,Q sgn(t_Q) >= D``. It fails otherwise.

.. list-table::
   :header-rows: 1

   * - Format
     - A in input least significant bits
     - A in grid units
     - D in input least significant bits
     - G in input least significant bits
   * - QPSK
     - 1
     - 1/64
     - 32
     - 24
   * - 16-QAM
     - 48
     - 1.5
     - 0
     - 48
   * - 64-QAM
     - 64
     - 4
     - 0
     - 64

A component exactly at the margin passes. A passing pilot is strong when both components of c_k also lie on the pilot's side by at least the guard margin G of the format, and weak otherwise. Only the guard segments use this.

In 64-QAM a passing pilot is loose when the magnitudes of the two components of c_k differ by ``LOOSE`` = 48 input least significant bits (3 grid units) or more, ``||c_k,I| - |c_k,Q|| >= 48``. A pilot lies on a diagonal, so a pilot turned by phi gives a difference of 224 sin(phi), and the bound is reached at 12.4 degrees, where the outer points of the data next to it no longer lie in their decision regions. Only the segment rule uses this (Loose pilots below). A half turn keeps both magnitudes, so the lanes form the difference for p'' and q'' only. The margin leaves a true pilot 1.5 grid units of noise per component in 16-QAM and 3 grid units in 64-QAM. A 16-QAM data symbol that is not an outer corner fails with every turn, and so does a 64-QAM symbol with a component of magnitude 1 or 3. The largest failing level, 1 in 16-QAM and 3 in 64-QAM, lies 0.5 and 1 grid unit inside the margin. A 64-QAM symbol whose components both have magnitude 5 or 7 passes.

A QPSK pilot fails only on an axis while q'' is exactly p'' turned by a quarter turn, which holds when C is a multiple of the identity. When both components of p'' are nonzero, one candidate then lies inside the pilot's quadrant and every candidate at the same or a smaller distance lies there too. A symbol with a zero component gives four candidates on the axes and fails in every turn. Where C or rounding makes q'' differ from that turn, a QPSK symbol close to an axis can also fail. A symbol shift in QPSK therefore shows mostly as changed turns rather than failed pilots, and is caught by the tail rule below, by the head checks of lds_fsync and by the erasure of turns without a clean next lane in lds_xpose_out.

A loss of signal that the equalizer delivers as all-zero input reaches lds_slip as p'' = q'' = 0, apart from the few symbols that the skew FIR reaches from the signal at its edges. Zero pilots fail in every format, so a silent head fails, the segments on both sides of a silent pilot are erased by the segment rule, and no silent pilot can confirm a missed head in lds_xpose_out or take part in the tail rule, the guard segments or the foreign flag as a passing pilot. The QPSK margin of one least significant bit exists for this case. With a margin of 0 a zero pilot passes in turn 0, so every pilot of a silent sub-block agrees with every other.

The equalizer can also deliver the loss as low-level noise. A noise pilot whose components are both nonzero clears the margin with a random turn, and it takes the head turn with a chance of 1/4, in which case no rule erases its segments. The QPSK pass sum D of 32, half the pilot level, fails such pilots. A pilot at the level fails D only when noise pulls its two components towards the origin by more than 96 LSB together, so at the SNRs of use case 2 D adds few failures to those of the margin. D was chosen over a larger margin A by the bit-accurate runs below. The escapes count the noise seeds 1 to 24 in which a silent data slot of ``top_dir_silence_qpsk`` at LANES = 8 leaves without the erasure flag, with the silence replaced by noise from stream symbol 10,187 for 66 symbols. That covers the pilot at 64 of sub-block 3 of superframe 2 and ends before the pilot at 128. The erased share is the mean of the five runs of ``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`` (SEED 11, 101, 201, 301 and 401), and the last column is the model count of ``top_directed8/qpsk_erasure`` (``python3 dv/top/top_directed8/gen.py DIR qpsk_erasure``, ``model_erased_segments`` in its meta file).

.. list-table:: Escapes of noise pilots and cost in noise erasures, QPSK
   :header-rows: 1

   * - Rule
     - Escapes at 1, 2, 3, 5 and 10 LSB
     - Erased at 9.8 dB
     - Erased at 10.43 dB
     - ``qpsk_erasure`` (limit 28)
   * - A = 1
     - 5, 7, 10, 7, 5
     - 2.88 %
     - 1.41 %
     - 24
   * - A = 4
     - 0, 0, 2, 5, 3
     - 3.38 %
     - 1.79 %
     - 44
   * - A = 8
     - 0, 0, 0, 0, 1
     - 5.40 %
     - 2.99 %
     - 57
   * - A = 12
     - 0, 0, 0, 0, 1
     - 8.29 %
     - 5.05 %
     - 116
   * - A = 16
     - 0, 0, 0, 0, 0
     - 12.86 %
     - 8.61 %
     - 187
   * - A = 1, D = 16
     - 0, 0, 0, 1, 2
     -
     -
     -
   * - A = 1, D = 32
     - 0, 0, 0, 0, 0
     - 3.01 %
     - 1.48 %
     - 24

Every margin from 4 up breaks the limit of ``qpsk_erasure``, because true pilots at 9.8 dB often carry one component close to an axis. Their components seldom both lie close to the origin. At 0.2 of the input level C saturates at a gain of 2, so the pilots reach lds_slip with components of about 26 and pass D. On ``python3 dv/model/low_level.py top_dir_level_qpsk --snr 17`` the mean erased share of output superframes 2 to 11 is 5.0 % with A = 1 alone and 5.6 % with D, and no segment leaves wrong without erasure. The table rows for A of 4 to 16 and for D = 16 were taken with the model constants changed for the run. Under A = 1 alone, the noise of 2 LSB of ``top_directed8/silence_noise_qpsk`` leaves a segment of X wrong without erasure.

A loss that covers no pilot position of a lane leaves the slots of that lane without the erasure flag, because no rule reads the data symbols between two pilots. A dropout shorter than P that lies between two pilots is such a loss. Its slots leave with zero LLRs when the loss is delivered as zeros and with random hard decisions when it is delivered as noise.

The four head pilots (n = 0 to 3) give one decision for the head. Each passing head pilot votes for its own k. The head's k is the turn with the most votes, the lowest k among equal counts, and the head passes when that turn has at least three votes. A failing head pilot does not vote.

Segments and turns
------------------

Segment s (s = 0 to N - 1, N = S/P) covers symbols s P to (s + 1) P - 1 of its sub-block. Outcome i (i = 0 to N - 1) is the head decision for i = 0 and the check of the pilot at i P otherwise, and it consists of a turn k_i and a pass or fail. Segment s is opened by outcome s and, for s < N - 1, closed by outcome s + 1. The last segment has no closing pilot in its lane. Two outcomes agree when both pass with the same turn, so a failed outcome agrees with nothing.

Every segment gets an applied turn T_s and an erasure flag from three rules that run per lane and polarization. The segment rule decides each segment from its own pilots and, in 64-QAM, from the drift of its lane inside it, the tail rule erases the rest of a sub-block whose pilots show a symbol shift, and the end check erases the last segment when the lane leaves its sub-block in another quarter than the head that follows it. The erasure of a segment is the OR of the three rules and of the lock flag that its PLL lane raised for it (Lock flags below). lds_xpose_out adds the sub-block erasure of the interface chapter.

Segment rule
~~~~~~~~~~~~

With ``T_-1 = 0``:

.. list-table::
   :header-rows: 1

   * - Segment
     - Condition
     - T_s
     - Erased
   * - s < N - 1
     - outcomes s and s + 1 agree
     - k_s
     - no
   * - s < N - 1
     - otherwise
     - T_(s-1)
     - yes
   * - N - 1
     - outcome N - 1 passes and k_(N-1) = T_(N-2)
     - k_(N-1)
     - no
   * - N - 1
     - outcome N - 1 passes and k_(N-1) differs from T_(N-2)
     - k_(N-1)
     - yes
   * - N - 1
     - outcome N - 1 fails
     - T_(N-2)
     - yes

A slip between the pilots s P and (s + 1) P therefore erases segment s, which holds both the old and the new quarter, and the new turn applies from the pilot at (s + 1) P on. Segment s - 1, and segment s + 1 when the pilot at (s + 1) P is weak, are erased as guard segments (below). A pilot that fails, or that disagrees with both neighbours while they agree with each other, erases the two segments it touches and turns nothing. The last segment takes the turn of its opening pilot and is erased when that turn is not the one the segment before it applied, so an unconfirmed turn in the last segment is flagged and never left as a wrong quarter. The turn of a failed pilot is arbitrary, so a failed last pilot keeps T_(N-2).

The turn can only change from one segment to the next after an erased segment, because two agreeing pilots give the same turn. Such a change marks the segment before it as one that may hold symbols of both quarters.

Loose pilots
~~~~~~~~~~~~

A 64-QAM PLL lane that stops tracking drifts away from the carrier over hundreds of symbols while its phase errors stay as small as those of a lane in lock. lds_bps follows the drift only up to its outermost test phase (about 22 degrees with ``BPS.NARROW`` and 44 degrees without), and beyond it the output turns by a fraction of a quarter that no pilot reads as a turn. Both pilots of a segment can then pass in the same quarter while a quarter or more of its data bits are wrong. The segment rule therefore takes a loose in-body pilot as failed. The two segments it touches are erased and keep the turn applied before them, and a loose last pilot erases the last segment and keeps T_(N-2). The head decision, the tail rule, the foreign flag and ``pilot_fail`` take a loose pilot as passing, so a loose pilot never cuts a sub-block or erases other lanes as shifted lanes.

A lane that drifts after its last in-body pilot is caught by the 64-QAM bound of the end check (End check below) instead. Neither rule sees a lane whose output stays within 12.4 degrees of the carrier at its pilots and within 7/64 turn at its last symbol. The drift rule below covers such lanes.

The rules were measured in the bit-accurate model at LANES = 128 with ``python3 dv/model/lock_detect.py --tight --case CASE --lanes 128``, which runs a case with and without them and judges every segment of every output superframe after the first after a lock on the hard decisions of the demapper input. A segment is wrong when more than a quarter of its counted data bits are wrong. The acceptance channel with the acceptance registers is ``top128_track_64qam`` (KP 5, KI 11, joint mode, M 48, ``BPS.NARROW``, eight superframes, the steepest slope of the tone in the middle), run with ``--case-seeds 11 21 31``. The channel with the reset registers is ``qam64_impaired`` with ``--set '{"superframes": 8, "tone_cross": null}' --case-seeds 11 21``.

.. list-table:: Loose pilots and the 64-QAM end bound at LANES = 128, 64-QAM with the impairment set
   :header-rows: 1
   :widths: 34 14 18 17 17

   * - Case
     - Segments
     - Wrong and unerased, without and with the rules
     - Erased without the rules
     - Erased with the rules
   * - ``top128_track_64qam``, seed 11
     - 12,288
     - 2, 0
     - 209
     - 223
   * - ``top128_track_64qam``, seed 21 (the case file)
     - 12,288
     - 2, 0
     - 336
     - 354
   * - ``top128_track_64qam``, seed 31
     - 12,288
     - 3, 0
     - 132
     - 152
   * - ``qam64_impaired``, reset registers, seeds 11 and 21
     - 24,576
     - 0, 0
     - 70
     - 74
   * - ``top128_stress_depart_64qam`` (P = 32)
     - 12,288
     - 1, 0
     - 128
     - 138
   * - ``top128_stress_resize_64qam``
     - 18,432
     - 1, 0
     - 555
     - 622

On the acceptance channel with the acceptance registers the rules erase 0.11 % to 0.16 % more segments. Judged on the run without the rules, 12 of the 14, 16 of the 18 and 17 of the 20 added segments of the three seeds held at most a quarter of their data bits wrong, and the others are the wrong segments of the table. On clean traffic at LANES = 8 (``python3 dv/model/erasure_causes.py --format 64qam --snr 25.58 --superframes 62 --seed SEED``, superframes 1 to 59) the rules raised the erased segments from 0 to 2 of 7,552 with seed 11 and from 0 to 4 with seed 101, from 3 loose pilots in 13,216. That is about 3e-3 per sub-block, or 0.04 % of the segments, far below the 2 % that the QPSK erasures from noise are allowed. The allowance of 1e-4 per sub-block of the End check section concerns false end checks, and the loose pilots alone would not meet it. With ``--format 16qam --snr 17.17 --seed 11`` the erasures are unchanged (20 of 7,552), because neither rule acts outside 64-QAM.

Drift
~~~~~

A 64-QAM segment can also leave wrong while both of its pilots pass in one quarter. After a quarter step the BPS of some lanes turns the output back to the right quarter 20 to 90 symbols later, before the next pilot, and a PLL lane that stops tracking drifts beyond the outermost test phase of ``BPS.NARROW``, where the output is turned by a fraction of a quarter that no pilot reads as a turn. The segment rule therefore also erases a 64-QAM segment whose lane drifts inside it, the last segment of the sub-block included.

Two statistics are kept for the open segment of every lane and polarization:

- the walk, the largest ``min(d, 512 - d)`` with ``d = (B(j) - B(sP)) mod 512`` over the symbols j from the opening pilot s P to the closing pilot (s + 1) P, or to S - 1 in the last segment, where B(j) is the angle on ``bps_slip_angle`` for symbol j and the opening pilot of segment 0 is symbol 0;
- the misfit sum F_s, the sum of ``bps_slip_fit`` over the P symbols s P to (s + 1) P - 1 of the segment.

The walk catches a lane that the BPS turns inside the segment. The misfit catches a lane that drifts beyond the test phases, where the angle stays at the outermost test phase and every test phase fits badly. It is judged against the reference R of the polarization, which is formed over the superframe before from the reference lanes 0 to G - 1, with G = 8, or LANES when LANES is below 8. At every segment close the G sums F_s of these lanes are ranked, the G/4 largest and the G/4 smallest are left out, and the H = G/2 sums in the middle are added to R. With G below 4 every sum is kept (H = G). The last segment closes at symbol S - 1 and adds its sums over symbols (N - 1) P to S - 1 like every other segment. A segment drifts when

- its walk reaches W, 64/512 turn (``WALK_QAM64``), or 32/512 turn with ``BPS.NARROW`` set (``WALK_QAM64_NARROW``), whose test phases span half the range, or
- its mean misfit is at least 27/20 of the mean of the reference and at least ``FIT_FLOOR`` = 12 above it, ``20 F_s 2^k >= 27 R`` and ``F_s 2^k >= R + 12 H S`` with ``2^k = H S / P`` (``FIT_RATIO_NUM`` and ``FIT_RATIO_DEN``), where segments 0 and N - 1 face the lower bound given below.

The ranking keeps one or two reference lanes that lose their signal or drift in a segment out of R. Such a lane misfits far above the others. The smallest sums are left out as well, so that the kept sums stay centred on the typical lane. Equal sums are ranked by lane number, which does not change R. On clean traffic the kept sums of ``top128_track_64qam`` at LANES = 8 average 0.998 times the mean of all eight from the third superframe after the lock on (``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 8 --set '{"superframes": 10}' --silences '[]'``), so the bounds are nearly those of the mean of the reference lanes.

A ratio to the traffic of the superframe before is used because the misfit of a lane that tracks grows with the noise, M and the BPS range, so a bound on its absolute value would hold for one SNR and one set of registers only. R holds for the next superframe only when that has the same format, S, P, M and BPS settings (``BPS.B16``, ``BPS.NARROW``) and is not the first after a lock. Without it only the walk judges. The two conditions are met together when ``20 F_s`` reaches B, the larger of ``ceil(27 R / 2^k)`` and ``20 (ceil(R / 2^k) + 12 P)``. That bound is formed once per polarization, so each lane compares 20 F_s with it.

The BPS window of a symbol closer than M/2 to either end of the sub-block is clipped by the sub-block (Window and decision in the lds_bps chapter), and its window sum, and with it the misfit, shrinks with the share of the window that remains. That share averages 3/4 over the M/2 symbols next to an end, and M/2 never exceeds P, so segments 0 and N - 1 sum about ``1 - M / (8 P)`` of the misfit of an inner segment. They are judged against a bound lowered by the same factor, and drift by their misfit when ``20 F_s`` reaches ``E = B - floor(B M / (8 P))``. E is formed once per polarization beside B. With S = 256 and P = 128 both segments of a sub-block are edge segments. Without the lower bound an edge segment needed a mean misfit of about 1.5 times its own clean mean at M = 48 and P = 64. Noise draw 178 of ``top128_track_64qam`` at LANES = 128 then left the last segment of sub-block 74 of X in output superframe 1 without erasure, with 98 of its 378 counted bits wrong in ``top_lanes128/track_draw178_64qam`` and more than a quarter wrong in the model (``python3 dv/model/lock_detect.py --tight --drift --case top128_track_draw178_64qam --lanes 128``). The lower bound erases it.

The table gives the mean misfit of segment 0 and of segment N - 1 against the mean of the inner segments on clean traffic, over lanes 0 to 7 of both polarizations from the third superframe after the lock on, with ``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 8 --set '{"superframes": 62, "p": P, "skew": SKEW, "model": {"pll_kp": 5, "pll_ki": 11, "pll_joint": 1, "bps_m": M, "bps_narrow": 1}}' --silences '[]'`` at 25.58 dB.

.. list-table:: Mean misfit of the edge segments over that of the inner segments, 64-QAM at LANES = 8
   :header-rows: 1
   :widths: 8 8 14 14 14 14 14 14

   * - M
     - P
     - 1 - M / (8 P)
     - Segment 0, 0.1T
     - Segment N - 1, 0.1T
     - Segment 0, no skew
     - Segment N - 1, no skew
     - Inner mean misfit, 0.1T and no skew
   * - 16
     - 32
     - 0.938
     - 0.942
     - 0.941
     - 0.919
     - 0.932
     - 11.6, 4.1
   * - 16
     - 64
     - 0.969
     - 0.962
     - 0.972
     - 0.951
     - 0.966
     - 11.5, 4.1
   * - 16
     - 128
     - 0.984
     - 0.978
     - 0.987
     - 0.977
     - 0.984
     - 11.4, 4.1
   * - 32
     - 32
     - 0.875
     - 0.872
     - 0.876
     - 0.840
     - 0.853
     - 24.7, 9.8
   * - 32
     - 64
     - 0.938
     - 0.927
     - 0.940
     - 0.906
     - 0.929
     - 24.5, 9.8
   * - 32
     - 128
     - 0.969
     - 0.960
     - 0.971
     - 0.951
     - 0.962
     - 24.3, 9.8
   * - 48
     - 32
     - 0.812
     - 0.804
     - 0.810
     - 0.755
     - 0.777
     - 38.5, 16.4
   * - 48
     - 64
     - 0.906
     - 0.892
     - 0.907
     - 0.859
     - 0.894
     - 38.2, 16.3
   * - 48
     - 128
     - 0.953
     - 0.941
     - 0.954
     - 0.927
     - 0.942
     - 37.9, 16.3

At 0.1T the edge segments lie within 0.015 of the factor, so the lower bound puts them on a par with the inner segments. Without skew they lie up to 0.057 below it, segment 0 lower than segment N - 1, and their bound stays somewhat higher against their own mean. There the mean of the reference is below 34, so the floor decides both bounds. A factor fitted to these runs would depend on the skew, while the plain factor lowers the bound of an edge segment by at most 0.005 more than its own mean falls in any row.

The floor decides where the mean misfit of the reference lies below about 34. A segment spans little more than one BPS window, so its mean spreads widely, and the spread falls less than the mean on a clean channel. A ratio alone therefore erases many right segments where the mean is small. Without skew the mean of the acceptance channel falls to less than half its value at 0.1T, and with the ratio alone (``FIT_FLOOR`` set to 0 in the model for the run) the rule added 431 of 7,680 segments at 25.58 dB with seed 11 of the table below, every one with under 2 % of its bits wrong. At 0.1T the ratio decides.

A segment s < N - 1 that drifts is erased with its side write and keeps the turn of the segment rule. The write counts as a segment-rule erasure, so the lane is not clean for lds_xpose_out. The drift flag of the last segment is known only at symbol S - 1 and travels as ``drift[pol][k]`` in the end write. lds_xpose_out erases the last segment with it and nothing else, so it is neither an end check nor does it erase the guard segment, the skew FIR slots or the next head pilots. The flag never changes a turn and is never set outside 64-QAM.

The rule was measured in the bit-accurate model with ``python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 8 --set '{"superframes": 62, "skew": SKEW, "snr_db": SNR}' --case-seeds 11 101 401``, which runs the acceptance channel with the acceptance registers with and without the rule and judges every segment of every output superframe after the first after a lock on the hard decisions of the demapper input (Loose pilots above). The added segments are judged on the run without the rule. Every row covers 2,880 sub-blocks (23,040 segments), and sub-blocks count per polarization.

.. list-table:: Drift rule, 64-QAM at LANES = 8 with the impairment set
   :header-rows: 1
   :widths: 12 10 18 12 20 16

   * - SNR (dB)
     - Skew
     - Wrong and unerased, without and with the rule
     - Segments added
     - Added with under 1/16 (under 2 %) of their bits wrong
     - Sub-blocks with an added segment
   * - 25.58
     - 0.1T
     - 1, 0
     - 86 (0.37 %)
     - 77 (53)
     - 71
   * - 24
     - 0.1T
     - 1, 0
     - 85 (0.37 %)
     - 64 (40)
     - 65
   * - 23
     - 0.1T
     - 1, 0
     - 110 (0.48 %)
     - 83 (36)
     - 84
   * - 25.58
     - 0
     - 0, 0
     - 59 (0.26 %)
     - 54 (52)
     - 50
   * - 24
     - 0
     - 0, 0
     - 56 (0.24 %)
     - 50 (49)
     - 48
   * - 23
     - 0
     - 0, 0
     - 49 (0.21 %)
     - 46 (42)
     - 44

The wrong segment at 25.58 dB and 0.1T is the one of seed 401, superframe 20, Y, lane 0 (LP6 in the design review). At LANES = 128 without skew, ``python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 128 --set '{"skew": 0.0}' --case-seeds 11`` (eight superframes at 25.58 dB) adds 13 of 12,288 segments, all with under 2 % of their bits wrong, and leaves no wrong segment. The rule erases 0.21 % to 0.48 % more segments and adds 1.3 to 1.8 segments with under 2 % of their bits wrong per 100 sub-blocks. That is far above the 1e-4 per sub-block that the End check section allows for false end checks, which the rule leaves as they were, and well inside the 2 % of segments that the QPSK erasures from noise are allowed. Requiring both statistics at once left the wrong segment of noise draw 28, whose angle walks only 22/512 turn, without erasure.

The rule leaves no wrong segment in the noise draws 1, 6, 7, 28, 61, 77, 79, 87, 96, 127 and 178 of ``top128_track_64qam`` at LANES = 128 (``python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 128 --set '{"noise_seed": DRAW}'``), where eleven are left without it. Over the eleven draws it adds 412 of 135,168 segments (0.30 %), 219 of them with under 2 % of their bits wrong. Draws 2 to 40 other than 6, 7 and 28 leave no wrong segment with or without the rule, and the rule adds 1,396 of their 442,368 segments (0.32 %), 812 of them with under 2 % of their bits wrong. The wrong segments of draws 28, 79 and 178 are also erased in ``top_lanes128`` (``track_draw28_64qam``, ``track_draw79_64qam``, ``track_draw178_64qam``). The segment of draw 178 was left without erasure before segments 0 and N - 1 had their own bound. E never exceeds B, so the edge bound erases every segment that the inner bound erased. The other draws and ``top_dir_accept_64qam`` with the reset registers were not run with the present rule.

A walk that lasts exactly one symbol at a closing pilot sets the flags of both segments next to it, because that symbol is the last of the walk of one segment and the reference of the next.

The misfit part has two known limits:

- At G = 8 a loss in one or two of the reference lanes within a segment leaves R nearly unchanged, because their sums rank at an end and are left out, but the middle then moves by one or two ranks. A loss in three or more of them within one segment raises R for the next superframe, and the bound rises with it. Measured with ``python3 dv/model/lock_detect.py --case top128_track_draw28_64qam --lanes 128 --silences SILENCES`` on the first superframe after the lock, R of X rises by 0.6 % with zeros on symbols 70 to 169 of lane 0 (``top_lanes128/track_draw28_gap_64qam``), by 0.5 % with zeros on symbols 70 to 109 of lane 5, by 0.1 % with a zero sub-block in lane 3, by 4.8 % with zero sub-blocks in lanes 2 and 6, and by 50 % with zero sub-blocks in lanes 1, 4 and 7. The sum of every symbol of lanes 0 to 7 rises by 5.6 %, 2.8 %, 22 %, 47 % and 71 % in the same runs. In none of them does the wrong last segment of lane 74 of X in the next superframe leave without erasure. Nor does it with zeros on symbols 192 to 255 of sub-blocks 2 and 6 (``--silences '[[66752, 64], [68800, 64]]'``, R of X up by 1.4 %) or of sub-blocks 1, 4 and 7 (``--silences '[[66240, 64], [67776, 64], [69312, 64]]'``, up by 7.6 %), where its walk stays below W and only its misfit against E erases it. At G = 4 only one sum is left out at each end, so a loss in one reference lane moves the middle by one rank and a loss in two of them enters R. With ``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 4 --set '{"superframes": 6}' --silences SILENCES``, R of X formed over the fourth superframe rises by 10.7 % (39,289 to 43,479) with a zero sub-block in lane 1 (``'[[6656, 512]]'``) and by 124 % (to 88,240) with zero sub-blocks in lanes 1 and 2 (``'[[6656, 512], [7168, 512]]'``). Below G = 4 every sum is kept, and a loss in any reference lane enters R.
- R formed over the first superframe after a lock lies above that of steady traffic, because the lanes are still settling in it, and it judges the second superframe. With ``python3 dv/model/lock_detect.py --case top128_track_64qam --lanes 8 --set '{"superframes": 10}' --silences '[]'`` it is 88,385 in X and 87,692 in Y, against 79,200 and 78,761 over the second superframe and 73,688 to 77,579 from the third on, which is about 17 % above steady traffic. In ``top128_track_draw28_64qam`` at LANES = 128 it is 90,448 in X against 82,542 over the second superframe (9.6 % above). The second superframe after a lock therefore faces bounds raised by as much. R is still formed over the first superframe, because without it the second would be judged by the walk alone, and the wrong last segment of lane 74 of X in draw 28, which lies in the second superframe, is erased by its misfit and not by its walk.
- R holds across a load of C (``LOAD_C``), a change of ``IQ.FREEZE_X`` or ``IQ.FREEZE_Y``, a commit of the PLL gains and a step of the input level, although each of them moves the misfit of every lane. A rise of the misfit at such a change can erase much of the superframe in which it takes effect, all of it right data, and the raised R then weakens the misfit part in the superframe after it. Software that loads C or changes the gains in 64-QAM should expect one superframe with many erased segments.

Each lane and polarization holds the 9-bit angle of the opening pilot, a walk flag, a 14-bit misfit sum and the drift flag of the closed segment (25 flops). In every valid cycle the angle is compared with the angle of the opening pilot, and the walk flag and the sum are updated. At a pilot that opens a segment (symbol 0 and every in-body pilot) the flags and the sum of the closed segment are taken into the drift flag, which the side write reads two cycles later, and the angle of the pilot is loaded. The end check cycle judges the last segment with the symbol S - 1. The reference takes the running sums of lanes 0 to G - 1 from the lanes in the cycle of each closing pilot, and those of the last segment in the cycle after symbol S - 1. The G sums of each polarization are registered, compared in pairs in the next cycle (28 comparators at G = 8), the H sums whose rank lies from G/4 to 3G/4 - 1 are marked in the cycle after that, added in the next and accumulated over the superframe in the fifth. R is loaded from the total seven cycles after the last symbol. Two segment closes lie at least 31 cycles apart, so the stages never hold two closes at once. The two bounds of each polarization and their larger B are registered in two stages from R and the settings of the superframe, and E in two more, the product B M in the first and the shift and the subtraction in the second. The lane command carries E in the cycles of the closing pilot of segment 0 (symbol P) and of symbol S - 1 and B in every other cycle, so each lane compares with one bound. The switch that enables the misfit is decoded with the lane command. B and the switch hold from the tenth symbol of a superframe on and E from the twelfth, long before the first segment closes.

Guard segments
~~~~~~~~~~~~~~

A change of turn is placed by single pilots. A pilot turned by noise into the new quarter just before a slip, or back into the old quarter just after it, moves the change by one segment. The segment rule then erases the wrong segment and leaves a segment whose two pilots agree while part of its symbols are in the wrong quarter. An example in QPSK at P = 32 is a -pi/2 step at symbol 218 of a sub-block whose pilot at 192 reads the new turn by a symbol error. Outcomes 0 to 5 show the old turn and outcomes 6 onwards the new one, so the segment rule erases segment 5 and turns segment 6 from symbol 192, although symbols 195 to 217 lie before the step.

Where the applied turn changes between segments j and j + 1, two more segments are therefore erased:

- segment j + 1, the first with the new turn, when its opening pilot is weak. lds_slip sets this flag with the segment rule, so for 1 <= s < N - 1 segment s is also erased when T_s differs from T_(s-1) and outcome s is a weak pilot;
- segment j - 1 for j >= 1, always. lds_xpose_out erases it on readout together with the slots next to it that the skew FIR reaches (lds_xpose_out chapter), because lds_slip writes segment j - 1 before the pilot that shows the change is checked.

A failed end check marks a change after the last pilot, and its segment N - 2 is erased in the same way (End check below).

Each of these faults needs one pilot next to a slip turned into one given quarter. In QPSK that chance is about p/2 per pilot, with p the symbol error rate, so about p per slip from the two sides together (2e-3 at a BER of 1e-3). A pilot turned by noise lies close to a decision axis, so it is strong only when the noise also carries it G past that axis. At the acceptance SNR the median margin of a QPSK pilot is 52 to 53 least significant bits in the runs of the table below, so Gaussian noise that gives p/2 = 1e-3 turns a pilot and leaves it strong with a chance of about 4e-6. In 16-QAM and 64-QAM a pilot turned by noise cannot pass at all near the acceptance SNRs, because it needs 4.5 and 11 grid units of noise in one component, so every passing pilot is strong there.

Erasing the first segment of a new turn only behind a weak pilot keeps the cost of the guard low. In the runs of the table below, 4.4 % of the passing in-body pilots that show the head turn are weak at 10.43 dB (1,463 of 32,963) and 5.7 % at 9.8 dB (1,873 of 32,884). ``erasure_causes.py`` prints this share and the median margin. A slip whose first pilot after it is strong is turned and unerased from that pilot on, apart from the skew FIR slots, and otherwise the output carries the erasure flag up to the second pilot after it. The guard segment before the change costs one erased segment per slip. Noise alone changes the applied turn only when two neighbouring pilots are turned into the same quarter, about p^2/2 per pair of pilots, so the guard segments add little to the erasures from noise below.

Tail rule
~~~~~~~~~

After a slip every later pilot of the sub-block shows the new turn. After a symbol shift the pilot positions hold data, so the turns jump from pilot to pilot and, in 16-QAM and 64-QAM, most pilots fail. The tail rule looks for the first break in the outcomes and accepts it only as a slip that at least two later pilots and every later pilot confirm.

The outcomes i = 1 to N - 1 are scanned in order against a reference r, which starts at r = 0:

- When outcome i agrees with outcome r, r becomes i.
- In 16-QAM and 64-QAM, when i < N - 1 and outcome i + 1 agrees with outcome r, outcome i is a lone pilot. It is skipped and r is kept.
- Otherwise outcome i is the break a, and the scan ends.

The break stands as a slip when a < N - 2, outcome a passes and every outcome from a + 1 to N - 1 agrees with outcome a, so at least two later pilots confirm it. In every other case segments a - 1 to N - 1 are erased. A slip that only the last pilot confirms is therefore turned from its closing pilot on but stays erased to the end of the sub-block. The first erased segment is the cut c = a - 1, and c = N when nothing is cut. The tail rule never changes a turn.

In QPSK a pilot position read after a shift holds a QPSK data symbol, which passes with a random turn. The head checks of lds_fsync can pass by chance after a shift, so the in-body pilots are the main evidence, and a turn that the following pilot does not confirm ends the sub-block. A lone pilot is therefore not skipped in QPSK, and noise that turns one pilot erases the sub-block from the segment before that pilot. The next head check cannot be used to skip such a pilot instead, because it is made long after the side table is written and can itself pass by chance after a shift.

Noise alone therefore erases more in QPSK than the segment rule would. A turned pilot i (i = 1 to N - 1) erases N - i + 1 segments, so with p the chance that noise turns one in-body pilot the expected erased fraction of the segments is p (N (N + 1)/2 - 1)/N, against p (2N - 2)/N for the segment rule alone. A pilot has the amplitude of a data symbol, so p is the symbol error rate, about twice the BER.

.. list-table:: Erased fraction from noise in QPSK at a BER of 1e-3 (p = 2e-3)
   :header-rows: 1

   * - S, P
     - N
     - Tail and segment rule
     - Segment rule alone
   * - 512, 32
     - 16
     - 1.7 %
     - 0.38 %
   * - 512, 64 and 256, 32
     - 8
     - 0.88 %
     - 0.35 %
   * - 512, 128 and 256, 64
     - 4
     - 0.45 %
     - 0.3 %
   * - 256, 128
     - 2
     - 0.2 %
     - 0.2 %

These erasures are not data errors, and the FEC sees them as erased slots. In 16-QAM and 64-QAM a data symbol passes the margin in one case out of four, and a shift shows as failed pilots. A lone failing or disagreeing pilot between two agreeing ones is taken as noise there, and only its two segments are erased by the segment rule. Skipping it applies no turn that the pilots do not show, because a shift does not move the carrier phase.

The erasures that noise causes in QPSK through the head checks and the pilot rules together are limited to 2 % of the segments in ``top_directed8/qpsk_erasure``. The case runs at S = 512, P = 64 and LANES = 8 with the impairment set at 9.8 dB Es/N0, the SNR of a BER of 1e-3 on the closed-form curve and 0.63 dB below the QPSK acceptance SNR, with its own seeds. It counts the segments erased from the second output superframe to the one before the last (11 superframes, 1,408 segments), which must equal the bit-accurate model's count and be at most 28. A segment counts as erased when its opening slot carries the erasure flag, so a segment with only skew FIR slots erased counts when those include its opening pilot. The table gives the bit-accurate model of commit cd685c7 over five seeds (``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`` with SEED 11, 101, 201, 301 and 401, counted over superframes 1 to 59 of each run, 37,760 segments per SNR). Its mean is within 2 % at the acceptance SNR but not at 9.8 dB, mostly because of the pilot rules, and the count of one run varies widely from seed to seed because a turned pilot erases a run of segments. The case therefore holds the limit with its own seeds, and another draw at 9.8 dB can exceed it without any change of the design.

.. list-table:: Erased segments in QPSK with the impairment set, S = 512, P = 64, LANES = 8
   :header-rows: 1

   * - Es/N0
     - Head checks missed
     - Erased by head checks alone
     - Erased by pilot rules alone
     - Erased by guard segments alone
     - Erased as shifted lanes alone
     - Erased in total (per seed)
   * - 9.8 dB
     - 19 of 2,360
     - 0.35 %
     - 1.84 %
     - 0.05 %
     - 0.45 %
     - 2.83 % (1.91 % to 3.48 %)
   * - 10.43 dB
     - 8 of 2,360
     - 0.16 %
     - 0.93 %
     - 0.03 %
     - 0.24 %
     - 1.43 % (0.78 % to 1.91 %)

Segments erased by several causes make up 0.14 % at 9.8 dB and 0.06 % at 10.43 dB. The erasure of turns without a clean next lane of lds_xpose_out erased 5 segments beyond the other rules at 9.8 dB, all with SEED 401, and none at 10.43 dB (printed as turns without a clean next lane only), because without a slip a QPSK lane changes its turn only when three or more of its pilots are turned alike by noise. Without the confirmation of a missed head by the pilots of its lane (interface chapter, option ``--always-erase``), the same runs erase 4.34 % at 9.8 dB and 2.02 % at 10.43 dB, of which 1.86 % and 0.76 % by the head checks alone. On the model of commit e95eb9f, before the erasure of turns without a clean next lane and of shifted lanes, the guard segments and the guard margin raised the erased share from 2.09 % to 2.13 % at 9.8 dB and from 1.03 % to 1.05 % at 10.43 dB. The remaining head-check erasures come from misses of a superframe's first head, which erase the last sub-block of the superframe before it through the tail status, and from sub-blocks that their pilots do not confirm.

The QPSK pass margin of one least significant bit fails the pilots that noise puts on an axis as well. With the same command and seeds, the margin moved the erased share from 2.84 % to 2.88 % at 9.8 dB and from 1.43 % to 1.41 % at 10.43 dB, and the failed in-body pilots at 9.8 dB from 54 to 64 of 33,040. The pass sum D raises the erased share to 3.01 % and 1.48 % (Pilot check). ``top_directed8/qpsk_erasure`` erases 24 of its 1,408 segments with a margin of 0 or 1 and with D alike (``python3 dv/top/top_directed8/gen.py DIR qpsk_erasure``).

.. list-table:: Examples with N = 8 (outcomes from the head on, F a failed pilot, every passing pilot strong)
   :header-rows: 1

   * - Outcomes
     - Format
     - T
     - Erased by lds_slip
     - Erased on readout
   * - 0 0 0 1 1 1 1 1
     - any
     - 0 0 0 1 1 1 1 1
     - 2
     - 1, 2
   * - 0 0 0 1 0 0 0 0
     - QPSK
     - 0 0 0 0 0 0 0 0
     - 2 to 7
     - 2 to 7
   * - 0 0 0 1 0 0 0 0
     - 16-QAM, 64-QAM
     - 0 0 0 0 0 0 0 0
     - 2, 3
     - 2, 3
   * - 0 0 F 0 0 0 0 0
     - QPSK
     - 0 0 0 0 0 0 0 0
     - 1 to 7
     - 1 to 7
   * - 0 0 F 0 0 0 0 0
     - 16-QAM, 64-QAM
     - 0 0 0 0 0 0 0 0
     - 1, 2
     - 1, 2
   * - 0 0 3 1 2 2 0 1
     - any
     - 0 0 0 0 2 2 2 1
     - 1 to 7
     - 1 to 7
   * - 0 0 0 2 2 2 1 1
     - any
     - 0 0 0 2 2 2 1 1
     - 2 to 7
     - 1 to 7
   * - 0 0 0 0 0 0 3 3
     - any
     - 0 0 0 0 0 0 3 3
     - 5 to 7
     - 4 to 7
   * - 0 0 0 0 0 0 0 2
     - any
     - 0 0 0 0 0 0 0 2
     - 6, 7
     - 5 to 7
   * - 1 1 1 1 1 1 1 F
     - any
     - 1 1 1 1 1 1 1 1
     - 6, 7
     - 6, 7

The turns and flags are kept per lane and polarization. The turn is applied on readout by ``lds_xpose_out``, which selects p'', q'', -p'' or -q'' for T = 0, 1, 2 or 3.

End check
~~~~~~~~~

A slip after the last in-body pilot at S - P is read by no pilot of its lane, but the carrier phase is continuous from symbol S - 1 of sub-block k to the head of the next sub-block, which lies in the stream right after it. The head phase of that head is absolute because its pilots are known. The end check therefore compares the phase by which lane k turned its last symbol with the head phase of the next head, and a difference near a quarter or a half turn marks a slip after the last pilot.

The phase by which the output of symbol j is turned is ``theta_j - phi*(j) - (m(j) + T) / 4`` turns, with theta_j the PLL phase, phi*(j) the winning BPS phase, m(j) the unwrap count and T the applied turn of the segment. The check works in units of 1/512 turn, the unit of the BPS test phases (pi/256). For lane k and polarization pol it adds three terms modulo 512:

- D, the end phase difference of the lds_pll chapter, which is ph(h') - ph(theta_(S-1)) with h' the head phase of sub-block k + 1, and -ph(theta_(S-1)) for k = LANES - 1;
- B, which lds_bps gives for symbol S - 1, ``(k* + 128 m) mod 512`` with k* the winning test phase k_b in units of pi/256 and m the unwrap count;
- 128 T_(N-1), with T_(N-1) the applied turn of the last segment.

The sum is ``e = (D + B + 128 T_(N-1)) mod 512``. For k < LANES - 1 the end check fails when 64 <= e < 448 and passes otherwise, so e = 64 fails and e = 448 passes. In 64-QAM it fails when 56 <= e < 456, that is from 7/64 turn on either side, because the last symbols of a 64-QAM lane turned by 1/8 turn are mostly decided wrong while its pilots pass. For k = LANES - 1 the head that follows is the first head of the next superframe, and lds_xpose_out completes the check with ``e' = (e + ph(h0)) mod 512`` and the same bounds, where h0 is the head phase of the sof head of the next superframe, the first of the heads that give the tail status (lds_xpose_out chapter).

A failed end check erases these slots of its lane and polarization:

- segment N - 1, from the pilot at S - P to symbol S - 1;
- segment N - 2, as a guard segment, because the last pilot may have read the old turn by noise after a slip in segment N - 2;
- for N > 2, the two data slots S - 2P - 2 and S - 2P - 1, which the skew FIR reaches from a slip that closely follows the pilot at S - 2P;
- the head pilots 0, 1 and 2 of the next sub-block, which the skew FIR reaches from the last symbols of sub-block k, and which lie in the old phase when a step lies inside that head (Head phase in the lds_pll chapter). For k = LANES - 1 they are those of sub-block 0 of the next superframe, which lds_xpose_out erases after the check completed at the pop, when the tail status was not a miss.

The check never changes a turn, because the position of the slip inside the segment is unknown.

A slip moves e by 128 or 256 units, and 64 lies halfway. The noise of e comes from the four head pilots of h', the BPS window at symbol S - 1, which holds only M/2 + 1 symbols, and the truncation to 9 bits.

.. list-table:: End check examples (S = 512, P = 64, N = 8)
   :header-rows: 1

   * - Case
     - ph(h')
     - ph(theta_(S-1))
     - k*
     - m
     - T_(N-1)
     - e
     - Check
   * - no slip
     - 236
     - 230
     - -6
     - 0
     - 0
     - 0
     - passes
   * - PLL slip by a quarter turn at symbol 470
     - 236
     - 358
     - -6
     - 0
     - 0
     - 384
     - fails, symbols 382 to 511 erased
   * - BPS unwrap step at symbol 500
     - 236
     - 230
     - 4
     - 3
     - 0
     - 394
     - fails
   * - PLL slip at symbol 300, turned by the pilots
     - 236
     - 358
     - -6
     - 0
     - 1
     - 0
     - passes
   * - noise near the bound
     - 235
     - 230
     - 58
     - 0
     - 0
     - 63
     - passes
   * - noise at the bound
     - 236
     - 230
     - 58
     - 0
     - 0
     - 64
     - fails

In the bit-accurate model at LANES = 128, S = 512 and P = 64 with the impairment set, e was measured on every sub-block of 38 to 39 superframes, from the second output superframe to the one before the last, wherever no other rule erases the last segment (``python3 dv/model/erasure_causes.py CASE --lanes 128 --superframes 42 --snr SNR --seed SEED``).

.. list-table:: End check on traffic without injected slips
   :header-rows: 1

   * - Case, SNR, M, seed
     - Checks
     - rms of e
     - Largest \|e\|
     - Failed
   * - ``top_dir_accept_qpsk``, 10.43 dB, 32, 11
     - 9479
     - 11.9
     - 48
     - 0
   * - ``top_dir_accept_qpsk``, 10.43 dB, 32, 101
     - 9751
     - 12.2
     - 43
     - 0
   * - ``top_dir_accept_qpsk``, 10.43 dB, 16, 21
     - 9781
     - 12.6
     - 57
     - 0
   * - ``top_dir_accept_qpsk``, 10.43 dB, 48, 31
     - 9741
     - 11.8
     - 44
     - 0
   * - ``top_accept_16qam``, 17.17 dB, 32, 11
     - 9984
     - 6.5
     - 38
     - 0
   * - ``top_dir_accept_64qam``, 25.58 dB, 32, 11
     - 9979
     - 7.5
     - 253
     - 8

Each of the eight failures in 64-QAM is a slip after the last pilot. Without the end check their output is in the wrong quadrant from some symbol of the last segment to symbol S - 1. Five of them have a bit error rate of 0.23 to 0.39 over the whole segment, and the other three have their errors in the last few symbols. These segments left without erasure before the end check was added, at about 8e-4 per sub-block. No failure without a slip was seen. In QPSK, where the head pilots have the lowest SNR, a Gaussian e of the measured rms exceeds the bound once in about 1e7 checks. The table was measured with the bound of 1/8 turn in every format. The rate of false end checks must stay below 1e-4 per sub-block at the acceptance SNRs. ``test_no_false_end_check`` in ``dv/model/tests/test_slip_directed.py`` runs the three acceptance cases at LANES = 8 and fails on any end check that fails while the last symbol leaves in the right quadrant. It catches a head phase taken from the wrong sub-block, but its few hundred checks cannot resolve that rate, which rests on the measurements above and below.

The 64-QAM bound was chosen against a bound of 1/16 turn (32 <= e < 480) on clean traffic at LANES = 8 and 25.58 dB with ``python3 dv/model/erasure_causes.py CASE --snr 25.58 --superframes 62 --seed SEED --end-table``. The option sorts every completed end check of superframes 1 to 59 by e and by the data bits of its last segment that the hard decisions of the demapper input get wrong, and lists every check that fails at 1/16 turn. A check at 1/16 turn is false when it fails on a last segment that no other rule erases and that holds fewer than 2 % of its data bits wrong (0 to 7 of 378). A check at 7/64 turn is false when it fails on a last segment that no other rule erases, that holds at most a quarter of its bits wrong and whose last symbol leaves in the right quarter, because a slip just before the last symbol leaves few bits wrong. Each row sums seeds 11, 101, 201, 301, 401 and 501, which give 5,664 sub-blocks.

.. list-table:: 64-QAM end checks at 1/16 and 7/64 turn, LANES = 8, 25.58 dB, impairment set
   :header-rows: 1
   :widths: 28 24 18 14 16

   * - CASE and registers
     - Unerased last segments failing at 1/16 turn only, by wrong bits of 378
     - False checks added by 1/16 turn, per sub-block (95 %)
     - False checks at 7/64 turn
     - Wrong segments without erasure
   * - ``--format 64qam`` (``top_dir_qpsk_erasure``), reset registers
     - 11: 6 with 3 to 7, 5 with 8 to 75
     - 6, 1.1e-3 (3.9e-4 to 2.3e-3)
     - 0
     - 0 of 1
   * - ``top_dir_accept_64qam``, reset registers
     - 15: 11 with 0 to 7, 4 with 8 to 25
     - 11, 1.9e-3 (9.7e-4 to 3.5e-3)
     - 1 (e = 67, 2 bits wrong)
     - 0 of 2
   * - ``top128_track_64qam --lanes 8``, acceptance registers (KP 5, KI 11, JOINT, M 48, ``BPS.NARROW``)
     - 5: 1 with 4, 3 with 9 to 16, 1 with 129
     - 1, 1.8e-4 (4.5e-6 to 9.8e-4)
     - 1 (e = -85, 24 bits wrong)
     - 1 of 118

With the reset registers a bound of 1/16 turn would add false end checks at 1.5e-3 per sub-block (17 in 11,328, 95 % interval 8.7e-4 to 2.4e-3), 15 times the allowance, so the 64-QAM bound stays at 7/64 turn. A 64-QAM last segment whose e lies from 1/16 to 7/64 turn on either side therefore leaves without erasure, degraded but in the right quarter. With the reset registers 9 such segments in 11,328 sub-blocks (7.9e-4 per sub-block, 95 % interval 3.6e-4 to 1.5e-3) held 8 to 75 of their 378 data bits wrong. With the acceptance registers one of them held 129 bits wrong (e = 35, seed 401, superframe 20, Y, lane 0), a wrong segment without erasure that a bound of 1/16 turn would have erased. The bound of 7/64 turn made 2 false end checks in the 16,992 sub-blocks of the three runs (1.2e-4, 95 % interval 1.4e-5 to 4.3e-4), so they do not show that it meets the allowance.

The wrong last segments that pass both bounds come from lanes that drift beyond the outermost test phase of lds_bps during their last segment. Design review LP6 gives what separates them from right segments and the drift bounds on the end sum without the winning test phase and on the lean of the last pilot that were measured against them (``erasure_causes.py --drift-table``). The end check does not use those bounds, and the drift rule (Drift above) erases these segments instead.

The check passes for a sub-block that slipped before its last pilot and was turned by the segment rule, because T_(N-1) carries the correction. When the last pilot fails, T_(N-1) is the turn of the segment before it and the segment is already erased by the segment rule. A sub-block whose own head or next head missed is erased whole by lds_xpose_out, so the end check has no effect there.

Residual
~~~~~~~~

A shift after which at least two pilots, and every later pilot of the sub-block, pass with one turn other than the old one is indistinguishable from a slip in its own lane. It is then turned by that turn without erasure unless the sub-block erasure of lds_xpose_out catches it. With m in-body pilots after the shift of a QPSK sub-block and the turns read from data equally likely, the chance is (m - 2) (3/4) (1/4)^(m-1) for m >= 3, that is 3/64 for m = 3, 3/128 for m = 4 and 9/1024 for m = 5, and zero for m < 3. The erasure from the head check of the next sub-block covers this case unless that check also passes by chance. lds_xpose_out also erases the segments from the new turn on when the next sub-block is not clean (lds_xpose_out chapter, Turns without a clean next lane), in every format, so the turned segments leave without erasure only when every pilot of the next sub-block, which lies wholly after the shift, passes with one turn in both polarizations. In 16-QAM and 64-QAM a data symbol passes with a random turn with a chance of 1/4, and after a shift of a multiple of P every in-body pilot reads a displaced pilot, which passes with a random turn as in QPSK. The guard segments do not change this chance, because they erase only segment a - 2 and, when the first pilot of the new turn is weak, segment a, so the turned output starts at segment a or a + 1.

The guard does not cover a change of turn that two neighbouring pilots on the same side of a slip move by two segments, which needs both of them turned into one given quarter, a chance of about p^2/2 per slip in QPSK.

A slip after the last in-body pilot at S - P is caught by the end check unless noise moves e back inside the bounds, or a second slip in the same segment returns the lane to the old quarter before symbol S - 1. In the second case the symbols between the two slips leave in the wrong quarter without erasure, as for two slips between two in-body pilots. The head checks of lds_fsync do not see a slip, because they compare the phase differences of neighbouring head symbols.

Lock flags
~~~~~~~~~~

The PLL lane of a segment flags it when too many of its phase errors are large (lds_pll chapter). The flag of segment s < N - 1 is ORed into the erasure of its side write. The flag of the last segment is ORed into the fail bit of the end write of its lane and polarization, for lane LANES - 1 too, so a flagged last segment loses the slots of a failed end check. The end check itself stays the phase check of the section above, and its bounds and its rate of false checks concern that check alone. The flags never change a turn and are no input of the segment rule, the tail rule or the end check. In QPSK a lane flagged in every segment from 0 to N - 2 raises no foreign flag (Side-table writes below).

A flagged segment s < N - 1 does not erase the closing pilot and the two data slots after it, which the skew FIR reaches from its last symbols, as a turn change does. The side table has one erase bit per segment, and a second bit that kept the cause would take 4,096 flops at LANES = 128. A lane that does not track flags a run of segments, so this leak falls on the three slots after the run, with the weight of the outer FIR taps.

Side-table writes
-----------------

A write carries one segment number for every lane and polarization. Segment s < N - 1 is written 3 cycles after its closing pilot at (s + 1) P entered on ``bps_slip_pq``, with its turn and the erasure of the segment rule ORed with flag s mod 2 of ``pll_slip_lock``. The last segment is written one cycle after segment N - 2, with its turn, its segment-rule erasure and the cut c of every lane and polarization. So every write of a superframe lands between its ``slip_xout_ctl.first`` and its ``slip_xout_ctl.last``, a superframe gets exactly N writes, in segment order, and the whole side table of a superframe is written 4 cycles after its last pilot at S - P entered, which is P - 4 cycles before ``slip_xout_ctl.last``.

The cut depends on every later pilot of the sub-block, so it is written once, with the last segment, and ``lds_xpose_out`` erases every segment from c on. The foreign flag of a lane and polarization is written with it. It is set when the head decision failed or an in-body pilot lies where noise at the acceptance SNRs does not put a pilot of the head turn: in QPSK a pilot that passes in another turn than the head decision and is strong, in 16-QAM and 64-QAM a pilot that does not pass with the head turn. lds_xpose_out erases the lanes before such a lane as shifted lanes (lds_xpose_out chapter). Noise turns a QPSK pilot and leaves it strong with a chance of about 4e-6 (the guard above), while a QPSK data symbol read at a pilot position after a symbol shift does so with a chance of about 0.72, and a 16-QAM or 64-QAM data symbol fails the head turn with a chance of 15/16. A real slip sets the flag as well.

In QPSK a lane and polarization whose lock flag was set for every segment before the last one writes no foreign flag. Such a lane does not track, so it fails its pilots in any turn without a shift, and after a relock the lanes that pull in would otherwise erase the lanes before them and lose a superframe that tracks (``top_directed8/stress_pull_qpsk``). A shifted lane takes its head phase from data, starts up to an eighth of a turn off and is flagged while it pulls in, nearly always only in its first segments (the interface chapter gives the rates), so one unflagged segment keeps its foreign flag. lds_slip keeps one bit per lane and polarization, which the side write of segment 0 loads with its lock flag and every later write before the last ANDs with its own. The lock flag of the last segment comes with the end write, after the foreign flag has been written, and takes no part. At N = 2 the rule rests on segment 0 alone. 16-QAM and 64-QAM keep every foreign flag.

The segment-rule flag of a segment never depends on a pilot after its closing pilot, so each segment is still written as soon as that pilot is checked.

The end check needs symbol S - 1, so it has a write of its own on ``slip_xout_end``. In the cycle in which symbol S - 1 is on ``bps_slip_ctl`` (``bps_slip_ctl.last``), every lane forms e from ``pll_slip_end``, ``bps_slip_angle`` and its T_(N-1). The write is registered in the same edge as ``slip_xout_ctl.last``. It carries ``fail[pol][k]``, which for k < LANES - 1 is the end check ORed with the odd flag of ``pll_slip_lock`` and for k = LANES - 1 that flag alone, ``drift[pol][k]``, the drift flag of the last segment of every lane (Drift above), and ``phase[pol]``, the e of lane LANES - 1. The lds_pll chapter gives the cycles in which ``pll_slip_end`` holds D.

Statistics
----------

``slip_mon_stat`` gives per polarization the number of events in one cycle. A lane gives at most one event per field and cycle, except at the last write, where it can add both a segment-rule erasure and a cut to ``seg_erased``, so every field holds up to 2 LANES. ``seg_erased`` therefore counts erasure events, not erased segments, because a cut stands for every segment from c on. The guard segments of lds_xpose_out are not counted. The counts of a side write or an end write appear two cycles after the write, and a failed head is counted five cycles after its fourth pilot entered.

.. list-table::
   :header-rows: 1

   * - Field
     - Counted
   * - ``slips``
     - segments written with a turn that differs from the previous segment's turn (``T_-1 = 0`` for segment 0)
   * - ``pilot_fail``
     - failed in-body pilots, and failed heads counted once per head
   * - ``seg_erased``
     - segments written with the erasure flag of the segment rule or of the lock flag, at the last write of a superframe one more for every lane whose cut c is below N, and at the end write one more for every fail bit of lanes 0 to LANES - 2 and every drift bit that is set

Checks
------

The bound checker ``lds_slip_chk`` asserts the one-cycle latency of control and data, that every side write of a superframe lands no later than the cycle of its ``slip_xout_ctl.last``, that the segment numbers of one superframe are written in order with none missing, that exactly the last of them is marked ``last`` and carries cuts no larger than N, that a write never happens outside a superframe, that ``slip_xout_end`` is written exactly in the cycles of ``slip_xout_ctl.last`` with the fail bit of lane LANES - 1 equal to its odd lock flag, that the next-cycle ports lead ``bps_slip_ctl`` (and the configuration of a first symbol) by one cycle, and that ``bps_slip_ctl`` is zero in the first cycle after reset.

The fail bit of lane LANES - 1, which carries only the lock flag of its last segment, goes to lds_xpose_out. That unit completes the end check of the lane with it and counts it (``xout_mon_stat``), and lds_mon adds that count to SEG_ERASED beside ``seg_erased``. An end check sets no interrupt bit, because ``seg_erased`` sets none.
