`ifndef EB_ASSERT_SVH
`define EB_ASSERT_SVH

// concurrent checks are compiled out for synthesis and formal reads of the rtl
`ifdef SYNTHESIS
`define EB_NO_SVA
`endif
`ifdef EB_FORMAL
`define EB_NO_SVA
`endif

`ifdef EB_NO_SVA

`define EB_ASSERT(name, prop)
`define EB_ASSERT_CLK(name, prop, clk, rst_n)
`define EB_ASSUME(name, prop)
`define EB_COVER(name, prop)
`define EB_ASSERT_KNOWN(name, sig)
`define EB_ASSERT_INIT(name, expr)

`else

`define EB_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");

`define EB_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define EB_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %m failed");

`define EB_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define EB_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("assertion %m failed: unknown value");

`define EB_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "elaboration check %m failed"); \
  end

`endif

`endif
