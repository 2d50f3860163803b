// Assertion macros for the cache RTL.
`ifndef IA_ASSERT_SVH
`define IA_ASSERT_SVH

`ifndef SYNTHESIS
`define IA_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define IA_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");

// A valid that is not taken stays up with the same payload.
`define IA_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

`define IA_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

`define IA_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define IA_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define IA_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define IA_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define IA_ASSERT_INIT(name, prop)
`define IA_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
