Verification plan
=================

Top-level testbench
-------------------

The top-level testbench ``tb_top`` drives ``dgs_top`` through its ports only. A
C++ shared library, loaded over DPI-C, holds the AXI4 memory model, the scene
generator and the float64 reference model of ``dv/model``. A test loads a
scene into the memory model, writes the scene's staging registers through the
AXI4-Lite driver, submits the job and waits for the interrupt. It then reads
the status words and compares every pixel of every enabled plane of every
view with the model.

The files are in ``dv/top``:

- ``tb_top.sv`` with the clock, reset, driver, assertions and watchdog, and
  ``tb_top_tests.svh`` with the test sequences.
- ``dgs_tb_pkg.sv`` with the register map and the DPI-C imports.
- ``axi_mem.cpp`` with the memory model and ``dpi.cpp`` with the glue to the
  model and the comparisons.
- ``axi_mem_test.cpp`` and ``dpi_test.cpp``, the C++ self-tests of the
  memory model and of the comparison code.
- ``top.mk`` with the make targets, ``tb.f`` with the file list and
  ``tb.vlt`` with the testbench's Verilator lint waivers and their reasons.
- ``tb_cover.sv`` with the functional coverage model and ``tb_cov.vlt``,
  which keeps line coverage off the testbench, both for the coverage build
  only.

The same testbench builds in Verilator (``--binary --timing --assert`` with
``tb.vlt``, the four C++ sources of the library and the model on the command
line) for coverage, and takes the same plusargs. The smoke builds of
``top.mk`` mark the blend lane as a hierarchical block (``tb_hier.vlt``).
Verilator 5.052 verilates such a parameterized block again inside the top
level, so the coverage build leaves it out (see Coverage).

Every simulation starts the design from a random two-state register state and
applies reset at once. A test ends with one line, ``TEST name: PASS`` or a
fatal ``TEST name: FAIL`` with the count of testbench errors. A failed
assertion of the design also makes the simulator exit with an error, even
where the testbench's own checks passed.

Register driver
~~~~~~~~~~~~~~~

The driver changes signals at the falling clock edge. A write presents AW and
W together, AW first or W first, picked at random per write, with a gap of up
to two cycles before the second channel, and holds BREADY and RREADY low at
random. A test can also make it hold them low in runs of up to a set number of
cycles. Every response code is checked. The driver keeps a copy of every
staging register that software wrote, and that copy is what the model gets.

Memory model
~~~~~~~~~~~~

The memory is sparse and byte addressed. Each cycle AWREADY, WREADY and
ARREADY can be low at random, optionally for a random run of cycles once a
stall begins, R and B can have gaps, and each burst gets its
own latency. Responses leave in any order across IDs and in order within an
ID. An error can be injected on an address range for reads or for writes,
optionally armed by the first write to a second range, with SLVERR or DECERR.
Lanes of a 32-byte read outside the transfer carry noise.

The model counts writes per byte and checks these rules. A broken rule is an
error of the test.

.. csv-table::
   :header: "Rule", "Check"

   burst type, INCR on AR and AW
   size, "AxSIZE 6, or 5 with one beat for reads only"
   length, "1, 2, 4, 8 or 16 beats"
   alignment, "address aligned to beats x 64 bytes, or 32 for a narrow read"
   4 KB, no burst crosses a 4 KB boundary
   WLAST, set on the last beat of each burst and on no other
   strobes, only on byte lanes that the beat addresses
   read IDs, an ARID is not reused while a read with it is in flight
   fence, no read covers bytes of a write whose response has not been taken

Concurrent assertions in ``tb_top`` check valid held and payload stable until
ready on all five AXI4 channels and all five AXI4-Lite channels, AxCACHE 0011
and AxPROT 000, known control outputs after reset, and that no AXI4 valid and
no AXI4-Lite ready is high while reset is asserted or in the two cycles after
its release. After the first reset the check starts at the first clock edge
in reset, because a random start state can leave the internal reset low with
no edge for the flops to act on, which only a simulator shows.

Output checks
~~~~~~~~~~~~~

.. csv-table::
   :header: "Plane", "Rule"

   "color, RGBA8", "at least 99.9% of channels within 1 LSB of the model, none beyond 4"
   "color, FP16", at least 99.9% of channels within 2 ulps
   transmittance, "at least 99.9% within 1.1e-3 (1 - T) + 1.2e-5 of the model's T, none beyond 1/32"
   expected depth, "at least 99.9% within 3.3e-3 z_far + 2^-16 D, where z_far is the farthest splat that the model blends at the pixel"

The binary32 tolerances and their derivation are in the block specification
(Accuracy targets). The log gives the error of these planes in whole
tolerances, so 1 is within. Every pixel byte of an enabled plane must be written
exactly once. The 256 bytes before and after each plane and the padding at
the end of each row are filled with a pattern before the job and must keep
it. No byte outside the planes, the record arrays, the key buffer and the
spill area may be written, and a job refused with PARAM may write nothing and
read nothing. The status word, its tag and STAT_KEYS are checked, and for a
single job PERF_PROJECTED, PERF_CULLED, PERF_NONFINITE and PERF_TILES must
equal the model's and PERF_KEYS must equal STAT_KEYS.

A cycle watchdog ends the simulation with a fatal error when jobs do not end
within a bound computed from the model's counts. The bound is
(20,000 + 2W) x F cycles, where W counts 4 per Gaussian-view, 4 per key,
2 x 256/Lanes per pair, 64 per tile, 4 per Gaussian and 4 per key moved
through memory runs, and F is 1 for plain memory timing and up to 8 for
random timing. A list of L keys past the sort entries moves L x (P + 2)
keys, where P is its number of spill passes. On expiry it prints, per plane,
the tiles written so far and their accuracy, so that a hang reduces to a tile.
With ``+PROGRESS=N`` the testbench prints the same tile counts and the burst
counts of the memory model every N cycles, for runs too long to wait for the
watchdog.

Long lists
~~~~~~~~~~

The model bounds each tile list from both sides. The lower bound counts the
splats with a pixel center of the tile inside the viewport and within the
support, as blending sees them. The upper bound counts the splats whose
square of half-side radius + 1 around the mean meets the tile, which covers
the binner's margin and a binary32 mean and radius. The spill area that a
job needs is computed from each bound with the formula of the specification,
and the model predicts SPILL when SPILL_SIZE is below the need of the lower
bound. When SPILL_SIZE lies between the two needs, the status depends on the
binner's margin, and a test of such a job fails. Otherwise the image is the
normal image, whatever the list lengths.

The scenes ``exact_lists``, ``spill_termination`` and ``read_ahead`` place
their long-list splats within a pixel of a tile's center with a radius of at
most 5 pixels, so both bounds give the same length and the lists have the
lengths that the scene names. Their variant selects the sort entries S that
the lengths are cut for. ``model-selftest`` checks those lengths, the spill
formula and the SPILL boundary.

Every job is also checked against the spill rules: a job whose lists all fit
the build's sort entries by the upper bound may not write any byte of the
spill area.

Abort phases
~~~~~~~~~~~~

The registers show only whether a job runs, so the abort tests tell the phase
of a job from its memory traffic. Each phase of the job flow reads and writes
its own objects, and the testbench counts the accepted bursts and bytes per
object. A test writes ABORT once the counts reach its point:

.. csv-table::
   :header: "Phase", "Abort point", "Must still hold when the abort is issued"

   fetch and projection, a quarter of the scene bytes read, "scene not fully read, no key-buffer write"
   binner pass one, half of the 2D record bytes written, no key-buffer write
   binner pass two, two key-buffer write bursts, no plane write
   sort and blend, a quarter of the plane row bursts written, less than half written
   last tiles, all but 32 plane row bursts written, not all written

A point that is passed before the abort is issued fails the test. The
interface does not say whether an aborted job issues new work after the
abort, nor what STAT_KEYS holds for it, so the tests print the plane bursts
written after the abort point and the keys and check neither.

``test-top-abort-error`` writes ABORT while a job drains its transfers after
an error response, once on a fetch read and once on a tile writer write,
with a second job queued. The running job must keep MEM and the queued job
must post ABORTED. The ports do not show when the design has detected an
error, so the ABORT is written 16 clocks after the design took the error
response, and the test fails if the job had posted by then.
``test-top-abort-start`` writes ABORT 0 to 7 clocks after the response of a
SUBMIT to an idle block, so that some aborts meet the job while it loads.
The ports cannot show which of them did, so the test reports the aborts
accepted before the job's first memory access.

Two tests stop the binner between or inside its passes and then start a
job of another shape. The ports show neither the read-back's buffer nor band
planning, so both place the stop from the traffic and sweep it:

- ``test-top-stop-readback`` marks the read bursts into each view's record
  array by ID and logs the edges of their good beats. A stop with a good
  beat of its view in the 8 clocks up to the stop point counts as a hit,
  because the read-back is then likely to hold records that the coverage
  block has not taken.
- ``test-top-stop-plan`` matches write responses to their bursts by ID and
  takes the end of pass one from the last record response. A stop counts as
  a hit when the stopped job's PASS1_CYCLES is as long as that of a clean job
  of the same scene and timing, so pass one was over, and no key-buffer write
  request has been made. Its log gives each stop point in clocks after the
  last record response, with PASS1_CYCLES and CYCLES of the stopped job.

Waiting streams and requests at a stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stop can meet a unit whose output waits for its consumer, or a client whose
request waits for the memory port. The stop limits of the interface count a
held request only for fetch, the binner's read-back and the sorter on reads
and for the sorter and the tile writer on writes, so splat fetch and the
binner's writes may withdraw an offered request at a stop.
``test-top-stop-outbuf`` and ``test-top-stop-withdraw`` drive stops into
these states and watch them with testbench monitors on internal names:

- the handshake of the projection's and the SH unit's output buffers
  (``u_project.u_outbuf``, ``u_sh.u_outbuf``), where a flush clock after a
  clock with valid high and ready low counts as a hit;
