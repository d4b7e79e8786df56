lds_foe
=======

lds_foe estimates the carrier frequency offset from the pilot heads of the aligned stream and turns every symbol back by the phase that the offset has accumulated. The estimate is an 18-bit frequency word w in units of 2^-20 turn per symbol, limited to the capture range of plus or minus 40960 (2 GHz at 51.2 GBd). It combines a coarse estimate from the lag-1 products of the heads, balanced so that transmitter I/Q imbalance does not bias it, with a finer one from the lag-P product of every head with the first in-body pilot of its sub-block. Where the finer one is not used, the coarse estimate is mixed with a span estimate from the product of the last and the first pilot of each head, balanced in the same way. It changes only at superframe boundaries, and the phase of every symbol is exact modular arithmetic on 20 bits across beats and gaps.

Unlike lds_fsync, lds_foe runs every cycle. A beat on ``fsync_foe_nat`` in cycle t leaves on ``foe_xin_nat`` in cycle t + 7, together with ``foe_xin_abandon`` and, for a sof beat, ``foe_xin_hdr``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``fsync_foe_nat``, ``fsync_foe_hdr``, ``fsync_foe_abandon``, ``fsync_foe_hit``, ``fsync_foe_locked``
     - in
     -
     - As in the lds_fsync chapter.
   * - ``foe_xin_nat``
     - out
     - ``nat_t``
     - De-rotated beats. Every field except ``data`` is the input field delayed.
   * - ``foe_xin_hdr``
     - out
     - ``sf_hdr_t``
     - Input header with ``foe_delta`` filled and ``first_after_lock`` also set after a failed agreement check, loaded with the sof beat and held until the next one.
   * - ``foe_xin_abandon``
     - out
     - ``logic``
     - ``fsync_foe_abandon`` delayed by 7 cycles.
   * - ``foe_pll_tap``
     - out
     - ``head_tap_t``
     - Raw head of every sub-block first beat, one cycle after the beat arrives.
   * - ``foe_pll_correction``
     - out
     - ``logic signed [17:0]``
     - Word correction of the superframe whose eof beat arrived last.
   * - ``foe_pll_window``
     - out
     - ``logic signed [17:0]``
     - Target of the update of the superframe whose eof beat arrived last, less its word.
   * - ``foe_mon_stat``
     - out
     - ``foe_stat_t``
     - Current word, out-of-range level, update pulse, and pulses for an update that made the agreement check and for one that failed it.

De-rotation
-----------

Every valid input beat t has a base phase Phi_t and uses a word w_t. Lane i of the beat is turned by ``-phi``, with

``phi = (Phi_t + i w_t) mod 2^20``.

The base phase of the next valid beat is ``Phi_(t+1) = (Phi_t + LANES w_t) mod 2^20``. The beat that carries ``fsync_foe_hit`` has Phi = 0, and Phi is 0 after reset. The last symbol of a superframe and the first symbol of the next are therefore one old word apart, and the new word applies from the first symbol of the new superframe.

For each lane, ``a = ((phi + 512) >> 10) mod 1024`` indexes lds_sincos, which returns ``cos_t`` and ``sin_t``. Both polarizations of the lane use the same phase. An input symbol (x, y) becomes

- ``I = sat(rnd(x cos_t + y sin_t, 11), 10)``,
- ``Q = sat(rnd(y cos_t - x sin_t, 11), 10)``,

which is ``R(-phi)`` applied to (x, y) with the table's quantized phase.

Frequency estimate
------------------

The estimate uses the raw, not de-rotated, heads and the first in-body pilot of every sub-block, called the far pilot, at symbol P of the sub-block. For every valid beat with ``sb_first`` the 16 head bits and the four bits of the far pilot are derived from ``sb_lfsr``. The far pilot takes steps 17 and 18 for I and Q of X and steps 19 and 20 for Y, continuing the head numbering of the lds_fsync chapter. The quarter indices k_0 to k_3 of the head and k_F of the far pilot follow per polarization, and T is the quarter turn of that chapter. A pilot is even when k is 0 or 2 (bI = bQ) and odd when k is 1 or 3.

Head products
~~~~~~~~~~~~~

For the full 10-bit head samples r_n of a polarization the stripped lag-1 product of pilots n and n + 1 (n = 0 to 2) is

``u_n = T_((k_n - k_(n+1)) mod 4)(r_(n+1) r_n*)``,

where ``r_(n+1) r_n* = (x_(n+1) x_n + y_(n+1) y_n, y_(n+1) x_n - x_(n+1) y_n)``. Each polarization has three sums, and u_n of a head that is not left out (see Stepped heads) is added to exactly one sum of its own polarization:

.. list-table::
   :header-rows: 1

   * - Pilot n
     - Pilot n + 1
     - Sum
   * - even
     - even
     - Zeq
   * - odd
     - odd
     - Zeq
   * - even
     - odd
     - Za
   * - odd
     - even
     - Zb

Na and Nb count the products added to Za and Zb of the polarization, and H counts the heads added to the window.

The far product of a polarization is ``T_((k_0 - k_F) mod 4)(r_F r_0*)``, with r_0 the pilot 0 sample of the head and r_F the far pilot sample. Far products are taken only from the first valid sof beat after a hit onwards, and P is then that of ``fsync_foe_hdr``, which is loaded with every sof. The heads between a hit and the first sof after it add no far product, because lds_foe does not know the configuration of those beats. The far pilot is lane ``P mod LANES`` of the valid beat whose ``beat`` is the head beat plus ``P / LANES`` (the head beat itself when P < LANES). At LANES = 8 it is lane 0 of the fourth, eighth or sixteenth beat after the head for P = 32, 64 and 128. At LANES = 128 it is lane 32 or 64 of the head beat for P = 32 and 64, and lane 0 of the next beat for P = 128. The far products of both polarizations are added to the complex sum Zp in the beat that carries the far pilot, and J counts the heads whose far products were added. Pilot 0 and k_0, k_F of a head are held from the head beat to its far beat. A sub-block is longer than P, so at most one head is held, and the next head replaces it. A hit discards a held head, so a far product is only added to the window that holds its head. An acquisition ends at the boundary that ends the superframe of the first sof, a tracking window is one superframe, and a window is carried across a boundary only when S and P stay (see Window), so Zp never mixes two values of P.

Because a noiseless even-even or odd-odd product turns by the carrier alone for any transmitter imbalance, and Za and Zb products turn by equal and opposite errors, the coarse sum

``Zc = sum_pol ((Na + Nb + 1) Zeq + 2 Nb Za + 2 Na Zb)``

has no angle error from imbalance. The counts and sums are those of each polarization.

The span product of a head is the stripped product of its pilots 0 and 3,

``v = T_((k_0 - k_3) mod 4)(r_3 r_0*)``,

and it is added to one of three span sums of its polarization, Yeq, Ya or Yb, by the parity of pilots 0 and 3 as in the table above. Ma and Mb count the products added to Ya and Yb of the polarization. For the same reason as Zc, the span sum

``Zs = sum_pol ((Ma + Mb + 1) Yeq + 2 Mb Ya + 2 Ma Yb)``

has no angle error from imbalance, and it turns by three symbols of the carrier. The three lag-1 products of a head add up to the span only with equal weights. The balance weights of Zc break that, so Zc also carries the noise of pilots 1 and 2, which Zs does not. In Zp, the pilot errors enter divided by P instead of three, which removes most of the error that transmitter skew leaves in Zc. Zp is not balanced by parity. A far pair of mixed parity turns by the same imbalance error as a Za or Zb product, so the refined word keeps a bias of at most that angle divided by P. Because the pilot pattern repeats in every superframe, the bias is constant for a given SEED, S and P. With 10 % and -8 % gain imbalance it is 163 words or less in the runs of the Estimate error section, and 521 words at P = 64 for a window whose far pairs all fall into one mixed class.

Each full-precision pilot product (the three lag-1 products, the span and the far product of each polarization) is registered with its strip and turned on the way out in its own ``lds_foe_product``, and the copy, weights and weighted terms of each sum kind and polarization sit in an ``lds_foe_weight`` inside lds_foe_window, so that the layout can place them as blocks.

Stepped heads
~~~~~~~~~~~~~

A stripped lag-1 product u_n is apart when ``|Im u_n| > 2 Re u_n``, that is, when it lies more than atan(2) (63.4 degrees) from the positive real axis or is negative. A zero product is not apart. A head is left out of the window whole when exactly two of its six products are apart and they are the same u_n of both polarizations. Its lag-1 and span products are not added and it does not count in H. Its far product is not added either, so it does not count in J. The test is made on the products of the head pipeline in the cycle that sums them, and a flag registered with the sums gates the head. A second flag holds the result of the last head for its far product, which comes in a later beat. The cost is two 23-bit adders per product, the pattern logic of six bits and two flops, with no cycle added.

A phase step whose first symbol in the new phase is head pilot i (i = 1 to 3) turns u_(i-1) of both polarizations, the span products and the far products of that head by the step, and leaves the other lag-1 products as they were. In a tracking window of seven heads at LANES = 8 such a head moves A_c and A_s / 3, and with them the target of the update, by several thousand words, and a 64-QAM lane that restarts from that target (``foe_pll_window``, lds_pll chapter) does not pull in. In ``top_directed8/head_step_imp64`` (64-QAM, -1.5 GHz, P = 128) one -pi/2 step at head pilot 2 moved A_c by 8,276 words and A_s / 3 by 7,939 words, which put the target 8,605 words below the word, against 581 words without the step, and the correction at -538 words against -36. Every lane of Y restarted from that target, and lane 0 of Y left two segments of the next superframe wrong without erasure. With the head left out the target lies 187 words below the word and no segment is wrong. Over draws 1000 to 1039 and 11400 to 11439 of the recovery stress at LANES = 8 (``python3 dv/model/recovery_stress.py --first N --count 40``, on the model with and without the test) no verdict and no last FOE word changed.

Inside the capture range the carrier turns a lag-1 product by at most 14.1 degrees, so a quarter step leaves it at least 75.9 degrees from the axis and a half step leaves it negative. The test uses no word, so it acts the same in acquisition and in tracking. The pattern keeps the heads that carry data in place of pilots, after an insertion, a deletion or a framing jump or under a foreign seed, as they were before the test. Their products are spread over the turn, and such a head matches the pattern with a chance of about 2 % (3 x 0.65^2 x 0.35^4), so the step bound and the rules on missed heads still see those windows. The table gives the rates of the test under AWGN at the acceptance SNRs, at 0 Hz and at the capture limit with the step against the carrier (``python3 dv/model/foe_step.py``, 4e6 heads each, the step at a random head pilot from 1 to 3).

