lds_fsync
=========

lds_fsync finds the superframe in the input stream, confirms it, holds lock on it and hands lds_foe an aligned natural-order stream in which every sub-block starts at lane 0. It correlates the pilots of every candidate start position, one candidate per symbol, so LANES candidates are tested on every beat. Once a start is found, a two-beat barrel shift realigns the stream, and every sub-block head is checked against its known pilots.

Every decision of lds_fsync is counted in input beats. The hunt and the framing state step once per input beat, so every decision below is a function of the sequence of input beats and never of the gaps between them. The aligned data, the head check and the output run on every cycle with a fixed latency, so an aligned beat leaves as soon as its data is complete and its own head has been checked, also when the input stops after it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 14 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``s_axis_tvalid``, ``s_axis_tdata``
     - in
     - ``logic``, ``beat_t``
     - Input beats.
   * - ``regs_fsync_cfg_active``
     - in
     - ``cfg_t``
     - Active bank. Used for K, L, HUNT_THR and CHECK_THR at all times, and for the framing while not locked.
   * - ``regs_fsync_cfg_stamp``
     - in
     - ``cfg_t``
     - Configuration taken by a superframe that starts while locked.
   * - ``fsync_regs_sf_start``
     - out
     - ``logic``
     - A superframe starts while locked in this cycle and takes the stamp.
   * - ``fsync_regs_locked``
     - out
     - ``logic``
     - State is LOCK.
   * - ``fsync_foe_nat``
     - out
     - ``nat_t``
     - Aligned beats.
   * - ``fsync_foe_hdr``
     - out
     - ``sf_hdr_t``
     - Header, set with every sof beat and held until the next one. ``foe_delta`` is 0.
   * - ``fsync_foe_abandon``
     - out
     - ``logic``
     - Lock was lost while a superframe was in progress.
   * - ``fsync_foe_hit``
     - out
     - ``logic``
     - Asserted with the first beat of a new framing.
   * - ``fsync_foe_locked``
     - out
     - ``logic``
     - State is LOCK, aligned with ``fsync_foe_nat``.
   * - ``fsync_mon_stat``
     - out
     - ``fsync_stat_t``
     - State and event pulses.

Notation
--------

Input beats accepted since reset are numbered u = 0, 1, 2 and so on, and symbol i of beat u is stream symbol m = u LANES + i, with X and Y carried in parallel. B = S/LANES is the number of beats per sub-block and J = S/P - 1 the number of in-body pilots of a sub-block.

Every correlation in this unit works on a coarse copy of the input. Each component v (I or Q, 10 bits) becomes ``h = sat(rnd(v, 4), 5)``, in the range -16 to 15. For a symbol position m and polarization pol, with ``(x_m, y_m)`` the coarse symbol:

- the energy is ``e_pol[m] = x_m^2 + y_m^2``,
- the lag-1 product is ``p_pol[m] = (x_(m+1) x_m + y_(m+1) y_m, y_(m+1) x_m - x_(m+1) y_m)``, which is r[m+1] r[m]*,
- the lag-P product is ``q_pol[m] = (x_m x_(m-P) + y_m y_(m-P), y_m x_(m-P) - x_m y_(m-P))``, which is r[m] r[m-P]*,
- their energies, summed over both polarizations, are ``g[m] = sum_pol (e_pol[m] + e_pol[m+1])`` and ``f[m] = sum_pol (e_pol[m] + e_pol[m-P])``.

A pilot with bits (bI, bQ) has the quarter index k = 0, 1, 2 and 3 for (1, 1), (0, 1), (0, 0) and (1, 0). Turning a vector by k quarters gives ``T_0(x, y) = (x, y)``, ``T_1 = (-y, x)``, ``T_2 = (-x, -y)`` and ``T_3 = (y, -x)``. A product of two pilots is stripped with ``T_((k_0 - k_1) mod 4)``, where k_1 belongs to the later pilot. For a noiseless pilot pair the stripped product is then a positive real number times the carrier rotation between the two symbols.

