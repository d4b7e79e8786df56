lds_iqest
=========

lds_iqest estimates the 2x2 real matrix C of each polarization by LMS from one decimated PLL lane sample per clock, and supplies C to every lane of lds_pll. It sits inside lds_pll. Its current C, update pulses and saturation pulses leave lds_pll as ``iq_mon_stat``.

The PLL slicer cannot see a rotation of C, because replacing C by C R(a) and the lane phase by theta + a leaves z unchanged. The estimator therefore keeps the off-diagonal elements moving together. c01 and c10 are updated with the mean of their two gradients, so a symmetric C stays symmetric and the rotation part is left to the PLL.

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
   * - ``pll_iq_start``
     - in
     - logic
     - A symbol with j mod 16 = 0 is on ``xin_pll_ctl``.
   * - ``pll_iq_j``
     - in
     - [SYM_W-1:0]
     - Lane index j of that symbol.
   * - ``pll_iq_cfg``
     - in
     - cfg_t
     - Configuration of the superframe of that symbol.
   * - ``pll_iq_sample``
     - in
     - lds_pll_pkg::iq_sample_t [POLS-1:0]
     - Decimated loop output z and decision levels (a, b) per polarization, with the lane index and configuration.
   * - ``iq_pll_c``
     - out
     - cmat_t [CONTROL_COPIES-1:0][POLS-1:0]
     - C of each polarization, used by the lanes from the next cycle, one copy per group of 8 lanes of lds_pll. Each copy is a register of its own with the next value and enable of C, so every copy equals ``iq_mon_stat.c``.
   * - ``iq_mon_stat``
     - out
     - iq_stat_t
     - Current C, one-cycle ``update`` and ``sat`` pulses.

Gradient
--------

For symbol j of a superframe the sample of polarization P is taken from lane j mod LANES. With its loop output z and its decision d = 2^g (a, b) (the slicer of the lds_pll chapter),

- ``e_I = d_I - z_I`` and ``e_Q = d_Q - z_Q`` (13 bits),
- ``y_I = a 2^(g + 5)`` and ``y_Q = b 2^(g + 5)``,

so y is the decision with 5 fraction bits. The gradient of the sample is G = e y^T, that is ``G00 = e_I y_I``, ``G01 = e_I y_Q``, ``G10 = e_Q y_I`` and ``G11 = e_Q y_Q``. Because a and b are odd and at most 7 in magnitude, each product is e times a small constant and a shift.

The regressor is the decision and not the de-rotated input. With the input as regressor the update settles at the minimum mean-square C, which is the inverse of W scaled by SNR / (1 + SNR) and loses about 2% of the gain of 16-QAM at 16.5 dB. With the decision the update settles where the error is uncorrelated with the symbols, which is the inverse of W itself when decisions are right. The model test ``test_c_is_not_shrunk_by_noise`` checks that the mean diagonal stays within 0.4% of the identity in 16-QAM at 16.5 dB, where the input regressor gives 0.980.

Update blocks
-------------

Lane clocks are grouped into blocks of 16 consecutive symbols, j = 16 b to 16 b + 15 of a superframe, and blocks are numbered n = 0, 1, 2 and so on over the whole lane stream since reset. Because S is a multiple of 16, no block straddles two superframes. The step of block n is

- ``D00 = rnd(sum G00, MU + 4)``, ``D11 = rnd(sum G11, MU + 4)``,
- ``D01 = D10 = rnd(sum G01 + sum G10, MU + 5)``,

with the sums over the 16 samples of the block and MU the ``iq_mu`` field of its superframe. A block of a superframe whose ``iq_freeze`` bit of P is set yields no step.

At the start of block n, that is with its first symbol on ``xin_pll_ctl``, C of polarization P changes as follows, and the lanes use the new C from that symbol on:

.. list-table::
   :header-rows: 1

   * - Condition, in order
     - C
   * - block n is block 0 of a superframe carrying ``iq_load``
     - ``iq_c`` of P from that superframe's configuration
   * - block n is block 1 of a superframe carrying ``iq_load``
     - unchanged
   * - the superframe of block n has ``iq_freeze`` of P set
     - unchanged
   * - block n - 2 yielded a step
     - ``c = sat(c + D, 16)`` for c00 and c11. The same for c01 and c10, unless c00 or c11 saturates in this update, in which case c01 and c10 are unchanged.
   * - otherwise
     - unchanged

