`ifndef SCO_ASSERT_SVH
`define SCO_ASSERT_SVH

`ifndef SYNTHESIS
`define SCO_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
  else $error("assertion %s failed", `"name`");

`define SCO_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
  else $error("assertion %s failed", `"name`");

`define SCO_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define SCO_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SCO_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SCO_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
