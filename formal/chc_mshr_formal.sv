`include "chc_assert.svh"

module chc_mshr_formal
  import chc_pkg::*;
#(
    parameter int unsigned IssueBound = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input search_t     [Banks-1:0] search_i,
    input trk_update_t [Banks-1:0] update_i,
    input logic        [Banks-1:0] fill_take_i,
    input logic                    req_ready_i,
    input logic                    rsp_valid_i,
    input rsp_msg_t                rsp_i,
    input logic                    fdat_valid_i,
    input dat_msg_t                fdat_i,
    input logic                    hbm_rd_ready_i,
    input logic                    hbm_rdata_valid_i,
    input hbm_rd_rsp_t             hbm_rdata_i,
    input region_addr_t            blk_region_i,

    // ordering table activity
    input logic                     table_alloc_i,
    input logic  [  TableWidth-1:0] table_alloc_idx_i,
    input line_t                    table_alloc_line_i,
    input logic  [TableEntries-1:0] table_retire_i
);

  localparam int unsigned Entries = 8;
  localparam int unsigned WaitEntries = 8;
  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned WaitIdxWidth = $clog2(WaitEntries);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [WaitIdxWidth-1:0] wait_idx_t;

  trk_match_t [Banks-1:0] match_o;
  spare_t [Banks-1:0] spare_o;
  fill_offer_t [Banks-1:0] fill_o;
  fbuf_rd_t [Banks-1:0] fbuf_rd_i;
  data_t fbuf_rdata_o;
  logic [WaitEntries-1:0] wbt_retire_i;
  logic req_valid_o;
  req_msg_t req_o;
  logic hbm_rd_valid_o;
  hbm_rd_req_t hbm_rd_o;
  logic hbm_rdata_ready_o;
  logic blk_busy_o;
  logic err_go_o;
  logic err_data_o;
  logic [TrackerWidth:0] busy_count_o;

  assign wbt_retire_i = table_retire_i[WaitEntries-1:0];

  chc_mshr #(
      .Entries    (Entries),
      .WaitEntries(WaitEntries)
  ) u_mshr (
      .clk_i,
      .rst_ni,
      .search_i,
      .match_o,
      .spare_o,
      .update_i,
      .fill_o,
      .fill_take_i,
      .fbuf_rd_i,
      .fbuf_rdata_o,
      .wbt_retire_i,
      .req_valid_o,
      .req_o,
      .req_ready_i,
      .rsp_valid_i,
      .rsp_i,
      .fdat_valid_i,
      .fdat_i,
      .hbm_rd_valid_o,
      .hbm_rd_o,
      .hbm_rd_ready_i,
      .hbm_rdata_valid_i,
      .hbm_rdata_i,
      .hbm_rdata_ready_o,
      .blk_region_i,
      .blk_busy_o,
      .err_go_o,
      .err_data_o,
      .busy_count_o
  );

  chc_mshr_check #(
      .Entries    (Entries),
      .WaitEntries(WaitEntries),
      .IssueBound (IssueBound)
  ) u_check (
      .clk_i,
      .rst_ni,
      .search_i,
      .match_o,
      .spare_o,
      .update_i,
      .fill_o,
      .fill_take_i,
      .fbuf_rd_i,
      .fbuf_rdata_o,
      .wbt_retire_i,
      .req_valid_o,
      .req_o,
      .req_ready_i,
      .rsp_valid_i,
      .rsp_i,
      .fdat_valid_i,
      .fdat_i,
      .hbm_rd_valid_o,
      .hbm_rd_o,
      .hbm_rd_ready_i,
      .hbm_rdata_valid_i,
      .hbm_rdata_i,
      .hbm_rdata_ready_o,
      .err_go_o,
      .err_data_o,
      .busy_count_o,
      .wait_valid_q(u_mshr.wait_valid_q),
      .wait_idx_q  (u_mshr.wait_idx_q)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // banks: a fill taken in S0 updates its tracker in S2 and reads the fill
  // buffer in S3
  fill_offer_t [Banks-1:0] fill_s1_q;
  fill_offer_t [Banks-1:0] fill_s2_q;
  fill_offer_t [Banks-1:0] fill_s3_q;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      fbuf_rd_i[b] = '{valid: fill_s3_q[b].valid, idx: fill_s3_q[b].idx};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_s1_q <= '0;
      fill_s2_q <= '0;
      fill_s3_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        fill_s1_q[b] <= fill_o[b];
        fill_s1_q[b].valid <= fill_o[b].valid && fill_take_i[b];
      end
      fill_s2_q <= fill_s1_q;
      fill_s3_q <= fill_s2_q;
    end
  end

  // ordering table: entries with their lines
  logic  [WaitEntries-1:0] table_valid_q;
  line_t [WaitEntries-1:0] table_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
    end else begin
      table_valid_q <= table_valid_q & ~wbt_retire_i;
      if (table_alloc_i) begin
        table_valid_q[wait_idx_t'(table_alloc_idx_i)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_alloc_i) begin
      table_line_q[wait_idx_t'(table_alloc_idx_i)] <= table_alloc_line_i;
    end
  end

  // home: one request per tracker and round, answered by GO and data or by GO_ERR
  logic [Entries-1:0] home_req_q;
  logic [Entries-1:0] home_go_q;
  logic [Entries-1:0] home_data_q;
  logic [Entries-1:0] home_err_q;
  logic [Entries-1:0] hbm_pending_q;

  logic [Entries-1:0] home_go;
  logic [Entries-1:0] home_data;
  logic [Entries-1:0] home_err;

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      logic rsp_here;
      rsp_here = rsp_valid_i && (32'(rsp_i.tag) == t) && home_req_q[t];
      home_go[t] = home_go_q[t] || rsp_here;
      home_data[t] = home_data_q[t] || (fdat_valid_i && (32'(fdat_i.tag) == t) && home_req_q[t]);
      home_err[t] = home_err_q[t] || (rsp_here && (rsp_i.op == RspGoErr));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_req_q <= '0;
      home_go_q <= '0;
      home_data_q <= '0;
      home_err_q <= '0;
      hbm_pending_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Entries; t++) begin
        if (req_valid_o && req_ready_i && (32'(req_o.tag) == t)) begin
          home_req_q[t]  <= 1'b1;
          home_go_q[t]   <= 1'b0;
          home_data_q[t] <= 1'b0;
          home_err_q[t]  <= 1'b0;
        end else if (home_go[t] && (home_data[t] || home_err[t])) begin
          home_req_q[t]  <= 1'b0;
          home_go_q[t]   <= 1'b0;
          home_data_q[t] <= 1'b0;
          home_err_q[t]  <= 1'b0;
        end else begin
          home_go_q[t]   <= home_go[t];
          home_data_q[t] <= home_data[t];
          home_err_q[t]  <= home_err[t];
        end
        if (hbm_rd_valid_o && hbm_rd_ready_i && (32'(hbm_rd_o.id) == t)) begin
          hbm_pending_q[t] <= 1'b1;
        end else if (hbm_rdata_valid_i && hbm_rdata_ready_o && (32'(hbm_rdata_i.id) == t)) begin
          hbm_pending_q[t] <= 1'b0;
        end
      end
    end
  end

  // lines of live trackers, for the table
  logic  [Entries-1:0] tracker_valid;
  line_t [Entries-1:0] tracker_line;

  assign tracker_valid = u_check.valid_q;
  assign tracker_line  = u_check.line_q;

  // neighbours
  always_comb begin
    assume (rst_ni == started_q);

    for (int unsigned b = 0; b < Banks; b++) begin
      if (search_i[b].valid) begin
        assume (line_bank(search_i[b].line) == bank_t'(b));
      end
      if (fill_take_i[b]) begin
        assume (fill_o[b].valid);
      end

      if (fill_s2_q[b].valid) begin
        // the fill's own S2: it finds its tracker and retires it, or sends
        // RdOwn again after a shared grant with merged bytes
        assume (search_i[b].valid && (search_i[b].line == fill_s2_q[b].line));
        assume (update_i[b].idx == fill_s2_q[b].idx);
        if ((match_o[b].grant == GrantS) && !match_o[b].err && (match_o[b].mask != '0)) begin
          assume (update_i[b].cmd == TrkFillReown);
        end else begin
          assume (update_i[b].cmd == TrkFillRetire);
        end
      end else begin
        assume (update_i[b].cmd inside {TrkNone, TrkAlloc, TrkAppend});
      end

      if (update_i[b].cmd == TrkAlloc) begin
        assume (search_i[b].valid && (search_i[b].line == update_i[b].line));
        assume (!match_o[b].hit && spare_o[b].valid && (update_i[b].idx == spare_o[b].idx));
        assume (update_i[b].rd_own == update_i[b].req.write);
        assume (!update_i[b].req.write || (update_i[b].strb != '0));
        assume (32'(update_i[b].wait_idx) < WaitEntries);

        // a miss on a line in the table waits for that entry. An entry that
        // retires in this cycle may or may not be named.
        for (int unsigned e = 0; e < WaitEntries; e++) begin
          if (table_valid_q[e] && (table_line_q[e] == update_i[b].line)) begin
            if (!wbt_retire_i[e]) begin
              assume (update_i[b].wait_valid && (32'(update_i[b].wait_idx) == e));
            end else if (update_i[b].wait_valid) begin
              assume (32'(update_i[b].wait_idx) == e);
            end
          end
        end
        if (update_i[b].wait_valid) begin
          assume (table_valid_q[wait_idx_t'(update_i[b].wait_idx)] &&
                  (table_line_q[wait_idx_t'(update_i[b].wait_idx)] == update_i[b].line));
        end
      end

      if (update_i[b].cmd == TrkAppend) begin
        assume (search_i[b].valid && match_o[b].hit && (update_i[b].idx == match_o[b].idx));
        assume (32'(match_o[b].count) < ListDepth);
        assume (!update_i[b].req.write || (update_i[b].strb != '0));
      end
    end

    // the table allocates a free entry for a line that no tracker holds and
    // that it does not hold itself
    assume ((wbt_retire_i & ~table_valid_q) == '0);
    if (table_alloc_i) begin
      assume (32'(table_alloc_idx_i) < WaitEntries);
      assume (!table_valid_q[wait_idx_t'(table_alloc_idx_i)]);
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        assume (!(table_valid_q[e] && !wbt_retire_i[e] && (table_line_q[e] == table_alloc_line_i)));
      end
      for (int unsigned t = 0; t < Entries; t++) begin
        assume (!(tracker_valid[t] && (tracker_line[t] == table_alloc_line_i)));
      end
      for (int unsigned b = 0; b < Banks; b++) begin
        assume (!((update_i[b].cmd == TrkAlloc) && (update_i[b].line == table_alloc_line_i)));
      end
    end

    // the home answers only requests it holds, and sends a GO or data beat
    // for a free tracker only as a stray message
    if (rsp_valid_i) begin
      assume (rsp_i.op inside {RspGo, RspGoErr});
      if ((32'(rsp_i.tag) < Entries) && tracker_valid[idx_t'(rsp_i.tag)]) begin
        assume (home_req_q[idx_t'(rsp_i.tag)] && !home_go_q[idx_t'(rsp_i.tag)]);
        assume ((rsp_i.op == RspGo) || !home_data_q[idx_t'(rsp_i.tag)]);
      end
    end
    if (fdat_valid_i) begin
      if ((32'(fdat_i.tag) < Entries) && tracker_valid[idx_t'(fdat_i.tag)]) begin
        assume (home_req_q[idx_t'(fdat_i.tag)] && !home_data_q[idx_t'(fdat_i.tag)]);
        assume (!home_err_q[idx_t'(fdat_i.tag)]);
      end
    end

    if (hbm_rdata_valid_i) begin
      assume ((32'(hbm_rdata_i.id) < Entries) && hbm_pending_q[idx_t'(hbm_rdata_i.id)]);
    end
  end

  // a waiting tracker names a live table entry that holds its line, a tracker
  // whose line is in the table waits on that entry, and no request leaves
  // while its line is in the table
  logic [Entries-1:0] wait_live;
  logic [Entries-1:0] wait_kept;
  logic req_clear;
  logic hbm_clear;

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      wait_live[t] = !u_mshr.wait_valid_q[t] ||
          (table_valid_q[u_mshr.wait_idx_q[t]] &&
          (table_line_q[u_mshr.wait_idx_q[t]] == u_mshr.line_q[t]));
      wait_kept[t] = 1'b1;
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        if (u_mshr.valid_q[t] && table_valid_q[e] && (table_line_q[e] == u_mshr.line_q[t])) begin
          wait_kept[t] &= u_mshr.wait_valid_q[t] && (32'(u_mshr.wait_idx_q[t]) == e);
        end
      end
    end
    req_clear = 1'b1;
    hbm_clear = 1'b1;
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      req_clear &= !(req_valid_o && table_valid_q[e] && (table_line_q[e] == req_o.addr));
      hbm_clear &= !(hbm_rd_valid_o && table_valid_q[e] && (table_line_q[e] == hbm_rd_o.line));
    end
  end

  `CHC_ASSERT(WaitOnLiveEntry, wait_live == '1)
  `CHC_PROVE(ProveWaitOnLiveEntry, wait_live == '1)
  `CHC_ASSERT(WaitWhileInTable, wait_kept == '1)
  `CHC_PROVE(ProveWaitWhileInTable, wait_kept == '1)
  // the same two properties for one tracker and one entry, chosen freely at
  // the start and then held, which the solvers prove far faster than the
  // whole array. Proved for any choice, they prove the array forms above.
  idx_t pair_tracker_q;
  wait_idx_t pair_entry_q;
  wait_idx_t pair_other_q;

  always_ff @(posedge clk_i) begin
    pair_tracker_q <= pair_tracker_q;
    pair_entry_q   <= pair_entry_q;
    pair_other_q   <= pair_other_q;
  end

  `CHC_PROVE(
      ProvePairWaitWhileInTable,
      !(u_mshr.valid_q[pair_tracker_q] && table_valid_q[pair_entry_q] && (table_line_q[pair_entry_q] == u_mshr.line_q[pair_tracker_q])) || (u_mshr.wait_valid_q[pair_tracker_q] && (u_mshr.wait_idx_q[pair_tracker_q] == pair_entry_q)))
  `CHC_PROVE(
      ProvePairTableLines,
      (pair_entry_q == pair_other_q) || !(table_valid_q[pair_entry_q] && table_valid_q[pair_other_q] && (table_line_q[pair_entry_q] == table_line_q[pair_other_q])))

  `CHC_PROVE(ProvePairWaitMatchesModel, u_check.wait_ok[pair_tracker_q])
  `CHC_PROVE(ProvePairWaitOnLiveEntry, wait_live[pair_tracker_q])

  `CHC_ASSERT(RequestAfterWriteback, req_clear && hbm_clear)
  `CHC_PROVE(ProveRequestAfterWriteback, req_clear && hbm_clear)

  // helper invariants that make the properties inductive
  function automatic logic bits_match(data_t data, logic low, logic high);
    return (data[0] == low) && (data[DataWidth-1] == high);
  endfunction

  logic [Entries-1:0] copy_ok;
  logic [Entries-1:0] flags_ok;
  logic [Entries-1:0] fill_ok;
  logic [Entries-1:0] model_ok;
  logic [Entries-1:0] home_ok;
  logic [Entries-1:0] fbuf_ok;
  logic pipe_ok;
  logic table_unique;
  logic [2:0][Banks-1:0] fill_stage_valid;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      fill_stage_valid[0][b] = fill_s1_q[b].valid;
      fill_stage_valid[1][b] = fill_s2_q[b].valid;
      fill_stage_valid[2][b] = fill_s3_q[b].valid;
    end

    pipe_ok = 1'b1;
    table_unique = 1'b1;
    for (int unsigned i = 0; i < WaitEntries; i++) begin
      for (int unsigned j = i + 1; j < WaitEntries; j++) begin
        table_unique &= !(table_valid_q[i] && table_valid_q[j] && (table_line_q[i] == table_line_q[j]));
      end
    end
    for (int unsigned s = 0; s < 3; s++) begin
      pipe_ok &= (fill_stage_valid[s] & (fill_stage_valid[s] - 1'b1)) == '0;
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      pipe_ok &= !fill_s1_q[b].valid || (32'(fill_s1_q[b].idx) < Entries);
      pipe_ok &= !fill_s2_q[b].valid || (32'(fill_s2_q[b].idx) < Entries);
      pipe_ok &= !fill_s3_q[b].valid || (32'(fill_s3_q[b].idx) < Entries);
    end
    if (u_mshr.req_pick_valid) begin
      pipe_ok &= u_mshr.req_pick_line == u_check.line_q[u_mshr.req_pick_idx];
    end
    if (u_mshr.hbm_pick_valid) begin
      pipe_ok &= u_mshr.hbm_pick_line == u_check.line_q[u_mshr.hbm_pick_idx];
    end
    if (u_mshr.offer_valid) begin
      pipe_ok &= (u_mshr.offer_line == u_check.line_q[u_mshr.offer_idx]) &&
          (u_mshr.offer_way == u_check.way_q[u_mshr.offer_idx]);
    end
    if (u_check.read_q && u_check.read_known_q) begin
      pipe_ok &=
          bits_match(u_mshr.u_fbuf.g_flops.rd_data_q, u_check.read_low_q, u_check.read_high_q);
    end

    for (int unsigned t = 0; t < Entries; t++) begin
      logic in_s1;
      logic in_s2;
      logic picked;
      logic home_open;
      logic fill_line_ok;
      in_s1 = 1'b0;
      in_s2 = 1'b0;
      fill_line_ok = 1'b1;
      for (int unsigned b = 0; b < Banks; b++) begin
        in_s1 |= fill_s1_q[b].valid && (32'(fill_s1_q[b].idx) == t);
        in_s2 |= fill_s2_q[b].valid && (32'(fill_s2_q[b].idx) == t);
        if ((fill_s1_q[b].valid && (32'(fill_s1_q[b].idx) == t) &&
             (fill_s1_q[b].line != u_check.line_q[t])) ||
            (fill_s2_q[b].valid && (32'(fill_s2_q[b].idx) == t) &&
             (fill_s2_q[b].line != u_check.line_q[t]))) begin
          fill_line_ok = 1'b0;
        end
      end
      picked = (u_mshr.req_pick_valid && (32'(u_mshr.req_pick_idx) == t)) ||
          (u_mshr.hbm_pick_valid && (32'(u_mshr.hbm_pick_idx) == t));
      home_open = u_check.sent_q[t] && !u_check.local_q[t] &&
          !(u_check.go_q[t] && (u_check.data_q[t] || u_check.err_q[t]));

      copy_ok[t] = (u_mshr.valid_q[t] == u_check.valid_q[t]) && (!u_check.valid_q[t] ||
          ((u_mshr.line_q[t] == u_check.line_q[t]) && (u_mshr.way_q[t] == u_check.way_q[t]) &&
          (u_mshr.local_q[t] == u_check.local_q[t]) && (u_mshr.count_q[t] == u_check.count_q[t])));

      flags_ok[t] = !u_check.valid_q[t] ||
          ((u_mshr.go_q[t] == u_check.go_q[t]) && (u_mshr.data_q[t] == u_check.data_q[t]) &&
          (u_mshr.err_q[t] == u_check.err_q[t]) && (u_mshr.fill_busy_q[t] == u_check.taken_q[t]) &&
          (u_mshr.issued_q[t] == (u_check.sent_q[t] || picked)) && !(picked && u_check.sent_q[t]) &&
          (!u_check.must_own_q[t] || u_mshr.rd_own_q[t]));

      fill_ok[t] = u_check.valid_q[t] ?
          ((u_check.taken_q[t] == (in_s1 || in_s2)) && !(in_s1 && in_s2) && fill_line_ok &&
          (!u_check.taken_q[t] || (u_check.go_q[t] && (u_check.data_q[t] || u_check.err_q[t])))) :
          (!in_s1 && !in_s2 && !picked);

      model_ok[t] = !u_check.valid_q[t] ||
          ((!u_check.go_q[t] || u_check.sent_q[t]) && (!u_check.data_q[t] || u_check.sent_q[t]) &&
          (!u_check.err_q[t] || u_check.go_q[t]) && (!u_check.data_q[t] || u_check.fill_known_q[t]));

      home_ok[t] = u_check.valid_q[t] ?
          ((home_req_q[t] == home_open) && (home_go_q[t] == (home_open && u_check.go_q[t])) &&
          (home_data_q[t] == (home_open && u_check.data_q[t])) &&
          (home_err_q[t] == (home_open && u_check.go_q[t] && u_check.err_q[t])) &&
          (hbm_pending_q[t] == (u_check.sent_q[t] && u_check.local_q[t] && !u_check.go_q[t]))) :
          (!home_req_q[t] && !home_go_q[t] && !home_data_q[t] && !home_err_q[t] &&
          !hbm_pending_q[t]);

      fbuf_ok[t] = !u_check.fill_known_q[t] ||
          bits_match(u_mshr.u_fbuf.g_flops.mem_q[t], u_check.low_bit_q[t], u_check.high_bit_q[t]);
    end
  end

  `CHC_PROVE(LemmaCopy, copy_ok == '1)
  `CHC_PROVE(LemmaFlags, flags_ok == '1)
  `CHC_PROVE(LemmaFillPipe, fill_ok == '1)
  `CHC_PROVE(LemmaModel, model_ok == '1)
  `CHC_PROVE(LemmaHome, home_ok == '1)
  `CHC_PROVE(LemmaTableLines, table_unique)
  `CHC_PROVE(LemmaFillData, fbuf_ok == '1)
  `CHC_PROVE(LemmaPipes, pipe_ok)

  // corners the assumptions must leave reachable
  logic miss_at_retire;
  logic list_full;
  logic error_fill;

  always_comb begin
    miss_at_retire = 1'b0;
    list_full = 1'b0;
    error_fill = 1'b0;
    for (int unsigned b = 0; b < Banks; b++) begin
      miss_at_retire |= (update_i[b].cmd == TrkAlloc) && update_i[b].wait_valid &&
          wbt_retire_i[wait_idx_t'(update_i[b].wait_idx)];
      list_full |= (update_i[b].cmd == TrkAppend) && (32'(match_o[b].count) == ListDepth - 1);
      error_fill |= fill_s2_q[b].valid && match_o[b].err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CoverAllBusy : cover (u_check.valid_q == '1);
      CoverMissAtRetire : cover (miss_at_retire);
      CoverListFull : cover (list_full);
      CoverReown : cover (update_i[0].cmd == TrkFillReown);
      CoverErrorFill : cover (error_fill);
      CoverWaitReleased : cover ((u_mshr.wait_valid_q & u_mshr.wait_release) != '0);
    end
  end

endmodule
