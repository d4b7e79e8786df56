lds_foe
=======

lds_foe estimates the carrier frequency offset from the pilot heads of the aligned stream and turns every symbol back by the phase that the offset has accumulated. The estimate is an 18-bit frequency word w in units of 2^-20 turn per symbol, limited to the capture range of plus or minus 40960 (2 GHz at 51.2 GBd). It changes only at superframe boundaries, and the phase of every symbol is exact modular arithmetic on 20 bits across beats and gaps.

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

The estimate uses the raw, not de-rotated, heads. For every valid beat with ``sb_first``, the 16 head bits are derived from ``sb_lfsr`` as in the lds_fsync chapter, and the quarter indices k_n of pilots n = 0 to 3 follow from them per polarization. With the full 10-bit head samples r_n,

``Zf = sum_(n=0..2) sum_pol T_((k_n - k_(n+1)) mod 4)(r_(n+1) r_n*)``,

where ``r_(n+1) r_n* = (x_(n+1) x_n + y_(n+1) y_n, y_(n+1) x_n - x_(n+1) y_n)`` and T is the quarter turn of the lds_fsync chapter. Zf fits in 23 bits.

A window accumulator A_acc adds Zf of every head. It is cleared by a beat with ``fsync_foe_hit``, and by every boundary beat (a valid beat with ``beat`` = 0) at which no acquisition is pending after the update of that beat, before that beat's own head is added. An acquisition therefore sums every head from the hit to the close point of the first superframe after lock. That is fewer than 2 LANES heads when the lock is gained inside the hunted superframe, as it is at the reset value of K. With a larger K at LANES = 8 the verify crosses up to two boundaries, and the sum holds up to 28 heads (K = 15, S = 512). An acquisition spans at most four superframes, so it holds fewer than 4 LANES heads of at most 2^22 each, and A_acc holds 25 + log2(LANES) bits and never overflows. The bound checker asserts the head count.

A close beat is a valid beat with ``beat`` = S_MAX/2 - 48 or ``beat`` = S_MAX - 48. At every close beat the accumulator is copied, without that beat's own head, and the angle of the copy is computed when it holds at least one head. The close point therefore excludes the heads of the last 48 beats of a superframe for either S, and at S = S_MAX the first copy is simply replaced by the second. The angle A (20 bits, taken as two's complement) is computed with the arithmetic of the lds_cordic chapter, with IN_W = 25 + log2(LANES) and N = 20 micro-rotations, one per cycle in a sequential unit.

Word updates
------------

A hit makes an acquisition pending. A superframe is tracked when its beat 0 carried sof and no hit or abandon came after it. At every boundary beat, with A from the latest copy made since the last boundary or hit:

- if an acquisition is pending and a copy with at least one head exists, ``w = clamp(A)``,
- else, if the superframe that ends was tracked, its header has FOE.TRACK set, and a copy with at least one head exists, ``w = clamp(w + rnd(A - w, SHIFT))`` with SHIFT from the same header,
- else w is unchanged.

An acquisition stays pending until the boundary that ends a tracked superframe, where it applies for the last time. A lock made inside the hunted superframe therefore sets the word twice: at the start of the first superframe after lock from the heads since the hit (four at LANES = 8, S = 512), and at its end from those heads together with the heads of that superframe (twelve at LANES = 8 and 238 at LANES = 128, S = 512). The first superframe after lock is erased at the output, so the first word that reaches unerased output is the second one. At LANES = 8 under the impairment set the second word was still 2,000 to 3,000 words (100 to 150 MHz) from the true offset in the directed cases, and the PLL integrators of the second superframe, seeded from the lanes of the erased one, must take up that error. Tracking then follows at the rate set by SHIFT.

``clamp(v)`` limits v to -40960 to 40960, and ``out_of_range`` is set by an update that limits its value and cleared by an update that does not. The difference A - w is formed on 21 bits. The new word is the word of the boundary beat itself.

The update is prepared between the close beat and the boundary. From the close beat at the input to the new word being ready takes 27 cycles (3 for the head pipeline, 21 for the angle and 3 for the update). A boundary arrives at least 48 cycles after its close beat, so the budget holds at full rate, and gaps only add time. The bound checker asserts that no angle is being computed when a boundary arrives.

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

The phase accumulator (``lds_foe_nco``) is proven by SymbiYosys at LANES = 4 (``dv/formal/nco``) by 6-step induction: the base phase of every beat is the phase of the previous beat plus LANES words modulo 2^20, a hit restarts it at 0, lane i is i words past the base, and the word changes only where an update is applied. ``lds_foe_chk`` asserts the same properties in simulation, together with the range of the word and the angle budget.