.. list-table::
   :header-rows: 1

   * - Format and SNR
     - Clean head left out, 0 Hz / 2 GHz
     - Head with a quarter step kept, 0 Hz / 2 GHz
   * - QPSK, 10.43 dB
     - 1.8e-6 / 3.0e-5
     - 0.13 / 0.43
   * - 16-QAM, 17.17 dB
     - none / none
     - 1.0e-5 / 3.5e-2
   * - 64-QAM, 25.58 dB
     - none / none
     - none / none

A QPSK head with a step is kept when noise moves another of its products apart or leaves the turned one inside the bound, and it then biases the window as before. The QPSK lanes pull in from about 6,000 words and their lock detector erases lanes that do not, so the test is aimed at 16-QAM and 64-QAM. A step between pilot 3 and the far pilot of a head turns only its far product, which the test cannot see. In a window of seven heads it moves F by at most atan(1/13) (4.4 degrees), so a refined word by at most about 400, 200 and 100 words at P = 32, 64 and 128 (calculated, not measured).

Window
~~~~~~

The sums Zeq, Za, Zb, Yeq, Ya, Yb and Zp, the counts Na, Nb, Ma, Mb, H and J, and the held head are cleared by a beat with ``fsync_foe_hit``. The sums and counts (not the held head) are also cleared by every boundary beat (a valid beat with ``beat`` = 0) that ends a tracked superframe, and by every other boundary beat at which no acquisition is pending. A boundary beat that ends a tracked QPSK superframe with an applied acquisition, or whose update fails the agreement check, does not clear them when it carries sof with the S and P of the superframe that ends and the copy of its update holds fewer than 2 LANES heads. The window is then carried into the next update (see Carried acquisition window and Agreement check). Every clear of a beat acts before that beat's own head and far products are added. An acquisition therefore sums every head from the hit to the close point of the first superframe after lock. That is fewer than 2 LANES heads when the lock is gained inside the hunted superframe, as it is at the reset value of K. With a larger K at LANES = 8 the verify crosses up to two boundaries, and the window holds up to 28 heads (K = 15, S = 512). An acquisition spans at most four superframes, so H < 4 LANES. A carried window had fewer than 2 LANES heads at its close point, and it gains at most the heads after that close point and one superframe, so it also stays below 4 LANES.

A close beat is a valid beat with ``beat`` = S_MAX/2 - 48 or ``beat`` = S_MAX - 48. At every close beat the sums and counts are copied, without that beat's own head and far products, and both angles of the copy are computed when it holds at least one head. The close point therefore excludes the heads of the last 48 beats of a superframe for either S, and at S = S_MAX the first copy is simply replaced by the second. At LANES = 8 with P = 128 the far pilot of the last head before the close point falls on the close beat and is left out of the copy, so a tracking window there has J = H - 1.

The widths below follow from H < 4 LANES. Each component of a product is at most 2^19 in magnitude, and a polarization has at most 3 H < 12 LANES lag-1 products in a window. The weighted sum of one polarization is at most 2^19 n^2 for n lag-1 products, so each component of Zc is below 2^20 (12 LANES)^2 < 2^28 LANES^2. A polarization has at most H span products, so the span sums and Zs are kept at the widths of the lag-1 sums and Zc, which leaves them room.

.. list-table::
   :header-rows: 1

   * - Item
     - Width (bits)
     - LANES = 8
     - LANES = 128
   * - Zeq, Za, Zb, Yeq, Ya, Yb (each component, signed)
     - 24 + log2(LANES)
     - 27
     - 31
   * - Na, Nb, Ma, Mb (unsigned)
     - 4 + log2(LANES)
     - 7
     - 11
   * - H, J (unsigned)
     - 2 + log2(LANES)
     - 5
     - 9
   * - Zp (each component, signed)
     - 23 + log2(LANES)
     - 26
     - 30
   * - Zc, Zs (each component, signed)
     - 29 + 2 log2(LANES)
     - 35
     - 43

Angles and refinement
~~~~~~~~~~~~~~~~~~~~~

The coarse angle A_c is the angle of the copied Zc (IN_W = 29 + 2 log2(LANES)), and the far angle F is the angle of the copied Zp (IN_W = 23 + log2(LANES)). The span angle A_s is the angle of the copied Zs (IN_W = 29 + 2 log2(LANES)). All three use the arithmetic of the lds_cordic chapter with N = 20 micro-rotations, in three sequential units of one micro-rotation per cycle that start together, and are taken as 20-bit two's complement values. A_c is in words. A_s is the phase turned over three symbols and F the phase turned over P symbols, both modulo 2^20.

The mixed word is

``m = rnd(A_c + A_s, 2)`` when J >= 1, and ``m = A_c`` when J = 0.

Because A_s turns over three symbols, m is A_c weighted by 1/4 plus A_s / 3 weighted by 3/4. A_s aliases only beyond 2^19 / 3 = 174,762 words, far outside the capture range. Where the balance weights of Zc cost much noise, the errors of A_c and A_s / 3 are only weakly correlated (0.18 over the 200 windows at S = 256 of the Reacquisition at LANES = 8 section), so the mix has less noise than either. With a ratio of about 1.4 between their noise, the weight of A_c that gives the least noise is then about 0.3. Where they cost little, the two errors are strongly correlated and m is close to both. A window without far products is the first window after a hit. Its word de-rotates only the first superframe after lock, which is erased and whose lanes start from the next word (lds_pll chapter), so it keeps A_c.

For a reference word v, on 21 bits,

``refine(v) = v + rnd(wrap(F - (v << log2 P), 20), log2 P)``,

which is the word nearest to v whose phase over P symbols is F. rnd adds half and shifts right arithmetically, and wrap keeps the low 20 bits as two's complement. refine(v) is the true word f when f - v lies in the half-open interval [-2^19/P, 2^19/P) (16384, 8192 and 4096 words for P = 32, 64 and 128), and otherwise it is off by a multiple of 2^20/P.

Word updates
------------

lds_foe holds the word w (18 bits), which de-rotates and is reported, and the coarse word c (20 bits), which is not limited. It also holds a flag R, set when c is safe as the reference of a refinement, an age count of the tracked updates since the last acquisition, saturated at 2^16, the second word of the agreement check, an 18-bit word v2 with a flag V, and a flag K with a copy of SEED (see Kept word). All reset to 0. V is cleared by every hit and set by every applied update that took a refined target (v2 = w) or failed its check (v2 = clamp(refine(m)) of that update), and cleared by every other applied update. For the check after a relock lds_foe also holds an 18-bit word v3 with a flag D and a copy of SEED, and a flag E. A hit loads v3 with w and the copy with the SEED copy of K, and sets D when K and V are both set and clears it otherwise. Every applied update whose copy holds far products clears D. E is set by every applied update that fails its check and cleared by every other applied update and by every hit. The check of an update reads D and E as they were before that update. A hit makes an acquisition pending. A superframe is tracked when its beat 0 carried sof and no hit or abandon came after it. FOE.TRACK, SHIFT, the format and P of an update come from the header of the superframe that ends at the boundary. A window with far products always belongs to such a superframe, and without far products no refinement is used, so the header of the hunted superframe is never needed. At every boundary beat, with A_c, F, H and J from the latest copy made since the last boundary or hit, one rule applies:

- **Acquisition.** If an acquisition is pending and a copy with at least one head exists, R is set when ``J >= 1`` and ``H G >= P^2`` and cleared otherwise, and the age is set to 0. An acquisition that keeps the word (see Kept word) leaves w unchanged and sets ``c = w``. Any other sets ``c = m``, and ``w = clamp(refine(m))`` when R is set and the agreement check passes, else ``w = clamp(m)``. G is 80 for QPSK and 640 for 16-QAM and 64-QAM.
- **Tracking.** Else, if the superframe that ends was tracked, FOE.TRACK is set, a copy with at least one head exists and ``|A_c - c| < 32768`` (see Step bound), then in this order: ``c = c + rnd(wrap(A_c - c, 21), SHIFT)``, the age is incremented, ``R = R' and (R or age >= 2^(SHIFT+1))`` with ``R'`` true when ``(2^(SHIFT+1) - 1) H G >= P^2``, ``T = refine(c)`` when R is set, ``J >= 1``, ``1024 H >= P^2`` and, with SHIFT = 0, the agreement check passes, else ``T = m``, and ``w = clamp(w + rnd(wrap(T - w, 21), SHIFT))``. All use the new values of c, R and the age.
- **Otherwise** c, w, R and the age are unchanged.

The step of c lies between the old c and A_c, and m is the rounded quarter of two 20-bit angles, so c stays a 20-bit value. A tracking step moves c toward A_c and never toward m, because the tracking gates below were set for the noise of A_c. A refined word depends on its reference only through the alias interval, so a refined word is the same for any reference inside it. The smallest head counts for which the gates pass are:

.. list-table::
   :header-rows: 1

   * - P
     - ``H G >= P^2``, QPSK
     - ``H G >= P^2``, 16-QAM and 64-QAM
     - ``1024 H >= P^2``
   * - 32
     - 13
     - 2
     - 1
   * - 64
     - 52
     - 7
     - 4
   * - 128
     - 205
     - 26
     - 16

A refinement is only as good as its reference, which must lie within the alias limit. In acquisition the reference is the mixed word of one window of H heads, whose noise falls with H and rises at low SNR, hence G. The mixed word is taken rather than A_c because a short window at LANES = 8 passes the 16-QAM and 64-QAM gate with A_c outside the alias limit, and the refinement then lands a whole alias away (see Acquisition reference below). In tracking the reference is c, an exponential average whose noise at steady state is that of about (2^(SHIFT+1) - 1) windows. R is kept while that steady state passes the acquisition gate, and a reference that failed the gate at acquisition becomes usable after 2^(SHIFT+1) tracked updates, when less than 2 % of the acquisition noise power remains. The tracking gate on 1024 H is a margin for the transmitter skew error of the coarse sum, which does not average out. With SHIFT = 0, c is the coarse angle of each window and R follows the acquisition gate of that window.

