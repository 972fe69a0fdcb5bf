# Dubno-GSR

Dubno-GSR is a 3D Gaussian splatting render accelerator in SystemVerilog. It
renders one or two views of a scene of up to 512K Gaussians into 16 x 16 pixel
tiles, with spherical harmonics up to degree 3, exact ellipse-to-tile binning,
a per-tile depth sort and front-to-back termination. It sits behind an AXI4-Lite
control port and one AXI4 512-bit memory port, on one clock with a 480 MHz
target in ASAP7.

```
             AXI4-Lite                                   irq
                 |                                        ^
          +------v----------------------------------------+------+
          |                    dgs_ctrl                           |
          |   registers, 8-job queue, status FIFO, counters       |
          +---+-------------------------------------------------+-+
              | job parameters, start, flush                    |
   +----------v--+   +-------------+   +-------------+   +------v------+
   | dgs_fetch   +-->| dgs_project +-->|             |   |             |
   | records     |   +-------------+   | dgs_binner  +-->| dgs_sorter  |
   |             +-->| dgs_sh      +-->| pass 1 and 2|   | tile sort   |
   +------+------+   +-------------+   +------+------+   +------+------+
          |                                   |                 | keys
          |                                   |          +------v------+
          |                                   |          | dgs_splat_  |
          |                                   |          | fetch, cache|
          |                                   |          +------+------+
          |                                   |                 | splats
          |                                   |          +------v------+
          |                                   |          | dgs_raster  |
          |                                   |          | blend array |
          |                                   |          +------+------+
          |                                   |                 | pixels
          |                                   |          +------v------+
          |                                   |          | dgs_tile_   |
          |                                   |          | writer      |
          |                                   |          +------+------+
   +------v-----------------------------------v-----------------v------+
   |      dgs_mem_port: five clients, reorder buffer, AXI4 512-bit     |
   +-------------------------------------------------------------------+
```

## Status

This is release 1.0: the RTL and testbench of this tree. Every feature of
the requirements is built and runs at the top level in `make test`, and no
data corruption or hang is known. The sign-off runs of the requirements
stand as follows, each figure with its make target below or in
`doc/timing.rst`:

- `.ci/run` (lint, test, elab, coverage, formal and mutants) passes on a
  clean clone: 32 minutes on this 8-core machine (commit c8c2124) and 104
  minutes on two of its cores (commit 2f36c99), see Running.
- Each of the twelve runs of `make pnr` routes every net with no DRC
  violation, meets setup and hold at both corners and is proved equal to
  its RTL, on the final RTL (the commits of the runs are under "Measured
  results"). `make pnr` has not been run as one call on one commit.
- `make synth` times the default build in one figure (+5 ps by the
  synthesis estimate) as the block around 256 timing models of the lane and
  the lane alone, not as one netlist, which needs about 28 GB.
- The synthesized netlist of the 64-lane, 1,024-entry build passes the smoke
  test and leaves reset from unknown values with every control output known
  (`make test-gl-smoke`, `make test-gl-reset-x`).

The release carries these exceptions, each in the known issues with its
best figure:

- The blend array around its lanes has no routed layout. Its best run
  (`make pnr-raster64`, 64 lanes as hardened blocks) misses setup at WC by
  2,771.5 ps after the clock tree, at lane inputs that the array broadcasts
  from one register to every lane, and its global routing did not converge.
  The fix lies in the RTL, where it lengthens the array's pipeline, and was
  not made. No path across the lane boundary has a figure from a routed
  layout, and the estimate of `make synth` does not hold there in layout.
- `.ci/run` takes 104 minutes on two cores against the limit of 90, and 32
  minutes on eight against the 30 aimed at.
- The scatter at 1440 x 1440 meets the 72 Hz stereo budget only in the
  spatially coherent storage order that the specification requires, the
  tile writer's synthesis estimate misses the clock by 85 ps (its layout
  meets setup), and one of the 68 functional cover points (a list of two
  spill passes) is hit only in the sorter's unit testbench, not at the top
  level.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, and the file lists `dgs_<build>.f` |
