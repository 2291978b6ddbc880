// Assertion macros shared by every bvr_ module
`ifndef BVR_ASSERT_SVH
`define BVR_ASSERT_SVH

`ifdef SYNTHESIS

`define BVR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BVR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define BVR_ASSERT_INIT(name, prop)
`define BVR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`else

// Concurrent property checked on every clock outside reset
`define BVR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

// No X or Z outside reset
`define BVR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `BVR_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Elaboration-time check of parameters
`define BVR_ASSERT_INIT(name, prop) \
  initial begin : name \
    if (!(prop)) $fatal(1, "parameter check %m failed"); \
  end

`define BVR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`endif

`endif
