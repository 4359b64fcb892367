// =============================================================================
// tnl_assert.svh : assertion macros shared by every module
// =============================================================================

`ifndef TNL_ASSERT_SVH
`define TNL_ASSERT_SVH

// Assertions use the enclosing module's clk_i and rst_ni. Synthesis and the
// formal flow define SYNTHESIS, so these compile away there.
`ifndef SYNTHESIS

`define TNL_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define TNL_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define TNL_ASSERT_ONEHOT0(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sig)) \
    else $error("%m: %s", `"name`");

`define TNL_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define TNL_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Held valid and stable payload until ready
`define TNL_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid && !ready) |=> (valid && $stable(payload))) \
    else $error("%m: %s", `"name`");

`else

`define TNL_ASSERT(name, prop)
`define TNL_ASSERT_KNOWN(name, sig)
`define TNL_ASSERT_ONEHOT0(name, sig)
`define TNL_ASSUME(name, prop)
`define TNL_COVER(name, prop)
`define TNL_ASSERT_HANDSHAKE(name, valid, ready, payload)

`endif

`endif
