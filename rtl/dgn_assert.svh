// Assertion macros shared by every dgn_ module.
`ifndef DGN_ASSERT_SVH
`define DGN_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent property on clk_i, disabled while rst_ni is low
`define DGN_ASSERT(NAME, PROP) \
  NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error("%m: assertion %s failed", `"NAME`");

// Signal never unknown out of reset
`define DGN_ASSERT_KNOWN(NAME, SIG) \
  `DGN_ASSERT(NAME, !$isunknown(SIG))

// Valid holds and payload stays stable until ready
`define DGN_ASSERT_HANDSHAKE(NAME, VALID, READY, PAYLOAD) \
  `DGN_ASSERT(NAME, ((VALID) && !(READY)) |=> ((VALID) && $stable(PAYLOAD)))

// Never true together
`define DGN_ASSERT_NEVER(NAME, COND) \
  `DGN_ASSERT(NAME, !(COND))

// Coverage point on clk_i
`define DGN_COVER(NAME, PROP) \
  NAME : cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

`else

`define DGN_ASSERT(NAME, PROP)
`define DGN_ASSERT_KNOWN(NAME, SIG)
`define DGN_ASSERT_HANDSHAKE(NAME, VALID, READY, PAYLOAD)
`define DGN_ASSERT_NEVER(NAME, COND)
`define DGN_COVER(NAME, PROP)

`endif

`endif