The step of block n - 2 is therefore applied two blocks later, whether or not the lanes paused in between, and a step is never applied across a load. A superframe carries ``iq_load`` also when the request was moved to it past a dropped or abandoned superframe (lds_xpose_in chapter), and it always loads its own ``iq_c``. An element saturates in an update when c + D lies outside -32768 to 32767 before the clip. It is then clipped to the nearer limit and never wraps. A step of 0 at a limit, or a step that lands exactly on a limit, is not a saturation. The section on saturation below gives the reason for the held off-diagonal terms. After reset C is the identity (0x4000, 0, 0, 0x4000) for both polarizations, and the first two blocks change nothing. C persists across superframes, loss of lock and mode changes.

Convergence range
-----------------

The table gives the distance of C from the symmetric factor of the inverse of the effective W (Frobenius norm, relative) when C starts from the identity. The channel is the impaired 16-QAM case (skew 0.1T, 1 MHz linewidth, the 140 MHz tone, 300 MHz offset) at 22 dB with the same imbalance on both polarizations, 12 superframes of 128 x 512 symbols, the tone's steepest slope in superframe 6, and the acceptance settings (PLL.KP = 5, PLL.KI = 11, PLL.JOINT set, BPS.NARROW set, B = 32, M = 48, IQ.MU = 8). The figures come from ``python3 dv/model/iq_range.py``, which runs the floating-point model.

.. list-table::
   :header-rows: 1

   * - eps_g, phi_e
     - After 2^18 symbols, X and Y
     - After 12 superframes, X and Y
     - Erased in the last superframe
   * - 0.15, 15 degrees
     - 0.8%, 0.8%
     - 0.3%, 0.4%
     - 0
   * - 0.15, 20 degrees
     - 1.3%, 1.2%
     - 0.3%, 0.3%
     - 0
   * - 0.2, 15 degrees
     - 1.5%, 1.2%
     - 0.8%, 0.7%
     - 0
   * - 0.2, 20 degrees
     - 2.8%, 2.0%
     - 1.2%, 0.6%
     - 0
   * - -0.2, -20 degrees
     - 2.6%, 2.8%
     - 0.4%, 0.7%
     - 0
   * - 0.25, 20 degrees
     - 9.0%, 6.9%
     - 1.7%, 1.2%
     - 0
   * - 0.25, 25 degrees
     - 24%, 20%
     - 1.9%, 1.4%
     - 0.1%
   * - 0.3, 25 degrees
     - 31%, 29%
     - 3.5%, 2.7%
     - 0.1%
   * - 0.3, 30 degrees
     - 35%, 35%
     - 8.3%, 6.6%
     - 0.7%

C therefore reaches 2% of its target within 2^18 symbols per polarization for \|eps_g\| up to 0.2 with \|phi_e\| up to 15 degrees and for \|eps_g\| up to 0.15 with \|phi_e\| up to 20 degrees. It converges from the identity for \|eps_g\| up to 0.25 with \|phi_e\| up to 25 degrees. At 0.3 it is still converging after 12 superframes. With the de-rotated input as the regressor of C and of the skew taps, and every lane seeded from the lane mean, the same settings diverge at 0.2 and 20 degrees (C 39% and 38% from its target after 12 superframes, 66% of the slots erased). Beyond the range, software loads a starting C with ``COMMIT.LOAD_C``. Only the points of the table were run, all with the imbalance of both polarizations equal.

The table measures the range against the analytical target at 22 dB. The acceptance measure of the requirements is a different one, the distance from the floating-point model's converged C at the acceptance SNR. In the ``qam16_impaired`` case at 17.17 dB (eps_g = 0.05, phi_e = 5 degrees), the bit-accurate C is 0.36% (X) and 1.16% (Y) from the floating-point model's C after 12 superframes once 2^18 symbols per polarization have passed the lanes, while the identity is 6.5% away. The model test ``test_c_reaches_the_float_model_in_2_18_symbols`` asserts the 2% limit in this case.

Saturation
----------

