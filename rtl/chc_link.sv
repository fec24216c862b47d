`include "chc_assert.svh"

module chc_link
  import chc_pkg::*;
#(
    parameter int unsigned RspCredits  = RspCreditsDefault,
    parameter int unsigned FillCredits = FillCreditsDefault,
    parameter int unsigned SnpCredits  = SnpCreditsDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    output logic link_active_o,

    // device to home
    output logic      req_valid_o,
    output req_msg_t  req_msg_o,
    input  logic      req_credit_i,
    output logic      edat_valid_o,
    output dat_msg_t  edat_msg_o,
    input  logic      edat_credit_i,
    output logic      srsp_valid_o,
    output srsp_msg_t srsp_msg_o,
    input  logic      srsp_credit_i,

    // home to device
    input  logic     rsp_valid_i,
    input  rsp_msg_t rsp_msg_i,
    output logic     rsp_credit_o,
    input  logic     fdat_valid_i,
    input  dat_msg_t fdat_msg_i,
    output logic     fdat_credit_o,
    input  logic     snp_valid_i,
    input  snp_msg_t snp_msg_i,
    output logic     snp_credit_o,

    // request sources: trackers, ordering table, flip sequencer
    input  logic     trk_req_valid_i,
    input  req_msg_t trk_req_i,
    output logic     trk_req_ready_o,
    input  logic     wbt_req_valid_i,
    input  req_msg_t wbt_req_i,
    input  dat_msg_t wbt_edat_i,
    output logic     wbt_req_ready_o,
    input  logic     own_req_valid_i,
    input  req_msg_t own_req_i,
    output logic     own_req_ready_o,

    // snoop responses
    input  logic      srsp_valid_i,
    input  srsp_msg_t srsp_i,
    output logic      srsp_ready_o,

    // received messages
    output logic     trk_rsp_valid_o,
    output rsp_msg_t trk_rsp_o,
    output logic     wback_valid_o,
    output wbt_idx_t wback_idx_o,
    output logic     rack_valid_o,
    output logic     rack_err_o,
    output logic     fdat_valid_o,
    output dat_msg_t fdat_o,
    output logic     snp_valid_o,
    output snp_msg_t snp_o,
    input  logic     snp_done_i,

    // status
    output logic err_reserved_o
);

  typedef logic [CreditWidth-1:0] count_t;

  localparam count_t CountMax = '1;
  localparam int unsigned Sources = 3;
  localparam int unsigned SourceTrk = 0;
  localparam int unsigned SourceWbt = 1;
  localparam int unsigned SourceOwn = 2;

  logic active_q;
  logic activate;

  // input stages, home to device
  logic rsp_valid_q;
  rsp_msg_t rsp_q;
  logic fdat_valid_q;
  dat_msg_t fdat_q;
  logic snp_valid_q;
  snp_msg_t snp_q;
  logic req_credit_q;
  logic edat_credit_q;
  logic srsp_credit_q;

  // output stages, device to home
  logic req_valid_q;
  req_msg_t req_q;
  logic edat_valid_q;
  dat_msg_t edat_q;
  logic srsp_valid_q;
  srsp_msg_t srsp_q;
  logic rsp_credit_q;
  logic fdat_credit_q;
  logic snp_credit_q;

  // credits held toward the home
  count_t req_count_q, req_count_d;
  count_t edat_count_q, edat_count_d;
  count_t srsp_count_q, srsp_count_d;
  logic req_spend;
  logic edat_spend;
  logic srsp_spend;

  // credits owed to the home
  count_t rsp_owed_q, rsp_owed_d;
  count_t fdat_owed_q, fdat_owed_d;
  count_t snp_owed_q, snp_owed_d;
  logic rsp_credit_d;
  logic fdat_credit_d;
  logic snp_credit_d;

  logic rsp_reserved;
  logic snp_reserved;
  logic wbt_dirty;
  logic [Sources-1:0] eligible;
  logic [Sources-1:0] grant;
  logic [$clog2(Sources)-1:0] grant_idx;
  logic grant_any;
  req_msg_t grant_msg;

  // link state
  assign activate = init_done_i && !active_q;
  assign link_active_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (activate) begin
      active_q <= 1'b1;
    end
  end

  // input registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      fdat_valid_q <= 1'b0;
      snp_valid_q <= 1'b0;
      snp_q <= '0;
      req_credit_q <= 1'b0;
      edat_credit_q <= 1'b0;
      srsp_credit_q <= 1'b0;
    end else begin
      rsp_valid_q   <= rsp_valid_i && active_q;
      fdat_valid_q  <= fdat_valid_i && active_q;
      snp_valid_q   <= snp_valid_i && active_q;
      req_credit_q  <= req_credit_i && active_q;
      edat_credit_q <= edat_credit_i && active_q;
      srsp_credit_q <= srsp_credit_i && active_q;
      if (rsp_valid_i) begin
        rsp_q <= rsp_msg_i;
      end
      if (snp_valid_i) begin
        snp_q <= snp_msg_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fdat_valid_i) begin
      fdat_q <= fdat_msg_i;
    end
  end

  // rsp decode
  assign rsp_reserved = rsp_valid_q && (rsp_q.op > RspRegionAck);

  assign trk_rsp_valid_o = rsp_valid_q && (rsp_q.op == RspGo || rsp_q.op == RspGoErr);
  assign trk_rsp_o = rsp_q;
  assign wback_valid_o = rsp_valid_q && (rsp_q.op == RspWbAck);
  assign wback_idx_o = wbt_idx_t'(rsp_q.tag);
  assign rack_valid_o = rsp_valid_q && (rsp_q.op == RspRegionAck);
  assign rack_err_o = rsp_q.err;

  // fill data and snoops
  assign fdat_valid_o = fdat_valid_q;
  assign fdat_o = fdat_q;

  assign snp_reserved = snp_valid_q && (snp_q.op > SnpProbe);
  assign snp_valid_o = snp_valid_q && !snp_reserved;
  assign snp_o = snp_q;

  assign err_reserved_o = rsp_reserved || snp_reserved;

  // request arbitration
  assign wbt_dirty = (wbt_req_i.op == ReqDirtyEvict);

  assign eligible[SourceTrk] = trk_req_valid_i && (req_count_q != '0);
  assign eligible[SourceWbt] = wbt_req_valid_i && (req_count_q != '0) &&
      (!wbt_dirty || (edat_count_q != '0));
  assign eligible[SourceOwn] = own_req_valid_i && (req_count_q != '0);

  chc_rr_arb #(
      .N(Sources)
  ) u_req_arb (
      .clk_i,
      .rst_ni,
      .req_i      (eligible),
      .advance_i  (1'b1),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_any)
  );

  assign trk_req_ready_o = grant[SourceTrk];
  assign wbt_req_ready_o = grant[SourceWbt];
  assign own_req_ready_o = grant[SourceOwn];

  always_comb begin
    unique case (grant_idx)
      2'(SourceWbt): grant_msg = wbt_req_i;
      2'(SourceOwn): grant_msg = own_req_i;
      default:       grant_msg = trk_req_i;
    endcase
  end

  assign req_spend = grant_any;
  assign edat_spend = grant[SourceWbt] && wbt_dirty;

  // snoop responses need only their own credit
  assign srsp_ready_o = (srsp_count_q != '0);
  assign srsp_spend = srsp_valid_i && srsp_ready_o;

  // output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      edat_valid_q <= 1'b0;
      srsp_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= req_spend;
      edat_valid_q <= edat_spend;
      srsp_valid_q <= srsp_spend;
      if (req_spend) begin
        req_q <= grant_msg;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (edat_spend) begin
      edat_q <= wbt_edat_i;
    end
    if (srsp_spend) begin
      srsp_q <= srsp_i;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_msg_o = req_q;
  assign edat_valid_o = edat_valid_q;
  assign edat_msg_o = edat_q;
  assign srsp_valid_o = srsp_valid_q;
  assign srsp_msg_o = srsp_q;

  // credit counters toward the home, saturating
  always_comb begin
    req_count_d = req_count_q;
    if (req_credit_q && !req_spend) begin
      req_count_d = (req_count_q == CountMax) ? CountMax : req_count_q + 1'b1;
    end else if (!req_credit_q && req_spend) begin
      req_count_d = req_count_q - 1'b1;
    end

    edat_count_d = edat_count_q;
    if (edat_credit_q && !edat_spend) begin
      edat_count_d = (edat_count_q == CountMax) ? CountMax : edat_count_q + 1'b1;
    end else if (!edat_credit_q && edat_spend) begin
      edat_count_d = edat_count_q - 1'b1;
    end

    srsp_count_d = srsp_count_q;
    if (srsp_credit_q && !srsp_spend) begin
      srsp_count_d = (srsp_count_q == CountMax) ? CountMax : srsp_count_q + 1'b1;
    end else if (!srsp_credit_q && srsp_spend) begin
      srsp_count_d = srsp_count_q - 1'b1;
    end
  end

  // credits owed to the home leave one pulse per cycle, and the initial
  // credits are loaded as a debt when the link comes up so that later
  // returns queue behind them
  always_comb begin
    count_t rsp_owed;
    count_t fdat_owed;
    count_t snp_owed;

    rsp_owed = rsp_owed_q + count_t'(rsp_valid_q);
    fdat_owed = fdat_owed_q + count_t'(fdat_valid_q);
    snp_owed = snp_owed_q + count_t'(snp_done_i) + count_t'(snp_reserved);

    rsp_credit_d = (rsp_owed != '0);
    fdat_credit_d = (fdat_owed != '0);
    snp_credit_d = (snp_owed != '0);

    rsp_owed_d = rsp_owed - count_t'(rsp_credit_d);
    fdat_owed_d = fdat_owed - count_t'(fdat_credit_d);
    snp_owed_d = snp_owed - count_t'(snp_credit_d);

    if (activate) begin
      rsp_owed_d = count_t'(RspCredits);
      fdat_owed_d = count_t'(FillCredits);
      snp_owed_d = count_t'(SnpCredits);
      rsp_credit_d = 1'b0;
      fdat_credit_d = 1'b0;
      snp_credit_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      edat_count_q <= '0;
      srsp_count_q <= '0;
      rsp_owed_q <= '0;
      fdat_owed_q <= '0;
      snp_owed_q <= '0;
      rsp_credit_q <= 1'b0;
      fdat_credit_q <= 1'b0;
      snp_credit_q <= 1'b0;
    end else begin
      req_count_q <= req_count_d;
      edat_count_q <= edat_count_d;
      srsp_count_q <= srsp_count_d;
      rsp_owed_q <= rsp_owed_d;
      fdat_owed_q <= fdat_owed_d;
      snp_owed_q <= snp_owed_d;
      rsp_credit_q <= rsp_credit_d;
      fdat_credit_q <= fdat_credit_d;
      snp_credit_q <= snp_credit_d;
    end
  end

  assign rsp_credit_o  = rsp_credit_q;
  assign fdat_credit_o = fdat_credit_q;
  assign snp_credit_o  = snp_credit_q;

  // parameters
  if (RspCredits == 0 || RspCredits > CountMax || FillCredits == 0 || FillCredits > CountMax ||
      SnpCredits == 0 || SnpCredits > CountMax) begin : g_bad_credits
    $error("advertised credits must lie in 1 to %0d", CountMax);
  end

  // link state and reset
  `CHC_ASSERT(LinkStaysActive, active_q |=> active_q)
  `CHC_ASSERT(ActiveFollowsInit, activate |=> link_active_o)
  `CHC_ASSERT(NoCreditReturnWhileInactive,
              !link_active_o |-> !(rsp_credit_o || fdat_credit_o || snp_credit_o))
  `CHC_ASSERT(NoSendWhileInactive, !active_q |-> !(req_spend || edat_spend || srsp_spend))
  `CHC_ASSERT_KNOWN(LinkActiveKnown, link_active_o)
  `CHC_ASSERT_KNOWN(OutValidsKnown, {req_valid_o, edat_valid_o, srsp_valid_o})
  `CHC_ASSERT_KNOWN(CreditReturnsKnown, {rsp_credit_o, fdat_credit_o, snp_credit_o})
  `CHC_ASSERT_KNOWN(InValidsKnown, {rsp_valid_i, fdat_valid_i, snp_valid_i})
  `CHC_ASSERT_KNOWN(CreditPulsesKnown, {req_credit_i, edat_credit_i, srsp_credit_i})

  // counters
  `CHC_ASSERT(ReqCreditNoOverflow, !(req_credit_q && !req_spend && req_count_q == CountMax))
  `CHC_ASSERT(EdatCreditNoOverflow, !(edat_credit_q && !edat_spend && edat_count_q == CountMax))
  `CHC_ASSERT(SrspCreditNoOverflow, !(srsp_credit_q && !srsp_spend && srsp_count_q == CountMax))
  `CHC_ASSERT(ReqSpendHasCredit, req_spend |-> req_count_q != '0)
  `CHC_ASSERT(EdatSpendHasCredit, edat_spend |-> edat_count_q != '0)
  `CHC_ASSERT(SrspSpendHasCredit, srsp_spend |-> srsp_count_q != '0)
  `CHC_ASSERT(RspOwedBounded, rsp_owed_q <= count_t'(RspCredits))
  `CHC_ASSERT(FillOwedBounded, fdat_owed_q <= count_t'(FillCredits))
  `CHC_ASSERT(SnpOwedBounded, snp_owed_q <= count_t'(SnpCredits))

  // request handshakes
  `CHC_ASSERT(OneRequestGranted, $onehot0({trk_req_ready_o, wbt_req_ready_o, own_req_ready_o}))
  `CHC_ASSERT(TrkReadyOnValid, trk_req_ready_o |-> trk_req_valid_i)
  `CHC_ASSERT(WbtReadyOnValid, wbt_req_ready_o |-> wbt_req_valid_i)
  `CHC_ASSERT(OwnReadyOnValid, own_req_ready_o |-> own_req_valid_i)
  `CHC_ASSERT(TrkSendsLineRequests, trk_req_valid_i |-> trk_req_i.op inside {ReqRdShared, ReqRdOwn})
  `CHC_ASSERT(WbtSendsEvictions,
              wbt_req_valid_i |-> wbt_req_i.op inside {ReqCleanEvict, ReqDirtyEvict})
  `CHC_ASSERT(OwnSendsRegionMessages,
              own_req_valid_i |-> own_req_i.op inside {ReqRegionClaim, ReqRegionRelease})
  `CHC_ASSERT(EvictionDataTagMatches,
              wbt_req_valid_i && wbt_dirty |-> wbt_edat_i.tag == wbt_req_i.tag)
  `CHC_ASSERT(DirtyEvictCarriesData, req_valid_o && req_msg_o.op == ReqDirtyEvict |-> edat_valid_o)
  `CHC_ASSERT(
      DataOnlyWithDirtyEvict,
      edat_valid_o |-> req_valid_o && req_msg_o.op == ReqDirtyEvict && edat_msg_o.tag == req_msg_o.tag)
  `CHC_ASSERT(SrspReadyOnCredit, srsp_ready_o |-> srsp_count_q != '0)

  // received messages
  `CHC_ASSERT(OneRspRoute, $onehot0({trk_rsp_valid_o, wback_valid_o, rack_valid_o, rsp_reserved}))
  `CHC_ASSERT(RspRouted,
              rsp_valid_q |-> trk_rsp_valid_o || wback_valid_o || rack_valid_o || rsp_reserved)
  `CHC_ASSERT(RspCreditFollowsApply, rsp_valid_q && rsp_owed_q == '0 |=> rsp_credit_o)
  `CHC_ASSERT(FillCreditFollowsWrite, fdat_valid_q && fdat_owed_q == '0 |=> fdat_credit_o)
  `CHC_ASSERT(SnpCreditFollowsDone,
              snp_done_i && snp_owed_q == '0 && !snp_reserved |=> snp_credit_o)
  `CHC_ASSERT(ReservedSnoopDropped, snp_reserved |-> !snp_valid_o)
  `CHC_ASSERT(SnoopDoneOnlyWhileActive, snp_done_i |-> active_q)

  `CHC_COVER(DirtyEvictSent, edat_valid_o)
  `CHC_COVER(DirtyEvictHeldForData,
             wbt_req_valid_i && wbt_dirty && req_count_q != '0 && edat_count_q == '0)
  `CHC_COVER(SrspWhileReqStarved, srsp_spend && req_count_q == '0)
  `CHC_COVER(ReservedOpDropped, err_reserved_o)
  `CHC_COVER(TwoSnpCreditsOwed, snp_done_i && snp_reserved)

endmodule
