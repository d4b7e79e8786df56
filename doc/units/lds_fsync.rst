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
     - Configuration taken by a superframe that starts.
   * - ``fsync_regs_sf_start``
     - out
     - ``logic``
     - A superframe starts in this cycle and takes the stamp.
   * - ``fsync_regs_locked``
     - out
     - ``logic``
     - State is LOCK, or a superframe is in progress.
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
     - The framing was dropped or replaced while a superframe was in progress.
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

``256 N > HUNT_THR E``

and every one of its four head energies ``Eh_k = sum_(n=0..2) g[m0 + k S + n]`` (k = 0 to 3) is at least the floor of 6 and at least a tenth of their sum:

``10 Eh_k >= Eh_0 + Eh_1 + Eh_2 + Eh_3``.

A pass needs 81% of the ideal ratio at the reset value of HUNT_THR (104). Every term is exact: Zh and W fit in 15 bits, E in 16 bits.

The floor keeps all-zero input, which a loss of signal upstream can deliver, out of the hunt. A candidate whose first heads lie in zeros and whose last heads lie in the returning signal is otherwise judged on the few products of its nonzero part, and it passes far more often than a candidate on data. Such a false hit holds VERIFY until its first result and hides the true hit that comes in the meantime, which delays the data by a superframe (``top_lanes128/zero_return``). A head at the QPSK pilot level (coarse components of 4) has an energy of 384, and a head at 0.2 of that level (coarse components of 1) has 24, so the floor is a quarter of the latter. A component that falls below half a coarse step rounds to 0, so at 0.2 of the level a head loses part of its energy to imbalance and noise. On the channel of ``top_directed8/level_qpsk`` over 250 superframes the smallest of 2,000 true heads has 12 at 17 dB, where a quarter of the heads have lost one polarization, and 10 at 10.43 dB (``python3 dv/model/low_level.py top_dir_level_qpsk --snr 17 10.43 --superframes 250 --heads``). A head that lies wholly in zeros has no energy, and one with a single nonzero symbol at the QPSK level already has at least 64, so every candidate with a head in zeros fails, and a candidate that only touches the zeros with the edge of one head is judged almost wholly on signal. The floor is on each head and not on E, because a window half in zeros at the full level carries several times the energy of a whole window at 0.2 of the level. On signal at the level of the interface chapter no head comes near the floor (the smallest of the 2,000 heads of the same command at ``--snr 9.8 --level 1`` has 241).

The balance test keeps low-level noise out of the hunt in the same way, because a loss of signal upstream can deliver noise as readily as zeros. Heads in Gaussian noise of 8 to 12 LSB per component have energies of about 7 to 16, above the floor. A candidate whose first three heads lie in such noise and whose last head lies on the returning signal carries nearly all of Eh in that one head, which falls on data, and is judged on its six products. It passes about as often as a head check matches on data, so one of the LANES candidates of the beats before the true start passes on most returns and holds VERIFY while the true start is hit (``top_directed8/noise_return``). Under the balance test the strongest head holds at most 7/10 of Eh. Its products can bring at most 1.07/2 of its energy into N, which is 0.374 E against the 104/256 = 0.406 E of the reset HUNT_THR, so the three other heads must add a coherent sum of their own. A bound of 1/12 is the loosest that still forbids a pass on one head. It was not used, because the products of noise heads near 1/12 of Eh can make up the difference, as the runs below show. A true head loses energy only through imbalance and noise. At 0.2 of the level the weakest of four true heads held at least 0.113 of their sum over 48,000 runs of four heads at 9.8 dB and 0.121 at 10.43 dB (``python3 dv/model/low_level.py top_dir_level_qpsk --snr 9.8 10.43 --superframes 6000 --heads``). At 0.15 of the level (``--level 0.15``) the weakest share reaches the bound itself, so a lower input level can lose true candidates. A head that holds only its last symbol of a returning signal also falls below the bound, so a superframe whose signal returns at its symbol 3 is not hunted. It starts before the first input beat that carries the signal in every lane, so the reacquisition bound below does not count it. On signal at the level of the interface chapter the false-pass and missed-frame rates below are those of the ratio alone.

The table counts, in the bit-accurate model at LANES = 128 and S = 256 with superframe 3 replaced by noise, the false candidates of the 24 beats before the return that pass the ratio and the floor, and how many of them each balance bound would keep. Each row sums 16-QAM and QPSK at P = 64 and 128 over data and noise seeds 1 to 40 (``python3 dv/model/noise_return.py --seeds 40 --sigma 8 10 12 16 20 24 26 28 32``). In the same runs under the bound of 1/10 every return brings data in time. QPSK at P = 128 with data seeds 1 to 150 and noise seeds 1000 above them (``--fmt qpsk --p 128 --sigma 20 24 26 28 --seeds 150 --noise-offset 1000``) gives the last column.

.. list-table::
   :header-rows: 1
   :widths: 14 16 14 14 14 28

   * - Noise (LSB)
     - Ratio and floor
     - Kept at 1/16
     - Kept at 1/12
     - Kept at 1/10
     - QPSK, P = 128, 150 seeds, kept at 1/16, 1/12 and 1/10
   * - 8
     - 159
     - 0
     - 0
     - 0
     - not run
   * - 10
     - 180
     - 0
     - 0
     - 0
     - not run
   * - 12
     - 98
     - 0
     - 0
     - 0
     - not run
   * - 16
     - 39
     - 0
     - 0
     - 0
     - not run
   * - 20
     - 16
     - 1
     - 0
     - 0
     - 1, 0 and 0
   * - 24
     - 4
     - 0
     - 0
     - 0
     - 2, 0 and 0
   * - 26
     - 1
     - 0
     - 0
     - 0
     - 1, 1 and 0
   * - 28
     - 0
     - 0
     - 0
     - 0
     - 1, 1 and 0
   * - 32
     - 0
     - 0
     - 0
     - 0
     - not run

