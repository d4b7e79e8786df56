lds_bps
=======

lds_bps holds 2 x LANES blind phase search lanes, one per lane and polarization. Each lane takes the pair p' = C y and q' = C J y from its PLL lane, tests B constant phases on it, averages the distances to the slicer decisions over a window of M symbols centered on the output symbol, and turns the delayed pair by the winning phase and by the unwrap count. Every lane sees the same control word (``pll_bps_ctl``), so the window control, the bank selection and the configuration pipeline are placed once in ``lds_bps`` and broadcast to the lanes (``lds_bps_lane``). A lane runs sub-block k of every superframe, one symbol per clock, and consecutive sub-blocks of a lane may follow back to back.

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
   * - ``pll_bps_ctl``
     - in
     - lane_ctl_t
     - Lane control, common to every lane.
   * - ``pll_bps_pq``
     - in
     - lanes_pq_t
     - p' and q' per lane and polarization, valid with ``pll_bps_ctl.valid``.
   * - ``pll_bps_tag``
     - in
     - sf_tag_t
     - Superframe tag, valid from ``pll_bps_ctl.first``.
   * - ``pll_bps_next_ctl``
     - in
     - lane_ctl_t
     - The value ``pll_bps_ctl`` will have in the next cycle.
   * - ``pll_bps_next_cfg``
     - in
     - cfg_t
     - The value ``pll_bps_tag.hdr.cfg`` will have in the next cycle.
   * - ``bps_slip_ctl``
     - out
     - lane_ctl_t
     - ``pll_bps_ctl`` delayed by the lane latency.
   * - ``bps_slip_pq``
     - out
     - lanes_pq_t
     - p'' and q'' per lane and polarization.
   * - ``bps_slip_tag``
     - out
     - sf_tag_t
     - The input tag, loaded when ``bps_slip_ctl.first`` is asserted and held until the next one.
   * - ``bps_slip_angle``
     - out
     - angles_t
     - ``(k* + 128 m(j)) mod 512`` of the pair on ``bps_slip_pq``, per lane and polarization.
   * - ``bps_slip_fit``
     - out
     - fits_t
     - Misfit of the winning phase for the pair on ``bps_slip_pq``, per lane and polarization.
   * - ``bps_slip_next_ctl``
     - out
     - lane_ctl_t
     - The value ``bps_slip_ctl`` will have in the next cycle.
   * - ``bps_slip_next_cfg``
     - out
     - cfg_t
     - The value ``bps_slip_tag.hdr.cfg`` will have in the next cycle.

The configuration of a superframe (``bps_m``, ``bps_b16``, ``bps_narrow`` and ``fmt``) is taken from ``pll_bps_tag.hdr.cfg`` in the cycle of ``pll_bps_ctl.first`` and applies to every symbol of that superframe.

Test phases
-----------

Phases are counted in units of pi/256. Test phase b (b = 0 to B - 1) is ``phi_b = k_b pi/256`` with

``k_b = (2 b - B + 1) 2^h``,

where B = 16 when ``bps_b16`` is set and 32 otherwise, and h is 0 for B = 32 with ``bps_narrow`` set, 1 for B = 32 with ``bps_narrow`` clear, 1 for B = 16 with ``bps_narrow`` set and 2 for B = 16 with ``bps_narrow`` clear. This is ``phi_b = (2 b - B + 1) W / B`` with W = pi/8 (narrow) or pi/4.

The rotation coefficients are ``COS(k) = round(1024 cos(k pi/256))`` and ``SIN(k) = round(1024 sin(k pi/256))`` for k >= 0, with ``COS(-k) = COS(k)`` and ``SIN(-k) = -SIN(k)``. The 40 magnitudes that occur are:

====  ====  ===  ====  ====  ===  ====  ====  ===  ====  ====  ===
 k    COS   SIN   k    COS   SIN   k    COS   SIN   k    COS   SIN
====  ====  ===  ====  ====  ===  ====  ====  ===  ====  ====  ===
  1   1024   13   12   1013  150   23    983  285   38    915  460
  2   1024   25   13   1011  163   25    976  309   42    891  505
  3   1023   38   14   1009  175   26    972  321   44    878  526
  4   1023   50   15   1007  187   27    968  333   46    865  548
  5   1022   63   17   1002  212   28    964  345   50    837  590
  6   1021   75   18    999  224   29    960  357   52    822  610
  7   1020   88   19    996  237   30    955  369   54    807  630
  9   1018  113   20    993  249   31    951  380   58    775  669
 10   1016  125   21    990  261   34    936  415   60    759  688
 11   1015  138   22    987  273   36    926  438   62    742  706
====  ====  ===  ====  ====  ===  ====  ====  ===  ====  ====  ===

The output rotation uses these values. The test rotations use them rounded to 8 fraction bits, ``C8(k) = rnd(COS(k), 2)`` and ``S8(k) = rnd(SIN(k), 2)`` for k >= 0, with ``C8(-k) = C8(k)`` and ``S8(-k) = -S8(k)``.

