`include "chc_assert.svh"

module chc_home_region_walk
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // claim walk
    input  logic         claim_start_i,
    input  logic         claim_stop_i,
    input  region_addr_t claim_region_i,
    output logic         claim_busy_o,
    output logic         claim_done_o,

    // device walk
    input  logic               device_start_i,
    input  logic [Devices-1:0] devices_i,
    output logic               device_busy_o,

    // steps to the slice
    output logic       walk_valid_o,
    output walk_step_t walk_o,
    input  logic       walk_ready_i,
    input  logic       walk_done_i,
    input  logic       walk_more_i
);

  localparam int unsigned SetBits = $clog2(SfSets);

  typedef logic [SetBits-1:0] set_t;

  localparam set_t LastSet = set_t'(SfSets - 1);

  // step offered to the slice or awaiting its answer
  logic offer_q, offer_d;
  logic wait_q, wait_d;
  walk_kind_e kind_q, kind_d;

  // claim cursor, a pass from claim_set_q up to claim_last_q
  logic claim_run_q, claim_run_d;
  set_t claim_set_q, claim_set_d;
  set_t claim_last_q, claim_last_d;
  logic more_q, more_d;
  set_t more_first_q, more_first_d;
  set_t more_last_q, more_last_d;

  // device cursor
  logic device_run_q, device_run_d;
  set_t device_set_q, device_set_d;

  logic claim_answer;
  logic device_answer;
  logic step_free;
  logic pick_claim;

  assign claim_answer  = walk_done_i && (kind_q == WalkClaim);
  assign device_answer = walk_done_i && (kind_q == WalkDevice);

  // claim passes
  always_comb begin
    claim_run_d  = claim_run_q;
    claim_set_d  = claim_set_q;
    claim_last_d = claim_last_q;
    more_d       = more_q;
    more_first_d = more_first_q;
    more_last_d  = more_last_q;

    // sets go up within a pass, so the first set that answers more is the lowest
    if (claim_answer && claim_run_q) begin
      if (walk_more_i) begin
        more_d = 1'b1;
        more_last_d = claim_set_q;
        if (!more_q) begin
          more_first_d = claim_set_q;
        end
      end
      if (claim_set_q != claim_last_q) begin
        claim_set_d = claim_set_q + 1'b1;
      end else if (more_d) begin
        claim_set_d  = more_first_d;
        claim_last_d = more_last_d;
        more_d       = 1'b0;
      end else begin
        claim_run_d = 1'b0;
      end
    end

    if (claim_start_i) begin
      claim_run_d  = 1'b1;
      claim_set_d  = '0;
      claim_last_d = LastSet;
      more_d       = 1'b0;
    end

    if (claim_stop_i) begin
      claim_run_d = 1'b0;
    end
  end

  // device pass
  always_comb begin
    device_run_d = device_run_q;
    device_set_d = device_set_q;

    if (device_answer && device_run_q) begin
      if (device_set_q == LastSet) begin
        device_run_d = 1'b0;
      end else begin
        device_set_d = device_set_q + 1'b1;
      end
    end

    if (device_start_i) begin
      device_run_d = 1'b1;
      device_set_d = '0;
    end
  end

  // next step, the two kinds taking turns
  assign step_free  = !offer_q && (!wait_q || walk_done_i);
  assign pick_claim = claim_run_d && (!device_run_d || (kind_q == WalkDevice));

  always_comb begin
    offer_d = offer_q && !walk_ready_i;
    wait_d  = (wait_q && !walk_done_i) || (offer_q && walk_ready_i);
    kind_d  = kind_q;

    if (step_free && (claim_run_d || device_run_d)) begin
      offer_d = 1'b1;
      kind_d  = pick_claim ? WalkClaim : WalkDevice;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      wait_q <= 1'b0;
      kind_q <= WalkClaim;
      claim_run_q <= 1'b0;
      claim_set_q <= '0;
      claim_last_q <= '0;
      more_q <= 1'b0;
      more_first_q <= '0;
      more_last_q <= '0;
      device_run_q <= 1'b0;
      device_set_q <= '0;
    end else begin
      offer_q <= offer_d;
      wait_q <= wait_d;
      kind_q <= kind_d;
      claim_run_q <= claim_run_d;
      claim_set_q <= claim_set_d;
      claim_last_q <= claim_last_d;
      more_q <= more_d;
      more_first_q <= more_first_d;
      more_last_q <= more_last_d;
      device_run_q <= device_run_d;
      device_set_q <= device_set_d;
    end
  end

  // outputs
  assign walk_valid_o  = offer_q;
  assign claim_busy_o  = claim_run_q || ((offer_q || wait_q) && (kind_q == WalkClaim));
  assign device_busy_o = device_run_q || ((offer_q || wait_q) && (kind_q == WalkDevice));
  assign claim_done_o  = claim_answer;

  always_comb begin
    walk_o = '0;
    walk_o.kind = kind_q;
    if (kind_q == WalkClaim) begin
      walk_o.set = sf_set_t'(claim_set_q);
      walk_o.region = claim_region_i;
    end else begin
      walk_o.set = sf_set_t'(device_set_q);
      walk_o.devices = devices_i;
    end
  end

  if (SfSets < 16 || SfSets > (1 << SfSetWidthMax) || (SfSets & (SfSets - 1)) != 0) begin : g_bad_sets
    $error("SfSets %0d is not a power of two from 16 to 2048", SfSets);
  end

  // handshake with the slice
  `CHC_ASSERT(StepHeld, walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o))
  `CHC_ASSERT(OneStepInFlight, !(offer_q && wait_q))
  `CHC_ASSERT(DoneOnlyAwaited, walk_done_i |-> wait_q)
  `CHC_ASSERT(MoreOnlyOnClaim, walk_done_i && walk_more_i |-> kind_q == WalkClaim)
  `CHC_ASSERT_KNOWN(ValidKnown, walk_valid_o)
  `CHC_ASSERT_KNOWN(ReadyKnown, walk_ready_i)
  `CHC_ASSERT_KNOWN(DoneKnown, {walk_done_i, walk_done_i && walk_more_i})

  // walks
  `CHC_ASSERT(ClaimStartsIdle, claim_start_i |-> !claim_busy_o && !claim_stop_i)
  `CHC_ASSERT(DeviceStartsIdle, device_start_i |-> !device_busy_o)
  `CHC_ASSERT(PassInOrder, claim_run_q |-> claim_set_q <= claim_last_q)
  `CHC_ASSERT(MoreInPass, claim_run_q && more_q |-> more_first_q <= more_last_q)
  `CHC_ASSERT(DeviceStepNamesDevices, walk_valid_o && (kind_q == WalkDevice) |-> devices_i != '0)
  `CHC_ASSERT(ClaimStepOnlyInClaim, walk_valid_o && (kind_q == WalkClaim) && !$past(walk_valid_o)
                                    |-> claim_run_q)
  `CHC_ASSERT(DeviceStepOnlyInWalk, walk_valid_o && (kind_q == WalkDevice) && !$past(walk_valid_o)
                                    |-> device_run_q)

  `CHC_COVER(ClaimRepass, claim_answer && claim_run_q && claim_run_d && claim_set_q == claim_last_q)
  `CHC_COVER(KindsTakeTurns, walk_valid_o && claim_run_q && device_run_q)
  `CHC_COVER(StopWithStepOut, claim_stop_i && claim_busy_o && (kind_q == WalkClaim) && wait_q)
  `CHC_COVER(StepHeldOff, walk_valid_o && !walk_ready_i)

endmodule
