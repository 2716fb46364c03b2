// Assertion macros

`ifndef TCMS_ASSERT_SVH
`define TCMS_ASSERT_SVH

// Concurrent assertions are sampled on clk_i and disabled while rst_ni is
// low. They compile to nothing for synthesis and for the formal front end,
// which takes only single-expression properties written in its own form.
`ifndef SYNTHESIS
`ifndef FORMAL
`define TCMS_SVA_ON
`endif
`endif

`ifdef TCMS_SVA_ON

`define TCMS_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define TCMS_ASSUME_CLK(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %m failed");

`define TCMS_COVER_CLK(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define TCMS_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) begin \
      $error("assertion %m failed at elaboration"); \
    end \
  end

`else

`define TCMS_ASSERT_CLK(name, prop, clk, rst_n)
`define TCMS_ASSUME_CLK(name, prop, clk, rst_n)
`define TCMS_COVER_CLK(name, prop, clk, rst_n)
`define TCMS_ASSERT_INIT(name, expr)

`endif

// Shorthands on the module's own clk_i and rst_ni
`define TCMS_ASSERT(name, prop) `TCMS_ASSERT_CLK(name, prop, clk_i, rst_ni)
`define TCMS_ASSUME(name, prop) `TCMS_ASSUME_CLK(name, prop, clk_i, rst_ni)
`define TCMS_COVER(name, prop) `TCMS_COVER_CLK(name, prop, clk_i, rst_ni)
`define TCMS_ASSERT_KNOWN(name, sig) `TCMS_ASSERT_CLK(name, !$isunknown(sig), clk_i, rst_ni)

`endif
