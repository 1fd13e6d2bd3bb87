// Assertion macros shared by every module
`ifndef MTC_ASSERT_SVH
`define MTC_ASSERT_SVH

`ifndef SYNTHESIS
`define MTC_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");
`define MTC_ASSERT_INIT(name, cond) \
  initial name: assert (cond) else $fatal(1, "parameter check %s failed", `"name`");
`define MTC_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define MTC_ASSERT(name, prop, clk, rst_n)
`define MTC_ASSERT_INIT(name, cond)
`define MTC_COVER(name, prop, clk, rst_n)
`endif

// Handshake stability: once valid, the payload holds until ready
`define MTC_ASSERT_STABLE(name, valid, ready, payload, clk, rst_n) \
  `MTC_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

// The same for a handshake whose sender may take an offer back with an
// explicit withdraw pulse in the following cycle
`define MTC_ASSERT_STABLE_OR_WITHDRAWN(name, valid, ready, payload, withdraw, clk, rst_n) \
  `MTC_ASSERT(name, (valid) && !(ready) |=> ((valid) && $stable(payload)) || (withdraw), clk, \
              rst_n)

`endif
