lds_foe
=======

lds_foe estimates the carrier frequency offset from the pilot heads of the aligned stream and turns every symbol back by the phase that the offset has accumulated. The estimate is an 18-bit frequency word w in units of 2^-20 turn per symbol, limited to the capture range of plus or minus 40960 (2 GHz at 51.2 GBd). It combines a coarse estimate from the lag-1 products of the heads, balanced so that transmitter I/Q imbalance does not bias it, with a finer one from the lag-P product of every head with the first in-body pilot of its sub-block. It changes only at superframe boundaries, and the phase of every symbol is exact modular arithmetic on 20 bits across beats and gaps.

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
     - Input header with ``foe_delta`` filled, loaded with the sof beat and held until the next one.
   * - ``foe_xin_abandon``
     - out
     - ``logic``
     - ``fsync_foe_abandon`` delayed by 7 cycles.
   * - ``foe_pll_tap``
     - out
     - ``head_tap_t``
     - Raw head of every sub-block first beat, one cycle after the beat arrives.
   * - ``foe_mon_stat``
     - out
     - ``foe_stat_t``
     - Current word, out-of-range level, update pulse.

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

where ``r_(n+1) r_n* = (x_(n+1) x_n + y_(n+1) y_n, y_(n+1) x_n - x_(n+1) y_n)``. Each polarization has three sums, and u_n is added to exactly one sum of its own polarization:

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

The far product of a polarization is ``T_((k_0 - k_F) mod 4)(r_F r_0*)``, with r_0 the pilot 0 sample of the head and r_F the far pilot sample. The far pilot is lane ``P mod LANES`` of the valid beat whose ``beat`` is the head beat plus ``P / LANES`` (the head beat itself when P < LANES), where P is that of the head beat. At LANES = 8 it is lane 0 of the fourth, eighth or sixteenth beat after the head for P = 32, 64 and 128. At LANES = 128 it is lane 32 or 64 of the head beat for P = 32 and 64, and lane 0 of the next beat for P = 128. The far products of both polarizations are added to the complex sum Zp in the beat that carries the far pilot, and J counts the heads whose far products were added. Pilot 0 and k_0, k_F of a head are held from the head beat to its far beat. A sub-block is longer than P, so at most one head is held, and the next head replaces it. A hit discards a held head, so a far product is only added to the window that holds its head.

Because a noiseless even-even or odd-odd product turns by the carrier alone for any transmitter imbalance, and Za and Zb products turn by equal and opposite errors, the coarse sum

``Zc = sum_pol ((Na + Nb + 1) Zeq + 2 Nb Za + 2 Na Zb)``

has no angle error from imbalance. The counts and sums are those of each polarization. In Zp, the pilot errors enter divided by P instead of three, which removes most of the error that transmitter skew leaves in Zc.

Window
~~~~~~

The sums Zeq, Za, Zb and Zp, the counts Na, Nb, H and J, and the held head are cleared by a beat with ``fsync_foe_hit``. The sums and counts (not the held head) are also cleared by every boundary beat (a valid beat with ``beat`` = 0) at which no acquisition is pending after the update of that beat. A boundary beat whose P differs from that of the previous valid beat also clears Zp and J, so Zp never mixes two lags. Every clear of a beat acts before that beat's own head and far products are added. An acquisition therefore sums every head from the hit to the close point of the first superframe after lock. That is fewer than 2 LANES heads when the lock is gained inside the hunted superframe, as it is at the reset value of K. With a larger K at LANES = 8 the verify crosses up to two boundaries, and the window holds up to 28 heads (K = 15, S = 512). An acquisition spans at most four superframes, so H < 4 LANES.

A close beat is a valid beat with ``beat`` = S_MAX/2 - 48 or ``beat`` = S_MAX - 48. At every close beat the sums and counts are copied, without that beat's own head and far products, and both angles of the copy are computed when it holds at least one head. The close point therefore excludes the heads of the last 48 beats of a superframe for either S, and at S = S_MAX the first copy is simply replaced by the second. At LANES = 8 with P = 128 the far pilot of the last head before the close point falls on the close beat and is left out of the copy, so there J = H - 1.

The widths below follow from H < 4 LANES. Each component of a product is at most 2^19 in magnitude, and a polarization has at most 3 H < 12 LANES lag-1 products in a window. The weighted sum of one polarization is at most 2^19 n^2 for n lag-1 products, so each component of Zc is below 2^20 (12 LANES)^2 < 2^28 LANES^2.

.. list-table::
   :header-rows: 1

   * - Item
     - Width (bits)
     - LANES = 8
     - LANES = 128
   * - Zeq, Za, Zb (each component, signed)
     - 24 + log2(LANES)
     - 27
     - 31
   * - Na, Nb (unsigned)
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
   * - Zc (each component, signed)
     - 29 + 2 log2(LANES)
     - 35
     - 43

Angles and refinement
~~~~~~~~~~~~~~~~~~~~~

The coarse angle A_c is the angle of the copied Zc (IN_W = 29 + 2 log2(LANES)), and the far angle F is the angle of the copied Zp (IN_W = 23 + log2(LANES)). Both use the arithmetic of the lds_cordic chapter with N = 20 micro-rotations and are taken as 20-bit two's complement values. A_c is in words. F is the phase turned over P symbols, modulo 2^20.

For a reference word v, on 21 bits,

``refine(v) = v + rnd(wrap(F - (v << log2 P), 20), log2 P)``,

which is the word nearest to v whose phase over P symbols is F. rnd adds half and shifts right arithmetically, and wrap keeps the low 20 bits as two's complement. refine(v) is the true word when the true word is within 2^19/P of v (16384, 8192 and 4096 words for P = 32, 64 and 128), and otherwise it is off by a multiple of 2^20/P.

