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

    // snoops
    input  txn_vec_t             snp_ready_i,
    input  snp_head_t [Txns-1:0] snp_head_i,
    output logic                 snp_pick_o,
    output txn_idx_t             snp_pick_idx_o,
    output logic                 snp_sent_o,
    output txn_idx_t             snp_sent_idx_o,
    output dev_mask_t            snp_sent_mask_o,
    output logic                 snp_free_o,
    output txn_idx_t             snp_free_idx_o,
    output logic                 snp_valid_o,
    output home_snp_t            snp_o,
    input  dev_mask_t            snp_grant_i,

    // answers to devices
    input  txn_vec_t             rsp_ready_i,
    input  home_rsp_t [Txns-1:0] rsp_head_i,
    input  txn_vec_t             rsp_with_data_i,
    output logic                 rsp_pick_o,
    output txn_idx_t             rsp_pick_idx_o,
    output logic                 rsp_sent_o,
    output txn_idx_t             rsp_sent_idx_o,
    output logic                 rsp_valid_o,
    output home_rsp_t            rsp_o,
    output data_t                rsp_data_o,
    input  logic                 rsp_grant_i,

    // answers to the host port
    input  txn_vec_t              host_ready_i,
    input  host_head_t [Txns-1:0] host_head_i,
    input  txn_vec_t              host_with_data_i,
    output logic                  host_pick_o,
    output txn_idx_t              host_pick_idx_o,
    output logic                  host_sent_o,
    output txn_idx_t              host_sent_idx_o,
    output logic                  host_rsp_valid_o,
    output host_rsp_t             host_rsp_o,
    input  logic                  host_rsp_ready_i,

    // data buffer reads of the two answer registers
    output logic      [AnswerReaders-1:0] buf_rd_req_o,
    output txn_idx_t  [AnswerReaders-1:0] buf_rd_idx_o,
    input  logic      [AnswerReaders-1:0] buf_rd_grant_i,
    input  buf_word_t [     BufBanks-1:0] buf_rd_data_i
);

  logic snp_valid_q;
  txn_idx_t snp_idx_q;
  snp_op_e snp_op_q;
  dev_mask_t snp_mask_q;
  dev_mask_t snp_left;
  logic snp_load;
  txn_vec_t snp_grant_vec;
  logic snp_pick_valid;
  snp_head_t snp_pick_head;
  logic [$bits(home_rsp_t)-1:0] rsp_out_head;
  logic host_out_valid;
  logic [$bits(host_head_t)-1:0] host_out_head;
  host_head_t host_out;
  logic host_take;
  dev_t turn_q;
  dev_t prefer_dev;
  txn_vec_t rsp_prefer;
  txn_vec_t rsp_pick_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the strobes of a buffer word matter only on W
  buf_word_t rsp_out_word;
  buf_word_t host_out_word;
  // verilator lint_on UNUSEDSIGNAL

  // the snoop register keeps the devices that have not granted yet
  assign snp_left = snp_mask_q & ~snp_grant_i & ~masked_i;
  assign snp_load = !snp_valid_q || (snp_left == '0);

  chc_rr_arb #(
      .N(Txns)
  ) u_snp_arb (
      .clk_i,
      .rst_ni,
      .req_i      (snp_ready_i),
      .advance_i  (snp_load),
      .grant_o    (snp_grant_vec),
      .grant_idx_o(snp_pick_idx_o),
      .valid_o    (snp_pick_valid)
  );

  always_comb begin
    snp_pick_head = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      snp_pick_head |= snp_grant_vec[i] ? snp_head_i[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
      snp_mask_q  <= '0;
    end else if (snp_load) begin
      snp_valid_q <= snp_pick_valid;
      snp_mask_q  <= snp_pick_head.mask;
    end else begin
      snp_mask_q <= snp_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_load) begin
      snp_idx_q <= snp_pick_idx_o;
      snp_op_q  <= snp_pick_head.op;
    end
  end

  assign snp_o = '{
          mask: snp_mask_q & ~masked_i,
          msg: '{
              op: snp_op_q,
              addr: line_of(line_i[snp_idx_q], slice_t'(SliceIndex)),
              tag: snp_tag_of(slice_t'(SliceIndex), snp_idx_q)
          }
      };
  assign snp_valid_o = snp_valid_q && (snp_o.mask != '0);

  // answers to devices
  // in each cycle every slice prefers another device, so that the four answer registers mostly
  // wait on different links. A message is picked two cycles before it is offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else begin
      turn_q <= turn_q + 1'b1;
    end
  end

  assign prefer_dev = turn_q + dev_t'(SliceIndex) + dev_t'(2);

  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      rsp_prefer[i] = rsp_ready_i[i] && (rsp_head_i[i].dev == prefer_dev);
    end
  end

  assign rsp_pick_ready = (rsp_prefer != '0) ? rsp_prefer : rsp_ready_i;

  chc_home_slice_out #(
      .HeadWidth($bits(home_rsp_t))
  ) u_rsp (
      .clk_i,
      .rst_ni,
      .ready_i    (rsp_pick_ready),
      .head_i     (rsp_head_i),
      .with_data_i(rsp_with_data_i),
      .pick_o     (rsp_pick_o),
      .pick_idx_o (rsp_pick_idx_o),
      .rd_req_o   (buf_rd_req_o[ReaderRsp]),
      .rd_idx_o   (buf_rd_idx_o[ReaderRsp]),
      .rd_grant_i (buf_rd_grant_i[ReaderRsp]),
      .rd_data_i  (buf_rd_data_i),
      .out_valid_o(rsp_valid_o),
      .out_idx_o  (rsp_sent_idx_o),
      .out_head_o (rsp_out_head),
      .out_word_o (rsp_out_word),
      .take_i     (rsp_valid_o && rsp_grant_i)
  );

  assign rsp_o = home_rsp_t'(rsp_out_head);
  assign rsp_data_o = rsp_out_word.data;

  // responses to the host port
  chc_home_slice_out #(
      .HeadWidth($bits(host_head_t))
  ) u_host_rsp (
      .clk_i,
      .rst_ni,
      .ready_i    (host_ready_i),
      .head_i     (host_head_i),
      .with_data_i(host_with_data_i),
      .pick_o     (host_pick_o),
      .pick_idx_o (host_pick_idx_o),
      .rd_req_o   (buf_rd_req_o[ReaderHost]),
      .rd_idx_o   (buf_rd_idx_o[ReaderHost]),
      .rd_grant_i (buf_rd_grant_i[ReaderHost]),
      .rd_data_i  (buf_rd_data_i),
      .out_valid_o(host_out_valid),
      .out_idx_o  (host_sent_idx_o),
      .out_head_o (host_out_head),
      .out_word_o (host_out_word),
      .take_i     (host_take)
  );

  assign host_out = host_head_t'(host_out_head);
  assign host_take = host_out_valid && host_rsp_ready_i;
  assign host_rsp_valid_o = host_out_valid;
  assign host_rsp_o = '{
          write: host_out.write,
          idx: host_out.idx,
          err: host_out.err,
          data: host_out_word.data
      };

  assign snp_pick_o = snp_load && snp_pick_valid;
  assign snp_sent_mask_o = snp_grant_i & snp_o.mask;
  assign snp_sent_o = snp_valid_o && (snp_sent_mask_o != '0);
  assign snp_sent_idx_o = snp_idx_q;
  assign snp_free_o = snp_valid_q && (snp_left == '0);
  assign snp_free_idx_o = snp_idx_q;
  assign rsp_sent_o = rsp_valid_o && rsp_grant_i;
  assign host_sent_o = host_take;

  `CHC_ASSERT(SnpGrantOnMask, (snp_grant_i & ~snp_o.mask) == '0)
  `CHC_ASSERT(SnpNeverToMasked, snp_valid_o |-> ((snp_o.mask & masked_i) == '0))
  `CHC_ASSERT(SnpStable, snp_valid_o && (snp_grant_i == '0) |=> $changed(masked_i)
                         || (snp_valid_o && $stable(snp_o)))
  `CHC_ASSERT(RspGrantOnValid, rsp_grant_i |-> rsp_valid_o)
  `CHC_ASSERT(RspStable, rsp_valid_o && !rsp_grant_i |=> rsp_valid_o && $stable(rsp_o) && $stable
                         (rsp_data_o))
  `CHC_ASSERT(HostRspStable, host_rsp_valid_o && !host_rsp_ready_i |=> host_rsp_valid_o && $stable
                             (host_rsp_o))
  `CHC_ASSERT_KNOWN(SendValidKnown, {snp_valid_o, rsp_valid_o, host_rsp_valid_o})
  `CHC_ASSERT_KNOWN(RspKnown, rsp_valid_o ? rsp_o : '0)

endmodule
