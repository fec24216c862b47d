`include "chc_assert.svh"

module chc_snoop
  import chc_pkg::*;
#(
    parameter int unsigned SnpCredits = SnpCreditsDefault
) (
    input logic     clk_i,
    input logic     rst_ni,
    input inst_id_t instance_id_i,

    // snoops from the link
    input  logic     snp_valid_i,
    input  snp_msg_t snp_i,
    output logic     snp_done_o,

    // owner lookup
    output line_t  own_line_o,
    input  owner_t own_owner_i,

    // banks
    output snp_op_t     [Banks-1:0] bank_snp_o,
    input  logic        [Banks-1:0] bank_take_i,
    input  snp_result_t [Banks-1:0] bank_result_i,

    // ordering table data
    output logic     wbt_rd_valid_o,
    output wbt_idx_t wbt_rd_idx_o,
    input  data_t    wbt_rd_data_i,

    // snoop responses to the link
    output logic      srsp_valid_o,
    output srsp_msg_t srsp_o,
    input  logic      srsp_ready_i
);

  localparam int unsigned Entries = SnpCredits;
  localparam int unsigned EntryIdxWidth = $bits(snp_qidx_t);
  localparam int unsigned RetryWidth = 3;

  // a rejected snoop sits out this many cycles so that the fill or victim
  // write it waits for can take the bank
  localparam logic [RetryWidth-1:0] RetryDelay = 3'd4;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [RetryWidth-1:0] retry_t;

  typedef enum logic [1:0] {
    EntryFree     = 2'd0,
    EntryWaiting  = 2'd1,
    EntryInBank   = 2'd2,
    EntryAnswered = 2'd3
  } entry_state_e;

  typedef enum logic [1:0] {
    ResultEmpty = 2'd0,
    ResultTable = 2'd1,
    ResultRead  = 2'd2,
    ResultReady = 2'd3
  } result_state_e;

  // queue entries
  entry_state_e state_q[Entries];
  entry_state_e state_d[Entries];
  snp_msg_t msg_q[Entries];
  entry_mask_t direct_q, direct_d;
  entry_mask_t depend_q[Entries];
  entry_mask_t depend_d[Entries];
  retry_t retry_q[Entries];
  retry_t retry_d[Entries];

  // per-bank offer, occupant and result
  logic [Banks-1:0] busy_q, busy_d;
  snp_op_t offer_q[Banks];
  snp_op_t offer_d[Banks];
  snp_qidx_t occupant_q[Banks];
  snp_qidx_t occupant_d[Banks];
  result_state_e result_q[Banks];
  result_state_e result_d[Banks];
  srsp_op_e result_op_q[Banks];
  logic [Banks-1:0] result_has_data_q;
  wbt_idx_t result_table_idx_q[Banks];
  data_t result_data_q[Banks];

  // table read in flight
  logic read_valid_q;
  bank_t read_bank_q;

  // response held while the link has no credit
  logic hold_q;
  snp_qidx_t hold_idx_q;

  entry_mask_t valid_mask;
  entry_mask_t free_mask;
  entry_mask_t eligible;
  entry_mask_t sendable;

  // arrival
  logic alloc;
  snp_qidx_t alloc_idx;
  bank_t new_bank;
  logic new_direct;
  entry_mask_t new_depend;
  logic new_dispatch;

  // dispatch of a queued snoop
  entry_mask_t dispatch_grant;
  logic [EntryIdxWidth-1:0] dispatch_idx;
  logic dispatch_any;
  bank_t dispatch_bank;

  // table read
  logic read_issue;
  bank_t read_bank;

  // response
  entry_mask_t send_grant;
  logic [EntryIdxWidth-1:0] send_pick;
  logic send_any;
  snp_qidx_t send_idx;
  bank_t send_bank;
  logic send_direct;
  logic send_fire;

  for (genvar i = 0; i < Entries; i++) begin : g_entry_masks
    assign valid_mask[i] = (state_q[i] != EntryFree);
    assign eligible[i] = (state_q[i] == EntryWaiting) && (depend_q[i] == '0) &&
        (retry_q[i] == '0) && !busy_q[line_bank(
        msg_q[i].addr
    )];
    assign sendable[i] = (state_q[i] == EntryAnswered) && (depend_q[i] == '0) &&
        (direct_q[i] || (result_q[line_bank(
        msg_q[i].addr
    )] == ResultReady));
    assign new_depend[i] = valid_mask[i] && !free_mask[i] && (msg_q[i].addr == snp_i.addr);
  end

  // owner lookup and free entry
  assign own_line_o = snp_i.addr;
  assign new_direct = (own_owner_i != OwnerHome);
  assign new_bank = line_bank(snp_i.addr);
  assign alloc = snp_valid_i;

  always_comb begin
    alloc_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_mask[i]) begin
        alloc_idx = snp_qidx_t'(i);
      end
    end
  end

  // a queued snoop goes first, else the arriving one goes straight to its bank
  chc_rr_arb #(
      .N(Entries)
  ) u_dispatch_arb (
      .clk_i,
      .rst_ni,
      .req_i      (eligible),
      .advance_i  (1'b1),
      .grant_o    (dispatch_grant),
      .grant_idx_o(dispatch_idx),
      .valid_o    (dispatch_any)
  );

  assign dispatch_bank = line_bank(msg_q[dispatch_idx].addr);
  assign new_dispatch = alloc && !new_direct && (new_depend == '0) && !busy_q[new_bank] &&
      !dispatch_any;

  // table reads, one per cycle
  always_comb begin
    read_issue = 1'b0;
    read_bank  = '0;
    for (int b = Banks - 1; b >= 0; b--) begin
      if (result_q[b] == ResultTable) begin
        read_issue = 1'b1;
        read_bank  = bank_t'(b);
      end
    end
  end

  assign wbt_rd_valid_o = read_issue;
  assign wbt_rd_idx_o   = result_table_idx_q[read_bank];

  // response selection, held until the link takes it
  chc_rr_arb #(
      .N(Entries)
  ) u_send_arb (
      .clk_i,
      .rst_ni,
      .req_i      (sendable),
      .advance_i  (send_fire && !hold_q),
      .grant_o    (send_grant),
      .grant_idx_o(send_pick),
      .valid_o    (send_any)
  );

  assign send_idx = hold_q ? hold_idx_q : snp_qidx_t'(send_pick);
  assign send_bank = line_bank(msg_q[send_idx].addr);
  assign send_direct = direct_q[send_idx];

  assign srsp_valid_o = hold_q || send_any;
  assign send_fire = srsp_valid_o && srsp_ready_i;
  assign snp_done_o = send_fire;

  always_comb begin
    srsp_o.tag = msg_q[send_idx].tag;
    if (send_direct) begin
      srsp_o.op = SrspRspI;
      srsp_o.has_data = 1'b0;
      srsp_o.data = '0;
    end else begin
      srsp_o.op = result_op_q[send_bank];
      srsp_o.has_data = result_has_data_q[send_bank];
      srsp_o.data = result_has_data_q[send_bank] ? result_data_q[send_bank] : '0;
    end
  end

  assign free_mask = send_fire ? entry_mask_t'(1) << send_idx : '0;

  // next state
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      state_d[i]  = state_q[i];
      depend_d[i] = depend_q[i] & ~free_mask;
      retry_d[i]  = (retry_q[i] != '0) ? retry_q[i] - 1'b1 : '0;
    end
    direct_d = direct_q;
    busy_d   = busy_q;
    for (int b = 0; b < Banks; b++) begin
      offer_d[b] = offer_q[b];
      occupant_d[b] = occupant_q[b];
      result_d[b] = result_q[b];
    end

    // response sent
    if (send_fire) begin
      state_d[send_idx] = EntryFree;
      if (!send_direct) begin
        busy_d[send_bank]   = 1'b0;
        result_d[send_bank] = ResultEmpty;
      end
    end

    // table data
    if (read_issue) begin
      result_d[read_bank] = ResultRead;
    end
    if (read_valid_q) begin
      result_d[read_bank_q] = ResultReady;
    end

    // bank offers and results
    for (int b = 0; b < Banks; b++) begin
      if (bank_take_i[b]) begin
        offer_d[b].valid = 1'b0;
      end
      if (bank_result_i[b].valid) begin
        if (bank_result_i[b].reject) begin
          state_d[bank_result_i[b].qidx] = EntryWaiting;
          retry_d[bank_result_i[b].qidx] = RetryDelay;
          busy_d[b] = 1'b0;
        end else begin
          state_d[bank_result_i[b].qidx] = EntryAnswered;
          if (bank_result_i[b].has_data && bank_result_i[b].from_table) begin
            result_d[b] = ResultTable;
          end else begin
            result_d[b] = ResultReady;
          end
        end
      end
    end

    // dispatch of a queued snoop
    if (dispatch_any) begin
      state_d[dispatch_idx] = EntryInBank;
      busy_d[dispatch_bank] = 1'b1;
      occupant_d[dispatch_bank] = snp_qidx_t'(dispatch_idx);
      offer_d[dispatch_bank] = '{
          valid: 1'b1,
          op: msg_q[dispatch_idx].op,
          line: msg_q[dispatch_idx].addr,
          qidx: snp_qidx_t'(dispatch_idx)
      };
    end

    // arrival
    if (alloc) begin
      direct_d[alloc_idx] = new_direct;
      depend_d[alloc_idx] = new_depend;
      retry_d[alloc_idx]  = '0;
      if (new_direct) begin
        state_d[alloc_idx] = EntryAnswered;
      end else if (new_dispatch) begin
        state_d[alloc_idx] = EntryInBank;
      end else begin
        state_d[alloc_idx] = EntryWaiting;
      end
    end
    if (new_dispatch) begin
      busy_d[new_bank] = 1'b1;
      occupant_d[new_bank] = alloc_idx;
      offer_d[new_bank] = '{valid: 1'b1, op: snp_i.op, line: snp_i.addr, qidx: alloc_idx};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        state_q[i] <= EntryFree;
        msg_q[i] <= '0;
        depend_q[i] <= '0;
        retry_q[i] <= '0;
      end
      direct_q <= '0;
      busy_q   <= '0;
      for (int b = 0; b < Banks; b++) begin
        offer_q[b] <= '0;
        occupant_q[b] <= '0;
        result_q[b] <= ResultEmpty;
        result_op_q[b] <= SrspRspI;
        result_table_idx_q[b] <= '0;
      end
      result_has_data_q <= '0;
      read_valid_q <= 1'b0;
      read_bank_q <= '0;
      hold_q <= 1'b0;
      hold_idx_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        state_q[i]  <= state_d[i];
        depend_q[i] <= depend_d[i];
        retry_q[i]  <= retry_d[i];
      end
      if (alloc) begin
        msg_q[alloc_idx] <= snp_i;
      end
      direct_q <= direct_d;
      busy_q   <= busy_d;
      for (int b = 0; b < Banks; b++) begin
        offer_q[b] <= offer_d[b];
        occupant_q[b] <= occupant_d[b];
        result_q[b] <= result_d[b];
        if (bank_result_i[b].valid && !bank_result_i[b].reject) begin
          result_op_q[b] <= bank_result_i[b].op;
          result_has_data_q[b] <= bank_result_i[b].has_data;
          result_table_idx_q[b] <= bank_result_i[b].table_idx;
        end
      end
      read_valid_q <= read_issue;
      read_bank_q <= read_bank;
      hold_q <= srsp_valid_o && !srsp_ready_i;
      hold_idx_q <= send_idx;
    end
  end

  // response data from the data array or the table
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      if (bank_result_i[b].valid && !bank_result_i[b].reject && bank_result_i[b].has_data &&
          !bank_result_i[b].from_table) begin
        result_data_q[b] <= bank_result_i[b].data;
      end else if (read_valid_q && (read_bank_q == bank_t'(b))) begin
        result_data_q[b] <= wbt_rd_data_i;
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_outputs
    assign bank_snp_o[b] = offer_q[b];
  end

  // instance_id_i is not needed because every owner other than the home is
  // answered without a lookup
  logic unused_instance;
  assign unused_instance = ^instance_id_i;

  if (Entries < 1 || Entries > (1 << EntryIdxWidth)) begin : g_bad_depth
    $error("snoop queue depth %0d does not fit the queue index", Entries);
  end

  // arrival and response handshakes
  `CHC_ASSERT(ArrivalHasEntry, snp_valid_i |-> !(&valid_mask))
  `CHC_ASSERT(ArrivalOpLegal, snp_valid_i |-> snp_i.op inside {SnpInv, SnpData, SnpProbe})
  `CHC_ASSERT(ResponseHeld, srsp_valid_o && !srsp_ready_i |=> srsp_valid_o && $stable(srsp_o))
  `CHC_ASSERT(ResponseFromAnswered, srsp_valid_o |-> sendable[send_idx])
  `CHC_ASSERT(DoneWithResponse, snp_done_o == (srsp_valid_o && srsp_ready_i))
  `CHC_ASSERT(DirectIsInvalid, srsp_valid_o && send_direct |-> srsp_o.op == SrspRspI)
  `CHC_ASSERT(ReadOnePending, read_valid_q |-> result_q[read_bank_q] == ResultRead)
  `CHC_ASSERT_KNOWN(ResponseValidKnown, srsp_valid_o)
  `CHC_ASSERT_KNOWN(TableReadKnown, wbt_rd_valid_o)
  `CHC_ASSERT(OneDispatchPerCycle, !(dispatch_any && new_dispatch))
  `CHC_ASSERT(DispatchIndexAgrees, dispatch_any |-> dispatch_grant[dispatch_idx])
  `CHC_ASSERT(SendIndexAgrees, send_any && !hold_q |-> send_grant[send_pick])

  for (genvar i = 0; i < Entries; i++) begin : g_entry_checks
    `CHC_ASSERT(DependOnlyOnLive, (depend_q[i] & ~valid_mask) == '0)
    for (genvar j = 0; j < Entries; j++) begin : g_depend_checks
      `CHC_ASSERT(DependOnSameLine, depend_q[i][j] |-> msg_q[j].addr == msg_q[i].addr)
    end
    `CHC_ASSERT(NoSelfDepend, !depend_q[i][i])
    `CHC_ASSERT(InBankIsOccupant,
                state_q[i] == EntryInBank |-> busy_q[line_bank(
                    msg_q[i].addr
                )] && occupant_q[line_bank(
                    msg_q[i].addr
                )] == snp_qidx_t'(i))
    `CHC_ASSERT(DirectOnlyAnswered, valid_mask[i] && direct_q[i] |-> state_q[i] == EntryAnswered)
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `CHC_ASSERT(TakeOnlyOffered, bank_take_i[b] |-> offer_q[b].valid)
    `CHC_ASSERT(OfferInBank, offer_q[b].valid |-> busy_q[b] && line_bank(offer_q[b].line) == b)
    `CHC_ASSERT(ResultFromOccupant,
                bank_result_i[b].valid |->
                busy_q[b] && !offer_q[b].valid && result_q[b] == ResultEmpty &&
                bank_result_i[b].qidx == occupant_q[b] &&
                state_q[occupant_q[b]] == EntryInBank)
    `CHC_ASSERT(IdleBankEmpty, !busy_q[b] |-> !offer_q[b].valid && result_q[b] == ResultEmpty)
    `CHC_ASSERT(ResultKeepsOccupant,
                result_q[b] != ResultEmpty |-> state_q[occupant_q[b]] == EntryAnswered)
    `CHC_ASSERT_KNOWN(TakeKnown, bank_take_i[b])
    `CHC_ASSERT_KNOWN(ResultValidKnown, bank_result_i[b].valid)
    `CHC_COVER(SnoopRejected, bank_result_i[b].valid && bank_result_i[b].reject)
    `CHC_COVER(AnsweredFromTable,
               bank_result_i[b].valid && bank_result_i[b].has_data && bank_result_i[b].from_table)
  end

  `CHC_COVER(AnsweredWithoutLookup, alloc && new_direct)
  `CHC_COVER(ArrivalStraightToBank, new_dispatch)
  `CHC_COVER(SameLineQueued, alloc && new_depend != '0)
  `CHC_COVER(ResponseHeldForCredit, srsp_valid_o && !srsp_ready_i)
  `CHC_COVER(QueueFull, &valid_mask)

endmodule