Candidate t0 uses symbols up to beat t0 + 3B + 1 and is decided with the input beat t0 + 3B + 11. When more than one candidate of beat t0 passes, the one with the lowest lane c wins. A pass is a hit only for a candidate that starts in or after the first beat accepted after the last restart of the hunt. The hunt restarts at reset and whenever SEED, S_HALF or P_SEL of the active configuration changes. The correlator itself runs on every beat in every state. A hit starts a new framing in HUNT, replaces a framing in VERIFY that has missed, and starts a candidate framing in LOCK (see State machine and Candidate framing). It is ignored in VERIFY before a miss and while a candidate is held.

Framing and alignment
---------------------

A framing is the lane c of the superframe start, the beat counter of the aligned stream and the superframe configuration. Aligned beat b is lanes c to LANES - 1 of input beat u - 1 followed by lanes 0 to c - 1 of input beat u, and it is said to be formed with input beat u, also when c = 0. Every decision about it (the state update, its flags, the superframe start and the stamp) depends only on input beats up to u - 1 and is made in the cycle after beat u - 1 enters the input register. Its data is complete at that point when c = 0. When c is not 0 the decided beat waits in a holding register for input beat u, so the beat formed after the last input beat of a stream leaves only when c = 0.

A hit for a candidate of beat t0 starts a framing whose first aligned beat is superframe beat 3B + 12, formed with input beat t0 + 3B + 13. From there the beat counter runs from 0 to S - 1 and wraps, one step per aligned beat, across every gap.

The configuration of a superframe (S, P and SEED) is taken when its beat 0 is formed: the stamp when the superframe starts (see Superframes), otherwise the active bank. The framing started by a hit takes the active bank. Sub-block first beats are the aligned beats with b mod B = 0 and carry ``sb_first``, ``sb_lfsr`` (the LFSR state of the sub-block start) and ``sb_miss``.

Head check
----------

The check of a sub-block head uses aligned symbols 0 to 3 of its first beat (positions n relative to the sub-block start) and its 16 head bits:

- ``Zc = sum_(n=0..2) sum_pol T(p_pol[n])``,
- ``Ec = sum_(n=0..2) g[n]``.

The head matches when ``256 mag(Zc) > CHECK_THR Ec`` and misses otherwise. Note that an all-zero head misses, because the comparison is strict.

State machine
-------------

The state is HUNT, VERIFY or LOCK. VERIFY keeps a count of consecutive matches and whether the framing has missed. The framing needs K consecutive matches, or K + 1 once it has missed, with K from the active bank at each result. LOCK keeps a miss count. The check of the head in aligned beat b acts when aligned beat b + 8 is formed. All thresholds, K and L come from the active bank at that time.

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
     - new framing, counter 0, need K, no miss
   * - VERIFY
     - match
     - VERIFY or LOCK
     - counter + 1, and when it is at least the need: LOCK, counter 0, ``lock_gained``
   * - VERIFY
     - first miss, K up to 7
     - VERIFY
     - counter 0, need K + 1
   * - VERIFY
     - second miss, or a miss at K of 8 or more
     - HUNT
     - framing dropped
   * - VERIFY, after a miss
     - hit
     - VERIFY
     - new framing, counter 0, no miss, unless the hit names the framing
   * - LOCK
     - match
     - LOCK
     - counter - 1, not below 0
   * - LOCK
     - miss
     - LOCK or HUNT
     - counter + 1, HUNT when it reaches L, ``lock_lost``
   * - LOCK
     - hit
     - LOCK
     - candidate taken, unless the hit names the locked framing
   * - HUNT or LOCK
     - switch
     - LOCK or VERIFY
     - the candidate becomes the framing (see Candidate framing), ``lock_lost`` when leaving LOCK

Every lock therefore ends a run of at least K consecutive matches of the framing. One miss is tolerated because a true QPSK head misses at a rate of a few in a thousand at the acceptance SNR, and a drop in VERIFY costs a whole superframe, since the hunt can hit only at the next superframe start. The match that a miss adds keeps the false-lock rate within a few percent of that of the rule without a second chance (see False lock). A verify ends after at most 2K + 1 checks. At K of 8 or more a miss still drops the framing. A superframe started in VERIFY holds only eight heads at LANES = 8, so it must lock or drop before its eof, which needs K + 1 <= 8, and from K = 10 on a verify that long would also carry the acquisition of lds_foe past four superframes.

A framing that has missed gives way to a new hit, which starts a new framing as in HUNT. Without this, a false framing would hold VERIFY until its second miss and hide a true hit that came in the meantime, which costs a superframe. The hit must not name the framing itself, by the rule for naming the locked framing in the Candidate framing section, because at LANES = 8 a verify after a miss can outlast the hunt of the next start of the same framing. A true framing that has missed is replaced by a false hit with probability about LANES p_h (K + 1) B over its remaining checks, 1.4e-3 at both sizes (S = 256, P = 128), and that costs the superframe that the tolerated miss saves.

In LOCK a match takes back one miss instead of clearing the count, because in noise or under a foreign seed chance matches would otherwise restart the count and hold the lock indefinitely. The count is 0 when the lock is gained. After each result it is therefore the largest excess of misses over matches in any run of consecutive results of the framing that ends with that result, counted since the lock. The lock is dropped at the first result for which that excess reaches L. L consecutive misses always drop it, and so can fewer interleaved with matches (at L = 8 for example miss, miss, match and seven more misses), but never fewer than L misses since the lock. Under signal a loss still needs an excess of L misses, which at the true-head miss rates of the Verification section (3.9e-3 in QPSK at its acceptance SNR under the impairment set) is negligible.

Only the heads of the current framing are counted, and the head that produced the hit is not one of them. There is at most one transition per aligned beat, and a check result takes precedence over a hit. A switch takes precedence over a drop made by the same decision, so the state then stays LOCK or goes to VERIFY with the candidate. A restart of the hunt does not drop a framing in VERIFY. Because the result arrives eight beats late, the aligned beats b + 1 to b + 7 of a dropped framing are still output. The beat formed when the framing is dropped, and every later one, is not.