| `include/dgs_regs.h` | register map for software |
| `dv/` | unit testbenches, the top-level testbench, the float64 reference model and the mutant scripts |
| `doc/` | interface, block specification, unit notes, verification plan, design review, known issues |
| `syn/` | synthesis and layout constraints |
| `tools/` | the make include and notes for the simulator, synthesis, layout and equivalence tools |

## Builds

| File list | Lanes | Sort entries | SH degree |
|---|---|---|---|
| `rtl/dgs_default.f` | 256 | 4,096 | 3 |
| `rtl/dgs_lanes128.f` | 128 | 4,096 | 3 |
| `rtl/dgs_lanes64.f` | 64 | 4,096 | 3 |
| `rtl/dgs_sort2048.f` | 256 | 2,048 | 3 |
| `rtl/dgs_sort1024.f` | 256 | 1,024 | 3 |
| `rtl/dgs_sh0.f` | 256 | 4,096 | 0 |

## Running

The test command is `make test`. `.ci/run` installs what it needs (the
Python packages of `dv/requirements.txt` go into a virtual environment under
`build/venv`, `make venv`), starts `make coverage` in the background at a
lower priority and runs `make lint`, `make test` and `make elab`, then `make
formal` beside `make mutants`. Every job count follows `nproc` and, for the
memory-heavy builds and simulations, one per 2.5 GB of memory. On clean
clones with an empty HOME it passed:

| Cores | Commit | PATH | Time | Limit or aim |
|---|---|---|---|---|
| 8 | 54cb9b5 | the machine's | 1,944 s (32 minutes) | aim 30 minutes |
| 8 | c8c2124 | the machine's | 1,926 s (32 minutes) | aim 30 minutes |
| 8 | 2f36c99 | the machine's | 1,963 s (33 minutes) | aim 30 minutes |
| 2 (`taskset -c 0,1`) | 2f36c99 | the distribution's standard bin and sbin folders only | 6,254 s (104 minutes) | limit 90 minutes |

In the 8-core run of c8c2124, alone on the machine, `make test` ran 86
tests (4,428 s of processor time), 38 of the 47 mutant rows were killed,
the 29 proofs of `make formal` passed in 333 s, and coverage gave 1,299 of
1,302 lines, 1,500 of 1,512 branches and 67 of 68 cover points. The run of
54cb9b5, after the layout settings and the SDC's rearranged port delays,
passed alone on the machine with the same counts (4,583 s of processor time
in `make test`, the proofs in 342 s), and the later commits change
documents only. In the 8-core run of 2f36c99 `make test`
took 4,464 s of processor time, the proofs 359 s, and `make coverage`
1,944 s beside the other targets. The 2-core run shared the machine with a layout
run on the other six cores. It used 12,340 s of processor time, so two cores
cannot run it in less than about 103 minutes in any order, and the limit of
90 minutes needs at least 1,540 s less of it (see the known issues).

- `make lint` runs Verilator with `-Wall` and slang on every build.
- `make test` runs every unit and top-level test and prints one line per test.
- `make elab` reads each build in the synthesis tool and refuses latches,
  combinational loops and undriven or multiply driven nets.
- `make formal` runs the SymbiYosys proofs of `dv/formal`, one folder per
  proof, and fails unless every proof passes.
- `make mutants` runs the deliberate test bugs of `dv/mutants/table.tsv`.
- `make coverage` builds the unit testbenches and the 64-lane, 1,024-entry
  top-level testbench in Verilator with line and branch coverage and the
  functional cover points of `dv/top/tb_cover.sv`, runs 18 unit and 44
  top-level tests, and checks the merged figures against 90% of lines and of
  branches. It gives 99.7% of lines, 99.2% of branches and 67 of 68 cover
  points (commit 2f36c99, see the verification plan). Twelve long top-level
  runs (`COV_LEFT_OUT`) stay targets of their own but are left out, because
  they run in `make test` and the other runs reach every point that they
  reach.
