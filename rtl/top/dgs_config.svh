// Build parameters; the file lists override them per shipped build.
`ifndef DGS_CONFIG_SVH
`define DGS_CONFIG_SVH

`ifndef DGS_LANES
`define DGS_LANES 256
`endif
`ifndef DGS_SORT_ENTRIES
`define DGS_SORT_ENTRIES 4096
`endif
`ifndef DGS_SH_DEGREE_MAX
`define DGS_SH_DEGREE_MAX 3
`endif

`endif
