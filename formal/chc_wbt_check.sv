`include "chc_assert.svh"

module chc_wbt_check
  import chc_pkg::*;
#(
    parameter int unsigned Entries = TableEntries,
    parameter int unsigned DrainBound = Banks,
    parameter int unsigned IssueBound = 3 * Entries
) (
    input logic clk_i,
    input logic rst_ni,

    input search_t     [Banks-1:0] search_i,
    input wbt_match_t  [Banks-1:0] match_o,
    input spare_t      [Banks-1:0] spare_o,
    input wbt_update_t [Banks-1:0] update_i,

    input victim_t [Banks-1:0] victim_i,
    input logic    [Banks-1:0] victim_busy_o,

    input logic [Entries-1:0] retire_o,

    input logic snp_rd_valid_i,

    input logic     req_valid_o,
    input req_msg_t req_o,
    input dat_msg_t edat_o,
    input logic     req_ready_i,
    input logic     wback_valid_i,
    input wbt_idx_t wback_idx_i,

    input logic        hbm_wr_valid_o,
    input hbm_wr_req_t hbm_wr_o,
    input logic        hbm_wr_ready_i,
    input logic        hbm_wr_done_valid_i,
    input hbm_wr_rsp_t hbm_wr_done_i,

    input logic [TableWidth:0] busy_count_o
);

  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(IssueBound + 1);

  typedef logic [IdxWidth-1:0] idx_t;

  // reference copy of the table, rebuilt from the ports
  logic [Entries-1:0] valid_q, valid_d;
  logic [Entries-1:0] sent_q, sent_d;
  logic [Entries-1:0] victim_in_q, victim_in_d;
  logic [Entries-1:0] low_bit_q, low_bit_d;
  logic [Entries-1:0] high_bit_q, high_bit_d;
  line_t [Entries-1:0] line_q, line_d;
  evict_kind_e [Entries-1:0] kind_q, kind_d;

  logic [Entries-1:0] alloc;
  logic [Entries-1:0] req_sent;
  logic [Entries-1:0] hbm_sent;
  logic [Entries-1:0] wback_for;
  logic [Entries-1:0] hbm_done_for;
  logic [Entries-1:0] can_issue;
  logic [Banks-1:0][Entries-1:0] model_hits;

  function automatic logic names(logic [TableWidth-1:0] tag, int unsigned entry);
    return 32'(tag) == entry;
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      alloc[e] = 1'b0;
      for (int unsigned b = 0; b < Banks; b++) begin
        alloc[e] |= update_i[b].alloc && spare_o[b].valid && names(spare_o[b].idx, e);
      end
      req_sent[e] = req_valid_o && req_ready_i && names(req_o.tag, e);
      hbm_sent[e] = hbm_wr_valid_o && hbm_wr_ready_i && names(hbm_wr_o.id, e);
      wback_for[e] = wback_valid_i && names(wback_idx_i, e);
      hbm_done_for[e] = hbm_wr_done_valid_i && names(hbm_wr_done_i.id, e);
      can_issue[e] = valid_q[e] && !sent_q[e] && ((kind_q[e] == EvictClean) || victim_in_q[e]);
    end
  end

  always_comb begin
    valid_d = (valid_q & ~retire_o) | alloc;
    sent_d = (sent_q | req_sent | hbm_sent) & ~alloc;
    victim_in_d = victim_in_q & ~alloc;
    low_bit_d = low_bit_q;
    high_bit_d = high_bit_q;
    line_d = line_q;
    kind_d = kind_q;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (update_i[b].alloc && spare_o[b].valid) begin
        line_d[idx_t'(spare_o[b].idx)] = update_i[b].line;
        kind_d[idx_t'(spare_o[b].idx)] = update_i[b].kind;
      end
      if (victim_i[b].valid) begin
        victim_in_d[idx_t'(victim_i[b].idx)] = 1'b1;
        low_bit_d[idx_t'(victim_i[b].idx)]   = victim_i[b].data[0];
        high_bit_d[idx_t'(victim_i[b].idx)]  = victim_i[b].data[DataWidth-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sent_q <= '0;
      victim_in_q <= '0;
    end else begin
      valid_q <= valid_d;
      sent_q <= sent_d;
      victim_in_q <= victim_in_d;
    end
  end

  always_ff @(posedge clk_i) begin
    low_bit_q <= low_bit_d;
    high_bit_q <= high_bit_d;
    line_q <= line_d;
    kind_q <= kind_d;
  end

  // allocation
  logic [Banks-1:0] alloc_ok;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      alloc_ok[b] = !update_i[b].alloc ||
          (spare_o[b].valid && (32'(spare_o[b].idx) < Entries) && !valid_q[idx_t'(spare_o[b].idx)]);
      for (int unsigned c = 0; c < b; c++) begin
        if (update_i[b].alloc && update_i[c].alloc && (spare_o[b].idx == spare_o[c].idx)) begin
          alloc_ok[b] = 1'b0;
        end
      end
    end
  end

  `CHC_ASSERT(AllocNamesFreeEntry, alloc_ok == '1)
  `CHC_PROVE(ProveAllocNamesFreeEntry, alloc_ok == '1)

  // searches
  logic [Banks-1:0] search_ok;
  logic [Banks-1:0] search_live;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        model_hits[b][e] = valid_q[e] && !retire_o[e] && (line_q[e] == search_i[b].line);
      end
      search_ok[b] = !search_i[b].valid || ((match_o[b].hit == (model_hits[b] != '0)) &&
          (!match_o[b].hit || (model_hits[b][idx_t'(match_o[b].idx)] &&
          (match_o[b].kind == kind_q[idx_t'(match_o[b].idx)]))));
      search_live[b] = !match_o[b].hit || !retire_o[idx_t'(match_o[b].idx)];
    end
  end

  `CHC_ASSERT(SearchMatchesModel, search_ok == '1)
  `CHC_PROVE(ProveSearchMatchesModel, search_ok == '1)
  `CHC_ASSERT(SearchSkipsRetiring, search_live == '1)
  `CHC_PROVE(ProveSearchSkipsRetiring, search_live == '1)

  // issue
  logic req_ok;
  logic hbm_ok;
  idx_t req_idx;
  idx_t hbm_idx;

  assign req_idx = idx_t'(req_o.tag);
  assign hbm_idx = idx_t'(hbm_wr_o.id);

  always_comb begin
    req_ok = (32'(req_o.tag) < Entries) && valid_q[req_idx] && !sent_q[req_idx] &&
        (req_o.addr == line_q[req_idx]) && (kind_q[req_idx] != EvictHbm) &&
        ((req_o.op == ReqDirtyEvict) == (kind_q[req_idx] == EvictDirty)) &&
        (req_o.op inside {ReqDirtyEvict, ReqCleanEvict});
    if (req_o.op == ReqDirtyEvict) begin
      req_ok &= victim_in_q[req_idx] && (edat_o.tag == req_o.tag) &&
          (edat_o.data[0] == low_bit_q[req_idx]) &&
          (edat_o.data[DataWidth-1] == high_bit_q[req_idx]);
    end
    hbm_ok = (32'(hbm_wr_o.id) < Entries) && valid_q[hbm_idx] && !sent_q[hbm_idx] &&
        (hbm_wr_o.line == line_q[hbm_idx]) && (kind_q[hbm_idx] == EvictHbm) &&
        victim_in_q[hbm_idx] && (hbm_wr_o.data[0] == low_bit_q[hbm_idx]) &&
        (hbm_wr_o.data[DataWidth-1] == high_bit_q[hbm_idx]);
  end

  `CHC_ASSERT(ReqNamesUnsentEntry, !req_valid_o || req_ok)
  `CHC_PROVE(ProveReqNamesUnsentEntry, !req_valid_o || req_ok)
  `CHC_ASSERT(HbmWriteNamesUnsentEntry, !hbm_wr_valid_o || hbm_ok)
  `CHC_PROVE(ProveHbmWriteNamesUnsentEntry, !hbm_wr_valid_o || hbm_ok)

  // retirement
  logic [Entries-1:0] retire_due;
  logic [Entries-1:0] retire_expected;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      retire_due[e] = valid_q[e] && sent_q[e] &&
          ((wback_for[e] && (kind_q[e] != EvictHbm)) || (hbm_done_for[e] && (kind_q[e] == EvictHbm)));
    end
  end

  assign retire_expected = retire_due ^ retire_o;

  `CHC_ASSERT(RetireOnAck, retire_expected == '0)
  `CHC_PROVE(ProveRetireOnAck, retire_expected == '0)
  `CHC_ASSERT(BusyCountMatchesModel, 32'(busy_count_o) == 32'($countones(valid_q)))
  `CHC_PROVE(ProveBusyCountMatchesModel, 32'(busy_count_o) == 32'($countones(valid_q)))

  // progress: a loaded victim register drains within one round of the banks,
  // and an entry that can issue leaves within IssueBound cycles while its own
  // channel stays ready and no snoop reads the table
  logic [Banks-1:0][2:0] busy_run_q;
  logic [Entries-1:0][CountWidth-1:0] wait_run_q;
  logic [Entries-1:0] channel_open;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      channel_open[e] = !snp_rd_valid_i && ((kind_q[e] == EvictHbm) ? hbm_wr_ready_i : req_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_run_q <= '0;
      wait_run_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (victim_i[b].valid || !victim_busy_o[b]) begin
          busy_run_q[b] <= '0;
        end else if (busy_run_q[b] != '1) begin
          busy_run_q[b] <= busy_run_q[b] + 1'b1;
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (!can_issue[e] || req_sent[e] || hbm_sent[e] || !channel_open[e]) begin
          wait_run_q[e] <= '0;
        end else if (32'(wait_run_q[e]) < IssueBound) begin
          wait_run_q[e] <= wait_run_q[e] + 1'b1;
        end
      end
    end
  end

  logic [  Banks-1:0] drain_ok;
  logic [Entries-1:0] issue_ok;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      drain_ok[b] = !victim_busy_o[b] || (32'(busy_run_q[b]) < DrainBound);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      issue_ok[e] = !can_issue[e] || (32'(wait_run_q[e]) < IssueBound);
    end
  end

  `CHC_ASSERT(VictimDrainBound, drain_ok == '1)
  `CHC_PROVE(ProveVictimDrainBound, drain_ok == '1)
  `CHC_ASSERT(IssueProgressBound, issue_ok == '1)
  `CHC_PROVE(ProveIssueProgressBound, issue_ok == '1)

endmodule
