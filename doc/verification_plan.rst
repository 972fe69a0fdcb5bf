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

The same testbench builds in Verilator (``--binary --timing --assert`` with
``tb.vlt``, the four C++ sources of the library and the model on the command
line) for coverage, and takes the same plusargs.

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
random. Every response code is checked. The driver keeps a copy of every
staging register that software wrote, and that copy is what the model gets.

Memory model
~~~~~~~~~~~~

The memory is sparse and byte addressed. Each cycle AWREADY, WREADY and
ARREADY can be low at random, R and B can have gaps, and each burst gets its
own latency. Responses leave in any order across IDs and in order within an
ID. An error can be injected on an address range for reads or for writes,
optionally armed by the first write to a second range, with SLVERR or DECERR.
Lanes of a 32-byte read outside the transfer carry noise.

The model counts writes per byte and checks these rules. A broken rule is an
error of the test.

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
   * - burst type
     - INCR on AR and AW
   * - size
     - AxSIZE 6, or 5 with one beat for reads only
   * - length
     - 1, 2, 4, 8 or 16 beats
   * - alignment
     - address aligned to beats x 64 bytes, or 32 for a narrow read
   * - 4 KB
     - no burst crosses a 4 KB boundary
   * - WLAST
     - set on the last beat of each burst and on no other
   * - strobes
     - only on byte lanes that the beat addresses
   * - read IDs
     - an ARID is not reused while a read with it is in flight
   * - fence
     - no read covers bytes of a write whose response has not been taken

Concurrent assertions in ``tb_top`` check valid held and payload stable until
ready on all five AXI4 channels and all five AXI4-Lite channels, AxCACHE 0011
and AxPROT 000, known control outputs after reset, and that no AXI4 valid and
no AXI4-Lite ready is high while reset is asserted or in the two cycles after
its release. After the first reset the check starts at the first clock edge
in reset, because a random start state can leave the internal reset low with
no edge for the flops to act on, which only a simulator shows.

Output checks
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plane
     - Rule
   * - color, RGBA8
     - at least 99.9% of channels within 1 LSB of the model, none beyond 4
   * - color, FP16
     - at least 99.9% of channels within 2 ulps
   * - depth, transmittance
     - both values rounded to binary16, at least 99.9% within 2 ulps

The interface gives no tolerance for the binary32 planes, so we apply the FP16
rule after rounding. Every pixel byte of an enabled plane must be written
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
2 x 256/Lanes per pair, 64 per tile and 4 per Gaussian, and F is 1 for plain
memory timing and up to 8 for random timing. On expiry it prints, per plane,
the tiles written so far and their accuracy, so that a hang reduces to a tile.

Tests
-----