An aligned beat is valid, and leaves on ``fsync_foe_nat``, when the state is VERIFY or LOCK both before and after the update made with it and the update is not a switch. The beat formed with the transition out of HUNT, with a switch or with a hit that replaces a framing in VERIFY is therefore not valid, because it was shifted with the old framing.

Candidate framing
-----------------

While the state is LOCK the hunt keeps searching, so that a new framing of the transmitter is already verified when the old one fails. A hit in LOCK is taken as the candidate when no candidate is held and the hit does not name the locked framing. It is taken in the same decision as a result of the framing, also when that result drops the lock, because the two update different state, and a candidate taken with a drop is held into HUNT. It names the locked framing when its lane is c, the S of the active bank is the S of the locked superframe, and the aligned beat formed with the decision of the hit is beat 3B + 11 of the locked framing.

The candidate is a framing of its own. It follows the rules of the Framing and alignment section for a hit, with its first beat 3B + 12 formed with input beat t0 + 3B + 13, its own beat counter and sub-block LFSR states, and the active bank for every one of its superframes. The head of every candidate sub-block first beat is checked by a second head check with the rule and CHECK_THR of the Head check section. Its result acts when the beat formed with the input beat eight beats later is decided, the same delay as for the framing. The candidate counts consecutive matches and needs K of them, like a framing in VERIFY. A match adds one to the candidate count, which stops at 15. At K up to 7 the first miss clears the count and raises the need to K + 1, and a second miss drops the candidate. At K of 8 or more a miss drops it. The candidate is also dropped by a restart of the hunt, and reset clears it with its count and its miss.

The candidate switches, that is it replaces the framing, at the first decision at which its count has reached its need, its own beat is not S - 1, and, after the update of that decision by the result of the framing, the state is HUNT or the state is LOCK with a counter of at least 3. The new framing is in LOCK with counter 0, ``lock_gained`` pulses, and ``lock_lost`` pulses too when the state before the decision was LOCK.

After a miss the last match of a candidate can fall past the end of its first superframe (at LANES = 8 and K = 4), and a switch into LOCK would then come too late for its next superframe to start. A candidate that has missed and has not reached its need therefore switches into VERIFY at its own beat S - 2, under the same condition on the state. The new framing keeps the count, the need of K + 1 and the miss of the candidate, so its next superframe starts in VERIFY (see Superframes) and it locks or is dropped by the results of that superframe. ``lock_lost`` pulses when the state before the decision was LOCK, and ``lock_gained`` only with the lock. A switch into LOCK takes precedence in the same decision.

The beat formed with a switch is not valid, and a superframe in progress is abandoned with it as in a loss. The next formed beat is the next beat of the candidate. It carries ``fsync_foe_hit`` and is never a sof, and the first sof of the new framing has ``first_after_lock`` set. A switch is not made at candidate beat S - 1, because the first valid beat after an eof decides the tail status of that superframe in lds_xpose_in, and a sof of the new framing there would give it the head of another framing. A switch into LOCK then comes one decision later. A candidate that has reached its need but cannot switch yet stays held and checked until the condition is met or it is dropped. Hits are ignored while a candidate is held, also after the old lock is dropped, so the state then stays HUNT until the candidate switches or is dropped.

A switch into LOCK takes a hunt hit, K consecutive matches of the candidate (K + 1 after a miss) and, unless the old lock has already been dropped, an excess of three misses of the locked framing at the same time. A switch into VERIFY takes the same excess, and the new framing still needs its K + 1 consecutive matches to lock. The condition on the excess keeps a false candidate from replacing a true lock (see False lock).

Reacquisition
-------------

Let B = S / LANES and h0 = max(4, 3 + ceil(12 / B)). The first valid beat of a new framing is beat 3B + 12 of its superframe, so the first head that verify checks is that of sub-block h0 (4 at LANES = 8, 9 at LANES = 128 and S = 256, 6 at LANES = 128 and S = 512). The last of the K verifying checks acts at aligned beat (h0 + K - 1) B + 8, and the lock is gained inside the hunted superframe whenever

``(h0 + K - 1) B + 8 < S``.

At LANES = 8 this holds for K up to 4 at both S. At LANES = 128 it holds for every K (up to 115 at S = 256 and 120 at S = 512).

A miss at check i of these restarts the count, so the lock waits for heads h0 + i to h0 + i + K and comes with aligned beat (h0 + i + K) B + 8, at the latest (h0 + 2K) B + 8. At LANES = 128 that is still inside the hunted superframe for every K up to 7. At LANES = 8 and K = 4 it is beat 40 to 136 of the next superframe at S = 256 and beat 72 to 264 at S = 512. Under the lock condition all K checks have acted before that superframe starts, so the framing then has its miss, and the superframe starts in VERIFY (see Superframes). It leaves wholly erased as the first after lock, exactly as after a lock inside the hunted superframe. A second miss drops the framing, and a superframe already started is abandoned.

The block has reacquired when a superframe leaves that is not wholly erased. The hunted superframe is not output, the next one is the first after lock and leaves wholly erased, and the one after it is the first that carries data. Erasures inside it by a head check or by lds_slip are normal operation and are not part of the reacquisition.

Let R be the later of two input beats: the first beat of restored signal (the first input beat whose symbols all carry the signal, after the signal returns or the transmitter returns to the programmed SEED, S and P) and the beat with which the old lock is dropped (``lock_lost``), or else the first beat after a reset. Every superframe that starts at or after R is hunted, because its candidate is decided with its beat 3B + 11, after the drop. When the lock condition above holds, the hunt of the first such superframe succeeds and at most one of its verifying checks misses (none at K of 8 or more, where a miss drops the framing), the first superframe with data starts less than 3 S input beats after R. This is the reacquisition within three superframes that the block guarantees, after a reset, after a loss of lock, and after any return of the signal that comes once the lock is lost. A dropout of three or more head pilots of the returning superframe, in zeros or in noise, makes its true candidate fail the balance test (Hunt). R is then the first beat whose symbols all carry the signal, which lies after that dropout, and the three superframes count from it.

