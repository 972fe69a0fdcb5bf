Block specification
===================

Dubno-GSR renders one job at a time. A job draws one or two views of a scene of
N Gaussians into linear output planes. Everything seen at the ports and
registers is in :doc:`interface`. This note fixes each unit's function and the
numerics that the reference model shares with the RTL.

Job flow
--------

We split a job into a front end that runs once and a back end that runs once
per band.

1. Pass one. Fetch reads every 128-byte record once and issues it once per
   view, view 0 first. Projection and SH color turn each Gaussian-view into a
   projected splat. The binner packs it into a 32-byte 2D record, writes it to
   the view's record array at the Gaussian's index and counts its tiles.
2. Band planning. The binner walks the tile rows of view 0 and then view 1 and
   closes a band when the next row would not fit a key-buffer half, or when the
   band reaches the band-height cap. A band never spans two views.
3. Pass two, per band. The binner builds the tile table, reads the view's
   records back, recomputes coverage and scatters 64-bit keys into the lists.
4. Back end, per band. The sorter visits the band's tiles, sorts each list and
   streams keys to splat fetch. Splat fetch gathers the 2D records into the
   ping-pong splat queue. The blend array renders the tile and the tile writer
   composites and writes it.

Pass two of band b+1 runs while the back end works on band b.

Binary32 operators
------------------

All binary32 arithmetic in the design follows these rules:

- Round to nearest, ties to even.
- A subnormal operand is read as zero of the same sign. A result whose rounded
  magnitude is below 2^-126 is returned as zero of the same sign. The rounding
  here is to 24 significant bits as if the exponent range were unbounded
  (tininess after rounding), so a result that rounds up to 2^-126 is kept.
- An invalid operation returns the quiet NaN 0x7FC00000. Every other NaN
  result is 0x7FC00000 too, whatever NaN came in. Overflow returns infinity.
- Add, multiply and compare are exact to these rules. Multiply-add is a
  multiply followed by an add, each rounded, never fused.
- Reciprocal, reciprocal square root and square root are table-and-Newton
  pipelines. Their error bound in ulps is given in `Operator bounds`_ and is
  checked by the operator tests. A bound of n ulp means that the result lies
  within n units in the last place of the correctly rounded result, with the
  flush rule applied to the result after that.
- Binary16 to binary32 conversion is exact, binary16 subnormals included.
- Binary32 to binary16 conversion rounds to nearest even. Results below 2^-14
  in magnitude after rounding to 11 significant bits become zero of the same
  sign, overflow becomes infinity and a NaN becomes 0x7E00.
- Binary32 to signed fixed point rounds to nearest even at the last fraction
  bit and saturates to the signed range. Infinities saturate and a NaN becomes
  zero. Signed fixed point to binary32 rounds to nearest even.

Operator bounds
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Operator
     - Latency (clocks)
     - Bound
   * - add, multiply
     - 2, 2
     - exact
   * - reciprocal
     - 5
     - 1 ulp
   * - reciprocal square root
     - 5
     - 1 ulp
   * - square root
     - 6
     - 1 ulp

Records
-------

A Gaussian record is 128 bytes. In the FP16 format every field is binary16. In
the FP32 format every field is binary32 and only SH degree 0 and 1 fit.

.. list-table::
   :header-rows: 1

   * - Field
     - FP16 bytes
     - FP32 bytes
   * - position x, y, z
     - 0-5
     - 0-11
   * - scale x, y, z (linear)
     - 6-11
     - 12-23
   * - rotation w, x, y, z (not normalized)
     - 12-19
     - 24-39
   * - opacity (activated)
     - 20-21
     - 40-43
   * - SH coefficient k of channel c at element 3k+c
     - 22-117 (48 elements)
     - 44-91 (12 elements)
   * - reserved
     - 118-127
     - 92-127

Coefficients past the job's SH degree are not read for color and are not
checked. A record with an infinite or NaN value in any field that the job uses
(position, scale, rotation, opacity and the coefficients up to the job's
degree) is culled with reason NONFINITE and counted. A rotation whose squared
length is zero is culled the same way.