An input far below its level asks for a gain beyond the range of C. With the input at 0.2 of its level the lanes need a diagonal near 5, and c00 and c11 stay at 32767. The gain then still falls short by 60%, so the error of a sample is mostly 0.6 times its decision, and the off-diagonal step of a block follows the sum of a b over its 16 decisions rather than the imbalance. In QPSK that sum has a standard deviation of 4 per block, while the restoring force of the off-diagonal terms is scaled down with the input. At IQ MU 4, c01 and c10 then walk to a limit within a few superframes, C becomes rank one (all four elements at +/-2), and a quarter of the QPSK decisions in whole segments go wrong while the QPSK pilot checks still pass.

c01 and c10 are therefore held in every update in which c00 or c11 saturates. As long as each step pushes a diagonal element past its limit, the off-diagonal terms keep their value. A step that leaves both diagonal elements inside the range, including a step of 0 at the limit, updates them again, so nothing is latched and the rule needs no state of its own. A c01 or c10 that saturates is clipped like any other element and holds nothing else. Holding the whole update instead keeps the diagonal a step below its limit (1.82 at IQ MU 4). That gives the same QPSK decisions at a lower gain, and worse 16-QAM and 64-QAM decisions, because their inner thresholds move with the gain.

The table gives the segments with more than a quarter of their counted bits wrong and no erasure, summed over both polarizations and all output superframes, and the determinant of C of X at the end. The case is ``top_dir_level_qpsk`` (QPSK, S = 256, P = 64, imbalance 0.1 and 5 degrees on X, -0.08 and -3 degrees on Y, 12 superframes) with the input at 0.2 of its level. The figures come from ``python3 dv/model/low_level.py top_dir_level_qpsk --iq-mu <MU>``, which runs the bit-accurate model. The columns of the former rule, in which every element saturated on its own, were taken with the same probe before the change. Over the 24 superframes of ``top_dir_low_level_qpsk`` the former rule left 28, 14 and 70 such segments at IQ MU 4 and 15, 16 and 17 dB, and the present rule leaves none at IQ MU 4 or 8.

.. list-table::
   :header-rows: 1

   * - IQ MU, SNR
     - Former rule, wrong segments
     - Former rule, det C of X
     - Present rule, wrong segments
     - Present rule, det C of X
   * - 4, 15 dB
     - 39
     - 0.00
     - 0
     - 3.96
   * - 4, 16 dB
     - 0
     - 4.00
     - 0
     - 3.98
   * - 4, 17 dB
     - 39
     - 0.00
     - 0
     - 3.99
   * - 8, 15 dB
     - 0
     - 4.00
     - 0
     - 4.00
   * - 8, 16 dB
     - 0
     - 4.00
     - 0
     - 4.00
   * - 8, 17 dB
     - 0
     - 4.00
     - 0
     - 4.00

The block recovers as before when the level returns. In the ``top_modes8`` cases ``c_saturate`` and ``c_saturate_level`` (level restored in superframe 5) the bit-accurate model erases the same fraction of every output superframe under both rules, and its final C differs by at most 0.002 between them. The floating-point model applies the same limits and the same rule, so it no longer reaches the diagonal near 5 that an unbounded C takes at this level. The acceptance cases ask for a C near the identity, and even the largest point of the convergence-range table (0.3 and 30 degrees) asks for a diagonal of only 1.62, so the limits are not expected to act in the reference runs. The AWGN run of ``test_awgn_at_acceptance_settings`` gives the same BER with and without them, and the other BER runs of the floating-point model were not repeated.

Status
------

``iq_mon_stat.c`` is the current C. ``update`` of P pulses in the cycle after a step is applied, and ``sat`` of P pulses with it when at least one element saturated. Held off-diagonal terms therefore always come with a ``sat`` pulse. A load pulses neither.

Timing
------

The sample of symbol j reaches lds_iqest 6 cycles after the symbol was on ``xin_pll_ctl``, and the step of a block is held 10 cycles after its last symbol was there. A block holds 16 clocks without a gap, so the step of block n is always held before block n + 2 starts. Two step registers keep the step of block n - 1 while block n + 1 starts after a gap. They are selected by bit 4 of j, which is the parity of n because every superframe holds an even number of blocks.