- the memory port's client request lines, where a request of splat fetch or
  of the binner's writes that falls without a grant counts as withdrawn.

Neither test therefore runs on the gate-level netlist. At a write latency of
30 clocks the binner's write request of the job waited for the port in a
single clock, so the binner case uses 200 clocks. The port's 32 writes in
flight then fill with plane writes of the first band while the binner writes
the keys of the second, and its key writes wait for a slot for over 100
clocks. The testbench counts the writes in flight from the AW and B
handshakes and sweeps the ABORT from the clock in which they reach 32. A
sweep of 0 to 140 clocks in steps of 5 on simulator seed 95 met a waiting
binner request at every delay from 10 clocks on in the default build and at
every delay up to 120 clocks in the 64-lane build.

Pass-two count
~~~~~~~~~~~~~~

Status INTERNAL can only be reached by breaking the rule that software leaves
the scratch objects alone while a job runs, because both passes compute
coverage in one block from the packed record. ``test-top-internal`` tracks
the W beats of each burst in AW order and marks every 32-byte record that a
beat writes. Once every 2D record of both views has reached memory, pass one
is over, and the test rewrites every record of view 1. View 1 is read back
only in its own bands, after those of view 0, and the test fails if any
record of view 1 was read or any plane written before the rewrite.
``test-top-internal`` clears byte 31 of each record, which holds the valid
bit, so that pass two finds no splat where pass one counted keys.
``test-top-internal-more`` writes a valid round splat of radius 30 at the
viewport center into each record, so that pass two finds keys in tiles that
pass one counted empty.

The job must post INTERNAL with its tag, with no transfer outstanding at the
post and none after it, no byte changed around its planes or outside its
objects, and MEMERR_INFO clear. PERF_PROJECTED, PERF_CULLED and
PERF_NONFINITE must equal the model's, since pass one ran on unchanged
records, PERF_TILES may not exceed the model's, PERF_KEYS must equal
STAT_KEYS and PERF_CYCLES must hold after the post. The same job then runs
with a second job queued behind it, which must render the model's image.

The binner's own assertion that both passes count alike (``count_check``)
fires on this job, so the test turns that one assertion off from the
rewrite until the job has posted.

Tests
-----

Each test is a make target, and ``TOP_TESTS`` holds every one that the
table does not mark as outside it. A test listed under the failing tests of
the known issues still runs in ``make test``, and its failure does not fail
the target (``KNOWN_FAIL``).

.. csv-table::
   :header: "Target", "Content", "Rows"

   ``test-top-axi-mem``, "memory model self-test: data, order, hold rule, rule checks, errors",
   ``test-top-dpi``, "comparison self-test on model output written through the port, with planted errors of 1 and 5 LSB, a transmittance half a tolerance and 1/16 off, depths two tolerances off on 1% of the pixels, a repeated write, a guard byte and a stray write",
   ``test-top-regs``, "reset value and response of every offset, read-write registers, strobes, address bits 1:0, read-only, write-only and unmapped offsets, idle ABORT, AW and W in each order, read and write of one register in one cycle",
   ``test-top-smoke``, one stereo job through all ten units, R1
   "``test-top-fp32``, ``-fp32-sh0``, ``-fp16-out``, ``-planes``, ``-one-view``, ``-one-view-unused``, ``-nonfinite``, ``-cull-planes``", "record and output formats, depth and transmittance planes, one view with view 1 left invalid, non-finite fields, cull planes",
   ``test-top-keybuf``, "a tile row that does not fit a key-buffer half, status KEYBUF and no plane write",
   ``test-top-queue``, four queued jobs of one scene with new poses and moved planes, R6
   ``test-top-reset``, "reset in mid-job, a read in the first cycle after release, a write in the first cycle after a second reset, then a clean job",
   ``test-top-random-mem``, "one job at a fixed 150-cycle latency, then with latency of 1 to 400 cycles, 40% backpressure on every channel and reordering, compared byte for byte", "R3, R10"
   ``test-top-mem-error``, "errors on fetch, binner, sorter, splat fetch and tile writer traffic, status MEM, MEMERR registers, nothing outstanding at the status post, then a clean job", R9
   ``test-top-queue-full``, "nine jobs, a refused tenth, ABORT with SUBMIT, nine ABORTED words in order, a submit refused with nine unread words, then a clean job", R8
   ``test-top-param``, "fourteen invalid jobs of the model plus an FP16 stride that is not a multiple of 128, each PARAM with no memory access, then a clean job",
   ``test-top-dilation``, "a job at DILATION = 2^-10 with needles of zero thickness on rows and columns of pixel centers and needles 1/1000 pixel thick at random angles, with all three planes, then DILATION 0x3A7F_FFFF, 0, -0.5, +inf and NaN, each PARAM with no memory access and followed by a clean job",
   ``test-top-memerr-clear``, "fetch reads fail until one error is taken, MEMERR_INFO is read and cleared while the job drains, reads fail again, and the capture must name the first error after the clear (client, direction, address); a second job cleared after its only error, and an error-free job, must end with nothing captured", R9
   "``test-top-equal-depths``, ``-near-straddle``, ``-needles``, ``-needles-det``, ``-fullscreen``", "corner-case scenes of the model; ``-needles-det`` runs at the smallest legal dilation, 2^-10, where Gaussians of zero size have a determinant of 2^-20 and must be drawn, not culled", "S1, S5"
   "``test-top-long-lists``, ``-long-lists-short``", "a list of about 4,400 keys past the default build's sort entries, and one of about 2,600 below them, each rendered and compared with the model",
   "``test-top-exact-lists``, ``-exact-lists-pass``, ``-exact-lists-default``", "lists of exactly S - 1, S, S + 1, 2S and 3S + 5 keys, or 16S + 1 keys with a spill pass, over three bands, on the 1,024-entry build, and lists of S, S + 1 and 2S keys with S = 4,096 on the default build",
   "``test-top-long-random-mem``, ``-long-identical``", "the exact lists at a fixed latency and under random timing, compared byte for byte, and one long-list scene on the 4,096-, 2,048- and 1,024-entry builds, compared byte for byte",
   "``test-top-spill-term``, ``-spill-term-passes``", "a tile of 3S + 171 or 20S + 160 keys that the model ends after 76 splats, so it terminates while it streams from memory runs, between long tiles and before a further band of long tiles, then the same job again under random timing as the next job, compared byte for byte", R7
   ``test-top-spill-small``, "SPILL_SIZE of one burst (SPILL, no spill byte written), one burst short of the need (SPILL after earlier tiles spilled, nothing written past SPILL_SIZE) and exactly the need (the image)",
   ``test-top-spill-mem-error``, "SLVERR on the sorter's run writes and then its run reads, status MEM, the MEMERR registers, nothing outstanding, then a clean job", R9
   "``test-top-read-ahead``, ``-read-ahead-default``", "lists of 5,000 and 400 keys at S = 4,096 (1,250 and 100 at S = 1,024) back to back in tile order, at a fixed latency and under random timing, compared byte for byte", S2
   "``test-top-band-split``, ``-band-cap``, ``-band-keybuf``", band splits by key-buffer size and band cap,
   "``test-top-term-merge``, ``-term-merge-passes``", termination of a tile while its long list is merged on chip, R7 in part
   "``test-top-lanes64``, ``-lanes128``, ``-sort1024``, ``-sort2048``, ``-sh0``, ``-sh0-param``", "the other builds, set by defines on the simulator's command line",
   "``test-top-lanes-identical``, ``-bands-identical``", "raw output bytes of 256, 128 and 64 lanes, and of three band splits of one scene, compared byte for byte",
   "``test-top-abort-fetch``, ``-abort-pass1``, ``-abort-pass2``, ``-abort-blend``, ``-abort-last``", "a stereo job aborted while its records are fetched, in binner pass one, in pass two, while tiles are sorted and blended, and while its last two tiles are written, with a second job queued behind it; both post ABORTED with their tags, the interrupt rises, nothing is outstanding or issued after the posts, no byte outside the job's objects or around its planes changes, then a clean job",
   ``test-top-abort-error``, "ABORT while a job drains after a fetch read error and after a tile writer write error, with a second job queued; MEM for the running job, ABORTED for the queued one, MEMERR registers, nothing outstanding or issued after the posts, then a clean job",
   ``test-top-abort-start``, "eight jobs, each aborted 0 to 7 clocks after its SUBMIT to an idle block; each posts ABORTED and leaves nothing in flight, then a clean job",
   ``test-top-abort-load``, "thirteen jobs, each aborted 0 to 12 clocks after the write response of its SUBMIT to an idle block, so that ABORT meets the popped job while it loads", R8
   ``test-top-stop-readback``, "sixteen stereo jobs of 40 Gaussians at 48 x 32 pixels under random latency and backpressure, each stopped in pass two by SLVERR or DECERR on beat 0, 1, 15, 16, 17 or 19 of either view's record read-back, or by ABORT once 4 or 17 good beats of the view have been read, and each followed by a job of 6 Gaussians over the same records; MEM with the binner's capture or ABORTED, the stop limits, STAT_KEYS and every next job against the model, on the default build", R9
   ``test-top-stop-plan``, "thirteen stereo jobs at full memory rate, each aborted 34 to 70 clocks after the last record write response of pass one in steps of 3, so that ABORT meets band planning, each followed by a clean job; ABORTED, the stop limits, STAT_KEYS, nothing issued after the post and every clean job against the model, on the default build",
   ``test-top-stop-outbuf``, "a one-view job of 160 Gaussians at a fixed latency of 60 clocks, whose fetch takes DECERR on the last beat of one 16-beat scene burst, swept over bursts 4 to 11, and a stereo job whose AWREADY and WREADY are held low from its first record write, aborted 96 to 288 clocks later; MEM or ABORTED within the stop limits, the fetch client in MEMERR_INFO, nothing issued after the post, and each stopped job followed by a clean job against the model, on the default build; fails unless a MEM flush and an ABORT flush each met the SH unit's output waiting", "R8, R9"
   ``test-top-stop-withdraw``, "ABORT while ARREADY is held low for 20 to 60 clocks in the back end, SLVERR or DECERR on a splat-fetch read in six jobs with ARREADY high on 30% of clocks, and ABORT with every ready high and a write latency of 200 clocks, 16 to 80 clocks after the back end has filled the port's 32 writes in flight; MEM or ABORTED within the stop limits, splat fetch in MEMERR_INFO, nothing issued after the post, and each stopped job followed by a clean job against the model, on the default build; fails unless each of the three cases withdrew a request at least once", "R8, R9"
   ``test-top-axil-directions``, "a register read and a register write, each accepted while a response of the other direction waits on the host",
   "``test-top-internal``, ``-internal-more``", "records of view 1 made invalid, or all made into one wide splat, between pass one and pass two; status INTERNAL, the counters of pass one, nothing outstanding or issued after the post, the interrupt, then the same with a queued job behind it that renders the model's image",
   ``test-top-sh-degrees``, "one scene with strong higher coefficients at SH degrees 0, 1, 2 and 3, four jobs on the default build",
   ``test-top-formats``, "one view in FP16, one view in RGBA8 with depth and transmittance, two views and one view in FP16 with both planes, two views in RGBA8 with depth only and one view in RGBA8 with transmittance only",
   ``test-top-term-points``, "T_TERM = 0.5 and three tiles that terminate at an opaque splat placed first, in the middle and last in the tile's list; the model must drop exactly the 24 fillers behind the first two", R7 in part
   ``test-top-term-points-lanes64``, ``test-top-term-points`` on the 64-lane build, R16
   ``test-top-axi-backpressure``, "one view in FP16 with both planes at a fixed latency, then with ARREADY held low in runs of up to 200 cycles and 2,000 to 3,000 cycles of read latency, then with AWREADY and WREADY held so and 400 to 900 cycles of write latency, compared byte for byte; at most 128 reads and 32 writes in flight", R3
   ``test-top-axil-backpressure``, "a job during which one host thread reads STATE and PERF_TILES and another writes staging registers, with BREADY and RREADY held low for up to 300 cycles at a time; the staging writes read back and leave the job's output unchanged",
   ``test-top-throughput``, "the measured scene, with the figures below", "R4, R5, R11, R12, R13"
   ``test-top-throughput-lanes64``, "the measured scene on the 64-lane build, with the same figures; outside ``TOP_TESTS``",
   "``test-top-throughput-seed2``, ``-seed3``", "the measured scene on two more scene seeds; outside ``TOP_TESTS``",
   "``test-top-verilator-smoke``, ``-verilator-smoke-lanes64``", ``test-top-smoke`` built and run in Verilator on the default and the 64-lane build; outside ``TOP_TESTS``,
   "``test-top-verilator-fp16-out``, ``-verilator-spill-small``", "two scenes on the 64-lane, 1,024-entry build in Verilator, from random start states at which an empty splat stream's payload reached the raster setup; outside ``TOP_TESTS``",
   "``test-gl-smoke``, ``test-gl-reset-x``", "the synthesized netlist of the 64-lane, 1,024-entry build in the top-level testbench, with the figures in the timing notes; outside ``TOP_TESTS``",