Projection
----------

Projection works on one Gaussian-view per clock in binary32. The view matrix
M is 3x4, row-major, and maps world to view space. The view looks down +z.

View depth is computed by exactly this sequence, each step rounded as a
binary32 operation::

    z = ((M[2][0]*px + M[2][1]*py) + M[2][2]*pz) + M[2][3]

The products are rounded before each add. The key's depth is the bit pattern
of this z. The reference model computes the same binary32 z and uses it only to
order splats. All other model values are float64. x and y are computed with the
same sequence on rows 0 and 1.

The remaining steps are specified as real arithmetic. The RTL computes them in
binary32 in any order, and the model in float64. A Gaussian for which one of
these steps overflows binary32 has an undefined cull and splat.

1. Cull planes. For each enabled plane p with coefficients (nx, ny, nz, d),
   the Gaussian is culled with reason PLANE when nx*px + ny*py + nz*pz + d < 0.
   The planes are in world space and apply to both views.
2. Near plane. Culled with reason NEAR when z < near.
3. Mean. u = fx*x/z + cx and v = fy*y/z + cy, in pixels. Pixel (i, j) of the
   view has its center at (i + 0.5, j + 0.5).
4. Guard band. Culled with reason GUARD when u < -g, u > W + g, v < -g or
   v > H + g, where g is the guard band in pixels and W x H the viewport.
5. Covariance. The quaternion (w, x, y, z) is normalized. R is its rotation
   matrix, S = diag(sx, sy, sz) and Sigma = R S S^T R^T. Sigma is computed
   once per Gaussian and shared by both views.
6. View transform. Sigma_v = W Sigma W^T, with W the left 3x3 block of M.
7. Jacobian. J = [[fx/z, 0, -fx*x/z^2], [0, fy/z, -fy*y/z^2]] and
   Sigma_2 = J Sigma_v J^T. The dilation is added to both diagonal entries.
8. Determinant guard. D = Sxx*Syy - Sxy^2. Culled with reason DET when D is
   not above zero or not finite.
9. Conic, in factored form: a = Syy/D, r = -Sxy/Syy and e = 1/Syy. The
   quadratic form of the inverse covariance is then
   q(dx, dy) = a*(dx + r*dy)^2 + e*dy^2. This form stays well conditioned for
   long thin splats, where a, 2b and c of the usual conic cancel.
10. Radius. m = (Sxx + Syy)/2, lambda = m + sqrt(max(0.1, m^2 - D)) and the
    radius is ceil(k*sqrt(lambda)) pixels, saturated at 2,047.
11. Offscreen. Culled with reason OFFSCREEN when the square of half-side
    radius around (u, v) misses [0, W] x [0, H].
12. Alpha. Culled with reason ALPHA when opacity < alpha_min, because such a
    splat can never reach the minimum alpha.

The first reason that applies, in the order NONFINITE, PLANE, NEAR, GUARD,
DET, ALPHA, OFFSCREEN, is the one reported. A culled Gaussian-view still gets
a 2D record, with its valid bit clear.

SH color
--------

The camera center of view v is c = -W^T t, with t the fourth column of M. The
direction is d = normalize(p - c). The color of channel ch is::

    s = sum over basis k up to the job's degree of Y_k(d) * sh[3k + ch]
    color = min(max(s + 0.5, 0), 1)

