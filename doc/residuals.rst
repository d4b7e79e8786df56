Residual error cases
====================

The erasure and reacquisition rules of the interface chapter leave a few cases in which a slot leaves wrong without the erasure flag, the first superframe with data comes three superframes or more after an event, or right data is erased more often than an allowance of the specification permits. Each class below names the rule that leaves the case, its chance as measured or derived, and the command that gave the figure. Where a unit chapter or a row of the design review already holds the figures, the class points there and adds only what is stated nowhere else.

Wrong output without erasure
----------------------------

Pilot rules and symbol shifts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases that the pilot rules leave, from two slips that cancel inside one segment to a symbol shift or a foreign seed that passes every head check and pilot by chance, are listed with their chances in the Erasure section of the interface chapter, together with the runs of ``python3 dv/model/shift_residual.py``. The derived shift residual of 7.6e-7 per shift at N = 4 and LANES = 8 rests on rates that rows RP2, RX4, RX6 and RX7 of the design review question, and no residual is derived at N = 2. Its margin would widen with a tail status of four heads or with a whole-lane erasure after the phase part of the end check of sub-block LANES - 2, and neither was built. The loss of lock that abandons most shifted superframes at LANES = 128 is not modeled by ``shift_residual.py``.

A phase step is corrected from the next pilot only outside the last three segments of a sub-block, outside the last sub-block, and where the next sub-block is clean (interface chapter, Erasure). Leaving out the last sub-block and the sub-blocks without a clean next lane, the share given there comes to 0.96 (N - 3)/N of the QPSK steps, about 60 % at N = 8, that are usable from the next pilot.

Lanes that do not track
~~~~~~~~~~~~~~~~~~~~~~~

The lanes that the lock detector, the departure check, the loose 64-QAM pilots and the end check leave are described in the last paragraphs of the Erasure section of the interface chapter, with the figures of the Held flags, Departed lanes and Judged flags sections of the lds_pll chapter and rows DL6, DL8, DL18, HF1, RP1, LP1, LP3 and LP6 of the design review.

A lane whose lock detector flagged every segment but the last restarts the next superframe from the target of the FOE update (design review RL1). No checker asserts that restart.

Saturated C
~~~~~~~~~~~

While a diagonal term of C is saturated, its off-diagonal terms are held (Saturation in the lds_iqest chapter), so an imbalance change is not tracked until the level returns. An off-diagonal term that saturates on its own is still only clipped, which can leave C singular far outside the converging range or after a software load.

Aliased frequency word
~~~~~~~~~~~~~~~~~~~~~~

The cases in which the agreement check passes an aliased word, and its measured rates, are given in the Agreement check section of the lds_foe chapter and in rows AG9, AG10 and RF10 of the design review. ``top_lanes128/alias_tone_qpsk`` drives the tracked coarse angle beyond the alias limit with a phase tone outside the impairment set (its case list in ``dv/top/top_lanes128``). The erasure after a failed check runs only in cases that force the failure (``top_directed8/alias_fail``, ``top_directed8/alias_retry``, ``top_lanes128/foe_fail_16qam``). At LANES = 128 the RTL with the check passes ``foe_fail_16qam``, ``foe_plus2g_16qam``, ``foe_minus2g_16qam`` and ``accept16`` with every LLR equal to the model.

A window that spans a framing jump at SHIFT = 0 holds heads of two framings. Its m can then lie far beyond the alias limit or agree with A_c on a wrong alias, and the check passes it. This happened in three of 42 checked updates of ``python3 dv/model/foe_agree.py top_dir_stress_alias_16qam --runs 6 --superframes 10 --set '{"snr_db": 17.17}'``, and the rule without the check passed three as well. The effect of these words on the output was not measured.

Phase step inside the head
~~~~~~~~~~~~~~~~~~~~~~~~~~

The pair test of the head phase misses a quarter step at head pilot 1, 2 or 3 with the chances of the Head phase section of the lds_pll chapter (``python3 dv/model/head_step.py``), and beyond about 1 GHz of carrier offset far more often (design review HS2). A missed step starts the lane from the mean of both phases. Whether such a step leaves unerased data wrong after the pilot at P under noise was not measured. The noise-free ``head_step`` cases of ``top_directed8`` pass.

Late reacquisition
------------------

