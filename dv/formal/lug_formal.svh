`ifndef LUG_FORMAL_SVH
`define LUG_FORMAL_SVH

`include "lug_assert.svh"

// The solver takes immediate checks only, so under FORMAL a property is an
// immediate assertion sampled while reset is released. In simulation the
// same expression becomes a concurrent assertion, and an assumption on the
// environment is checked as an assertion.
`ifdef FORMAL

`define LUG_PROP_ASSERT(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end

`define LUG_PROP_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assume (prop); \
    end \
  end

`else

`define LUG_PROP_ASSERT(name, prop) `LUG_ASSERT(name, prop)
`define LUG_PROP_ASSUME(name, prop) `LUG_ASSERT(name, prop)

`endif

`endif
