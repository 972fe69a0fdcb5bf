Front end: fetch, projection and SH color
=========================================

The front end turns the scene's 128-byte records into projected splats and
their colors during pass one. Fetch reads each record once and issues it once
per view, view 0 first. Projection and SH color each take one Gaussian-view
per clock and keep the order in which fetch issued them, so the binner can
join the two output streams by position. Every arithmetic step uses the
binary32 operators of ``rtl/fp``, whose latencies are always taken from the
``FpXxxLat`` names of the package, so the schedules below follow any change
of an operator latency.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dgs_fetch.sv``
     - read requests, beat pairing, unpack, non-finite check, fork
   * - ``dgs_project.sv``
     - job registers, input, credits, job constants, cull tests, output buffer
   * - ``dgs_project_world.sv``
     - quaternion normalization, R times S, cull planes
   * - ``dgs_project_view.sv``
     - view-space position, mean, J times W
   * - ``dgs_project_cov.sv``
     - screen covariance, determinant, conic, radius
   * - ``dgs_sh.sv``
     - camera centres, input, coefficient delay, products, sums, clamp
   * - ``dgs_sh_basis.sv``
     - view direction and basis functions of degree 1 to 3
   * - ``dgs_front_pkg.sv``
     - schedules, job fields held by projection, binary32 constants, exact
       sign and power-of-two helpers
   * - ``dgs_front_outbuf.sv``
     - RAM queue with a 4-entry head FIFO behind a non-stalling pipeline

Fetch
-----

At job start fetch loads the scene base and twice the Gaussian count as the
number of beats to read. Each request is the longest burst of 16, 8, 4, 2 or
1 beats that is aligned to its own size and does not run past the last
record. A base that is only 64-byte aligned therefore starts with a one-beat
burst, and the tail steps down the same way. A new request can leave every
clock, and fetch has no limit of its own on reads in flight because the port
raises ready only when it has reserved the beats. An outstanding-beat counter
tells when the last beat is back.

Beats are paired by a parity bit that counts every beat, error beats
included. The first beat of a record waits in a register and the pair moves
into a 1,024-bit raw register. From there the record is unpacked in one
clock: 59 binary16 conversions and the binary32 fields are selected by the
job's format, and every used field is checked for an all-ones exponent. A
record is marked non-finite when a used field is infinite or NaN, or when all
four rotation components read as zero (zero or subnormal), which is the case
where the squared length is zero once projection has prescaled the
quaternion. ``perf_nonfinite_o`` pulses once for such a record. A record
with an error beat is dropped, because the job is then being flushed.

The unpacked record is held in one register and issued once per view. Each
issue writes both the geometry FIFO and the SH FIFO (two entries each), so
one consumer can run two items ahead of the other before it blocks. Unpacking
can take a record every clock. The port delivers one every two clocks, which
with two views is one Gaussian-view per clock.

Projection
----------

Projection takes the job fields it uses into registers of its own on every
clock, which hold the new job in the start pulse's clock because the
control unit holds the job from the clock before: the view matrices, focal lengths and principal points of both
views, the cull planes and their enables, the viewport, DILATION, K_SIGMA,
NEAR, ALPHA_MIN and GUARD. Every path from a job field into an operator
therefore starts at a register inside the unit, not at ``job_i``.

Projection accepts an item only when its output buffer has a free entry for
it and for every item in flight, because no operator can stall. A credit
counter counts items from acceptance until they leave the output buffer. The
buffer holds ``1 << clog2(ProjLat + 8)`` entries (128), enough to run at one
item per clock with no backpressure. It is a two-port RAM through
``dgs_ram_1r1w`` with a 4-entry flop FIFO at its head. Up to 8 bits past a
whole number of 64-bit columns go to a second wrapper beside it, which stays
in flops. The 259-bit projection output therefore takes a 256-bit RAM of 4
macros and 3 bits in flops, where one RAM would need a fifth macro.