Each test is a make target. ``TOP_TESTS`` holds all of them except the
measured scene and the failing tests of ``TOP_KNOWN_ISSUES``, which
``test-top-known`` runs without stopping at a failure.

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Rows
   * - ``test-top-axi-mem``
     - memory model self-test: data, order, hold rule, rule checks, errors
     -
   * - ``test-top-dpi``
     - comparison self-test on model output written through the port, with
       planted errors of 1 and 5 LSB, a repeated write, a guard byte and a
       stray write
     -
   * - ``test-top-regs``
     - reset value and response of every offset, read-write registers, strobes,
       address bits 1:0, read-only, write-only and unmapped offsets, idle
       ABORT, AW and W in each order, read and write of one register in one
       cycle
     -
   * - ``test-top-smoke``
     - one stereo job through all ten units
     - R1
   * - ``test-top-fp32``, ``-fp32-sh0``, ``-fp16-out``, ``-planes``,
       ``-one-view``, ``-one-view-unused``, ``-nonfinite``, ``-cull-planes``
     - record and output formats, depth and transmittance planes, one view
       with view 1 left invalid, non-finite fields, cull planes
     -
   * - ``test-top-keybuf``
     - a tile row that does not fit a key-buffer half, status KEYBUF and no
       plane write
     -
   * - ``test-top-queue``
     - four queued jobs of one scene with new poses and moved planes
     - R6
   * - ``test-top-reset``
     - reset in mid-job, a read in the first cycle after release, a write in
       the first cycle after a second reset, then a clean job
     -
   * - ``test-top-random-mem``
     - one job at a fixed 150-cycle latency, then with latency of 1 to 400
       cycles, 40% backpressure on every channel and reordering, compared
       byte for byte
     - R3, R10
   * - ``test-top-mem-error``
     - errors on fetch, binner, sorter, splat fetch and tile writer traffic,
       status MEM, MEMERR registers, nothing outstanding at the status post,
       then a clean job
     - R9
   * - ``test-top-queue-full``
     - nine jobs, a refused tenth, ABORT with SUBMIT, nine ABORTED words in
       order, a submit refused with nine unread words, then a clean job
     - R8
   * - ``test-top-param``
     - fourteen invalid jobs of the model plus an FP16 stride that is not a
       multiple of 128, each PARAM with no memory access, then a clean job
     -
   * - ``test-top-equal-depths``, ``-near-straddle``, ``-needles``,
       ``-needles-det``, ``-fullscreen``
     - corner-case scenes of the model
     - S1, S5
   * - ``test-top-long-lists``, ``-long-lists-short``
     - lists past and below the sort entries (LISTCAP expected past them)
     -
   * - ``test-top-band-split``, ``-band-cap``, ``-band-keybuf``
     - band splits by key-buffer size and band cap
     -
   * - ``test-top-term-merge``, ``-term-merge-passes``
     - termination of a tile while its long list is merged on chip
     - R7 in part
   * - ``test-top-lanes64``, ``-lanes128``, ``-sort1024``, ``-sort2048``,
       ``-sh0``, ``-sh0-param``
     - the other builds, set by defines on the simulator's command line
     -
   * - ``test-top-lanes-identical``, ``-bands-identical``
     - raw output bytes of 256, 128 and 64 lanes, and of three band splits
       of one scene, compared byte for byte
     -
   * - ``test-top-throughput``
     - the measured scene, with the figures below
     - R4, R5, R11, R12, R13

Cover points
~~~~~~~~~~~~

The log reports these as ``COVER`` lines:

- a register read and write accepted in the same cycle (``test-top-regs``);
- jobs queued behind a running job (``test-top-queue``);
- a first memory error taken on each client (``test-top-mem-error``).

Measurements
------------

``test-top-throughput`` runs the measured scene of the specification with a
fixed 150-cycle latency and no backpressure. It prints one line per figure,
``METRIC name value target pass|miss``. A missed target does not fail the
test, whose result is about correctness only.

.. list-table::
   :header-rows: 1

   * - Metric
     - Value
     - Target
   * - ``rgba8_within_1lsb_pct``
     - channels within 1 LSB, percent
     - 99.9
   * - ``rgba8_max_lsb``
     - largest difference
     - 4
   * - ``accept_rate``
     - PERF_ACCEPT_CYCLES / PERF_WORK_CYCLES
     - 0.90
   * - ``job_cycles``
     - PERF_CYCLES
     - 1.2 x (PERF_PAIRS + PERF_PROJECTED)
   * - ``gather_bytes_keys``
     - 32 x PERF_GATHER_READS
     - 32 x PERF_KEYS / 2
   * - ``gather_bytes_pairs``
     - 32 x PERF_GATHER_READS
     - 32 x PERF_PAIRS / 2
   * - ``pass1_cycles``
     - PERF_PASS1_CYCLES
     - PERF_PROJECTED

Limits
------

- Read data of different IDs is not interleaved unless ``+INTERLEAVE`` is
  given to ``test-top-random-mem``, because the interface does not say
  whether the manager accepts it.
- The error tests pick the failing client by address. Splat-fetch errors are
  armed by the first color write of view 0, which assumes that the binner has
  finished reading view 0's records by then.
- The binary32 planes are compared at binary16 precision.
- Lists longer than the sort entries end with LISTCAP, so termination during
  a merge from memory runs (R7) and the read-ahead case S2 are not reached.
  The scatter-rate run of R14 at 1440 x 1440 is not part of these tests.
