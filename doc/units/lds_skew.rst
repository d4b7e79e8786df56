lds_skew
========

The skew equalizer removes the transmitter I/Q time skew that C cannot remove. Each polarization passes two independent 7-tap baud-rate real FIRs, one on the I rail and one on the Q rail, and every FIR is applied to all LANES slots of a beat in parallel. The four FIRs (X I, X Q, Y I, Y Q) are adapted by sign-error LMS on one slot per beat. Every superframe edge is a filter edge with zero padding, so no output depends on the timing or contents of a neighbouring superframe.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset.
   * - ``xout_skew_out``
     - in
     - ``out_t``
     - Natural-order slots with pilot and erasure flags. Gaps are allowed anywhere.
   * - ``xout_skew_hdr``
     - in
     - ``sf_hdr_t``
     - Header, valid with the sof beat.
   * - ``skew_demap_out``
     - out
     - ``out_t``
     - Equalized slots. Flags, ``beat``, ``sof`` and ``eof`` pass through unchanged.
   * - ``skew_demap_hdr``
     - out
     - ``sf_hdr_t``
     - Header of the superframe on ``skew_demap_out``, loaded with its sof beat and held until the next one.
   * - ``skew_mon_stat``
     - out
     - ``skew_stat_t``
     - Current taps and a saturation pulse per polarization.

Filter
------

Within one superframe the slots are numbered n = b LANES + i for beat b and slot i, so n runs from 0 to S LANES - 1. For one rail, x[n] is the 12-bit input component and x[n] = 0 for n outside the superframe. With the current 12-bit taps h[0] to h[6] (10 fraction bits) the output is

``y[n] = sat(rnd(h[0] x[n+3] + h[1] x[n+2] + ... + h[6] x[n-3], 10), 12)``

so h[3] is the centre tap and identity is h[3] = 1024 with the other taps zero. The sum is exact. Every slot is filtered, whatever its flags.

The filters are built from LANES/4 instances of ``lds_skew_slice``, each of which filters four consecutive slots on all four rails from a window of ten inputs per rail. lds_skew forms the taps and the issue strobe of the next cycle, and each slice registers its own copies, which reset to the reset taps. A slice therefore filters with the same taps in the same cycle as the adaptation below defines.

Adaptation
----------

Each tap is held as a 20-bit accumulator A[t] with 18 fraction bits, and the filter uses its top 12 bits, ``h[t] = floor(A[t] / 256)``. Reset sets A[3] = 1024 x 256 and every other accumulator to zero on all four rails.

The beats that leave the unit are counted in one sequence that runs on across superframes (the issue order). Beat b of a superframe adapts on slot ``s(b) = 8 (b mod (LANES/8)) + 4``, the same slot for all four rails, so the taps see every eighth slot position in turn. Its window x[n-3] to x[n+3] always lies inside the beat. LANES must therefore be a multiple of 8. For each rail of polarization pol the update is skipped when ``erase[pol][s(b)]`` is set or when the superframe carries ``skew_freeze``. Otherwise, with n the symbol index of slot s(b) and g and m the grid shift and bits per component of the superframe's format:

- d is the slicer decision of y[n] (datapath chapter);
- e = d - y[n], and sgn is +1 for e > 0, -1 for e < 0 and 0 for e = 0;
- for t = 0 to 6, v[t] is the slicer decision of the input x[n+3-t] of the same rail;
- ``delta[t] = rnd(sgn v[t] 256, MU)`` with MU = ``skew_mu`` of the superframe;
- ``A[t] = sat(A[t] + delta[t], 20)``.