The basis Y_k is the real SH basis used by 3D Gaussian splatting, with
constants C0 = 0.28209479177387814, C1 = 0.4886025119029199,
C2 = (1.0925484305920792, -1.0925484305920792, 0.31539156525252005,
-1.0925484305920792, 0.5462742152960396) and C3 = (-0.5900435899266435,
2.890611442640554, -0.4570457994644658, 0.3731763325901154,
-0.4570457994644658, 1.445305721320277, -0.5900435899266435)::

    Y0  = C0
    Y1  = -C1*y        Y2  = C1*z              Y3  = -C1*x
    Y4  = C2[0]*x*y    Y5  = C2[1]*y*z         Y6  = C2[2]*(2zz - xx - yy)
    Y7  = C2[3]*x*z    Y8  = C2[4]*(xx - yy)
    Y9  = C3[0]*y*(3xx - yy)    Y10 = C3[1]*x*y*z
    Y11 = C3[2]*y*(4zz - xx - yy)    Y12 = C3[3]*z*(2zz - 3xx - 3yy)
    Y13 = C3[4]*x*(4zz - xx - yy)    Y14 = C3[5]*z*(xx - yy)
    Y15 = C3[6]*x*(xx - 3yy)

2D splat record
---------------

The record is 256 bits, bit 0 being bit 0 of byte 0. View v's record of
Gaussian g is at rec2d_base(v) + 32*g.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 31:0
     - mean x (u)
     - binary32
   * - 63:32
     - mean y (v)
     - binary32
   * - 95:64
     - view depth z
     - binary32, the key's depth
   * - 119:96
     - conic a
     - float24
   * - 143:120
     - conic r
     - float24
   * - 167:144
     - conic e
     - float24
   * - 186:168
     - opacity
     - ufloat19
   * - 205:187
     - red
     - ufloat19
   * - 224:206
     - green
     - ufloat19
   * - 243:225
     - blue
     - ufloat19
   * - 254:244
     - radius
     - unsigned pixels, saturated
   * - 255
     - valid
     - clear for a culled Gaussian-view

float24 is the upper 24 bits of a binary32 value (sign, 8-bit exponent,
15-bit fraction), rounded to nearest even from the binary32 value. ufloat19 is
bits 30:12 of a non-negative binary32 value (8-bit exponent, 11-bit fraction),
rounded the same way. A rounding carry propagates into the exponent. Fields of
an invalid record are unspecified.

Keys and the key buffer
-----------------------

A key is 64 bits: the depth bits in 63:32 and the Gaussian index in 31:0. Since
every valid splat has z >= near > 0, an unsigned compare of keys gives the
required (depth, index) order. Two splats with equal binary32 depth are
blended in index order.

The key buffer is split into two halves of keybuf_size/2 bytes. Half h starts
at keybuf_base + h*keybuf_size/2. A half holds one band: the tile table and
then the lists.

- The band's tiles are numbered row-major, t = (ty - first_row)*TX + tx,
  where TX = ceil(W/16) is the number of tile columns.
- Tile table entry t is 8 bytes at the half base + 8t: the list's byte offset
  from the half base in bits 31:0 and its key count in bits 63:32.
- The table is padded to a multiple of 64 bytes. The lists follow in tile
  order, each starting on a 64-byte boundary.
- The order of keys inside a list is free. The sorter sorts them.

A band fits a half when the table and the padded lists fit. A single tile row
that does not fit a half ends the job with status KEYBUF after pass one, and
nothing is written to the output planes.

Storage order
~~~~~~~~~~~~~

Keys reach the key buffer through a write-combining buffer of 256 slots, one
256-byte block of one tile's list each. Its bursts are long only when the
splats that follow one another in the Gaussian array cover neighbouring
tiles. Gaussians must therefore be stored in a spatially coherent order, for
example the Morton order of their centers, for a job at full size to keep to
the frame time. The rate is not part of the function: any order gives the
same lists and the same image.

The scatter rates below come from ``make perf-binner-full``: 1440 x 1440 per
view, two views, N = 524,288, 150-cycle memory latency and 32 writes in
flight.

.. list-table::
   :header-rows: 1

   * - Storage order
     - Scatter rate
     - Scatter cycles of view 0
   * - Morton order of the view-0 mean
     - 5.73 keys per clock
     - 574,595
   * - random
     - 0.22 keys per clock
     - 15,273,388

In Morton order the stereo job is estimated at about 5.5 million cycles,
within the 6.67 million cycles of 72 Hz per eye at 480 MHz. In random order
it is estimated at about 33 million cycles.

Coverage
--------