Test rotation and distance
--------------------------

The tests work on a grid of 16 steps per grid unit. Each component x of p' = (p_I, p_Q) and q' = (q_I, q_Q) is first rounded to that grid and saturated to 9 bits,

``t(x) = sat(rnd(x, g - 4), 9)``,

with g the grid shift of the superframe's format, so 64-QAM keeps every bit and 16-QAM and QPSK lose one and two. Test phase b with k = k_b gives

``z_I = rnd(C8(k) t(p_I) + S8(k) t(q_I), 8)`` and ``z_Q = rnd(C8(k) t(p_Q) + S8(k) t(q_Q), 8)``,

computed without saturation (10 bits are enough). Each component is sliced as in the datapath chapter with grid shift 4 and the bits per component of the format, giving d_I and d_Q. The error magnitude is clipped,

``a_I = min(31, |z_I - d_I|)``, and likewise a_Q,

and the distance is

``D_b = min(D_MAX, rnd(a_I^2 + a_Q^2, 4))``,

a 6-bit number in units of 1/16 of the squared grid unit, with D_MAX = 63 when ``bps_narrow`` is clear and 31 when it is set. These widths were chosen with the bit-accurate model, and the loss budget chapter lists the BER of each choice. The two limits differ because the higher one lowers the 64-QAM BER over +/-pi/4 and raises it over +/-pi/8.

The lane has no multiplier in the tests. Slot i (0 to 15) holds the phases of magnitude (2 i + 1) 2^h pi/256 and forms ``C8 t(p')`` and ``S8 t(q')`` as shift-and-add sums over the canonical signed digits of every constant that it can need, and h picks one set. Slots 0 to 7 hold the sets for h = 0, 1 and 2 and slots 8 to 15 those for h = 0 and 1, which makes 40 constant pairs. The 16-phase set over +/-pi/8 equals the first half of the 32-phase set over +/-pi/4, so it adds no products. The 16-phase set over +/-pi/4 (odd multiples of 4) shares no angle with either 32-phase set. Rotations b and B - 1 - b share both products and differ only in the sign of the second term. With B = 16 the 16 rotations that are not test phases are left out of the decision.

Window and decision
-------------------

For output symbol j of a sub-block of S symbols the window sum of test phase b is

``T_b(j) = sum of D_b(i) for i = max(0, j - M/2) to min(S - 1, j + M/2 - 1)``,

so the window holds M symbols in the middle of the sub-block and fewer near its edges, and it never reaches into another sub-block. The sums are exact (at most 63 x 48 = 3024, 12 bits).

The winning index b*(j) is the b in 0 to B - 1 with the smallest ``T_b(j)``. Among equal sums the lowest b wins.

Unwrap
------

The unwrap count m(j) is a number of quarter turns modulo 4. It is 0 at j = 0 of every sub-block and stays 0 with ``bps_narrow`` set. With ``bps_narrow`` clear, for j >= 1, let ``delta = b*(j) - b*(j - 1)``:

- ``m(j) = m(j - 1) - 1`` when delta > B/2,
- ``m(j) = m(j - 1) + 1`` when delta < -B/2,
- ``m(j) = m(j - 1)`` otherwise.

Output pair
-----------

With ``k* = k_{b*(j)}``, the pair of symbol j is first turned by the winning phase,

``u = sat(rnd(COS(k*) p' + SIN(k*) q', 10), 12)`` and ``v = sat(rnd(COS(k*) q' - SIN(k*) p', 10), 12)``,

per component, so u = C R(phi*) y and v = C J R(phi*) y. It is then turned by m(j) quarter turns:

.. list-table::
   :header-rows: 1

   * - m(j)
     - p''
     - q''
   * - 0
     - u
     - v
   * - 1
     - v
     - -u
   * - 2
     - -u
     - -v
   * - 3
     - -v
     - u

Negation saturates, so -(-2048) is 2047.

The lane also gives the phase it turned the pair by, ``(k* + 128 m(j)) mod 512`` in units of pi/256, on ``bps_slip_angle`` in the same cycle as the pair, and its misfit,

``F(j) = min(127, floor(T_b*(j) / 8))``,

the window sum of the winning phase with three bits dropped and saturated to 7 bits (``FIT_SHIFT`` and ``FIT_W``), on ``bps_slip_fit``. It saturates from a window sum of 1,016 on. Five dropped bits were too coarse for the drift rule on a channel without skew, where the mean misfit of a clean lane falls to a few units (Drift in the lds_slip chapter). lds_slip uses the angle for the end check and both for the drift rule. A lane that drifts beyond the outermost test phase leaves every test phase off the constellation, which raises the least window sum.

Timing
------

