`include "chc_assert.svh"

module chc_mshr_check
  import chc_pkg::*;
#(
    parameter int unsigned Entries = Trackers,
    parameter int unsigned WaitEntries = TableEntries,
    parameter int unsigned IssueBound = 2 * Entries,
    localparam int unsigned WaitIdxWidth = $clog2(WaitEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input search_t     [Banks-1:0] search_i,
    input trk_match_t  [Banks-1:0] match_o,
    input spare_t      [Banks-1:0] spare_o,
    input trk_update_t [Banks-1:0] update_i,

    input fill_offer_t [Banks-1:0] fill_o,
    input logic        [Banks-1:0] fill_take_i,
    input fbuf_rd_t    [Banks-1:0] fbuf_rd_i,
    input data_t                   fbuf_rdata_o,

    input logic [WaitEntries-1:0] wbt_retire_i,

    input logic     req_valid_o,
    input req_msg_t req_o,
    input logic     req_ready_i,
    input logic     rsp_valid_i,
    input rsp_msg_t rsp_i,
    input logic     fdat_valid_i,
    input dat_msg_t fdat_i,

    input logic        hbm_rd_valid_o,
    input hbm_rd_req_t hbm_rd_o,
    input logic        hbm_rd_ready_i,
    input logic        hbm_rdata_valid_i,
    input hbm_rd_rsp_t hbm_rdata_i,
    input logic        hbm_rdata_ready_o,

    input logic                  err_go_o,
    input logic                  err_data_o,
    input logic [TrackerWidth:0] busy_count_o,

    // wait state of the trackers
    input logic [Entries-1:0]                   wait_valid_q,
    input logic [Entries-1:0][WaitIdxWidth-1:0] wait_idx_q
);

  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(IssueBound + 1);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [WaitIdxWidth-1:0] wait_idx_t;

  // reference copy of the trackers, rebuilt from the ports
  logic [Entries-1:0] valid_q, valid_d;
  logic [Entries-1:0] local_q, local_d;
  logic [Entries-1:0] must_own_q, must_own_d;
  logic [Entries-1:0] sent_q, sent_d;
  logic [Entries-1:0] go_q, go_d;
  logic [Entries-1:0] data_q, data_d;
  logic [Entries-1:0] err_q, err_d;
  logic [Entries-1:0] taken_q, taken_d;
  logic [Entries-1:0] waiting_q, waiting_d;
  logic [Entries-1:0] fill_known_q, fill_known_d;
  logic [Entries-1:0] low_bit_q, low_bit_d;
  logic [Entries-1:0] high_bit_q, high_bit_d;
  logic [Entries-1:0][ListCountWidth-1:0] count_q, count_d;
  line_t [Entries-1:0] line_q, line_d;
  way_t [Entries-1:0] way_q, way_d;
  wait_idx_t [Entries-1:0] wait_entry_q, wait_entry_d;

  logic [Entries-1:0] alloc;
  logic [Entries-1:0] append;
  logic [Entries-1:0] retire;
  logic [Entries-1:0] reown;
  logic [Entries-1:0] req_sent;
  logic [Entries-1:0] hbm_sent;
  logic [Entries-1:0] go_in;
  logic [Entries-1:0] data_in;
  logic [Entries-1:0] hbm_in;
  logic [Entries-1:0] fill_taken;
  logic [Entries-1:0] ready_to_issue;

  function automatic logic names(logic [TrackerWidth-1:0] tag, int unsigned entry);
    return 32'(tag) == entry;
  endfunction

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      alloc[t] = 1'b0;
      append[t] = 1'b0;
      retire[t] = 1'b0;
      reown[t] = 1'b0;
      fill_taken[t] = 1'b0;
      for (int unsigned b = 0; b < Banks; b++) begin
        alloc[t] |= (update_i[b].cmd == TrkAlloc) && spare_o[b].valid && names(spare_o[b].idx, t);
        append[t] |= (update_i[b].cmd == TrkAppend) && names(update_i[b].idx, t);
        retire[t] |= (update_i[b].cmd == TrkFillRetire) && names(update_i[b].idx, t);
        reown[t] |= (update_i[b].cmd == TrkFillReown) && names(update_i[b].idx, t);
        fill_taken[t] |= fill_take_i[b] && fill_o[b].valid && names(fill_o[b].idx, t);
      end
      req_sent[t] = req_valid_o && req_ready_i && names(req_o.tag, t);
      hbm_sent[t] = hbm_rd_valid_o && hbm_rd_ready_i && names(hbm_rd_o.id, t);
      go_in[t] = rsp_valid_i && (rsp_i.op inside {RspGo, RspGoErr}) && names(rsp_i.tag, t) &&
          valid_q[t] && sent_q[t] && !local_q[t] && !go_q[t];
      data_in[t] = fdat_valid_i && names(fdat_i.tag, t) && valid_q[t] && sent_q[t] && !local_q[t] &&
          !data_q[t] && !(go_q[t] && err_q[t]);
      hbm_in[t] = hbm_rdata_valid_i && hbm_rdata_ready_o && names(hbm_rdata_i.id, t) &&
          valid_q[t] && sent_q[t] && local_q[t] && !go_q[t];
      ready_to_issue[t] = valid_q[t] && !waiting_q[t] && !sent_q[t];
    end
  end

  always_comb begin
    valid_d = (valid_q & ~retire) | alloc;
    sent_d = (sent_q | req_sent | hbm_sent) & ~reown & ~alloc;
    go_d = (go_q | go_in | hbm_in) & ~reown & ~alloc;
    data_d = (data_q | data_in | hbm_in) & ~reown & ~alloc;
    taken_d = (taken_q | fill_taken) & ~reown & ~retire & ~alloc;
    waiting_d = waiting_q;
    must_own_d = must_own_q | reown;
    err_d = err_q;
    count_d = count_q;
    local_d = local_q;
    line_d = line_q;
    way_d = way_q;
    wait_entry_d = wait_entry_q;
    fill_known_d = fill_known_q;
    low_bit_d = low_bit_q;
    high_bit_d = high_bit_q;

    for (int unsigned t = 0; t < Entries; t++) begin
      if (waiting_q[t] && wbt_retire_i[wait_entry_q[t]]) begin
        waiting_d[t] = 1'b0;
      end
      if (go_in[t]) begin
        err_d[t] = rsp_i.op == RspGoErr;
      end
      if (hbm_in[t]) begin
        err_d[t] = hbm_rdata_i.err;
      end
      if (data_in[t] || hbm_in[t]) begin
        fill_known_d[t] = 1'b1;
        low_bit_d[t] = fdat_valid_i ? fdat_i.data[0] : hbm_rdata_i.data[0];
        high_bit_d[t] = fdat_valid_i ? fdat_i.data[DataWidth-1] : hbm_rdata_i.data[DataWidth-1];
      end
    end

    for (int unsigned b = 0; b < Banks; b++) begin
      if (update_i[b].cmd == TrkAppend) begin
        count_d[idx_t'(update_i[b].idx)] = count_q[idx_t'(update_i[b].idx)] + 1'b1;
      end
      if ((update_i[b].cmd == TrkAlloc) && spare_o[b].valid) begin
        local_d[idx_t'(spare_o[b].idx)] = update_i[b].local_line;
        must_own_d[idx_t'(spare_o[b].idx)] = update_i[b].rd_own;
        err_d[idx_t'(spare_o[b].idx)] = 1'b0;
        count_d[idx_t'(spare_o[b].idx)] = ListCountWidth'(1);
        line_d[idx_t'(spare_o[b].idx)] = update_i[b].line;
        way_d[idx_t'(spare_o[b].idx)] = update_i[b].way;
        fill_known_d[idx_t'(spare_o[b].idx)] = 1'b0;
        wait_entry_d[idx_t'(spare_o[b].idx)] = wait_idx_t'(update_i[b].wait_idx);
        // an entry that retires in the cycle of the search no longer holds the line
        waiting_d[idx_t'(spare_o[b].idx)] = update_i[b].wait_valid &&
            !wbt_retire_i[wait_idx_t'(update_i[b].wait_idx)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sent_q <= '0;
      go_q <= '0;
      data_q <= '0;
      taken_q <= '0;
      waiting_q <= '0;
      fill_known_q <= '0;
    end else begin
      valid_q <= valid_d;
      sent_q <= sent_d;
      go_q <= go_d;
      data_q <= data_d;
      taken_q <= taken_d;
      waiting_q <= waiting_d;
      fill_known_q <= fill_known_d;
    end
  end

  always_ff @(posedge clk_i) begin
    local_q <= local_d;
    must_own_q <= must_own_d;
    err_q <= err_d;
    count_q <= count_d;
    line_q <= line_d;
    way_q <= way_d;
    wait_entry_q <= wait_entry_d;
    low_bit_q <= low_bit_d;
    high_bit_q <= high_bit_d;
  end

  // allocation from the spares
  logic [Banks-1:0] alloc_ok;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      alloc_ok[b] = (update_i[b].cmd != TrkAlloc) ||
          (spare_o[b].valid && (32'(spare_o[b].idx) < Entries) && !valid_q[idx_t'(spare_o[b].idx)]);
      for (int unsigned c = 0; c < b; c++) begin
        if ((update_i[b].cmd == TrkAlloc) && (update_i[c].cmd == TrkAlloc) &&
            (spare_o[b].idx == spare_o[c].idx)) begin
          alloc_ok[b] = 1'b0;
        end
      end
    end
  end

  `CHC_ASSERT(AllocNamesFreeTracker, alloc_ok == '1)
  `CHC_PROVE(ProveAllocNamesFreeTracker, alloc_ok == '1)

  // searches
  logic [Banks-1:0][Entries-1:0] model_hits;
  logic [Banks-1:0] search_ok;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned t = 0; t < Entries; t++) begin
        model_hits[b][t] = valid_q[t] && (line_q[t] == search_i[b].line);
      end
      search_ok[b] = !search_i[b].valid || ((match_o[b].hit == (model_hits[b] != '0)) &&
          (!match_o[b].hit || (model_hits[b][idx_t'(match_o[b].idx)] &&
          (match_o[b].count == count_q[idx_t'(match_o[b].idx)]) &&
          (32'(match_o[b].count) <= ListDepth) &&
          (match_o[b].go == go_q[idx_t'(match_o[b].idx)]) &&
          (match_o[b].data == data_q[idx_t'(match_o[b].idx)]))));
    end
  end

  `CHC_ASSERT(SearchMatchesModel, search_ok == '1)
  `CHC_PROVE(ProveSearchMatchesModel, search_ok == '1)

  // waits on the ordering table
  logic [Entries-1:0] wait_ok;

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      wait_ok[t] = (wait_valid_q[t] == waiting_q[t]) &&
          (!waiting_q[t] || (wait_idx_q[t] == wait_entry_q[t]));
    end
  end

  `CHC_ASSERT(WaitMatchesModel, wait_ok == '1)
  `CHC_PROVE(ProveWaitMatchesModel, wait_ok == '1)

  // request issue, once per round
  logic req_ok;
  logic hbm_ok;
  idx_t req_idx;
  idx_t hbm_idx;

  assign req_idx = idx_t'(req_o.tag);
  assign hbm_idx = idx_t'(hbm_rd_o.id);

  always_comb begin
    req_ok = (32'(req_o.tag) < Entries) && ready_to_issue[req_idx] && !local_q[req_idx] &&
        (req_o.addr == line_q[req_idx]) && (req_o.op inside {ReqRdShared, ReqRdOwn}) &&
        (!must_own_q[req_idx] || (req_o.op == ReqRdOwn));
    hbm_ok = (32'(hbm_rd_o.id) < Entries) && ready_to_issue[hbm_idx] && local_q[hbm_idx] &&
        (hbm_rd_o.line == line_q[hbm_idx]);
  end

  `CHC_ASSERT(ReqNamesReadyTracker, !req_valid_o || req_ok)
  `CHC_PROVE(ProveReqNamesReadyTracker, !req_valid_o || req_ok)
  `CHC_ASSERT(HbmReadNamesReadyTracker, !hbm_rd_valid_o || hbm_ok)
  `CHC_PROVE(ProveHbmReadNamesReadyTracker, !hbm_rd_valid_o || hbm_ok)

  // responses that a tracker expects are taken
  logic go_expected_q;
  logic data_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_expected_q   <= 1'b0;
      data_expected_q <= 1'b0;
    end else begin
      go_expected_q   <= go_in != '0;
      data_expected_q <= data_in != '0;
    end
  end

  `CHC_ASSERT(ExpectedResponsesTaken,
              !(go_expected_q && err_go_o) && !(data_expected_q && err_data_o))
  `CHC_PROVE(ProveExpectedResponsesTaken,
             !(go_expected_q && err_go_o) && !(data_expected_q && err_data_o))
  `CHC_ASSERT(HbmDataTaken, !hbm_rdata_valid_i || !hbm_rdata_ready_o || (hbm_in != '0))
  `CHC_PROVE(ProveHbmDataTaken, !hbm_rdata_valid_i || !hbm_rdata_ready_o || (hbm_in != '0))

  // fill offers
  logic [Banks-1:0] offer_valid;
  logic [Banks-1:0] offer_ok;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      offer_valid[b] = fill_o[b].valid;
      offer_ok[b] = !fill_o[b].valid || ((32'(fill_o[b].idx) < Entries) &&
          valid_q[idx_t'(fill_o[b].idx)] && go_q[idx_t'(fill_o[b].idx)] &&
          (data_q[idx_t'(fill_o[b].idx)] || err_q[idx_t'(fill_o[b].idx)]) &&
          !taken_q[idx_t'(fill_o[b].idx)] && (fill_o[b].line == line_q[idx_t'(fill_o[b].idx)]) &&
          (fill_o[b].way == way_q[idx_t'(fill_o[b].idx)]) && (line_bank(fill_o[b].line) ==
          bank_t'(b)));
    end
  end

  `CHC_ASSERT(SingleFillOffer, (offer_valid & (offer_valid - 1'b1)) == '0)
  `CHC_PROVE(ProveSingleFillOffer, (offer_valid & (offer_valid - 1'b1)) == '0)
  `CHC_ASSERT(FillOfferReady, offer_ok == '1)
  `CHC_PROVE(ProveFillOfferReady, offer_ok == '1)

  // fill buffer reads and their data
  logic [Banks-1:0] read_valid;
  logic read_q;
  logic read_known_q;
  logic read_low_q;
  logic read_high_q;
  idx_t read_idx;

  always_comb begin
    read_idx = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      read_valid[b] = fbuf_rd_i[b].valid;
      if (fbuf_rd_i[b].valid) begin
        read_idx = idx_t'(fbuf_rd_i[b].idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_valid != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    read_known_q <= fill_known_q[read_idx];
    read_low_q   <= low_bit_q[read_idx];
    read_high_q  <= high_bit_q[read_idx];
  end

  `CHC_ASSERT(OneFbufRead, (read_valid & (read_valid - 1'b1)) == '0)
  `CHC_PROVE(ProveOneFbufRead, (read_valid & (read_valid - 1'b1)) == '0)
  `CHC_ASSERT(
      FbufReadData,
      !read_q || !read_known_q || ((fbuf_rdata_o[0] == read_low_q) && (fbuf_rdata_o[DataWidth-1] == read_high_q)))
  `CHC_PROVE(
      ProveFbufReadData,
      !read_q || !read_known_q || ((fbuf_rdata_o[0] == read_low_q) && (fbuf_rdata_o[DataWidth-1] == read_high_q)))

  `CHC_ASSERT(BusyCountMatchesModel, 32'(busy_count_o) == 32'($countones(valid_q)))
  `CHC_PROVE(ProveBusyCountMatchesModel, 32'(busy_count_o) == 32'($countones(valid_q)))

  // progress: a tracker free to issue leaves within IssueBound cycles while its
  // own channel stays ready
  logic [Entries-1:0][CountWidth-1:0] wait_run_q;
  logic [Entries-1:0] issue_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_run_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Entries; t++) begin
        if (!ready_to_issue[t] || req_sent[t] || hbm_sent[t] ||
            !(local_q[t] ? hbm_rd_ready_i : req_ready_i)) begin
          wait_run_q[t] <= '0;
        end else if (32'(wait_run_q[t]) < IssueBound) begin
          wait_run_q[t] <= wait_run_q[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      issue_ok[t] = !ready_to_issue[t] || (32'(wait_run_q[t]) < IssueBound);
    end
  end

  `CHC_ASSERT(IssueProgressBound, issue_ok == '1)
  `CHC_PROVE(ProveIssueProgressBound, issue_ok == '1)

endmodule