The binner emits one key for each tile that the splat covers. Coverage is
exact and conservative:

- The bounding rectangle is the mean plus and minus the radius, clamped to the
  viewport's tiles.
- For each tile row of the rectangle the binner computes the x-interval of the
  ellipse q(dx, dy) <= k^2 over the row's strip of pixel centers and takes
  every tile whose column meets the interval widened by the margin.
- The margin covers all rounding, including the packing of the record. A tile
  that contains a pixel center with q <= k^2 in the float64 model is never
  dropped. Extra tiles cost only work, because every lane applies its own
  support test.

Pass one and pass two compute coverage in one shared block from the packed
record, so their counts are equal.

Tile order
----------

The sorter cuts each band into strips of H tile rows (the strip height, at
least 1). Inside a strip the walk goes column by column and alternates down
and up. Successive strips alternate direction. Every tile of the band is
visited once, including tiles with empty lists, and every tile gets its tile
start and tile end tokens. Tile sequence tags count from zero at job start in
this order. The tile order has no effect on the output.

Splat fetch run-ahead
---------------------

Splat fetch looks up a tile's keys ahead of the raster. The entries of a tile
that are queued and not yet taken by the raster never exceed the run-ahead cap
of the job for items. A cap of 0 acts as 1, and a cap above 510 acts as 510.
Start and end tokens count against a limit of 512 entries. A larger cap hides
a longer fill latency and fetches more records for items that a termination
then drops. The cap has no effect on the output.

Long lists
----------

A tile list of L keys with L <= S, the build's sort entries, is sorted on
chip and the spill area is not used. A longer list is sorted in runs:

- The list is cut into R = ceil(L/S) chunks of S keys in list order, the last
  one shorter. Each chunk is sorted on chip and written as run c to the spill
  area at SPILL_BASE + c x 8S bytes, in 64-byte aligned bursts. The bytes of a
  last run past its keys up to the next 64-byte boundary may be written with
  any value.
- With R <= 16 the final merge reads the runs back and streams the tile's keys
  in key order.
- With R > 16 spill passes run first. A pass merges each group of 16
  consecutive runs (the last group may be smaller) into one run in the other
  half of the spill area. The halves start at SPILL_BASE and SPILL_BASE + A,
  with A = 8S x R bytes, and a run of the pass holds 16 times the keys of the
  runs it merges, so its slot is 16 times as large. Passes alternate between
  the halves until at most 16 runs remain, and the final merge streams from
  those.
- The spill area needed by the tile is A bytes for R <= 16 and 2A bytes
  otherwise. When SPILL_SIZE is smaller, the job ends with status SPILL before
  the first run of that tile is written, and no byte outside
  [SPILL_BASE, SPILL_BASE + SPILL_SIZE) is ever written.
- One tile at a time uses the spill area. A later long tile starts its runs
  only after the earlier one has streamed its last key or has been dropped.

Run data is read back only after every write response of the runs it reads
has returned. A run write that returns an error ends the job with status MEM,
and so does a run read that returns an error.

Read data returns to the sorter in request order, and the sorter's reads for
tile lists, the tile table and runs share one return path. To avoid a return
path blocked by data that cannot be taken:

- While a tile whose list exceeds S still has run reads to issue, no list read
  for a later tile is issued. A later list read in front of the run data could
  wait for scratch that the long tile holds.
- A tile-table read is issued only when its entries can be taken at once.
- A run read is issued only when its leaf buffer has room for every beat of
  the read, so run data never waits in the return path.

A tile that terminates while it streams from memory runs stops its run reads.
The beats still in flight for it are counted and discarded on return, its
leaf buffers and scratch are freed, and the next tile starts with no key of
the terminated tile. ABORT and a memory error drop the runs in the same way.

Blending
--------