The magnitude of a vector is approximated as ``mag(x, y) = max(|x|, |y|) + ((3 min(|x|, |y|)) >> 3)``.

For a noiseless pilot set without frequency offset the sum of stripped products is exactly half the sum of the product energies, so both tests below compare the ratio with a threshold in units of 1/128 of that ideal value. The approximate magnitude is between 0.97 and 1.07 times the true one.

Pilot patterns
--------------

The LFSR of the interface chapter is used in two ways. For the hunt, the pilot bits of the heads of sub-blocks 0 to 3 and of the in-body pilots of sub-block 0 are fixed for a given SEED, S and P. They are derived from the active configuration whenever it changes, through constant XOR matrices, and held in registers. For the checks, the LFSR state at the start of every sub-block is tracked. It is SEED at sub-block 0 and advances by ``4 (3 + S/P)`` steps from one sub-block to the next. The 16 head bits of a sub-block are the bits yielded by the next 16 steps from that state: pilot n (n = 0 to 3) of X takes steps 4n + 1 and 4n + 2 for I and Q, and pilot n of Y takes steps 4n + 3 and 4n + 4.

Hunt
----

A candidate is a possible first symbol m0 = t0 LANES + c of a superframe, with t0 the beat and c the lane. Its metric uses the heads of sub-blocks 0 to 3 and the in-body pilots of sub-block 0, under the pilot patterns above:

- ``Zh = sum_(k=0..3) sum_(n=0..2) sum_pol T(p_pol[m0 + k S + n])``, with the head pattern of sub-block k for pilots n and n + 1,
- ``Eh = sum_(k=0..3) sum_(n=0..2) g[m0 + k S + n]``,
- ``W = sum_(j=1..J) sum_pol T(q_pol[m0 + j P])``, with the pattern of pilots j - 1 and j of sub-block 0, where pilot 0 is the first head pilot and pilot j >= 1 is the in-body pilot at position j P,
- ``Ew = sum_(j=1..J) f[m0 + j P]``.

The lag-1 products all carry the same carrier rotation and are summed coherently over four sub-blocks. The lag-P products carry a rotation of their own and are summed separately. With ``N = mag(Zh) + mag(W)`` and ``E = Eh + Ew`` the candidate passes when

``256 N > HUNT_THR E``.

A pass needs 75% of the ideal ratio at the reset value of HUNT_THR (96). Every term is exact: Zh and W fit in 15 bits, E in 16 bits.

Candidate t0 uses symbols up to beat t0 + 3B + 1 and is decided with the input beat t0 + 3B + 11. When more than one candidate of beat t0 passes, the one with the lowest lane c wins. A pass is a hit only while the state is HUNT and only for a candidate that starts in or after the first beat accepted after the last restart of the hunt. The hunt restarts at reset and whenever SEED, S_HALF or P_SEL of the active configuration changes. The correlator itself runs on every beat in every state.

Framing and alignment
---------------------

A framing is the lane c of the superframe start, the beat counter of the aligned stream and the superframe configuration. Aligned beat b is lanes c to LANES - 1 of input beat u - 1 followed by lanes 0 to c - 1 of input beat u, and it is said to be formed with input beat u, also when c = 0. Every decision about it (the state update, its flags, the superframe start and the stamp) depends only on input beats up to u - 1 and is made in the cycle after beat u - 1 enters the input register. Its data is complete at that point when c = 0. When c is not 0 the decided beat waits in a holding register for input beat u, so the beat formed after the last input beat of a stream leaves only when c = 0.

A hit for a candidate of beat t0 starts a framing whose first aligned beat is superframe beat 3B + 12, formed with input beat t0 + 3B + 13. From there the beat counter runs from 0 to S - 1 and wraps, one step per aligned beat, across every gap.

The configuration of a superframe (S, P and SEED) is taken when its beat 0 is formed: the stamp when the state after that beat is LOCK, otherwise the active bank. The framing started by a hit takes the active bank. Sub-block first beats are the aligned beats with b mod B = 0 and carry ``sb_first``, ``sb_lfsr`` (the LFSR state of the sub-block start) and ``sb_miss``.

