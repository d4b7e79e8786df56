lds_pll
=======

lds_pll holds 2 x LANES decision-directed PLL lanes (``lds_pll_lane``), one per lane and polarization, the head-phase estimator (``lds_headphase``), the integrator seed, and the IQ estimator (``lds_iqest``, described in its own chapter). Lane k runs sub-block k of every superframe at one symbol per clock. Every lane sees the same control word. The control pipeline and the configuration are kept once, and each group of 8 lanes takes the values it uses from registers of its own (Lane groups below).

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
   * - ``foe_pll_tap``
     - in
     - head_tap_t
     - Raw head pilots of every sub-block first beat, with the de-rotation phase of lane 0 and the frequency word.
   * - ``foe_pll_correction``
     - in
     - logic signed [17:0]
     - Word correction ``corr`` of the superframe whose eof beat lds_foe took last (lds_foe chapter).
   * - ``foe_pll_window``
     - in
     - logic signed [17:0]
     - Target ``win`` of the update of that superframe less its word (lds_foe chapter).
   * - ``xin_pll_next_buf``
     - in
     - logic
     - Buffer that a sof accepted in this cycle is written to.
   * - ``xin_pll_accept``
     - in
     - logic
     - A sof beat is accepted by the input transposer in this cycle.
   * - ``xin_pll_ctl``
     - in
     - lane_ctl_t
     - Lane control.
   * - ``xin_pll_data``
     - in
     - beat_t
     - Element k of each polarization is the input r of lane k.
   * - ``xin_pll_tag``
     - in
     - sf_tag_t
     - Tag of the superframe in the lanes, valid from ``ctl.first``.
   * - ``pll_bps_ctl``
     - out
     - lane_ctl_t
     - ``xin_pll_ctl`` delayed by 5 cycles.
   * - ``pll_bps_pq``
     - out
     - lanes_pq_t
     - p' and q' per lane and polarization.
   * - ``pll_bps_tag``
     - out
     - sf_tag_t
     - ``xin_pll_tag``, loaded in the cycle ``pll_bps_ctl.first`` is asserted and held until the next one.
   * - ``pll_bps_next_ctl``
     - out
     - lane_ctl_t
     - ``xin_pll_ctl`` delayed by 4 cycles, the value of ``pll_bps_ctl`` in the next cycle.
   * - ``pll_bps_next_cfg``
     - out
     - cfg_t
     - The value of ``pll_bps_tag.hdr.cfg`` in the next cycle, for the registered lane command of lds_bps.
   * - ``pll_slip_end``
     - out
     - angles_t
     - End phase difference D per lane and polarization, held for a superframe.
   * - ``pll_slip_lock``
     - out
     - lock_flags_t
     - Lock flags per lane and polarization, one for the even and one for the odd segments of the sub-block.
   * - ``pll_xout_head``
     - out
     - sof_head_t
     - ph(h) of the latest sof head per polarization, with a pulse when it is written.
   * - ``pll_mon_stat``
     - out
     - pll_stat_t
     - Phase-error sums, one pulse per superframe.
   * - ``iq_mon_stat``
     - out
     - iq_stat_t
     - Current C, update and saturation pulses of lds_iqest.

The configuration of a superframe (``fmt``, ``pll_kp``, ``pll_ki``, ``pll_joint``, ``s_half`` and the IQ fields) is taken from ``xin_pll_tag.hdr.cfg`` with ``ctl.first`` and applies to every symbol of that superframe. Below, j is the lane index of a symbol within its superframe (``ctl.j``), S the superframe's sub-block length, g its grid shift and m its bits per component.

Lane arithmetic
---------------

Symbol j of lane k and polarization P has the input r = (r_I, r_Q), the 10-bit element k of polarization P of ``xin_pll_data``. With C = (c00, c01, c10, c11) the matrix of polarization P that lds_iqest supplies for symbol j, the lane first forms p = C r and q = C J r:

- ``p_I = sat(rnd(c00 r_I + c01 r_Q, 14), 12)``
- ``p_Q = sat(rnd(c10 r_I + c11 r_Q, 14), 12)``
- ``q_I = sat(rnd(c01 r_I - c00 r_Q, 14), 12)``
- ``q_Q = sat(rnd(c11 r_I - c10 r_Q, 14), 12)``

With theta_j the lane phase of symbol j and ``(c, s)`` the lds_sincos values (``cos_t``, ``sin_t``) of theta_j, the loop output and the second output are

- ``z_I = sat(rnd(c p_I - s q_I, 11), 12)`` and ``z_Q = sat(rnd(c p_Q - s q_Q, 11), 12)``
- ``w_I = sat(rnd(c q_I + s p_I, 11), 12)`` and ``w_Q = sat(rnd(c q_Q + s p_Q, 11), 12)``

The lane hands the BPS p' = z and q' = w.

Slicer and phase detector
~~~~~~~~~~~~~~~~~~~~~~~~~

Each component of z is sliced to an odd level, ``a = 2 (z_I >>> (g + 1)) + 1`` clamped to plus or minus (2^m - 1), and likewise b from z_Q, so the decision is d = 2^g (a, b). The detector uses the table

``t(a, b) = round(4096 a / (2 pi (a^2 + b^2)))``,

which is odd in a and even in b. Its magnitudes are:

.. list-table::
   :header-rows: 1

   * - \|a\|
     - \|b\| = 1
     - 3
     - 5
     - 7
   * - 1
     - 326
     - 65
     - 25
     - 13
   * - 3
     - 196
     - 109
     - 58
     - 34
   * - 5
     - 125
     - 96
     - 65
     - 44
   * - 7
     - 91
     - 79
     - 62
     - 47

With ``u = t(a, b)`` and ``v = t(b, a)`` the phase error of the symbol, in phase units, is

``e = sat((z_Q u - z_I v) 2^(8 - g), 18)``.

This is Im(z d*) / \|d\|^2 in turns, scaled to 2^20 per turn, and it has the same gain at every constellation point of all three formats.

Loop filter
~~~~~~~~~~~

