Datapath
========

The block follows the superscalar parallel two-stage scheme of "Superscalar Parallel Carrier Phase Recovery with Transmitter I/Q Imbalance Compensation" (Garcia and Hueda), section 2. Symbols arrive in natural order, are framed and de-rotated by the coarse frequency estimate, and are transposed so that lane k carries sub-block k at one symbol per clock. In the lanes a decision-directed PLL and a blind phase search, both with the 2x2 real matrix C at their slicers, remove the carrier phase. Pilot checks then correct cycle slips, a second transposer restores natural order, two real FIRs per polarization remove transmitter skew, and the demapper produces LLRs.

::

   s_axis -> fsync -> foe -> xpose_in => pll => bps => slip => xpose_out -> skew -> demap -> m_axis
                              |          ^ |              |
                              +-> head --+ +-> iqest (C)  +-> side table
   -> natural order, LANES symbols per beat
   => lane order, lane k carries sub-block k

Each unit has a chapter under ``doc/units`` that gives its arithmetic exactly, so that a bit-accurate model can be written from it. This chapter fixes the conventions and the rules that several units share.

Conventions
-----------

- ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s >= 1, that is round half up, and ``rnd(x, 0) = x``.
- ``sat(x, w)`` clamps x to the range of a w-bit two's complement number, -2^(w-1) to 2^(w-1) - 1.
- ``round(x)`` of a real number is ``floor(x + 0.5)``.
- Phases are in turns, 2^20 per turn (PHASE_W = 20), and wrap modulo 2^20. A frequency is a phase step per symbol in the same units.
- Vectors are (I, Q). ``R(a)`` turns a vector by a: ``R(a) (x, y) = (x cos a - y sin a, x sin a + y cos a)``, and ``J = R(pi/2)`` maps (x, y) to (-y, x).
- The sine and cosine table (``lds_sincos``) takes the 10-bit index ``a = ((phi + 512) >> 10) mod 1024`` of a phase phi and returns ``cos_t = min(2047, round(2048 cos(2 pi a / 1024)))`` and ``sin_t = min(2047, round(2048 sin(2 pi a / 1024)))``, 12-bit two's complement with 11 fraction bits.
- C is four 16-bit two's complement numbers with 14 fraction bits (identity is 0x4000), row-major ``c00 c01 c10 c11``.
- p, q and every later lane value are 12-bit two's complement per component, in input least significant bits (grid unit 2^g, see the interface chapter).

Slicer
------

Every slicer of the block (PLL, BPS, skew LMS, EVM) decides each component z of a vector independently on the odd-integer grid of the superframe's format: ``d = (2 floor(z / 2^(g+1)) + 1) 2^g``, clamped to plus or minus ``(2^m - 1) 2^g``, with g the grid shift and m the bits per component (1, 2 or 3).

Frequency offset and de-rotation
--------------------------------

fsync hunts, verifies and locks on the superframe structure and forwards the aligned natural-order stream. lds_foe estimates the carrier frequency from lag-1 products of head pilots and de-rotates every symbol n of the stream by ``-phi_n``, where ``phi_n`` advances by the frequency word per symbol. The word changes only at superframe starts, and the phase is exact modular arithmetic across beats and gaps. Every superframe's header carries the change of the word made at its start (``foe_delta``).

Lane arithmetic
---------------

The PLL folds C out of its loop. For a lane input r it forms ``p = C r`` and ``q = C J r`` before the loop. Inside the loop ``C R(-theta) r = cos(theta) p - sin(theta) q``, so one loop iteration is a table look-up, four multiplies, the slicer, the phase detector and the type-II loop filter. The loop is five clocks deep: the error of symbol n first acts on symbol n + 5. The lane hands the BPS ``p' = C y`` and ``q' = C J y`` of its de-rotated output y.

