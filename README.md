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

Every feature is built and runs at the top level in `make test`. Release
1.0 was stated on commit c6d59d1, whose layout cut the reset from timing.
With recovery and removal timed at every asynchronously reset register, on
commit 1133734 plain `make synth` passes (+44 ps by its estimate, fan-out
check passing) and plain `make pnr` passes 12 of its 13 runs: the blend
array misses WC setup by 109.5 ps and WC recovery by 94.9 ps, and the
target fails on it. The block is therefore not signed off under the present
constraints. The gate-level runs (`make test-gl-smoke`, `make
test-gl-reset-x`) pass on a netlist of the 64-lane, 1,024-entry build of the
same commit. Later commits change comments, a mutant row's line number,
documents, a lint waiver and the release register's simulation model, which
synthesis leaves out (`make synth-raster_shell` gives the same netlist byte
for byte), so no layout was run after them. Mutant M61 survives, awaiting a
proof at 16 and 32 groups. The known issues list the missed targets, that
mutant and the weaknesses.

## Features

- AXI4-Lite registers (`include/dgs_regs.h`), an 8-job queue, a status FIFO,
  ABORT, parameter and memory-error checks, 13 performance counters and an
  interrupt.
- AXI4 512-bit memory port with 128 reads and 32 writes in flight and a read
  reorder buffer with a share per client.
- FP16 and FP32 records, binary32 projection of one Gaussian-view per clock
  and SH color up to degree 3.
- Exact conservative binning at eight tile rows per clock, and a tile sorter
  that loads sorted runs of 256 keys, streams every list of up to the sort
  entries from the scratch with no merge pass and two tiles on chip, and
  merges longer lists through runs and spill passes in memory.
- Splat fetch with a 2,048-record cache, a blend array of 256, 128 or 64
  lanes with termination, bit-identical across lane counts, and a tile writer
  for RGBA8 or FP16 color with depth and transmittance planes.

## Builds

| File list | Lanes | Sort entries | SH degree |
|---|---|---|---|
| `rtl/dgs_default.f` | 256 | 4,096 | 3 |
| `rtl/dgs_lanes128.f` | 128 | 4,096 | 3 |
| `rtl/dgs_lanes64.f` | 64 | 4,096 | 3 |
| `rtl/dgs_sort2048.f` | 256 | 2,048 | 3 |
| `rtl/dgs_sort1024.f` | 256 | 1,024 | 3 |
| `rtl/dgs_sh0.f` | 256 | 4,096 | 0 |

Elaboration stops at a sort entry count other than a power of two from 128
to 4,096 (`doc/interface.rst`).

## Running

The test command is `make test`. `.ci/run` installs its packages and the
Python environment (`make venv`), runs `make lint`, `make test` and `make
elab`, then `make formal` beside `make mutants`, with `make coverage` in the
background at a lower priority. Every job count follows `nproc` and the
memory. On a clean clone of commit 9e71d9f with an empty HOME, on 8 cores
with no other job, it passed in 3,364 s: lint, 98 tests (5,266 s of
processor time), elab, 42 of 42 proofs, 45 of 67 mutant rows killed and the
rest line-gone, not building, proved equivalent, waived or awaiting a proof
as the known issues list, and 99.6% of lines, 99.2% of branches and 73 of 74
cover points, with `make coverage` the last to end. Later commits change
documents only. It was not run on 2 cores on this commit. The last run on 2
cores (`taskset -c 0,1`), of commit da7b416 with four tests fewer, took
4,208 s against the 120-minute limit.

`make synth` and `make pnr` run outside CI. The tool commands and versions
are in `tools/`, and `tools/README.rst` says which tool runs each step.

## Measured results

Figures of the default build from the make targets named, against the
requirements' targets. `doc/verification_plan.rst` and `doc/timing.rst` give
the rest.

