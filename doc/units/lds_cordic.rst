lds_cordic
==========

lds_cordic is a pipelined vectoring CORDIC that returns the angle of a vector in phase units (2^20 per turn). It takes one vector per clock and has a fixed latency. lds_foe uses it for its frequency estimate and lds_pll for the head phases.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Name
     - Default
     - Meaning
   * - ``IN_W``
     - 16
     - Width of the two's complement inputs.
   * - ``ITERATIONS``
     - 18
     - Number of micro-rotations N, at most 24.
   * - ``STAGE_ITERATIONS``
     - 1
     - Micro-rotations per pipeline stage K, 1 or 2.

.. list-table::
   :header-rows: 1
   :widths: 20 6 20 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and asynchronous active-low reset.
   * - ``in_valid``
     - in
     - logic
     - Input vector valid.
   * - ``in_x``, ``in_y``
     - in
     - signed [IN_W-1:0]
     - Input vector.
   * - ``out_valid``
     - out
     - logic
     - ``in_valid`` delayed by the latency.
   * - ``out_phase``
     - out
     - [PHASE_W-1:0]
     - atan2(y, x) modulo 2^20.

The latency is ``1 + ceil(N / K)`` cycles. An input in cycle t appears on ``out_phase`` in cycle t + 1 + ceil(N / K), and ``out_phase`` holds until the next result. Only ``out_valid`` is reset.

Arithmetic
----------

The vector is held with two guard bits, ``x_0 = 4 in_x`` and ``y_0 = 4 in_y``, in IN_W + 4 bits, which cannot overflow. The angle a is held in units of 2^-24 turn, modulo 2^24. It starts with the rounding constant 8, so the final truncation rounds half up.

The first stage turns the vector into the right half plane:

.. list-table::
   :header-rows: 1

   * - Condition
     - (x, y)
     - a
   * - x_0 >= 0
     - (x_0, y_0)
     - 8
   * - x_0 < 0 and y_0 >= 0
     - (y_0, -x_0)
     - 2^22 + 8
   * - x_0 < 0 and y_0 < 0
     - (-y_0, x_0)
     - 3 x 2^22 + 8

Micro-rotation i (i = 0 to N - 1) uses ``alpha_i = round(2^24 atan(2^-i) / (2 pi))`` and the arithmetic shift ``>>>``, which rounds toward minus infinity:

- when y >= 0: ``x = x + (y >>> i)``, ``y = y - (x >>> i)``, ``a = a + alpha_i``,
- when y < 0: ``x = x - (y >>> i)``, ``y = y + (x >>> i)``, ``a = a - alpha_i``,

where both updates use the values before the step. The result is ``out_phase = (a >> 4) mod 2^20``.

.. list-table::
   :header-rows: 1

   * - i
     - alpha_i
     - i
     - alpha_i
     - i
     - alpha_i
   * - 0
     - 2097152
     - 8
     - 10430
     - 16
     - 41
   * - 1
     - 1238021
     - 9
     - 5215
     - 17
     - 20
   * - 2
     - 654136
     - 10
     - 2608
     - 18
     - 10
   * - 3
     - 332050
     - 11
     - 1304
     - 19
     - 5
   * - 4
     - 166669
     - 12
     - 652
     - 20
     - 3
   * - 5
     - 83416
     - 13
     - 326
     - 21
     - 1
   * - 6
     - 41718
     - 14
     - 163
     - 22
     - 1
   * - 7
     - 20860
     - 15
     - 81
     - 23
     - 0

The input (0, 0) follows the same steps and returns a fixed angle. Pipeline stage s (s = 1 to ceil(N / K)) performs micro-rotations (s - 1) K to min(N, s K) - 1.

Instances
---------

.. list-table::
   :header-rows: 1

   * - User
     - IN_W
     - ITERATIONS
     - STAGE_ITERATIONS
     - Latency
   * - lds_pll head phase
     - 14
     - 12
     - 2
     - 7
