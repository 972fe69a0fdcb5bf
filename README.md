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

The test command is `make lint test elab`, which `.ci/run` calls after
installing what it needs.

- `make lint` runs Verilator with `-Wall` and slang on every build.
- `make test` runs every unit and top-level test and prints one line per test.
- `make elab` reads each build in the synthesis tool and refuses latches,
  combinational loops and undriven or multiply driven nets.
- `make mutants` runs the deliberate test bugs of `dv/mutants/table.tsv`.

The tool commands are in `tools/tools.mk`, and `tools/README.rst` says which
tool runs each step.

## Features

FEATURES

## Measured results

RESULTS

## Known issues

The one list of known issues, missed targets and features not yet built is
`doc/known_issues.rst`.
