`include "chc_assert.svh"

module chc_home_link_send
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_active_i,
    input logic active_i,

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

    // responses of the slices and the region unit
    input  logic     [RspSources-1:0] rsp_valid_i,
    input  rsp_msg_t [RspSources-1:0] rsp_i,
    input  logic     [RspSources-1:0] rsp_with_data_i,
    input  data_t    [    Slices-1:0] fdat_i,
    output logic     [RspSources-1:0] rsp_grant_o,

    // snoops of the slices
    input  logic     [Slices-1:0] snp_valid_i,
    input  snp_msg_t [Slices-1:0] snp_i,
    output logic     [Slices-1:0] snp_grant_o
);

  // the device advertises 1 to 8 credits on each of its channels
  localparam int unsigned DeviceCreditsMax = 8;
  localparam int unsigned CountWidth = $clog2(DeviceCreditsMax + 1);

  typedef logic [CountWidth-1:0] count_t;

  // a waiting WbAck or region answer is passed over by at most this many GOs
  localparam int unsigned AckPassMax = 3;
  localparam int unsigned PassWidth = $clog2(AckPassMax + 1);

  // credit pulses from the device
  logic rsp_credit_q;
  logic fdat_credit_q;
  logic snp_credit_q;

  // credits held toward the device
  count_t rsp_count_q, rsp_count_d;
  count_t fdat_count_q, fdat_count_d;
  count_t snp_count_q, snp_count_d;

  logic [RspSources-1:0] rsp_eligible;
  logic [RspSources-1:0] rsp_is_go;
  logic [RspSources-1:0] go_eligible;
  logic [RspSources-1:0] ack_eligible;
  logic ack_turn;
  logic [RspSources-1:0] rsp_request;
  logic [PassWidth-1:0] ack_passed_q;
  logic [RspSources-1:0] rsp_grant;
  logic rsp_grant_any;
  logic [Slices-1:0] snp_eligible;
  logic [Slices-1:0] snp_grant;
  logic [SliceWidth-1:0] snp_grant_idx;
  logic snp_grant_any;

  logic rsp_spend;
  logic fdat_spend;
  logic snp_spend;
  logic sending;
  rsp_msg_t rsp_pick;
  data_t fdat_pick;

  // output registers
  logic rsp_valid_q;
  rsp_msg_t rsp_q;
  logic fdat_valid_q;
  dat_msg_t fdat_q;
  logic snp_valid_q;
  snp_msg_t snp_q;

  // credit pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q  <= 1'b0;
      fdat_credit_q <= 1'b0;
      snp_credit_q  <= 1'b0;
    end else begin
      rsp_credit_q  <= rsp_credit_i && link_active_i;
      fdat_credit_q <= fdat_credit_i && link_active_i;
      snp_credit_q  <= snp_credit_i && link_active_i;
    end
  end

  // an inactive link grants without credit and drops what it grants
  for (genvar i = 0; i < RspSources; i++) begin : g_rsp_eligible
    assign rsp_eligible[i] = rsp_valid_i[i] && (!active_i ||
        ((rsp_count_q != '0) && (!rsp_with_data_i[i] || (fdat_count_q != '0))));
  end

  assign snp_eligible = active_i ? (snp_valid_i & {Slices{snp_count_q != '0}}) : snp_valid_i;

  // GOs ahead of WbAcks, so that a read's answer does not queue behind evictions, which have
  // slack in the device
  for (genvar i = 0; i < RspSources; i++) begin : g_rsp_class
    assign rsp_is_go[i] = rsp_i[i].op inside {RspGo, RspGoErr};
  end

  assign go_eligible = rsp_eligible & rsp_is_go;
  assign ack_eligible = rsp_eligible & ~rsp_is_go;
  assign ack_turn = (go_eligible == '0) || (ack_passed_q == PassWidth'(AckPassMax));
  assign rsp_request = (ack_turn && (ack_eligible != '0)) ? ack_eligible : go_eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_passed_q <= '0;
    end else if ((ack_eligible == '0) || ack_turn) begin
      ack_passed_q <= '0;
    end else begin
      ack_passed_q <= ack_passed_q + 1'b1;
    end
  end

  chc_rr_arb #(
      .N(RspSources)
  ) u_rsp_arb (
      .clk_i,
      .rst_ni,
      .req_i      (rsp_request),
      .advance_i  (1'b1),
      .grant_o    (rsp_grant),
      .grant_idx_o(),
      .valid_o    (rsp_grant_any)
  );

  chc_rr_arb #(
      .N(Slices)
  ) u_snp_arb (
      .clk_i,
      .rst_ni,
      .req_i      (snp_eligible),
      .advance_i  (1'b1),
      .grant_o    (snp_grant),
      .grant_idx_o(snp_grant_idx),
      .valid_o    (snp_grant_any)
  );

  assign rsp_grant_o = rsp_grant;
  assign snp_grant_o = snp_grant;

  assign rsp_spend   = rsp_grant_any && active_i;
  assign fdat_spend  = rsp_spend && ((rsp_grant & rsp_with_data_i) != '0);
  assign snp_spend   = snp_grant_any && active_i;

  // the region unit never sends data, so only the slices feed the data mux
  always_comb begin
    rsp_pick = '0;
    for (int i = 0; i < RspSources; i++) begin
      rsp_pick |= rsp_grant[i] ? rsp_i[i] : '0;
    end

    fdat_pick = '0;
    for (int s = 0; s < Slices; s++) begin
      fdat_pick |= rsp_grant[s] ? fdat_i[s] : '0;
    end
  end

  // a message granted in the cycle the device goes down is dropped here
  assign sending = active_i && link_active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_q        <= '0;
      fdat_valid_q <= 1'b0;
      snp_valid_q  <= 1'b0;
      snp_q        <= '0;
    end else begin
      rsp_valid_q  <= rsp_spend && sending;
      fdat_valid_q <= fdat_spend && sending;
      snp_valid_q  <= snp_spend && sending;
      if (rsp_spend) begin
        rsp_q <= rsp_pick;
      end
      if (snp_spend) begin
        snp_q <= snp_i[snp_grant_idx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fdat_spend) begin
      fdat_q <= '{tag: rsp_pick.tag, data: fdat_pick};
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_msg_o    = rsp_q;
  assign fdat_valid_o = fdat_valid_q;
  assign fdat_msg_o   = fdat_q;
  assign snp_valid_o  = snp_valid_q;
  assign snp_msg_o    = snp_q;

  // credit counters, cleared while the link is down
  always_comb begin
    rsp_count_d  = rsp_count_q + count_t'(rsp_credit_q) - count_t'(rsp_spend);
    fdat_count_d = fdat_count_q + count_t'(fdat_credit_q) - count_t'(fdat_spend);
    snp_count_d  = snp_count_q + count_t'(snp_credit_q) - count_t'(snp_spend);
    if (!active_i) begin
      rsp_count_d  = '0;
      fdat_count_d = '0;
      snp_count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_count_q  <= '0;
      fdat_count_q <= '0;
      snp_count_q  <= '0;
    end else begin
      rsp_count_q  <= rsp_count_d;
      fdat_count_q <= fdat_count_d;
      snp_count_q  <= snp_count_d;
    end
  end

  // credits
  `CHC_ASSERT(RspCountInRange, rsp_count_q <= count_t'(DeviceCreditsMax))
  `CHC_ASSERT(FdatCountInRange, fdat_count_q <= count_t'(DeviceCreditsMax))
  `CHC_ASSERT(SnpCountInRange, snp_count_q <= count_t'(DeviceCreditsMax))
  `CHC_ASSERT(RspSpendHasCredit, rsp_spend |-> rsp_count_q != '0)
  `CHC_ASSERT(FdatSpendHasCredit, fdat_spend |-> fdat_count_q != '0)
  `CHC_ASSERT(SnpSpendHasCredit, snp_spend |-> snp_count_q != '0)
  `CHC_ASSERT(ZeroWhileInactive, !active_i |=> {rsp_count_q, fdat_count_q, snp_count_q} == '0)
  `CHC_ASSERT_KNOWN(CreditPulsesKnown, {rsp_credit_i, fdat_credit_i, snp_credit_i})
  `CHC_PROVE(ProveRspCountInRange, rsp_count_q <= count_t'(DeviceCreditsMax))

  // grants
  `CHC_ASSERT_KNOWN(SendValidsKnown, {rsp_valid_i, snp_valid_i})
  `CHC_ASSERT(OneRspGrant, $onehot0(rsp_grant_o))
  `CHC_ASSERT(OneSnpGrant, $onehot0(snp_grant_o))
  `CHC_ASSERT(RspGrantOnValid, (rsp_grant_o & ~rsp_valid_i) == '0)
  `CHC_ASSERT(SnpGrantOnValid, (snp_grant_o & ~snp_valid_i) == '0)
  `CHC_ASSERT(RegionSendsNoData, rsp_valid_i[RspSourceRegion] |-> !rsp_with_data_i[RspSourceRegion])
  `CHC_ASSERT(InactiveGrantsAtOnce, !active_i && (rsp_valid_i != '0) |-> rsp_grant_any)
  `CHC_ASSERT(GrantWhenEligible, (rsp_eligible != '0) |-> rsp_grant_any)
  `CHC_ASSERT(GoFirst, rsp_grant_any && ((rsp_grant & ~rsp_is_go) != '0) |-> (go_eligible == '0) ||
                       (ack_passed_q == PassWidth'(AckPassMax)))
  `CHC_COVER(AckPassLimitReached, (ack_passed_q == PassWidth'(AckPassMax)) && (go_eligible != '0)
                                  && (ack_eligible != '0))

  // senders hold their requests until granted
  for (genvar i = 0; i < RspSources; i++) begin : g_check_rsp
    `CHC_ASSERT(RspHeld,
                rsp_valid_i[i] && !rsp_grant_o[i] && active_i |=> !active_i ||
                    (rsp_valid_i[i] && $stable(
                    rsp_i[i]
                ) && $stable(
                    rsp_with_data_i[i]
                )))
  end
  for (genvar s = 0; s < Slices; s++) begin : g_check_slice
    `CHC_ASSERT(FdatHeld,
                rsp_valid_i[s] && rsp_with_data_i[s] && !rsp_grant_o[s] && active_i |=> !active_i ||
                    $stable(
                    fdat_i[s]
                ))
    `CHC_ASSERT(SnpHeld,
                snp_valid_i[s] && !snp_grant_o[s] && active_i |=> !active_i ||
                    (snp_valid_i[s] && $stable(
                    snp_i[s]
                )))
  end

  // outputs
  `CHC_ASSERT_KNOWN(OutValidsKnown, {rsp_valid_o, fdat_valid_o, snp_valid_o})
  `CHC_ASSERT(FdatWithItsRsp, fdat_valid_o |-> rsp_valid_o && (fdat_msg_o.tag == rsp_msg_o.tag))
  `CHC_ASSERT(NothingSentWhileInactive, !active_i |=> !(rsp_valid_o || fdat_valid_o || snp_valid_o))

  `CHC_COVER(RspWaitsForCredit, rsp_valid_i != '0 && active_i && rsp_count_q == '0)
  `CHC_COVER(
      FdatWaitsForCredit,
      rsp_valid_i != '0 && active_i && rsp_count_q != '0 && fdat_count_q == '0 && (rsp_valid_i & rsp_with_data_i) != '0)
  `CHC_COVER(SnpWaitsForCredit, snp_valid_i != '0 && active_i && snp_count_q == '0)
  `CHC_COVER(DroppedWhileInactive, !active_i && rsp_grant_any)

endmodule