Cover points
~~~~~~~~~~~~

The log reports these as ``COVER`` lines:

- a register read and write accepted in the same cycle (``test-top-regs``);
- jobs queued behind a running job (``test-top-queue``);
- a first memory error taken on each client (``test-top-mem-error``);
- a capture cleared while its job runs, and an error taken after that clear
  in the same job (``test-top-memerr-clear``);
- a memory error taken on a sorter run write and on a run read
  (``test-top-spill-mem-error``);
- an abort taken in each phase of a job (``test-top-abort-*``), and an abort
  while a fetch or tile writer error drains (``test-top-abort-error``);
- records rewritten between pass one and pass two, and status INTERNAL
  (``test-top-internal``, ``-internal-more``);
- an abort before a job's first memory access (``test-top-abort-start``);
- a read-back stop by error and by ABORT with a good record beat of its view
  in the 8 clocks up to the stop point (``test-top-stop-readback``);
- an ABORT after pass one and ahead of the first key-buffer write request
  (``test-top-stop-plan``);
- a job at each SH degree (``test-top-sh-degrees``);
- 128 reads and 32 writes in flight (``test-top-axi-backpressure``);
- register traffic in both directions under host stalls while a job runs,
  and a read or write accepted while a response of the other direction waits
  on the host (``test-top-axil-backpressure``);
- a MEM flush and an ABORT flush that meet the SH unit's output waiting
  (``test-top-stop-outbuf``);
- a splat-fetch read request withdrawn at an ABORT and at a splat-fetch read
  error, and a binner write request withdrawn at an ABORT
  (``test-top-stop-withdraw``).

Measurements
------------

``test-top-throughput`` runs the measured scene of the specification with a
fixed 150-cycle latency and no backpressure. It prints one line per figure,
``METRIC name value target pass|miss``. A missed target does not fail the
test, whose result is about correctness only.

.. csv-table::
   :header: "Metric", "Value", "Target"

   ``rgba8_within_1lsb_pct``, "channels within 1 LSB, percent", 99.9
   ``rgba8_max_lsb``, largest difference, 4
   ``accept_rate``, PERF_ACCEPT_CYCLES / PERF_WORK_CYCLES, 0.90
   ``job_cycles``, PERF_CYCLES, 1.2 x (PERF_PAIRS + PERF_PROJECTED)
   ``gather_bytes_keys``, 32 x PERF_GATHER_READS, "32 x PERF_KEYS / 2, not a requirement"
   ``gather_bytes_pairs``, 32 x PERF_GATHER_READS, 32 x PERF_PAIRS / 2
   ``pass1_cycles``, PERF_PASS1_CYCLES, PERF_PROJECTED

``test-top-throughput-lanes64`` prints the same lines for the 64-lane build.
The targets are those of the default build. With 64 lanes a splat takes four
clocks, so ``accept_rate`` cannot exceed 0.25 there and the lines of that
build are measurements only. One run took 392 s on the shared 8-core machine,
so the target is outside ``TOP_TESTS``.

Wait at tile changes
~~~~~~~~~~~~~~~~~~~~

Beside the PERF line of each job, the throughput targets print the clocks in
which the blend array waits for the next tile::

   WAIT job N: tile changes C, wait clocks W (mean M, largest X)

The figure has no target. A probe in ``tb_top_wait.svh`` takes it from the
ports of ``u_raster`` (``splat_valid_i``, ``splat_ready_o``, ``splat_tok_i``,
``term_valid_o`` and ``term_seq_o``). We define it as follows:

- A tile finishes in the clock in which the array takes its TokEnd or names
  it on ``term_valid_o``, whichever comes first.
- The head of a tile is the first item that the array takes from it, or its
  TokEnd when the tile is empty. TokStart is not a head, because the array
  takes the next tile's TokStart while the current tile runs.
- Every tile of a job after its first is a tile change. Its wait is the
  number of clocks after the clock in which the tile before it finished, up
  to and including the clock of its own head. A head taken in the clock of
  that finish, or earlier, gives a wait of 0.
- W is the sum of the waits of the job, M is W / C and X is the largest wait.

Tokens of a terminated tile that the array still takes are ignored, as the
array drops them. The test fails when the probe cannot parse a stream: an
item or TokEnd outside a tile started on its stream, a TokStart while the
stream's tile is open and not terminated, a tile on the stream of the other
parity, or a head out of sequence-tag order. It also fails when the probe
counts other than PERF_TILES tiles, or other than one change fewer. The
probe is armed only by the throughput test, so no other test runs these
stream checks, and the gate-level build has no array instance to probe.

The measured scene and the performance targets of the units gave these
figures, on the default build unless a row says otherwise. A missed target is
also in the known issues.

.. csv-table::
   :header: "Figure", "Result", "Make target", "Target"
   :widths: 30, 30, 20, 20

   "RGBA8 channels within 1 LSB of the model, measured scene", "100.0%, worst 1 LSB", ``test-top-throughput``, "99.9%, none beyond 4 LSB"
   FP16 channels within 2 ulps, 100.0%, ``test-top-fp16-out``, 99.9%
   "Output across 256, 128 and 64 lanes, and across three band splits", bit-identical, "``test-top-lanes-identical``, ``test-top-bands-identical``", bit-identical
   Output under random memory latency and backpressure, bit-identical, "``test-top-random-mem``, ``test-top-long-random-mem``", bit-identical
   "Output of a long-list scene across 1,024, 2,048 and 4,096 sort entries", bit-identical, ``test-top-long-identical``, bit-identical
   "Blend accept rate while a tile has work, measured scene", "0.9401 (127,390 of 135,502 cycles, commit b04f580); 0.9419 on commit a270e93 (runs of 256 keys, before the array's port registers); 0.933 and 0.934 on scene seeds 2 and 3, on RTL without the memory port's issue stages and the array tree", "``test-top-throughput``, ``test-top-throughput-seed2``, ``-seed3``", at least 0.90
   "Job cycles, measured scene", "192,495 against 200,868 (commit b04f580); 191,632 against 200,176 on commit a270e93; 190,717 against 197,762 and 190,945 against 198,224 on seeds 2 and 3, on RTL without the memory port's issue stages and the array tree", "``test-top-throughput``, ``test-top-throughput-seed2``, ``-seed3``", 1.2 x (pairs + projections)
   "Record-gather bytes, measured scene", "1,910,400 bytes against 2,038,240 (evaluated pairs) and 3,610,992 (keys), commit b04f580; 1,910,688 on commit a270e93", ``test-top-throughput``, at most pairs x 32 / 2
   "Pass one, measured scene", "40,336 cycles", ``test-top-throughput``, "(plan: G = 40,000)"
   "Blend array wait at tile changes, measured scene", "714 clocks over 511 tile changes (mean 1.40, largest 95), commit b04f580; 737 (mean 1.44, largest 125) on commit a270e93 (runs of 256 keys); 781 (mean 1.53, largest 127) on commit 0db29c8 (runs of 64 keys)", ``test-top-throughput``, "none, a measurement"
   "Binner pass two, measured scene", "7.58 keys per clock, view 0 scattered in 15,405 cycles", ``perf-binner``, (plan: two records per clock)
   "Scatter at 1440 x 1440, 524,288 Gaussians", "5.73 keys per clock in Morton order, 0.22 in random order", ``perf-binner-full``, "stereo job within 6.67 million cycles (met in Morton order only)"
   "Stream of a 20,000-key list from memory runs, 150-cycle memory", 1.000 key per clock, ``perf-sorter-long``, one key per clock
   "RGBA8 at the least accepted dilation (2^-10), needles on pixel rows", "100% within 1 LSB, worst 1 LSB", ``test-top-dilation``, "99.9%, none beyond 4 LSB"
   "1440 x 1440 view with all 524,288 Gaussians in one tile, 1,024-entry build", "5,094,026 cycles, passes the model's checks", ``test-top-one-tile-all`` (RTL commit c0cb89a), completes