Some consequences of the gates:

- At LANES = 8 with P = 128 a tracking window holds 7 or 8 heads, so the tracking gate stays closed and w follows m. Only the carried window of the first tracking update after a QPSK acquisition can hold 16 heads or more and pass the gate, and R is still clear there, because the acquisition gate needs 205 heads and the age is 1. The acquisition gate opens there only for 16-QAM and 64-QAM windows of at least 26 heads, which needs the verify to cross two boundaries (K >= 13).
- At LANES = 8 in QPSK the acquisition gate never opens for P >= 64, and the refinement starts 2^(SHIFT+1) tracked updates after the acquisition. Until then w follows m.
- Beyond the capture range c follows the true offset, so T does too, and every update limits w and sets ``out_of_range``.

An acquisition stays pending until the boundary that ends a tracked superframe, where it applies for the last time unless its agreement check fails (see Agreement check below). A lock made inside the hunted superframe therefore sets the words twice: at the start of the first superframe after lock from the heads since the hit (four at LANES = 8, S = 512), without far products, and at its end from those heads together with the heads of that superframe (twelve at LANES = 8 and 238 at LANES = 128, S = 512), with the far products of that superframe only (eight and 116). The first superframe after lock is erased at the output, so the first word that reaches unerased output is the second one. Tracking then follows at the rate set by SHIFT, and its first update also sums the heads of the last acquisition (Carried acquisition window).

A lock made by a switch of lds_fsync (a candidate framing that replaces a held lock) comes at LANES = 8 after the close beat of its superframe. Its hit clears the window, the first superframe after lock keeps the old word, and at its end the acquisition replaces the tracked word by the word of that superframe's heads up to its close beat, seven at S = 256 and eight at S = 512, without a refinement in QPSK, so it is m unless the tracked word is kept (see Kept word). At P = 128 the window is not refined in any format (see Unrefined word at P = 128). In QPSK this m has about sqrt(12 / 7) times the noise of the twelve-head second word. ``dv/unit/fsync`` holds the word of the first superframe with data in case ``jump_locked`` to 8,000 words of the true offset, the pull-in bound of the Reacquisition at LANES = 8 section. That word is the kept tracked word, 4,468 words off, where m would have been 1,370 words off. At LANES = 128 the switch comes early in the superframe and the window is as long as after a verify.

``clamp(v)`` limits v to -40960 to 40960. ``out_of_range`` is set by an update that limits w and cleared by an update that does not. The new words are the words of the boundary beat itself.

The update is prepared between the close beat and the boundary. From the close beat at the input to the new words being ready takes 37 cycles: 3 for the head pipeline, 1 to copy, 5 to weight and add the coarse and span sums, 21 for the three angles, and 7 for the update of c, the mixed word, the refinements with their agreement check and the update of w. Within one framing a boundary arrives at least 48 cycles after its close beat, so the budget holds at full rate, and gaps only add time. The first boundary after a switch of lds_fsync can come sooner after the last close beat of the old framing, so a hit cancels the update in progress and the copies of the close beats before it that have not yet reached the window. The bound checker asserts that no angle or update is in progress when a boundary arrives or in the three cycles after a hit, that no copy is made in those cycles, that Na + Nb <= 3 H and Ma + Mb <= H for each polarization, that J <= H and that H < 4 LANES.

Step bound
~~~~~~~~~~

A tracking update is applied only when the coarse angle of its window lies less than 32,768 words (1.6 GHz) from c, with ``A_c - c`` formed on 21 bits. A window whose heads did not carry the expected pilots, such as a superframe that the transmitter sent with a foreign seed while the framing stayed locked, has a coarse angle that is nearly uniform over the turn, and at SHIFT = 4 it would move c by up to about 2^15 words in one update. While c lies beyond the alias limit of 2^19/P words, every refinement around it lands on the neighbouring alias, and c needs many updates to return, because it moves by 2^-SHIFT of its distance per update. The bound drops such a window as the "Otherwise" rule does, so c, w, R and the age are unchanged, ``foe_pll_correction`` and ``foe_pll_window`` are 0 and K is cleared. The bound lets through about one foreign window in sixteen, which then moves c by at most 2^15 / 2^SHIFT words.

Draw 11405 of the recovery stress at LANES = 8 (64-QAM at 25.33 dB, S = 256, P = 64, SHIFT = 4) shows the fault. The transmitter sends SEED 633 for one superframe, and the framing stays locked. The window of that superframe has A_c = 403,426, so c goes from 7,165 to 31,931, about 25,800 words above the carrier at 6,144 and beyond the alias limit of 8,192. The far angle of the foreign window is random as well, so the word of that update moves to 7,454. The next updates refine c onto the alias above the carrier (22,528), and w moves toward it by a sixteenth of the distance per update (8,391, 9,264, ..., 12,237). The lanes of 64-QAM do not follow w, because their seeds take out ``foe_delta``. They follow ``foe_pll_window`` instead. The foreign superframe leaves half the lanes of Y more than 25 MHz from their group median, so the whole group restarts from the window target (Departed lanes in the lds_pll chapter), which is the refined word on the neighbouring alias. The lanes then run one alias (2^20/P words) off, which the pilots, P symbols apart, cannot see, the lock detector is off in 64-QAM, and 18 segments, most of them segment 0, leave wrong without erasure. With the bound the window is dropped, w moves by 52 words over the rest of the draw, and the draw passes.

The bound lies far outside the noise of the coarse angle of a tracked window, about 9,400 words rms for seven QPSK heads at LANES = 8 and 10.4 dB (sqrt(11 / 7) times the eleven-head figure of the Reacquisition at LANES = 8 section) and much less in every other case. At SHIFT = 0 every tracking update sets c to the coarse angle of its own window, so the difference carries the noise of two windows, about 13,300 words rms for seven QPSK heads, and by calculation the bound then drops about 1.4 % of the genuine windows there. The bound lies 8,192 words above the bound of the kept word (see Kept word). A kept acquisition sets c to the kept word while only m must lie within 24,576 words of it, so the carrier can lie 24,576 words plus the error of m from c. A carrier up to about 24,576 words from c is still tracked, although noise then drops some of its windows, and one further than the bound from c is tracked only through the windows that noise brings inside it. c is set by every acquisition, so this needs an acquisition word, kept or not, that is itself that far off. The measured effect on the recovery stress is given in the table below.

.. list-table::
   :header-rows: 1

   * - Rule
     - Draws with wrong segments without erasure (segments)
     - Late reacquisitions
     - Tracking updates applied
     - Segments erased in steady state
   * - without the bound
     - 2 (20)
     - 0
     - 3,587
     - 2,057 of 95,072
   * - with the bound
     - 2 (20)
     - 0
     - 3,549
     - 2,059 of 95,072

The rows are draws 11000 to 11399 at LANES = 8. The row without the bound was run as ``make stress FIRST=11000 COUNT=400 LANES=8`` on the model before the bound, which is the model of ``python3 dv/model/track_guard.py --no-step-bound --trend none``, and the row with it as ``python3 dv/model/track_guard.py --first 11000 --count 400 --trend none``, both before the held trend of the lds_pll chapter. The wrong segments are those of draws 11065 (QPSK, an insertion, one segment) and 11077 (Trend after a restart in the lds_pll chapter) in both rows. The bound dropped 38 windows, every one of them in a draw with a framing jump, a foreign seed, a deletion, an insertion or a cut, and changed nothing else but two more segments erased in steady state in draw 11059. Over draws 11400 to 11449 (``--first 11400 --count 50``, with and without ``--no-step-bound``) the bound drops 5 of 438 tracking windows and changes draw 11405 alone, from 18 wrong segments and 31 segments erased in steady state to none of either.

Kept word
~~~~~~~~~

K is set by every applied tracking update at SHIFT of 1 or more whose agreement check does not fail and whose superframe had no missed head, and that update also copies the SEED of the superframe that ends. A missed head is a valid beat with ``sb_first`` and ``sb_miss`` from the boundary beat that starts the superframe up to the beat before the boundary that ends it. The same tracking update of a superframe with a missed head leaves K and the copy as they were. Every other applied update clears K, except an acquisition that keeps the word, and so does every boundary that ends a tracked superframe without an applied update (FOE.TRACK = 0, a copy without heads, or a window dropped by the step bound). S_MAX consecutive cycles without a valid beat on ``fsync_foe_nat`` also clear K. A hit leaves K and the copy unchanged. While K is set, w is therefore the word of the last tracked update of a superframe without a missed head, moved by the tracked updates after it, each of whose superframes had a missed head. An acquisition keeps the word when all of the following hold:

- the superframe that ends is QPSK,
- the copy holds far products and fails the acquisition gate (``J >= 1`` and ``H G < P^2``), so this acquisition clears R and the rule above would give the unrefined m,
- K is set and the copied SEED equals the SEED of the superframe that ends,
- ``|m - w| < 24576`` (1.2 GHz), with the difference taken on 21 bits.

A kept acquisition is an applied update like any other acquisition. It is not checked, and it clears ``out_of_range``, because the unchanged w is not limited again even when it lies at -40960 or 40960. Its ``foe_pll_correction`` and ``foe_pll_window`` are 0, so the lanes of the first superframe after the lock start from the word that de-rotates the next one. The decision is made in the cycle that selects the target and adds no cycle. It reads K within 37 cycles of the close beat, so a gap that starts at or after the close beat clears K only after the decision.

Only a window with far products can keep the word, and an acquisition that does not keep clears K. The rule therefore acts only when the hit comes after the close beat of its superframe and before the boundary, so that no copy is made between the hit and the start of the first superframe after the lock and the first acquisition after the hit is the one at the end of that superframe. At LANES = 8 the hit of every switch of lds_fsync meets this (see the switch above). The hit of a lock after a hunt never meets it, because that hit comes with beat 3B + 12 of the hunted superframe (lds_fsync chapter), before its last close beat at every S and LANES. A hit before the close beat, which includes every lock after a hunt and nearly every switch at LANES = 128, falls in a superframe that is not tracked, so the acquisition at the end of that superframe has no far products and clears K.

