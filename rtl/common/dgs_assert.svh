// Assertion macros shared by every module.
`ifndef DGS_ASSERT_SVH
`define DGS_ASSERT_SVH

`ifndef SYNTHESIS
`define DGS_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define DGS_ASSERT_NEVER(name, cond, clk, rst_n) \
  `DGS_ASSERT(name, !(cond), clk, rst_n)

`define DGS_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `DGS_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid stays high and payload holds until ready
`define DGS_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// The same, where a stop or a job start may end the stream or change its payload
`define DGS_ASSERT_HANDSHAKE_STOP(name, valid, ready, payload, stop, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready) && !(stop)) |=> (((valid) && $stable(payload)) || (stop))) \
    else $error("%m: %s", `"name`");

`define DGS_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define DGS_ASSERT(name, prop, clk, rst_n)
`define DGS_ASSERT_NEVER(name, cond, clk, rst_n)
`define DGS_ASSERT_KNOWN(name, sig, clk, rst_n)
`define DGS_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define DGS_ASSERT_HANDSHAKE_STOP(name, valid, ready, payload, stop, clk, rst_n)
`define DGS_COVER(name, prop, clk, rst_n)
`endif

`endif