The conditions of the reacquisition bound, and the causes that delay data by one superframe (a false hunt hit on signal, a failed agreement check, a carrier move at a relock, the miss count and a dropped first superframe), are stated in the Reacquisition section of the interface chapter, with the chances of the lds_fsync and lds_foe chapters.

The rules of a verify with one miss and of a candidate framing while locked have untested corners. No RTL case commits while a superframe started in VERIFY is in progress, none lowers K during a verify, and the restart timing after a locked commit with input gaps is not tested.

At LANES = 8 in QPSK about one second FOE word after a lock in eleven lies more than 8,192 words off (lds_foe chapter, Reacquisition at LANES = 8), and with P = 128 no tracking update is refined, so up to about 6,000 words of skew error stay at a skew of 0.2T. The lanes of such a lock are erased until they pull in or restart.

In 16-QAM and 64-QAM at LANES = 8 with P = 128 the word of a lock is not refined either, and transmitter skew leaves it with an error of about 1,000 to 1,600 words at 0.1T for SEED 0x7FFF and S = 256, beyond the pull-in of the 64-QAM lanes. The lanes of such a lock are erased until tracking has moved the word, and data then comes later than three superframes after 23 of 120 framing jumps and 1 of 60 first locks in 64-QAM at S = 256 (Unrefined word at P = 128 in the lds_foe chapter, ``python3 dv/model/relock_rate.py``).

When the first superframe after a lock is dropped and its flag passes to the next accepted superframe, that superframe starts from the correction at its own end, which is a tracking step rather than the acquisition correction. After any drop the seed also misses the FOE change of the dropped superframe, 43 MHz of seed error in the model with a commit of M after a lock (design review SB2). Both are erased or tracked out in ``top_directed8/drop_first`` and ``top_modes8/m_after_lock``, and neither was measured beyond these cases.

Directed recovery cases
~~~~~~~~~~~~~~~~~~~~~~~

The recovery cases of ``top_directed8`` closest to their limits gave these times from the event to the first superframe with data (``make test``, ``dv/top/top_directed8``).

.. list-table::
   :header-rows: 1

   * - Case and event
     - Data after the event (input beats)
     - Limit (below)
   * - ``stress_late_qpsk``, a deletion
     - 764
     - 768
   * - ``stress_agree_16qam``, a deletion
     - 735 (one superframe later without the vote of the tracked word of the old lock, design review AG9)
     - 768
   * - ``insert_move_qpsk``, an insertion with a 1 GHz carrier move
     - 601 (857 before the carried acquisition window)
     - 768
   * - ``stress_pull_qpsk``, a deletion
     - 735
     - 768
   * - ``stress_cut_qpsk``, a noise cut
     - 694
     - 768
   * - a framing jump while locked
     - 1333
     - 1536
   * - ``seed_jump``, a seed jump
     - 1024
     - 1536
   * - ``zero_return``, the return of the signal after all-zero input
     - 512
     - 768
   * - ``noise_return``, the return of the signal after low-level noise
     - 512
     - 768

Recovery stress
~~~~~~~~~~~~~~~