The first tracked superframe without an update clears K, so with FOE.TRACK cleared no word is kept after the end of the first superframe that has it cleared. A gap of S_MAX cycles lasts as long as a superframe of S_MAX beats at full rate, in which the carrier is not tracked, so it clears K like a tracked superframe without an update. A gap between the close beat and the boundary of a tracked superframe clears K before that boundary, and the update at the boundary, whose window ended before the gap, sets it again. lds_fsync sends no valid beat from the drop of a framing to the hit of the next, so that interval counts toward the S_MAX cycles, and where it reaches S_MAX the hit finds K clear and clears D. K is cleared at the end of the cycle in which the idle count reaches S_MAX, and a hit in that cycle still sees K set, so the hit also tests the idle count before it sets D. After an insertion or a deletion early in a superframe the tracked window holds data in place of the later heads, which then miss, and its m can be far off. Such an update moves w by at most 2^-SHIFT of the error of that m, and a word kept after it carries that step, but the update does not make w a tracked word, so K is set only when it was set before. Clearing K there instead would drop the keep after nearly every insertion and deletion, whose tracked superframe holds the missed heads after the event. Over draws 1000 to 1082 of the recovery stress that variant kept no word where the rule above keeps eight, and draw 1021 came late again (843.9 beats against 768). Heads missed by noise (3.9e-3 per head in QPSK at the acceptance SNR under the impairment set, lds_fsync chapter) leave K unchanged in about 3 % of the tracked superframes at LANES = 8.

After n tracked updates the tracked word keeps ``(1 - 2^-SHIFT)^n`` of the error of the word acquired at the lock, 60 % after eight updates at SHIFT = 4, plus the noise of about ``2^(SHIFT+1) - 1`` windows. At SHIFT = 0 the tracked word is the word of the last window, whose head count is that of one superframe, and keeping it would gain nothing over m, so a tracking update at SHIFT = 0 clears K.

At LANES = 8 a relock in QPSK acquires from the seven or eight heads of one superframe (see the switch above), and an m of seven heads has about 5,900 words rms of noise (sqrt(11 / 7) times the eleven-head figure of the Reacquisition at LANES = 8 section), against a pull-in of about 6,000 to 8,000 words. Refinement cannot mend this. The acquisition gate needs 13, 52 and 205 heads at P = 32, 64 and 128, and at P = 128 no tracking update is refined. A framing slip, an insertion or a deletion leaves the carrier where it was, while the tracked word has averaged every window since the lock. With e_w the error of the tracked word and e_m that of m, the word after the relock is therefore the tracked word, within ``|e_w|`` of the carrier, whenever the carrier has not moved and ``|e_m - e_w| < 24576``. For ``|e_w|`` up to 1,000 words this holds for errors of m up to about four times its rms noise. Where the bound is exceeded, m is at least ``24576 - |e_w|`` words off and takes over as before. Note that the tracked word carries the error of the word acquired at the lock, which each tracked update reduces by 2^-SHIFT, so soon after a lock e_w can be several thousand words, and the kept word is then no better than m on average.

The rule is limited to QPSK, where the lane lock detector erases the segments of lanes that do not track. In 16-QAM at P = 32 and 64 and in 64-QAM the detector is off, and a word that is far off can leave segments wrong without erasure. A carrier that moves at a relock with an unchanged SEED, such as a switch to another transmitter of the same SEED, cannot be told from the noise of m unless it moves by more than about 24,576 words plus or minus the error of m. The acquisition then keeps the old word, the lanes of the first superframe after the lock start off by the move, and the lock detector erases their segments, which marks them lost. They restart in the next superframe from the target of the carried window (Carried acquisition window), and tracking moves w by 2^-SHIFT of the distance per update. A move at a change of SEED is acquired from m as before, because the copy of SEED no longer matches. With ``|e_w|`` small and m at its rms noise of 5,900 words, a move of d words is kept with a probability of about Phi((24576 - d) / 5900), which is above 99 % for 0.4 GHz (8,192 words), about 76 % for 1 GHz (20,480 words) and about 50 % for 1.2 GHz. These figures follow from the noise figure above and were not measured. ``top_directed8/insert_move_qpsk`` moves the carrier by 1 GHz at the insertion of ``stress_insert_qpsk``. The acquisition after the switch keeps 7,107 where m is 15,688 and the carrier lies at 26,624, so both lie beyond the pull-in. The carried window of the next update holds 15 heads, its m is 24,009, and the first superframe with data enters 601 beats after the end of the insertion against 768, with or without the keep. Before the carried window it entered 857 beats after the insertion.

The stress runs at SHIFT = 4 with FOE.TRACK set, where the rules on SHIFT = 0 and on a tracked superframe without an update do not act, and the figures below were measured before those rules. Over the 101 QPSK draws among draws 1000 to 1299 of the recovery stress at LANES = 8 (``python3 dv/model/recovery_stress.py --first N --count 1``), 17 acquisitions kept the word, one in each of 17 draws. The late reacquisitions of draws 1021 (843.9 beats after a deletion against 768) and 1079 (1,631.1 beats after a framing jump against 1,536) come on time (587.9 and 1,119.1 beats), and no other verdict of the 300 draws changes. Against the carrier read from the far angle of each window, m lay 8,568 to 15,336 words off in five of the 17 keeps, where the kept word lay within 2,900 words. In six keeps the kept word lay further off than m, by up to 5,704 words against 1,705 (draw 1270, a tracked word two updates after a lock), without a change of verdict. Draw 10501, the draw of ``top_directed8/stress_insert_qpsk``, kept 6,726 words where m is -2,709, and its first superframe with data entered 601.75 beats after the insertion, against 857.75 before. With the carried window and the rules on gaps and missed heads, the 101 draws that carry QPSK keep in the same 17 acquisitions, draw 10501 keeps 6,986 words and brings data after the same 601.75 beats, and no verdict changes (Carried acquisition window).

Carried acquisition window
~~~~~~~~~~~~~~~~~~~~~~~~~~

In QPSK the window of the last acquisition of a lock is carried into the first tracking update after it (see Window), so that update sums the heads of two superframes: 15 or 16 at LANES = 8 after a switch of lds_fsync, 19 or 20 after the second word of a first lock, and up to 366 at LANES = 128. The heads between the close point of the acquisition and its boundary are part of it. Its coarse angle steps c and its target steps w by 2^-SHIFT as in every tracking update. Nothing else of the rules changes, and the update needs no cycle more.

The target of that update is the restart point of every lost lane of the second superframe after the lock (``win``, lds_pll chapter), which is the first superframe with data. A lane is lost there when the word that started the first superframe after the lock lay beyond its pull-in, which at LANES = 8 in QPSK happens when the seven-head m or the kept word is far off, or when the carrier moved at the relock. The target of a single window would carry the noise of seven heads again, while the carried target has about sqrt(7 / 15) of it (about 4,000 words rms after a switch, derived from the figure above, and 3,183 words rms measured over the QPSK acquisitions of the stress below). The lanes of that superframe either track from their own seeds or restart from the carried target, and its data comes within the three superframes of the reacquisition bound when the carried target lies within their pull-in. The update is a tracking update, so the step bound applies to it. When the bound drops its window, ``foe_pll_window`` is 0, and the lost lanes restart from the word that de-rotates the superframe, which after a keep is the kept word.

16-QAM and 64-QAM windows are not carried. Without a carried window the target of their first tracking update after an acquisition lay 1,973 and 1,217 words rms from the offset over draws 1000 to 1299 of the recovery stress, well inside the pull-in, and with one it fell to 1,387 and 962 words, with no verdict changed, while every later word took another path. In ``top_directed8/stress_drift_64qam`` that path kept the lane of X from departing, so the case no longer showed the fault of the departure check of the lds_pll chapter.

The bit-accurate model at LANES = 8 gives the following times from the event to the first superframe with data, against a limit of 768 beats (``directed.recovery_report`` of ``dv/model/directed.py`` and ``python3 dv/model/recovery_stress.py --first N --count 1``, with ``foe.keeps`` replaced by a function that returns false for the rows with the keep disabled).

.. list-table::
   :header-rows: 1

   * - Case
     - Without the carried window
     - With it
   * - ``top_directed8/insert_move_qpsk``, kept word
     - 857 beats
     - 601 beats
   * - ``top_directed8/insert_move_qpsk``, keep disabled
     - 857 beats
     - 601 beats
   * - draw 10501 (``stress_insert_qpsk``), keep disabled
     - 857.75 beats
     - 601.75 beats
   * - draw 1021, keep disabled
     - 843.9 beats
     - 843.9 beats

Draw 1021 stays late without the keep, because both its acquisition m and the carried m lie more than 11,000 words off, and it reaches data in time only with the kept word.

Over the 101 draws among draws 1000 to 1299 of the recovery stress at LANES = 8 that carry QPSK (``python3 dv/model/recovery_stress.py --check --lanes 8 --first N --count C``), 143 first tracking updates after an acquisition carried its window. Their targets lay 3,183 words rms from the 300 MHz offset of the stress (the tone counted as error), and 2 of them beyond 8,192 words, against 5,321 words rms and 15 beyond 8,192 for the same updates without the carried window. No verdict and no recovery time of those draws changed, and the same 17 acquisitions kept the word. The segments erased in steady state went from 1,154 to 1,188 of 27,840, with eight draws changing by -12 to +25 segments, because every later word takes another path. The draws of the other formats are not changed by the rule.

Unrefined word at P = 128
~~~~~~~~~~~~~~~~~~~~~~~~~

At LANES = 8 with P = 128 no window of one superframe passes the acquisition gate, so a relock acquires the unrefined m of seven heads at S = 256 or eight at S = 512, and a first lock the unrefined second word of eleven heads. Transmitter skew mixes each head pilot with its neighbours, and because the pilot pattern repeats in every superframe this leaves m with an error that is fixed for a given SEED, S and P and is not averaged out by more heads of the same pattern. With SEED 0x7FFF, S = 256 and a skew of 0.1T the seven-head m after a framing jump lay 1,631 words above the carrier on average in 64-QAM (997 words standard deviation) and 1,686 words in 16-QAM, 3,399 words above it in 64-QAM at 0.2T and 42 words below it in 64-QAM without skew. At S = 512 the eight-head m lay 666 words above it, and in 64-QAM at 0.1T the eleven-head second word lay 1,295 words above it on average after a first lock and 1,011 words after a jump that was hunted again. The 64-QAM lanes pull in from about 35 MHz (720 words). Where m lies beyond that, the lanes stay lost, their output is erased by the departure, slip and pilot rules (and by the lock detector in 16-QAM), and data comes only when tracking has moved the word. At S = 256 that is later than the reacquisition bound of the interface chapter in part of the relocks (table below). No wrong segment results, because the lanes that do not pull in are erased. Tracking cannot refine at P = 128 either (see the gates above), so the word approaches the carrier by 2^-SHIFT of the distance per superframe.

