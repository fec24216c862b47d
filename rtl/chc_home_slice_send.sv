`include "chc_assert.svh"

module chc_home_slice_send
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SliceIndex = 0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input dev_mask_t            masked_i,
    input line_hi_t  [Txns-1:0] line_i,

    // snoops, one lane per device
    input  txn_vec_t [Devices-1:0] snp_ready_i,
    input  snp_op_e  [   Txns-1:0] snp_op_i,
    output txn_vec_t [Devices-1:0] snp_pick_o,
    output txn_vec_t [Devices-1:0] snp_sent_o,
    output txn_vec_t               snp_held_o,
    output logic     [Devices-1:0] snp_valid_o,
    output snp_msg_t [Devices-1:0] snp_o,
    input  logic     [Devices-1:0] snp_grant_i,

    // answers to devices, one lane per device
    input  txn_vec_t                   rsp_ready_i,
    input  txn_vec_t                   rsp_go_i,
    input  home_rsp_t [      Txns-1:0] rsp_head_i,
    input  txn_vec_t                   rsp_with_data_i,
    input  txn_vec_t                   rsp_on_read_i,
    output logic      [   Devices-1:0] rsp_valid_o,
    output rsp_msg_t  [   Devices-1:0] rsp_o,
    output logic      [   Devices-1:0] rsp_with_data_o,
    output data_t     [   Devices-1:0] rsp_data_o,
    input  logic      [   Devices-1:0] rsp_grant_i,
    output logic      [GoErrWidth-1:0] go_err_sent_o,

    // memory read data, which can go straight into an empty lane
    input logic      rd_done_i,
    input txn_idx_t  rd_done_idx_i,
    input logic      rd_done_err_i,
    input buf_word_t rd_word_i,

    // answers to the host port
    input  txn_vec_t              host_ready_i,
    input  host_head_t [Txns-1:0] host_head_i,
    input  txn_vec_t              host_with_data_i,
    output logic                  host_rsp_valid_o,
    output host_rsp_t             host_rsp_o,
    input  logic                  host_rsp_ready_i,

    // picks and holders of the answer lanes, host lane included
    output txn_vec_t rsp_pick_o,
    output txn_vec_t rsp_held_o,

    // data buffer reads of the answer lanes
    output logic      [AnswerReaders-1:0] buf_rd_req_o,
    output txn_idx_t  [AnswerReaders-1:0] buf_rd_idx_o,
    input  logic      [AnswerReaders-1:0] buf_rd_grant_i,
    input  buf_word_t [     BufBanks-1:0] buf_rd_data_i
);

  txn_vec_t [Devices-1:0] snp_held;
  txn_vec_t [Devices-1:0] dev_of;
  rsp_msg_t [Txns-1:0] rsp_head_msgs;
  txn_vec_t [Devices-1:0] rsp_pick;
  txn_vec_t [Devices-1:0] rsp_held;
  txn_vec_t host_pick;
  txn_vec_t host_held;
  logic [Devices-1:0] rsp_sent;
  logic [Devices-1:0] go_err_sent;

  // memory read data that completes an answer
  txn_vec_t done_vec;
  txn_vec_t bypass_vec;
  rsp_msg_t bypass_msg;
  logic [Devices-1:0] bypass_ready;
  logic [Devices-1:0] bypass;

  // snoops
  for (genvar d = 0; d < Devices; d++) begin : g_snp
    chc_home_slice_snp_lane #(
        .SliceIndex(SliceIndex)
    ) u_lane (
        .clk_i,
        .rst_ni,
        .masked_i(masked_i[d]),
        .ready_i (snp_ready_i[d]),
        .op_i    (snp_op_i),
        .line_i,
        .pick_o  (snp_pick_o[d]),
        .held_o  (snp_held[d]),
        .sent_o  (snp_sent_o[d]),
        .valid_o (snp_valid_o[d]),
        .snp_o   (snp_o[d]),
        .grant_i (snp_grant_i[d])
    );
  end

  // answers to devices
  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      rsp_head_msgs[i] = rsp_head_i[i].msg;
      for (int unsigned d = 0; d < Devices; d++) begin
        dev_of[d][i] = rsp_head_i[i].dev == dev_t'(d);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      done_vec[i] = rd_done_i && !rd_done_err_i && (rd_done_idx_i == txn_idx_t'(i));
    end
  end

  assign bypass_vec = done_vec & rsp_on_read_i;

  always_comb begin
    bypass_msg = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      bypass_msg |= bypass_vec[i] ? rsp_head_i[i].msg : '0;
    end
  end

  for (genvar d = 0; d < Devices; d++) begin : g_rsp
    // verilator lint_off UNUSEDSIGNAL
    // the strobes of a buffer word matter only on W
    buf_word_t word;
    // verilator lint_on UNUSEDSIGNAL

    assign bypass[d] = bypass_ready[d] && ((bypass_vec & dev_of[d]) != '0);

    chc_home_slice_lane #(
        .HeadWidth($bits(rsp_msg_t))
    ) u_lane (
        .clk_i,
        .rst_ni,
        .drop_i         (masked_i[d]),
        .ready_i        (rsp_ready_i & dev_of[d]),
        .first_i        (rsp_go_i),
        .head_i         (rsp_head_msgs),
        .with_data_i    (rsp_with_data_i),
        .pick_o         (rsp_pick[d]),
        .held_o         (rsp_held[d]),
        .bypass_ready_o (bypass_ready[d]),
        .bypass_i       (bypass[d]),
        .bypass_onehot_i(bypass_vec),
        .bypass_head_i  (bypass_msg),
        .bypass_word_i  (rd_word_i),
        .rd_req_o       (buf_rd_req_o[d]),
        .rd_idx_o       (buf_rd_idx_o[d]),
        .rd_grant_i     (buf_rd_grant_i[d]),
        .rd_data_i      (buf_rd_data_i),
        .valid_o        (rsp_valid_o[d]),
        .head_o         (rsp_o[d]),
        .with_data_o    (rsp_with_data_o[d]),
        .word_o         (word),
        .take_i         (rsp_grant_i[d])
    );

    assign rsp_data_o[d] = word.data;
    assign rsp_sent[d] = rsp_valid_o[d] && rsp_grant_i[d];
    assign go_err_sent[d] = rsp_sent[d] && (rsp_o[d].op == RspGoErr);
  end

  always_comb begin
    go_err_sent_o = '0;
    for (int unsigned d = 0; d < Devices; d++) begin
      go_err_sent_o += GoErrWidth'(go_err_sent[d]);
    end
  end

  // answers to the host port
  host_head_t host_out;
  logic host_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the host lane takes no bypass, its data flag is in its head, and W alone needs the strobes
  logic host_bypass_ready;
  logic host_with_data;
  buf_word_t host_word;
  // verilator lint_on UNUSEDSIGNAL

  chc_home_slice_lane #(
      .HeadWidth($bits(host_head_t))
  ) u_host (
      .clk_i,
      .rst_ni,
      .drop_i         (1'b0),
      .ready_i        (host_ready_i),
      .first_i        ('1),
      .head_i         (host_head_i),
      .with_data_i    (host_with_data_i),
      .pick_o         (host_pick),
      .held_o         (host_held),
      .bypass_ready_o (host_bypass_ready),
      .bypass_i       (1'b0),
      .bypass_onehot_i('0),
      .bypass_head_i  ('0),
      .bypass_word_i  ('0),
      .rd_req_o       (buf_rd_req_o[ReaderHost]),
      .rd_idx_o       (buf_rd_idx_o[ReaderHost]),
      .rd_grant_i     (buf_rd_grant_i[ReaderHost]),
      .rd_data_i      (buf_rd_data_i),
      .valid_o        (host_valid),
      .head_o         (host_out),
      .with_data_o    (host_with_data),
      .word_o         (host_word),
      .take_i         (host_valid && host_rsp_ready_i)
  );

  assign host_rsp_valid_o = host_valid;
  assign host_rsp_o = '{
          write: host_out.write,
          idx: host_out.idx,
          err: host_out.err,
          data: host_word.data
      };

  // table views
  always_comb begin
    snp_held_o = '0;
    rsp_pick_o = host_pick;
    rsp_held_o = host_held;
    for (int unsigned d = 0; d < Devices; d++) begin
      snp_held_o |= snp_held[d];
      rsp_pick_o |= rsp_pick[d];
      rsp_held_o |= rsp_held[d];
    end
  end

  // checks
  for (genvar d = 0; d < Devices; d++) begin : g_check
    `CHC_ASSERT(RspGrantOnValid, rsp_grant_i[d] |-> rsp_valid_o[d])
    `CHC_ASSERT(SnpGrantOnValid, snp_grant_i[d] |-> snp_valid_o[d])
    `CHC_ASSERT(RspStable,
                rsp_valid_o[d] && !rsp_grant_i[d] |=> masked_i[d] || (rsp_valid_o[d] && $stable(
                    {rsp_o[d], rsp_with_data_o[d], rsp_data_o[d]}
                )))
    `CHC_ASSERT(
        SnpStable,
        snp_valid_o[d] && !snp_grant_i[d] |=> masked_i[d] || (snp_valid_o[d] && $stable(snp_o[d])))
    `CHC_ASSERT(NothingToMasked, masked_i[d] |-> !rsp_valid_o[d] && !snp_valid_o[d])
    `CHC_ASSERT(AnswerOfOwnDevice, (rsp_held[d] & ~dev_of[d]) == '0)
    `CHC_ASSERT(HostNotInDeviceLane, (rsp_held[d] & host_held) == '0)
    for (genvar e = d + 1; e < Devices; e++) begin : g_pair
      `CHC_ASSERT(AnswerLanesDisjoint, (rsp_held[d] & rsp_held[e]) == '0)
      `CHC_ASSERT(AnswerPicksDisjoint, (rsp_pick[d] & rsp_pick[e]) == '0)
    end
  end

  `CHC_ASSERT(BypassOneEntry, $onehot0(bypass_vec))
  `CHC_ASSERT(BypassOneLane, $onehot0(bypass))
  `CHC_ASSERT(HostRspStable, host_rsp_valid_o && !host_rsp_ready_i |=> host_rsp_valid_o && $stable
                             (host_rsp_o))
  `CHC_ASSERT_KNOWN(SendValidKnown, {snp_valid_o, rsp_valid_o, host_rsp_valid_o})
  `CHC_COVER(AllAnswerLanes, rsp_valid_o == '1)
  `CHC_COVER(AllSnoopLanes, snp_valid_o == '1)
  `CHC_COVER(AnswerWaitsBesideSend, ((rsp_valid_o & ~rsp_grant_i) != '0) && (rsp_sent != '0))
  `CHC_COVER(SnoopWaitsBesideSend,
             ((snp_valid_o & ~snp_grant_i) != '0) && ((snp_valid_o & snp_grant_i) != '0))
  `CHC_COVER(BypassTaken, bypass != '0)
  `CHC_COVER(TwoGoErrs, go_err_sent_o > GoErrWidth'(1))

endmodule