The world-space part (quaternion, rotation, R times diag(scale) and the cull
planes) reads operand registers that load only for a view-0 item. A view-1
item meets the held operands, so the world pipe hands it the result of its
own Gaussian's view 0 without a new computation and without its datapath
toggling. With one view every item is view 0 and the world pipe takes one
Gaussian per clock. The same structure therefore runs one Gaussian-view per
clock with one or two views.

Before it is normalized, the quaternion is scaled by the power of two that
brings its largest component into [1, 2). The scaling is exact and does not
change the normalized result, but without it a quaternion with components
below 2^-63 or above 2^63 loses some of its squares to underflow or overflow
and gives a rotation that is not orthonormal.

The view part computes x, y and z with the specified sequence
``((m0*px + m1*py) + m2*pz) + m3``, each step a rounded binary32 operation,
so the depth is bit-exact to the specification. Then follow 1/z by the
reciprocal, the mean ``u = (fx/z)*x + cx`` by multiply-add, and the two rows
of J times W. One view select register drives the operand selects of all
twelve products of J times W, so these multipliers have the split stage. The
rows then leave one clock after ``ProjJacobianLat``, at ``ProjMergeLat``
together with the world part, and need no delay line before the covariance.
An elaboration check stops a build where they would come after the merge.
The covariance part forms N = (J W)(R S), a 2x3 matrix, so that
Sigma_2 = N N^T. We compute the determinant as the sum of the squared 2x2
minors of N plus ``d*(Sxx + Syy) + d^2`` for the dilation d, with Sxx and
Syy taken before the dilation is added. Every term is non-negative, so a needle-thin splat does not lose its small eigenvalue to
the cancellation of ``Sxx*Syy - Sxy^2``. For the same reason ``m^2 - D`` is
computed as ``h^2 + Sxy^2`` with h half the difference of the diagonal. The
conic follows as ``e = 1/Syy``, ``r = -Sxy*e`` and ``a = Syy*(1/D)``, and
the radius as the ceiling of ``k*sqrt(m + sqrt(max(0.1, h^2 + Sxy^2)))``,
saturated at 2,047. The specification leaves the order of these steps free.
The floor at 0.1 takes two clocks, the compare and then the choice, and the
square root reads the floored value straight from its register, because the
seed table and first product of the root fill most of a clock.

Job constants (W + g, H + g, d^2 and the viewport in binary32) come from
operators whose inputs are the job registers. The unit holds ``geo_ready_o``
low for ``1 + max(FpCvtLat + FpAddLat, FpMulLat) + 1`` clocks (5) after job
start, one for the job registers and the rest while the constants settle.
The offscreen test compares the mean with the integers -r, W + r and H + r
converted to binary32, which is exact. The cull reason is chosen at the
output in the order NONFINITE, PLANE, NEAR, GUARD, DET, ALPHA, OFFSCREEN.

SH color
--------

At job start a sequencer with one multiply-add computes ``W^T t`` for both
views (18 chained terms, one every ``FpMulSplitLat + FpAddLat + 1`` clocks,
108 clocks with the present latencies) and keeps it as the negated camera
centre. The unit holds ``sh_ready_o`` low until then. The first record comes
back from memory later than that at the measured scene's 150-cycle latency.
The multiply-add's operands come through the view and term selects, so its
multiplier has the split stage.