The table gives framing jumps and first locks of the recovery stress at LANES = 8 with the format, S and P fixed, on draws 0 to N - 1 (``python3 dv/model/relock_rate.py --fmt FMT --s S --count N``, with ``--set '{"skew": X}'`` for another skew and ``--first-lock`` for a first lock without an event). The jump comes in the fourth superframe, and the impairment set of the stress has a skew of 0.1T. A jump counts as late when its first superframe with data enters 3 S input beats or more after the jump, and a first lock when it enters 3 S input beats or more after the first input beat. A segment counts as wrong when more than a quarter of its bits are wrong without erasure. No run of the table left a segment wrong or a moved slot unerased.

.. list-table::
   :header-rows: 1

   * - Event
     - Format, S, skew
     - Draws
     - Late
   * - Framing jump
     - 64-QAM, 256, 0.1T
     - 120
     - 23
   * - Framing jump
     - 16-QAM, 256, 0.1T
     - 120
     - 13
   * - Framing jump
     - QPSK, 256, 0.1T
     - 60
     - 6
   * - Framing jump
     - 64-QAM, 512, 0.1T
     - 40
     - 0
   * - Framing jump
     - 16-QAM, 512, 0.1T
     - 40
     - 0
   * - Framing jump
     - 64-QAM, 256, no skew
     - 40
     - 0
   * - Framing jump
     - 64-QAM, 256, 0.15T
     - 120
     - 75
   * - Framing jump
     - 16-QAM, 256, 0.15T
     - 120
     - 41
   * - Framing jump
     - 64-QAM, 256, 0.2T
     - 120
     - 105
   * - Framing jump
     - 16-QAM, 256, 0.2T
     - 120
     - 60
   * - Framing jump, carrier move of -3,000 words (``--move -3000``)
     - 64-QAM, 256, 0.2T
     - 120
     - 108
   * - Framing jump, carrier move of -5,000 words (``--move -5000``)
     - 64-QAM, 256, 0.2T
     - 120
     - 107
   * - First lock
     - 64-QAM, 256, 0.1T
     - 60
     - 1
   * - First lock
     - 16-QAM, 256, 0.1T
     - 40
     - 3
   * - First lock
     - QPSK, 256, 0.1T
     - 40
     - 4

In 64-QAM at 0.1T the late jumps acquired words 2,053 to 4,036 words above the carrier, while the jumps in time acquired words at most 2,880 words off, 8 of them more than 2,000 words off. In 16-QAM the late words lay 2,047 to 6,093 words off, and words up to 5,438 words off still came in time. In QPSK the kept word of the Kept word section applies after a jump, and the late QPSK draws are the tail of the Reacquisition at LANES = 8 section. A 64-QAM or 16-QAM relock that takes a refined word there would need a reference other than m, and the tracked word of the old lock carries the same kind of skew error. A rule that refined m around that word was built and withdrawn, because at a skew of 0.2T with a carrier move at a relock with the same SEED both words lay on the alias above the carrier and the refined word started the lanes one alias off, with segments left wrong without erasure (``top_directed8/jump_move_64qam``, design review RA1). A coarse sum balanced against skew as it is against imbalance would remove the cause, and has not been designed. The lateness is listed in the known issues.

Agreement check
~~~~~~~~~~~~~~~

A refined word lies a whole alias (2^20/P words) away from the carrier when its reference lies beyond the alias limit of 2^19/P words. Where the reference is the estimate of one window, the update checks the alias interval before it uses the word. This is the case in every acquisition with R set, where the reference is m, and in every tracking update with SHIFT = 0 and a refined target, where c equals the coarse angle A_c of the window. With SHIFT of 1 or more, c averages several windows and no check is made, and a window whose coarse angle lies far from c is dropped by the step bound instead (see Step bound).

The check refines both estimates of the window, m and A_c, with the far angle F of the window. When V is set it also refines the second word v2 (see Word updates). After a tracked update v2 is the current word w, which de-rotated the superframe that ends. After a failed check it is the refined m of the failed update. The first word of a lock has no far products and holds the coarse error of some of the same heads, so it never takes part. A hit clears V because the word of the old lock may follow another carrier. After a transmitter switch with a new SEED the carrier can move by 8,192 to 24,576 words at P = 64, and refine(w) of the old word then lies exactly one alias off and would confirm an aliased A_c. The update takes

- refine(m) when refine(A_c) gives the same word,
- else refine(m) when m lies in the inner half of its alias interval, that is, when ``wrap(F - (m << log2 P), 20)``, the quantity that refine(m) rounds, lies in [-2^18, 2^18),
- else refine(m) when refine(v2) gives the same word,
- else refine(A_c) when refine(v2) gives the same word,
- else, in an acquisition with V clear, D set and the copy of SEED of D equal to the SEED of the superframe that ends, refine(m) when refine(v3) gives the same word and v3 lies in the inner half of its own interval (``wrap(F - (v3 << log2 P), 20)`` in [-2^18, 2^18)),
- else refine(m) when E is set.

In every other case the check fails. In tracking with SHIFT = 0 the first case gives the refined target of the rule without the check.

The bound of half the alias limit (2^18/P words) comes from the noise of one window. A correct m lies near the middle of its alias interval, while an m whose error exceeds the limit by less than half of it, which covers nearly every aliased m, lies in the outer half of the neighbouring interval. The inner half is trusted alone and the outer half needs a second word. m is tested rather than A_c because A_c carries the skew error of the coarse sum, about 3,800 words on average at a skew of 0.2T at LANES = 8, which takes it past one and a half limits often enough to matter. An aliased word therefore passes only when m is off by more than one and a half limits (12,288 words at P = 64), when a second word lies on the same alias as m, or when A_c and v2 lie on the same wrong alias. In tracking v2 is the word of the previous update. After a switch of lds_fsync V is clear, so the acquisition of the new framing relies on m, A_c and v3.

The word v3 serves the acquisition after a relock, where V is clear and the window holds seven to eleven heads at LANES = 8. It is the refined tracked word of the old lock under the conditions of the kept word (K set and the same SEED). A deletion, an insertion or a framing slip moves the framing and leaves the carrier where it was, so v3 then lies within the bias of a refined word of the carrier and decides for refine(m) where m lies in the outer half of its interval. The first acquisition after a hit that comes before the close beat has no far products and leaves D set, so v3 still reaches the acquisition at the end of the first superframe after the lock. A carrier that moves at a relock with the same SEED (design review KW4) leaves v3 off by the move, and two limits keep such a v3 from passing a wrong alias. It never confirms A_c, whose error after a relock is often beyond the alias limit, and it votes only from the inner half of its own interval, which rejects it after every move that does not lie within 2^18/P words of a multiple of 2^20/P. After a move of about a whole alias (0.6 to 1.0 GHz at P = 64) v3 lies in the inner half of the neighbouring interval, and it then confirms m only where m lies on that alias too, that is where m is aliased and the check would fail without v3. Its rate is given below.

An update whose check fails

- takes m as its target in place of a refined word, so that w = clamp(m), with c, R and the age set as its rule gives them,
- sets ``first_after_lock`` in ``foe_xin_hdr`` for the superframe that starts at its boundary, when the boundary beat carries sof,
- makes an acquisition pending again.

The flagged superframe is handled as the first superframe after a lock. It is erased whole at the output (lds_demap chapter), the input transposer hands the flag on past a drop, and its PLL lanes start from ``256 corr`` (lds_pll chapter). The window of the failed update is carried over when the flagged superframe has the S and P of the one that ended and the copy held fewer than 2 LANES heads, so the acquisition at the end of the flagged superframe sums the heads of both superframes (19 at LANES = 8 after a second word of eleven heads and 15 after a switch window of seven, at S = 256). It is checked in turn, with the refined m of the failed update as v2 and with E set, so it does not fail. Where no other case passes, it takes refine(m) of the carried window. The de-rotation word of the flagged superframe may be far off, but its lanes start from the word of the next acquisition and its output is erased. A failed check costs one superframe of output. On the word acquired at the end of the first superframe after a lock, it also delays the first superframe with data by one superframe, beyond the reacquisition bound of the interface chapter. It cannot repeat, because E stays set from the failure to the next applied update, so a failed check is followed by exactly one erased superframe unless a hit starts another lock first. Where the window is not carried (S or P changed at the boundary, or the failed copy held 2 LANES heads or more), the update after the failure still takes refine(m), then of one superframe alone. With the check of the second word of the lock forced to fail in 60 draws of 16-QAM at 17.17 dB and a skew of 0.2T (``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --runs 60 --superframes 12 --force-fail 1 --set '{"snr_db": 17.17, "skew": 0.2}'``), the next acquisition held 19 heads and passed in every draw, and none of its words was aliased. Note that the carried window contains the heads of the failed window, so its m is correlated with the m that failed. Where that m was aliased, the new m can lie in the outer half of the same wrong interval and pass on the refined m of the failed update, or with E set on no second word. The forced failures above had a correct m, so this case was not measured.

``foe_mon_stat`` pulses ``checked`` with every update that made the check, ``disagree`` when m and A_c refine to different words, and ``failed`` when the check failed, all in the cycle of ``update``. The check adds no cycle. The refinements of c, m, A_c and w run side by side in the update pipeline, and the target is selected in the cycle that selected between a refined word and m before. v3 takes the place of v2 in its refinement when V is clear, and its inner-half test, D and E enter the same selection.

The table gives the checked updates of the bit-accurate model at LANES = 8, S = 256 and P = 64 under the impairment set of the directed cases, at the acceptance SNR of each format. The rows with SHIFT = 0 run draws of twelve superframes, each with the second word of a lock (eleven heads, the acquisition) and nine tracked windows of seven heads. The switch row runs draws of 42 superframes with a framing jump of 1,178 symbols every four superframes at the reset value SHIFT = 4, so its checked updates are the second word of the lock and the windows of seven heads after each switch. A word is aliased when it differs from the word refined around the carrier offset of the case by a multiple of 2^20/P. A failure erases a superframe, and a failure whose rule without the check would have given the right word is a false trigger.