Head check
----------

The check of a sub-block head uses aligned symbols 0 to 3 of its first beat (positions n relative to the sub-block start) and its 16 head bits:

- ``Zc = sum_(n=0..2) sum_pol T(p_pol[n])``,
- ``Ec = sum_(n=0..2) g[n]``.

The head matches when ``256 mag(Zc) > CHECK_THR Ec`` and misses otherwise. Note that an all-zero head misses, because the comparison is strict.

State machine
-------------

The state is HUNT, VERIFY or LOCK, with a counter of consecutive matches in VERIFY and of consecutive misses in LOCK. The check of the head in aligned beat b acts when aligned beat b + 8 is formed. All thresholds, K and L come from the active bank at that time.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 36

   * - State
     - Event
     - Next state
     - Action
   * - HUNT
     - hit
     - VERIFY
     - new framing, counter 0
   * - VERIFY
     - match
     - VERIFY or LOCK
     - counter + 1, LOCK when it reaches K, ``lock_gained``
   * - VERIFY
     - miss
     - HUNT
     - framing dropped
   * - LOCK
     - match
     - LOCK
     - counter 0
   * - LOCK
     - miss
     - LOCK or HUNT
     - counter + 1, HUNT when it reaches L, ``lock_lost``

Only the heads of the current framing are counted, and the head that produced the hit is not one of them. There is at most one transition per aligned beat, and a check result takes precedence over a hit. Because the result arrives eight beats late, the aligned beats b + 1 to b + 7 of a dropped framing are still output. The beat formed when the framing is dropped, and every later one, is not.

An aligned beat is valid, and leaves on ``fsync_foe_nat``, when the state is VERIFY or LOCK both before and after the update made with it. The beat formed with the transition out of HUNT is therefore not valid, because it was shifted with the old framing.

Superframes
-----------

A superframe starts while locked when its beat 0 is valid and the state after that beat is LOCK. In that cycle ``fsync_regs_sf_start`` is asserted and the stamp is taken. The beat carries ``sof`` and ``fsync_foe_hdr`` is loaded with the stamp, ``first_after_lock`` (set for the first such superframe after each transition to LOCK) and ``foe_delta = 0``. Its beat S - 1 carries ``eof`` when it is valid. A superframe that has its sof but not yet its eof is in progress.

When lock is lost while a superframe is in progress, ``fsync_foe_abandon`` is asserted in the output cycle of the first beat that is no longer valid, and the superframe counts as ended. Beats of a framing that did not start locked never carry sof or eof.

A change of S, P or SEED at a locked superframe start applies to that superframe and keeps the lock. If the transmitter did not change at the same boundary, the checks miss and the loss path reacquires.

Output
------

Every field of ``fsync_foe_nat`` belongs to one aligned beat: ``valid``, ``sof``, ``eof``, ``beat`` (the beat counter), ``sb_first``, ``sb_miss`` (the check result of the head of that beat), ``sb_lfsr`` and ``data``. ``fsync_foe_hit`` is asserted with the first valid beat of every framing. ``fsync_foe_locked`` is the state after the update of the beat on the output.

``fsync_mon_stat.state`` is the current state. ``lock_gained``, ``lock_lost`` and ``sb_miss`` pulse once per event, the last for every head that misses in VERIFY or LOCK. ``reacquired`` pulses with every ``lock_gained`` after the first since reset.

Latency
-------

The beat formed with input beat u appears on ``fsync_foe_nat`` nine cycles after beat u is accepted when c is not 0, and ten cycles after beat u - 1 is accepted when c = 0. Without gaps both are cycle t + 9 for beat u accepted in cycle t. Gaps therefore move the output cycles but never the decisions. The hunt decides candidate t0 eleven beats after the last beat it uses, so the first valid beat of a framing is formed with input beat t0 + 3B + 13.

The head check takes eight cycles from the cycle in which its beat is complete, the same as the output stages, so ``sb_miss`` is ready with the beat. Its result for the head in aligned beat b is held in a queue of eight entries until the decision of beat b + 8, because with gaps it returns before that decision. CHECK_THR is read by the check in the third cycle after the head's beat is complete.