Per item, ``p - c`` is normalized with the reciprocal square root and the
basis is built from the direction by products, sums and multiply-adds, with
every basis function aligned to one latency. At degree 3 each direction
register feeds six multipliers, so every multiplier that takes the direction
has the split stage. The basis therefore arrives one clock after the package
schedule (``ShDirLat`` plus ``ShBasis1Lat``, ``ShBasis2Lat`` or
``ShBasis3Lat``), and ``dgs_sh`` passes that latency to ``dgs_sh_basis``,
which stops elaboration if it differs from its own. The coefficients wait
for the basis in a 32-entry RAM whose read address trails a free-running write
pointer by one clock less than that latency, so the coefficients are not
carried through a delay line. The read data is registered before the
multipliers, which keeps the RAM wrapper's read select out of their first
stage. Then 48 multipliers with the split stage form the products, because
in the block run the path from a coefficient register into a 24 x 12 partial
product missed the clock (see ``doc/timing.rst``). Products past the job's
degree are replaced by +0 under a mask register that each channel and half
word has a copy of, three adder trees of 16 leaves sum each channel, and 0.5
is added. The first adders of each tree align in a stage of their own,
because the mask select in front of them was the latest path of the block's
synthesis. The clamp sends negative values and NaN to +0 and values of
1.0 and above to 1.0. With ``ShDegreeMax = 0`` only the DC term is built: no
camera sequencer, basis or coefficient RAM.

Flush, idle and reset
---------------------

On ``job_flush_i`` fetch stops issuing requests and work, drops its raw and
record registers and FIFOs, and keeps taking beats until none is outstanding.
Projection and SH clear their valid pipes (each a ``dgs_valid_delay`` line
with the flush as its clear), credits and output buffers and
take and discard their inputs. Each ``idle_o`` is high when the unit holds no
work of the job: for fetch no request to issue, no beat outstanding and all
stages empty, for projection and SH no credit in use and no job setup
running. Control state has an asynchronous reset. Datapath flops and RAMs
have none, and nothing depends on their initial value.

Latencies and rates
-------------------

The figures are for the present operator latencies (add and multiply 2,
multiply with the split stage 3, multiply-add 4, reciprocal and reciprocal
square root 5, square root 6, conversion 1). The measured ones were taken by
``make test-front``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Latency (clocks)
     - Rate
   * - Fetch
     - 4 from the first beat of a record to its first Gaussian-view,
       measured
     - 1,000 Gaussian-views in 1,004 clocks after the first beat (two views,
       no backpressure, 150-cycle memory), measured
   * - Projection
     - 66 from input handshake to output valid, measured (``ProjLat`` = 62
       inside)
     - 600 Gaussian-views in 666 clocks with one view and none refused,
       measured
   * - SH color
     - 45, measured (``ShLat`` = 41 inside), and 10 with ``ShDegreeMax = 0``
     - 600 Gaussian-views in 645 clocks with one view and none refused,
       measured
   * - SH camera
     - 18 x (``FpMulSplitLat`` + ``FpAddLat`` + 1) = 108 after job start
     - once per job

Error bounds against float64
----------------------------

The testbench compares every Gaussian-view with a float64 reference written
from the specification, which computes the depth with the specified binary32
sequence and everything else in float64. A value is checked only when both
sides report no cull, because the fields of a culled record are unspecified.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Worst seen, seeds 1 to 3
   * - depth
     - bit-exact
     - bit-exact
   * - mean u, v
     - 1e-4 px + 4e-6 x (abs(u) + abs(v))
     - 6e-5 px
   * - conic a, e
     - 2e-3 relative
     - 4.3e-6
   * - conic r
     - 2e-3 x max(abs(r), 1)
     - 7.6e-6
   * - radius
     - within 1
     - 1
   * - color
     - 1e-5 absolute
     - 6.9e-8
   * - opacity
     - exact
     - exact
   * - cull reason
     - equal, except when the reference is within 1e-4 (relative) of a plane,
       near, guard or determinant threshold, or when the edge of the
       radius square is within 1.01 px of a viewport edge
     - up to 16 per job, all in the job without dilation, where flat splats
       have a determinant of exactly zero and the reference a rounding residue

Over the sweep of seeds 10 to 50 the worst values were 6.8e-5 px for the
mean, 1.0e-5 for conic a and e (in the job at the least dilation), 8.8e-5
for r and 8.2e-8 for color, with up to 19 threshold cases in the job without
dilation and none elsewhere.

