Setup and blend array
=====================

``dgs_raster`` renders one 16x16 tile at a time from the splat tokens of the
ping-pong splat queue. A setup pipeline rebases each splat's quadratic to the
tile origin and turns it into fixed-point coefficients with a per-splat scale.
These are broadcast to ``Lanes`` lanes. Lane ``l`` owns pixels ``l``,
``l + Lanes``, and so on, so a splat takes ``256/Lanes`` clocks (one slot). Each
lane evaluates the polynomial exactly with its own constant offsets, computes
alpha from a table-and-quadratic exponential, and keeps the transmittance and
the binary32 colour and depth sums of its pixels. A finished tile moves to one
of two output banks, which stream it to the tile writer as 16 ``pix_row_t``
rows while the next tile runs.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_raster``
     - row-group rebase, broadcast register, stage control pipeline, lane array
   * - ``dgs_raster_ctrl``
     - token intake, slots, tile change, discard after termination, termination detect, perf pulses, idle
   * - ``dgs_raster_setup``
     - per splat and tile: offsets, scaled conic, six coefficients in binary32
   * - ``dgs_raster_scale``
     - splat scale, conversion to lane words, range test
   * - ``dgs_raster_lane``
     - one lane: polynomial, support, exponential, alpha, transmittance, interleaved sums
   * - ``dgs_exp_table``
     - 32-segment quadratic table of 2^-f, written by ``gen_exp_table.py``
   * - ``dgs_raster_out``
     - two output banks, even and odd sums joined, row stream with replay
   * - ``dgs_raster_pkg``, ``dgs_raster_delay``
     - formats, stage numbers, datapath delay lines

Slots and tile change
---------------------

The controller counts slots of ``256/Lanes`` clocks and takes at most one splat
per slot, always from the stream of the current tile's parity. A ``TokStart``
of the next tile is taken from the other stream as soon as it arrives, so its
tile information is ready before the current tile ends. At the end of a tile
(``TokEnd`` or termination) the same slot carries a boundary marker and, if
the next tile's first splat is at the head of the other stream, that splat
too. The tile change therefore costs no clock.

Every slot carries a control word (``ctl_t``) down a control pipeline shared by
all lanes: splat present, splat index 0 or 1, index parity, boundary marker,
capture, output bank, pixel group and tile tag. A boundary marker resets the
pixel state of each pixel as it passes the stage that holds that state, after
the old value has been captured for the output bank. A finished tile needs a
free output bank, so ``TokEnd`` waits while both banks still hold unsent
tiles.

After a termination the controller sets a discard window on the tile's stream.
Tokens with that tile's tag are taken and dropped until a token with another
tag arrives, ``TokEnd`` included.

Setup
-----

With pixel offsets ``i, j`` in 0 to 15 and the tile origin
``X0 = 16*tx + 0.5 - u``, ``Y0 = 16*ty + 0.5 - v``, the lanes evaluate
``y = L*q`` with ``L = log2(e)/2``, so that ``exp(-q/2) = 2^-y``. The setup
scales the conic by ``L`` (``aL = L*a``, ``eL = L*e``) and forms, in binary32
through the shared operators:

.. code-block:: none

   w   = X0 + r*Y0
   c20 = aL             c11 = 2*aL*r        c02 = aL*r*r + eL
   c10 = 2*aL*w         c01 = 2*(aL*r*w + eL*Y0)
   c00 = aL*w*w + eL*Y0*Y0

The coefficients come from the factored form, so none is the small difference
of the large terms of the expanded conic, and ``c00`` is a sum of two
non-negative products. The support level
``L*k^2`` is a job constant.

The splat scale ``2^K`` bounds the largest eigenvalue of the scaled conic
(``K`` = larger exponent of ``c20`` and ``c02``, plus 2) and ``L*k^2/512``.
Every coefficient and the support level are then converted to 44-bit integers
in units of ``2^(K-28)``. For a tile that the splat can reach, ``c00 < 2^(K+11)``
and ``|c10|, |c01| < 2^(K+7)``. When a converted coefficient is above these
bounds, every pixel of the tile has ``y`` above ``2^(K+9)``, which is at least
the support level, so the splat is marked out of range and skipped at every
pixel of the tile. The same happens for a non-finite coefficient, an invalid
record or ``K`` above 22. ``K`` below -26 is raised to -26. The setup latency is
17 clocks.

Row groups
----------

With fewer than 256 lanes, pixel group ``g`` of a slot covers the rows from
``j0 = g*Lanes/16``. The rebase stage shifts the polynomial by ``j0`` rows:

.. code-block:: none

   c00' = c00 + j0*c01 + j0*j0*c02     c01' = c01 + 2*j0*c02     c10' = c10 + j0*c11

This is exact integer arithmetic, so every pixel sees the same integer value of
the polynomial in every build, and everything after it is the same sequence of
operations. Output is bit-identical for 64, 128 and 256 lanes.

