`ifndef FB_ASSERT_SVH
`define FB_ASSERT_SVH

// assertions compile out of synthesis and out of the formal flow's netlist reads
`ifndef SYNTHESIS
`define FB_ASSERTIONS_ON
`endif

`ifdef FB_ASSERTIONS_ON

`define FB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define FB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define FB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define FB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `FB_ASSERT(name, !$isunknown(sig), clk, rst_n)

// a valid that was not taken stays up with the same payload
`define FB_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `FB_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define FB_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `FB_ASSERT(name, $onehot0(sig), clk, rst_n)

`define FB_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $error("%m: assertion %s failed", `"name`"); \
  end

`else

`define FB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define FB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define FB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define FB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define FB_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define FB_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define FB_ASSERT_INIT(name, expr)

`endif

`endif