Word updates
------------

lds_foe holds two 18-bit words, the coarse word c and the word w. Only w de-rotates and is reported, and both reset to 0. A hit makes an acquisition pending. A superframe is tracked when its beat 0 carried sof and no hit or abandon came after it. The format and P of an update are those of the last valid beat before the boundary beat, which belongs to the superframe that ends. FOE.TRACK and SHIFT come from the header of that superframe. At every boundary beat, with A_c, F and J from the latest copy made since the last boundary or hit:

- if an acquisition is pending and a copy with at least one head exists, ``c = clamp(A_c)``, and ``w = clamp(refine(A_c))`` when ``J G >= P^2``, else ``w = c``, with G = 80 for QPSK and G = 640 for 16-QAM and 64-QAM,
- else, if the superframe that ends was tracked, FOE.TRACK is set and a copy with at least one head exists, ``c = clamp(c + rnd(wrap(A_c - c, 21), SHIFT))`` first, then ``T = refine(c)`` with this new c when ``1024 J >= P^2``, else ``T = A_c``, and ``w = clamp(w + rnd(wrap(T - w, 21), SHIFT))``,
- else c and w are unchanged.

The gates give the smallest J for which the refined word is used:

.. list-table::
   :header-rows: 1

   * - P
     - Acquisition, QPSK
     - Acquisition, 16-QAM and 64-QAM
     - Tracking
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

The refined word is used only where the reference is safely within the alias limit. In acquisition the reference is the coarse angle of one window, whose noise falls with the number of heads and rises at low SNR, hence G. In tracking the reference is c, averaged over about 2^(SHIFT+1) windows, and its remaining error is the skew error of the coarse sum. A tracking window at LANES = 8 holds 7 or 8 heads, so at LANES = 8 with P = 128 the tracking gate never opens and w follows the coarse path. There the acquisition gate opens only for 16-QAM and 64-QAM windows of at least 26 far products, which needs K large enough for the verify to cross a boundary. When neither gate opens, w = c at every update.

An acquisition stays pending until the boundary that ends a tracked superframe, where it applies for the last time. A lock made inside the hunted superframe therefore sets the words twice: at the start of the first superframe after lock from the heads since the hit (four at LANES = 8, S = 512), and at its end from those heads together with the heads of that superframe (twelve at LANES = 8 and 238 at LANES = 128, S = 512). The first superframe after lock is erased at the output, so the first word that reaches unerased output is the second one. Tracking then follows at the rate set by SHIFT.

``clamp(v)`` limits v to -40960 to 40960. ``out_of_range`` is set by an update that limits w and cleared by an update that does not. The new words are the words of the boundary beat itself.

The update is prepared between the close beat and the boundary. From the close beat at the input to the new words being ready takes at most 33 cycles: 3 for the head pipeline, 3 to weight and add the coarse sum, 21 for the two angles computed in parallel, and 6 for the coarse update, the refinement and the update of w. A boundary arrives at least 48 cycles after its close beat, so the budget holds at full rate, and gaps only add time. The bound checker asserts that no angle or update is in progress when a boundary arrives, that Na + Nb <= 3 H for each polarization, that J <= H and that H < 4 LANES.

Header and tap
--------------

For a sof beat, ``foe_xin_hdr`` is ``fsync_foe_hdr`` with ``foe_delta`` set to the word of that beat minus the word of the previous valid beat.

``foe_pll_tap`` is valid one cycle after every input beat with ``sb_first``. It carries ``sof``, ``sb_first``, ``beat`` and ``sb_lfsr`` of the beat, ``head[pol][n]`` as the raw input symbols 0 to 3 of each polarization, ``phase`` = Phi_t (the phase of lane 0) and ``freq`` = w_t.

Status
------

``foe_mon_stat.word`` is the current word, ``out_of_range`` the level above, and ``update`` pulses once for every boundary at which an update rule applied. The word and out_of_range reset to 0.

Verification
------------

The unit testbench (``dv/unit/fsync``) runs lds_fsync and lds_foe together at LANES = 8 and compares every output beat, every tap, every header and the final word with a NumPy reference written from this chapter and the lds_fsync chapter. Its cases are listed in the lds_fsync chapter. The edge cases carry 2 GHz of offset and the 140 MHz tone with a period of 65,536 symbols and an amplitude of 6.27 MHz, which gives the steepest frequency slope of the real tone (140 MHz at 35 kHz). Lock is kept over the whole tone period, and the final word must be within 1500 of the true offset.

.. list-table::
   :header-rows: 1

   * - Case
     - Final word
     - True offset (words)
   * - ``edge_plus``
     - 40389
     - 40922
   * - ``edge_minus``
     - -40350
     - -40741
   * - ``clamp`` (2.6 GHz)
     - 40960, out of range
     - 53248

The estimate rules are checked on the bit-accurate model by ``dv/model/tests/test_bitacc_foe.py``. With transmitter gain and phase imbalance alone, noiseless and at 0 Hz, the coarse path gives exactly the word 0 at several SEED values and both LANES, while the previous unbalanced sum is off by hundreds to thousands of words in the same cases. The refinement is checked against the alias limit of every P, the gates against the table above, and a worked window against values computed by hand from this chapter.

The phase accumulator (``lds_foe_nco``) is proven by SymbiYosys at LANES = 4 (``dv/formal/nco``) by 6-step induction: the base phase of every beat is the phase of the previous beat plus LANES words modulo 2^20, a hit restarts it at 0, lane i is i words past the base, and the word changes only where an update is applied. ``lds_foe_chk`` asserts the same properties in simulation, together with the range of the word and the angle budget.
