`include "chc_assert.svh"

module chc_home_slice_lane
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned HeadWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i,

    // transactions ready to answer; those in first_i go ahead of the others
    input  txn_vec_t                           ready_i,
    input  txn_vec_t                           first_i,
    input  logic     [Txns-1:0][HeadWidth-1:0] head_i,
    input  txn_vec_t                           with_data_i,
    output txn_vec_t                           pick_o,
    output txn_vec_t                           held_o,

    // memory read data straight into the output register
    output logic                      bypass_ready_o,
    input  logic                      bypass_i,
    input  txn_vec_t                  bypass_onehot_i,
    input  logic      [HeadWidth-1:0] bypass_head_i,
    input  buf_word_t                 bypass_word_i,

    // data buffer read
    output logic                     rd_req_o,
    output txn_idx_t                 rd_idx_o,
    input  logic                     rd_grant_i,
    input  buf_word_t [BufBanks-1:0] rd_data_i,

    // output register, taken in a cycle with take_i high
    output logic                      valid_o,
    output logic      [HeadWidth-1:0] head_o,
    output logic                      with_data_o,
    output buf_word_t                 word_o,
    input  logic                      take_i
);

  typedef logic [PrecedenceWidth-1:0] behind_t;

  // candidate, picked a cycle ahead so that the pick and the buffer read sit in separate cycles
  logic cand_valid_q;
  txn_vec_t cand_onehot_q;
  txn_idx_t cand_idx_q;
  logic [HeadWidth-1:0] cand_head_q;
  logic cand_data_q;

  // output register, fresh while the buffer's read data is still on the ram outputs
  logic out_valid_q;
  txn_vec_t out_onehot_q;
  logic [HeadWidth-1:0] out_head_q;
  logic out_data_q;
  logic out_fresh_q;
  logic out_bank_q;
  buf_word_t out_word_q;

  // class picks
  behind_t behind_q;
  txn_vec_t first_grant;
  txn_idx_t first_idx;
  logic first_valid;
  txn_vec_t second_grant;
  txn_idx_t second_idx;
  logic second_valid;
  logic use_second;
  txn_vec_t grant;
  txn_idx_t grant_idx;
  logic grant_valid;
  logic [HeadWidth-1:0] grant_head;

  logic out_free;
  logic launch;
  logic cand_load;

  assign out_free = !out_valid_q || take_i;
  assign rd_req_o = !drop_i && cand_valid_q && cand_data_q && out_free;
  assign rd_idx_o = cand_idx_q;
  assign launch = !drop_i && cand_valid_q && out_free && (!cand_data_q || rd_grant_i);
  assign cand_load = !drop_i && (!cand_valid_q || launch);
  assign bypass_ready_o = !drop_i && !cand_valid_q && out_free;

  // the second class wins once after the first went ahead of it PrecedenceMax times
  assign use_second = second_valid && (!first_valid || (behind_q == behind_t'(PrecedenceMax)));

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_first (
      .clk_i,
      .rst_ni,
      .req_i      (ready_i & first_i),
      .advance_i  (cand_load && !use_second),
      .grant_o    (first_grant),
      .grant_idx_o(first_idx),
      .valid_o    (first_valid)
  );

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_second (
      .clk_i,
      .rst_ni,
      .req_i      (ready_i & ~first_i),
      .advance_i  (cand_load && use_second),
      .grant_o    (second_grant),
      .grant_idx_o(second_idx),
      .valid_o    (second_valid)
  );

  assign grant = use_second ? second_grant : first_grant;
  assign grant_idx = use_second ? second_idx : first_idx;
  assign grant_valid = first_valid || second_valid;

  always_comb begin
    grant_head = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      grant_head |= grant[i] ? head_i[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
    end else if (cand_load && grant_valid) begin
      if (use_second || !second_valid) begin
        behind_q <= '0;
      end else begin
        behind_q <= behind_q + 1'b1;
      end
    end
  end

  // candidate and output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q  <= 1'b0;
      cand_onehot_q <= '0;
      out_valid_q   <= 1'b0;
      out_onehot_q  <= '0;
      out_fresh_q   <= 1'b0;
    end else if (drop_i) begin
      cand_valid_q  <= 1'b0;
      cand_onehot_q <= '0;
      out_valid_q   <= 1'b0;
      out_onehot_q  <= '0;
      out_fresh_q   <= 1'b0;
    end else begin
      if (cand_load) begin
        cand_valid_q  <= grant_valid;
        cand_onehot_q <= grant;
      end
      if (launch) begin
        out_valid_q  <= 1'b1;
        out_onehot_q <= cand_onehot_q;
        out_fresh_q  <= cand_data_q;
      end else if (bypass_i) begin
        out_valid_q  <= 1'b1;
        out_onehot_q <= bypass_onehot_i;
        out_fresh_q  <= 1'b0;
      end else begin
        if (take_i) begin
          out_valid_q  <= 1'b0;
          out_onehot_q <= '0;
        end
        out_fresh_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_load && grant_valid) begin
      cand_idx_q  <= grant_idx;
      cand_head_q <= grant_head;
      cand_data_q <= (grant & with_data_i) != '0;
    end
    if (launch) begin
      out_head_q <= cand_head_q;
      out_data_q <= cand_data_q;
      out_bank_q <= cand_idx_q[0];
      if (!cand_data_q) begin
        out_word_q <= '0;
      end
    end else if (bypass_i) begin
      out_head_q <= bypass_head_i;
      out_data_q <= 1'b1;
      out_word_q <= bypass_word_i;
    end else if (out_fresh_q) begin
      out_word_q <= rd_data_i[out_bank_q];
    end
  end

  assign valid_o = out_valid_q && !drop_i;
  assign head_o = out_head_q;
  assign with_data_o = out_data_q;
  assign word_o = out_fresh_q ? rd_data_i[out_bank_q] : out_word_q;

  assign pick_o = (cand_load ? grant : '0) | (bypass_i ? bypass_onehot_i : '0);
  assign held_o = cand_onehot_q | out_onehot_q;

  `CHC_ASSERT(TakeOnValid, take_i |-> valid_o)
  `CHC_ASSERT(ReadOnlyWhenAsked, rd_grant_i |-> rd_req_o)
  `CHC_ASSERT(PickOneHot, $onehot0(grant))
  `CHC_ASSERT(PickReady, (grant & ~ready_i) == '0)
  `CHC_ASSERT(BypassOneHot, bypass_i |-> $onehot(bypass_onehot_i))
  `CHC_ASSERT(BypassIntoEmpty, bypass_i |-> bypass_ready_o && !launch)
  `CHC_ASSERT(BypassNotPicked,
              bypass_i |-> ((bypass_onehot_i & ((cand_load ? grant : '0) | held_o)) == '0))
  `CHC_ASSERT(CandHeld, $onehot0(cand_onehot_q) && ((cand_onehot_q != '0) == cand_valid_q))
  `CHC_ASSERT(CandIsIndex, cand_valid_q |-> cand_onehot_q[cand_idx_q])
  `CHC_ASSERT(OutHeld, $onehot0(out_onehot_q) && ((out_onehot_q != '0) == out_valid_q))
  `CHC_ASSERT(NeverHeldTwice, (cand_onehot_q & out_onehot_q) == '0)
  `CHC_ASSERT(NoPickOfHeld, ((cand_load ? grant : '0) & held_o) == '0)
  `CHC_ASSERT(FreshOneCycle, out_fresh_q |=> !out_fresh_q || $past(launch))
  `CHC_ASSERT(Stable, valid_o && !take_i |=> drop_i || (valid_o && $stable(head_o) && $stable
                      (with_data_o) && (!with_data_o || $stable(word_o))))
  `CHC_ASSERT(BehindBounded, behind_q <= behind_t'(PrecedenceMax))
  `CHC_ASSERT_KNOWN(ValidKnown, valid_o)
  `CHC_ASSERT_KNOWN(HeadKnown, valid_o ? head_o : '0)
  `CHC_COVER(SecondWinsAtBound, cand_load && use_second && first_valid)
  `CHC_COVER(Bypass, bypass_i)
  `CHC_COVER(BypassBesidePick, bypass_i && cand_load && grant_valid)

endmodule