For each tile the blend array takes the splats of the tile in key order. Pixel
(i, j) of the tile at tile coordinates (tx, ty) has its center at
px = 16*tx + i + 0.5 and py = 16*ty + j + 0.5. With dx = px - u and
dy = py - v the lane computes, from the packed record::

    q = a*(dx + r*dy)^2 + e*dy^2
    if q > k^2: the splat is skipped at this pixel
    alpha = min(alpha_cap, opacity * exp(-q/2))
    if alpha < alpha_min: the splat is skipped at this pixel
    T_next = T * (1 - alpha)
    if T_next < t_term: the pixel is done, and this splat is not blended
    C += color * alpha * T
    Dsum += z * alpha * T
    T = T_next

T starts at 1 and C and Dsum at 0. A done pixel takes no further splats. When
every pixel of the tile is done, the tile terminates and the rest of its list
is dropped. The blend array learns of the termination a fixed number of
clocks after it takes the completing splat, and keeps taking the tile's
splats meanwhile. With G = 256/LANES clocks per splat it evaluates at most
1 + floor(46/G) splats after the completing one (47, 24 and 12 at 256, 128
and 64 lanes). They leave the output unchanged and count as evaluated pairs.

The blend array is built as LANES/16 rows of 16 lanes. Lane c of row r
evaluates column c of the pixel rows r + g*LANES/16, one pixel group g per
clock of a splat. The tile's polynomial is shifted exactly in integers, first
to the pixel group and then to the row, so every pixel sees the same integer
value of q in every build. A finished tile leaves the rows 16 pixels per
clock.

The lane computes exp(-q/2) from a table and a quadratic. Every pixel's
arithmetic is the same sequence of operations on the same operands whatever the
lane count, memory timing or band split, so the output is bit-identical for
64, 128 and 256 lanes. The lane datapath, its exp table and its error budget
are described with the blend array in :doc:`units`.

Composition and output formats
------------------------------

The tile writer composites over the background color (R, G, B, A):

- color = C + T * background, per channel R, G, B
- alpha = (1 - T) + T * background_A
- expected depth = Dsum / (1 - T) when T < 1, and 0 when T = 1
- transmittance = T

In RGBA8 each channel v becomes floor(min(max(v, 0), 1) * 255 + 0.5), and a
NaN channel becomes 0. In FP16 each channel is converted to binary16 by the
binary32 rule above, without a clamp. The depth and transmittance planes hold
binary32 values.

Accuracy targets
----------------

The model is float64 except for the depth key. Against it:

- RGBA8: at least 99.9% of channels within 1 LSB and none beyond 4 LSB.
- FP16: at least 99.9% of channels within 2 ulps. Where a background
  component is negative, a channel is measured in ulps of the larger of its
  two terms.
- Expected depth and transmittance: at least 99.9% of pixels within the
  tolerances below, and no transmittance further than 1/32 from the model.

Binary32 planes
~~~~~~~~~~~~~~~

We bound the relative error of one splat's alpha against the model and carry
it through the blend. Since alpha follows exp(-q/2), an error in q moves alpha
by half that error, relative. The bound is given for a splat with a 2D
covariance (dilation included) whose eigenvalues differ by a factor of at most
kappa = 16 and a mean within 2^9 pixels of the view origin, at k = 3. The
first column holds when the smaller eigenvalue lambda_min is at least 0.3, as
with the default dilation. The second holds down to the least DILATION that
job validation accepts, lambda_min = 2^-10, where the conic's eigenvalues
reach 2^10 and the blend array's splat scale K reaches 11.

