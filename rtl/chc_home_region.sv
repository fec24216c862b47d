`include "chc_assert.svh"

module chc_home_region
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

    // region messages and RegionAck
    input  logic     [Devices-1:0] msg_valid_i,
    input  req_msg_t [Devices-1:0] msg_i,
    output logic     [Devices-1:0] msg_ready_o,
    output logic     [Devices-1:0] rsp_valid_o,
    output rsp_msg_t [Devices-1:0] rsp_o,
    input  logic     [Devices-1:0] rsp_grant_i,

    // owner lookups
    input  line_t  [Slices-1:0] lookup_line_i,
    output owner_t [Slices-1:0] lookup_owner_o,

    // walks through the slices
    output logic         [Slices-1:0] walk_valid_o,
    output walk_step_t   [Slices-1:0] walk_o,
    input  logic         [Slices-1:0] walk_ready_i,
    input  logic         [Slices-1:0] walk_done_i,
    input  logic         [Slices-1:0] walk_more_i,
    output logic                      claim_valid_o,
    output region_addr_t              claim_region_o,
    input  logic         [Slices-1:0] claim_live_i,

    // device links
    input  logic [Devices-1:0] link_active_i,
    input  logic               init_done_i,
    output logic [Devices-1:0] dev_masked_o,
    output logic [Devices-1:0] dev_ready_o,
    output logic [Devices-1:0] walk_busy_o,

    // owner table read by the registers
    input  logic   [OwnerWordWidth-1:0] owner_word_i,
    output owner_t [ OwnersPerWord-1:0] owner_word_o,

    output home_err_t err_o
);

  localparam int unsigned QueuePtrWidth = $clog2(RegionQueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(RegionQueueDepth + 1);
  localparam int unsigned OwnerSlotWidth = $clog2(OwnersPerWord);

  // The first claim step is offered this many cycles after the owner table write, so that
  // every slice decision made with the old owner has written its filter row. The RegionAck
  // waits as long after the last claim step for the slices' registered live compare.
  localparam int unsigned ClaimSettleCycles = 4;
  localparam int unsigned LiveSettleCycles = 3;
  localparam int unsigned SettleWidth = $clog2(ClaimSettleCycles);
  localparam int unsigned LiveWidth = $clog2(LiveSettleCycles + 1);

  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [TrackerWidth-1:0] msg_tag_t;
  typedef logic [SettleWidth-1:0] settle_t;
  typedef logic [LiveWidth-1:0] live_count_t;

  typedef struct packed {
    logic claim;
    region_t region;
    msg_tag_t tag;
  } queued_msg_t;

  typedef enum logic [2:0] {
    MsgIdle     = 3'd0,
    MsgDecide   = 3'd1,
    ClaimSettle = 3'd2,
    ClaimWalk   = 3'd3,
    ClaimAbort  = 3'd4
  } handler_e;

  // owner code of one of the given devices
  function automatic logic owned_by(owner_t owner, logic [Devices-1:0] devices);
    return owner[DevWidth] && devices[owner[DevWidth-1:0]];
  endfunction

  // owner table
  owner_t [Regions-1:0] owner_q;
  owner_t [Regions-1:0] owner_d;
  logic table_write;
  owner_t table_owner;

  // device state
  logic [Devices-1:0] active_q;
  logic [Devices-1:0] fall;
  logic [Devices-1:0] down;
  logic [Devices-1:0] masked_q, masked_d;
  logic [Devices-1:0] pending_q, pending_d;
  logic [Devices-1:0] walking_q, walking_d;
  logic device_start;
  logic [Slices-1:0] device_busy;

  // intake and queue
  logic [Devices-1:0] intake_request;
  logic [Devices-1:0] intake_grant;
  dev_t intake_dev;
  logic intake_valid;
  logic push;
  queued_msg_t push_msg;
  logic queue_full;
  logic pop;
  logic head_valid;
  queued_msg_t head_msg;
  logic [QueueCountWidth-1:0] queue_count;
  dev_t [RegionQueueDepth-1:0] queue_dev_q;
  logic [RegionQueueDepth-1:0] queue_live_q;
  queue_ptr_t queue_wr_q;
  queue_ptr_t queue_rd_q;
  dev_t head_dev;
  logic head_live;

  // message handler
  handler_e handler_q, handler_d;
  owner_t read_owner_q;
  owner_t current_owner;
  owner_t requester;
  settle_t settle_q, settle_d;
  live_count_t since_done_q;
  dev_t claim_dev_q;
  msg_tag_t claim_tag_q;
  region_addr_t claim_region_q;
  logic claim_accept;
  logic claim_open;
  logic claim_start;
  logic claim_stop;
  logic [Slices-1:0] claim_busy;
  logic [Slices-1:0] claim_done;
  logic refuse;

  // RegionAck per device
  logic [Devices-1:0] ack_valid_q;
  logic [Devices-1:0] ack_err_q;
  msg_tag_t [Devices-1:0] ack_tag_q;
  logic ack_set;
  dev_t ack_dev;
  logic ack_err;
  msg_tag_t ack_tag;
  home_err_t err_q, err_d;

  // a device is down from the fall of its link until its directory walk has ended
  assign fall = active_q & ~link_active_i;
  assign down = ~link_active_i | masked_q;

  // intake, round-robin over the links
  assign intake_request = msg_valid_i & ~down & {Devices{init_done_i}};

  chc_rr_arb #(
      .N(Devices)
  ) u_intake_arb (
      .clk_i,
      .rst_ni,
      .req_i      (intake_request),
      .advance_i  (push),
      .grant_o    (intake_grant),
      .grant_idx_o(intake_dev),
      .valid_o    (intake_valid)
  );

  assign push = intake_valid && !queue_full;
  assign msg_ready_o = queue_full ? '0 : intake_grant;

  assign push_msg = '{
          claim: (msg_i[intake_dev].op == ReqRegionClaim),
          region: msg_i[intake_dev].addr[RegionWidth-1:0],
          tag: msg_i[intake_dev].tag
      };

  logic unused_msg_addr;
  always_comb begin
    unused_msg_addr = 1'b0;
    for (int d = 0; d < Devices; d++) begin
      unused_msg_addr ^= ^msg_i[d].addr[LineAddrWidth-1:RegionWidth];
    end
  end

  chc_fifo #(
      .Width($bits(queued_msg_t)),
      .Depth(RegionQueueDepth)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .push_i (push),
      .data_i (push_msg),
      .full_o (queue_full),
      .pop_i  (pop),
      .valid_o(head_valid),
      .data_o (head_msg),
      .count_o(queue_count)
  );

  // Sender and liveness of each queue entry run beside the queue. An entry whose device goes
  // down is dropped at the head, even if the device is up again by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q   <= '0;
      queue_rd_q   <= '0;
      queue_dev_q  <= '0;
      queue_live_q <= '0;
    end else begin
      for (int i = 0; i < RegionQueueDepth; i++) begin
        if (down[queue_dev_q[i]]) begin
          queue_live_q[i] <= 1'b0;
        end
      end
      if (push) begin
        queue_dev_q[queue_wr_q] <= intake_dev;
        queue_live_q[queue_wr_q] <= 1'b1;
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  assign head_dev = queue_dev_q[queue_rd_q];
  assign head_live = queue_live_q[queue_rd_q] && !down[head_dev];

  // The owner is read in the cycle before the decision. An owner whose device went down in
  // that cycle has been cleared in the table since and counts as the home.
  assign requester = owner_of_instance(head_dev);
  assign current_owner = owned_by(read_owner_q, down) ? OwnerHome : read_owner_q;

  // one message at a time
  always_comb begin
    handler_d = handler_q;
    settle_d = (settle_q != '0) ? settle_q - 1'b1 : '0;
    pop = 1'b0;
    table_write = 1'b0;
    table_owner = OwnerHome;
    claim_accept = 1'b0;
    claim_start = 1'b0;
    ack_set = 1'b0;
    ack_dev = head_dev;
    ack_err = 1'b0;
    ack_tag = head_msg.tag;
    refuse = 1'b0;

    unique case (handler_q)
      MsgIdle: begin
        if (head_valid && !head_live) begin
          pop = 1'b1;
        end else if (head_valid && !ack_valid_q[head_dev]) begin
          handler_d = MsgDecide;
        end
      end

      MsgDecide: begin
        pop = 1'b1;
        handler_d = MsgIdle;
        if (head_live && head_msg.claim && (current_owner == OwnerHome)) begin
          table_write = 1'b1;
          table_owner = requester;
          claim_accept = 1'b1;
          handler_d = ClaimSettle;
          settle_d = settle_t'(ClaimSettleCycles - 1);
        end else if (head_live && (current_owner == requester)) begin
          table_write = !head_msg.claim;
          ack_set = 1'b1;
        end else if (head_live) begin
          ack_set = 1'b1;
          ack_err = 1'b1;
          refuse  = 1'b1;
        end
      end

      ClaimSettle: begin
        if (down[claim_dev_q]) begin
          handler_d = ClaimAbort;
        end else if (settle_q == '0) begin
          claim_start = 1'b1;
          handler_d   = ClaimWalk;
        end
      end

      ClaimWalk: begin
        if (down[claim_dev_q]) begin
          handler_d = ClaimAbort;
        end else if ((claim_busy == '0) && (since_done_q == live_count_t'(LiveSettleCycles)) &&
                     (claim_live_i == '0)) begin
          ack_set   = 1'b1;
          ack_dev   = claim_dev_q;
          ack_tag   = claim_tag_q;
          handler_d = MsgIdle;
        end
      end

      ClaimAbort: begin
        if (claim_busy == '0) begin
          handler_d = MsgIdle;
        end
      end

      default: handler_d = MsgIdle;
    endcase
  end

  assign claim_open = (handler_q == ClaimSettle) || (handler_q == ClaimWalk) ||
      (handler_q == ClaimAbort);
  assign claim_stop = (handler_q == ClaimAbort) || ((handler_q == ClaimWalk) && down[claim_dev_q]);

  always_comb begin
    err_d = '0;
    if (refuse) begin
      err_d.valid = 1'b1;
      err_d.cause = ErrRegionRefused;
      err_d.dev   = head_dev;
      err_d.addr  = {hbm_base_i, head_msg.region, {RegionLsb{1'b0}}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handler_q <= MsgIdle;
      read_owner_q <= OwnerHome;
      settle_q <= '0;
      since_done_q <= live_count_t'(LiveSettleCycles);
      claim_dev_q <= '0;
      claim_tag_q <= '0;
      claim_region_q <= '0;
      err_q <= '0;
    end else begin
      handler_q <= handler_d;
      settle_q  <= settle_d;
      err_q     <= err_d;
      if ((handler_q == MsgIdle) && head_valid) begin
        read_owner_q <= owner_q[head_msg.region];
      end
      if (claim_done != '0) begin
        since_done_q <= live_count_t'(1);
      end else if (since_done_q != live_count_t'(LiveSettleCycles)) begin
        since_done_q <= since_done_q + 1'b1;
      end
      if (claim_accept) begin
        claim_dev_q <= head_dev;
        claim_tag_q <= head_msg.tag;
        claim_region_q <= {hbm_base_i, head_msg.region};
      end
    end
  end

  // RegionAck, held until the link grants it and dropped when its device goes down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= '0;
      ack_err_q   <= '0;
      ack_tag_q   <= '0;
    end else begin
      ack_valid_q <= ack_valid_q & ~rsp_grant_i & ~down;
      if (ack_set) begin
        ack_valid_q[ack_dev] <= 1'b1;
        ack_err_q[ack_dev]   <= ack_err;
        ack_tag_q[ack_dev]   <= ack_tag;
      end
    end
  end

  for (genvar d = 0; d < Devices; d++) begin : g_ack
    assign rsp_valid_o[d] = ack_valid_q[d];
    assign rsp_o[d] = '{op: RspRegionAck, grant: GrantS, err: ack_err_q[d], tag: ack_tag_q[d]};
  end

  // owner table: claim, release, and the regions of a device that goes down
  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      owner_d[r] = owner_q[r];
      if (owned_by(owner_q[r], down)) begin
        owner_d[r] = OwnerHome;
      end
      if (table_write && (head_msg.region == region_t'(r))) begin
        owner_d[r] = table_owner;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= {Regions{OwnerHome}};
    end else begin
      owner_q <= owner_d;
    end
  end

  // lookups, a line outside the window belongs to the home
  for (genvar s = 0; s < Slices; s++) begin : g_lookup
    logic in_window;
    region_t region;

    assign in_window = line_in_window(lookup_line_i[s], hbm_base_i);
    assign region = line_region(lookup_line_i[s]);
    assign lookup_owner_o[s] = in_window ? owner_q[region] : OwnerHome;
  end

  for (genvar j = 0; j < OwnersPerWord; j++) begin : g_owner_word
    assign owner_word_o[j] = owner_q[{owner_word_i, OwnerSlotWidth'(j)}];
  end

  // Devices that go down while a directory walk runs share the next one. A device that goes
  // down again during its own walk is walked once more.
  assign device_start = init_done_i && (pending_q != '0) && (walking_q == '0);

  always_comb begin
    pending_d = pending_q;
    walking_d = walking_q;
    if ((walking_q != '0) && (device_busy == '0)) begin
      walking_d = '0;
    end
    if (device_start) begin
      walking_d = pending_q;
      pending_d = '0;
    end
    if (init_done_i) begin
      pending_d = pending_d | fall;
    end
    masked_d = pending_d | walking_d | {Devices{!init_done_i}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      masked_q  <= '1;
      pending_q <= '0;
      walking_q <= '0;
    end else begin
      active_q  <= link_active_i;
      masked_q  <= masked_d;
      pending_q <= pending_d;
      walking_q <= walking_d;
    end
  end

  assign dev_masked_o = masked_q;
  assign dev_ready_o  = {Devices{init_done_i}} & link_active_i & ~masked_q;
  assign walk_busy_o  = pending_q | walking_q;

  // walks, one step in flight per slice
  for (genvar s = 0; s < Slices; s++) begin : g_walk
    chc_home_region_walk #(
        .SfSets(SfSets)
    ) u_walk (
        .clk_i,
        .rst_ni,
        .claim_start_i (claim_start),
        .claim_stop_i  (claim_stop),
        .claim_region_i(claim_region_q),
        .claim_busy_o  (claim_busy[s]),
        .claim_done_o  (claim_done[s]),
        .device_start_i(device_start),
        .devices_i     (walking_q),
        .device_busy_o (device_busy[s]),
        .walk_valid_o  (walk_valid_o[s]),
        .walk_o        (walk_o[s]),
        .walk_ready_i  (walk_ready_i[s]),
        .walk_done_i   (walk_done_i[s]),
        .walk_more_i   (walk_more_i[s])
    );
  end

  assign claim_valid_o = claim_open;
  assign claim_region_o = claim_region_q;
  assign err_o = err_q;

  if ((RegionQueueDepth & (RegionQueueDepth - 1)) != 0) begin : g_bad_depth
    $error("RegionQueueDepth %0d is not a power of two", RegionQueueDepth);
  end

`ifdef CHC_SVA_ON
  // devices that own a region, and recent claim decisions, for the checks only
  logic [Devices-1:0] owning;
  logic claim_offer;
  logic [ClaimSettleCycles-1:0] accept_history_q;
  logic [LiveSettleCycles-2:0] done_history_q;

  always_comb begin
    owning = '0;
    for (int r = 0; r < Regions; r++) begin
      if (owner_q[r][DevWidth]) begin
        owning[owner_q[r][DevWidth-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    claim_offer = 1'b0;
    for (int s = 0; s < Slices; s++) begin
      claim_offer |= walk_valid_o[s] && (walk_o[s].kind == WalkClaim);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
      done_history_q   <= '0;
    end else begin
      accept_history_q <= {accept_history_q[ClaimSettleCycles-2:0], claim_accept};
      done_history_q   <= {done_history_q[LiveSettleCycles-3:0], claim_done != '0};
    end
  end

  `CHC_ASSERT(DownOwnsNothing, (owning & down & $past(down)) == '0)
  `CHC_ASSERT(OwnerWriteOrFall, $changed(owner_q) |-> $past(table_write || ((owning & down) != '0)))
  `CHC_ASSERT(ClaimStepsAfterSettle, claim_offer |-> !claim_accept && (accept_history_q == '0))
  `CHC_ASSERT(AckAfterWalkEnded, ack_set && (handler_q == ClaimWalk) |-> claim_busy == '0)
  `CHC_ASSERT(AckWithNothingLive, ack_set && (handler_q == ClaimWalk) |-> claim_live_i == '0)
  `CHC_ASSERT(AckAfterLastDone,
              ack_set && (handler_q == ClaimWalk) |-> (claim_done == '0) && (done_history_q == '0))
`endif

  // intake and queue
  `CHC_ASSERT(OneIntake, $onehot0(msg_ready_o))
  `CHC_ASSERT(IntakeOnlyWithRoom, (msg_ready_o != '0) |-> !queue_full)
  `CHC_ASSERT(QueueSidebandAgrees,
              queue_ptr_t'(queue_wr_q - queue_rd_q) == queue_ptr_t'(queue_count))
  `CHC_ASSERT(QueueInRange, queue_count <= QueueCountWidth'(RegionQueueDepth))
  `CHC_ASSERT(PopOnlyHead, pop |-> head_valid)
  `CHC_ASSERT_KNOWN(ReadyKnown, msg_ready_o)
  `CHC_ASSERT_KNOWN(MsgValidKnown, msg_valid_i)

  for (genvar d = 0; d < Devices; d++) begin : g_link_checks
    `CHC_ASSERT(MsgValidHeld,
                $past(msg_valid_i[d] && !msg_ready_o[d]) && link_active_i[d] |-> msg_valid_i[d])
    `CHC_ASSERT(MsgPayloadHeld,
                $past(msg_valid_i[d] && !msg_ready_o[d]) && msg_valid_i[d] |-> $stable(msg_i[d]))
    `CHC_ASSERT(MsgIsRegionMessage,
                msg_valid_i[d] |-> msg_i[d].op inside {ReqRegionClaim, ReqRegionRelease})
    `CHC_ASSERT(NoMsgWhileMasked, msg_valid_i[d] && link_active_i[d] |-> !masked_q[d])
    `CHC_ASSERT(
        AckHeld,
        rsp_valid_o[d] && !rsp_grant_i[d] && !down[d] |=> rsp_valid_o[d] && $stable(rsp_o[d]))
    `CHC_ASSERT(GrantOnlyAck, rsp_grant_i[d] |-> rsp_valid_o[d])
    `CHC_ASSERT(MaskedAfterFall, fall[d] |=> dev_masked_o[d])
    `CHC_ASSERT(MaskedWhileWalkBusy, walk_busy_o[d] |-> dev_masked_o[d])
  end

  // handler and owner table
  `CHC_ASSERT(AckRegisterFree, ack_set |-> !ack_valid_q[ack_dev] && !down[ack_dev])
  `CHC_ASSERT(OneErrorPerDecision, err_d.valid |-> ack_set && ack_err)
  `CHC_ASSERT(
      OwnerReadStillValid,
      table_write |-> (owner_q[head_msg.region] == read_owner_q) || (current_owner == OwnerHome))
  `CHC_ASSERT(ClaimOnlyOfHomeRegion, claim_accept |-> current_owner == OwnerHome)
  `CHC_ASSERT(ReleaseOnlyByOwner,
              table_write && !head_msg.claim |-> owner_q[head_msg.region] == requester)
  `CHC_ASSERT(OwnerCodeLegal, table_write |-> table_owner == OwnerHome || table_owner[DevWidth])
  `CHC_ASSERT(ClaimOpenWhileWalking, (claim_busy != '0) |-> claim_open)
  `CHC_ASSERT(ClaimRegionStable, claim_open && !$rose(claim_open) |-> $stable(claim_region_o))
  `CHC_ASSERT(DeviceWalkersIdle, (walking_q == '0) |-> (device_busy == '0))
  `CHC_ASSERT(ReadyOnlyAfterWalk, (dev_ready_o & walk_busy_o) == '0)
  `CHC_ASSERT_KNOWN(AckValidKnown, rsp_valid_o)
  `CHC_ASSERT_KNOWN(ClaimValidKnown, claim_valid_o)
  `CHC_ASSERT_KNOWN(DeviceStateKnown, {dev_masked_o, dev_ready_o, walk_busy_o})
  `CHC_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `CHC_ASSERT_KNOWN(LinkActiveKnown, {link_active_i, init_done_i})
  `CHC_ASSERT_KNOWN(SliceAnswersKnown, {walk_ready_i, walk_done_i, claim_live_i})

  `CHC_COVER(ClaimAccepted, claim_accept)
  `CHC_COVER(ClaimByOwner, ack_set && !ack_err && (handler_q == MsgDecide) && head_msg.claim)
  `CHC_COVER(Refused, refuse)
  `CHC_COVER(ClaimAborted, (handler_q == ClaimAbort) && (claim_busy != '0))
  `CHC_COVER(AckWaitsForLive,
             (handler_q == ClaimWalk) && (claim_busy == '0) && (claim_live_i != '0))
  `CHC_COVER(AckHeldOff, (rsp_valid_o != '0) && ((rsp_valid_o & ~rsp_grant_i) != '0))
  `CHC_COVER(QueueFull, queue_full)
  `CHC_COVER(DroppedAtHead, pop && !head_live)
  `CHC_COVER(TwoIntakesWait, $countones(msg_valid_i & ~down) > 1)
  `CHC_COVER(DevicesShareWalk, $countones(walking_q) > 1)
  `CHC_COVER(FallDuringOwnWalk, (fall & walking_q) != '0)
  `CHC_COVER(ClaimAndDeviceWalks, (claim_busy != '0) && (device_busy != '0))

endmodule