The conic bounds were set well above the errors seen, so that they hold for
needle-thin splats in other scenes too. In the job made only of needles the
error of a stayed below 4e-6, which the minor form of the determinant makes
possible.

Tests
-----

``make test-front`` runs ``tb_front`` three times: seed 1, seed 2 with
``ShDegreeMax = 0`` and seed 3. Each run takes a few seconds in the
simulator and checks these jobs in turn.

- Projection and SH driven directly from the testbench with one view and no
  backpressure, counting refused inputs and cycles, then two views with 30%
  corner cases.
- Fetch at 150-cycle memory latency with no backpressure, for the rate.
- Every Gaussian a needle (eigenvalues 20,000 to 90,000 and 0.5 px^2 at 40
  to 50 degrees), and every Gaussian straddling the near plane.
- Fetch with FP16 records from a base that is only 64-byte aligned, random
  request and data stalls, random memory latency of 4 to 60 clocks and
  random output backpressure. Fetch with FP32 records and one view.
- One job for each SH degree up to ``ShDegreeMax``.
- A job without dilation, which must show determinant culls, and a job with
  DILATION at 0x3A80_0000 (2^-10), the least a job may have, where flat
  splats have conic coefficients near 2^10.
- A flush after an error beat in mid-job, which must drain every unit to
  idle, then a normal job. A reset in mid-job, then a job that starts in the
  first clock after reset.