.. list-table::
   :header-rows: 1

   * - Channel
     - Checked updates (acquisitions)
     - Aliased without the check
     - m and A_c disagree
     - Failed (false triggers)
     - Aliased with the check
   * - 16-QAM, 17.17 dB, SHIFT = 0
     - 1200 (120)
     - 15
     - 16
     - 0 (0)
     - 0
   * - 16-QAM, 17.17 dB, skew 0.2T, SHIFT = 0
     - 600 (60)
     - 61
     - 64
     - 0 (0)
     - 0
   * - 64-QAM, 25.58 dB, SHIFT = 0
     - 600 (60)
     - 0
     - 0
     - 0 (0)
     - 0
   * - 16-QAM, 17.17 dB, a switch every four superframes
     - 270 (270)
     - 0
     - 1
     - 0 (0)
     - 0
   * - QPSK, 10.43 dB, SHIFT = 0
     - 0
     - 0
     - 0
     - 0 (0)
     - 0
   * - QPSK, 10.43 dB, LANES = 128, S = 512, SHIFT = 0
     - 16 (4)
     - 0
     - 0
     - 0 (0)
     - 0

Each row is ``python3 dv/model/foe_agree.py CASE --runs N --superframes K --set JSON``, with CASE ``top_dir_alias_track_16qam``, K = 12 and N = 120 for the first row and 60 for the next two, and with ``--set`` giving the SNR and, where a row says so, the format and the skew. The switch row is ``python3 dv/model/foe_agree.py foe_switch_16qam --shift 4 --runs 30 --superframes 42``, measured again after the hit was made to clear V with the same figures, and the QPSK row used N = 2. The rows at LANES = 8 were measured again with the step bound and gave the same figures, so the bound dropped none of their windows. The LANES = 128 row is ``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --lanes 128 --runs 4 --superframes 6 --set '{"fmt": "qpsk", "snr_db": 10.43, "s": 512, "stream_offset": 901}'``, whose windows of 116 to 238 heads kept m within 1,572 words rms of the offset, tone included, against the inner-half bound of 4,096 words at P = 64. Every aliased word without the check came from a tracking update at SHIFT = 0, whose reference is A_c, and the current word decided each of them. In QPSK at LANES = 8 the acquisition and tracking gates stay closed for windows of seven to eleven heads at P = 64, so no update is checked. In these runs m never lay beyond the alias limit, against 41 of 40,000 seven-head windows in the reviewer's model of AR-A (design review), so the case that AR-A describes was not met in the bit-accurate model and no false trigger was seen. The rates with the check are therefore bounded only by the run lengths: no failure, no false trigger and no aliased word in 2,686 checked updates. Over draws 1000 to 1039 of the recovery stress at LANES = 8 (``python3 dv/model/recovery_stress.py --first 1000 --count 40``, all formats, SHIFT = 4) on the model of commit 677165c, 42 updates were checked and none disagreed. The only late draw there was 1021, which the kept word of the Kept word section brings on time. On commit cd685c7 all 40 draws pass (``--check``), with no wrong segment and the latest data at 0.977 of the limit. A failed check needs m in the outer half of its interval with no second word on its alias, which at LANES = 8 happens mainly on the second word of a lock, where the current word does not take part.

The word v3 and the flag E act only where the check would fail without them. The rows above at LANES = 8 were measured again with both and give the same figures, and the LANES = 128 row was not run again. The table below gives the acquisitions without a second word below the acceptance SNR, where failures occur, with a skew of 0.2T for the second word of a lock. A failure with m on the right alias is a false trigger, and the others have an aliased m. Each acquisition is also checked again with v3 set to the carrier less a move of 1,024 to 24,576 words, in steps of 1,024 words with both signs, and the move columns count those checks. A real v3 also carries the bias of its refined windows.

.. list-table::
   :header-rows: 1

   * - Window
     - Acquisitions
     - Failed without v3 (false triggers)
     - Failed with v3 at the carrier
     - Moves below 8,192 words, failed without / with v3
     - Moves of 8,192 to 24,576 words, failed without / with v3
     - Aliased words passed on v3
   * - second word of a lock, 17.17 dB
     - 400
     - 1 (1)
     - 0
     - 14 / 7
     - 34 / 34
     - 0
   * - second word of a lock, 15 dB
     - 400
     - 4 (3)
     - 1
     - 56 / 35
     - 136 / 128
     - 8
   * - second word of a lock, 14 dB
     - 400
     - 7 (6)
     - 1
     - 98 / 56
     - 238 / 230
     - 8
   * - switch, 15 dB
     - 540
     - 2 (2)
     - 0
     - 28 / 14
     - 68 / 68
     - 0

The rows of the second word are ``python3 dv/model/foe_agree.py top_dir_alias_track_16qam --runs 400 --superframes 3 --moves --set '{"snr_db": SNR, "skew": 0.2}'`` and the switch row is ``python3 dv/model/foe_agree.py foe_switch_16qam --shift 4 --runs 60 --superframes 42 --moves --set '{"snr_db": 15}'``, whose own relocks passed the two false triggers on the real v3. With v3 at the carrier the only failures left have an aliased m, which the check must fail. Every aliased word passed on v3 comes from the one draw at each SNR whose m is aliased, at a move that puts v3 in the inner half of the same wrong interval. That needs a move of 0.6 to 1.0 GHz at a relock with the same SEED and an m that fails the check, and the run at 17.17 dB has neither such an m nor such a word. A move below the alias limit leaves v3 on the right alias.

The check after a failure held 19 heads and passed on its own in all of 460 draws with the second word forced to fail (60 at 17.17 dB with 12 superframes, 200 each at 15 and 14 dB with four, skew 0.2T, ``--force-fail 1``), so E never acted there. ``top_directed8/alias_retry`` refuses every vote of that check to make it act.

Over draws 1000 to 1299 and 10900 to 11199 of the recovery stress at LANES = 8 (``python3 dv/model/recovery_stress.py --check --lanes 8 --first N --count 150 --out FILE`` in four parts, totals by ``--summary``), 510 updates were checked, one disagreed, none failed and none passed an aliased word. The one that disagreed is the relock of draw 10985, which passes on v3 and brings data 736.125 beats after the deletion, where the check without v3 fails as a false trigger and data comes at 992.125 beats. ``top_directed8/stress_agree_16qam`` runs the same channel without the later quarter turn and counts whole input beats, which gives 1.125 beats less (design review RF11). v3 and E change nothing else in these draws, because they act only where the check would fail.

Header and tap
--------------

For a sof beat, ``foe_xin_hdr`` is ``fsync_foe_hdr`` with ``foe_delta`` set to the word of that beat minus the word of the previous valid beat, and with ``first_after_lock`` also set when the update applied at that beat failed its agreement check.

``foe_pll_correction`` (``corr`` in the lds_pll chapter) is loaded one cycle after every valid input beat with ``eof`` and held until the next one. It is the word that the rule of the Word updates section gives at the next boundary, with the latest copy, the pending acquisition and the header of the ending superframe, less the current w. It is 0 when that rule is "Otherwise" and after reset. The update of a superframe is ready by its eof beat, because the eof beat comes at least 47 cycles after the close beat and the update takes 37, so the correction of the first superframe after lock is the second acquisition word less the first. The bound checker asserts that no angle or update is in progress at an eof beat. A hit between the eof beat and the next boundary discards the update, so ``foe_delta`` of the next sof then differs from the correction. The lanes use the correction only for a superframe with ``first_after_lock`` and seed the next one from ``foe_delta`` (lds_pll chapter).

``foe_pll_window`` (``win`` in the lds_pll chapter) is loaded and held with ``foe_pll_correction``. It is the target of the same update less the current w, where the target is the word that the update moves w toward (the refined word or m in tracking, the new word in an acquisition), clamped to the range of w, so the difference fits the 18 bits of w. It is 0 whenever the correction is 0 because no rule applies. After an acquisition it equals the correction. The lanes restart a lane that lost its lock from it (lds_pll chapter).

``foe_pll_tap`` is valid one cycle after every input beat with ``sb_first``. It carries ``sof``, ``sb_first``, ``beat`` and ``sb_lfsr`` of the beat, ``head[pol][n]`` as the raw input symbols 0 to 3 of each polarization, ``phase`` = Phi_t (the phase of lane 0) and ``freq`` = w_t.

Status
------

``foe_mon_stat.word`` is the current word, ``out_of_range`` the level above, and ``update`` pulses once for every boundary at which the acquisition or the tracking rule applied. ``checked``, ``disagree`` and ``failed`` pulse with ``update`` as the Agreement check section gives. The word and out_of_range reset to 0.

Estimate error
--------------

The table gives the error of the words in the bit-accurate model against the carrier frequency of their window (offset and tone, without the laser walk), as rms / maximum in words, at S = 512. The first and second words are those of the acquisition. The tracked window is the estimate of one tracked window refined around the true word where the tracking gate passes, which is the value that tracking settles on, and m where it does not. The previous value of a column is the same window under the rule without m, in which an unrefined word is A_c. The first word has no far products and is A_c under both rules. The full transmitter set is 10 % and -8 % gain imbalance, 5 and -3 degrees of phase imbalance and a skew of 0.1T and 0.2T. The channel rows add 1 MHz linewidth and the 140 MHz tone at 35 kHz, at offsets of 0 and plus or minus 1 GHz. Seeds are SEED 32767 and further seeds from a fixed generator.

