`ifndef LUG_ASSERT_SVH
`define LUG_ASSERT_SVH

// Every macro expands to nothing under SYNTHESIS, so synthesis and its lint never see the checks.
`ifndef SYNTHESIS

`define LUG_ASSERT_CLK(name, prop, clk, rst_n) \
  /* verilator lint_off SYNCASYNCNET */ /* disable iff reads the reset as a synchronous signal */ \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define LUG_ASSERT(name, prop) `LUG_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define LUG_ASSUME(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ /* disable iff reads the reset as a synchronous signal */ \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %m failed"); \
  /* verilator lint_on SYNCASYNCNET */

`define LUG_COVER(name, prop) \
  /* verilator lint_off SYNCASYNCNET */ /* disable iff reads the reset as a synchronous signal */ \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop)); \
  /* verilator lint_on SYNCASYNCNET */

`define LUG_ASSERT_KNOWN(name, sig) \
  `LUG_ASSERT(name, !$isunknown(sig))

// valid must stay asserted with stable data until ready takes it
`define LUG_ASSERT_HANDSHAKE(name, valid, ready, data) \
  `LUG_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data))

`define LUG_ASSERT_ONEHOT0(name, sig) \
  `LUG_ASSERT(name, $onehot0(sig))

// deferred immediate check for combinational modules without a clock
`define LUG_ASSERT_COMB(name, prop) \
  always_comb begin \
    name : assert final (prop) \
      else $error("assertion %m failed"); \
  end

`else

`define LUG_ASSERT_CLK(name, prop, clk, rst_n)
`define LUG_ASSERT(name, prop)
`define LUG_ASSUME(name, prop)
`define LUG_COVER(name, prop)
`define LUG_ASSERT_KNOWN(name, sig)
`define LUG_ASSERT_HANDSHAKE(name, valid, ready, data)
`define LUG_ASSERT_ONEHOT0(name, sig)
`define LUG_ASSERT_COMB(name, prop)

`endif

`endif