- `make pnr`, outside CI, lays out the units `dgs_fetch`, `dgs_ctrl`,
  `dgs_mem_port`, `dgs_splat_fetch`, `dgs_sh`, `dgs_project`,
  `dgs_tile_writer` and `dgs_binner`, the sorter at 4,096 and 1,024 entries
  (`pnr-sorter`, `pnr-sorter1024`), the binner's coverage block
  (`pnr-binner_cover`) and the blend lane of the 256 and 64-lane builds
  (`pnr-raster_lane`, `pnr-raster_lane64`), each as its own run (`make
  pnr-<run>`) from `syn/config.mk` and `syn/dgs_top.sdc`, proves each routed
  netlist equal to its RTL and prints the figures of every run. The block is
  laid out unit by unit because it is far past the size of one layout run
  (about 2.2 million cells around the lanes). The blend array is laid out
  at 64 lanes with the lane's layout as 64 hardened blocks (`make
  pnr-raster64`, outside `make pnr`, five runs and none routed), and the
  default 256-lane array is to be represented by that run and the lane run.
- `make synth` times the default build in one figure: the lane, its timing
  model, and the block around 256 instances of that model.
- `make test-gl-smoke` and `make test-gl-reset-x`, outside CI, run the
  top-level smoke test and a reset from unknown values on the synthesized
  netlist of the 64-lane, 1,024-entry build (`make synth-top_gl`). The
  reset test fails on any unknown bit of the register port's and memory
  port's valid, ready and last signals, the interrupt and the status
  outputs.

The tool commands are in `tools/tools.mk`, and `tools/README.rst` says which
tool runs each step.

## Features

What the RTL does today, each item run at the top level by `make test`:

- AXI4-Lite registers, an 8-job queue with staging registers, a 9-word status
  FIFO, ABORT, parameter checks (status PARAM, including the least covariance
  dilation), memory-error capture that re-arms on every clear, 13
  performance counters and a level interrupt.
- AXI4 512-bit memory port with 128 reads and 32 writes in flight, a read
  reorder buffer with a reserved share per client, in-order return per client,
  weighted round-robin arbitration and narrow 32-byte reads.
- Fetch of FP16 and FP32 records, issued once per view, with non-finite
  records culled and counted.
- Projection of one Gaussian-view per clock in binary32, with the culls, the
  factored conic, the eigenvalue radius and the binary32 depth key of the
  specification.
- SH color up to degree 3 (and a degree-0 build).
- Binner with exact conservative coverage at eight tile rows per clock,
  counting by row-span differences, band planning with a band-height cap, a
  pass two that reads two records per clock, key scatter through a
  sixteen-bank write-combining buffer, and band hand-off with release.
- Tile sorter with four scratch regions, runs of 64 at load, merge passes for
  lists over 1,024 keys and two 16-way streaming mergers. Lists longer than
  the sort entries are sorted into runs in the spill area, merged from memory
  through per-leaf prefetch rings, with 16-way spill passes above 16 runs
  and status SPILL when the area is too small.
- Splat fetch with a 2,048-record eight-way cache, a tag store copy and a
  lookup per clock for each of two key streams, two miss allocations per
  clock and three queue regions, so three tiles are in flight.
- Blend array of 256, 128 or 64 lanes with termination, giving bit-identical
  output across lane counts and band splits. Finished tiles wait in RAM for
  the tile writer, so tiles of any length follow back to back.
- Tile writer with background compositing, RGBA8 or FP16 color, and the
  expected-depth and transmittance planes.
- RAM wrappers that build every array above 4,096 bits from the ASAP7
  platform's fakeram and fakeregfile macros, with simulation models of our
  own, and give the same read data whatever a macro returns on a read of the
  word being written.

## Measured results

Figures from the targets named, on the default build unless a row says
otherwise. The requirements' targets are in the last column, and a miss is
also in the known-issues list.

| Figure | Result | Make target | Target |
|---|---|---|---|
| RGBA8 channels within 1 LSB of the float64 model, measured scene | 100.0%, worst 1 LSB | `test-top-throughput` | 99.9%, none beyond 4 LSB |
| FP16 channels within 2 ulps | 100.0% | `test-top-fp16-out` | 99.9% |
| Output across 256, 128 and 64 lanes, and across three band splits | bit-identical | `test-top-lanes-identical`, `test-top-bands-identical` | bit-identical |
| Output under random memory latency and backpressure | bit-identical | `test-top-random-mem`, `test-top-long-random-mem` | bit-identical |
| Output of a long-list scene across 1,024, 2,048 and 4,096 sort entries | bit-identical | `test-top-long-identical` | bit-identical |
| Blend accept rate while a tile has work, measured scene | 0.935 (124,785 of 133,464 cycles); 0.933 and 0.934 on scene seeds 2 and 3 before the memory port's issue stages | `test-top-throughput`, `test-top-throughput-seed2`, `-seed3` | at least 0.90 |
| Job cycles, measured scene | 190,399 against 197,742; 190,717 against 197,762 and 190,945 against 198,224 on seeds 2 and 3 before the memory port's issue stages | `test-top-throughput`, `test-top-throughput-seed2`, `-seed3` | 1.2 x (pairs + projections) |
| Record-gather bytes, measured scene | 1,902,464 bytes against 3,610,992 (keys) and 1,996,560 (evaluated pairs) | `test-top-throughput` | at most keys x 32 / 2 |
| Pass one, measured scene | 40,336 cycles | `test-top-throughput` | (plan: G = 40,000) |
| Binner pass two, measured scene | 7.58 keys per clock, view 0 scattered in 15,405 cycles | `perf-binner` | (plan: two records per clock) |
| Scatter at 1440 x 1440, 524,288 Gaussians | 5.73 keys per clock in Morton order, 0.22 in random order | `perf-binner-full` | stereo job within 6.67 million cycles (met in Morton order only) |
| Stream of a 20,000-key list from memory runs, 150-cycle memory | 1.000 key per clock | `perf-sorter-long` | one key per clock |
| RGBA8 at the least accepted dilation (2^-10), needles on pixel rows | 100% within 1 LSB, worst 1 LSB | `test-top-dilation` | 99.9%, none beyond 4 LSB |
| 1440 x 1440 view with all 524,288 Gaussians in one tile, 1,024-entry build | 5,094,026 cycles, passes the model's checks | `test-top-one-tile-all` (RTL commit c0cb89a) | completes |

The measured scene on the 64-lane build (`make test-top-throughput-lanes64`,
outside `make test`, RTL commit c0cb89a) took 499,515 cycles with an accept
rate of 0.2506, against at most 0.25 there because a splat takes four clocks
of a 64-lane array. RGBA8 is 100% within 1 LSB and gather is 1,895,232
bytes.

Synthesis runs at the slow ASAP7 corner against the 2,080 ps clock, with every
RAM wrapper above 4,096 bits built from the platform's macros. The default
build at 256 lanes is timed in one figure (`make synth`, RTL commit c4e12a8):
the block around 256 instances of the lane's timing model (`make
synth-top_shell`, 2,230,218 cells outside the lanes, 823 macros, 9.0 GB)
meets the synthesis estimate with 5 ps, and the lane itself (`make
synth-raster_lane`, 26,305 cells) with 7 ps. Across the lane boundary the
netlist gives +135.3 ps of setup out of a lane and +28.2 ps and +23.6 ps of
hold into and out of it. In their unit runs
the projection meets the estimate with 16 ps (`make synth-project`), splat
fetch with 5 ps at 2,080 ps and 33 ps at 1,980 ps (`make
synth-splat_fetch`), and the tile writer misses it by 85 ps (`make
synth-tile_writer`). Per-unit figures are in `doc/timing.rst`.

Layout (`make pnr-<run>`, at both corners). The RTL of every run below is
the final RTL (commit 743eefe), apart from comments. The fetch run comes
from RTL commit 1256976, splat fetch from f3eda4e, SH and the projection
from 7829d32, the binner's coverage block from e8a677f, the tile writer
from 630184f with a hold repair after detailed routing, the 64-lane build's
lane, routed up to M6 so that the array can reach its supply from M7, from
commit 865efe3, and the binner, the control unit, the memory port, the
sorter at both sizes and the 256-lane build's lane from commits 114ce44 to
6903a8e. The binner and the 1,024-entry sorter count their port delays from
their own clock tree (see `doc/timing.rst`, "Constraints"). Every run meets
setup and hold at both corners. `doc/timing.rst` ("Layout results") gives
the areas, times and notes of each run, and `syn/pnr_report.py` prints them
at the end of `make pnr`:

| Run | Cells | Macros | WC setup / hold (ps) | BC setup / hold (ps) | Unrouted, DRC | Equivalence |
|---|---|---|---|---|---|---|
| `pnr-fetch` | 32,647 | 0 | +23.4 / +50.8 | +664.4 / +12.0 | 0, 0 | proved |
| `pnr-raster_lane` | 31,780 | 0 | +67.8 / +39.5 | +764.9 / +6.9 | 0, 0 | proved |
| `pnr-ctrl` | 58,730 | 20 | +672.9 / +47.4 | +1,058.0 / +8.1 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-mem_port` | 119,759 | 49 | +74.6 / +66.8 | +469.3 / +12.1 | 0, 0 | proved |
| `pnr-splat_fetch` | 176,725 | 268 | +70.5 / +19.2 | +466.2 / +11.5 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-sh` | 255,869 | 36 | +52.5 / +38.0 | +533.0 / +5.0 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-project` | 356,036 | 4 | +77.8 / +19.6 | +514.2 / +1.4 | 0, 0 | proved |
| `pnr-sorter1024` | 234,502 | 46 | +187.8 / +25.0 | +555.4 / +6.1 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-tile_writer` | 479,910 | 13 | +59.0 / +15.7 | +539.9 / +6.0 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-binner_cover` | 257,464 | 20 | +154.6 / +21.3 | +529.1 / +4.3 | 0, 0 | proved |
| `pnr-raster_lane64` | 47,908 | 0 | +26.5 / +37.1 | +740.5 / +0.4 | 0, 0 | proved |
| `pnr-sorter` | 251,232 | 52 | +9.6 / +33.5 | +487.5 / +2.4 | 0, 0 | proved, with an x of the RTL as any value |
| `pnr-binner` | 851,849 | 341 | +96.8 / +25.6 | +545.7 / +6.6 | 0, 0 | proved, with an x of the RTL as any value |