Each lane starts every sub-block from the phase of its own pilot head, estimated in natural order before the superframe enters the lanes. Its integrator starts from its own integrator of the previous superframe plus the change of the lane mean from the superframe before, corrected by the FOE change at the boundary. Lane k meets sub-block k once per superframe period, so its own value is one period old and the change of the mean extrapolates it over that period. The change is only measured between superframes that follow each other in the lanes with the same S. Across a drop it is kept, and across a change of S it is halved or doubled with the period. The first superframe after a lock runs on the FOE word of the few heads before it. lds_foe prepares the corrected word before that superframe's last beat, and every integrator of the superframe starts from the difference between the two words, so its samples seed the second superframe, which runs on the corrected word. A second superframe that does not follow the first in the lanes, because one was dropped in between, also takes out that difference, which its own FOE change lacks. The change of the mean is measured again from the second and the third superframe. Until then the change over one period is taken from the slope of the lane samples of the superframe just processed, whose two halves lie half a period apart, in builds of 64 lanes or more, and is 0 in smaller builds, where the slope is mostly noise.

The BPS tests B phases ``phi_b = (2 b - B + 1) W / B`` for b = 0 to B - 1, with the half range W = pi/4 or pi/8, so the set is symmetric and every +phi has its -phi. The test vector is ``z_b = cos(phi_b) p' + sin(phi_b) q' = C R(phi_b) y``. Its quantized squared distance to the slicer decision enters a window of M symbols centered on the output symbol and clipped at the sub-block edges. The winning phase and the unwrap count m of quarter turns (range pi/4 only, restarted at every sub-block) give ``p'' = C R(phi + m pi/2) y`` and ``q'' = C J R(phi + m pi/2) y``. A further quarter turn k is then exact: turning by k maps (p'', q'') to (q'', -p''), (-p'', -q'') and (-q'', p'') for k = 1, 2 and 3.

lds_iqest estimates C per polarization by LMS from decimated PLL slicer errors, with the slicer decision as the regressor so that noise does not shrink C. It keeps C symmetric (c01 = c10). The rotation part of C cannot be seen by the slicer error, because replacing C by C R(a) and the PLL phase by theta + a changes nothing at the slicer. A free rotation would drift under a biased loop error, so both off-diagonal terms are updated with the mean of their two gradients.

Cycle slips
-----------

lds_slip checks every pilot of every lane on the BPS output and finds the quarter turn k that brings it closest to its known value, and whether even that fails. A segment runs from one pilot position that is a multiple of P (or the head) to the next. A segment whose opening and closing pilots pass with the same turn takes that turn. Every other segment is erased and keeps the previous segment's turn, so the segment in which a slip happens is flagged, a slip is corrected from the first pilot after it, and one wrong pilot turns nothing. The last segment of a sub-block has no closing pilot in its lane. It takes its opening pilot's k and is erased when that differs from the previous segment's turn, and a failed last pilot keeps the previous turn and erases the segment. A symbol shift makes the pilot positions hold data, so their turns jump from pilot to pilot. A turn change that is not confirmed by at least two later pilots and by every later pilot of the sub-block therefore erases the sub-block from the segment before it to its end, and in QPSK a single turned pilot does the same. The turns and erasures go into a side table that travels with the output buffer, and xpose_out applies them on readout. It also erases the slots next to a segment after which the turn changes, because the skew FIR would carry its wrong-quarter symbols into them. A sub-block is also erased when the head check of its own head or of the head after it misses, and for the last sub-block of a superframe that is the first head of the next superframe.

Back end
--------

After the output transposer each polarization passes two independent 7-tap baud-rate real FIRs, one on I and one on Q, adapted by sign-error LMS with the decided inputs as the regressor. Every superframe edge is a filter edge with zero padding, so no output depends on a neighbouring superframe. The demapper computes max-log LLRs on the Gray labelling of the interface chapter, scaled by the reciprocal of the noise variance, which it estimates per polarization from the pilots of the previous superframe.

Flow control
------------

Each transposer has two buffers. The lanes read an input buffer from the cycle after its last write lands, provided they have finished the previous superframe, and then run S clocks without a bubble. The lane pipeline has one fixed latency for every setting and never stalls. xpose_out reads a buffer from the cycle after the last lane write lands, for S beats. The drop rules of the interface chapter keep the lanes and the output buffers from overlapping when S or M changes.