The lane holds the phase theta (20 bits, modulo 2^20) and the integrator f (26 bits, two's complement, in units of 2^-28 turn per symbol). The filter input of symbol n is

- ``E_n = 2 e_n`` with ``pll_joint`` clear,
- ``E_n = e_n(X) + e_n(Y)`` with ``pll_joint`` set, the errors of both polarizations of the same lane and symbol,

so each polarization keeps its own phase and integrator while both follow the mean error in joint mode. For every symbol j of a superframe,

- ``theta_{j+1} = (theta_j + (f_j >>> 8) + (E_{j-4} >>> (KP + 1))) mod 2^20``
- ``f_{j+1} = sat(f_j + E_{j-4} 2^(7 - KI), 26)``

where ``E_{j-4}`` is taken as 0 for j < 4, KP and KI are the register fields of the superframe, and ``E 2^(7 - KI)`` means ``E >>> (KI - 7)`` when KI > 7. The error of symbol n therefore first acts on symbol n + 5, and the errors of one superframe never reach the next. A lane starts every superframe with ``theta_0 = h`` from the head-phase table and ``f_0`` from the seed.

Lock detector
-------------

A lane that has not pulled in turns its data between two pilots while the pilots, P symbols apart, can still read the right quarter. A frequency error near a multiple of 1/(P T) does this, for example a QPSK lane that starts 15,955 words off at P = 64, where 2^20/P is 16,384 words. The pilot rules of lds_slip cannot see such a lane, so every lane also watches its own phase error e. In lock \|e\| is small, and in a lane that turns it follows the sine of a phase spread over the decision region.

The segments of a sub-block are those of the slip chapter, symbols s P to (s + 1) P - 1 for segment s. For every segment, lane k of polarization pol counts the symbols whose error exceeds ``LOCK_BOUND`` of the format, that is e > ``LOCK_BOUND`` or e < -``LOCK_BOUND``. The count flags the segment when it reaches ``LOCK_LIMIT`` of the format and P. The count uses the error of the polarization itself, also in joint mode, and the flag never acts on the loop within the superframe.

.. list-table::
   :header-rows: 1

   * - Format
     - ``LOCK_BOUND`` (phase units)
     - ``LOCK_LIMIT`` at P = 32
     - P = 64
     - P = 128
   * - QPSK
     - 81920
     - 9
     - 14
     - 24
   * - 16-QAM
     - 32768
     - never flagged
     - never flagged
     - 48
   * - 64-QAM
     - none
     - never flagged
     - never flagged
     - never flagged

A noiseless QPSK point turned by phi gives e = 166,912 sin(phi), so the QPSK bound is met at 29.4 degrees and a lane with a uniform phase counts about 0.34 P. In lock at the acceptance SNR the count averages 1.4, 3.1 and 5.7 at P = 32, 64 and 128. In 16-QAM a lane with a uniform phase counts about 0.45 P and a lane in lock 0.19 P, with a long tail. A limit of 34 at P = 64 still added 517 erased slots, about 8 segments, to the 16-QAM acceptance channel at LANES = 128 in the bit-accurate model (18 superframes, ``accept16`` of ``top_lanes128``), and 10 more hard-decision errors on the slots left. The two are told apart only over the 128 symbols of a segment at P = 128, so the detector is off at P = 32 and 64. In 64-QAM a lane that turns keeps most of its symbols as close to a decision as a lane in lock does, and the detector is off. Counts beyond wider bounds and runs of large errors did not separate the two either (lds_slip chapter, Loose pilots), and the pilots of lds_slip catch such a lane once its output is turned by about 12 degrees.

The count saturates at 63. It is cleared for the first symbol of every segment and takes the error e_j in the cycle in which e_j is held (t + 6 in the timing table). The flag of segment s is written with the count of its last symbol j = (s + 1) P - 1 and is in its register from t + 7 of that symbol. Each lane and polarization keeps two flags, and segment s is written into flag s mod 2 of ``pll_slip_lock``, where it holds until segment s + 2 closes, at least 2 P = 64 cycles later. N = S/P is even, so the last segment N - 1 always goes into the odd flag.

Held flags
~~~~~~~~~~

A count alone misses a turning QPSK segment when fewer than ``LOCK_LIMIT`` of its symbols exceed the bound, which happens, by calculation for a lane whose phase is uniform over the decision region, to about 0.19, 0.012 and below 1e-3 of such segments at P = 32, 64 and 128, and it misses a segment in which the lane pulls in partway unless the turning part is long enough (on average from 0.8, 0.65 and 0.55 of the segment). Such a segment leaves wrong without erasure when the lane locks in the quarter that its opening pilot gave it. A lane that turns through one segment nearly always turns through the segments next to it, so in QPSK the flag is held from segment to segment.

Each lane and polarization keeps a suspect bit. It is set in every lane at the first symbol of a superframe that carries ``hdr.first_after_lock``, and at the close of every segment whose count reaches ``LOCK_LIMIT``. A segment that closes while its lane is suspect is flagged whatever its count. The bit is cleared at the close of a segment whose count is at most ``LOCK_CLEAR`` when the segment before it in the same lane also counted at most ``LOCK_CLEAR``, each count taken against ``LOCK_CLEAR`` of the P of its own superframe. That segment may be the last one of the previous superframe the lanes processed, and after the first symbol of a superframe that carries ``hdr.first_after_lock`` it never is. The segment that clears the bit is not flagged, because its lane has been quiet since the start of the segment before it. That earlier quiet segment is flagged while the lane is suspect, because a lane that pulls in early in it can still leave it in the wrong quarter. In 16-QAM and 64-QAM the bit is cleared at every close and flags nothing.

.. list-table::
   :header-rows: 1

   * - P
     - ``LOCK_CLEAR``
     - Mean count in lock at 10.43 dB
   * - 32
     - 3
     - 1.4
   * - 64
     - 8
     - 3.1
   * - 128
     - 16
     - 5.7

At P = 32 a segment s + 1 whose count reaches ``LOCK_LIMIT`` also sets the flag of segment s of the same superframe. Segment 0 never sets the flag of the last segment of the superframe before it.

The first superframe after a lock leaves erased in any case. Setting every lane suspect at its start makes a lane that turns through all of it without reaching the limit, which happens with a chance of about 0.19^8 at S = 256 and P = 32, enter the next superframe flagged. A lane in lock clears the bit after two segments in most cases, because with a Poisson count of the means in the table its count is at most ``LOCK_CLEAR`` in about 0.95, 0.995 and 0.9999 of its segments at P = 32, 64 and 128 (calculated, not measured).

lds_slip reads the flag of segment s < N - 1 with the side write of that segment, 3 cycles after its closing pilot entered lds_slip. That pilot follows symbol (s + 1) P - 1 by one cycle and takes 40 cycles through the lanes and lds_bps, so the write is made 37 cycles after the flag was written. The flag of segment N - 1 is read with the end write in the cycle of ``slip_xout_ctl.last``, 34 cycles after it was written. The next superframe can overwrite the odd flag no earlier than 2 P + 6 cycles after symbol S - 1, and its even flag P + 6 cycles after, when the even flag of segment N - 2 has long been read. A single flag per lane would be overwritten before its write at P = 32. Segment s + 1 closes exactly P cycles after segment s, because the lanes take a superframe without a bubble, so at P = 32 its count reaches the flag of segment s 5 cycles before lds_slip reads it. At P = 64 and 128 the flag of segment s has been read by then, so the rule applies at P = 32 only. Segment 0 of the next superframe closes at least 32 cycles after segment N - 1, which may be before the end write reads the flag of N - 1, so segment 0 never sets it.

The two flags, the 6-bit count, the suspect bit, the bit that records a count of at most ``LOCK_CLEAR`` in the last segment and a copy of the count flag of the last segment (for the lost lanes below) take 11 flops per lane and polarization, 2,816 at LANES = 128, against 4,096 for a held flag per segment and about 9,500 for a delay line to the write.

A lane that pulls in from a start error of a few thousand words lags the carrier by a large phase while lds_bps still turns its data right, and the detector erases such segments as well, so the erasures after a lock last until the lanes have pulled in and settled. The figures in the Results section give the rates measured in the bit-accurate model.

Besides erasing, the count flags of a lane mark it as lost for the next seed when the count of every segment before the last reached ``LOCK_LIMIT`` (Restart of a lost lane in the Integrator seed section). Held flags and flags set by the next segment do not count, so a lane that is held while it pulls in keeps its own seed. The loop itself never reads them. In 16-QAM and 64-QAM the flag of the last segment is also set when the lane's integrator sample departs from the median of its lane group twice in a row or far, or when half or more of its group departs (Departed lanes in the Integrator seed section).

Head phase
----------

Each sub-block head yields one phase per polarization. For a tap with ``sb_first`` set, the 15-bit state ``sb_lfsr`` steps 16 times as in the interface chapter, yielding bits b_1 to b_16. Pilot i (i = 0 to 3) of X uses b_(4i+1) for I and b_(4i+2) for Q, and pilot i of Y uses b_(4i+3) and b_(4i+4). A bit value of 1 gives the sign s = +1 and 0 gives -1. With ``(x_i, y_i)`` the raw head sample ``head[P][i]`` and ``(sI_i, sQ_i)`` the signs of pilot i of polarization P,

``u_i = sI_i x_i + sQ_i y_i`` and ``v_i = sI_i y_i - sQ_i x_i``

are r_i a_i* of pilot i in units of the pilot amplitude. The pair product of pilots i - 1 and i (i = 1 to 3) is

``R_i = u_(i-1) u_i + v_(i-1) v_i`` and ``I_i = u_(i-1) v_i - v_(i-1) u_i``,

which fits 22 bits because \|u_i + j v_i\| is at most 2^10. The raw samples still carry the carrier, which advances by ``freq`` from one pilot to the next (14 degrees at 2 GHz). The product is turned back by that advance to first order, with ``F = freq >>> 7`` (11 bits) and 1304 = 2^20 / (2 pi 2^7), rounded:

``R'_i = (1304 R_i + F I_i) >>> 10`` and ``I'_i = (1304 I_i - F R_i) >>> 10``.

The sums fit 34 bits and the shifted results 24. Pilots i - 1 and i agree when the phase between them, less the advance, lies within atan(4), about 76 degrees, that is when R'_i > 0 and \|I'_i\| < 4 R'_i. The turn is atan(F/1304) rather than 2 pi freq / 2^20, which leaves 0.3 degrees at 2 GHz, and its gain of sqrt(1 + (F/1304)^2) does not change the test. The first pilot of the sum, i0, is the largest i whose pair disagrees, and 0 when all three pairs agree. Then

``X = sum over i >= i0 of u_i`` and ``Y = sum over i >= i0 of v_i`` (14 bits).

The angle A is the lds_cordic output for in_x = X and in_y = Y with the parameters of its chapter. The head phase is

``h = (A - phase - (((i0 + 3) freq + 1) >>> 1)) mod 2^20``,

with ``phase`` and ``freq`` the fields of the same tap. This removes the de-rotation of lane 0 and the advance of the de-rotation from symbol 0 to the mean position (i0 + 3)/2 of the summed pilots, which leaves the phase of the de-rotated stream at the head.

The pilots before i0 are left out because a phase step whose first symbol in the new phase is head pilot 1, 2 or 3 would otherwise put h between the two phases. A quarter turn at pilot 2 gives a sum 45 degrees off the data that follow, and a 64-QAM lane started there is still pulling in when the pilot at P passes, so lds_slip turns data that are off by less than a quarter. With i0 the lane starts in the phase of the data after the step, from one to three pilots. A half turn at a head pilot is handled the same way. The rule changes h of a head without a step only when noise moves two neighbouring pilots 76 degrees or more apart. A quarter turn is missed when noise leaves the two pilots at the step closer than that, and such a head is summed over all four pilots as before. Because the advance is taken out, the bound is centred on the carrier. The table gives the calculated chances with a frequency word equal to the carrier and, for the quarter turn, the worse of the two directions. The 0.3 degrees that the first-order turn leaves at 2 GHz raise the 16-QAM misses from 9.0e-3 to 1.0e-2. The end check of the lane before (slip chapter) compares its last phase with h, so a step at head pilot 1, 2 or 3 fails it in the same way as a step at pilot 0.

.. list-table:: Pair test under noise (``python3 dv/model/head_step.py --offset 0 1 1.5 2 -2``, AWGN, 2e7 pairs each, clean pairs over all five offsets)
   :header-rows: 1

   * - Format and SNR
     - Clean pair apart
     - Quarter turn missed at 0 Hz
     - 1 GHz
     - 1.5 GHz
     - 2 GHz
     - -2 GHz
   * - QPSK, 10.43 dB
     - 6.8e-5 to 7.3e-5
     - 0.21
     - 0.21
     - 0.21
     - 0.22
     - 0.22
   * - QPSK, 9.8 dB
     - 2.3e-4 to 2.5e-4
     - 0.23
     - 0.23
     - 0.23
     - 0.23
     - 0.23
   * - 16-QAM, 17.17 dB
     - none
     - 9.0e-3
     - 9.2e-3
     - 9.5e-3
     - 1.0e-2
     - 1.0e-2
   * - 16-QAM, 16.54 dB
     - none
     - 1.40e-2
     - 1.42e-2
     - 1.46e-2
     - 1.55e-2
     - 1.55e-2
   * - 64-QAM, 25.58 dB
     - none
     - none
     - none
     - none
     - none
     - none
   * - 64-QAM, 22.5 dB
     - none
     - 5.5e-7
     - 4.5e-7
     - 4.5e-7
     - 7.5e-7
     - 7.0e-7

On the acceptance channels with the impairment set and 17 superframes at LANES = 128 (the same command), 2 of 4,352 QPSK heads and polarizations at 10.43 dB start after pilot 0, and none in 16-QAM at 17.17 dB and 64-QAM at 25.58 dB. Through the whole bit-accurate chain at LANES = 8 over 62 superframes the rule, before its pair products were turned by the frequency word, changed no erased segment and no end check, in QPSK at 10.43 dB on seeds 11, 101 and 201 and in 16-QAM at 17.17 dB and 64-QAM at 25.58 dB on seed 11 (``python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED``, with ``--format`` for 16-QAM and 64-QAM, against the same runs with ``--head-all-pilots``). These channels carry a 300 MHz offset, and the runs were not repeated with the turn.

Sub-blocks are counted from the tap with ``sof`` set (k = 0), one per tap with ``sb_first``, up to k = LANES - 1. Taps after that and before the next ``sof`` are ignored. The phases go to one of two tables of LANES x 2 entries, selected by a bit that toggles at every tap with ``sof``. When ``xin_pll_accept`` is asserted, the buffer ``xin_pll_next_buf`` is bound to the table of the latest ``sof``. At ``ctl.first`` lane k reads entry k of the table bound to ``ctl.buf_id``. Superframes that are dropped at the input transposer take a table but are never bound, so they cannot overwrite the table of a superframe that is waiting for the lanes. Each table also holds the number of its ``sof`` (see the integrator seed).

The two entries of lane k, for both polarizations, are held in its own ``lds_headphase_lane``, which is written only when the head of sub-block k leaves the angle pipeline. The selection of the table to read is formed in lds_headphase for the next cycle, from the binding after this cycle's accept and ``xin_pll_ctl.buf_id``, and every lane registers its own copy. The lanes therefore read the table bound to ``ctl.buf_id`` of the previous cycle, as before, while no select net spans the lanes.

Each of the six pilot pairs of the pair test is formed, registered and tested in its own ``lds_headphase_pair``, and the two angle CORDICs sit in ``lds_headphase_angle``, so that the layout can place them as blocks.

Each ``lds_headphase_pair`` forms its product from the raw samples of the tap. The pilot signs of the LFSR select the raw product turned by 0, 1, 2 or 3 quarter turns, which doubled equals R_i + j I_i of the stripped pilots. The product is registered in the cycle after the tap, beside the stripped pilots. In the second cycle each pair registers its turn and test, beside the sums of pilots 0 and 1 and of pilots 2 and 3, pilots 1 and 3 alone, and the offset ``phase + (((i0 + 3) freq + 1) >>> 1)`` for each of the four values of i0. In the third cycle the registered test results give i0, which selects the two partial sums and the offset of each polarization for the third register. The turn and the test are placed in a cycle of their own, because the path from the tap input into a pair product leaves only +208.2 ps of the 2.5 ns cycle at the slow corner. It is the worst path of the ``pll`` run (Results at LANES = 8 in the synthesis chapter). The head of sub-block k is in the table 11 cycles after its tap, and the lanes read the table in the cycle after ``ctl.first``. The tightest case is sub-block LANES - 1, whose tap leads the tap of the eof beat by at least S/LANES - 1 cycles. With the 6 cycles from the eof beat at ``foe_xin_nat`` to ``ctl.first`` in the input transposer, the budget holds for S/LANES >= 2 when lds_foe takes at least 4 cycles from ``fsync_foe_nat`` to ``foe_xin_nat``. lds_foe takes 7, which leaves 3 cycles of slack at LANES = 128 and S = 256.

End phase
---------

The end check of the slip chapter needs the phase of every lane at its last symbol and the head phase that follows it, in units of 1/512 turn. For a phase x let

``ph(x) = (((x + 512) mod 2^20) >> 11)``,

the top 9 bits of the lane phase register. For lane k and polarization P the end phase difference is

- ``D = (ph(h[k + 1]) - ph(theta_(S-1))) mod 512`` for k < LANES - 1,
- ``D = (-ph(theta_(S-1))) mod 512`` for k = LANES - 1,

where h[k + 1] is the head phase that lane k + 1 loaded as its theta_0 in the same superframe. Each lane keeps ``ph(theta_0)`` from its load until the next one. D is registered in the cycle in which symbol S - 1 is in the table stage (t + 2), leaves on ``pll_slip_end`` from t + 3, and holds until it is registered again, at least S cycles later. lds_slip reads it 37 cycles after t + 3. When the next superframe follows without a bubble, its loads of theta_0 happen in the cycle in which D is registered, and D takes the values of the superframe that ends.

``pll_xout_head`` carries ``ph(h)`` of sub-block 0 of every tap with ``sof``. The phase and a one-cycle ``valid`` appear together in the first cycle in which that head-table entry can be read, 11 cycles after the tap, and the phase holds until the next one. Reset clears both.

Integrator seed
---------------

Every lane keeps its own seed sample. In every superframe lane k of polarization P samples its integrator at j = S - 16, that is ``g[k] = f_{S-16}``, and holds it until the next sample. The mean of polarization P is

``F = (sum over the LANES lanes of g[k]) >>> log2(LANES)``,

formed by a pipelined adder tree. The lanes are split by index into two halves with the sums ``G_lo`` (k < LANES/2) and ``G_hi`` (k >= LANES/2), which are the two inputs of the last level of that tree.

Every tap with ``sof`` is numbered modulo 256, counting from 1 after reset, whether its superframe is later accepted, dropped or abandoned. The number goes with the head table of that ``sof`` and reaches the lanes with it. A superframe continues the previous one when its number is one more than the number of the superframe the lanes processed last and both have the same S. After reset the lanes count as having processed number 0 with S = S_MAX.

When the mean of a superframe is formed, the trend of polarization P becomes

- ``T = sat((G_hi - G_lo) >>> (log2(LANES) - 2), 26)`` at LANES >= 64, and ``T = 0`` at fewer lanes, when that superframe or the superframe the lanes processed before it carried ``hdr.first_after_lock``,
- ``T = sat(F - F_prev + 256 foe_delta, 26)`` when it continues the previous one,
- ``T >>> 1`` when it does not continue the previous one and halved S,
- ``sat(2 T, 26)`` when it does not continue the previous one and doubled S,
- T unchanged otherwise,

where ``F_prev`` is the mean formed one superframe earlier and ``foe_delta`` the FOE change carried by the superframe just sampled. T of polarization P is left unchanged in place of all of these when the superframe started any lane of P from ``256 win`` (Trend after a restart). T is the change of the lane mean over one superframe period, expressed in the FOE frame of the newer superframe. A superframe starts lane k of polarization P with

- ``f_0 = sat(256 corr, 26)`` when it carries ``hdr.first_after_lock``, whatever the lanes processed before it, with ``corr`` the word correction on ``foe_pll_correction``,
- ``f_0 = sat(256 win, 26)`` when it does not carry the flag and lane k of polarization P is lost, or restarts in a group in which G/2 or more lanes restart, with ``win`` on ``foe_pll_window``,
- ``f_0 = sat(R[k] + T - 256 (foe_delta + corr_kept), 26)`` when it does not carry the flag, lane k of polarization P restarts and is not lost, and fewer than G/2 lanes of its group restart, with R[k] the median of its lane group,
- ``f_0 = sat(g[k] + T - 256 (foe_delta + corr_kept), 26)`` otherwise,

where g, F and T belong to the last superframe the lanes processed, however long ago, ``foe_delta`` is the change of the FOE word at the start of the new superframe, and ``corr_kept`` is the ``corr`` of the superframe the lanes processed last when that superframe carried ``hdr.first_after_lock`` and the new one does not continue it, and 0 otherwise. Reset clears every g, every group median, both means, both trends, every departure and restart bit and ``corr_kept``.

Lane k runs sub-block k of consecutive superframes, which lie exactly one superframe period apart, so its own sample lags its next start by one period less S - 16 symbols. T adds the frequency change over that period. Written as ``F + (g[k] - F) + T``, the seed is the lane mean of the previous superframe, which is what the requirements name as the seed, plus two terms that the requirements do not name: the lane's own offset from that mean and the trend. The mean alone is up to about 60 MHz stale for the last sub-blocks on the steepest slope of the 140 MHz tone, which leaves 64-QAM with a BER floor near 2e-3 in the floating-point model. With the offset and the trend the residual comes from the curvature of the tone. By calculation it is near zero on the steepest slope and at most about 17 MHz at the peaks of the deviation, where the curvature is largest and the mean alone would be off by up to about 12 MHz.

A trend is only formed from two means one period apart. After a dropped or abandoned superframe, the means would span several periods and miss the FOE changes of the superframes the lanes never saw, and the next seed would apply all of that over one period. After a change of S the period itself changes. In both cases the superframe still starts from g[k] + T, and T is kept, scaled to the new period, until two consecutive superframes of the same S have passed the lanes. The PLL tracks the residual.

The first superframe in the lanes after a lock runs on the FOE word from the few heads before it. At LANES = 8 that word can be 3000 to 5000 words off in 16-QAM and up to about 17000 words (830 MHz) in QPSK, and at LANES = 128 it is about 800 words off (lds_foe chapter). lds_foe prepares the next word from these heads and the heads of the superframe itself before the superframe's eof beat, and ``corr`` is that word less the word of the superframe. Every lane of the first superframe therefore starts from the frequency that the better word gives. Its samples are then close to the carrier, and the second superframe starts from them less ``256 foe_delta``, where ``foe_delta`` equals ``corr``. On the steepest slope of the tone the residual carrier of the second superframe is 16 to 52 MHz at LANES = 128, more than the 64-QAM loop pulls in from zero (about 35 MHz), and a lane that starts too far off stays off because it seeds itself from its own sample.

A second superframe that does not continue the first, because a superframe was dropped in between or S changed, carries a ``foe_delta`` that lacks the acquisition's change, which is thousands of words at LANES = 8. The unit keeps ``corr`` of the first superframe and takes it out as ``corr_kept``. The tracking steps at the boundaries of the dropped superframes are missed, as after any drop. A lane of the first superframe that did not pull in has g[k] near ``256 corr``, so it starts near ``-256 foe_delta``, which is no worse than a start from zero. A trend from two means needs two consecutive superframes that did not carry the flag, so the third superframe after a lock forms the first such trend and the fourth starts from it.

Until then T is the lane slope of the superframe just sampled, in builds of 64 lanes or more. Lane k samples at symbol k S + S - 16 of the superframe, so the centres of the two halves lie half a period apart, and twice the difference of their means, ``4 (G_hi - G_lo) / LANES``, is the change over one period. It needs no FOE correction because one word de-rotates the whole superframe. A trend of 0 leaves the second and the third superframe after a lock a whole period of frequency change behind. On the steepest slope of the 140 MHz tone at 35 kHz (3.08e13 Hz/s) that is 39 MHz at S = 512 and LANES = 128, against a slope error of about 3.5 MHz rms.

Every lane sample carries about 9 MHz rms of laser and noise jitter, so the slope has an error of about 37 / sqrt(LANES) MHz rms, while the change per period grows with LANES S. The two are equal near 24 lanes at S = 512 and 38 lanes at S = 256. At LANES = 8 the slope would add about 13 MHz rms to every seed against a change of 2.5 MHz per period. In the bit-accurate model at LANES = 8 (16-QAM at 17.17 dB with the impairment set, steepest slope of the tone after the lock, ten runs of ``python3 dv/model/seed_trend.py qam16_impaired --lanes 8 --superframes 12 --cross 5 --runs 10`` with and without ``--slope``) the slope raised the seed error of the second and third superframes after a lock from 8.3 and 9.3 MHz to 13.4 and 15.9 MHz rms, at the same BERs of 1.94e-03 and 1.55e-03. Builds below 64 lanes therefore keep T = 0 there.

Example, LANES = 128: with g[k] = 10 k, G_lo = 20160 and G_hi = 61120, so T = 40960 >>> 5 = 1280, which is 10 per sub-block over 128 sub-blocks. A difference G_hi - G_lo = -33 gives T = -2, because the shift rounds toward minus infinity.

The figures below come from the bit-accurate model with the tone's steepest slope after the lock, counted on the unerased data slots of both polarizations and printed by ``python3 dv/model/seed_trend.py``. The seed error is that of polarization X, taken against the carrier frequency less the FOE word at each lane's first symbol. The BER is the mean over the runs, with the smallest and largest run in parentheses. At LANES = 128 (64-QAM at 25.58 dB with the impairment set, five superframes, lock in the first, steepest slope at the start of the fourth, ``--runs 6``):

.. list-table::
   :header-rows: 1

   * - First two superframes after a lock
     - Superframe after the lock
     - Seed error (rms)
     - BER
   * - both from zero
     - 2nd, 3rd, 4th
     - 42, 34, 32 MHz
     - 1.95e-02 (1.48e-02 to 2.67e-02), 1.20e-02 (5.81e-03 to 2.10e-02), 6.50e-03 (1.90e-03 to 1.42e-02)
   * - first from ``corr``, second from a seed (the rule above)
     - 2nd, 3rd, 4th
     - 10, 9.4, 9.2 MHz
     - 4.72e-03 (4.14e-03 to 5.31e-03), 1.76e-03 (1.63e-03 to 1.92e-03), 9.54e-04 (8.63e-04 to 1.09e-03)

The seed errors of the zero start stay above one period of change, because a lane that starts further off than the loop can pull in is still off when it is sampled, and that sample seeds it again.

With a commit of M that takes effect at the second superframe after the lock, which the input transposer therefore drops, the same channel over seven superframes (``--commit m --superframes 7 --runs 3``) gives for the next four superframes in the lanes:

.. list-table::
   :header-rows: 1

   * - Start after a lock
     - Seed error (rms)
     - BER
   * - both from zero
     - 78, 117, 172, 218 MHz
     - 4.10e-02, 6.51e-02, 8.38e-02, 9.17e-02
   * - first from ``corr``, second from zero
     - 78, 110, 155, 189 MHz
     - 2.86e-02, 5.01e-02, 6.73e-02, 7.35e-02
   * - first from ``corr``, second takes out ``corr_kept`` (the rule above)
     - 43, 22, 17, 15 MHz
     - 8.74e-03, 3.66e-03, 1.56e-03, 1.06e-03

At LANES = 8, twelve superframes with the steepest slope at the start of the fifth (``python3 dv/model/seed_trend.py CASE --lanes 8 --superframes 12 --cross 5 --runs N``), the correction helps 16-QAM and 64-QAM and leaves QPSK unchanged within the spread of the runs, so the rule is the same for every LANES:

.. list-table::
   :header-rows: 1

   * - Case, runs
     - BER of the 2nd, 3rd and 4th superframe, both from zero
     - The same, the rule above
   * - ``qam16_impaired``, 10
     - 2.66e-03 (1.47e-03 to 3.77e-03), 1.77e-03, 1.42e-03
     - 1.94e-03 (1.56e-03 to 2.31e-03), 1.55e-03, 1.29e-03
   * - ``qam64_impaired``, 6
     - 1.92e-02, 5.91e-03, 2.07e-03
     - 4.67e-03, 1.86e-03, 8.25e-04
   * - ``qpsk_impaired``, 6
     - 1.01e-03, 8.84e-04, 1.06e-03
     - 9.91e-04, 9.46e-04, 1.02e-03
   * - ``qpsk_impaired``, 6, commit of M at the second superframe
     - 1.05e-03, 1.12e-03, 9.71e-04
     - 9.46e-04, 9.50e-04, 9.39e-04

In QPSK at LANES = 8 the second word is not refined and is itself about 200 MHz rms off, up to about 570 MHz in 200 draws after a lock and 590 to 780 MHz in draws of the recovery stress after a switch of lds_fsync, so ``corr`` removes only part of the error of the first word, and the QPSK loop pulls in the rest within the first superframe when the second word lies within its pull-in range (the Reacquisition at LANES = 8 section of the lds_foe chapter). After the dropped superframe of the last row, the zero start leaves the next superframe 190 MHz off and the rule above 11 MHz, which the QPSK loop also pulls in.

Trend after a restart
~~~~~~~~~~~~~~~~~~~~~

A lane that starts from ``256 win`` (a lost lane, or a restart in a group in which G/2 or more lanes restart) moves F by the jump of its restart, which is no change of the carrier. The trend of a polarization is therefore held over every superframe that started one of its lanes from ``256 win``. The first superframe after a lock never does, because it starts every lane from ``256 corr``. The next superframe that continues the held one forms T again from two means that both follow the restart.

Without the hold T carries the jump as if the carrier had moved. A QPSK lane pulls the error in again, so such a trend decays. A 64-QAM lane that starts beyond its pull-in of about 35 MHz keeps the error in its sample, so the next mean moves by T once more and T renews itself. Every lane of the polarization takes the same T, so the lanes run away together, the group median moves with them, and the departure check sees only single lanes that stray from the group.

Draw 11077 of the recovery stress at LANES = 8 showed it on an earlier model (QPSK at 10.21 dB, S = 256, P = 64, a commit to 64-QAM at the fourth superframe). Six of the eight lanes of X were lost in the first superframe after the lock and restarted in the second from a window target about 9,000 words off, were lost again, and the first 64-QAM superframe restarted them from a target near the carrier. The trend of that pair was -4,800 words, and the seeds then fell by about 4,500 words per superframe, from -4,800 to -36,000 words over eight superframes. Where the error of a lane passed near a multiple of 2^20/P words, the first in-body pilot read the quarter of the head while the data between them was turned, so segment 0 left wrong without erasure 19 times in superframes 4 to 14 (``top_directed8/stress_trend_64qam``). The present model starts lanes of that draw from the window in one superframe only, while T is still 0, so the hold does not act there, and the case passes with and without it with the same expected outputs. The hold changes the expected outputs of the unit cases ``lock_qpsk`` and ``drift_group_qam64`` of ``dv/unit/pll_lane``. A trend cleared beyond max(512, 16 LANES) words also passed the draw on the earlier model (``python3 dv/model/track_guard.py --trend bound``) and was not taken, because it still lets a jump below the bound enter T.

Over draws 11000 to 11399 of the recovery stress at LANES = 8 (``FIRST=11000 COUNT=400 LANES=8 scripts/stress.sh``, run on the model with and without the hold) 397 draws pass either way. Draws 11203, 11317 and 11321 (QPSK) bring data late in both runs after the same number of beats, and neither run leaves a segment wrong without erasure. The hold removes the 128 segments that draw 11187 (QPSK, a commit to 16-QAM at P = 32) erased in steady state and 2 of draw 11317, so the erased share of steady state falls from 3,061 to 2,931 of 95,072 segments, and it changes no recovery time. LANES = 128 was not run.

On the clean channels of the Judged flags section at LANES = 8 and KI = 10 (``python3 dv/model/lock_detect.py --departures --audit --lanes 8 --ki 10``, seed sets 3000 to 3190 in steps of 10 for 16-QAM at P = 32 and in steps of 20 for the other five), the hold acted in 20 superframes of the five sets in steps of 20. In 16-QAM at P = 128 it lowered the false erasures of the departure check from 2 to 0 in 3,520 sub-blocks, the departures from 29 to 15 and the sample offset from 15.7 to 11.9 MHz rms, and neither run left a last segment wrong without erasure. In 64-QAM at P = 128 two more lanes restarted with the hold (93 against 91) and the other counts were the same, with 8 false erasures in 3,520 sub-blocks in both runs. The other formats and P gave the same counts with and without the hold. LANES = 128 and the other seed sets were not run.

A restart from the group median is not covered. It moves F by the jump of the restarted lanes divided by LANES, and T takes that in. By calculation, at LANES = 8 this exceeds the 64-QAM pull-in only when the distances of the lanes that restart from the median add up to more than about 280 MHz (eight times the pull-in), for example three lanes each more than about 93 MHz from it.

Restart of a lost lane
~~~~~~~~~~~~~~~~~~~~~~

A lane is lost when the count of its lock detector reached ``LOCK_LIMIT`` in every segment of its sub-block before the last one in the superframe the lanes processed last (segment 0 alone when N = 2). Held flags and flags set by the next segment are left out, and each lane hands the lost-lane write a copy of the count flag of its last closed segment. The flag of the last segment is left out because it is written only 7 cycles after symbol S - 1, after the next seed has been registered. Reset clears every lost bit, and the format and P of the superframe that set them do not matter. 64-QAM, and 16-QAM at P = 32 and 64, never flag a segment before the last, so their lanes are never lost.

A QPSK lane at LANES = 8 pulls itself in within a superframe from about 6,000 words and never from 15,000 words or more. Its seed follows its own sample, so an error that large is kept through every change of the FOE word, while tracking moves the word only by 1/2^SHIFT of its step per superframe. A word of the recovery stress that came from seven to twelve heads without refinement left lanes 12,000 to 16,000 words off, and the lock detector then erased every segment until the word had tracked close enough. The target of each tracking update (the mixed word of one window, or the refined word) is much closer than the word itself in these draws, so a lost lane restarts from it, as every lane of the first superframe after a lock does. ``win`` belongs to the superframe in the lanes, whose eof beat reached lds_foe before its ``ctl.first``, by the same timing as ``corr``. A lane that is only pulling in still leaves some segments unflagged and keeps its own seed.

In the recovery stress through the bit-accurate model at LANES = 8 (``python3 dv/model/recovery_stress.py --first N --count 1``) the rule gives:

.. list-table::
   :header-rows: 1

   * - Draws
     - Own seed only
     - With the restart
   * - 1021, second deletion
     - no data
     - data after 843.9 beats (limit 768)
   * - 5359, commit of M
     - 768 beats (limit 768)
     - 256 beats
   * - 5514, framing jump
     - 908.5 beats (limit 768)
     - 652.5 beats
   * - 5790, seed commit
     - 1,024 beats (limit 768)
     - 0 beats
   * - The first 100 draws of the integration list
     - 1 draw late, 686 of 24,064 segments erased in steady state, no unflagged wrong segment
     - 1 draw late (1021), 662 of 24,064 erased, no unflagged wrong segment

The restart acted on 286 lanes in 18 of the 100 draws, all of them QPSK or 16-QAM at P = 128, and changed no recovery time other than that of draw 1021. Draw 1432 (QPSK, P = 128) erased 9 more segments in steady state, and draws 1063 (16-QAM, P = 128) and 1449 (QPSK, P = 32) erased 10 and 21 fewer. A rule that restarts a lane flagged in half of its segments made draw 1432 late (1,591.8 beats against 1,536), because it also restarts lanes that are pulling in. Restarting from the word alone, or from the mean of the lanes of the polarization that were not lost, left the four draws as late as before and made draw 5790 later (2,304 beats), because in these draws every lane of a polarization is lost and the word itself is 10,000 to 16,000 words off. Draw 1021 stays late because the targets of its first two windows after the deletion are still about 8,600 and 6,500 words off. With the erasure of the lock detector switched off in the model, the same draw reaches data after 587.9 beats with no wrong segment, so the erasure of lanes that are still pulling in makes it late.

The second superframe is the next one that reaches the lanes after the superframe with ``hdr.first_after_lock``. Superframes that are dropped at the input transposer never reach the lanes, so the superframe after them takes the place of the second and takes out ``corr_kept``. When the flagged superframe itself is dropped, lds_xpose_in moves the flag to the next superframe it accepts, which then takes the place of the first. An abandoned superframe is always followed by the first superframe of a new lock, which carries ``hdr.first_after_lock`` and starts from its own ``corr`` by the first rule. At every ``ctl.first`` the unit registers the ``hdr.first_after_lock`` of the new superframe, that of the superframe before it, ``256 corr`` for the lanes and ``corr`` itself when the new superframe carries the flag (0 otherwise). The trend is the lane slope (0 below 64 lanes) when either of the two flags is set. Reset clears all of them. The unit has no lock input, and a loss of lock needs no action because the first superframe of the next lock carries ``hdr.first_after_lock`` itself.

In the bit-accurate model at LANES = 128, 64-QAM at 25.58 dB with the impairment set, S is halved from superframe n + 1 = 9 on, so that n + 1 and n + 2 are dropped, and the tone's steepest slope falls at the start of n + 3. The three rules give these BERs on the unerased data slots:

.. list-table::
   :header-rows: 1

   * - Rule for T across a drop or a change of S
     - n + 3
     - n + 4
     - n + 5
     - n + 6
   * - formed from the means as usual
     - 1.0e-03
     - 3.4e-03
     - 1.7e-03
     - 1.1e-03
   * - set to 0
     - 1.5e-02
     - 1.8e-02
     - 1.0e-02
     - 6.8e-03
   * - kept and scaled (the rule above)
     - 1.0e-03
     - 4.8e-04
     - 5.2e-04
     - 5.1e-04

The last superframes at S = 512 before the commit gave 5.2e-04 and 5.3e-04. A trend of 0 is worse than a stale one because every lane starts from its own sample, so a seed error carries on through the samples of later superframes.

Example, LANES = 8, polarization X: after a superframe with g = (100, 200, ..., 800), F = 450, T = 48, and the next superframe continuing it, neither of them carrying ``hdr.first_after_lock``, carrying ``foe_delta = 1`` and holding no error, every lane starts from g[k] + 48 - 256 and keeps it, so the new g is (-108, -8, ..., 592), F = 242 and T = 242 - 450 + 256 = 48. Had a superframe been dropped in between, the lanes would start from the same seeds and T would stay 48. Had the new superframe also halved S, T would become 24. The model tests ``test_seed_is_own_sample_plus_trend`` and ``test_trend_is_held_across_a_gap_or_a_change_of_s`` run these cases, and ``test_first_superframe_after_a_lock_starts_from_its_correction``, ``test_second_superframe_dropped_after_a_lock``, ``test_first_superframe_after_an_abandon_starts_from_its_correction`` and ``test_trend_after_a_lock_is_the_lane_slope`` run the rules after a lock. Example: a first superframe after a lock with ``corr = -3000`` starts every lane from -768000, and a second superframe that continues it with ``foe_delta = -3000`` and a lane slope T = 40 starts lane k from g[k] + 768040. Had a superframe been dropped between them with the second carrying ``foe_delta = 5``, ``corr_kept`` would be -3000 and lane k would start from g[k] + 40 - 256 (5 - 3000) = g[k] + 766760.

The sample is taken in the cycle in which symbol S - 16 is in the table stage (t + 2 in the table below). The tree adds one level per cycle from the registered samples, so the mean and the lane slope ``(G_hi - G_lo) >>> (log2(LANES) - 2)`` are registered log2(LANES) cycles after the sample and T one cycle later, 8 cycles after the sample at LANES = 128. The next ``ctl.first`` comes at least 14 cycles after the sample. In that cycle the unit registers per polarization ``T - 256 (foe_delta + corr_kept)``, ``256 corr`` and ``sat(256 win, 26)``, and in the next cycle every lane loads the saturated sum of its own g and that offset, ``256 corr`` or the restart value. ``win`` lies within twice the word limit of 40,960, so ``256 win`` never saturates either. The lost bit of a lane is written with the flag of every segment s < N - 1 and read at the next ``ctl.first``, before segment 0 of the new superframe closes. Each group of G lanes ORs the window starts of its lanes into a flop in every cycle. In the cycle of ``ctl.first`` the unit registers per polarization the OR of these flops, or 0 when the superframe carries ``hdr.first_after_lock``, and this bit disables the register of T when the superframe's own T is formed. The lost and restart bits are final at least 9 cycles before ``ctl.first`` and hold until the load, so the group flops equal the selects that the lanes load with, and the cycle of ``ctl.first`` sees only an OR of LANES/G bits. The product of an 18-bit ``corr`` and 256 fits the 26-bit integrator, so its saturation never acts.

lds_foe registers ``corr`` with the eof beat of a superframe at ``fsync_foe_nat`` and holds it until the next eof beat. The word it prepares is ready 37 cycles after the close beat (beat S - 48) at the input, and the eof beat (beat S - 1) comes at least 47 cycles after the close beat, so ``corr`` is final when it is registered. ``ctl.first`` of the same superframe follows exactly 13 cycles after that eof beat (7 cycles in lds_foe and 6 in lds_xpose_in), and the next eof beat comes at least S_MAX/2 = 256 valid beats later. The lanes therefore read the ``corr`` of their own superframe for both S, every LANES and any pattern of tvalid gaps. Gaps only lengthen the time from the close beat to the eof beat, and no gap falls between the eof beat and ``ctl.first`` because both pipelines run every cycle.

Departed lanes
~~~~~~~~~~~~~~

The lanes of one polarization see the same carrier, so their samples differ by noise and by the change of frequency across the superframe. A 64-QAM lane that starts about 35 MHz or more from the carrier can turn by a quarter or more before it settles, and the BPS follows it through its unwrap. When the BPS then settles on a wrong test phase after the last in-body pilot, the last segment leaves wrong although every pilot passes, the end check stays inside its bound of 1/8 turn and the lock detector is off. Because the lane seeds itself from its own sample, it starts off again in the next superframe. Each sample is therefore compared with the samples of its neighbours.

The lanes of a polarization are split by index into groups of G = min(LANES, 16) lanes, lanes i G to i G + G - 1 forming group i. lds_pll is built only for LANES a power of two of at least 8 (elaboration stops below 8), so G is 8 or 16. The centre of the group of lane k is its median,

``R[k] = (v[G/2 - 1] + v[G/2]) >>> 1``, with v the G samples of the group in ascending order.

Lane k of polarization P departs in a 16-QAM or 64-QAM superframe with KI of at least ``DRIFT_KI_MIN`` = 10 when

``|g[k] - R[k]| > DRIFT_BOUND``, with ``DRIFT_BOUND = 196608``,

which is 768 words, or 37.5 MHz at 51.2 GBd, and restarts when

``|g[k] - R[k]| > DRIFT_RESTART``, with ``DRIFT_RESTART = 131072``,

which is 512 words, or 25 MHz, inside the 64-QAM pull-in of about 35 MHz. Every lane that departs also restarts. The sum ``v[G/2 - 1] + v[G/2]`` and the difference ``g[k] - R[k]`` are formed in 27 bits, so neither wraps, and R[k] fits the 26 bits of a sample. No lane departs or restarts in a QPSK superframe or in a superframe with KI below 10. The next superframe that the lanes process starts a restarting lane from R[k], or from ``256 win`` when G/2 or more lanes of its group restart, by the seed rules above, unless that superframe carries ``hdr.first_after_lock`` or the lane is lost. The lock flag of segment N - 1 of lane k is set, whatever its count, when in the same superframe

- lane k departs and also departed in the superframe that the lanes processed before it,
- ``|g[k] - R[k]| > DRIFT_ERASE``, with ``DRIFT_ERASE = 393216`` (1,536 words, 75 MHz), or
- G/2 or more lanes of its group depart, whether lane k departs or not.

lds_slip then erases the segment with the slots of a failed end check. The lost bit is formed from the flags of segments 0 to N - 2 only, so a departure never makes a lane lost. The check acts on the last segment and on the next seed only, because the flags of the earlier segments have been read by lds_slip when the sample is taken. Neither a loss of lock nor ``hdr.first_after_lock`` clears a departure bit, so a lane that departed in the last superframe before a loss of lock and departs again in the first superframe after the next lock counts as departing twice in a row. That superframe is erased whole in any case.

A group is used rather than all the lanes because on the steepest slope of the tone the samples of one superframe at LANES = 128 and S = 512 span about 39 MHz, and those of 16 consecutive lanes about 4.9 MHz. The median is used rather than the mean because several lanes that are off together pull a mean toward them. With three lanes of eight at 2,200 words and five at 0, the mean lies 825 words from the five, which would all depart and restart 40 MHz off, beyond the 64-QAM pull-in. The median stays with any majority of the group, so while fewer than G/2 lanes are off the lanes in lock do not depart and restart only by their own noise, and an off lane restarts from a value of the majority. A single lane that is off moves the median by at most half the gap between the two middle samples, so it departs when it lies about 37.5 MHz from the other lanes, against 42.9 MHz from the other seven lanes at LANES = 8 and 40.0 MHz from the other fifteen at 16 or more lanes with the mean. The 37.5 MHz hold for one lane off only. When m lanes are off together in the same direction, the spread of the lanes in lock moves the median toward them. With Gaussian samples of 9.5 MHz rms in lock, the off lanes depart on average from about 38, 40, 45 and 49 MHz for m = 1, 3, 6 and 7 at G = 16, and from about 39, 42 and 45 MHz for m = 1 to 3 at G = 8 (by calculation, not measured). The restart distances rise by the same amounts, from 25 MHz for one lane to about 33 and 37 MHz for six and seven lanes off together at G = 16, and 33 MHz for three at G = 8. At m = G/2 the median lies between the two clusters, so no lane departs while they lie less than 75 MHz apart (about 85 to 89 MHz with the noise), and the last segments of the off lanes are not erased. Once the clusters lie more than 50 MHz apart, every lane lies more than 25 MHz from the midpoint and restarts, and because half the group or more restarts, each restarts from ``256 win``, the FOE target from which a lost lane restarts, rather than from the midpoint, which lies half the gap from both clusters (row DL6 of the design review). Below 50 MHz apart no lane of such a group restarts. A 64-QAM lane that lies beyond the pull-in of about 35 MHz but inside the distance at which it restarts, which happens only with several lanes off together, is not restarted and can leave its next last segment wrong, as listed among the residuals of the interface chapter. When half the group or more depart, no majority lies inside the bound and the lanes that did not depart cannot be trusted either, so the whole group is erased. Its restarting lanes start from ``256 win``, because the median of such a group may lie between two clusters. Draw 2328 of the recovery stress leaves no wrong segment with the rule.

A restart from the median of lanes in lock costs a lane in lock nothing, so the restart bound lies below the pull-in, while the erasure keeps the wider bounds (row DL7 of the design review). A first departure restarts the lane without erasing its last segment. A lane in lock has single samples far out in the tail, mostly 40 to 75 MHz from its group in 64-QAM, and is back in the group at its next sample, while a lane that starts far off turns in the superframe after its sample, which the restart prevents. A lane that stays off departs again and has its last segment erased from the second superframe on. A departure beyond ``DRIFT_ERASE``, which lies past nearly all of the tail of clean traffic (3 of 31,680 samples in the runs below), is erased at once.

Example, LANES = 8, 64-QAM: the samples g = (0, 0, 0, -240000, 0, 0, 0, 0) give R = 0 for every lane, so lane 3 departs by 240,000 and the others do not. The next superframe starts lane 3 from T - 256 (foe_delta + corr_kept) and every other lane from its own sample by the usual rule. The last segment of lane 3 is erased only when lane 3 also departed in the superframe before. The samples g = (563200, 563200, 563200, 0, 0, 0, 0, 0) give R = 0 as well, and lanes 0 to 2 depart beyond ``DRIFT_ERASE``, so their last segments are erased and they restart from 0, while lanes 3 to 7 keep their own seeds and segments. The samples g = (150000, 0, 0, 0, 0, 0, 0, 0) restart lane 0 from R = 0 without a departure. The samples g = (360000, 360000, 360000, 360000, 0, 0, 0, 0), lanes 0 to 3 about 69 MHz off, give R = 180000. No lane departs, so no segment is erased, but all eight lanes lie 180,000 from R and restart, and because half the group restarts they restart from ``256 win``. The samples g = (700000, 700000, 700000, 700000, 0, 0, 0, 0) give R = 350000, so all eight lanes also depart, and the group is erased and restarts from ``256 win``.

The median is formed in four registered steps after the sample: a compare of every pair of lanes of the group, in which the lower index goes first on equal samples, the rank of every lane as the count of lanes ahead of it, the two samples of ranks G/2 - 1 and G/2, and their mean. The departure and restart bits are registered one cycle later, 5 cycles after the sample at every LANES. A per-lane erase bit, registered 6 cycles after the sample, is ORed into the lock flag of segment N - 1 when that flag is written. The sample is taken with symbol S - 16 in the table stage (t + 2), and the flag of segment N - 1 is written with symbol S - 1 at t + 6, 19 cycles after the sample. The departure and restart bits and the medians hold until the next sample, so the next ``ctl.first``, at least 14 cycles after the sample, reads them with the samples. Reset clears them, the departure bits of the previous superframe and the flags. Per group the rule costs G (G - 1)/2 compares of two 26-bit samples with a flop each (120 at G = 16, 1,920 at LANES = 128 over both polarizations), G population counts of log2(G) bits, two G-way selects and an adder. Per lane and polarization it costs a subtraction, three compares with constants and four flops, and per group a saturating adder for the restart value and counts of its departed and restarted lanes.

The bounds were set from the bit-accurate model at the acceptance SNRs with the impairment set. In lock a sample lies about 9 to 10 MHz rms from its group median in both formats, and 64-QAM has a tail beyond the Gaussian, with single samples up to about 75 MHz off, and rarely more, that are back in the group at the next sample. The figures below were printed by ``python3 dv/model/lock_detect.py --departures --rates --fmt F --p P --seeds N ...`` at LANES = 8 with S = 512, 24 superframes per seed set and the seed sets 3000 to 3290 in steps of 10 for 64-QAM and 3000 to 3190 for 16-QAM. The command counts every superframe except the first after a lock. A flag erases segments N - 2 and N - 1 and head pilots 0 to 2 of the next sub-block, as a failed end check does. The last column counts the samples that lie more than 42.9 MHz from the mean of the other seven lanes of their group, which the earlier rule with the group mean would have flagged.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 24 18

   * - Channel
     - Sub-blocks
     - Departed
     - Flagged
     - Beyond 42.9 MHz from the other lanes
   * - 64-QAM at 25.58 dB, P = 32
     - 10,560
     - 44
     - 0
     - 27
   * - 64-QAM at 25.58 dB, P = 64
     - 10,560
     - 33
     - 1
     - 25
   * - 64-QAM at 25.58 dB, P = 128
     - 10,560
     - 53
     - 13, 11 of them in the first three superframes after the lock
     - 46
   * - 16-QAM at 17.17 dB, P = 32
     - 7,040
     - 0
     - 0
     - 0
   * - 16-QAM at 17.17 dB, P = 64
     - 7,040
     - 0
     - 0
     - 0
   * - 16-QAM at 17.17 dB, P = 128
     - 7,040
     - 56
     - 66, 3 of them in lanes without a flag of the lock detector
     - 71

In 64-QAM the check restarts 4.1e-3 of the lanes of clean traffic (130 of 31,680 sub-blocks) and erases the last segment of 4.4e-4 of them (14, with an exact Poisson 95 % interval of 2.4e-4 to 7.4e-4). These are flags, and the judged counts below show how many of them erased right data. The earlier rule would have erased about 3.1e-3 (98), which its first measurement of 6 in 13,632 sub-blocks had understated. At P = 32 and 64 the check erased 1 of 21,120 sub-blocks (4.7e-5, interval 1.2e-6 to 2.6e-4), and at P = 128 it erased 13 of 10,560 (1.2e-3, interval 6.6e-4 to 2.1e-3). Eleven of those 13 fall in the first three superframes after the lock, in two seed sets (3080 and 3190) whose lanes are still pulling in. The other superframes gave 3 flags in 31,680 sub-blocks (9.5e-5, interval 2.0e-5 to 2.8e-4). In 16-QAM at P = 32 and 64 no lane departed in 14,080 sub-blocks (below 2.6e-4 at 95 %). At P = 128, where the lock detector is on, five of the twenty seed sets had lanes that lost lock, and 63 of the 66 flags fell on lanes that the detector flagged as well, so the check added 3 in 7,040 (4.3e-4, interval 8.8e-5 to 1.2e-3). The channels ran with the reset gains (KP = 4, KI = 10). Other KI are covered in Loop gains below.

The table and the rates above were measured before ``DRIFT_RESTART``, when a lane restarted only when it departed. The erasure rule is unchanged, but the earlier restarts change the later samples. A shorter run with the restart bound (``python3 dv/model/lock_detect.py --departures --rates --fmt F --p P --seeds 3000 3010 ... 3090``, ten seed sets of 24 superframes and 3,520 sub-blocks per P at LANES = 8) gave the following.

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 30

   * - Channel
     - Restarted (from the window)
     - Departed
     - Flagged
   * - 64-QAM at 25.58 dB, P = 32
     - 51 (0)
     - 9
     - 0
   * - 64-QAM at 25.58 dB, P = 64
     - 52 (0)
     - 5
     - 0
   * - 64-QAM at 25.58 dB, P = 128
     - 71 (4)
     - 19
     - 8, all in the first three superframes after the lock of seed set 3080
   * - 16-QAM at 17.17 dB, P = 32
     - 20 (0)
     - 0
     - 0
   * - 16-QAM at 17.17 dB, P = 64
     - 25 (0)
     - 0
     - 0
   * - 16-QAM at 17.17 dB, P = 128
     - 41 (4)
     - 19
     - 22, all in lanes that the lock detector flagged as well

In 64-QAM 1.6e-2 of the lanes restart (174 of 10,560), four times as many as with the earlier rule, and the check flagged 8 last segments in 10,560 sub-blocks (7.6e-4, interval 3.3e-4 to 1.5e-3). In 16-QAM the check added no flag to those of the lock detector. The run is too short to compare the erasure rates of the two rules.

On the recovery stress draws that left a 64-QAM segment wrong without erasure (``python3 dv/model/lock_detect.py --departures --first N --count 1``):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Draw
     - Without the check
     - With the check
   * - 5571, 64-QAM, P = 32, foreign seed
     - 1 unflagged wrong segment
     - none, 1 departed lane, no flag
   * - 2328, 64-QAM, P = 128
     - 1 unflagged wrong segment
     - none, 17 departed lanes, 13 flags (21 and 22 before the restart bound)

In draw 5571 lane 3 of X departs by 47 MHz in the first superframe after the relock, whose output is erased, and restarts from the group median, so it no longer turns in the second. In draw 2328 up to five lanes of a polarization sit 50 to 150 MHz from their mean for ten superframes without the check. With the check before the restart bound, four lanes of each polarization depart in the first superframe after the relock, and both groups are erased whole. In the next three superframes eleven lanes depart, five of them for the second time in a row or beyond 75 MHz, which are erased, while the six first departures, 38 to 67 MHz from the median, restart without erasure and leave no wrong segment. Every lane lies within the bound from the fifth superframe after the relock. ``scripts/stress.sh`` passes both draws (``FIRST=2328 COUNT=1 LANES=8``, recovery at most 0.728 of the limit, and ``FIRST=5571``, 0.667). With the model of this chapter, ``python3 dv/model/lock_detect.py --departures --first N --count 1`` leaves draw 5571 with 1 unflagged wrong segment without the check and none with it, and draw 2328 with none either way (17 departed lanes, 13 flags), and ``python3 dv/model/recovery_stress.py --check --lanes 8 --first N --count 1`` passes both with the same recovery.

Judged flags
~~~~~~~~~~~~

An erased slot carries zero LLRs, so the output cannot show whether a flagged segment held right data. ``python3 dv/model/lock_detect.py --departures --audit --lanes L --fmt F --p P --seeds ...`` therefore judges every last segment on the hard decisions of the demapper input, which an erasure does not clear. A last segment is wrong when more than a quarter of its counted data bits are wrong, as in the segment check of the directed cases. A flag of the check on a lane that the lock detector did not flag is false when its segment is not wrong. The command counts every superframe after the first after a lock, with 24 superframes per seed set at LANES = 8 and 12 at LANES = 128, and gives exact Poisson 95 % intervals. The clean channels below ran with the rule of this section at KI = 10, S = 512 and the seed sets 3000 to 3190 in steps of 10 at LANES = 8 and 3000 and 3010 at LANES = 128.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 16 12 24

   * - Channel
     - LANES
     - Sub-blocks
     - Flags beyond the lock detector
     - False
     - False rate (95 % interval)
   * - 64-QAM at 25.58 dB, P = 32
     - 8
     - 7,040
     - 0
     - 0
     - below 5.2e-4
   * - 64-QAM at 25.58 dB, P = 64
     - 8
     - 7,040
     - 1
     - 1
     - 1.4e-4 (3.6e-6 to 7.9e-4)
   * - 64-QAM at 25.58 dB, P = 128
     - 8
     - 7,040
     - 13
     - 12
     - 1.7e-3 (8.8e-4 to 3.0e-3)
   * - 16-QAM at 17.17 dB, P = 32 and 64
     - 8
     - 7,040 each
     - 0
     - 0
     - below 5.2e-4 each
   * - 16-QAM at 17.17 dB, P = 128
     - 8
     - 7,040
     - 2
     - 2
     - 2.8e-4 (3.4e-5 to 1.0e-3)
   * - both formats, P = 32, 64 and 128
     - 128
     - 5,120 each
     - 0
     - 0
     - below 7.2e-4 each, below 1.2e-4 over the 30,720

Over all 72,960 sub-blocks the check erased 15 right last segments (2.1e-4, interval 1.2e-4 to 3.4e-4), which misses the 1e-4 per sub-block that the slip chapter allows for false end checks, and erased one wrong segment that nothing else erased. Thirteen of the 15 fall in the second to fourth superframe after the lock: one group of eight 64-QAM lanes at P = 128 in which four lanes departed and whose whole erasure caught the one wrong segment, three first departures beyond 75 MHz in one polarization, a repeated departure, and a 16-QAM group at P = 128. From the fifth superframe on the check erased 2 right segments in 57,984 sub-blocks (3.4e-5, interval 4.2e-6 to 1.2e-4), both single samples beyond 75 MHz. The group rule caused 9 of the false erasures, the far rule 5 and a repeated departure 1. Other rules were evaluated on the same samples. Without the far rule 10 false erasures remain and the catch is kept, and every rule that drops the group erasure or asks it to repeat leaves the one wrong segment without erasure. None meets the allowance, so the rule is unchanged and the rate remains a miss of it (row DL17 of the design review).

The departure check misses a lane that turns within the superframe of its first departure below 75 MHz. Its last segment is erased by the loose pilots or the 64-QAM end bound of the lds_slip chapter when its output turns by about 12 degrees at its last pilot or 7/64 turn at its last symbol, and leaves wrong otherwise, a residual against use case 6 of the requirements. The clean channels above held 170 first departures and none of them left its last segment wrong. In the recovery stress, 40 draws in 16-QAM and 64-QAM at LANES = 8 (the draws from 10001 to 10068 whose format is not QPSK, ``python3 dv/model/lock_detect.py --departures --audit --first N --count 1``) held 60 first departures in 7,424 lane superframes and left no unflagged wrong segment. Over all 230 first departures the chance that one leaves its last segment wrong is therefore below 1.6e-2 at 95 %, and per lane and superframe below 4.6e-5 (0 in 80,384 lane superframes). Neither figure shows a chance below one in a million per event, and no rule was found that closes the residual at an acceptable cost. A flag at every first departure would add the first departures of lanes in lock, 2.3e-3 per sub-block on the clean channels, which is far above the allowance of 1e-4, and no other signal in the unit separates the two kinds of lane. The residual therefore stays listed in the interface chapter (row DL18 of the design review).

Draw 11268 of the recovery stress at LANES = 128 shows it (``python3 dv/model/recovery_stress.py --check --lanes 128 --first 11268 --count 1``, 64-QAM at 25.42 dB, S = 512, P = 32, 59 symbols deleted in the fourth superframe). In the erased first superframe after the relock lane 90 of Y ends 18.5 MHz from its group median, inside the restart bound, and keeps its own seed. In the next superframe it lies 42 MHz from the median at its sample, a first departure, and its BPS unwrap falls back by a quarter after the last in-body pilot, so its last segment is turned while every pilot passes. It was the only wrong segment of this kind in the draws 11000 to 11299 at LANES = 128. The first departures of those draws were not counted, so no new rate per first departure is given. Its end sum is -64, which the 64-QAM end bound of the lds_slip chapter fails, so the segment is now erased (``top_lanes128/stress_depart_64qam``).

Loop gains
~~~~~~~~~~

The spread of the samples follows the loop gain. The same command with ``--ki K`` gave, at LANES = 8, P = 128 in 64-QAM and P = 64 in 16-QAM, three seed sets each, before the rule below:

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - KI
     - 64-QAM, rms offset from the median
     - 64-QAM, flags of right segments
     - 16-QAM, rms offset and flags of right segments
   * - 8
     - 76 MHz
     - 602 of 1,056
     - 30 MHz, 80 of 1,056
   * - 9
     - 20.5 MHz
     - 12 of 1,056
     - not run
   * - 10
     - 10.2 MHz
     - see above
     - 8.8 MHz (P = 64), see above
   * - 12
     - 4.5 MHz
     - 0 of 1,056, no departure
     - 4.0 MHz, 0 of 1,056, no departure
   * - 14
     - 2.5 MHz
     - 0 of 1,056, no departure
     - not run

Below KI 10 the samples of lanes in lock spread beyond the bounds, and bounds scaled with the spread would lie beyond the 64-QAM pull-in of about 35 MHz, where a restart no longer brings a lane in. The check is therefore off at KI below ``DRIFT_KI_MIN`` = 10, taken with the format at the sample. No lane departs, restarts or is flagged there, and a 16-QAM or 64-QAM lane that does not track is caught only by its pilots, the end check and, in 16-QAM at P = 128, the lock detector. From KI 10 to 15 the bounds are the same. At KI 12 and above the spread shrinks and no lane departed, while a narrower loop also pulls in less, so a lane between its pull-in and 37.5 MHz leaves its last segment unerased more often there, and one between its pull-in and 25 MHz is not restarted. That was not measured. The register description of the interface chapter asks software to keep KI at 10 or more in 16-QAM and 64-QAM.

Timing
------

The pipeline never stalls and has the same latency in every mode. Cycle t is the cycle in which symbol j is on ``xin_pll_ctl``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - input register
   * - t + 1
     - C r products, and at j = 0 the load of theta_0 and f_0
   * - t + 2
     - p and q, sine and cosine table of theta_j, and the write of theta_{j+1} and f_{j+1} from E_{j-4}
   * - t + 3
     - products with the table values
   * - t + 4
     - z and w, slicer, u and v
   * - t + 5
     - output on ``pll_bps_ctl`` and ``pll_bps_pq``, phase error e_j
   * - t + 6
     - write of theta_{j+5} and f_{j+5} from E_j, and the lock count of e_j

The latency from ``xin_pll_ctl`` to ``pll_bps_ctl`` is 5 cycles.

Lane groups
-----------

The lanes are taken in groups of ``CONTROL_LANES`` = 8 lanes (16 lane instances), so there are ``CONTROL_COPIES`` = LANES/8 groups, 16 at LANES = 128 and one at LANES = 8. Each group holds its own copy of every value that its lanes share, so that no register or decode of the unit drives all lanes. Each copy sits in its own ``always_ff`` block marked ``keep`` (synthesis chapter, Lane commands).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Copy
     - Content
   * - Lane control
     - The load strobe, the valid bits of the product, table, rotation, slicer, detector and lock stages, the test j >= 4 of the filter, KP, KI and ``pll_joint``, the formats of the slicer and the detector, the segment strobes, enable, ``LOCK_BOUND``, ``LOCK_LIMIT`` and ``LOCK_CLEAR`` of the lock detector, its hold enable (QPSK), the strobe that sets every lane suspect after a lock and the strobe that lets a segment flag the one before it, and the write strobe of the end phase differences.
   * - Sample picks
     - One bit per lane of the group for the decimated sample and one for the error of the statistics, set for lane j mod LANES of the output stage and of the lock stage.
   * - Lost-lane write
     - The write strobe and first segment of the lost-lane flags of the group.
   * - C
     - Both matrices, held in lds_iqest (lds_iqest chapter).

The lane control and the picks are loaded with the values that the control and configuration pipeline will hold in the next cycle, the lost-lane write with the lock strobes of its own group, and a copy of C with the next value and under the enable of C. Every copy therefore equals, in every cycle from reset on, the value that the unit formed once for all lanes before the copies were made. The decimated sample and the error of each polarization are the OR over the lanes of each lane output masked by its pick. The input register of every lane loads in every cycle and is read only when the product valid bit is set, so ``xin_pll_ctl.valid`` reaches no lane.

The lanes, the decimated samples and the statistics are unchanged bit for bit and cycle for cycle. The loop delay stays 5 cycles (case ``pll_lane/delay``), the latency to ``pll_bps_ctl`` stays 5 cycles (assertion ``fixed_latency``), and every case of ``top_lanes8`` with output still measures an end-to-end latency of 2S + 86 cycles against the limit of 2S + 160 (598 cycles at S = 256, 1,110 at S = 512). Every top-level output of ``top_lanes8``, ``top_directed8`` and ``top_modes8`` still equals the bit-accurate model, which was not changed.

Decimated samples
-----------------

In the cycle of symbol j the unit samples lane ``k = j mod LANES`` of each polarization. lds_iqest receives z and the decision (a, b) of that lane and symbol. The same lane supplies e for the statistics.

Statistics
----------

For each polarization ``pll_mon_stat.err_sq`` is the sum of e^2 of the sampled lane over the S symbols of a superframe, and ``count`` is S. In joint mode e is the error of the polarization itself, before averaging. ``valid`` is asserted for one cycle, 9 cycles after the cycle of the superframe's last symbol on ``xin_pll_ctl``, and the fields hold until the next pulse.

Reset
-----

Reset clears the control pipeline and sets the group copies to the values of the cleared pipeline. It also clears the head-table selection and bindings, the ``sof`` count and the numbers of the tables, the seed samples, means, trends and ``corr_kept``, and lds_iqest, whose C returns to the identity, and the lock count, both lock flags, the suspect bit, the bit of the last quiet segment and the copy of the last count flag of every lane. Head tables and the other lane registers are not cleared. A superframe in the lanes when reset is asserted is lost, and the first superframe after reset starts from its own head phases and the rules above.

Checks
------

The bound checker ``lds_pll_chk`` asserts that ``pll_bps_ctl`` is ``xin_pll_ctl`` delayed by 5 cycles, that the input runs S cycles without a bubble, that the filter of symbol j uses the error of symbol j - 4 and none for j < 4, that lane 0 starts every superframe from its head-table entry, that the first and the last lane load their seeds, start from ``256 corr`` in every superframe that carries ``hdr.first_after_lock``, whatever the superframe before it, that no superframe starts while a seed sample is still being summed, that the decision levels handed to lds_iqest are odd and inside the format, that every head-table entry read at ``ctl.first`` was written after the ``sof`` of its table, that every accept follows a ``sof``, that no element of C moves against the sign of its step, which is how a wrap would show, that lane 0 of X has its odd flag set when its last segment closes after the departure check flagged it, that lane 0 of X flags every QPSK segment that closes while it is suspect, other than the segment that clears the bit (``held_flags_segment``), that every group copy of the lane control equals the value formed from the pipeline in the same cycle, that every copy of C equals C, that the hold bit of T registered at ``ctl.first`` equals the OR of the window starts that the lanes load with, and that the picks select the sample and the error of lane j mod LANES. Its cover points ``departed_erase`` and ``departed_restart`` record a flag of the departure check at the close of a last segment and a restart of a lane that is not lost.

Results
-------

The unit testbenches (``make test``, folders ``dv/unit/pll_lane`` and ``dv/unit/iqest``) run lds_pll at LANES = 8 against a bit-accurate model written from this chapter and the lds_iqest chapter, and compare every p' and q', every C at every block start, the statistics and the lock flags of every segment. The head taps arrive two cycles apart, as at LANES = 128 and S = 256, with ``ctl.first`` 8 cycles after the tap of the eof beat, which is the smallest delay the budget allows.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Content
     - Result
   * - pll_lane/qpsk
     - QPSK at 14 dB, S = 512, gains changed, joint mode, a dropped superframe, gaps, a frequency step of 250 word units
     - bit-exact
   * - pll_lane/qam16
     - 16-QAM at 22 dB, S = 256, joint mode, a dropped superframe, frequency steps, a first superframe after lock that follows a dropped one after another first superframe after lock
     - bit-exact
   * - pll_lane/qam64
     - 64-QAM at 32 dB, S = 512 and 256 after a gap of 600 cycles, joint mode
     - bit-exact
   * - pll_lane/delay
     - two lanes with the same input and head, one turned by 20 degrees from j = 200
     - the phases first differ at j = 205, a loop delay of 5 symbols
   * - pll_lane/reset
     - reset in the middle of a superframe, then a superframe from the identity C
     - bit-exact
   * - pll_lane/seed_limits
     - FOE changes of +131071 and -131072 word units, which drive seeds and trends to both limits
     - bit-exact
   * - pll_lane/trend_gap
     - a dropped superframe after the first superframe after lock, two further dropped superframes, the first followed by S halved, S doubled later, frequency steps
     - bit-exact, and in the model the first superframe after the lock starts from its correction and the second, after a drop, takes out that correction, no trend from two means is formed before the third superframe in the lanes, and the trend is halved after the halving, held after the drop and doubled after the doubling
   * - pll_lane/lock_qpsk
     - QPSK at 12 dB over superframes at P = 64, 32, 64 and 128, with lanes turned by 2^20/P - 300, 9,000 and 20,000 word units per symbol, joint mode in every second superframe, and at P = 32 lane 3 of X turned by 16,384 word units from symbol 120, late in segment 3
     - bit-exact, and both lock flags of every lane and polarization equal to the model at the first cycle they hold and at the cycle lds_slip reads them, 171 segments flagged, 31 of them held below the limit and one (segment 3 of lane 3 of X) by the count of the next segment
   * - pll_lane/lock_qam16
     - 16-QAM at 20 dB at P = 128, 32 and 128 with the same turned lanes
     - bit-exact, 16 flags set, none at P = 32, where lane 6 of both polarizations departs for the first time, and two lane starts from the group median
   * - pll_lane/drift_qam64
     - 64-QAM at 30 dB, P = 64, five superframes, lane 3 of X turned by 1,000 words in the second and third, lane 4 of Y by 600 words in the third, joint mode in the fourth
     - bit-exact, lane 3 of X departs in the second and third superframe and restarts from the group median after each, only the second departure flags its last segment, lane 4 of Y does not depart
   * - pll_lane/drift_qam16
     - the same plan in 16-QAM at 22 dB
     - bit-exact, as in 64-QAM, with one more start from the group median of a lane that restarts without departing
   * - pll_lane/drift_group_qam64
     - 64-QAM at 30 dB, P = 64, five superframes, lanes 0 to 2 of X turned by 2,400 words in the second and third, lanes 0 to 2 of Y by 1,000 words and lanes 5 to 7 by -1,000 words in the second
     - bit-exact, 10 departures and 13 restarts, seven from the group median and the six split lanes of Y from the window, X keeps its median with lanes 3 to 7, 3 repeated and 4 far departures flag their last segments, and the departures in Y flag all eight lanes
   * - pll_lane/head_step_qam64, pll_lane/head_step_qpsk
     - 64-QAM at 30 dB and QPSK at 14 dB, P = 64, four superframes, in every superframe after the first a quarter turn either way or a half turn from head pilot 1, 2 or 3 on in a third of the lanes, which holds to the end of the sub-block
     - bit-exact
   * - pll_lane/head_step_2g_qam64, pll_lane/head_step_m1g5_qam16
     - the plan of head_step_qam64 at a carrier offset of 2 GHz in 64-QAM at 30 dB and of -1.5 GHz in 16-QAM at 20 dB, every turn a quarter turn from head pilot 2 on, two in three against the carrier advance
     - bit-exact, 16 of the 64 heads and polarizations start at pilot 2, of which 6 and 2 start at pilot 0 without the turn of the pair product
   * - iqest/converge
     - 16-QAM at 20 dB with imbalance (0.1, 10 degrees) on X and (-0.08, -6 degrees) on Y, C from the identity
     - C within 0.85% (X) and 0.38% (Y) of the symmetric factor of W^-1 after 2048 lane clocks, which is 2^18 symbols per polarization at LANES = 128
   * - iqest/saturate
     - one rail at 0.43 of its level, which asks for an element of 2.3, for four superframes, then the full level for three
     - bit-exact, 214 saturated updates over both polarizations, 212 of them with a nonzero off-diagonal step held, C never wrapped
   * - iqest/saturate_edge
     - the rail of c00 of X and of c11 of Y at a level that asks for 2.02, C loaded 7 below the limit, IQ MU 10
     - bit-exact, 168 saturated updates, 164 held, and at the limit of those two elements 11 steps of 0, 124 held steps, 58 steps back into range and 14 steps that land exactly on the limit
   * - iqest/saturate_wide_step
     - 16-QAM at 40 dB without imbalance, C of X loaded with c00 = -30000 and c11 = 30000, IQ MU 0 and FREEZE_Y, four superframes
     - bit-exact, all 126 updates of X saturated with c01 and c10 held, and c + D up to 308,480 in magnitude (the generator requires more than 65,536)
   * - iqest/freeze_load
     - freeze of X, a load, freeze of Y, a load of the identity with both frozen
     - bit-exact

A run with ``ctl.first`` one cycle earlier than in these cases fires the head-table assertion.

The lock detector was measured in the bit-accurate model at LANES = 8 with the detector on and off (``python3 dv/model/lock_detect.py``). A wrong segment is one of the segment check of the directed cases, with more than a quarter of its counted bits wrong and no erasure. The stress draws are those of ``dv/model/recovery_stress.py`` (``--first 1000 --count 150`` and ``--first 1150 --count 150``, summed with ``--summary``), and the failing draws are the 21 draws 1017, 1021, 1039, 1048, 1063, 1074, 1121, 1192, 1253, 1358, 1374, 1706, 1739, 2118, 5003, 5012, 5014, 5019, 5057, 5355 and 5678, in which the same script found wrong segments or a late reacquisition. The stress draws of 16-QAM at P = 32 and 64 ran with limits of 22 and 30, which later left the rule, and had no wrong segment with or without them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Without the detector
     - With the detector
   * - ``top_dir_stress_lock_qpsk`` (``python3 dv/model/directed.py``, segment check)
     - 73 wrong segments
     - 0
   * - 21 failing stress draws, QPSK
     - 69 wrong segments in 10 draws, 37 of them segment 0
     - 0
   * - 21 failing stress draws, 16-QAM at P = 128
     - 12 in 4 draws, 8 of them segment 0
     - 0
   * - 21 failing stress draws, 64-QAM at P = 128
     - 5 in 2 draws, all segment 0
     - 5 (the lanes are in lock, see below)
   * - Stress draws 1000 to 1299, every format
     - 27 wrong segments in 12 draws, 20 of them segment 0
     - 6 in 3 draws (one QPSK segment of draw 1156 and the two 64-QAM draws above)
   * - ``top_dir_qpsk_erasure``, erased segments of output superframes 2 to 12
     - 28 of 1,408
     - 28 of 1,408

The wrong segments left with the detector are not those of a lane that does not track. The QPSK segment of draw 1156 lies between a failed and a passing pilot after two phase steps (the ``stress_step_qpsk`` case of ``top_directed8``). In the two 64-QAM draws the phase errors of the lane are those of a lane in lock throughout the segment, so the wrong quarter comes after the PLL.

Erasures that the detector adds to clean traffic were counted on the acceptance channels of the three formats at LANES = 8 with every P, at the acceptance SNR and 0.5 dB below, 24 superframes with two seeds each (``python3 dv/model/lock_detect.py --false-erasures --seeds 101 201``). Steady state starts with the fifth output superframe, and the second to fourth are the pull-in after the lock. At LANES = 128 the bit-accurate model gives the same erasures and hard-decision errors with the detector as without it on the QPSK acceptance channel of ``top_lanes128`` (6 superframes at P = 64, 981 errors). Its 16-QAM and 64-QAM acceptance channels run at P = 64, where the detector is off.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Format
     - P = 32
     - P = 64
     - P = 128
   * - QPSK, steady state
     - 0 of 18,779
     - 0 of 9,539
     - 0 of 4,725
   * - QPSK, pull-in
     - 0 of 3,002
     - 0 of 1,531
     - 0 of 736
   * - 16-QAM, steady state
     - off
     - off
     - 8 of 4,832
   * - 16-QAM, pull-in
     - off
     - off
     - 118 of 725

At LANES = 8 a 16-QAM lane can take several superframes to pull in after a lock. Whether the added 16-QAM segments held wrong bits, or lay in lanes still pulling in, was not measured.

The held flags of QPSK were measured on the bit-accurate lanes alone of commit cd685c7 with ``python3 dv/model/lock_detect.py --turning --superframes 4 --p P --snr SNR --seeds 1 2 ... 24``. Each seed runs 256 lanes at S = 512 over four superframes, the first after a lock, with 1 MHz of laser linewidth and a fixed offset per lane drawn from 3,000 to 26,000 words of either sign, so that most lanes turn and some pull in. A segment counts as turning and wrong when its lane moves by more than an eighth of a turn over it and more than a quarter of its symbols lie off the quarter of its opening pilot while the closing pilot reads the same quarter. It counts as partly turning when the lane has settled over its last quarter. The second to fourth superframes are counted. The same seeds with lanes on the carrier give the flags of clean traffic.

.. list-table::
   :header-rows: 1
   :widths: 14 18 16 14 20 18

   * - P, SNR
     - Turning and wrong segments (partly turning)
     - Unflagged, count alone (partly)
     - Unflagged, held flags
     - Segments turning by a quarter or more: at most ``LOCK_CLEAR``, below ``LOCK_LIMIT``
     - Flags on clean lanes, count alone and held, of all segments
   * - 32, 10.43 dB
     - 18,206 (143)
     - 1,112 (12)
     - 0
     - 5 and 7,694 of 166,923
     - 0 and 0 of 294,912
   * - 32, 9.8 dB
     - 17,162 (217)
     - 1,140 (16)
     - 0
     - 8 and 8,849 of 167,544
     - 3 and 8 of 294,912
   * - 64, 10.43 dB
     - 18,926 (33)
     - 1 (0)
     - 0
     - 0 and 9 of 102,415
     - 0 and 0 of 147,456
   * - 64, 9.8 dB
     - 19,419 (68)
     - 6 (0)
     - 0
     - 0 and 22 of 104,827
     - 0 and 0 of 147,456
   * - 128, 10.43 dB
     - 13,424 (22)
     - 0
     - 0
     - 0 and 0 of 53,519
     - 0 and 0 of 73,728
   * - 128, 9.8 dB
     - 13,777 (21)
     - 0
     - 0
     - 0 and 0 of 54,867
     - 0 and 0 of 73,728

With held flags a suspect lane leaves a turning segment unflagged only when that segment and the turning segment before it both count at most ``LOCK_CLEAR``, because the segment that clears the bit is not flagged, and at P = 32 only when the next segment also counts below ``LOCK_LIMIT``. Once the bit is clear, a later turning segment leaves unflagged when it counts below ``LOCK_LIMIT``, at P = 32 together with the next segment. Two such quiet turning segments in a row never occurred. One alone occurred in 13 of 334,467 turning segments at P = 32 (3.9e-5) and in none of 207,242 at P = 64 (below 1.8e-5 at 95 %) and 108,386 at P = 128 (below 3.4e-5). Taking consecutive segments as independent, the chance of a miss per turning segment is about (3.9e-5)^2 x 0.05, or 8e-11, at P = 32, set by the segment that clears the bit, and below about 3e-10 at P = 64 and 1.2e-9 at P = 128. A lock that leaves the lanes off for three superframes at LANES = 8 and S = 512 holds about 800 turning segments at P = 32, 400 at P = 64 and 200 at P = 128, which gives about 6e-8 per lock at P = 32 and below about 1.3e-7 and 2.3e-7 at P = 64 and 128. This is a calculation from the rates above, and the independence of the counts of consecutive segments was not measured. The count alone missed 6.1 to 6.6 % of the turning and wrong segments at P = 32 in these runs, and 1 and 6 of about 19,000 at P = 64. These lanes turn at a steady rate, so the miss chances are lower than those of the Lock detector section at P = 64 and 128.

The held flags do not reach a lane that starts to turn after it has settled, which can happen only when a superframe after the first after a lock starts the lane far from the carrier. Such a lane is caught by its count alone, and at P = 32 by the count of the next segment as well, so with the rates above a wholly turning segment leaves unflagged about one time in 400 at P = 32 (0.05^2), one in 5,000 to 10,000 at P = 64 and less often at P = 128. No rate of such starts is given.

Through the whole chain of the bit-accurate model of commit 2433aec at LANES = 8 the held flags erased no segment that the count alone left, in steady state at any P and in the pull-in after the lock at P = 32 and 64, on the QPSK acceptance channel at 10.43 and 9.8 dB with 12 superframes and two seeds (``python3 dv/model/lock_detect.py --false-erasures --held --p P --seeds 101 201 --superframes 12``). At P = 128 and 9.8 dB they added 4 of the 376 segments of the pull-in. On ``top_dir_qpsk_erasure`` over the five seeds 11, 101, 201, 301 and 401 (``python3 dv/model/erasure_causes.py --snr SNR --seed N``), noise alone erased 73 of 7,040 segments (1.04 %) at 10.43 dB and 142 (2.02 %) at 9.8 dB, with and without held flags.

The recovery stress was run on the same model at LANES = 8 on the 140 draws of 11000 to 11399 that carry QPSK (``python3 dv/model/recovery_stress.py --check --lanes 8 --first N --count 1`` per draw, and the same with held flags off in the model). The other 260 draws run no QPSK superframe, where the held flags change nothing, and were not run.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Result
     - Count alone
     - Held flags
   * - Draws with a wrong segment without erasure
     - 2: 11065 (one QPSK segment, ``stress_turn_qpsk``) and 11077 (19 segments of 64-QAM superframes after a commit of the format at 10.21 dB, where the detector is off)
     - 1: 11077, unchanged
   * - Late draws
     - none, the latest at 0.987 of the limit
     - 11321 at 1.000 of the limit (768 beats against 768), the others as before
   * - Segments erased in steady state
     - 1,259 of 32,576 (3.87 %)
     - 1,304 of 32,576 (4.00 %)

In draw 11321 the second superframe after the relock holds lanes that turn through three of their four segments and pull in during the last one. With the count alone 7 of its 64 segments, all in lanes that pulled in during the last two segments, left unerased, and the draw counted that superframe as data at 512 beats. The held flags erase them, so data comes one superframe later.

These figures come from the RTL with the per-lane seed and the decision regressor. One lane mapped by Yosys to the ASAP7 RVT cells at the slow corner takes 17,827 cells and 1,739 square micrometres, and OpenSTA finds a worst register-to-register path of 1.74 ns against the 2.5 ns period, without wire load or clock skew. That run predates the per-lane seed, which adds a 28-bit adder and saturation per lane outside ``lds_pll_lane``, and was not repeated.