Storage
-------

The hunt holds, for each of LANES candidates, a chain of 3 S_MAX/LANES + 1 partial sums of Zh, W and E, one stage per beat. A candidate enters stage 0 with the contributions of its own start beat and collects, at stage i, the terms that fall in beat t0 + i. Stage 3B holds the finished metric. The chain is about 3 S_MAX partial sums of 76 bits. Past stage B only later heads are added (at stage 3B/2 for S = S_MAX/2, and at 2B and 3B for S = S_MAX), so the stretches between those stages are plain delay lines, which are 1R1W RAM when they are deeper than 16 beats (LANES = 8) and flops otherwise (LANES = 128). The lag-P products need the coarse symbols of the last P_MAX/LANES + 1 beats. The output holds eight aligned beats and one decided beat waiting for its data, and the result queue eight entries of three bits.

Verification
------------

The unit testbench ``dv/unit/fsync`` drives lds_fsync and lds_foe at LANES = 8 from ``gen.py``, which holds a transmitter, a channel and a NumPy reference of both chapters. Every valid output beat, its flags, every tap and every header must match the reference exactly, and so must the counts of hits and abandons. The reference outputs every formed beat, including the one formed after the last input beat when c = 0, so a beat held back at the end of a stream fails the count. Input gaps are random unless stated.

.. list-table::
   :header-rows: 1

   * - Case
     - Setting
     - What it shows
   * - ``hunt_qpsk``, ``hunt_16qam``, ``hunt_64qam``
     - each format at its BER 1e-3 SNR, start in lanes 5, 3 and 7, all three P, both S
     - hunt, verify, lock, alignment
   * - ``loss``
     - 400 beats of silence after lock
     - L misses drop the lock, the superframe in progress is abandoned, reacquisition
   * - ``gaps_boundary``
     - gaps of 9 cycles before and after every superframe boundary
     - alignment and de-rotation phase across gaps at boundaries
   * - ``edge_plus``, ``edge_minus``
     - plus and minus 2 GHz with the tone over a whole tone period, start in lanes 1 and 0
     - lock kept, estimate within the stated tolerance
   * - ``clamp``
     - 2.6 GHz
     - word limited to 40960 with out of range set
   * - ``seed_change``
     - SEED committed while locked, transmitter changes at the same boundary
     - lock kept, the new seed in the header and in ``sb_lfsr``
   * - ``false_hit``
     - QPSK data without superframes, HUNT_THR 64
     - false hits, verify and a false lock agree with the reference hit for hit
   * - ``track_off``
     - FOE.TRACK cleared by a commit after lock
     - the frequency word holds from the boundary on

The QPSK false-hit rate of the hunt is measured on the reference at the QPSK BER 1e-3 SNR (9.8 dB Es/N0) with 0.7 GHz of offset, S = 256 and P = 128, the setting with the fewest pilots. At the reset value of HUNT_THR no candidate passed out of 2,492,280, and ``gen.py`` fails when the rate exceeds 2e-6 per candidate. The head check at the reset value of CHECK_THR missed none of 3000 true heads per format at each format's BER 1e-3 SNR with 1 GHz of offset, and ``gen.py`` fails above 1e-3. On random QPSK data at the same SNR the head check matches 25% of heads at CHECK_THR 64 and 3.3% at 96, so with K = 3 about one false hunt hit in 64 survives verify at the reset values. The ``false_hit`` case shows such a false lock and its loss.

The state machine (``lds_fsync_state``) is proven by SymbiYosys with abc pdr (``dv/formal/fsync``), with the check results, the hunt hit and K and L left free: it never locks without K consecutive matches of the current framing, it drops the lock at exactly L consecutive misses, it never goes from HUNT to LOCK, and it moves only on a beat. ``lds_fsync_chk`` asserts the same properties in simulation, that every head result is back before the decision that uses it, and the stream rules: beats follow one another, sof only on beat 0, eof only on beat S - 1, sof and eof in pairs, abandon only for a superframe in progress and never with a valid beat.