The corner cases are Gaussians near or behind the near plane, outside the
guard band, just offscreen, below the minimum opacity, tiny, with saturated
radius, flat (two zero scales), culled by the enabled plane, and non-finite
(infinite position, scale, rotation or opacity, an infinite coefficient below
or above the job's degree, and a zero rotation), and quaternions with
components near 2^-64, 2^-126 or 2^70. The testbench checks every fetch
output field bit for bit against its own decoding of the record, the order
and ``last`` marking of all four streams, and the ``perf_proj_o``,
``perf_cull_o`` and ``perf_nonfinite_o`` counts. The memory model checks
burst length, alignment and range. A cycle watchdog ends a hung run.

The testbench also builds and passes in Verilator 5 with ``--binary --assert
--timing -Wall`` and ``dv/unit/front/tb.vlt``, whose waivers cover testbench
code only, each with its reason. A sweep of seeds 10 to 40, and of seeds 41
to 50 with ``ShDegreeMax = 0``, passed in the simulator of record.

The job registers and the extra clock of the discriminant floor must not
change a result. With seeds 1, 2 (``ShDegreeMax = 0``) and 3 we wrote every
projection output record of the testbench to a file, for this RTL and for the
RTL before those two changes, and compared the files. All records are equal
bit for bit. The only differences lie in the two jobs that the testbench cuts
short by a flush and by a reset, where the number of records that leave the
unit before the cut differs by one, because the latency differs by a clock.
The split multiplier stages in SH and in J times W were compared the same
way, for projection and color records, against the RTL before them. Every
record that both give is equal bit for bit, and only the flush and reset
jobs differ, by up to seven records that leave before the cut. Synthesis
lint of ``dgs_fetch``, ``dgs_project`` and ``dgs_sh`` found no latch, loop,
undriven or multiply driven net.

To see that the testbench notices faults, we applied the deliberate test
bugs below one at a time to a copy of ``rtl/front`` and ran seed 1. None of
them is a switch in the design.

.. list-table::
   :header-rows: 1

   * - File
     - Deliberate test bug
     - Result
   * - ``dgs_project_view.sv``
     - depth sums ``m0*px + m2*pz`` first
     - depth mismatch
   * - ``dgs_project.sv``
     - GUARD before NEAR in the reason order
     - cull reason mismatch
   * - ``dgs_project.sv``
     - left offscreen edge tested as ``u < r``
     - cull reason mismatch
   * - ``dgs_project.sv``
     - credit limit ``<=`` instead of ``<``
     - ``CreditInRange`` assertion
   * - ``dgs_project_cov.sv``
     - minor as a sum instead of a difference
     - conic mismatch
   * - ``dgs_project_cov.sv``
     - floor takes the discriminant one clock early
     - ``DiscFloored`` assertion and radius mismatch
   * - ``dgs_project_world.sv``
     - no quaternion prescale
     - conic mismatch on a tiny quaternion
   * - ``dgs_fetch.sv``
     - burst length may pass the last record
     - memory model range check
   * - ``dgs_fetch.sv``
     - last used coefficient not checked for non-finite
     - non-finite flag mismatch
   * - ``dgs_fetch.sv``
     - rotation counted as zero up to exponent 1
     - non-finite flag mismatch
   * - ``dgs_fetch.sv``
     - ``last`` one record early
     - ``last`` flag mismatch
   * - ``dgs_fetch.sv``
     - beat parity frozen during flush
     - not caught, because job start clears the parity before any later job
   * - ``dgs_sh.sv``
     - products past the job's degree not masked
     - color mismatch
   * - ``dgs_front_outbuf.sv``
     - head FIFO read ahead by two more entries
     - ``HeadOverflow`` assertion

Timing
------

``make synth-project`` and ``make synth-sh`` synthesize ``dgs_project`` and
``dgs_sh`` alone at the slow corner against ``syn/dgs_top.sdc``, with the
RAMs built from the platform's macros. The figures below are from both
targets with ``SYN_THREADS=2 SYN_STA=0``, so the netlists of this RTL were
not timed.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``synth-project``
     - ``synth-sh``
   * - cells, registers
     - 308,679, of which 41,825 registers
     - 216,250, of which 31,551 registers
   * - area
     - 43,829 um^2
     - 33,245 um^2
   * - setup slack, synthesis estimate
     - +3 ps
     - +60 ps

The latest path of ``synth-project`` runs from the view bit of the input
register (``in_q``) through the view select into the first stage of a
view-space product (``u_view.g_row[2].g_col[1].u_mul``). These nine products
keep the 24 x 12 form, because a split stage there would add a clock to
every later step of the projection schedule. Before the J times W products
took the split stage, the latest path ran from the item delay line
(``u_meta_out``), one of whose stages equals their view select, into
``u_view.g_jw_row[0].g_jw_col[1].u_cross_term``. The first stages of the
other adders, multipliers and root seeds lie within a few tens of
picoseconds of the latest path, because synthesis trades the time left over
for area.

The latest path of ``synth-sh`` runs from a coefficient register into a
24 x 8 product of a colour multiplier
(``g_channel[1].g_product[14].u_mul``). Next come the reciprocal square root
into the direction product (+63 ps) and a basis result into a colour
product (+69 ps).

On an earlier RTL, ``make sta-project`` gave +148 ps of netlist setup at the
slow corner and -19 ps of hold at the fast corner. Every hold failure of
that netlist lay at the write pins of the output buffer's macros, which the
RAM wrapper drives straight from its write register (see
``doc/timing.rst``). Hold buffers at those pins are left to layout, which has
not been run for this unit.

Known weaknesses
----------------

- The synthesis estimate of ``make synth-project`` meets the 2,080 ps clock
  by only 3 ps, on the view select into the view-space products, and
  netlist hold failed by 19 ps at the output buffer's macro pins on an
  earlier RTL until layout repairs it.
- The projection holds about 107 multipliers, 75 adders, 3 reciprocals, a
  reciprocal square root and two square roots, and its delay lines hold
  several thousand flops. The radius ceiling is a 24-bit shift and increment
  in one clock.
- Records with binary32 subnormal fields are read as zero, as the operators
  do, so a rotation of subnormal components is culled as non-finite where a
  float64 model would project it.
- When p equals the camera centre, the SH direction is undefined and the
  color is whatever the NaN clamp gives (0).
- The flush test cannot choose how many reads are still in flight, because
  fetch issues requests faster than the memory model answers them.