Symbol j of a lane leaves on ``bps_slip_pq`` exactly 35 cycles after it was presented on ``pll_bps_pq``, and ``bps_slip_ctl`` is ``pll_bps_ctl`` delayed by the same 35 cycles. The latency does not depend on M, B, the range or the format. It is made of M_MAX/2 = 24 cycles for the centered window and 11 pipeline stages. The pipeline never stalls and runs whether or not symbols arrive, so the tail of a sub-block leaves on time when no further input follows. Cycles below count from the cycle in which symbol j is on ``pll_bps_pq``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 1
     - input register, p' and q' on the test grid
   * - 2
     - 32 test rotations
   * - 3
     - slicer error magnitudes
   * - 4
     - distances, written to the window RAM and added to the running sums
   * - M/2 + 4
     - window sums centered on symbol j complete
   * - M/2 + 7
     - winning index and misfit, after a three-stage argmin
   * - 31
     - winning index and misfit after a delay of 24 - M/2 cycles
   * - 32
     - unwrap count
   * - 33
     - coefficients of the winning phase, delayed p' and q'
   * - 34
     - u and v
   * - 35
     - quarter turn, output register

Each lane stores its distances in a 1R1W RAM of M_MAX = 48 rows of 32 x 6 bits, written once per symbol at a pointer that advances with every input symbol. Two banks of running sums alternate at every sub-block start. A bank adds the newest distance, and from symbol M on drops the distance read from the row M symbols older. After the last symbol of its sub-block it keeps dropping for M/2 - 1 cycles, which produces the last M/2 - 1 outputs, while the other bank fills with the next sub-block. Only one bank drops and only one bank produces an output in any cycle. The drop is read two cycles before it is used. Because that read lies M - 2 rows behind the write of the same cycle, the RAM is never read and written at the same row in one cycle. The pair p' and q' waits in a second 1R1W RAM of 32 rows of 48 bits per lane. Its pointer advances in every cycle while symbols are in flight, the pair is written in cycle 1 and read 30 cycles later. In the ASAP7 build both RAMs are register-file macros, the delay RAM too although it holds only 1,536 bits, because 1,536 flops and their read multiplexer take more area than one macro.

.. list-table::
   :header-rows: 1

   * - Storage per lane
     - Size
   * - window RAM
     - 48 x 192 bits
   * - p' and q' delay RAM
     - 32 x 48 bits
   * - running sums
     - 2 banks x 32 x 12 flops
   * - input, test rotations, errors, distances and drop
     - 1,428 flops
   * - argmin stages, with the misfit
     - 156 flops
   * - winning index and misfit delay
     - 16 x 12 flops
   * - misfit after the delay
     - 4 x 7 flops

Lane command
------------

The window control, the RAM addresses, the bank commands and the configuration pipeline are shared by all 2 x LANES lanes. Their command (``lane_cmd_t``) is formed once and reaches the lanes from registers, one copy for every group of ``CMD_GROUP`` = 8 lanes, so that each copy drives 16 lane instances (one group when LANES is 8 or fewer). Each copy sits in its own ``always_ff`` block marked ``keep``, because synthesis would otherwise merge the identical flops into one.

The command is formed one cycle ahead of its use, from the values the control registers will take at the next clock edge, so the lanes see exactly the command of the unregistered form in every cycle and the timing above does not change. The load fields of cycle 1 depend on the symbol that is still on the input of ``lds_bps``, so they are formed from ``pll_bps_next_ctl`` and ``pll_bps_next_cfg``, which ``lds_pll`` drives from the stage before its output register. ``lds_bps`` in turn drives ``bps_slip_next_ctl`` and ``bps_slip_next_cfg`` for the lane command of ``lds_slip``.

The load fields have no reset, so that they follow the next-cycle ports through reset and a symbol presented in the first cycle after reset is loaded. The other fields reset to the values they have in the reset state. Outside reset the lanes therefore see the command of the unregistered form, provided no first symbol is presented in the last cycle of reset. This holds in ``lds_top``, where ``lds_pll`` is reset at the same time. In the first cycle of a reset the load fields still hold the command of the interrupted cycle. A lane can then load its input register, which no later stage reads because their enables are reset.

Configuration changes
---------------------

B, the range and the format may change at any superframe start, also when the superframes follow back to back, because each bank and each pipeline stage carries the configuration of its own symbols. M must not change while symbols are in flight. A superframe with a new M is dropped by the input transposer, unless it is the first superframe after a lock and follows the last written superframe by at least S_MAX cycles. Either way the lanes are idle for at least S_MAX/2 cycles before the first superframe with the new M enters. The design needs 35 idle cycles, and a checker asserts that every first symbol whose M differs from the previous superframe's follows at least S_MAX/2 cycles without an input symbol.

Checks
------

The bound checker ``lds_bps_chk`` asserts the fixed latency of ``bps_slip_ctl`` against ``pll_bps_ctl``, that no window RAM is read and written at the same row in one cycle, that the two banks never produce an output in the same cycle, that a change of M follows the idle gap above, that the tag at the output is loaded only at ``bps_slip_ctl.first``, and that the two pairs of next-cycle ports lead ``pll_bps_ctl`` and ``bps_slip_ctl`` (and the configuration of a first symbol) by exactly one cycle.
