`include "chc_assert.svh"

module chc_home_link
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned DeviceIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // from the device
    input  logic      req_valid_i,
    input  req_msg_t  req_msg_i,
    output logic      req_credit_o,
    input  logic      edat_valid_i,
    input  dat_msg_t  edat_msg_i,
    output logic      edat_credit_o,
    input  logic      srsp_valid_i,
    input  srsp_msg_t srsp_msg_i,
    output logic      srsp_credit_o,

    // to the device
    output logic     rsp_valid_o,
    output rsp_msg_t rsp_msg_o,
    input  logic     rsp_credit_i,
    output logic     fdat_valid_o,
    output dat_msg_t fdat_msg_o,
    input  logic     fdat_credit_i,
    output logic     snp_valid_o,
    output snp_msg_t snp_msg_o,
    input  logic     snp_credit_i,

    // link state
    input  logic link_active_i,
    output logic active_o,
    input  logic credits_enable_i,

    // requests and snoop responses to the slices
    output logic      [Slices-1:0] slice_req_valid_o,
    output home_req_t [Slices-1:0] slice_req_o,
    input  logic      [Slices-1:0] slice_req_pop_i,
    output logic      [Slices-1:0] slice_srsp_valid_o,
    output srsp_msg_t [Slices-1:0] slice_srsp_o,
    input  logic      [Slices-1:0] slice_srsp_ready_i,

    // region messages
    output logic     region_valid_o,
    output req_msg_t region_msg_o,
    input  logic     region_ready_i,

    // responses and snoops to send
    input  logic     [RspSources-1:0] send_rsp_valid_i,
    input  rsp_msg_t [RspSources-1:0] send_rsp_i,
    input  logic     [RspSources-1:0] send_rsp_with_data_i,
    input  data_t    [    Slices-1:0] send_fdat_i,
    output logic     [RspSources-1:0] send_rsp_grant_o,
    input  logic     [    Slices-1:0] send_snp_valid_i,
    input  snp_msg_t [    Slices-1:0] send_snp_i,
    output logic     [    Slices-1:0] send_snp_grant_o,

    output home_err_t err_o
);

  // request queues: one per slice and one for region messages, over one pool of entries
  localparam int unsigned ReqQueues = Slices + 1;
  localparam int unsigned ReqQueueRegion = Slices;
  localparam int unsigned ReqIdxWidth = $clog2(ReqCredits);
  localparam int unsigned SrspIdxWidth = $clog2(SrspCredits);

  // credit returns: pops of the slices, then the region transfer, then a dropped message
  localparam int unsigned ReqFrees = Slices + 2;
  localparam int unsigned EdatFrees = Slices + 1;

  typedef logic [ReqIdxWidth-1:0] req_idx_t;
  typedef logic [SrspIdxWidth-1:0] srsp_idx_t;
  typedef logic [EdatCredits-1:0] edat_mask_t;

  // a buffered request and the one-hot eviction data slot of a DirtyEvict
  typedef struct packed {
    req_msg_t   msg;
    edat_mask_t edat;
  } req_entry_t;

  logic active_q;

  // receive registers
  logic req_valid_q;
  req_msg_t req_q;
  logic edat_valid_q;
  logic [TrackerWidth-1:0] edat_tag_q;
  data_t edat_q;
  logic srsp_valid_q;
  srsp_msg_t srsp_q;

  // receive decode
  logic req_reserved;
  logic req_region;
  logic req_dirty;
  logic evict_paired;
  logic evict_no_data;
  logic edat_orphan;
  logic req_drop;
  logic req_overflow;
  logic edat_overflow;
  logic pair_overflow;
  logic srsp_overflow;
  logic req_push;
  logic [ReqQueues-1:0] req_push_queue;
  logic [Slices-1:0] srsp_push_queue;
  logic edat_push;
  logic srsp_push;
  slice_t req_slice;

  // request buffers
  req_entry_t [ReqCredits-1:0] req_entry_q;
  req_idx_t req_push_idx;
  logic req_full;
  logic [ReqQueues-1:0] req_pop;
  logic [ReqQueues-1:0] req_head_valid;
  req_idx_t [ReqQueues-1:0] req_head;
  req_entry_t [ReqQueues-1:0] req_head_entry;

  // eviction data buffers
  data_t [EdatCredits-1:0] edat_data_q;
  edat_mask_t edat_free_q, edat_free_d;
  edat_mask_t edat_alloc;
  edat_mask_t edat_release;
  logic [Slices-1:0] edat_pop;

  // snoop response buffers
  srsp_msg_t [SrspCredits-1:0] srsp_entry_q;
  srsp_idx_t srsp_push_idx;
  logic srsp_full;
  logic [Slices-1:0] srsp_pop;
  logic [Slices-1:0] srsp_head_valid;
  srsp_idx_t [Slices-1:0] srsp_head;

  // credits that the device holds
  logic [$clog2(ReqCredits+1)-1:0] req_held_q;
  logic [$clog2(EdatCredits+1)-1:0] edat_held_q;
  logic [$clog2(SrspCredits+1)-1:0] srsp_held_q;

  // credit returns
  logic credits_enable_q;
  logic credits_live_q;
  logic credits_load;
  logic credits_live;
  logic [ReqFrees-1:0] req_free;
  logic [EdatFrees-1:0] edat_free;

  // errors
  home_err_t req_err;
  home_err_t edat_err;
  home_err_t srsp_err;
  home_err_t err_q, err_d;
  home_err_t err_spill_q, err_spill_d;
  logic err_lost;

  // link state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= link_active_i;
    end
  end

  assign active_o = active_q;

  // receive registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      edat_valid_q <= 1'b0;
      srsp_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= req_valid_i && link_active_i;
      edat_valid_q <= edat_valid_i && link_active_i;
      srsp_valid_q <= srsp_valid_i && link_active_i;
      if (req_valid_i) begin
        req_q <= req_msg_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (edat_valid_i) begin
      edat_tag_q <= edat_msg_i.tag;
      edat_q <= edat_msg_i.data;
    end
    if (srsp_valid_i) begin
      srsp_q <= srsp_msg_i;
    end
  end

  // receive decode
  // An eviction beat belongs to the DirtyEvict of its own cycle only when their tags match.
  assign req_reserved = req_valid_q &&
      !(req_q.op inside {ReqRdShared, ReqRdOwn, ReqCleanEvict, ReqDirtyEvict, ReqRegionClaim,
                         ReqRegionRelease});
  assign req_region = req_valid_q && (req_q.op inside {ReqRegionClaim, ReqRegionRelease});
  assign req_dirty = req_valid_q && (req_q.op == ReqDirtyEvict);
  assign evict_paired = req_dirty && edat_valid_q && (edat_tag_q == req_q.tag);
  assign evict_no_data = req_dirty && !evict_paired;
  // A message that arrives while the device holds no credit of its channel is logged and dropped,
  // and no credit goes back for it. A DirtyEvict and its beat are dropped together when either
  // overflows. The buffers therefore never see a push when full.
  assign req_overflow = req_valid_q && active_q && (req_held_q == '0);
  assign edat_overflow = edat_valid_q && active_q && (edat_held_q == '0);
  assign pair_overflow = evict_paired && (req_overflow || edat_overflow);
  assign srsp_overflow = srsp_valid_q && active_q && (srsp_held_q == '0);

  assign edat_orphan = edat_valid_q && !evict_paired && !edat_overflow;
  assign req_drop = (req_reserved || evict_no_data) && !req_overflow;

  assign req_push = req_valid_q && !req_drop && active_q && !req_overflow && !pair_overflow;
  assign edat_push = evict_paired && active_q && !pair_overflow;
  assign srsp_push = srsp_valid_q && active_q && !srsp_overflow;
  assign req_slice = line_slice(req_q.addr);

  // one-hot queue of the push
  always_comb begin
    for (int s = 0; s < Slices; s++) begin
      req_push_queue[s]  = req_push && !req_region && (req_slice == slice_t'(s));
      srsp_push_queue[s] = srsp_push && (snp_tag_slice(srsp_q.tag) == slice_t'(s));
    end
    req_push_queue[ReqQueueRegion] = req_push && req_region;
  end

  // request buffers
  chc_home_link_lists #(
      .Entries(ReqCredits),
      .Queues (ReqQueues)
  ) u_req_lists (
      .clk_i,
      .rst_ni,
      .flush_i   (!active_q),
      .push_i    (req_push_queue),
      .push_idx_o(req_push_idx),
      .full_o    (req_full),
      .pop_i     (req_pop),
      .valid_o   (req_head_valid),
      .head_o    (req_head)
  );

  always_ff @(posedge clk_i) begin
    if (req_push) begin
      req_entry_q[req_push_idx] <= '{msg: req_q, edat: edat_push ? edat_alloc : '0};
    end
  end

  for (genvar q = 0; q < ReqQueues; q++) begin : g_req_head
    assign req_head_entry[q] = req_entry_q[req_head[q]];
  end

  // requests to the slices, a DirtyEvict with its data
  for (genvar s = 0; s < Slices; s++) begin : g_req_out
    always_comb begin
      slice_req_o[s].msg  = req_head_entry[s].msg;
      slice_req_o[s].data = '0;
      for (int k = 0; k < EdatCredits; k++) begin
        slice_req_o[s].data |= {DataWidth{req_head_entry[s].edat[k]}} & edat_data_q[k];
      end
    end

    assign slice_req_valid_o[s] = req_head_valid[s] && active_q;
    assign req_pop[s] = slice_req_pop_i[s] && slice_req_valid_o[s];
    assign edat_pop[s] = req_pop[s] && (req_head_entry[s].edat != '0);
  end

  assign region_valid_o = req_head_valid[ReqQueueRegion] && active_q;
  assign region_msg_o = req_head_entry[ReqQueueRegion].msg;
  assign req_pop[ReqQueueRegion] = region_valid_o && region_ready_i;

  // eviction data buffers, freed with the pop of their DirtyEvict
  always_comb begin
    edat_alloc = '0;
    for (int k = EdatCredits - 1; k >= 0; k--) begin
      if (edat_free_q[k]) begin
        edat_alloc = edat_mask_t'(1) << k;
      end
    end

    edat_release = '0;
    for (int s = 0; s < Slices; s++) begin
      if (req_pop[s]) begin
        edat_release |= req_head_entry[s].edat;
      end
    end

    edat_free_d = edat_free_q | edat_release;
    if (edat_push) begin
      edat_free_d &= ~edat_alloc;
    end
    if (!active_q) begin
      edat_free_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edat_free_q <= '1;
    end else begin
      edat_free_q <= edat_free_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < EdatCredits; k++) begin
      if (edat_push && edat_alloc[k]) begin
        edat_data_q[k] <= edat_q;
      end
    end
  end

  // snoop response buffers, queued by the slice in the snoop tag
  chc_home_link_lists #(
      .Entries(SrspCredits),
      .Queues (Slices)
  ) u_srsp_lists (
      .clk_i,
      .rst_ni,
      .flush_i   (!active_q),
      .push_i    (srsp_push_queue),
      .push_idx_o(srsp_push_idx),
      .full_o    (srsp_full),
      .pop_i     (srsp_pop),
      .valid_o   (srsp_head_valid),
      .head_o    (srsp_head)
  );

  always_ff @(posedge clk_i) begin
    if (srsp_push) begin
      srsp_entry_q[srsp_push_idx] <= srsp_q;
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_srsp_out
    assign slice_srsp_valid_o[s] = srsp_head_valid[s] && active_q;
    assign slice_srsp_o[s] = srsp_entry_q[srsp_head[s]];
    assign srsp_pop[s] = slice_srsp_valid_o[s] && slice_srsp_ready_i[s];
  end

  // Credits go back only after credits_enable_i has risen while the link is up. A link that
  // drops and returns must see the enable fall and rise again, so that no credit leaves
  // before the directory walk of the device has ended.
  assign credits_load = active_q && link_active_i && credits_enable_i && !credits_enable_q &&
      !credits_live_q;
  assign credits_live = active_q && link_active_i && credits_enable_i && credits_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_enable_q <= 1'b0;
      credits_live_q   <= 1'b0;
    end else begin
      credits_enable_q <= credits_enable_i;
      credits_live_q   <= credits_load || credits_live;
    end
  end

  // a pulse counts from the cycle after it leaves, and the device's message that spends it
  // reaches the receive register later still
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q  <= '0;
      edat_held_q <= '0;
      srsp_held_q <= '0;
    end else if (!active_q) begin
      req_held_q  <= '0;
      edat_held_q <= '0;
      srsp_held_q <= '0;
    end else begin
      req_held_q <= req_held_q + $bits(req_held_q)'(req_credit_o) -
          $bits(req_held_q)'(req_valid_q && !req_overflow);
      edat_held_q <= edat_held_q + $bits(edat_held_q)'(edat_credit_o) -
          $bits(edat_held_q)'(edat_valid_q && !edat_overflow);
      srsp_held_q <= srsp_held_q + $bits(srsp_held_q)'(srsp_credit_o) -
          $bits(srsp_held_q)'(srsp_valid_q && !srsp_overflow);
    end
  end

  assign req_free  = {req_drop, req_pop};
  assign edat_free = {edat_orphan, edat_pop};

  chc_home_link_return #(
      .Initial(ReqCredits),
      .Events (ReqFrees)
  ) u_req_return (
      .clk_i,
      .rst_ni,
      .load_i  (credits_load),
      .live_i  (credits_live),
      .free_i  (req_free),
      .credit_o(req_credit_o)
  );

  chc_home_link_return #(
      .Initial(EdatCredits),
      .Events (EdatFrees)
  ) u_edat_return (
      .clk_i,
      .rst_ni,
      .load_i  (credits_load),
      .live_i  (credits_live),
      .free_i  (edat_free),
      .credit_o(edat_credit_o)
  );

  chc_home_link_return #(
      .Initial(SrspCredits),
      .Events (Slices)
  ) u_srsp_return (
      .clk_i,
      .rst_ni,
      .load_i  (credits_load),
      .live_i  (credits_live),
      .free_i  (srsp_pop),
      .credit_o(srsp_credit_o)
  );

  // sending
  chc_home_link_send u_send (
      .clk_i,
      .rst_ni,
      .link_active_i,
      .active_i       (active_q),
      .rsp_valid_o,
      .rsp_msg_o,
      .rsp_credit_i,
      .fdat_valid_o,
      .fdat_msg_o,
      .fdat_credit_i,
      .snp_valid_o,
      .snp_msg_o,
      .snp_credit_i,
      .rsp_valid_i    (send_rsp_valid_i),
      .rsp_i          (send_rsp_i),
      .rsp_with_data_i(send_rsp_with_data_i),
      .fdat_i         (send_fdat_i),
      .rsp_grant_o    (send_rsp_grant_o),
      .snp_valid_i    (send_snp_valid_i),
      .snp_i          (send_snp_i),
      .snp_grant_o    (send_snp_grant_o)
  );

  // Errors leave one per cycle. A reserved opcode and an orphan beat can meet in one cycle, so
  // the second waits in a spill register, and an error that finds it taken is dropped.
  always_comb begin
    req_err = '0;
    req_err.valid = req_drop || req_overflow || pair_overflow;
    req_err.cause = (req_overflow || pair_overflow) ? ErrCreditOverflow :
        req_reserved ? ErrReservedOp : ErrEvictNoData;
    req_err.dev = dev_t'(DeviceIndex);
    req_err.addr = (req_reserved && !req_overflow) ? '0 : {req_q.addr, LineOffsetWidth'(0)};

    // an overflowing snoop response or lone beat takes the orphan beat's place, and when two meet
    // the device's error is still flagged by the one kept
    srsp_err = '0;
    srsp_err.valid = srsp_overflow || (edat_overflow && !evict_paired);
    srsp_err.cause = ErrCreditOverflow;
    srsp_err.dev = dev_t'(DeviceIndex);

    edat_err = '0;
    edat_err.valid = edat_orphan;
    edat_err.cause = ErrEdatOrphan;
    edat_err.dev = dev_t'(DeviceIndex);
    if (!edat_orphan) begin
      edat_err = srsp_err;
    end

    err_d = req_err.valid ? req_err : edat_err;
    err_spill_d = (req_err.valid && edat_err.valid) ? edat_err : '0;
    err_lost = 1'b0;
    if (err_spill_q.valid) begin
      err_d = err_spill_q;
      err_spill_d = req_err.valid ? req_err : edat_err;
      err_lost = req_err.valid && edat_err.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      err_spill_q <= '0;
    end else begin
      err_q <= err_d;
      err_spill_q <= err_spill_d;
    end
  end

  assign err_o = err_q;

  // parameters
  if (DeviceIndex >= Devices) begin : g_bad_index
    $error("device index %0d out of range", DeviceIndex);
  end

  // link state
  `CHC_ASSERT_KNOWN(LinkActiveKnown, link_active_i)
  `CHC_ASSERT_KNOWN(InValidsKnown, {req_valid_i, edat_valid_i, srsp_valid_i})
  `CHC_ASSERT_KNOWN(CreditsEnableKnown, credits_enable_i)
  `CHC_ASSERT_KNOWN(OutValidsKnown, {slice_req_valid_o, slice_srsp_valid_o, region_valid_o})
  `CHC_ASSERT_KNOWN(CreditReturnsKnown, {req_credit_o, edat_credit_o, srsp_credit_o})
  `CHC_ASSERT(NoCreditReturnWhileInactive,
              !active_q |-> !(req_credit_o || edat_credit_o || srsp_credit_o))
  `CHC_ASSERT(
      NothingHeldWhileInactive,
      !active_q |=> (req_head_valid == '0) && (srsp_head_valid == '0) && (edat_free_q == '1))

  // buffer bounds: a message beyond the device's credits is dropped before its buffer
  `CHC_ASSERT(ReqFitsBuffer, req_push |-> !req_full)
  `CHC_ASSERT(EdatFitsBuffer, edat_push |-> edat_free_q != '0)
  `CHC_ASSERT(SrspFitsBuffer, srsp_push |-> !srsp_full)
  `CHC_ASSERT(EdatOnlyWithRequest, edat_push |-> req_push)
  `CHC_ASSERT(ReqHeldInRange, req_held_q <= $bits(req_held_q)'(ReqCredits))
  `CHC_ASSERT(EdatHeldInRange, edat_held_q <= $bits(edat_held_q)'(EdatCredits))
  `CHC_ASSERT(SrspHeldInRange, srsp_held_q <= $bits(srsp_held_q)'(SrspCredits))
  `CHC_ASSERT(OverflowLogged, req_overflow || srsp_overflow || edat_overflow |=> err_o.valid)
  `CHC_ASSERT(OverflowReturnsNoCredit, req_overflow |-> !req_drop && !req_push)
  `CHC_COVER(ReqOverflow, req_overflow)
  `CHC_COVER(EdatOverflow, edat_overflow)
  `CHC_COVER(SrspOverflow, srsp_overflow)

  // heads
  for (genvar s = 0; s < Slices; s++) begin : g_check_slice
    `CHC_ASSERT(ReqToItsSlice,
                slice_req_valid_o[s] |-> line_slice(slice_req_o[s].msg.addr) == slice_t'(s))
    `CHC_ASSERT(ReqIsLineRequest,
                slice_req_valid_o[s] |->
                    slice_req_o[s].msg.op inside {ReqRdShared, ReqRdOwn, ReqCleanEvict, ReqDirtyEvict})
    `CHC_ASSERT(DirtyEvictHasData,
                slice_req_valid_o[s] |-> (slice_req_o[s].msg.op == ReqDirtyEvict) ? $onehot(
                    req_head_entry[s].edat
                ) &&
                    ((req_head_entry[s].edat & edat_free_q) == '0) : (req_head_entry[s].edat == '0))
    `CHC_ASSERT(ReqHeld,
                slice_req_valid_o[s] && !slice_req_pop_i[s] |=> !active_q ||
                    (slice_req_valid_o[s] && $stable(
                    slice_req_o[s]
                )))
    `CHC_ASSERT(SrspToItsSlice,
                slice_srsp_valid_o[s] |-> snp_tag_slice(slice_srsp_o[s].tag) == slice_t'(s))
    `CHC_ASSERT(SrspHeld,
                slice_srsp_valid_o[s] && !slice_srsp_ready_i[s] |=> !active_q ||
                    (slice_srsp_valid_o[s] && $stable(
                    slice_srsp_o[s]
                )))
    `CHC_ASSERT_KNOWN(PopKnown, slice_req_valid_o[s] ? slice_req_pop_i[s] : 1'b0)
    `CHC_ASSERT_KNOWN(SrspReadyKnown, slice_srsp_valid_o[s] ? slice_srsp_ready_i[s] : 1'b0)
  end
  `CHC_ASSERT(RegionIsRegionMessage,
              region_valid_o |-> region_msg_o.op inside {ReqRegionClaim, ReqRegionRelease})
  `CHC_ASSERT(RegionHeld,
              region_valid_o && !region_ready_i |=> !active_q || (region_valid_o && $stable
              (region_msg_o)))
  `CHC_ASSERT_KNOWN(RegionReadyKnown, region_valid_o ? region_ready_i : 1'b0)

  // errors
  `CHC_ASSERT_KNOWN(ErrValidKnown, err_o.valid)
  `CHC_ASSERT(ErrFromThisLink, err_o.valid |-> err_o.dev == dev_t'(DeviceIndex))
  `CHC_ASSERT(DroppedRequestLogged, req_drop |=> err_o.valid)
  `CHC_ASSERT(OnlyEvictErrorHasAddr,
              err_o.valid && !(err_o.cause inside {ErrEvictNoData, ErrCreditOverflow}) |->
                  (err_o.addr == '0))

  `CHC_COVER(AllRequestsOneSlice, req_head_valid == ReqQueues'(1) && req_full)
  `CHC_COVER(DirtyEvictWaitsWithData,
             slice_req_valid_o[0] && !slice_req_pop_i[0] && slice_req_o[0].msg.op == ReqDirtyEvict)
  `CHC_COVER(SrspPassesSlowSlice, srsp_pop[1] && slice_srsp_valid_o[0] && !slice_srsp_ready_i[0])
  `CHC_COVER(PopsMeet, $countones(req_free) > 1)
  `CHC_COVER(ErrorSpilled, err_spill_q.valid)
  `CHC_COVER(ErrorLost, err_lost)
  `CHC_COVER(BuffersDiscarded, active_q && !link_active_i && (req_head_valid != '0))

endmodule