``make stress`` runs the bit-accurate model, which equals the RTL in every top-level case, through random recovery events outside CI (test plan, Model stress). The runs below follow the last rows of the test plan.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Draws
     - Model
     - Result
   * - 11000 to 12999 at LANES = 8, and 11000 to 11276 at LANES = 128
     - commit 1f9bbe4
     - At LANES = 8 six draws fail. 11065 (a QPSK lane turning through a segment that the lock detector missed), 11077 (a 64-QAM seed trend running away after QPSK restarts), 11405, 12257 and 12374 (64-QAM superframes with a foreign SEED that moved the tracked FOE word onto the next alias) leave segments wrong without erasure, and 12492 brings no data after a cut, because its stream ended before the limit (the stress now lengthens such draws). At LANES = 128 draws 11056 (data 768.27 beats after a cut against 768), 11209 and 11268 (one wrong 64-QAM last segment each) fail.
   * - 10000 to 10999 at LANES = 8 (``make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=3``)
     - commit 415ea4d
     - 998 of 1,000 pass, and no draw leaves a wrong segment or a moved slot without erasure. Draw 10840 (QPSK, a framing jump) brings data 857.1 beats after the jump against 768, because the step bound of lds_foe drops a genuine tracking window after the jump. Draw 10860 (QPSK, a commit of S and a jump) brings data 1964.8 beats after it against 1536, because the erasure of shifted lanes and the carried acquisition window together erase one more superframe. Each passes with that rule switched off in the model. On the model of commit ef501b5 the same draws had passed except 10985, which passes here. Neither 10840 nor 10860 is a directed case.
   * - 10000 to 10299 at LANES = 128 (``make stress FIRST=10000 COUNT=300 LANES=128 JOBS=3``)
     - commit 415ea4d
     - 300 of 300 pass.
   * - 11000 to 12999 at LANES = 8
     - commit 415ea4d
     - Every draw that failed on commit 1f9bbe4 passes (held lock flags, the step bound of lds_foe and the erasure of shifted lanes), and 11065, 11077, 11405 and 12492 are the passing directed cases ``stress_turn_qpsk``, ``stress_trend_64qam``, ``stress_track_64qam`` and ``stress_cut_qpsk``. Four draws that were on time on commit 1f9bbe4 bring data late: 11814 and 11845 (QPSK, 768.0 beats after the event against 768), 12329 (QPSK, 785.5 against 768) and 12935 (64-QAM, 2048 against 1536 after a superframe with a foreign SEED). None of them is a directed case.
   * - 11000 to 11299 at LANES = 128 (``make stress FIRST=11000 COUNT=300 LANES=128 JOBS=5``)
     - commit 415ea4d
     - 297 of 300 pass, and 11056, 11209 and 11268 fail as before. 11209 and 11268 are the directed cases ``top_lanes128/stress_resize_64qam`` and ``top_lanes128/stress_depart_64qam``, whose wrong segments the loose pilots and the 64-QAM end bound now erase (design review LP2 and LP3). With the energy floor of the hunt heads draw 11056 passes at 0.667 of the limit (``make stress FIRST=11056 COUNT=1 LANES=128 JOBS=1``), and the other draws were not run again.

The late draws of commit 415ea4d each have one cause, found by switching the rules of the bit-accurate model off one at a time.

- In 11814 (S = 256, P = 128, N = 2) every lane restarts from the FOE window after the relock and is flagged in segment 0. A held flag needs two quiet segments in a row to clear, which N = 2 never allows, so every sub-block is erased.
- In 11845 and 12329 the carried QPSK acquisition window moves the restart target or the tracked word further from where the lanes settle (a target of -3,635 instead of -9,352 with the lanes near -13,700 in 11845, a marginal 640 words in 12329).
- In 12935 the 64-QAM pilots fail in most segments after the relock while the lanes lie 120 to 200 MHz off, so nearly every lane shows foreign pilots, and the erasure of shifted lanes erases three whole superframes where the other rules left 9 to 32 % of the data.

11814 and 11845 miss only because data at exactly 3 S counts as late. The seed of 11209 still misses the periods that passed after a commit that doubles S (design review LP3).

Right data erased
-----------------

The departure check erases right last segments in 2.1e-4 of the 16-QAM and 64-QAM sub-blocks at KI 10, against the 1e-4 per sub-block that the slip chapter allows for false end checks (Judged flags in the lds_pll chapter, design review DL17). The loose 64-QAM pilots erase about 3e-3 of the sub-blocks of clean traffic (design review LP4). The erasure of shifted lanes costs two whole sub-blocks for a real slip in the next two sub-blocks or a pilot that noise turns with the guard margin, and the tail status of three heads erases the last sub-block about three times as often as one head did (design review SL3 and SL5).

In QPSK the share of segments that noise alone erases in the bit-accurate model lies above 2 % at 9.8 dB, the SNR of ``top_directed8/qpsk_erasure``, which meets its limit of 2 % on its own seeds only, and below 2 % at 10.43 dB with little margin on some seeds. The erasure of shifted lanes adds to it. The figures per SNR and cause are in the table of erased segments of the lds_slip chapter.

A phase step at head pilot 1, 2 or 3 fails the end check of the sub-block before it, which erases two segments of right data, and a step at head pilot 2 or 3 also sets the foreign flag, which erases the two sub-blocks before it whole (design review HS3).

A C loaded with a rotation part shifts the end-check sum by that rotation, and beyond about 30 degrees this would erase last segments without a slip. This was found by reasoning and is not tested.