Lane datapath
-------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - constant products ``c10*i``, ``c01*j``, ``c20*i^2``, ``c11*i*j``, ``c02*j^2``
   * - 2, 3
     - two partial sums, then ``Q`` (44 bits, exact)
   * - 4
     - support ``Q <= k2``, and ``y`` by a right shift of ``{Q, 16'b0}`` by ``22-K``, 6 integer and 22 fraction bits, saturating at 64
   * - 5
     - table lookup by ``y[21:17]`` and the square of the offset's top 14 bits
   * - 6, 7
     - ``m = c0 - c1*d + c2*d^2``, 26 fraction bits, held at 0.5 or above
   * - 8, 9
     - ``opacity*m`` (12 x 26 bits), rounded to binary32 with exponent ``opacity_exp - floor(y)``
   * - 10
     - ``alpha = min(cap, alpha)``, pass when supported and not below the minimum alpha
   * - 11-12
     - ``f = 1 - alpha`` (1 when the splat does not pass)
   * - 13-14
     - ``P(n) = f(n-1)*f(n)``
   * - 15-16
     - ``T(n+1) = T(n-1)*P(n)``
   * - 17
     - termination test ``T(n+1) < t_term``, done flag, ``T(n)`` for the weight
   * - 18-21
     - ``w = alpha*T(n)``, then ``w*red``, ``w*green``, ``w*blue``, ``w*z``
   * - 22-23
     - even or odd sum by splat index parity

Caps, floors and the termination threshold are compared as integer bit
patterns, since every operand is non-negative.

Transmittance and sums
----------------------

The transmittance loop uses a two-splat lookahead. ``T(n+1)`` is formed from
``T(n-1)`` and the pair product ``P(n) = (1-a(n-1))*(1-a(n))``, which is
computed ahead of the loop. Each pixel keeps two chains (even and odd ``n``),
and a chain's value is needed again two slots later. With 256 lanes that is two
clocks, so the multiplier alone is the loop, and a result that leaves the
multiplier in the clock it is needed is forwarded from its output. For splat 0
and 1 the chain input is 1.0, and ``f(-1)`` is 1.0.

The colour and depth sums work the same way with the adder: even and odd
splats sum into separate chains, and the output bank joins them with one add
per channel when the tile is streamed. The result is one fixed sequence of
roundings per pixel, independent of lane count, memory timing and
backpressure.

The timing-critical loops are two kinds of 2-clock loop. One runs from the
multiplier output through a three-way select (1.0, forwarded, stored) into the
first multiplier stage. The other is the same around each of the four
accumulator adders. The select adds one AND-OR
level in front of the operators' first stage. The termination test is a 31-bit
compare on the registered multiplier output feeding the done flag.

Termination
-----------

A pixel is done when a passing splat would take its transmittance below
``t_term``. The splat is not blended and the pixel's transmittance stays
``T(n)``. The controller samples the AND of all done flags once per slot,
when the last pixel group of a slot has passed stage 17, and reduces it in two
registered steps. When all 256 pixels of the current tile are done it pulses
``term_valid_o`` with the tile's tag, stops taking its splats and ends the tile
in the next slot. The pulse comes about 38 clocks after the slot of the
completing splat, so about 38 splats of a terminated tile are taken and
evaluated without effect at 256 lanes.

Output banks
------------

When the boundary marker passes stage 16 the lanes' transmittance values are
written to the bank, and when it passes stage 23 the even and odd sums. The
bank then streams rows 0 to 15. A row is read, its 64 sums are joined by
binary32 adders, and the row waits in the output register until
``pix_ready_i``. The adders cannot stall, so a row that finds the register
still full is dropped and issued again. Each bank holds 256 pixels of nine
binary32 words (73,728 bits of flops).

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - coefficients, ``Q``, support level
     - 44-bit signed, units of ``2^(K-28)``
   * - ``y``
     - 28-bit unsigned, 22 fraction bits
   * - table ``c0``, ``c1``, ``c2``
     - 26 bits (26 fraction), 22 bits (22 fraction), 16 bits (18 fraction)
   * - ``m``
     - 26 bits, 26 fraction bits, in [0.5, 1)
   * - alpha and everything after
     - binary32

Exponential table
-----------------

``2^-f`` on [0, 1) is split into 32 segments. Each has a quadratic through the
three Chebyshev nodes of the segment, rounded to the formats above, with
``c0`` shifted to centre the truncation error of the two products.
``gen_exp_table.py`` evaluates the table exactly as the lane does and reports
a worst relative error of 1.07e-7 (2^-23.2) against ``2^-f``.

Error budget
------------

The budget is in relative terms on one splat's alpha or factor, against 1 LSB
of RGBA8 (3.9e-3 absolute) and 2 binary16 ulps (at least 9.8e-4 relative).

.. list-table::
   :header-rows: 1

   * - Source
     - Bound
   * - coefficient rounding, 6 terms, weights up to 706, at ``K = 3``
     - ``y`` within 1.1e-5, alpha within 7.3e-6
   * - ``y`` truncated to 22 fraction bits
     - alpha within 1.7e-7
   * - exponential table
     - 1.07e-7
   * - alpha rounded to binary32
     - 6.0e-8
   * - setup in binary32, about four roundings on terms up to ``q`` at the tile corner
     - ``q`` within 2.4e-7 times that value, 2.4e-5 for a corner at ``q = 100``
   * - blend in binary32, six roundings per splat
     - 3.6e-7 per splat, 3.6e-5 after 100 splats

``K = 3`` covers every splat with the usual 0.3 pixel dilation, whose conic
eigenvalues stay below 3.4. The sum of these terms is below 1e-4 relative,
which is more than ten times inside both targets. Errors beyond 1 LSB can only
come from a decision that flips near a threshold: the support edge (alpha at
most ``opacity*exp(-k^2/2)``, 0.011 at ``k = 3``), the minimum alpha (one step
of ``alpha_min``) or termination (a change of at most ``t_term`` in
transmittance).

Known limits
------------

- Tiles farther than 2^13 pixels from the splat centre, or splats whose
  scaled conic needs ``K`` above 22 (a standard deviation below about 1/2000
  pixel) are skipped at the tile.
- The setup rounds in binary32. A long, thin splat evaluated far from its
  centre has ``w`` as the small difference of large terms, with an error of
  up to 2^-24 times ``|X0|``.
- Termination is seen about 38 clocks after the completing splat enters, and
  those splats count as evaluated pairs.
- A tile needs a free output bank to end, and a bank is busy for about 40
  clocks plus the 16 rows. Runs of tiles shorter than about 30 clocks each
  wait for the banks.

Synthesis
---------

The unit targets of ``syn/syn.mk`` synthesize at the slow corner with the
2.08 ns clock and time the netlist with ideal clocks.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells (registers)
     - Area (um2)
     - Result
   * - ``synth-raster_lane64`` (lane 63 of a 64-lane build)
     - 28,422 (3,727)
     - 3,911
     - met by 39 ps in the layout estimate, transmittance loop 532 ps and accumulator loops 505 ps of slack
   * - ``synth-raster_setup``
     - 33,808 (6,973)
     - 4,857
     - met by 8 ps in the layout estimate, worst register path inside a binary32 adder

The worst netlist paths of both runs start at input ports, whose 600 ps input
delay stands for logic that is a register inside the array. Hold is not
fixed before layout. The whole array has not been synthesized.

Verification
------------

``make test-raster`` runs ``tb_raster`` three times. The testbench holds three
arrays (256, 128 and 64 lanes) fed the same 40 tiles through their own random
stream timing and ``pix_ready`` backpressure. Tiles are empty, whole-tile
opaque (terminating on the third splat), equal-depth groups, termination in
mid-list, thin and long splats, and random ones. Records are packed from random
splats with the float24 and ufloat19 rounding of the specification, and a
float64 reference computed from the packed values gives the expected colour,
transmittance and depth sum of every pixel. After a termination, upstream drops
the rest of the tile on two tiles in three and keeps sending on the third.

The checks are: every row in order, the outputs of the three builds equal bit
for bit, composited RGBA8 and binary16 values against the targets with a
random background, a termination pulse only for tiles that the reference
completes and always when at least 48 clocks' worth of splats remained, and
idle at the end. The same job is then started again, flushed after 100 to 600
clocks, and run a third time after the units report idle. The third run must
repeat the first bit for bit. The third configuration also starts the lanes'
registers from random values. Throughput is the accept count over cycles with
``perf_work_o`` high.

.. list-table::
   :header-rows: 1

   * - Run (seed, stream valid, pix ready)
     - RGBA8 channels, beyond 1 LSB, worst
     - binary16 channels beyond 2 ulps, worst
     - accept / work cycles at 256 lanes
   * - 1, 80%, 70%
     - 40,960, 0, 0 LSB
     - 0, 1 ulp
     - 733 / 942
   * - 2, 100%, 100%
     - 40,960, 0, 0 LSB
     - 0, 1 ulp
     - 571 / 580
   * - 3, 50%, 25%, random register start
     - 40,960, 0, 0 LSB
     - 0, 1 ulp
     - 784 / 1,575

Worst transmittance error against the reference was 7.1e-6, and worst relative
depth-sum error 1.0e-5. With full streams, 98% of work cycles at 256 lanes take
a splat, counting the tile changes of 40 short tiles. This is not the
throughput target, which is measured on the measured scene at the top level.
Every run passed with no assertion failure. The three array builds together
have 448 lanes, which makes this the slowest unit test to compile.
