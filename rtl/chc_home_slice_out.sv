`include "chc_assert.svh"

module chc_home_slice_out
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned HeadWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // transactions ready to send
    input  txn_vec_t                           ready_i,
    input  logic     [Txns-1:0][HeadWidth-1:0] head_i,
    input  txn_vec_t                           with_data_i,
    output logic                               pick_o,
    output txn_idx_t                           pick_idx_o,

    // data buffer read
    output logic                     rd_req_o,
    output txn_idx_t                 rd_idx_o,
    input  logic                     rd_grant_i,
    input  buf_word_t [BufBanks-1:0] rd_data_i,

    // output register, taken in a cycle with take_i high
    output logic                      out_valid_o,
    output txn_idx_t                  out_idx_o,
    output logic      [HeadWidth-1:0] out_head_o,
    output buf_word_t                 out_word_o,
    input  logic                      take_i
);

  // candidate, picked a cycle ahead so that the pick and the read start sit in separate cycles
  logic cand_valid_q;
  txn_idx_t cand_idx_q;
  logic [HeadWidth-1:0] cand_head_q;
  logic cand_data_q;

  // output register, fresh while the buffer's read data is still on the ram outputs
  logic out_valid_q;
  txn_idx_t out_idx_q;
  logic [HeadWidth-1:0] out_head_q;
  logic out_fresh_q;
  logic out_bank_q;
  buf_word_t out_word_q;

  txn_vec_t grant;
  txn_idx_t grant_idx;
  logic grant_valid;
  logic out_free;
  logic launch;
  logic cand_load;
  logic [HeadWidth-1:0] grant_head;

  assign out_free = !out_valid_q || take_i;
  assign rd_req_o = cand_valid_q && cand_data_q && out_free;
  assign rd_idx_o = cand_idx_q;
  assign launch = cand_valid_q && out_free && (!cand_data_q || rd_grant_i);
  assign cand_load = !cand_valid_q || launch;

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_pick (
      .clk_i,
      .rst_ni,
      .req_i      (ready_i),
      .advance_i  (cand_load),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  always_comb begin
    grant_head = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      grant_head |= grant[i] ? head_i[i] : '0;
    end
  end

  assign pick_o = cand_load && grant_valid;
  assign pick_idx_o = grant_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_fresh_q  <= 1'b0;
    end else begin
      if (cand_load) begin
        cand_valid_q <= grant_valid;
      end
      if (launch) begin
        out_valid_q <= 1'b1;
        out_fresh_q <= cand_data_q;
      end else begin
        if (take_i) begin
          out_valid_q <= 1'b0;
        end
        out_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_load) begin
      cand_idx_q  <= grant_idx;
      cand_head_q <= grant_head;
      cand_data_q <= (grant & with_data_i) != '0;
    end
    if (launch) begin
      out_idx_q  <= cand_idx_q;
      out_head_q <= cand_head_q;
      out_bank_q <= cand_idx_q[0];
      if (!cand_data_q) begin
        out_word_q <= '0;
      end
    end else if (out_fresh_q) begin
      out_word_q <= rd_data_i[out_bank_q];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_idx_o   = out_idx_q;
  assign out_head_o  = out_head_q;
  assign out_word_o  = out_fresh_q ? rd_data_i[out_bank_q] : out_word_q;

  `CHC_ASSERT(PickReady, pick_o |-> ready_i[pick_idx_o])
  `CHC_ASSERT(ReadOnlyWhenAsked, rd_grant_i |-> rd_req_o)
  `CHC_ASSERT(FreshOneCycle, out_fresh_q |=> !out_fresh_q || $past(launch))
  `CHC_ASSERT(TakeOnValid, take_i |-> out_valid_q)
  `CHC_ASSERT_KNOWN(OutValidKnown, out_valid_q)

endmodule