The hunt of that superframe succeeds when its candidate t0 passes and no false hit stands in the way. A framing started by a hit ignores every later hit until its first result, which acts (h0 - 3) B - 3 input beats after the hit. A false hit for a candidate that starts in the (h0 - 3) B - 3 input beats before t0, or in a lower lane of beat t0, therefore hides the hit of t0, and the first superframe with data comes S beats later than the bound. A candidate with a head in all-zero input never passes, and a candidate with heads in noise and the rest on signal passes only with the coherent products of at least two heads (Hunt). After a loss of signal delivered as zeros or as noise, only candidates on signal therefore hide the hit of t0, each with the probability p_h of the False lock section. None of the candidates that straddle the noise in the model runs of the Hunt section passes. Such a false hit comes with a probability of about ``LANES p_h ((h0 - 3) B - 3)`` per reacquisition, which at the reset values is 1.3e-3 at LANES = 128 and S = 256 with P = 128, 2.5e-4 at LANES = 8 and S = 256, and at most 2.0e-4 at S = 512. A first result that matches by chance, with the probability q of the False lock section, prolongs the wait by B beats, which raises these figures by a few percent.

When the old framing is still locked at a transmitter change, for example a symbol deletion, a framing jump or a new SEED whose superframes do not start where the old ones did, the new framing is found as a candidate. Let E be the first input beat from which every symbol follows the new framing with the SEED, S and P of the active bank, with no restart of the hunt after it, and let t0 be the first start of a new superframe in or after beat E, so t0 < E + S. The hit for t0 comes while the old framing is locked, and the K-th candidate match acts with the decision of candidate beat (h0 + K - 1) B + 8, the same beat as in VERIFY. Under the lock condition above this is before candidate beat S - 1. A switch decided by candidate beat S - 2 lets superframe t0 + S start locked and leave wholly erased, and superframe t0 + 2 S then carries data, less than 3 S input beats after E. With one miss among its first K checks the candidate has missed by its beat S - 2. It then switches into LOCK if its K + 1 matches have come, and into VERIFY otherwise, so superframe t0 + S starts either way.

An old head formed with an input beat after E uses new symbols only and matches only by chance. Its result acts with the decision of the beat formed eight input beats later, and candidate beat b is formed with input beat t0 + b + 1. By the decision of candidate beat S - 2 the old heads formed with input beats E + 1 to t0 + S - 9 have therefore acted, at least ``n = floor((S - 9) / B)`` of them. With c chance matches among them the counter is at least n - 2c, so the switch comes in time when

``n - 2c >= 3``

or when the old lock has been dropped before. The first superframe with data then starts less than 3 S input beats after E. At LANES = 8, n = 7 for both S and the bound holds for up to two chance matches. At LANES = 128, n = 123 (S = 256) or 125 (S = 512), and the old lock is dropped by L long before candidate beat S - 2. Three or more chance matches among seven old heads occur with probability 8.8e-4 at the match rate measured on random QPSK data (0.0302, CHECK_THR 96) and 4.2e-3 at the approximation of the False lock section (0.0519). The switch then comes one superframe later while the candidate keeps matching, which adds S. After a jump by whole sub-blocks the old heads fall on new heads of other sub-blocks, whose pilots are not random data. At SEED 0x7FFF, 0x1357 and 0x2A5F with S = 256 (P = 32 and 128) and S = 512 (P = 64), at most one of the eight old heads of a superframe matches them without noise (``test_whole_sub_block_jump_matches_few_old_heads``). Other seeds were not checked.

Like every bound of this section, this one needs the hunt of superframe t0 to succeed and at most one of its checks to miss. It also needs the candidate slot to be free when the hit for t0 comes. A false candidate is held until its second miss, which is nearly always the result of its second head, about (h0 - 2) B beats after its hit. The slot is therefore taken at a given beat with probability about LANES p_h (h0 - 2) B. By the approximation of the False lock section that is 5.6e-4 at LANES = 8 and 1.9e-3 at LANES = 128 (S = 256, P = 128). A lost candidate of t0 is not retried, and the first superframe with data then comes S later.

The reset value of L is kept because a faster drop loses true locks under noise, and after a change the switch does not wait for it. A true head misses with probability p, and a lock is dropped at a rate of about p^L per head. At p = 3.9e-3 (QPSK at its acceptance SNR under the impairment set) and 2e8 heads per second (S = 256), L = 3 drops a true lock about every 0.1 s, L = 4 about every 20 s, and L = 8 never in practice. The drop alone, without a candidate, acts less than (L + 2c) B + 8 beats after a change, and every chance match delays it by two heads.

After a loss of signal every head misses or matches by chance. The drop comes with the L-th head when none matches, and two heads later for every chance match. With chance matches at rate q the mean number of heads to the drop is L / (1 - 2q), which is 8.5 at L = 8 and q = 0.03.

Superframes
-----------

A superframe starts when its beat 0 is valid and the state after that beat is LOCK. It also starts when that state is VERIFY and the framing has missed, which is a verify that its miss has carried past the end of the hunted superframe. Such a framing needs at most K + 1 more matches, no more than eight, and the heads of the superframe give their results before its last beat, so it is locked or dropped by then. While a superframe started in VERIFY is in progress, ``fsync_regs_locked`` is asserted as in LOCK, so that lds_regs holds a commit pending until the next superframe start. S, P and SEED therefore never change within a superframe. In the cycle of a start ``fsync_regs_sf_start`` is asserted and the stamp is taken. The beat carries ``sof`` and ``fsync_foe_hdr`` is loaded with the stamp, ``first_after_lock`` (set for the first superframe that starts in each framing) and ``foe_delta = 0``. Its beat S - 1 carries ``eof`` when it is valid. A superframe that has its sof but not yet its eof is in progress.

When the framing is dropped, or a switch or a hit replaces it, while a superframe is in progress, ``fsync_foe_abandon`` is asserted in the output cycle of the first beat that is no longer valid, and the superframe counts as ended. Beats of a superframe that did not start never carry sof or eof.

A change of S, P or SEED at a locked superframe start applies to that superframe and keeps the lock. If the transmitter did not change at the same boundary, the checks miss and the loss path reacquires.