.. list-table::
   :header-rows: 1

   * - LANES, P, channel
     - Runs
     - First word
     - Second word, previous / new
     - Tracked window, previous / new
   * - 8, 64, gain imbalance only, 16-QAM, noiseless, 0 Hz
     - 8
     - 0 / 0
     - 94 / 163, 94 / 163
     - 94 / 163, 94 / 163
   * - 8, 64, full transmitter set, 16-QAM, noiseless, 0 Hz
     - 16
     - 3073 / 7923
     - 118 / 227, 118 / 227
     - 128 / 402, 128 / 402
   * - 8, 64, full transmitter set and channel, 16-QAM, 17.2 dB
     - 24
     - 4518 / 8475
     - 148 / 324, 148 / 324
     - 175 / 446, 175 / 446
   * - 8, 64, full transmitter set and channel, QPSK, 10.4 dB
     - 24
     - 9011 / 16940
     - 4405 / 10352, 1896 / 3904
     - 235 / 602, 235 / 602
   * - 8, 128, full transmitter set and channel, 16-QAM, 17.2 dB
     - 24
     - 2876 / 7520
     - 2365 / 6493, 1405 / 3219
     - 2709 / 7837, 2076 / 5721
   * - 8, 128, full transmitter set and channel, QPSK, 10.4 dB
     - 24
     - 7333 / 14753
     - 4116 / 9367, 4070 / 9121
     - 5424 / 14144, 5272 / 12624
   * - 128, 64, gain imbalance only, 16-QAM, noiseless, 0 Hz
     - 2
     - 0 / 0
     - 22 / 23, 22 / 23
     - 22 / 23, 22 / 23
   * - 128, 64, full transmitter set, 16-QAM, noiseless, 0 Hz
     - 4
     - 598 / 1080
     - 25 / 32, 25 / 32
     - 36 / 69, 36 / 69
   * - 128, 64, full transmitter set and channel, 16-QAM, 17.2 dB
     - 6
     - 909 / 1419
     - 96 / 109, 96 / 109
     - 109 / 160, 109 / 160

The whole table was measured again for m with ``dv/model/foe_bias.py --jobs 1 --superframes 8``. The rows where the rule does not act differ somewhat from the earlier table, which had been measured on an earlier state of the model. The model just before m gives the new figures for those rows with the same command (the first word at LANES = 128 with the channel, for example, is 909 / 1419 there as well). An example is ``python3 dv/model/foe_bias.py --jobs 1 --superframes 8 --lanes 8 --p 128 --seeds 4 --snr 17.2 --phase [5,-3] --skews 0.1 0.2 --linewidth 1e6 --tone 140e6 --offsets=0,1e9,-1e9`` for the fifth row. At LANES = 8 in QPSK at P = 64 the second word is not refined, because twelve heads fail the QPSK gate, and it is m. Tracking reaches the refined value there only after 32 tracked updates (SHIFT = 4). At LANES = 8 with P = 128 every tracked window is m. Where a word is refined, both rules give the same value within one run, which holds for the rows at LANES = 128 and the refined rows at LANES = 8. The gain of m depends on the pilot pattern, that is on SEED, S and P, and it is largest where the balance weights of Zc cost most. The QPSK row at P = 64 gains more than the channel of the Reacquisition at LANES = 8 section, and that channel at S = 512 gains little (next section). The seeds are few, so the maxima are sample maxima and not bounds.

Reacquisition at LANES = 8
~~~~~~~~~~~~~~~~~~~~~~~~~~

The lanes of the first superframe after lock start from ``256 corr`` (lds_pll chapter), so they start with the error of the second word. Every later seed keeps a lane's error until its loop pulls it in, whatever the FOE word does after that. A QPSK lane at 10.43 dB pulls in within the first superframe from about 6000 words, over several superframes from about 10000 words, and not at all from 15000 words. With the second word forced E words above the carrier (``python3 dv/model/foe_acquire.py --runs 4 --force E``), the later superframes of four draws are 2.6 % erased with no wrong segment at E = 6000, 14 % erased with one wrong segment at E = 10000, and 73 % erased with 204 wrong segments at E = 15000. A lane that does not pull in loses its data, and when its error is near a multiple of 2^20 / P words the pilots, which lie P symbols apart, see little of it, so part of the lost segments pass the pilot checks. The second word at LANES = 8 therefore has to lie within about 8000 words.

The channel of ``top_directed8/stress_lock_qpsk`` (QPSK at 10.43 dB, S = 256, P = 64, the impairment set of the directed cases, eleven heads in the second window) gives over its draws:

.. list-table::
   :header-rows: 1

   * - Second word
     - Draws
     - Error, rms / max (words)
     - Draws beyond 8192 words
     - Erased share after the first superframe, mean / max
     - Draws with more than 10 % erased
     - Draws (segments) wrong without erasure
   * - A_c (previous rule)
     - 40
     - 6283 / 12441
     - 9
     - 5.5 % / 34.7 %
     - 7
     - 2 (3)
   * - m (this rule)
     - 40
     - 4290 / 11595
     - 2
     - 3.2 % / 25.1 %
     - 1
     - 1 (2)
   * - A_c, 10 % and -8 % gain imbalance
     - 40
     - 6261 / 12097
     - 9
     - 6.6 % / 44.4 %
     - 8
     - 3 (6)
   * - m, 10 % and -8 % gain imbalance
     - 40
     - 4247 / 11238
     - 2
     - 3.5 % / 27.2 %
     - 2
     - 0 (0)

The rows were measured with ``python3 dv/model/foe_acquire.py --runs 40`` (with ``--set '{"gain_imbalance": [0.10, -0.08]}'`` for the last two), the previous rule on the model before m was added. Over 200 draws of the second window alone (``--runs 200 --words-only``), m is 4690 words rms and 18 draws lie beyond 8192 words, against 7534 words and 59 draws for A_c and 5323 words and 21 draws for A_s / 3. The same channel at S = 512 (``--set '{"s": 512}'``), with twelve heads and another pilot pattern, gives 3920 words and 6 draws for m, 4228 words and 12 draws for A_c and 3917 words and 6 draws for A_s / 3, with a correlation of 0.90 between the errors of A_c and A_s / 3. The draws of the case itself (its own seeds) give a second word 4239 words below the carrier under m, no wrong segment, and no erasure in the seven superframes after the first and 12.5 % in the last, against 15955 words above it, 73 wrong segments and 74 to 88 % erased under the previous rule.

Note that the span sum keeps its balance weights although they cost noise. An unbalanced span sum carries the imbalance error of its mixed pairs, which is fixed for a given SEED, S and P and grows with the imbalance, and an unrefined word at LANES = 8 with P = 128 never averages it out.

The pilots of a few heads do not remove the tail. At LANES = 8 in QPSK about one second word in eleven (18 of the 200 draws above) still lies beyond 8192 words. Its lanes then pull in over several superframes, with erasures and some wrong segments without erasure, and from 15000 words they do not pull in, so the data is lost and part of it leaves wrong without erasure for as long as the lock holds. A word from seven or eight heads, such as the word after a switch of lds_fsync, has about sqrt(11 / 7) times this noise, and after a relock without a change of SEED it is mostly replaced by the tracked word (Kept word). The tail of the second word of a first lock is a known issue.

The recovery stress at LANES = 8 (``python3 dv/model/recovery_stress.py --lanes 8 --first 1000 --count 300``, all three formats) gives:

.. list-table::
   :header-rows: 1

   * - Rule
     - Draws with wrong segments without erasure (segments)
     - QPSK, 16-QAM, 64-QAM
     - Reacquisitions later than three superframes
     - Steady-state segments erased
   * - A_c (previous rule)
     - 12 (27)
     - 7, 3, 2
     - 2 (draws 1021 and 1297)
     - 2.68 %
   * - m (this rule)
     - 7 (86)
     - 7, 0, 0
     - 0
     - 2.34 %

The QPSK draws with wrong segments are not fewer, and two of them (1021 and 1079, each after a switch of lds_fsync with a second word 590 to 780 MHz off under m) carry 74 of the 86 segments. The gain is in 16-QAM and 64-QAM at P = 128, whose second words fall from 2457 and 1864 words rms to 1465 and 799 words in these draws, and in the two late QPSK reacquisitions. Among the nine late draws found earlier in the recovery stress, 1021, 1297, 1739 and 5355 are on time under m. The other five (1358, 1374, 1706, 2118 and 5678) reacquire at exactly the same time with either word, because their lock itself comes late.

Acquisition reference
~~~~~~~~~~~~~~~~~~~~~

At LANES = 8 and P = 64 a 16-QAM or 64-QAM window passes the acquisition gate with seven heads. The window after a switch of lds_fsync holds seven heads at S = 256, and the window of the second word after a first lock holds eleven. The coarse angle of such a window is sometimes more than 8,192 words off. With A_c as the reference, the refinement then lands 16,384 words (800 MHz) from the carrier. The pilots of the lanes, P symbols apart, still read the right quarter while the data between them turn, the lock detector is off in 16-QAM at P = 64, and the segments leave wrong without erasure. Tracking does not mend it soon. The reference c is back inside the alias limit after one to three tracked updates in these draws, while the word w moves by 2^-SHIFT of the distance in each update and needs about twelve updates to come back within 8,000 words.

The acquisition therefore refines around m and sets c to m. The table gives the draws of the recovery stress in which the coarse angle was beyond the alias limit, with the error of each reference against the refined word of the same window.

.. list-table::
   :header-rows: 1

   * - Draw (16-QAM, S = 256, P = 64)
     - Window
     - Heads
     - A_c error (words)
     - m error (words)
     - Wrong segments without erasure, A_c / m reference
   * - 1519
     - after a switch
     - 7
     - 8,449
     - -296
     - 18 / 0
   * - 1940
     - after a switch
     - 7
     - 9,396
     - 572
     - 39 / 0
   * - 5380
     - second word after the first lock
     - 11
     - 9,265
     - 3,095
     - 56 / 0

Each row is ``python3 dv/model/recovery_stress.py --first N --count 1 --out FILE``, whose verdict lists every FOE update with A_c, m and the word. A refined word depends on its reference only through the alias interval, so the two references give the same word wherever both lie inside it.

Over 107 draws of the recovery stress at LANES = 8 in all three formats (the three above, draws 1021, 5359, 5514, 5571 and 5790, and 99 others from 1003 to 5788), the FOE words change in those three draws only, and no other verdict changes. The wrong segments without erasure fall from 114 in four draws to one in draw 5571, where a 64-QAM lane loses its phase 26 symbols before the end of a sub-block with a correct word. Four draws (1021, 5359, 5514 and 5790) still reacquire later than three superframes. Each is QPSK with an unrefined word of seven to twelve heads that lies 12,000 to 16,000 words off, so the lanes do not pull in and the lock detector erases their data, which is the tail described in the Reacquisition at LANES = 8 section.

Verification
------------