.. list-table::
   :header-rows: 1

   * - Source
     - Alpha, relative, lambda_min >= 0.3
     - Alpha, relative, lambda_min >= 2^-10
   * - lane fixed point, exponential table and alpha rounding, at K = 3 and
       K = 11 (see the blend array's error budget)
     - 7.6e-6
     - 1.9e-3
   * - setup in binary32, q within 2.4e-7 q at q <= k^2
     - 1.1e-6
     - 1.1e-6
   * - conic a, r and e packed as float24 (2^-16 each), moving q by up to
       k^2 (1 + sqrt(kappa)) 2^-16
     - 3.4e-4
     - 3.4e-4
   * - opacity packed as ufloat19 (2^-12, exact from FP16 records)
     - 2.4e-4
     - 2.4e-4
   * - mean u and v in binary32, four roundings each (2^-14 pixel), moving q
       by up to 2 sqrt(2) k 2^-14 / sqrt(lambda_min)
     - 4.7e-4
     - 8.3e-3
   * - sum, delta
     - 1.1e-3
     - 1.1e-2

The setup term is the same in both columns because the blend array expands q
around the pixel nearest the mean. Every pixel is then at least as far from
the mean as that pixel, so the terms of the expansion are bounded by a
multiple of q that depends on kappa and not on lambda_min.

The mean term is the only one that grows as fast as 1/sqrt(lambda_min). It is
zero on the splat's center and largest where sqrt(q) exp(-q/2) is, at q = 1,
where alpha is at most 0.61. With the other terms added, one splat's alpha
moves by at most 3.2e-3 in absolute terms at the bound, which is below one
RGBA8 step (3.9e-3).

Transmittance. With T_i the transmittance in front of splat i, a relative
error delta on every alpha moves the final T by at most
delta x sum(alpha_i T_i) = delta (1 - T), to first order. The product chain
rounds about twice per splat, and because every blended alpha is at least
alpha_min, T n 2^-23 stays below 1.2e-5 for n blended splats. The tolerance is
therefore 1.1e-3 (1 - T) + 1.2e-5, with T the model's value. One decision that
flips at a threshold moves T by at most 0.011 at the support edge, 1/255 at
alpha_min and 0.0099 at termination, so no pixel may differ by more than 1/32.

Expected depth. Summed by parts in key order, Dsum = sum(z_i (T_i - T_(i+1)))
moves by at most 2 delta (1 - T) z_far, where z_far is the largest view depth
among the splats that the model blends at the pixel. The division by 1 - T
adds delta times the depth. With D the model's expected depth, the tolerance
is 3.3e-3 z_far + 2^-16 D, the last term for the binary32 sums and the
reciprocal. A pixel that no splat reaches
must read exactly 0.

The tolerances above use delta from the first column. They do not cover a
pixel where the model blends a splat whose projected covariance, dilation
included, has an eigenvalue below 0.3 or a condition above 16, or whose mean
lies beyond 2^9 pixels. Such pixels fall to the 0.1% allowance of the target.
They include the pixels of small and thin splats in a job with DILATION below
0.3, whose delta reaches 1.1e-2 at the bound, and the pixels along needles.
The same pixels fall to the allowance of the FP16 target, since 1.1e-2 is 11
to 22 binary16 ulps. The depth and transmittance tolerances also do not hold
at a pixel where the model blends an alpha below 1/255, which only an
ALPHA_MIN below its reset value allows. There only the 1/32 limit of
transmittance applies.

Measured scene
--------------

The throughput and gather targets are measured on one generated scene, fixed
here before any figure was taken:

- 256 x 256 pixels per view, two views, N = 20,000 Gaussians, FP16 records,
  SH degree 3, RGBA8 output, default job parameters.
- The two views are a stereo pair 0.064 units apart, looking down +z, with
  fx = fy = 256 and the principal point at the viewport center.
- Projected means are uniform over the viewport and z^3 is uniform between
  8 and 1,000.
- The largest scale is r/3 x z/f for r uniform in [3, 30] pixels, and the
  other two are that scale divided by one aspect uniform in [1, 3]. Rotations
  are uniform.
- Opacity is uniform in [0.3, 1.0]. SH coefficients are uniform in [-0.3, 0.3]
  for the DC term and [-0.1, 0.1] for the rest.
- Memory latency is 150 cycles with no backpressure.
- The run-ahead cap (TILING bits 24:16) is 320 entries instead of its reset
  value of 192. The fills of splat fetch take 128 to 191 clocks from lookup to
  data for 90% of reads on this scene, and the cap adds about 130 clocks of
  margin to that.

The generator and its seed are in the testbench. Keys K, evaluated pairs P and
Gaussian-view projections G are read from the performance counters.