The measured scene on the 64-lane build (``make
test-top-throughput-lanes64``, RTL commit c0cb89a) took 499,515 cycles with
an accept rate of 0.2506, against at most 0.25 there. RGBA8 is 100% within
1 LSB and gather is 1,895,232 bytes.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof under ``dv/formal``, one folder
per proof with a harness and its ``.sby`` file, one per core with a limit
of 900 s each (``FORMAL_JOBS``, ``FORMAL_SECONDS``). It prints one line per
proof with its status, its mode and its run time, and fails unless every
proof ends in PASS. A failed, undecided or timed-out proof fails the target,
and so does a proof that leaves no status. The one exception is a proof that
fails with a counterexample and is listed as ``formal-<proof>`` under the
failing tests of the known issues (``FORMAL_KNOWN_FAIL``). It is reported
and does not fail the target. The splat fetch proofs (``dv/formal/splat_*``)
run in the same target.

Each harness instantiates the unit's own RTL with ``SYNTHESIS`` defined, so
the concurrent assertions of the RTL are left out, and restates what it
proves as immediate assertions. The same properties run as concurrent
assertions in the unit tests, from bind modules in ``dv/unit/sorter``,
``dv/unit/mem`` and ``dv/unit/binner`` that ``test-sorter``, ``test-mem``
and ``test-binner`` load through their file lists. Where a proof watches one
key chosen by the solver, the bind module counts or compares every key
instead. Reset is asserted in the first clock of every trace.

.. csv-table::
   :header: "Proof", "Unit and size", "Property", "Mode"

   ``binner_wcb``, "``dgs_binner_wcb``, bank 0, 2 sets, key positions 0 to 63, two tiles of 1 to 3 keys, key values 0 to 7", "a key placed by the bank gets a position in its own tile's list and stays inside the range and the mask of its slot or of a queued flush until a strobed lane writes it (the harness also checks that the position holds the key after the band-end flush, which lies beyond the depth)", bmc depth 13
   ``binner_wcb_own_block``, "as ``binner_wcb``, with the two lists in different 256-byte blocks", as ``binner_wcb``, bmc depth 13
   ``mem_arb``, "``dgs_mem_arb``, five clients, 2-bit weights", "one-hot grant to a requester, a grant in every clock with a request, and a client that stays eligible is granted after at most the sum of the other clients' weights (a weight of 0 counts 1)", "prove, k-induction depth 3"
   ``binner_wcb_band_end``, "as ``binner_wcb``, with no keys for the second tile, so that the band is one tile of 1 to 3 keys", "as ``binner_wcb``, and the band-end check is reached", bmc depth 19
   ``mem_rob``, "``dgs_mem_rob``, a share of 4 beats", "a slot is reserved again only after its beat has left the RAM, only a filled slot is drained, free count and reserved slots never exceed the share, and the client receives the beats in request order", bmc depth 16
   ``mem_rd``, "``dgs_mem_rd`` at its one size: 128 IDs, shares of 256, 256, 128 and 128 beats, 4-bit weights", "an AR never carries an ID that is still in flight, and every R beat is written to the share slot that the grant reserved for its request and beat number, of its own client, marked last on the request's last beat", bmc depth 10
   ``mem_wr``, "``dgs_mem_wr`` at its one size: 32 write slots, the client number as AXI ID, 4-bit weights", "every AW and every W burst follows the grant order with the request's ID, address and length and the client's beats in order, WLAST on the last, a slot is never allocated while it is held and only a held slot is freed, every response goes to the client of its ID with the address of that client's oldest open write and the memory's error bit, and the outstanding counts equal grants less responses", bmc depth 9
   ``mem_wr_grant``, "as ``mem_wr``, weights of 0 to 3", "while a client requests, the other clients get at most the sum of their weights in grants (a weight of 0 counts 1)", "prove, k-induction depth 3"
   ``sorter_merge_node``, ``dgs_sorter_merge_node``, "with sorted input streams the output is nondecreasing between clears, and a watched key value is counted out exactly as often as it was taken in, less the copies still in the node's FIFO", "prove, k-induction depth 4"
   ``sorter_merge_core``, "``dgs_sorter_merge_core``, runs of up to 2 groups (8 keys), separate run counts for the two sides that may arrive late, a lone run, 1-bit keys", "each output group is sorted, each group of a pair starts at or above the end of the previous one, the tile mark on the pair's last group, and a watched key counted out as often as in", bmc depth 10
   ``sorter_merge4``, "``dgs_sorter_merge4`` at 1 group per run in flops, tiles of random length in groups, 1-bit keys", "output groups sorted within each output run, output run k matching input pair k in length and in the count of a watched key, ``out_last_o`` exactly on the tile's last group, and no output run ending before its input pair is complete", bmc depth 12
   ``sorter_merge4_g2``, "as ``sorter_merge4``, 2 groups per run", as ``sorter_merge4``, bmc depth 12
   ``sorter_merge4_ram``, "as ``sorter_merge4``, run buffers forced into the RAM wrapper", as ``sorter_merge4``, bmc depth 13
   ``sorter_merge4_g2_ram``, "as ``sorter_merge4_g2``, run buffers forced into the RAM wrapper", as ``sorter_merge4``, bmc depth 13
   ``sorter_merge4_empty_g1``, "``dgs_sorter_merge4`` at 1 group per run in flops, free keys, handshakes, clear and reset", "with no pair queued the run buffers and the core's heads hold no key and the core's counts are zero (``empty_without_pair``), with the pair queue's entries, the lane buffer counts and the keys of every queued pair counted per lane as helper assertions", "prove, k-induction depth 1"
   ``sorter_merge4_empty_g2``, "as ``sorter_merge4_empty_g1``, 2 groups per run", as ``sorter_merge4_empty_g1``, "prove, k-induction depth 1"
   ``sorter_merge4_empty_g4``, "as ``sorter_merge4_empty_g1``, 4 groups per run", as ``sorter_merge4_empty_g1``, "prove, k-induction depth 1"
   ``sorter_merge4_empty_g8``, "as ``sorter_merge4_empty_g1``, 8 groups per run, in ``make formal-long`` only", as ``sorter_merge4_empty_g1``, "prove, k-induction depth 1"
   ``sorter_merger``, "``dgs_sorter_merger``, 64 sort entries, memory jobs of one or two runs of one word (up to 8 keys), key values 0 to 7", "TokStart, exactly the job's count of items and TokEnd, items strictly increasing, no pad key among them, and a watched key of the job delivered exactly once, also after a flush", bmc depth 19
   ``sorter_run_writer``, "``dgs_sorter_run_writer``, runs of 1 to 9 keys", "bursts are aligned to their size, cover the beats of each run in order at the run's addresses, and the W beats carry every key of the run once in merge order, then pad keys", bmc depth 14
   ``sorter_load``, "``dgs_sorter_load``, 512 sort entries with runs of 64 groups (256 keys), one tile of one beat with 1 to 4 keys, key values 0 to 7, free regions chosen by the solver", "one free region taken, every word written at the bank and address of its place in the tile's region and inside the tile's groups, each group sorted, two neighbouring words of a run (chosen by the solver) in order, never more keys than the count or more copies of a watched value than came in, and exactly the count of keys and the watched value's copies once every word is written. At the hand-off every word written and the descriptor's count, groups, runs, last-run length and regions", bmc depth 34
   ``sorter_scratch_merge``, "``dgs_sorter_merger``, 512 sort entries with runs of 64 groups (256 keys), a scratch tile of one run of 1 to 4 keys in any region, key values 0 to 7", "TokStart, exactly the tile's count of items and TokEnd, items strictly increasing, no pad key among them, a watched key delivered exactly once, reads only of the tile's words at their bank and address, and the tile's regions freed once at its end", bmc depth 17
   ``sorter_scratch_merge_two_regions``, "as ``sorter_scratch_merge``, at 16 sort entries with runs of 2 groups (8 keys) and 1 to 9 keys with values 0 to 15, so that a tile of 9 keys takes two runs in two regions", as ``sorter_scratch_merge``, bmc depth 16
   ``sorter_path``, "``dgs_sorter_load``, the sorted-tile queue and ``dgs_sorter_merger`` on one scratch of 32 sort entries with runs of 2 groups (``RunGroups``), one tile of 1 to 9 keys in one or two beats, so up to two runs and three groups, key values 0 to 15", "free regions taken, every write inside the tile's words, only key or pad values written, the descriptor's count, groups, runs, last-run length and regions, stream reads only of the tile's words and only after the loader wrote them, then TokStart, exactly the tile's count of items and TokEnd, items strictly increasing, no pad key among them, a watched key delivered exactly once, and the tile's regions freed once at its end", bmc depth 20
   ``sorter_path_two_regions``, "as ``sorter_path``, at 16 sort entries, where a tile of 9 keys takes two regions", as ``sorter_path``, bmc depth 20
   ``sorter_path_full_rate``, "as ``sorter_path``, with every offer, grant and ready given at once", as ``sorter_path``, bmc depth 31
   ``sorter_path_runs256``, "as ``sorter_path_full_rate``, at 512 sort entries with runs of 64 groups (256 keys), so one run per tile", as ``sorter_path``, bmc depth 36