The unit testbench (``dv/unit/fsync``) runs lds_fsync and lds_foe together at LANES = 8 and compares every output beat, every tap, every header and the final word with a NumPy reference written from this chapter and the lds_fsync chapter. The reference includes the agreement check, the kept word with its clears by a long gap and its rule on missed heads, and the carried acquisition window. Its input gaps are the gaps at lds_foe, counted from the cycle in which each aligned beat leaves lds_fsync. Its cases are listed in the lds_fsync chapter. The edge cases carry 2 GHz of offset and the 140 MHz tone with a period of 65,536 symbols and an amplitude of 6.27 MHz, which gives the steepest frequency slope of the real tone (140 MHz at 35 kHz). Lock is kept over the whole tone period, and the final word must be within 1500 of the true offset.

.. list-table::
   :header-rows: 1

   * - Case
     - Final word
     - True offset (words)
   * - ``edge_plus``
     - 40819
     - 40922
   * - ``edge_minus``
     - -40816
     - -40741
   * - ``clamp`` (2.6 GHz)
     - 40960, out of range
     - 53248

The estimate rules are checked on the bit-accurate model by ``dv/model/tests/test_bitacc_foe.py``:

- With transmitter gain and phase imbalance alone, noiseless and at 0 Hz, the coarse word and the span angle A_s are exactly 0 at several SEED values and both LANES, while the unbalanced sum of the same windows is off by up to 4917 words (SEED 24826, LANES = 8).
- The refined word under the same imbalance stays within the bound of the far-pair bias, and under the full transmitter set a tracked window is within 400 words where its coarse angle is more than 1000 words off.
- refine() holds over the half-open alias interval of every P and selects the neighbouring alias just outside it, and the gates pass at the head counts of the table above.
- A worked window (one head, both parities, a far pilot) matches sums computed by hand, span sums included, and random windows match an independent sum in complex arithmetic.
- The mixed word rounds half up: A_c = 1000 with A_s = 3010 gives m = 1003, and A_c = -1001 with A_s = -3000 gives m = -1000. An unrefined acquisition takes m when J >= 1 and A_c when J = 0, and an unrefined tracking step moves w toward m.
- On the channel of ``top_directed8/stress_lock_qpsk`` at LANES = 8, the second word over 40 draws has less than 0.8 times the rms error of A_c of the same windows.
- The first window after a hit has no far products (LANES = 128), the far pilot on the close beat is left out at LANES = 8 with P = 128, and the P = 128 acquisition gate at LANES = 8 opens with K = 13 and not with K = 12.
- Offsets of plus and minus 2.6 GHz keep w at the limit through tracking for P = 32, 64 and 128.
- In QPSK at 10.4 dB under the impairment set, the tracking refinement waits 32 updates at LANES = 8 (SHIFT = 4), no refined target is an alias, and at LANES = 128 with P = 128 and SHIFT = 0 it never opens.
- A gap of S_MAX cycles after the last tracked update before the switch of draw 10501 stops its keep, and a gap of S_MAX - 1 cycles does not. The tracking update before that switch, whose superframe holds missed heads after the insertion, leaves K set, and after a gap inside that superframe it leaves K clear, while the same gap one superframe earlier is followed by a tracking update that sets K again.
- The first tracking update after the relock of ``top_directed8/insert_move_qpsk`` holds the heads of the acquisition window and its own eight, and the case brings data within its limit.
- The step test keeps a head whose product lies exactly on atan(2), a head apart in one polarization only, a head with two products of one polarization apart and a zero head, and leaves out a head whose same product lies beyond atan(2) or is negative in both polarizations. A quarter or half step at head pilot 1, 2 or 3 is seen at 0 Hz and at both limits of the capture range, and a clean head is kept there. On the channel of ``top_directed8/head_step_imp64`` the stepped tracking window holds six heads and its target lies within 1,000 words of the target without the step, while with the head summed it lies more than 8,000 words off.
- A tracking window whose coarse angle lies 32,768 words from c is dropped and one that lies 32,767 words from it is applied, on both sides, while an acquisition is never dropped. In draw 11405 of the recovery stress (``top_directed8/stress_track_64qam``) the bound keeps c within the alias limit through a superframe with a foreign seed and no segment leaves wrong, while without it c moves more than 16,384 words above the carrier and 18 segments leave wrong.
- After the switch of draw 10501 of the recovery stress (the channel of ``top_directed8/stress_insert_qpsk``) the acquisition keeps the tracked word, while m of the same window lies more than 8,192 words off. The same window gives m when K is clear, when the copy of SEED differs, and in 16-QAM and 64-QAM. The bound on ``|m - w|`` is exact on both sides at both limits of w, and draws 10501, 1021 and 1079 reacquire within their limits.
- After the switch of draw 10373 of the recovery stress (the channel of ``top_directed8/stress_jump_64qam``) the seven-head 64-QAM acquisition is not refined, its word is m, more than 1,500 words above the carrier, no segment leaves wrong and data comes 990 beats after the jump against 768. Framing jumps 98 and 108 of ``dv/model/relock_rate.py`` in 64-QAM at a skew of 0.2T, the second with a carrier move of -3,000 words at the jump, acquire a word beyond the alias limit and leave no segment wrong and no moved slot unerased.
- The agreement check takes m from the inner half of its interval for every P, fails an outer m that no second word confirms, takes the word of A_c where a refined current word confirms it and not where the current word is unrefined, and passes two words on the same alias. On the channel of ``top_directed8/alias_track`` every checked word is within 1,000 words of the carrier, including the tracked windows whose A_c would have refined to an alias. A failure forced on the fourth checked update (by a copy of the rule in the test) takes m, sets ``first_after_lock`` of the next sof beat, leaves its refined m as the second word, and is followed by an acquisition that keeps the heads of the failed window. On the switch case of the table below no acquisition after a hit is checked with V set.
- The tracked word of the old lock confirms the word of m for every P from anywhere in the inner half of its interval, and never from the outer half or for A_c. In draw 10985 of the recovery stress it passes the acquisition after the relock with the word that the failed check would have replaced, and the same window fails with another SEED or with that word moved by a whole alias or into the outer half. Without its vote the draw is one superframe late.
- On the channel of ``top_directed8/alias_retry`` the check after a forced failure, with every vote refused, takes the word of m of its carried window of 15 heads and does not fail, and exactly two superframes carry ``first_after_lock``.

``top_directed8/alias_track`` holds a tracked coarse angle that lies 8,738 words off at SHIFT = 0. It checks every FOE word from the second of the lock against the alias limit and fails on the design without the check, whose word there lands 16,352 words off. An unforced failure is rare at the SNR of the directed channels (one second word of a lock in 400 draws at 17.17 dB in the table above), and with v3 a relock fails only where m is aliased or the carrier has moved. ``top_directed8/alias_fail`` therefore forces the check of its fourth checked window to fail, in the design from the testbench and in the model alike, and checks that the next superframe leaves blank and every later word lies within the alias limit. ``top_lanes128/foe_fail_16qam`` does the same at LANES = 128 with S = 512. ``top_directed8/alias_retry`` also refuses every vote of the next checked window, which must then pass by E, and ``top_directed8/stress_agree_16qam`` (draw 10985) passes its relock on v3 and brings data one superframe late without it. ``top_directed8/stress_jump_64qam`` (draw 10373) brings data 990 beats after its framing jump, against 768, and is listed in the known issues. In ``dv/unit/fsync`` case ``jump_unrefined`` (64-QAM, P = 128) the acquisition after the switch is not refined and takes m, and the reference checks its word.

In ``dv/unit/fsync`` case ``foreign_track`` sends a foreign seed for one 16-QAM superframe while the framing stays locked, and the reference drops exactly one tracking window there and ends within 1,000 words of the offset (3,541 words off without the bound). The acquisitions after the switches of cases ``jump_locked`` and ``jump_locked_miss`` keep the tracked word, and case ``seed_locked`` fails its reference when a tracked word of the old SEED is kept. The ``dv/unit/fsync`` cases ``jump_shift0``, ``jump_track_off``, ``jump_gap`` and ``jump_miss`` fail their reference when a word is kept at SHIFT = 0, after a tracked superframe without an update, after a gap of S_MAX cycles, or after a gap followed by a tracking update of a superframe with a missed head. Every switch and lock of ``dv/unit/fsync`` after which a tracked superframe follows runs the carried acquisition window against the reference. ``top_directed8/insert_move_qpsk`` (a carrier move at the switch) fails without the carried window, ``top_directed8/stress_insert_qpsk`` without both the carried window and the keep, and draw 1021 of the recovery stress without the keep. Case ``jump_gap_hit`` brings the hit right after exactly S_MAX idle cycles with K and V set before the gap, and ``lds_foe_chk`` fails it on a design that sets D from K and V alone. ``lds_foe_chk`` asserts that a kept acquisition leaves the word unchanged, that a gap of S_MAX cycles leaves K clear, that a hit after a gap of S_MAX cycles leaves D clear, and that a tracking update of a superframe with a missed head leaves K as it was.

Every case of ``top_directed8`` runs ``lds_foe_chk`` and compares the word of every update with the model, and three cases aim at the choice of the update. In ``foe_bound_second`` (QPSK, S = 512, P = 128, SHIFT = 0, no noise) the heads of one superframe carry 20,000 words more than the carrier up to its first close beat and 387,000 words more after it, so the first copy lies inside the step bound and the second far outside it, and no rule may apply at its boundary. In ``foe_hit_stale`` (S = 512, P = 64) a deletion makes lds_fsync switch 2 cycles after a close beat of the old framing, and the first close beat of the new framing makes a copy without heads before the first boundary, 57 cycles after the old close beat, where no rule may apply. In ``foe_hit_busy`` (S = 256, P = 32) the switch comes 11 cycles after the old close beat and the first boundary 34 cycles after it. The three cases fail on the design in which only a boundary or a hit cleared the result and a hit did not cancel the update, by a word of the first copy, a word of the old framing and an assertion of ``lds_foe_chk`` at that boundary. ``test_bitacc_foe.py`` checks on the model that the stimuli still make these copies, switches and boundaries.

The phase accumulator (``lds_foe_nco``) is proven by SymbiYosys at LANES = 4 (``dv/formal/nco``) by 6-step induction: the base phase of every beat is the phase of the previous beat plus LANES words modulo 2^20, a hit restarts it at 0, lane i is i words past the base, and the word changes only where an update is applied. ``lds_foe_chk`` asserts the same properties in simulation, together with the range of the word, the window counts, the fixed delay from the copy to the result, the update budget, and that ``disagree`` and ``failed`` pulse only with an update that made the agreement check.