Output
------

Every field of ``fsync_foe_nat`` belongs to one aligned beat: ``valid``, ``sof``, ``eof``, ``beat`` (the beat counter), ``sb_first``, ``sb_miss`` (the check result of the head of that beat), ``sb_lfsr`` and ``data``. ``fsync_foe_hit`` is asserted with the first valid beat of every framing. ``fsync_foe_locked`` is the state after the update of the beat on the output.

``fsync_mon_stat.state`` is the current state. ``lock_gained``, ``lock_lost`` and ``sb_miss`` pulse once per event, the last for every head that misses in VERIFY or LOCK. ``reacquired`` pulses with every ``lock_gained`` after the first since reset.

Latency
-------

The beat formed with input beat u appears on ``fsync_foe_nat`` nine cycles after beat u is accepted when c is not 0, and ten cycles after beat u - 1 is accepted when c = 0. Without gaps both are cycle t + 9 for beat u accepted in cycle t. Gaps therefore move the output cycles but never the decisions. The hunt decides candidate t0 eleven beats after the last beat it uses, so the first valid beat of a framing is formed with input beat t0 + 3B + 13.

The head check takes eight cycles from the cycle in which its beat is complete, the same as the output stages, so ``sb_miss`` is ready with the beat. Its result for the head in aligned beat b is held in a queue of eight entries until the decision of beat b + 8, because with gaps it returns before that decision. CHECK_THR is read by the check in the third cycle after the head's beat is complete. The candidate check steps with the input beats instead of the cycles. Its head symbols are taken with the input beat that completes the candidate beat, and its result is ready exactly for the decision eight input beats later, with or without gaps. It reads CHECK_THR with the third input beat after the one that completes its head.

Storage
-------

The hunt holds, for each of LANES candidates, a chain of 3 S_MAX/LANES + 1 partial sums of Zh, W and E, one stage per beat. A candidate enters stage 0 with the contributions of its own start beat and collects, at stage i, the terms that fall in beat t0 + i. Stage 3B holds the finished metric. The chain is about 3 S_MAX partial sums of 104 bits, of which 28 hold the sum of the head energies and the energy of the weakest head so far. Past stage B only later heads are added (at stage 3B/2 for S = S_MAX/2, and at 2B and 3B for S = S_MAX), so the stretches between those stages are plain delay lines, which are 1R1W RAM when they are deeper than 16 beats (LANES = 8) and flops otherwise (LANES = 128). The lag-P products need the coarse symbols of the last P_MAX/LANES + 1 beats. The output holds eight aligned beats and one decided beat waiting for its data, and the result queue eight entries of three bits. The candidate adds a framing (lane, beat counter, LFSR state and tag), its count and miss, a second head check with its own seven stages, and a register for the four head symbols of both polarizations, taken from the two latest input beats at the candidate lane.

The work of one lane that does not depend on LANES sits in ``lds_fsync_lane``, of which the hunt has one per lane. It forms the lag-1 product of its slot and the lag-P product of its lane with their energies, registers them with the beat, and derives from them the four head sums, the head energy and the S_MAX/P_MIN - 1 body sums that the chain adds. A head sum also reads the lag-1 products of the next two slots, which come from the two following slices, or for the last two lanes from two products past the last lane that the hunt forms itself. The slice also holds the threshold test of the finished metric of its lane. The test registers the sum of the head energies and the weakest head in its first stage and compares them with the floor and the balance bound in its second, beside the product of HUNT_THR and E, so the balance test adds no stage to the decision. The coarse history, the choice of the symbols one period back, the in-body terms of the chain, the delay lines of the later heads and the search for the lowest passing lane depend on LANES and stay in ``lds_fsync_hunt``. The chain stages of each lane sit in two slices, ``lds_fsync_chain_head`` for the head sums, their energy and the weakest head, and ``lds_fsync_chain_body`` for W and E, which the hunt feeds with the in-body terms of every stage. The slice adds no register stage, so every candidate is decided in the same beat as with the products in the hunt itself. Only one pilot period is active, so a chain stage adds its in-body terms through LANES/P_MIN shared adders at LANES >= 64 and one below that, and each adder takes the term of the active period.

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
   * - ``k_max``
     - K = 15 at S = 512, 64-QAM pilots at 1.2 GHz
     - verify across two boundaries, an acquisition of 28 heads without overflow
   * - ``jump_locked``
     - symbols deleted while locked so that the superframe moves, QPSK at its acceptance SNR
     - the candidate, the switch and its abandon, the first superframe with data less than 3 S beats after the deletion
   * - ``jump_shift0``
     - as ``jump_locked``, with FOE.SHIFT = 0
     - no tracked word is kept at the switch
   * - ``jump_late``
     - as ``jump_locked``, with the deletion one superframe later
     - the switch keeps the tracked word
   * - ``jump_track_off``
     - as ``jump_late``, with FOE.TRACK cleared by a commit that reaches a superframe before the one of the switch
     - the tracked superframe without an update clears K, and no word is kept at the switch
   * - ``jump_unrefined``
     - as ``jump_late``, in 64-QAM at 3 dB above its 1e-3 SNR
     - the acquisition after the switch at P = 128 is not refined and takes m (lds_foe chapter, Unrefined word at P = 128)
   * - ``jump_gap``
     - as ``jump_late``, with a gap of S_MAX cycles ten beats after the deletion
     - the gap clears K, and no word is kept at the switch
   * - ``jump_gap_hit``
     - as ``jump_late``, in 16-QAM at P = 64 at 3 dB above its 1e-3 SNR, with a gap of exactly S_MAX idle cycles at lds_foe before the beat of the hit
     - the hit finds K clear and holds no relock word, checked by ``lds_foe_chk`` as well
   * - ``jump_gap_hit_short``
     - as ``jump_gap_hit``, with one idle cycle less
     - the hit finds K and V set and holds the relock word
   * - ``jump_miss``
     - as ``jump_late``, with the gap of ``jump_gap`` 100 beats before the deletion and the head of sub-block 4 of that superframe set to zero
     - the tracking update of a superframe with a missed head leaves K clear, and no word is kept at the switch, while the same stream without the zeroed head keeps it
   * - ``seed_locked``
     - SEED committed while locked, the transmitter sends part of an old superframe after the boundary that applies it and then superframes of the new SEED
     - the candidate under the new SEED, the switch, the first superframe with data less than 3 S beats after that boundary
   * - ``verify_miss``
     - QPSK at its acceptance SNR, S = 256, the head of sub-block 5 of the hunted superframe set to zero
     - one miss in VERIFY, the next superframe starts in VERIFY with ``first_after_lock``, the lock comes with the head of its sub-block 2, and the superframe after it carries data
   * - ``verify_abandon``
     - as ``verify_miss``, with the head of sub-block 1 of the next superframe set to zero as well
     - the second miss drops the framing, the superframe started in VERIFY is abandoned, and a later superframe is hunted and locked
   * - ``jump_locked_miss``
     - as ``jump_locked``, with the head of sub-block 5 of the first new superframe set to zero
     - the candidate keeps its miss, the old lock is dropped by L misses, the candidate switches into VERIFY at its beat S - 2 and locks in the next superframe, which starts in VERIFY, and the first superframe with data starts less than 3 S beats after the deletion
   * - ``foreign_track``
     - 16-QAM, S = 256, P = 64, 0.3 GHz, the fifth superframe after the first sof sent with a foreign seed that leaves the framing locked (the first of a fixed list of seeds)
     - the lock holds, the tracking window of the foreign superframe is dropped by the step bound of the lds_foe chapter and no other is, and the final word lies within 1,000 words of the offset
   * - ``zero_return``
     - QPSK at its acceptance SNR, S = 256, P = 64, the third superframe replaced by zeros
     - one loss and one relock with no other hit, where the reference without the floor and the balance test of the hunt takes a false hit
   * - ``noise_return``
     - as ``zero_return``, with Gaussian noise of 10 LSB per component in place of the zeros
     - one loss and one relock with no other hit, where the reference without the balance test takes a false hit