The scratch harnesses place a tile by the interlaced rule of the sorter.
Word w of a region lies in bank w[0] at bank address {region, w >> 1}, a
region holds S/2 keys, and a tile of two regions fills its first region
before its second. A list is padded to a whole group of four keys only, and
every run but the last holds ``RunGroups`` words. The harnesses restate
this rule in their own code and do not call ``dgs_sorter_pkg::scratch_loc``.

The environment of each harness is its assumptions:

- ``binner_wcb``: two tiles of bank 0, (0, 0) and either (16, 0) in the
  same set or (29, 1) in the other, as the solver picks. Their lists follow
  in tile order on 64-byte boundaries, and in ``binner_wcb_own_block`` they
  also lie in different 256-byte blocks. The tile states are set up in the
  first clocks. Keys then come for either tile up to its count, and the
  band-end flush comes only once every tile has all its keys and the bank
  pipeline is empty, as ``dgs_binner`` starts it. The watched value is taken
  at most once, and the other keys are free. The bank never compares key
  bits, so three bits of key value lose nothing. Write requests and beats
  are accepted at random, and ``stop``, ``clear`` and the count check are
  not driven. The watched key's position is read from the bank's fourth
  stage. Every register and RAM word starts at zero.
- ``binner_wcb_band_end``: as ``binner_wcb``, but the second tile is set up
  with a count of 0 and gets no keys. The first tile's last key pushes its
  slot, so the band ends after one flush.
- ``mem_arb``: weights are constant during the proof and requests are free.
  The bound holds while the client stays eligible. In the port a client
  can lose eligibility (share, IDs or AR queue full), and the wait then
  starts again.
- ``mem_rd``: clients 0 to 3 hold a request until it is granted, with
  bursts of 1, 2, 4, 8 or 16 beats at 4 KB-aligned addresses whose upper
  bits carry the client, a sequence number and the length. The writer reads
  nothing. The memory takes ARs at random and answers the IDs in flight in
  any order, interleaved, with that tag and the beat number as data and an
  OKAY response. Weights are constant. Every register starts at zero. No
  property reads the shares' data, so their RAMs drop out of the model.
- ``mem_wr``: every client holds a request until it is granted, with bursts
  of 1, 2, 4, 8 or 16 beats at 4 KB-aligned addresses whose upper bits carry
  the client, a sequence number and the length. A client offers the beats of
  its granted requests in order, tagged the same way with the beat number.
  The memory takes AW and W beats at random and answers a write with OKAY
  or SLVERR once its AW and its last W beat are in, in order within an ID.
  A client starts a request only while it has fewer than 7 writes open and
  fewer than 8 granted writes wait for their AW or their W burst, which
  keeps the harness's counters from wrapping. Weights are constant. Every
  register starts at zero.
- ``mem_wr_grant``: as ``mem_wr`` with weights of 0 to 3. Every client of
  the write side shares the same eligibility (room in the AW queue and
  fewer than 32 writes in flight), so a waiting client is eligible in every
  clock with a grant, and the bound holds in grants without the restart
  that ``mem_arb`` needs.
- ``mem_rob``: reservations of 1, 2 or 4 beats are made only when they fit
  the free count, as ``dgs_mem_rd`` does, and fills go to reserved slots
  that are not yet filled, in any order. That rule is the ID table's, and
  ``mem_rd`` proves it for the read side.
- ``sorter_merge_node``: each input key holds until it is popped, and the
  next key of a stream is not smaller. A clear starts new streams.
- ``sorter_merge_core``: the groups count is constant and both runs of a
  pair are sorted. The next pair is offered only once the current pair has
  left the output stage. The core's data registers without reset start at
  zero in this proof, which keeps the solver on the low key bits. The key
  width stays 64 bits.
- ``sorter_merger``: one memory job at a time, held until taken, every
  prefetch word available, the word of a read one clock after its grant,
  distinct keys sorted within each run and pad keys after the last key of
  the last run. The solver picks the watched key, the runs, the keys, the
  grants, the stream's ready and the clock of a flush. Scratch tiles, run
  write-back jobs and terminations are not driven. Every register and RAM
  word starts at zero in this proof, including the leaf buffers, which
  keeps the solver on the low key bits. Reset still clears what it clears
  in the RTL.
- ``sorter_load``: one tile and then its one beat, each offered at a time
  the solver picks and held until taken, free regions constant and chosen
  by the solver, the write grant of each bank and the merger's ready at
  random, no clear. Every register starts at zero.
- ``sorter_scratch_merge`` and ``sorter_scratch_merge_two_regions``: the
  tile is offered once, in a region chosen by the solver and, above S/2
  keys, in a second one. Its last run holds from the words of its keys up to
  ``RunGroups`` words, which takes in a run padded to its full length as
  well as one padded to its last group. The scratch returns the tile's word
  one clock after each grant, with distinct keys in increasing order within
  each run and pad keys after the count. No term, clear or memory job is
  driven. Every register starts at zero.
- ``sorter_path``: reset only in the first clock. The tile and each of
  its beats are offered at a time the solver picks and held until taken,
  with distinct keys up to the count and free values in the lanes past it.
  The free regions are constant and chosen by the solver. The harness
  holds both scratch banks. A stream read takes its bank ahead of the
  loader's write queue for that bank, as the bank ports of ``dgs_sorter``
  do, and read grants, write grants on a free bank and the stream's ready
  are otherwise at random. A bank that was not read in the clock before
  returns pad keys. No term, clear or memory job is driven. Every register
  starts at zero. ``sorter_path_two_regions`` is the same harness at 16
  sort entries.
- ``sorter_path_full_rate``: as ``sorter_path``, but the tile, its beats,
  every scratch write and read and the stream's ready are given in every
  clock (``Stalls`` set to 0). This is the fastest trace of the harness,
  so a tile reaches its end at the smallest depth.
- ``sorter_run_writer``: one run descriptor at a time, keys numbered in
  order, write responses only for bursts already sent, no flush and no job
  start. Every register and the beat ring start at zero, as in the merger
  proof.

Each bounded proof but ``mem_rob`` and ``sorter_path_runs256`` has a second
file, ``<proof>_reach.sby``,
that runs the same harness in cover mode to the same depth, to show that the
assumptions leave the interesting traces within it. It must reach:

- a pair of two-group runs merged out (``sorter_merge_core``);
- the end of a job of two runs (``sorter_merger``);
- a run of five or more keys written out (``sorter_run_writer``);
- the hand-off of a tile of four keys (``sorter_load``);
- the end of a scratch tile of four keys (``sorter_scratch_merge``) and of
  nine keys in two regions (``sorter_scratch_merge_two_regions``, to depth
  23);
- the end of a tile of nine keys in two runs (``sorter_path``, to depth 37
  for both of its proofs, deeper than either) and in two regions
  (``sorter_path_two_regions``, to depth 37);
- an ID issued again after its last beat, and a beat of a later request
  filled while an earlier request of the client is open (``mem_rd``);
- the watched key's slot evicted, and a band-end flush started with the key
  still queued (``binner_wcb``, on the own-block harness);
- the end of a band of one and of three keys with the watched key written
  (``binner_wcb_band_end``);
- a slot allocated again after its response, and a client's second response
  while another client has a write open (``mem_wr``);
- a grant after three grants to the others (``mem_wr_grant``).

The cost of a bounded proof grows about twofold with each further clock of
depth, so each depth is set from the step at which the harness first reaches
its case, and the depths are short of the largest cases:

- ``sorter_merger``: a full job of 8 keys first ends at step 21, so at depth
  19 the item count and the watched key are checked at TokEnd only for
  smaller jobs, while order and the pad check apply to every item.
- ``sorter_run_writer``: a run of 9 keys is first written out at step 15, so
  at depth 14 no run of two beats is written out whole.
- ``binner_wcb``: a key is placed at step 6 at the earliest and first written
  at step 15, so at depth 13 the slot and queue check applies to every step
  but no key is written and the band-end check is not reached. Its loss case
  needs only step 8. With two tiles of keys the band ends later than step 23
  (a cover run of the own-block harness to depth 24 did not reach it).
- ``binner_wcb_band_end``: a band of one, two or three keys ends at step 16,
  17 or 18, so depth 19 takes the band-end check for every count.
- ``mem_rd``: an ID comes back after its last beat at step 9 and a later
  request's beat is filled ahead of an earlier one at step 8.
- ``mem_wr``: a slot is first allocated again after its response at step 8,
  and a client's second response with another client's write open comes at
  step 8 too. A burst of 8 or 16 beats is not sent whole within depth 9, so
  the response checks apply to bursts of up to four beats, while the AW and
  W checks apply to every beat sent.
- ``sorter_load``: the run buffers of the two stages in RAM register a
  group before its write, so a tile of up to four keys is handed over at
  step 33 (``sorter_load_reach``, at 31 before that register), and depth 34
  takes every check of a tile of one word. A tile of eight keys fills a word
  in each bank and was handed over at step 33 before the register. With up
  to eight keys a run at 512 sort entries had passed step 31 after 253 s, and a run at 128 sort
  entries (runs of 16 groups, hand-off at step 23) step 22 after 433 s.
  Both were stopped, so tiles of two words are checked at the loader only
  in ``sorter_path``.
- ``sorter_scratch_merge``: a scratch tile of four keys ends at step 16.
- ``sorter_scratch_merge_two_regions``: the merger first reads the second
  region at step 4, and the items of a tile of nine keys come at steps 13
  to 21, with TokEnd at step 22 (cover runs of this harness). At depth 16
  every read is checked, and the order and pad checks apply to the first
  three items, but no two-region tile reaches TokEnd. A run toward depth 22
  had spent 289 s in the solver at step 18 and was stopped.

