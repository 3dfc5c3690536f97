`ifndef CFI_ASSERT_SVH
`define CFI_ASSERT_SVH

`ifndef SYNTHESIS

// an assertion failure ends the simulation, so a broken invariant cannot flood the log
`define CFI_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $fatal(1, "assertion %s failed in %m", `"name`");

`define CFI_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $fatal(1, "assertion %s failed in %m", `"name`");

`define CFI_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name``_hold : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready) |=> (valid) && $stable(payload))) \
    else $fatal(1, "assertion %s failed in %m", `"name`");

`define CFI_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define CFI_ASSERT(name, prop)
`define CFI_ASSERT_KNOWN(name, sig)
`define CFI_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define CFI_COVER(name, prop)

`endif

`endif