False lock
~~~~~~~~~~

A false lock takes a false hunt hit followed by K consecutive chance matches of the heads of its framing, or by a miss and then K + 1 consecutive chance matches. On random QPSK data every stripped product is a random quarter turn, so Zh and W are sums of uncorrelated terms with zero mean. Let mu be the mean coarse symbol energy. The estimate below treats Zh and W as circular Gaussian with ``E|Zh|^2 = 24 mu^2`` and ``E|W|^2 = 2 J mu^2``, takes E at its mean (48 + 4 J) mu, and replaces mag(z) by its upper bound ``1.068 |z|``. With

``c = HUNT_THR (48 + 4 J) / (256 x 1.068)``

a candidate passes with probability about

``p_h = exp(-c^2 / (2 J)) + integral_0^c (w / J) exp(-w^2 / (2 J)) exp(-(c - w)^2 / 24) dw``.

The head check has six products against 12 mu of energy, so a head of random data matches with probability about

``q = exp(-(12 CHECK_THR / (256 x 1.068))^2 / 6)``.

A false framing locks without a miss when its first K heads match, with probability q^K. Otherwise it misses once, with probability 1 - q^K, and then locks only when the next K + 1 heads all match. A false lock therefore starts from a candidate with probability about p_h q^K (1 + q (1 - q^K)). A hunt on signal examines at most one superframe of candidates, S_MAX LANES of them, before the true frame, so it ends in a false lock with probability about

``P = S_MAX LANES p_h q^K (1 + q (1 - q^K))``.

The factor for the miss is 1.05 at the reset values. A count that needed only K matches again after the miss would double P.

While locked, the hunt tests the data of the true signal, and a false candidate can switch only while the locked framing has an excess of three misses. For a true lock that excess is reached with probability about (p / (1 - p))^3 per result, with p the miss rate of a true head, so false switches into LOCK occur at about LANES p_h q^K (1 + q (1 - q^K)) (p / (1 - p))^3 per beat. At the reset values and LANES = 128 (5.12e10 candidates per second) this is once in 43 years at p = 1.2e-3 and once in 75 days at p = 7.1e-3 (QPSK at 9.8 dB under the impairment set), and 16 times less often at LANES = 8.

A false candidate can also switch into VERIFY at its beat S - 2 and replace a true lock that has an excess of three misses. At LANES = 128 it is dropped long before that beat. At LANES = 8 it has had four checks by then at both S and must have exactly one miss among them, 4 q^3 (1 - q) = 5.3e-4. With P = 128 at S = 256 this gives once in 17 days at p = 7.1e-3 and once in 10 years at p = 1.2e-3. At S = 512, and with shorter P, J is at least 3 and these switches are at least 6.4 times rarer. Such a framing locks only with K + 1 more chance matches and is otherwise dropped, so a false switch into VERIFY costs a reacquisition of the true framing. This is the price of keeping the bound of the Reacquisition section after a transmitter change when a head of the new framing misses. The estimate treats misses of true heads as independent.

After a transmitter change, the candidates that can still switch are those decided from about (h0 + 2K) B beats before the change up to the hit of the new framing, fewer than (S + (h0 + 2K) B) LANES of them. At S = 256 that is 37,120 at LANES = 128, below S_MAX LANES, so P above bounds a hunt that starts while locked as well. At LANES = 8 it is 5,120, which gives 4.2e-8. At S = 512 the count exceeds S_MAX LANES, but J is at least 3 and p_h is 1.7e-7, which gives at most 1.3e-8 at LANES = 8 and 9.4e-8 at LANES = 128.

J = 1 (S = 256, P = 128) has the fewest pilots and is the worst case. At the reset values (HUNT_THR 104, CHECK_THR 96, K 4) p_h = 1.09e-6 and q = 0.0519, so P is about 5.4e-7 per superframe of candidates at LANES = 128 and 3.4e-8 at LANES = 8. This is below one in a million hunts at both sizes, so no reset value was changed for the rule with one miss. A higher HUNT_THR would cost true frames: at 112 the hunt misses 5.0e-3 of true QPSK frames at the acceptance SNR (table below). These figures are an approximation, not a bound. E is taken at its mean, and because the tail probability is convex in the threshold, the spread of E raises the true rate above the one at the mean. The Gaussian tails are also not proven to exceed the tails of the quantized magnitude. Every measurement in the tables below stays under the approximation, by factors of 1.1 to 6.