``sorter_path`` runs from the loader's tile and list beats through the
scratch banks to the merger's stream. The loader and the merger take the run
length in groups as ``RunGroups``, min(64, S/8) groups of four keys in the
shipped builds, so 64 groups (256 keys) from 512 sort entries up. The
harness sets it to 2, so that a run holds 8 keys. With 32 sort entries a
tile of 9 keys takes two beats and two runs in one region, the second run
of one group, and the merger reads the runs from two leaves. At 16 sort
entries a region holds 8 keys, so the same tile takes two regions. At full
rate a tile is handed to the merger at step 12, the first stream read comes
at step 14 and the first item at step 22. Tiles of one to four keys end at
step 22 plus their count, tiles of five to eight keys at steps 30 to 33 and
the tile of 9 keys at step 36 at both sizes, which the cover runs reach
(they start their checks at step 34 with ``skip``). A proof to depth 37
does not fit the CI. At full rate the solver passed step 28 after 89 s,
step 29 after 160 s and step 30 after 223 s in ``make formal``, on a
machine shared with other work. The CI therefore runs three shorter
proofs:

- ``sorter_path`` to depth 20, with stalls. The write, descriptor and read
  checks apply to every step, and the loader hands a tile of one run to
  the merger within that depth, but no tile reaches its stream end.
- ``sorter_path_two_regions`` to depth 20, with stalls. A tile of 9 keys
  writes its second region from step 12, is handed over at step 15 and is
  first read at step 17, so the write, descriptor and read checks reach a
  two-region tile, but no stream end is reached.
- ``sorter_path_full_rate`` to depth 31, without stalls (``Stalls`` set to
  0). Tiles of up to five keys end within the depth, so the TokEnd, count
  and watched-key checks apply to tiles of one word and of two words, the
  latter in both banks.

The order and exactly-once checks of a tile of more than one run are
therefore shown reachable but not proved. The harness also takes one tile at
a time (no second tile in a region, no reuse of freed regions), and models
the bank ports by its own copy of the sorter's rule, with the other merger's
reads only as refused grants.

At the shipped run length ``sorter_load`` and ``sorter_scratch_merge`` both
run at 512 sort entries. For tiles of one to four keys they meet: the loader
proof ends at the hand-off with the word and descriptor that the merger
proof starts from, except that the merger proof takes distinct keys only
and a scratch that answers every read one clock after its grant.

``sorter_path_runs256`` runs the joined path at the shipped run length, at
full rate. A cover run of this harness outside ``make formal``, before the
run buffers' input register, found the hand-off at step 31, the first
stream read at step 33 and the first item at step 41, and tiles of one and
two keys end at steps 42 and 43. That run took 15 minutes to reach step 43
and was stopped there. The register moves the hand-off to step 33
(``sorter_load_reach``). The later steps were not found again, and we take
them as two later as well, so the proof runs to depth 36 in place of 34
(84 s beside two other proofs),
so the write,
descriptor and read checks apply to tiles of 1 to 9 keys up to their first
stream reads, but no item and no stream end falls within it. This cover run
is the only reach check of the proof, and it is not part of ``make
formal``.

In simulation, ``test-sorter`` checks the joined path at the shipped run
length. ``dgs_sorter_path_props``, bound into ``dgs_sorter``, keeps a sorted
copy of the keys of every tile that fits the scratch, taken from the list
beats, and requires every item of the tile's stream to equal the next key of
that copy and TokEnd to come after the full count unless a term dropped the
tile. These are the order and exactly-once checks of ``sorter_path`` as
concurrent assertions. The harness's write, descriptor, read and region
checks have no concurrent form in the unit test.

Per-client order across IDs is also proved in two parts:
``mem_rd`` proves that each beat fills the slot reserved for it, which is
the rule ``mem_rob`` assumes, and ``mem_rob`` proves that a share drains
its slots in reservation order. The grant bound of ``mem_arb`` holds while
a client stays eligible. In ``dgs_mem_rd`` a client is eligible only with a
free ID, room in the AR queue and room in its share, and the wait starts
again when one of these runs out. The write side has one AXI ID per client,
so the writes of a client in flight share an ID by design and AXI returns
their responses in order. ``mem_wr`` proves that each AW carries the ID of
the client that was granted, and that the port hands every response to that
client with the address of its oldest open write.

``splat_queue`` (prove) and ``splat_victim`` (prove, induction depth 1) are
described in the splat fetch unit note. With the cover runs, ``make formal``
holds 42 proofs, and ``make formal-long`` one more. The 29 proofs of commit bef9bf9 all passed in its
``.ci/run``, in 195 s on four jobs beside the mutant rows on 8 cores and in
827 s on one job on 2 cores.

What the proofs do not cover:

- In the merge stage (``sorter_merge4``), anything past the first 12 or 13
  clocks after reset: a few pairs at 1 group per run and one or two at 2
  groups, no full buffer, no clear, and keys of one bit. The stages of 16
  and 32 groups are checked in simulation only (``test-sorter-merge4``).
- The merge stage's empty-stage proofs (``sorter_merge4_empty_g*``) hold in
  every reachable state, but only for the stages of 1, 2, 4 and 8 groups per
  run, whose run buffers are in flops. The 8-group proof took 521 s alone
  and 622 s beside other proofs, so it runs in ``make formal-long`` and not
  in CI, where the limit of a proof is 900 s. For the stages of 16 and 32 groups, which keep their run buffers in
  the RAM wrapper, we tried a harness with the RAM's read data cut and the
  run buffer's own check ``lane_too_far`` assumed. Its induction step gave
  no answer in 15 minutes at 16 groups, so no proof is kept for these sizes.
- In the loader at the shipped run length, tiles of more than four keys.
  In the merger at the shipped run length, scratch tiles of more than four
  keys or of more than one run, and at 16 sort entries the end of a tile of
  two regions. No proof takes terminations, clears, a second tile
  in the scratch or the other merger's reads beyond refused grants. Memory
  jobs larger than two runs of one word, run write-back and the spill unit
  have no proof, and exactly-once delivery through the whole key path of a
  long list (load, write-back, prefetch, merge) is not proved end to end.
  The scratch path from the loader's input to the merger's stream end is
  proved only at 16 and 32 sort entries with runs of 8 keys, and at the
  shipped run length only up to the first stream reads (see above).
- In the combining buffer, tiles of more than three keys, which leaves out
  a slot that fills at position 31 and a tile that crosses a block. The
  proof does not drive stop, clear or the count check. The band-end check
  is proved for a band of one tile only. With two tiles no key is written
  out within depth 13, so the written data and the band end of two tiles
  are checked only by the bind module in ``test-binner``, which compares
  every strobed lane with the key that the bank placed at its position. In
  a band whose tiles have all their keys, each tile's last key pushes its
  slot, so the band-end sweep finds no valid slot and its push is not
  exercised.
- On the memory port, read error responses, the read grant bound while
  eligibility changes, and the beats' data through the share RAMs (the data
  path of ``mem_rd`` stops at the fill stage). On the write side, responses
  to bursts of more than four beats and 32 writes in flight lie beyond depth
  9.
- Weights of 3 and 4 bits in the arbiter proof were not run to completion,
  and neither were they in ``mem_wr_grant``. Its k-induction runs with 3
  and 4-bit weights and a PDR run with 3-bit weights were stopped
  unfinished after 9 to 10 minutes on the shared machine.

Mutant M34
~~~~~~~~~~

``dv/mutants/equiv.sh M34 <dir>`` applies the row to a copy of ``rtl`` and
proves ``dv/mutants/equiv_m34.sv`` on the mutated spill unit (k-induction
depth 3, 1,024 sort entries). Until the first job start no long tile, run
beat, merged key, job done, leaf read or write response reaches the unit.
Under that assumption the harness proves that the run fetch stays closed, no
run beat lands, the sequence stays idle with no run descriptor and no read in
flight, and that both fault flags are 0 in the clock after a job start. The
fault flags have no other fanout in the RTL, so the mutant and the design
hold the same state from the first job start on. This is a proof on the
mutant and a reading of the flags' fanout, not an equivalence check of the
two netlists. It ran in 9 s.

Mutants
-------

The deliberate test bugs are kept in ``dv/mutants/table.tsv``, one row per
bug with its unit, file, line, old text, new text and the test target that
must catch it. ``dv/mutants/draw.sh`` draws lines with ``shuf`` from a fixed
seed, half from control lines and half from datapath lines, and gives each
line the first fault of its operator list that applies. A line counts as
control when it holds ``if`` or ``case``, a valid, ready, state, count,
pointer, credit, last, done, idle, flush, start, grant or request name, or a
register assigned from a register. Later draws only add rows, and the seed
of each draw is given in the commit that added it. A draw for a changed unit
can be limited to its files (``DRAW_UNITS``, ``DRAW_FILES``) and to the lines
added or changed since a commit (``DRAW_SINCE``).

``dv/mutants/run.sh`` applies a row to a copy of the tree and runs the row's
test in that copy. It first runs the same test once on an unmutated copy,
because a test that fails there cannot kill anything. Where ``make test``
passed that test on a tree of the same content (the hash of the sources that
``dv/run_tests.sh`` writes to ``logs/tree``), that pass stands for the
unmutated run. The mutated run ends at its first error, because one error
decides the row. A build error or a wall-clock time-out is never a kill. The
cycle watchdog of a testbench is.

.. csv-table::
   :header: "Result", "Meaning"

   ``killed``, "the test failed, by a testbench check, a design assertion or the cycle watchdog"
   ``equivalent``, the test passed and the row's own proof ``dv/mutants/equiv_<id>.sh`` passed
   ``survived``, the test passed and no proof exists or the proof failed
   ``timeout``, the test ran past ``MUTANT_SECONDS`` (600 s)
   ``no-baseline``, the test fails on the unmutated tree
   ``no-test``, the row names a missing target
   ``no-build``, "the mutated tree does not parse, so the row leaves the count"
   ``line-gone``, "the old text no longer occurs exactly once in the file, so the row leaves the count"

