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

Release 1.0 is the RTL of commit c6d59d1 with the proof depths, mutant table
and documents of commit da7b416, and every feature is built and runs at the
top level in `make test`. On that RTL `make synth` meets the 2,080 ps clock by
its estimate (+39 ps) with its fan-out check passing, `make pnr` passes as
one call (all 13 runs routed with no DRC violation, setup and hold met at
both corners, each proved equal to its RTL), the gate-level runs pass, and
`.ci/run` passes on a clean clone with an empty HOME on 2 cores. On 8 cores
it passed every step but one formal cover depth, which was raised afterwards
and passed when rerun (see Running). The commits from c6d59d1 to da7b416
change only documents, mutant-table line numbers and formal proof depths.
Mutant M61 survives, awaiting a proof at 16 and 32 groups. The known issues
list the missed targets, that mutant and the weaknesses.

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
memory. On a clean clone of commit da7b416 (the RTL of commit c6d59d1) with
an empty HOME, on 2 cores (`taskset -c 0,1`) with no other job, it passed in
4,208 s against the 120-minute limit: lint, 94 tests (2,004 s of processor
time), elab, 42 of 42 proofs, 45 of 67 mutant rows killed and the rest
line-gone, not building, proved equivalent, waived or awaiting a proof as
the known issues list, and 99.6% of lines, 99.2% of branches and 73 of 74
cover points. On 8 cores with no other job, a clean clone of commit 6c92df2
(the same RTL) passed every step in 1,462 s but one formal cover run, whose
depth commit e9e352e raised and which then passed, and the CI run of commit
da7b416 passed in 1,420 s.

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
| Blend accept rate while a tile has work, measured scene | 0.9405 (commit c6d59d1) | `test-top-throughput` | at least 0.90 |
| Job cycles, measured scene | 192,929 against 201,409 (commit c6d59d1) | `test-top-throughput` | 1.2 x (pairs + projections) |
| Record-gather bytes, measured scene | 1,914,208 (commit c6d59d1), the pairs bound of that run not recorded | `test-top-throughput`, line `gather_bytes_pairs` | at most pairs x 32 / 2 |
| Blend array wait clocks at tile changes, measured scene | 774 over 511 changes (commit c6d59d1) | `test-top-throughput` | none, a measurement |
| Scatter at 1440 x 1440, 524,288 Gaussians | 5.73 keys per clock in Morton order, 0.22 in random order | `perf-binner-full` | stereo job within 6.67 million cycles (met in Morton order only) |
| Line and branch coverage, cover points | 99.6%, 99.2%, 73 of 74 points (commit 6c92df2) | `coverage` | 90% each, and the plan's cover points |
| Setup slack, default build, synthesis estimate at 2,080 ps | +39 ps (block with row models +39 ps, row +44 ps, commit c6d59d1) | `synth` | 480 MHz (2,080 ps) |
| Register nets of the blend array's shell over their limit | none; 114 multiplier operand nets of 17 to 24 loads against 32, no other register net over 16 (commit c6d59d1) | `synth` | none, by the limits of `doc/timing.rst` |
| Setup slack of every unit synthesized alone, estimate at 2,080 ps | all met, least +44 ps (the lane row), tile writer +63 ps (commit c6d59d1) | `synth-<run>` in `pnr` | 480 MHz (2,080 ps) |

## Layout

`make pnr` lays the block out unit by unit, because it is far past the size
of one layout run, and the blend array as 16 hardened lane rows around its
shell. Slacks are in picoseconds at the slow (WC) and fast (BC) corners.
`make pnr` ran as one call on commit c6d59d1, three runs at a time on 8
cores, and took 59 minutes. Every run routes every net with no DRC
violation, meets setup and hold at both corners and is proved equal to its
RTL. `doc/timing.rst` gives the areas, times, hold buffers and settings. The
gate-level runs (`make test-gl-smoke`, `make test-gl-reset-x`) pass on a
netlist of the 64-lane, 1,024-entry build of the same commit.

| Run | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|
| `pnr-fetch` | +207.6 / +21.0 | +838.7 / +15.4 | met |
| `pnr-ctrl` | +591.8 / +19.1 | +1,028.3 / +13.3 | met |
| `pnr-mem_port` | +177.0 / +31.1 | +513.8 / +12.1 | met |
| `pnr-splat_fetch` | +252.3 / +26.2 | +855.6 / +8.9 | met |
| `pnr-sh` | +200.8 / +9.8 | +1,054.6 / +2.3 | met |
| `pnr-project` | +149.1 / +16.5 | +722.6 / +7.5 | met |
| `pnr-tile_writer` | +146.6 / +19.1 | +703.9 / +3.5 | met |
| `pnr-binner_cover` | +167.7 / +12.3 | +621.6 / +5.4 | met |
| `pnr-binner` | +161.1 / +19.2 | +587.7 / +7.4 | met |
| `pnr-sorter` | +225.1 / +22.9 | +623.9 / +8.1 | met |
| `pnr-sorter1024` | +258.6 / +30.2 | +618.2 / +12.2 | met |
| `pnr-raster_row`, lane row | +52.3 / +6.6 | +130.9 / +3.3 | met |
| `pnr-raster`, array of 16 rows | +50.9 / +16.3 | +605.2 / +10.2 | met |

## Known issues

Failing tests, missed targets and features not yet built are listed in
`doc/known_issues.rst`. The design is specified in `doc/spec.rst` and
`doc/interface.rst`.