A hunt without the programmed framing, on noise or under a foreign seed, examines LANES candidates per input beat for as long as it lasts. At 400 MHz that is 5.12e10 candidates per second at LANES = 128, or about 0.42 false locks per second of such hunting at the reset values by the approximation, and 0.026 per second at LANES = 8. On noise alone the head check matches less often than the approximation says. ``python3 dv/model/false_lock.py --noise --heads 1000000 --candidates 2000000 --seed 5`` measured a match rate of 0.0141 at CHECK_THR 96 (approximation 0.0519) and hunt pass rates below the approximation at every HUNT_THR from 64 to 88, with none at 96 and 104. With the measured match rate and the hunt approximation, noise alone gives about 4.3e-4 false locks per 1e10 candidates, or 2.2e-3 per second at LANES = 128. A false lock in noise is dropped after about L / (1 - 2q) heads (9 at the reset values). At LANES = 128 this is long before the end of its first superframe after lock, which is abandoned and never output. At LANES = 8 that superframe holds only eight heads and can reach the output, where it leaves wholly erased.

``python3 dv/model/false_lock.py`` checks the approximation against the model's hunt metric and head check on random QPSK data at 10.43 dB Es/N0, the QPSK acceptance SNR, with true heads at 1 GHz of offset. The table below is from 2,000,000 heads, 2,000,000 candidates and 200,000 true frames. No random candidate passed at HUNT_THR 104. The HUNT_THR 112 row is from ``python3 dv/model/false_lock.py --heads 200000 --candidates 2000000 --seed 11``, whose other rows agree with this table within their counts.

.. list-table::
   :header-rows: 1

   * - Threshold
     - Random data, measured
     - Approximation
     - True head or frame missed
   * - CHECK_THR 64
     - 0.251
     - 0.269
     - 0
   * - CHECK_THR 80
     - 0.103
     - 0.128
     - 9.5e-6
   * - CHECK_THR 96
     - 0.0302
     - 0.0519
     - 1.23e-3
   * - HUNT_THR 72
     - 7.65e-4
     - 1.99e-3
     - 0
   * - HUNT_THR 88
     - 1.15e-5
     - 6.69e-5
     - 0
   * - HUNT_THR 104
     - 0
     - 1.09e-6
     - 5e-6
   * - HUNT_THR 112
     - 0
     - 1.05e-7
     - 5.0e-3

The product form is measured directly where false locks are frequent enough to count, with the rule of the State machine section (``python3 dv/model/false_lock.py --heads 200000 --candidates 2000000 --seed 11``):

.. list-table::
   :header-rows: 1

   * - HUNT_THR, CHECK_THR, K
     - False hits
     - False locks
     - Per candidate
     - Approximation p_h q^K (1 + q (1 - q^K))
   * - 64, 64, 2
     - 8991
     - 688
     - 3.44e-4
     - 7.41e-4
   * - 72, 64, 2
     - 1554
     - 135
     - 6.75e-5
     - 1.79e-4
   * - 64, 80, 2
     - 8786
     - 93
     - 4.65e-5
     - 1.52e-4
   * - 64, 64, 3
     - 9163
     - 193
     - 9.65e-5
     - 2.01e-4

Each row is 2,000,000 candidates, and every false hit is followed by 2K + 1 fresh heads of random data, enough for any verify to end. At the reset values, 10,000 hunts of 4,096 candidates each (``python3 dv/model/false_lock.py --heads 20000 --candidates 20000 --hunts 10000 --lanes 8 --seed 7``) gave no false hit (the approximation of 1.09e-6 per candidate would give 45) and no false lock.

A true QPSK head misses at CHECK_THR 96 with probability 1.2e-3 at the acceptance SNR with 1 GHz of offset and no other impairment. A true hit fails verify only when a second head misses before the lock, which needs a miss among the first K checks and another among the K + 1 after it, with probability about K (K + 1) p^2. That is 20 p^2 at K = 4 (2.9e-5 at p = 1.2e-3 and 3.0e-4 at p = 3.9e-3), and the hunt then takes the next superframe. The higher formats carry their pilots at far higher SNR. Under the impairment set a head misses about three times as often, and 0.63 dB below the acceptance SNR about 2.3 times as often again. Most of the increase comes from the skew of 0.1T, which leaks the data symbols on either side of the head into its first and last pilots. At CHECK_THR 96 the offset of the table above lowers the miss rate slightly, because the magnitude approximation reads a vector 7 degrees off an axis about 4% high. ``python3 dv/model/head_miss.py --heads 200000 --seed 1`` gives the following misses of true QPSK heads, each row from 200,000 heads with random pilots and random data on both sides.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Channel
     - CHECK_THR 80
     - CHECK_THR 88
     - CHECK_THR 96
   * - 9.8 dB
     - AWGN
     - 8.0e-5
     - 5.5e-4
     - 4.3e-3
   * - 9.8 dB
     - AWGN, 1 GHz
     - 1.1e-4
     - 6.7e-4
     - 3.9e-3
   * - 9.8 dB
     - imbalance of the acceptance cases
     - 1.1e-4
     - 7.3e-4
     - 5.6e-3
   * - 9.8 dB
     - skew 0.1T
     - 2.1e-4
     - 1.3e-3
     - 7.9e-3
   * - 9.8 dB
     - impairment set, 300 MHz
     - 2.5e-4
     - 1.5e-3
     - 9.1e-3
   * - 10.43 dB
     - AWGN
     - 1.0e-5
     - 1.8e-4
     - 1.6e-3
   * - 10.43 dB
     - AWGN, 1 GHz
     - 2.0e-5
     - 1.1e-4
     - 1.3e-3
   * - 10.43 dB
     - impairment set, 300 MHz
     - 6.0e-5
     - 4.9e-4
     - 3.9e-3