``make mutants`` runs every row of the units in ``MUTANT_UNITS`` (all nine
unit folders) from a snapshot of the tree, ``MUTANT_JOBS`` at a time. It
fails on a row that is neither killed, equivalent, gone nor unbuildable,
unless ``doc/known_issues.rst`` lists it.

The table has 67 rows. In the ``.ci/run`` of commit bce79d5, ``make
mutants`` killed 49 of them and passed. The other 18 rows have lost their
lines (``M01``, ``M05``, ``M07``, ``M08``, ``M17``, ``M21``, ``M26``,
``M29``, ``M38``, ``M58``), do not build (``M47``, ``M60``, ``M66``), are
proved equivalent (``M35``, ``M53``), are waived (``M34``, ``M56``) or await
a test or proof (``M61``), as the known issues list. Rows ``M61`` to ``M68``
were drawn on the lines of the sorter's load, merge stages, run buffer and
region control changed for runs of 256 keys (``DRAW_SINCE``, seed
``runs256``). On commit 54cb9b5, 21 of the 40 live rows were control lines
by the draw script's rule, which meets the requirement of 30 live rows,
half in control logic.

The baselines are taken from the ``make test`` run before it. The raster and
sorter testbenches end the run at the first watchdog expiry, so a stall row
costs one watchdog.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL in Verilator
and checks the functional cover points. Each testbench is verilated once per
build with ``--coverage-line --coverage-user``, and every test of that build
runs the same model with its own plusargs, so the top-level tests share one
model. ``verilator_coverage`` merges the files of the runs, and
``dv/coverage/report.py`` computes the figures per module and per unit from
the merged file. A point counts as covered when any instance in any run
reached it.

.. csv-table::
   :header: "Build", "Tests"

   "top level, 64 lanes, 1,024 sort entries, SH degree 3", "44 runs, the ``TOP_TESTS`` simulations that fit these sizes, with their seeds and plusargs, less the twelve runs left out below"
   "sorter testbench at 4,096, 2,048 and 1,024 entries", ``test-sorter``
   sorter testbench at 128 entries, ``test-sorter-two-pass``
   front-end testbench at SH degree 3 and 0, ``test-front``
   "binner (four testbenches), ctrl, fp (two), mem, ram, splat, writer", "their unit tests, ``test-ram`` with its default macro models only"

The top-level tests and the ``ctrl`` and ``mem`` tests start from a random
state (``+verilator+rand+reset+2``), the others from zero. ``dgs_top`` passes
the sort size to the sorter and the control unit and the SH degree to the
control unit and the front end, so the default build's sizes are counted
through the sorter and front-end unit tests. The sorter has no generate
branch that depends on its size.

The raster is counted at 64 lanes only, through the top level. Its own
testbench holds 256, 128 and 64-lane arrays in one model (448 lanes), and its
Verilator build was still verilating after 17 minutes with 2.3 GB, so it is
not part of the target. The only lane-count dependent points of the raster
are the five group selections ``(Groups > 1) ? ... : '0`` of the lane, whose
``'0`` side exists only with 256 lanes. They are excluded with that reason,
and ``test-raster`` runs all three lane counts in the simulator.

Twelve top-level runs are defined but left out of ``make coverage``
(``COV_LEFT_OUT``). Each of them took 30 s or more of processor time, each
runs in ``make test`` with the same seed and plusargs, and the other runs
reach every line, branch and cover point that it reaches. The choice was made
from the coverage files of every run on commit 4b11741: the runs were taken
longest first, and a run was left out when the runs still kept reached all
of its points. The merged figures of the shorter set are those of the full
set.

.. csv-table::
   :header: "Run", "Processor time (s)"

   ``top-throughput``, 645
   ``top-spill-term-passes``, 643
   ``top-long-random-mem``, 224
   ``top-spill-term``, 217
   ``top-exact-lists``, 100
   ``top-spill-mem-error``, 93
   ``top-read-ahead``, 92
   ``top-long-lists``, 52
   ``top-axi-backpressure``, 50
   ``top-term-merge-passes``, 41
   ``top-long-lists-short``, 36
   ``top-dilation``, 33

Of the long runs, ``top-exact-lists-pass`` (356 s) stays for a list that
needs a spill pass and a raster branch, ``top-spill-small`` (184 s) for the
SPILL status, and ``top-mem-error`` (42 s) for a sorter memory error. Each
left-out run stays a target of its own (``make cov-run-top-throughput``), and
the list must be checked again when the RTL or the scenes change, because a
point that only a left-out run reaches would then be reported as missed.

The builds are arranged for wall time, because the top-level model and its
longest runs set it:

- The top-level model is verilated without hierarchical blocks, because
  Verilator 5.052 verilates a parameterized hierarchical block (the blend
  lane) again inside the top level.
- The top-level model is compiled at ``-O1`` and single-threaded, because up
  to ``COV_JOBS`` runs share the machine. Most unit models are compiled at
  ``-O0``, because they run for seconds. The sorter and ``fp_sweep`` models
  (``COV_UNIT_SLOW``) run long and are compiled at ``-O1``. The binner model
  stays at ``-O0``, because at ``-O1`` its build took 511 s against 210 s,
  more than its 266 s run can save.
- The top-level part and the unit part run as two makes, ``COV_JOBS`` (one
  per core) and ``COV_UNIT_JOBS`` (half the cores) jobs wide, so that the
  unit builds do not hold every slot of one job server while the top-level
  runs wait. The top-level build compiles with one job per core and every
  unit build with two.
- The top-level runs start longest first. No run was shortened.

The report fails when a test fails (except one listed in
``doc/known_issues.rst``), when a test did not run or wrote no coverage
file, when a module of the shipped file lists has no data, when a line of
the merged file cannot be parsed, when an exclusion matches nothing, and
below 90% of lines or 90% of branches. Points inside the assertion macros
and inside ``ifndef SYNTHESIS`` blocks are not counted. Every other
exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason.

Results
~~~~~~~

In the ``.ci/run`` of commit bef9bf9, ``make coverage`` passed with 99.8% of
lines, 99.4% of branches and 72 of the 73 cover points, against 90% of lines
and of branches, with the twelve runs of ``COV_LEFT_OUT`` left out. Its
runs on 8 and on 2 cores gave the same figures per unit.

.. csv-table:: Coverage of commit bef9bf9
   :header: "Unit", "Lines", "Branches"

   binner, 263 of 265 (99.2%), 430 of 434 (99.1%)
   common, 22 of 22 (100.0%), 54 of 54 (100.0%)
   ctrl, 93 of 93 (100.0%), 130 of 130 (100.0%)
   fp, 318 of 318 (100.0%), 58 of 58 (100.0%)
   front, 101 of 101 (100.0%), 66 of 68 (97.1%)
   macros, 10 of 10 (100.0%), 28 of 28 (100.0%)
   mem, 60 of 60 (100.0%), 100 of 100 (100.0%)
   raster, 196 of 197 (99.5%), 163 of 164 (99.4%)
   sorter, 175 of 175 (100.0%), 340 of 340 (100.0%)
   splat, 70 of 70 (100.0%), 109 of 110 (99.1%)
   writer, 46 of 46 (100.0%), 54 of 56 (96.4%)
   total, "1,354 of 1,357 (99.8%)", "1,532 of 1,542 (99.4%)"

The rows ``common`` and ``macros`` are the shared modules, not units. The
report (``coverage/report.txt`` in the build folder) lists every uncovered
point, and ``verilator_coverage --annotate`` writes the annotated sources to
``coverage/annotated``.

The 13 points left uncovered on commit bef9bf9 are these:

- In the binner, six: the band plan that ends with no band left (one
  branch), the rank-table function of the combining buffer, which is
  evaluated for a localparam and whose body Verilator counts but never runs
  (four), and the state address of the last tile column (one), which only the wide job of
  ``test-binner`` reaches.
- In the projection's radius rounding, a radius with a zero fraction and a
  radius at the limit (two).
- In the raster setup, the clamp of a mean beyond the tile on the high side
  (one line and one branch).
- In splat fetch, a run-ahead above the region size less two.
- In the tile writer's fixed-point conversion, negative, zero and NaN inputs
  and inputs of 1.0 and above (two).

These were read from the sources and not analysed further. None is
excluded. The sorter's line in the table (a run writer clear that meets a
burst request already shown to the memory port) is reached by the case of
``test-sorter`` that flushes a job while a run write request waits 64 clocks
for its grant.

Functional coverage
~~~~~~~~~~~~~~~~~~~

``dv/top/tb_cover.sv`` is bound into ``tb_top`` in the Verilator build and
holds cover properties on the ports and on internal signals, reached by
hierarchical names. The report reads their counts from the merged coverage
file, because ``get_coverage()`` returns 0 in Verilator. A point that no test
reaches must be listed in the exclusion file with the stimulus it needs.

.. csv-table::
   :header: "Group", "Points"

   status, every status code posted
   job fields, "both record formats, both output formats with each plane, SH degrees 0 to 3, one and two views"
   bands, "one, two and more than two bands in a view, a band at the band-height cap"
   lists, "an empty list, up to S keys, S + 1 to 16S, above 16S, two spill passes"
   termination, "in the sorter's scratch merge, its stream from memory runs and a spill pass, and in the raster at a tile's first, a middle and its last splat"
   array port, "a tile that terminates while its TokEnd waits in the array's port stage, taken at the port in an earlier clock and not read by the controller in the pulse's clock"
   memory, "an error on each of the five clients, a stall on every AXI4 and AXI4-Lite channel and on each client's request and data lines, all read IDs and all write slots in use"
   reset, "a reset during traffic and during a job, and an access in the first clock after reset"
   queue and abort, "a refused submit of a full queue, ABORT when idle, with jobs queued, while a job loads, in pass one, in binning, in the back end and during a flush"

