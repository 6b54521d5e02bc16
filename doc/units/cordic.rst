CORDIC
======

``ff_cordic`` rotates a vector by a phase or measures the magnitude and angle of a vector, chosen per sample. It is fully pipelined, accepts one sample in every cycle and returns each result exactly 25 cycles later, in order, together with a tag that it passes through unchanged. There is no backpressure. The NCO set-up and the DMRS detector use rotation, and fine sync and the DMRS detector use vectoring.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Parameter
     - Default
     - Description
   * - ``InW``
     - 18
     - width of the signed inputs ``in_x_i`` and ``in_y_i``
   * - ``OutW``
     - ``InW`` + 1
     - width of the signed outputs ``out_x_o`` and ``out_y_o``. With the default no result saturates
   * - ``TagW``
     - 1
     - width of the tag

.. list-table::
   :header-rows: 1
   :widths: 18 8 20 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - the reset clears the valid pipeline only
   * - ``in_valid_i``
     - in
     - ``logic``
     - a sample in this cycle
   * - ``in_vector_i``
     - in
     - ``logic``
     - 1 for vectoring, 0 for rotation
   * - ``in_x_i``, ``in_y_i``
     - in
     - ``logic signed [InW-1:0]``
     - the vector x + jy
   * - ``in_phase_i``
     - in
     - ``ff_phase_t``
     - rotation angle p in turns × 2^16 (ignored in vectoring)
   * - ``in_tag_i``
     - in
     - ``logic [TagW-1:0]``
     - returned with the result
   * - ``out_valid_o``
     - out
     - ``logic``
     - ``in_valid_i`` delayed by 25 cycles
   * - ``out_x_o``, ``out_y_o``
     - out
     - ``logic signed [OutW-1:0]``
     - rotated vector, or magnitude and residual
   * - ``out_phase_o``
     - out
     - ``ff_phase_t``
     - angle in turns × 2^16, or residual
   * - ``out_tag_o``
     - out
     - ``logic [TagW-1:0]``
     - the tag of the sample

.. list-table:: Results
   :header-rows: 1
   :widths: 18 41 41

   * - Output
     - Rotation
     - Vectoring
   * - ``out_x_o``, ``out_y_o``
     - (x + jy)·exp(j2πp / 2^16)
     - ``out_x_o`` is \|x + jy\|, ``out_y_o`` is a residual near zero
   * - ``out_phase_o``
     - residual near zero
     - arg(x + jy) / 2π × 2^16, modulo 2^16

A reset drops every sample in flight, and samples presented during reset produce no result. The data and tag registers have no reset.

Arithmetic
----------

This section fixes every operation, so a model that follows it reproduces the outputs bit for bit. All values are integers. ``a >> k`` is an arithmetic shift right, that is floor(a / 2^k), also for negative ``a``. With in-range inputs no intermediate value of the x and y rails leaves W bits (x_i and y_i stay below 2.33 × 2^(InW−1+G) in magnitude), so a model can use unbounded integers for them. The angle rail z is kept modulo 2^A.

.. list-table:: Constants
   :header-rows: 1
   :widths: 14 14 72

   * - Name
     - Value
     - Meaning
   * - N
     - 20
     - iterations
   * - A
     - 24
     - angle rail width, one turn is 2^A
   * - G
     - 6
     - fraction bits below the input LSB
   * - W
     - ``InW`` + 2 + G
     - width of the x and y rails (26 by default)

1. Scale. X = x · 2^G and Y = y · 2^G.

2. Pre-rotate by q quarter turns. In rotation mode q = ((p >> 14) + ((p >> 13) mod 2)) mod 4. Let r = p mod 2^14, minus 2^14 if r ≥ 2^13, so that r lies in [−2^13, 2^13). Then z_0 = r · 2^(A−16) mod 2^A. In vectoring mode q = 2 if x < 0 and q = 0 otherwise, and z_0 = q · 2^(A−2), which is half a turn or zero. The starting vector is:

   .. list-table::
      :header-rows: 1
      :widths: 20 40 40

      * - q
        - x_0
        - y_0
      * - 0
        - X
        - Y
      * - 1
        - −Y
        - X
      * - 2
        - −X
        - −Y
      * - 3
        - Y
        - −X

3. Iterate for i = 0 to N − 1. Read z_i as signed, so z_i ≥ 2^(A−1) stands for z_i − 2^A. In rotation mode d_i = +1 if z_i ≥ 0 and −1 otherwise. In vectoring mode d_i = +1 if y_i < 0 and −1 otherwise. Then:

   * x_(i+1) = x_i − d_i · (y_i >> i)
   * y_(i+1) = y_i + d_i · (x_i >> i)
   * z_(i+1) = (z_i − d_i · T_i) mod 2^A

   where T_i is the arctangent table below. The shifts use the values of step i, before the update.

4. Correct the gain. The iterations grow the vector by K = 1.6467602581. Each of u = x_N and u = y_N is multiplied by eight signed powers of two that approximate 1/K = 0.6072529350 within a relative 2.3 × 10^−7:

   S(u) = (u >> 1) − (u >> 6) + (u >> 3) − (u >> 9) + (u >> 14) − (u >> 12) + (u >> 16) − (u >> 20)

   Each term is truncated on its own before the sum, and the sum itself is exact.

5. Round and saturate. v = (S(u) + 2^(G−1)) >> G, which rounds half up to the input LSB. The output is v limited to [−2^(OutW−1), 2^(OutW−1) − 1]. With ``OutW`` ≥ ``InW`` + 1 the limit is never reached.