The CHECK_THR of a locked framing is not lowered to meet these rates, because a lower threshold also raises the chance match of a head after a symbol shift (the random-data column of the table above), which leaves more shifted sub-blocks unerased and delays the drop of a lost lock. A missed head costs no erasure instead when the pilots of its own lane confirm the sub-block (interface chapter). The miss still counts in LOCK.

The unit testbench checks the same rates on its own reference at the reset thresholds, and ``gen.py`` fails above the specification's figures. On random QPSK data at the QPSK BER 1e-3 SNR (9.8 dB Es/N0) with 0.7 GHz of offset, S = 256 and P = 128, no candidate passed at HUNT_THR 104 out of 2,492,280, against a limit of 1.09e-6 per candidate. Of 20,000 true QPSK heads at the acceptance SNR with 1 GHz of offset, 25 missed at CHECK_THR 96, against a limit of the specification's 1.23e-3 plus 3.3 standard deviations of the count (41). The 16-QAM and 64-QAM heads, 3,000 each at their BER 1e-3 SNR, are held to the same rate and missed none. On random QPSK data the head check matches 25% of heads at CHECK_THR 64 and 2.8% at 96. The ``false_hit`` case runs at HUNT_THR 64, CHECK_THR 64 and K = 3 and shows a false lock and its loss.

The recovery rules are checked on the bit-accurate model by ``dv/model/tests/test_bitacc_sync.py``. It applies the segment check and the reacquisition limit of the directed top-level test to the model's own output, with the limit strictly below 3 S. It also checks the beat at which the lock is gained, the accumulator of an acquisition at K = 15, and the reacquisition after a framing jump while locked, with the new framing swept over a superframe at LANES = 8 (S = 256 and 512) and LANES = 128 (S = 256). In that sweep the first superframe with data must start less than 3 S beats after the jump whenever at most (n - 3) / 2 of the old heads match by chance, and otherwise less than 4 S. It came 511 to 736 beats (S = 256) and 1024 to 1472 beats (S = 512) after the jump at LANES = 8, and 511 to 735 beats at LANES = 128. ``test_reacquisition_for_every_offset_of_the_old_framing`` repeats the check with the new framing placed so that its hit meets a result of the old framing, at every residue mod B at LANES = 128 (S = 256 and 512) and at t0 - t_old = -3 mod B at LANES = 8. The 128-lane directed cases are the 8-lane ones with every event position scaled to the longer superframe.

.. list-table::
   :header-rows: 1

   * - Case
     - LANES
     - Wrong unerased segments
     - First superframe with data, entered after the reference beat (beats)
     - Limit, below 3 S
   * - ``commit_m``
     - 8
     - 0
     -
     -
   * - ``relock``
     - 8
     - 0
     - 1154
     - 1536
   * - ``relock_noise``
     - 8
     - 0
     - 1154
     - 1536
   * - ``seed_foreign``
     - 8
     - 0
     - 1024
     - 1536
   * - ``deletion``
     - 8
     - 0
     - 1318
     - 1536
   * - ``foe_minus2g``
     - 8
     - 0
     -
     -
   * - ``accept64``
     - 8
     - 0
     -
     -
   * - ``relock_noise``
     - 128
     - 0
     - 1119
     - 1536
   * - ``seed_foreign``
     - 128
     - 0
     - 1023
     - 1536

The reference beat is the return of the signal in ``relock`` and ``relock_noise``, the return to the programmed seed in ``seed_foreign``, and the deletion itself in ``deletion``. The deletion is a framing jump while locked, so the bound of the Reacquisition section from the change applies.

The state machine (``lds_fsync_state``) is proven by SymbiYosys with abc pdr (``dv/formal/fsync``, an unbounded proof). The check results of the framing and of the candidate, their tags, the hunt hit, whether the hit names the locked framing, the beat strobe, the last two candidate beats of a superframe and K and L are left free, and K and L may change on any cycle. The harness keeps its own counts: the consecutive matches and the misses of the framing since its hit, which for a framing taken by a switch continue those of the candidate, the consecutive matches and misses of the candidate since it was taken, and in LOCK consecutive misses, all misses since the lock, and the excess of misses over matches by the rule of the State machine section. It proves that

- the state never goes to LOCK, from VERIFY or by a switch, without K consecutive matches of the framing that it locks, and K + 1 when the framing has missed;
- a framing in VERIFY never has two misses, and is dropped exactly by its second miss or by a miss at K of 8 or more;
- a candidate never has two misses, and is dropped exactly by its second miss or by a miss at K of 8 or more;
- a switch into VERIFY is made only at the candidate beat S - 2, by a candidate that has missed;
- a hit replaces a framing in VERIFY only after an earlier miss and in a decision without a result of the framing, never one that it names, and never a framing in LOCK;
- a superframe may start in VERIFY only when the framing has missed;
- in LOCK a miss that completes L consecutive misses always ends the lock of the framing, by a drop or by a switch;
- the lock of a framing never ends before L misses since the lock, except by a switch while the excess is at least 3;
- the lock of a framing ends exactly with the miss that brings the excess to L or with a switch, and a switch out of LOCK needs an excess of at least 3 after the update;
- a candidate is taken only in LOCK, only when none is held, and never from a hit that names the locked framing;
- a hit in LOCK with no candidate held, outside a restart and not naming the locked framing, is taken as the candidate whatever the result of the same decision;
- a switch is never made at the last candidate beat of a superframe;
- the state goes from HUNT to LOCK only by a switch, never takes the unused encoding, and moves only on a beat.

``lds_fsync_chk`` asserts in simulation the first, second, fourth and fifth properties, that a candidate never has two misses, the three properties of the end of a lock and the rule for going from HUNT to LOCK, and also that a superframe starts only in LOCK or in VERIFY after a miss, that every head result is back before the decision that uses it, and the stream rules: beats follow one another, sof only on beat 0, eof only on beat S - 1, sof and eof in pairs, abandon only for a superframe in progress and never with a valid beat.