The raster sees the done flags of the lanes about 40 clocks after the splat
that completes a tile, when the tile may have taken more splats or ended on
its end token. The three raster termination points are therefore sampled
when the done flags of a tile are first all set, and the index of the splat
at the termination stage is compared with the splats the tile took and with
the way it ended. ``make cov-run-top-term-points`` (seed 77) alone hit each
of the three once.

In the ``.ci/run`` of commit bef9bf9, 72 of the 73 cover points were hit.
The one left over is listed in ``dv/coverage/exclusions.txt`` with its
reason and the stimulus it needs: a list that needs two spill passes (256 S
+ 1 keys), whose top-level scene would take over an hour.

ABORT while a job loads is reached by ``test-top-abort-load``. Delays 0 and 1
meet the second of the two clocks in which the popped job loads, and the
first clock cannot be reached from a SUBMIT (see the known issues). ``make
cov-run-top-abort-load`` alone counted ``cp_abort_load`` twice.

The INTERNAL tests turn off the binner's ``count_check`` from the record
rewrite until the job has posted. In the Verilator build they use
``$assertcontrol`` with the assert directive type only, because
``$assertoff`` there also stopped every cover property. Verilator ignores
the scope, so every assertion of that model is off in that window, while
the simulator of ``make test`` turns off ``count_check`` alone.

Two spill passes are reached in the sorter testbench, which holds its own
``cp_list_two_passes`` on the pass ends of the spill unit.
``test-sorter-two-pass`` runs it at 128 sort entries, where a list of 32,769
keys takes 257 runs and two passes, and checks every key against the
testbench's sorted copy. It runs the list alone without backpressure, between
shorter lists of random kinds under random latency and backpressure, and
terminated in its second pass with a tile of 300 keys behind it, and fails
unless two lists reached a second pass. ``make cov-run-sorter-two-pass``
counted the unit point twice, but the report reads the points of
``dv/top/tb_cover.sv`` only, so the top-level point stays in the exclusion
file.

Continuous integration
----------------------

``.ci/run`` installs its packages, creates the Python environment of
``dv/requirements.txt`` under ``build/venv`` and runs every target on a clean
clone. It starts ``make coverage`` at once with a lower priority (``nice -n
10``), then runs ``make lint``, ``make test`` and ``make elab``, and last
``make formal`` beside ``make mutants``. The proofs and the mutant rows have
wall-clock limits, so they split the cores between them and coverage takes
the cores that they leave.

``make lint`` runs Verilator with ``-Wall`` and slang on every build, and
``make elab`` reads each build in synthesis and fails on a latch, a
combinational loop or an undriven or multiply driven net.

Every job count follows ``nproc``. The top-level simulations and the lint
runs of the full builds take up to 2.5 GB each, so the targets that start one
per core are also held to one per 2.5 GB of memory.

.. csv-table::
   :header: "Target", "Jobs"

   "``make lint``, ``make test``, ``make mutants``", "one per core, at most one per 2.5 GB (``LINT_JOBS``, ``TEST_JOBS``, ``MUTANT_JOBS``)"
   ``make formal``, "one per core (``FORMAL_JOBS``), half the cores in CI"
   ``make mutants`` in CI, the other half
   ``make coverage``, "top-level runs one per core, unit builds half the cores with two compile jobs each, and the top-level build one compile job per core"
   Verilator builds of ``dv/top/top.mk``, one compile job per core (``TOP_VL_JOBS``)

The longest tests, proofs and mutant rows start first (``TEST_FIRST``,
``FORMAL_FIRST``, ``MUTANT_FIRST``), so that they do not form the tail of a
target. ``dv/run_tests.sh`` gives each test its wall time and its processor
time, and the sum of the processor times.

Run times
~~~~~~~~~

``.ci/run`` must end within 120 minutes on a two-core machine, and the aim on
eight cores is 30 minutes. Each run below is of a clean clone with an empty
HOME, alone on the machine, and passed unless its row says otherwise.

.. csv-table::
   :header: "Cores", "Commit", "Wall time", "Limit or aim"

   8, 6612da7, "2,461 s (41 minutes)", aim 30 minutes
   8, bef9bf9, "1,445 s (24 minutes)", aim 30 minutes
   "2 (``taskset -c 0,1``, so that ``nproc`` gives 2)", bef9bf9, "4,499 s (75 minutes)", limit 120 minutes
   8, 6c92df2, "1,462 s (24 minutes), formal failed on a cover depth raised in e9e352e", aim 30 minutes
   "2 (``taskset -c 0,1``)", da7b416, "4,208 s (70 minutes)", limit 120 minutes

On commit 6612da7 ``make test`` ran its 92 tests in 4,909 s of processor
time, against 2,747 s for 91 tests on commit bef9bf9, and the top-level
build of ``make coverage`` formed the tail of the run. The tests and the
RTL they run changed little between the two commits, and the cause of the
slower run was not traced. ``make formal`` passed 29 of 29 proofs in 387
s, ``make mutants`` killed 44 of 59 rows with the same rows gone,
unbuildable, equivalent and waived as on commit bef9bf9, and ``make
coverage`` passed with 1,375 of 1,378 lines (99.8%), 1,536 of 1,546
branches (99.4%) and 72 of 73 cover points. The two-core run was not made
on this commit.

Limits
------

- Read data of different IDs is not interleaved unless ``+INTERLEAVE`` is
  given to ``test-top-random-mem``, because the interface does not say
  whether the manager accepts it.
- The error tests pick the failing client by address. Splat-fetch errors are
  armed by the first color write of view 0, which assumes that the binner has
  finished reading view 0's records by then.
- The Verilator build is outside ``TOP_TESTS``. ``make test-top-verilator-smoke``
  took 9 min 24 s on the shared 8-core machine (1,164 s of user time, of
  which about 230 s is single-threaded verilation of the top level), and the
  smoke run itself 5 s. That is above the 6 minutes that a test of the run
  may take. ``make test-top-verilator-smoke-lanes64`` took 4 min 34 s
  (575 s of user time).
- The binary32 tolerances are derived for splats with a dilation of at least
  0.3, a covariance condition of at most 16 and a mean within 2^9 pixels.
  Other pixels rely on the 0.1% allowance.
- ``test-top-one-tile-all`` renders one 1440 x 1440 view in which one tile
  holds all 524,288 Gaussians, on the 1,024-entry build. Its list of 512 runs
  needs two spill passes, and it is the only top-level test that has them.
  It passed on RTL commit c0cb89a in 41 minutes, and it is not part of
  ``TOP_TESTS`` because of its run time.
- The shortest list that needs two spill passes holds 256 S + 1 keys, 262,145
  on the 1,024-entry build. From the 5.1 million clocks of
  ``test-top-one-tile-all`` we estimate about 2.5 million clocks for such a
  tile alone in a 16 x 16 view, of which about 650,000 are pass one. A trial
  run of that scene reached 100,000 clocks in about 210 s on the shared
  machine, so the test would take over an hour, and no target was added.
- The bounds of the model decide SPILL only where SPILL_SIZE is clear of the
  binner's margin, so the exact boundary is tested on scenes whose lists
  have one length by both bounds.
- The scatter-rate run of R14 at 1440 x 1440 is not part of these tests.
- ``test-top-axi-backpressure`` reaches 32 writes in flight but not 128
  reads, because the design kept at most 66 reads in flight at 2,000 to
  3,000 cycles of latency. The interface gives 128 as an upper limit only, so
  the test fails above it and reports the cover point.
- ``test-top-term-points`` checks termination through the output, which
  cannot tell a dropped splat from one that reaches only done pixels.
  PERF_TERMINATED and PERF_PAIRS are printed beside the model's counts and
  not compared, because the interface calls them measures of the
  implementation. On seed 1 the design counted 1 terminated tile and 87
  pairs against the model's 3 and 71.

Blend array tree
----------------

These tests cover the stops, job boundaries and lane words that the tree of
lane rows adds. They watch the blend array only at its ports, and the row
count of the tile at its pixel output tells when a tile is half drained. The
array's assertions check that each pipeline that a flush clears is empty the
stated number of clocks after the port's flush (``doc/units/raster.rst``,
"Flush").

.. csv-table::
   :header: "Target", "Content"

   ``test-top-abort-drain``, "ABORT swept over 24 clocks from the start of a stereo job's sixth tile at the array output, so that the raster's flush meets a tile with 1 to 15 of its rows delivered, then a job of another pose checked tile by tile against the model; fails if no run meets a half-drained tile"
   ``test-top-error-drain``, "the same sweep with an SLVERR or DECERR on the next read beat in place of the ABORT, status MEM"
   "``test-top-term-next``, ``-term-next-lanes64``", "a job whose last tile terminates (one tile at its last splat, one tile at its first, and 18 tiles that all terminate, by the model), with a second job queued behind it, both checked tile by tile"
   ``test-top-term-port-end``, "the scene of ``test-top-term-points`` (variant 0) under write stalls, which fill the array's output buffer so that a tile's TokEnd waits in the port stage when the tile terminates (``cp_term_after_port_end``), checked against the model"
   ``test-top-lanes-extremes``, "needles of zero thickness at DILATION = 2^-10, and splats of 15 to 200 pixels sigma at K_SIGMA = 3.32, whose polynomial words reach a quarter of the far-test bound at the pixel nearest the mean; each scene against the model and byte for byte at 256, 128 and 64 lanes"
   ``test-top-throughput``, "also runs the measured scene with the depth and transmittance planes written and prints its accept rate and job cycles as ``accept_rate_all_planes`` and ``job_cycles_all_planes``, as a report beside the targets"
   ``test-raster``, "in each of the 256, 128 and 64-lane arrays on its own clock, a flush and a job start placed 0 to 12 clocks after the array takes a tile's first item and after it offers a tile's first pixel row, deeper than the two-clock flush path; after each, the next job against the unit's model and bit for bit against an undisturbed run, no row of the flushed job after the flush, and idle within 2,000 clocks; a cover line per build, kind, event and offset fails the run where one is not reached"

