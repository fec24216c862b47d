`include "chc_assert.svh"

interface chc_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  import chc_pkg::*;

  logic    aw_valid;
  logic    aw_ready;
  axi_ax_t aw;
  logic    w_valid;
  logic    w_ready;
  axi_w_t  w;
  logic    b_valid;
  logic    b_ready;
  axi_b_t  b;
  logic    ar_valid;
  logic    ar_ready;
  axi_ax_t ar;
  logic    r_valid;
  logic    r_ready;
  axi_r_t  r;

  // slave outputs hold until taken
  `CHC_ASSERT(BValidHeld, b_valid && !b_ready |=> b_valid && $stable(b))
  `CHC_ASSERT(RValidHeld, r_valid && !r_ready |=> r_valid && $stable(r))
  `CHC_ASSERT_KNOWN(BValidKnown, b_valid)
  `CHC_ASSERT_KNOWN(RValidKnown, r_valid)
  `CHC_ASSERT_KNOWN(AwReadyKnown, aw_ready)
  `CHC_ASSERT_KNOWN(WReadyKnown, w_ready)
  `CHC_ASSERT_KNOWN(ArReadyKnown, ar_ready)
  `CHC_ASSERT(BKnown, b_valid |-> !$isunknown(b))
  `CHC_ASSERT(RCtrlKnown, r_valid |-> !$isunknown({r.id, r.resp, r.last}))

  // no transfer is accepted during reset
  `CHC_ASSERT(NoReadyInReset, !rst_ni |-> !aw_ready && !w_ready && !ar_ready, clk_i, 1'b1)

endinterface