6. Round the angle. ``out_phase_o`` = ((z_N + 2^(A−17)) mod 2^A) >> (A − 16), which rounds half up to 16 bits and wraps modulo 2^16.

``out_x_o`` = v(x_N), ``out_y_o`` = v(y_N) and ``out_phase_o`` are given in both modes, and the table of results says which of them carry the answer.

.. list-table:: Arctangent table, T_i = round(atan(2^−i) / 2π × 2^24)
   :header-rows: 1
   :widths: 10 20 10 20 10 20

   * - i
     - T_i
     - i
     - T_i
     - i
     - T_i
   * - 0
     - 2,097,152
     - 7
     - 20,860
     - 14
     - 163
   * - 1
     - 1,238,021
     - 8
     - 10,430
     - 15
     - 81
   * - 2
     - 654,136
     - 9
     - 5,215
     - 16
     - 41
   * - 3
     - 332,050
     - 10
     - 2,608
     - 17
     - 20
   * - 4
     - 166,669
     - 11
     - 1,304
     - 18
     - 10
   * - 5
     - 83,416
     - 12
     - 652
     - 19
     - 5
   * - 6
     - 41,718
     - 13
     - 326
     -
     -

``scripts/gen_cordic_table.py`` writes this table into ``rtl/ff_cordic_pkg.sv`` together with N and A.

.. list-table:: Examples with the default widths
   :header-rows: 1
   :widths: 12 14 14 12 16 16 16

   * - Mode
     - x
     - y
     - p
     - ``out_x_o``
     - ``out_y_o``
     - ``out_phase_o``
   * - rotation
     - 131,071
     - 0
     - 0x2000
     - 92,681
     - 92,681
     - 0
   * - rotation
     - −131,072
     - −131,072
     - 0x6000
     - 185,364
     - 0
     - 0
   * - rotation
     - 1,000
     - −2,000
     - 0xC123
     - −1,971
     - −1,055
     - 0
   * - vectoring
     - −131,072
     - 0
     - any
     - 131,072
     - 0
     - 0x8000
   * - vectoring
     - 3
     - −4
     - any
     - 5
     - 0
     - 0xDA40
   * - vectoring
     - 0
     - 0
     - any
     - 0
     - 0
     - 0x4707

The angle of the zero vector is the sum of the table and has no meaning, but it is fixed by the steps above.

Accuracy
--------

The bounds below are in output LSBs and compare the outputs against exact results for the same integer inputs. In rotation the exact result is (x + jy)·exp(j2πp / 2^16), limited to the output range. The angle is compared modulo 2^16.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Bound
   * - rotation, each component
     - 1.25
   * - vectoring magnitude
     - 0.75
   * - vectoring angle
     - 0.75 + 1,024 / \|x + jy\|, in units of 2^−16 turn

The angle error grows for short vectors because the rails resolve the vector only to about 2^−G of the input LSB. A unit that needs the angle of a small vector shifts it up to the full input range first, which leaves the angle unchanged. With the default widths a fixed-point model of the steps above, run outside the make targets, met the three bounds on 2,000,000 random vectors per mode, half uniform over the input range and half spread in magnitude, with worst cases of 1.07, 0.65 and 0.81 of the angle bound. ``make test-model-cordic`` checks the bounds on 100,000 vectors per mode of the reference model. The testbench checks the same bounds on its own vectors.

Pipeline
--------

Every stage has one adder per rail and registers its result, so the longest path is one addition of W bits plus a multiplexer. A 32-bit addition takes about 1.1 ns of the 2.71 ns period at the slow corner. Shifts are wiring, and the sign that picks d_i comes straight from a register. The layout of the CORDIC on its own (``make pnr-cordic``) is given in Physical design, Layout results.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - 0
     - pre-rotation, with both negations computed in parallel and a four-way select
   * - 1 to 20
     - one iteration each
   * - 21
     - four differences per rail, (u >> 1) − (u >> 6), (u >> 3) − (u >> 9), (u >> 14) − (u >> 12) and (u >> 16) − (u >> 20), and the angle rounding
   * - 22
     - two sums per rail
   * - 23
     - S(u)
   * - 24
     - rounding and saturation into the output registers

Verification
------------

``make test-cordic`` (Verilator) and ``make test-cordic-icarus`` run ``dv/unit/cordic/tb_cordic.sv``. ``dv/unit/cordic/gen_vectors.py`` writes 4,359 vectors for each of two instances, one with the default widths and one with ``InW`` = ``OutW`` = 12 where rotated corners saturate. They contain random full-scale vectors and phases in both modes, vectors with magnitudes spread evenly on a logarithmic scale, rotations of the axes and corners at every octant boundary and one step either side, and vectoring of the axes, diagonals, near-axis points and the zero vector. NumPy computes the floating-point results. The testbench presents the vectors with random gaps, checks each result against the bounds above, checks the order and the latency of 25 cycles through the tag, and applies a reset in mid-stream with inputs held valid during it. Both tests pass in ``.ci/run`` on the current sources (Verification, Runs on the current sources). The unit test checks the bounds only. The reference model's CORDIC (``ffmodel.cordic``) reproduces the examples above bit for bit (``make test-model-cordic``), and the unit tests of fine sync and the DMRS detector compare results that pass through their CORDIC instances bit for bit with the reference model.
