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

This is not a release. Every feature is built and runs at the top level in
`make test`, and `.ci/run` passes on a clean clone. The blend array is built
as a tree of registers with a 16-lane row as its unit. The row's layout
meets setup and hold at both corners, but the array around 16 hardened rows
does not yet meet timing (see Layout), so the block does not pass `make
pnr`. Every unit's RTL has changed since its own layout run, and `make pnr`
has not been run as one call on one commit.

## Features

- AXI4-Lite registers (`include/dgs_regs.h`), an 8-job queue, a status FIFO,
  ABORT, parameter and memory-error checks, 13 performance counters and an
  interrupt.
- AXI4 512-bit memory port with 128 reads and 32 writes in flight and a read
  reorder buffer with a share per client.
- FP16 and FP32 records, binary32 projection of one Gaussian-view per clock
  and SH color up to degree 3.
- Exact conservative binning at eight tile rows per clock, and a tile sorter
  that merges long lists through runs and spill passes in memory.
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

## Running

The test command is `make test`. `.ci/run` installs its packages and the
Python environment (`make venv`), runs `make lint`, `make test` and `make
elab`, then `make formal` beside `make mutants`, with `make coverage` in the
background at a lower priority. Every job count follows `nproc` and the
memory. On a clean clone of commit 275ce10 (the RTL and tests of today;
later commits change scripts and documents) with an empty HOME, alone on the
machine, it passed in 1,531 s on 8 cores (aim 30 minutes): 91 tests, 29
proofs, 44 of 59 mutant rows killed and the rest line-gone, not building,
proved equivalent or waived as the known issues list. On 2 cores it was last
measured on commit 42d9c7c (3,820 s with `taskset -c 0,1`, against the CI
limit of 120 minutes), and not on today's commit.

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
| Blend accept rate while a tile has work, measured scene | 0.937 (commit be5865e) | `test-top-throughput` | at least 0.90 |
| Job cycles, measured scene | 192,104 against 200,035 (commit be5865e) | `test-top-throughput` | 1.2 x (pairs + projections) |
| Record-gather bytes, measured scene | 1,911,296 against 3,610,992 (commit be5865e) | `test-top-throughput` | at most keys x 32 / 2 |
| Scatter at 1440 x 1440, 524,288 Gaussians | 5.73 keys per clock in Morton order, 0.22 in random order | `perf-binner-full` | stereo job within 6.67 million cycles (met in Morton order only) |
| Line and branch coverage, cover points | 99.8%, 99.4%, 72 of 73 points (commit 275ce10) | `coverage` | 90% each, and the plan's cover points |
| Setup slack, default build, synthesis estimate | -42 ps in the tile writer, row +2 ps (commit 253be0f) | `synth` | 480 MHz (2,080 ps) |
| Nets of the blend array's shell over 16 loads | 2,529, of them 154 from registers of the setup and controller and the job field `k_sigma` (commit 253be0f) | `synth` | none, by the plan's limit of 16 loads |

## Layout

`make pnr` lays the block out unit by unit, because it is far past the size
of one layout run, and the blend array as 16 hardened lane rows around its
shell. Slacks are in picoseconds at the slow (WC) and fast (BC) corners.
Every finished run routes every net with no DRC violation and is proved
equal to its RTL. The commit is that of the RTL laid out, or of the tree for
`pnr-raster_lane64` and `pnr-binner`. Every unit's RTL has changed since its
run, because each unit registers the job at its port. In the array laid out
on commit 51a3875 only the output buffer's row address has changed since, to
an equivalent bit rotation (caf3b3b). `doc/timing.rst` gives the areas, times
and settings.

| Run | Commit | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|
| `pnr-fetch` | 1256976 | +23.4 / +50.8 | +664.4 / +12.0 | met |
| `pnr-ctrl` | 743eefe | +672.9 / +47.4 | +1,058.0 / +8.1 | met |
| `pnr-mem_port` | 743eefe | +74.6 / +66.8 | +469.3 / +12.1 | met |
| `pnr-splat_fetch` | f3eda4e | +70.5 / +19.2 | +466.2 / +11.5 | met |
| `pnr-sh` | 7829d32 | +52.5 / +38.0 | +533.0 / +5.0 | met |
| `pnr-project` | 7829d32 | +77.8 / +19.6 | +514.2 / +1.4 | met |
| `pnr-tile_writer` | 630184f | +59.0 / +15.7 | +539.9 / +6.0 | met |
| `pnr-binner_cover` | e8a677f | +154.6 / +21.3 | +529.1 / +4.3 | met |
| `pnr-binner` | 114ce44 | +96.8 / +25.6 | +545.7 / +6.6 | met |
| `pnr-sorter` | 743eefe | +9.6 / +33.5 | +487.5 / +2.4 | met |
| `pnr-sorter1024` | 743eefe | +187.8 / +25.0 | +555.4 / +6.1 | met |
| `pnr-raster_row`, lane row | 51a3875 | +50.8 / +15.7 | +121.5 / +6.1 | met |
| `pnr-raster`, array of 16 rows | 51a3875 | -255.5 / +22.9 | +498.0 / -20.7 | missed, routed and proved |
| `pnr-raster_lane`, lane before the row | 743eefe | +67.8 / +39.5 | +764.9 / +6.9 | met, outside `make pnr` |
| `pnr-raster_lane64` | 865efe3 | +26.5 / +37.1 | +740.5 / +0.4 | met, outside `make pnr` |

## Known issues

Failing tests, missed targets and features not yet built are listed in
`doc/known_issues.rst`. The design is specified in `doc/spec.rst` and
`doc/interface.rst`.