The regressor is the decided input, not the input itself. With x as regressor the update settles where the sign of the error is uncorrelated with the noisy input, which pulls the centre tap below 1024 by about 1% in 16-QAM at 16.5 dB. With decisions it settles where the error sign is uncorrelated with the symbols, which forces the residual intersymbol interference to zero and leaves the gain alone. The decisions of the seven window inputs are taken on the unequalized input, so they carry the skew that the taps remove. At 0.2T, 2.4% of these component decisions are wrong in 16-QAM at 17.17 dB and 17.3% in 64-QAM at 25.58 dB (19.3% at 22.5 dB). The update converges nevertheless. In the bit-accurate model at LANES = 8 with MU = 6, after 24 superframes of 4096 symbols, the symbol error rate is 2.6e-3 in 16-QAM and 6.7e-4 in 64-QAM at those SNRs, against 2.9e-3 and 6.4e-4 with x as the regressor, and the 64-QAM taps lie within 0.025 of the 7-tap least-squares inverse. The model test ``test_skew_converges_in_64qam_at_0_2t`` checks the 64-QAM case.

Example, LANES = 8, 16-QAM (g = 5), MU = 4, reset taps: beat 0 holds I components (-70, 5, 40, -100, 34, 96, -2, 66) and Q components (20, 90, -33, 1, 30, -97, 64, 0). Slot 4 gives y = (34, 30) and d = (32, 32), so sgn is -1 on I and +1 on Q. The decisions of x[7] down to x[1] are (96, -32, 96, 32, -96, 32, 32) on I and (32, 96, -96, 32, 32, -32, 96) on Q, so delta on I is (-1536, 512, -1536, -512, 1536, -512, -512) and on Q (512, 1536, -1536, 512, 512, -512, 1536). The model test ``test_skew_update_uses_neighbour_decisions`` checks this case.

An update changes the tap used by beats at least seven places later in the issue order. The update of beat b is applied when beat b + 6 is issued, and beat b + 7 is the first one filtered with it. Updates of the last six beats of a superframe are therefore applied during the next superframe, unless that one discards them.

A polarization reports saturation (``skew_mon_stat.sat``) for one cycle when any of its 14 accumulators was clamped by an update.

Load and freeze
---------------

When the first beat of a superframe is taken and the superframe carries ``skew_freeze`` or ``skew_load``, the updates still pending from the previous superframe are discarded. These are always exactly the updates of its last six beats (S - 6 to S - 1), because the pipeline advances only when a beat is issued. With ``skew_load`` the accumulators are then set from the header, ``A = skew_taps[pol][dim][n] x 256`` for tap n of rail dim (0 for I, 1 for Q), and every beat of that superframe is filtered with the loaded taps until its own updates arrive. A superframe carries ``skew_load`` also when the request was moved to it past a dropped or abandoned superframe (lds_xpose_in chapter), and it always loads its own ``skew_taps``. A superframe with ``skew_freeze`` is filtered with the taps it found at its start and makes no update. Taps persist across superframes and across loss of lock.

Timing
------

The input is registered. A beat is issued, that is filtered, when the next beat of its superframe is taken, because slots LANES - 3 to LANES - 1 need the first three slots of the following beat. The last beat of a superframe (``eof``) is issued in the cycle after it is taken, with zero look-ahead, so it never waits for the next superframe. A beat issues three pipeline cycles before it leaves.

.. list-table::
   :header-rows: 1

   * - Input
     - Output
   * - beat b < S - 1 enters in cycle c, beat b + 1 enters in cycle c'
     - beat b leaves in cycle c' + 4
   * - beat S - 1 enters in cycle c
     - beat S - 1 leaves in cycle c + 5

At full rate every beat leaves exactly 5 cycles after it enters. The unit never stalls, and at most one beat is issued per cycle because a beat issued by look-ahead and the last beat of the previous superframe never fall in the same cycle.

The header is stored when the sof beat enters and copied to ``skew_demap_hdr`` when the sof beat leaves. S is at least 256, so the stored header is never overwritten before it is copied.

``skew_mon_stat.taps`` shows the 12-bit taps h in the layout of ``cfg_t.skew_taps`` and follows every update.

Checks
------

The bound checker ``lds_skew_chk`` asserts the superframe framing at the input and the output, the look-ahead rules and the exit of the last beat 5 cycles after it enters. ``lds_skew_lms_chk`` asserts that every regressor value of an update is an odd multiple of the grid step inside the constellation of its beat's format.
