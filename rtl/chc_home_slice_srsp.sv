`include "chc_assert.svh"

module chc_home_slice_srsp
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SliceIndex = 0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      enable_i,
    input dev_mask_t masked_i,

    // snoop responses of the four links
    input  logic      [Devices-1:0] srsp_valid_i,
    input  srsp_msg_t [Devices-1:0] srsp_i,
    output logic      [Devices-1:0] srsp_ready_o,

    // transaction table
    input  dev_mask_t  [Txns-1:0] snp_wait_i,
    input  txn_vec_t              owner_valid_i,
    input  dev_t       [Txns-1:0] owner_i,
    input  txn_vec_t              host_write_i,
    output srsp_done_t            done_o,

    // data buffer
    output logic                     rd_req_o,
    output txn_idx_t                 rd_idx_o,
    input  logic                     rd_grant_i,
    input  buf_word_t [BufBanks-1:0] rd_data_i,
    output logic                     wr_o,
    output txn_idx_t                 wr_idx_o,
    output buf_word_t                wr_word_o,
    input  logic                     wr_grant_i,

    // unexpected responses
    output logic      err_valid_o,
    output home_err_t err_o,
    input  logic      err_take_i
);

  // response being looked up
  logic look_valid_q;
  dev_t look_dev_q;
  srsp_msg_t look_q;

  // response being applied, with its lookup
  logic head_valid_q;
  dev_t head_dev_q;
  srsp_msg_t head_q;
  logic expected_q;
  logic take_data_q;
  logic merge_need_q;
  logic merged_q;
  logic merge_rd_q;

  logic [Devices-1:0] grant;
  dev_t grant_dev;
  logic grant_valid;
  logic look_load;
  txn_idx_t look_idx;
  logic look_expected;
  logic look_take_data;
  logic look_merge_need;
  logic accept;
  txn_idx_t idx;
  logic masked;
  logic merge;
  logic finish;
  data_t merged_data;

  // lookup, one cycle ahead of the apply stage
  // a duplicate of the response in the apply stage finds its snoop answered, so the wait bit that
  // the table clears at the end of this cycle is cleared here too
  assign look_idx = snp_tag_txn(look_q.tag);

  always_comb begin
    logic duplicate;
    duplicate = head_valid_q && expected_q && (head_dev_q == look_dev_q) && (idx == look_idx);
    look_expected = (32'(snp_tag_slice(look_q.tag)) == SliceIndex) &&
        snp_wait_i[look_idx][look_dev_q] && !duplicate;
    look_take_data = look_q.has_data && owner_valid_i[look_idx] &&
        (owner_i[look_idx] == look_dev_q);
    look_merge_need = look_take_data && host_write_i[look_idx];
  end

  // apply
  assign idx = snp_tag_txn(head_q.tag);
  assign masked = masked_i[head_dev_q];
  assign merge = merge_need_q && !merged_q;

  // data counts only from the exclusive holder that was snooped, and a response of a device whose
  // link is down is dropped without a record
  always_comb begin
    finish = 1'b0;
    if (head_valid_q) begin
      if (masked) begin
        finish = 1'b1;
      end else if (!expected_q) begin
        finish = err_take_i;
      end else if (!take_data_q) begin
        finish = 1'b1;
      end else if (!merge) begin
        finish = wr_grant_i;
      end
    end
  end

  // intake
  assign accept = !head_valid_q || finish;
  assign look_load = !look_valid_q || accept;

  chc_rr_arb #(
      .N(Devices)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (srsp_valid_i),
      .advance_i  (enable_i && look_load),
      .grant_o    (grant),
      .grant_idx_o(grant_dev),
      .valid_o    (grant_valid)
  );

  assign srsp_ready_o = (enable_i && look_load) ? grant : '0;

  // host bytes over the holder's line
  always_comb begin
    buf_word_t host;
    host = rd_data_i[idx[0]];
    for (int unsigned b = 0; b < StrbWidth; b++) begin
      merged_data[8*b+:8] = host.strb[b] ? host.data[8*b+:8] : head_q.data[8*b+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
      merged_q <= 1'b0;
      merge_rd_q <= 1'b0;
    end else begin
      if (look_load) begin
        look_valid_q <= enable_i && grant_valid;
      end
      if (accept) begin
        head_valid_q <= look_valid_q;
        merged_q <= 1'b0;
        merge_rd_q <= 1'b0;
      end else if (merge_rd_q) begin
        merged_q   <= 1'b1;
        merge_rd_q <= 1'b0;
      end else if (rd_req_o && rd_grant_i) begin
        merge_rd_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_load) begin
      look_dev_q <= grant_dev;
      look_q <= srsp_i[grant_dev];
    end
    if (accept) begin
      head_dev_q <= look_dev_q;
      head_q <= look_q;
      expected_q <= look_expected;
      take_data_q <= look_take_data;
      merge_need_q <= look_merge_need;
    end else if (merge_rd_q) begin
      head_q.data <= merged_data;
    end
  end

  assign rd_req_o = head_valid_q && !masked && expected_q && merge && !merge_rd_q;
  assign rd_idx_o = idx;

  assign wr_o = head_valid_q && !masked && expected_q && take_data_q && !merge;
  assign wr_idx_o = idx;
  assign wr_word_o = '{strb: '1, data: head_q.data};

  assign done_o = '{
          valid: finish && !masked && expected_q,
          idx: idx,
          dev: head_dev_q,
          rspi: head_q.op == SrspRspI,
          data: take_data_q
      };

  assign err_valid_o = head_valid_q && !masked && !expected_q;
  assign err_o = '{valid: 1'b1, cause: ErrSrspUnexpected, dev: head_dev_q, addr: '0};

  logic from_owner;
  assign from_owner = owner_valid_i[idx] && (owner_i[idx] == head_dev_q);

  `CHC_ASSERT(ReadyOnValid, (srsp_ready_o & ~srsp_valid_i) == '0)
  `CHC_ASSERT(OneTaken, $onehot0(srsp_ready_o))
  `CHC_ASSERT(AcceptWhenFree, srsp_ready_o != '0 |-> look_load)
  `CHC_ASSERT(MergeBeforeWrite, wr_o && host_write_i[idx] |-> merged_q)
  `CHC_ASSERT(LookupStillHolds,
              head_valid_q && !masked && expected_q |-> snp_wait_i[idx][head_dev_q])
  `CHC_ASSERT(
      DataLookupStillHolds,
      head_valid_q && !masked && expected_q |-> take_data_q == (head_q.has_data && from_owner))
  `CHC_ASSERT(ErrTakeHeld, err_take_i |-> err_valid_o)
  `CHC_ASSERT_KNOWN(ReadyKnown, srsp_ready_o)
  `CHC_ASSERT_KNOWN(DoneKnown, done_o.valid)

endmodule