The binner as a whole took 2,197 s of layout on 5 threads with a peak of
11.9 GB, and 555 s of equivalence check, and its 341 macros leave 234,976
of 2,587,136 bits unused. Its first run, with port delays from the ideal
edge, missed setup at WC by 497.1 ps (656 memory-port outputs, whose launch
clock arrives about 770 ps after that edge, and 301 registers) and took
154,316 hold buffers after the clock tree against 1,577 now. On the final
RTL the memory port first missed hold at BC by 11.9 ps and now repairs hold
to a margin, and the 1,024-entry sorter first missed setup at WC by 21.6 ps
through the hold buffers at a port. The 4,096-entry sorter took 1,035 s
with a peak of 3.6 GB. The tile writer, whose earlier run missed hold at BC
by 2.3 ps at a register-file macro's write data pin, meets it with 6.0 ps
after the hold repair on the routed design. The 64-lane array around hardened
lanes (154,279 cells by synthesis, 64 lane macros) has no routed run in
five: the power grid first could not reach the lanes, global placement did
not settle twice with the lanes 4 um apart, and with 20 um channels in a die
1,334 um square the repair after the clock tree left setup at WC at
-2,807.4 ps with port delays from the ideal edge and at -2,771.5 ps with
port delays from its own tree, whose global routing began 10,965,246 tracks
over capacity and was stopped at 5,434,030 after eleven rounds.
The synthesized netlist of the 64-lane, 1,024-entry build passes the smoke
test (`make test-gl-smoke`) and leaves
reset from unknown values with every control output known (`make
test-gl-reset-x`), on commit 114ce44, whose RTL last changed in 743eefe.

## Known issues

The one list of known issues, missed targets and features not yet built is
`doc/known_issues.rst`.