| Figure | Result | Make target | Target |
|---|---|---|---|
| RGBA8 channels within 1 LSB of the float64 model, measured scene | 100.0%, worst 1 LSB | `test-top-throughput` | 99.9%, none beyond 4 LSB |
| FP16 channels within 2 ulps | 100.0% | `test-top-fp16-out` | 99.9% |
| Output across lane counts, band splits and sort entries, and under random memory timing | bit-identical | `test-top-lanes-identical`, `-bands-identical`, `-long-identical`, `-random-mem` | bit-identical |
| Blend accept rate while a tile has work, measured scene | 0.9405 (commit 5ace877) | `test-top-throughput` | at least 0.90 |
| Job cycles, measured scene | 192,929 against 201,409 (commit 5ace877) | `test-top-throughput` | 1.2 x (pairs + projections) |
| Record-gather bytes, measured scene | 1,914,208 against 2,045,456 (commit 5ace877) | `test-top-throughput`, line `gather_bytes_pairs` | at most pairs x 32 / 2 |
| Blend array wait clocks at tile changes, measured scene | 774 over 511 changes (commit 5ace877) | `test-top-throughput` | none, a measurement |
| Scatter at 1440 x 1440, 524,288 Gaussians | 5.73 keys per clock in Morton order, 0.22 in random order | `perf-binner-full` | stereo job within 6.67 million cycles (met in Morton order only) |
| Line and branch coverage, cover points | 99.6%, 99.2%, 73 of 74 points (commit 9e71d9f) | `coverage` | 90% each, and the plan's cover points |
| Setup slack, default build, synthesis estimate at 2,080 ps | +44 ps (block with row models +74 ps, row +44 ps, commit 1133734) | `synth` | 480 MHz (2,080 ps) |
| Register nets of the blend array's shell over their limit | none; 121 multiplier operand nets of 17 to 24 loads against 32, no other register net over 16 (commit 1133734) | `synth` | none, by the limits of `doc/timing.rst` |
| Setup slack of every unit synthesized alone, estimate at 2,080 ps | all met, least +44 ps (the lane row), binner +51 ps, tile writer and splat fetch +63 ps (commit 1133734) | `synth-<run>` in `pnr` | 480 MHz (2,080 ps) |

## Layout

`make pnr` lays the block out unit by unit, as the requirements allow past
40,000 cells (the block around its black-box rows alone is about 2.6
million): each of the ten units at its default size, the sorter also at
1,024 entries, the binner's coverage block, and the blend array as 16
hardened lane rows (`pnr-raster_row`) around its shell (`pnr-raster`). Every
run takes `syn/config.mk` and `syn/dgs_top.sdc`, times its reset input as
the output of the block's reset synchronizer, and checks recovery and
removal at both corners; the target fails if any run misses. Slacks are in
picoseconds at the slow (WC) and fast (BC) corners, from one plain `make
pnr` call on commit 1133734 after `make synth`, three runs at a time on 8
cores (5,217 s). Every run routes every net with no DRC violation and is
proved equal to its RTL, and every run but the array meets setup, hold,
recovery and removal at both corners. `doc/timing.rst` gives the areas,
times, hold buffers and settings.

| Run | WC setup / hold | WC recovery / removal | BC setup / hold | BC recovery / removal | Result |
|---|---|---|---|---|---|
| `pnr-fetch` | +210.9 / +19.4 | +1,557.1 / +62.8 | +844.7 / +14.9 | +1,673.1 / +41.9 | met |
| `pnr-ctrl` | +593.8 / +30.0 | +1,118.9 / +146.6 | +1,005.0 / +12.6 | +1,461.4 / +82.2 | met |
| `pnr-mem_port` | +252.7 / +25.1 | +1,029.2 / +90.3 | +547.2 / +11.4 | +1,419.4 / +55.0 | met |
| `pnr-splat_fetch` | +200.9 / +26.1 | +950.8 / +264.2 | +783.0 / +9.3 | +1,381.6 / +134.1 | met |
| `pnr-sh` | +224.8 / +8.8 | +1,483.4 / +55.7 | +1,009.8 / +3.6 | +1,632.7 / +38.5 | met |
| `pnr-project` | +141.7 / +21.4 | +1,374.2 / +39.7 | +713.9 / +6.5 | +1,581.4 / +27.6 | met |
| `pnr-tile_writer` | +141.9 / +20.6 | +1,236.5 / +45.1 | +703.2 / +11.1 | +1,511.6 / +38.7 | met |
| `pnr-binner_cover` | +162.1 / +14.8 | +1,186.4 / +34.0 | +594.5 / +6.7 | +1,484.8 / +32.8 | met |
| `pnr-sorter` | +200.7 / +19.9 | +791.3 / +361.6 | +631.3 / +13.5 | +1,292.8 / +187.4 | met |
| `pnr-sorter1024` | +231.1 / +23.5 | +627.5 / +257.5 | +581.2 / +11.4 | +1,225.5 / +138.8 | met |
| `pnr-raster_row`, lane row | +34.1 / +10.2 | +162.6 / +124.2 | +108.8 / +6.3 | +498.2 / +76.3 | met |
| `pnr-raster`, array of 16 rows | -109.5 / +23.4 | -94.9 / +354.8 | +466.3 / +6.8 | +793.0 / +205.6 | missed |
| `pnr-binner` | +141.7 / +19.1 | +264.7 / +171.3 | +524.0 / +7.6 | +1,001.6 / +100.4 | met |

## Known issues

Failing tests, missed targets and features not yet built are listed in
`doc/known_issues.rst`. The design is specified in `doc/spec.rst` and
`doc/interface.rst`.
