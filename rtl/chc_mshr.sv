`include "chc_assert.svh"

module chc_mshr
  import chc_pkg::*;
#(
    parameter int unsigned Entries = Trackers,
    parameter int unsigned WaitEntries = TableEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // bank decide stages
    input  search_t     [Banks-1:0] search_i,
    output trk_match_t  [Banks-1:0] match_o,
    output spare_t      [Banks-1:0] spare_o,
    input  trk_update_t [Banks-1:0] update_i,

    // fills
    output fill_offer_t [Banks-1:0] fill_o,
    input  logic        [Banks-1:0] fill_take_i,
    input  fbuf_rd_t    [Banks-1:0] fbuf_rd_i,
    output data_t                   fbuf_rdata_o,

    // ordering table retirements
    input logic [WaitEntries-1:0] wbt_retire_i,

    // link
    output logic     req_valid_o,
    output req_msg_t req_o,
    input  logic     req_ready_i,
    input  logic     rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // err is meaningful on RegionAck only
    input  rsp_msg_t rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     fdat_valid_i,
    input  dat_msg_t fdat_i,

    // hbm reads
    output logic        hbm_rd_valid_o,
    output hbm_rd_req_t hbm_rd_o,
    input  logic        hbm_rd_ready_i,
    input  logic        hbm_rdata_valid_i,
    input  hbm_rd_rsp_t hbm_rdata_i,
    output logic        hbm_rdata_ready_o,

    // flip drain
    input  region_addr_t blk_region_i,
    output logic         blk_busy_o,

    // status
    output logic                  err_go_o,
    output logic                  err_data_o,
    output logic [TrackerWidth:0] busy_count_o
);

  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned WaitIdxWidth = $clog2(WaitEntries);
  localparam int unsigned FillWidth = LineAddrWidth + WayWidth;

  localparam int unsigned BusyWidth = TrackerWidth + 1;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [WaitIdxWidth-1:0] wait_idx_t;

  // tracker state
  logic [Entries-1:0] valid_q, valid_d;
  logic [Entries-1:0] rd_own_q, rd_own_d;
  logic [Entries-1:0] local_q;
  logic [Entries-1:0] wait_valid_q, wait_valid_d;
  logic [Entries-1:0] issued_q, issued_d;
  logic [Entries-1:0] go_q, go_d;
  logic [Entries-1:0] data_q, data_d;
  logic [Entries-1:0] err_q, err_d;
  logic [Entries-1:0] fill_busy_q, fill_busy_d;
  grant_e [Entries-1:0] grant_q, grant_d;
  logic [Entries-1:0][ListCountWidth-1:0] count_q, count_d;
  line_t [Entries-1:0] line_q;
  way_t [Entries-1:0] way_q;
  wait_idx_t [Entries-1:0] wait_idx_q;
  strb_t [Entries-1:0] mask_q, mask_d;
  list_req_t [Entries-1:0][ListDepth-1:0] list_q, list_d;

  // per tracker events
  logic [Entries-1:0] alloc;
  logic [Entries-1:0] append;
  logic [Entries-1:0] retire;
  logic [Entries-1:0] reown;
  logic [Entries-1:0] wait_release;
  logic [Entries-1:0] go_hit;
  logic [Entries-1:0] data_hit;
  logic [Entries-1:0] hbm_hit;
  logic [Entries-1:0] fill_taken;
  logic [Entries-1:0] req_load;
  logic [Entries-1:0] hbm_load;
  trk_update_t [Entries-1:0] own_update;
  logic [Entries-1:0] own_wait_ok;

  // spares
  logic [Banks-1:0] spare_valid;
  logic [Banks-1:0][IdxWidth-1:0] spare_idx;
  logic [Entries-1:0] spare_mask;
  logic [Entries-1:0] free;
  logic [Banks-1:0] bank_alloc;
  logic [Banks-1:0] bank_wait_ok;

  // issue and fill offers
  logic [Entries-1:0] req_ready;
  logic [Entries-1:0] hbm_ready;
  logic [Entries-1:0] fill_ready;
  logic [Entries-1:0][LineAddrWidth-1:0] line_payload;
  logic [Entries-1:0][FillWidth-1:0] fill_payload;
  logic req_pick_valid;
  idx_t req_pick_idx;
  line_t req_pick_line;
  logic hbm_pick_valid;
  idx_t hbm_pick_idx;
  line_t hbm_pick_line;
  logic offer_valid;
  idx_t offer_idx;
  logic [FillWidth-1:0] offer_payload;
  line_t offer_line;
  way_t offer_way;
  logic offer_taken;

  // link and hbm inputs
  logic rsp_is_go;
  logic rsp_is_go_err;
  logic hbm_rdata_take;
  logic err_go_q;
  logic err_data_q;

  // searches and status
  logic [Banks-1:0][Entries-1:0] search_hit;
  logic [BusyWidth-1:0] busy_count_q, busy_count_d;

  // fill buffer
  logic  fbuf_wr_en;
  idx_t  fbuf_wr_addr;
  data_t fbuf_wr_data;
  logic  fbuf_rd_en;
  idx_t  fbuf_rd_addr;

  function automatic logic [Entries-1:0] line_hits(logic [Entries-1:0] valid,
                                                   line_t [Entries-1:0] line, line_t probe);
    logic [Entries-1:0] hits;
    for (int unsigned t = 0; t < Entries; t++) begin
      hits[t] = valid[t] && (line[t] == probe);
    end
    return hits;
  endfunction

  function automatic logic index_is(logic [TrackerWidth-1:0] tag, int unsigned entry);
    return 32'(tag) == entry;
  endfunction

  // spare pool
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_alloc[b] = update_i[b].cmd == TrkAlloc;
      spare_o[b] = '{valid: spare_valid[b], idx: trk_idx_t'(spare_idx[b])};
      bank_wait_ok[b] = update_i[b].wait_valid && !wbt_retire_i[wait_idx_t'(update_i[b].wait_idx)];
    end
  end

  chc_mshr_pool #(
      .Entries(Entries),
      .Banks  (Banks)
  ) u_pool (
      .clk_i,
      .rst_ni,
      .alloc_i      (bank_alloc),
      .release_i    (retire),
      .spare_valid_o(spare_valid),
      .spare_idx_o  (spare_idx),
      .spare_mask_o (spare_mask),
      .free_o       (free)
  );

  // the owning bank comes from registers only, to keep the late update
  // commands off the select path
  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      bank_t owner;
      owner = line_bank(line_q[t]);
      for (int unsigned b = 0; b < Banks; b++) begin
        if (!valid_q[t] && spare_valid[b] && (32'(spare_idx[b]) == t)) begin
          owner = bank_t'(b);
        end
      end
      own_update[t]  = update_i[owner];
      own_wait_ok[t] = bank_wait_ok[owner];
    end
  end

  // events
  assign rsp_is_go = rsp_i.op == RspGo;
  assign rsp_is_go_err = rsp_i.op == RspGoErr;
  assign hbm_rdata_ready_o = !fdat_valid_i;
  assign hbm_rdata_take = hbm_rdata_valid_i && hbm_rdata_ready_o;
  assign offer_taken = offer_valid && (fill_take_i != '0);

  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      logic sent;
      sent = issued_q[t] && !(req_pick_valid && (32'(req_pick_idx) == t)) &&
          !(hbm_pick_valid && (32'(hbm_pick_idx) == t));
      alloc[t] = !valid_q[t] && spare_mask[t] && (own_update[t].cmd == TrkAlloc);
      append[t] = valid_q[t] && (own_update[t].cmd == TrkAppend) && index_is(own_update[t].idx, t);
      retire[t] = valid_q[t] && (own_update[t].cmd == TrkFillRetire) &&
          index_is(own_update[t].idx, t);
      reown[t] = valid_q[t] && (own_update[t].cmd == TrkFillReown) &&
          index_is(own_update[t].idx, t);
      wait_release[t] = wait_valid_q[t] && wbt_retire_i[wait_idx_q[t]];
      go_hit[t] = rsp_valid_i && (rsp_is_go || rsp_is_go_err) && index_is(rsp_i.tag, t) &&
          valid_q[t] && sent && !local_q[t] && !go_q[t];
      data_hit[t] = fdat_valid_i && index_is(fdat_i.tag, t) && valid_q[t] && sent && !local_q[t] &&
          !data_q[t] && !err_q[t];
      hbm_hit[t] = hbm_rdata_take && index_is(hbm_rdata_i.id, t) && valid_q[t] && sent &&
          local_q[t] && !go_q[t];
      fill_taken[t] = offer_taken && (32'(offer_idx) == t);
    end
  end

  // next state
  always_comb begin
    valid_d = valid_q;
    rd_own_d = rd_own_q;
    wait_valid_d = wait_valid_q & ~wait_release;
    issued_d = issued_q | req_load | hbm_load;
    go_d = go_q | go_hit | hbm_hit;
    data_d = data_q | data_hit | hbm_hit;
    err_d = err_q;
    fill_busy_d = fill_busy_q | fill_taken;
    grant_d = grant_q;
    count_d = count_q;
    mask_d = mask_q;
    list_d = list_q;

    for (int unsigned t = 0; t < Entries; t++) begin
      if (go_hit[t]) begin
        grant_d[t] = rsp_i.grant;
        err_d[t]   = rsp_is_go_err;
      end
      if (hbm_hit[t]) begin
        grant_d[t] = GrantE;
        err_d[t]   = hbm_rdata_i.err;
      end

      // a write joining before the request leaves turns it into RdOwn
      if (append[t]) begin
        list_d[t][count_q[t]] = own_update[t].req;
        count_d[t] = count_q[t] + 1'b1;
        if (own_update[t].req.write) begin
          mask_d[t] = mask_q[t] | own_update[t].strb;
          if (!issued_q[t]) begin
            rd_own_d[t] = 1'b1;
          end
        end
      end

      if (reown[t]) begin
        rd_own_d[t] = 1'b1;
        issued_d[t] = 1'b0;
        go_d[t] = 1'b0;
        data_d[t] = 1'b0;
        fill_busy_d[t] = 1'b0;
      end

      if (retire[t]) begin
        valid_d[t] = 1'b0;
        wait_valid_d[t] = 1'b0;
        issued_d[t] = 1'b0;
        go_d[t] = 1'b0;
        data_d[t] = 1'b0;
        err_d[t] = 1'b0;
        fill_busy_d[t] = 1'b0;
      end

      // a wait on an entry that retires in this cycle is dropped. The bank
      // search should already have skipped that entry.
      if (alloc[t]) begin
        valid_d[t] = 1'b1;
        rd_own_d[t] = own_update[t].rd_own;
        wait_valid_d[t] = own_wait_ok[t];
        issued_d[t] = 1'b0;
        go_d[t] = 1'b0;
        data_d[t] = 1'b0;
        err_d[t] = 1'b0;
        fill_busy_d[t] = 1'b0;
        grant_d[t] = GrantS;
        count_d[t] = ListCountWidth'(1);
        mask_d[t] = own_update[t].req.write ? own_update[t].strb : '0;
        list_d[t] = '0;
        list_d[t][0] = own_update[t].req;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rd_own_q <= '0;
      wait_valid_q <= '0;
      issued_q <= '0;
      go_q <= '0;
      data_q <= '0;
      err_q <= '0;
      fill_busy_q <= '0;
      grant_q <= {Entries{GrantS}};
      count_q <= '0;
      err_go_q <= 1'b0;
      err_data_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      rd_own_q <= rd_own_d;
      wait_valid_q <= wait_valid_d;
      issued_q <= issued_d;
      go_q <= go_d;
      data_q <= data_d;
      err_q <= err_d;
      fill_busy_q <= fill_busy_d;
      grant_q <= grant_d;
      count_q <= count_d;
      err_go_q <= rsp_valid_i && (go_hit == '0);
      err_data_q <= fdat_valid_i && (data_hit == '0);
    end
  end

  // payload registers, qualified by valid
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Entries; t++) begin
      if (alloc[t]) begin
        line_q[t] <= own_update[t].line;
        way_q[t] <= own_update[t].way;
        local_q[t] <= own_update[t].local_line;
        wait_idx_q[t] <= wait_idx_t'(own_update[t].wait_idx);
      end
      if (alloc[t] || append[t]) begin
        mask_q[t] <= mask_d[t];
        list_q[t] <= list_d[t];
      end
    end
  end

  // searches
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned t = 0; t < Entries; t++) begin
        search_hit[b][t] = search_i[b].valid && valid_q[t] && (line_q[t] == search_i[b].line);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      match_o[b] = '0;
      for (int unsigned t = 0; t < Entries; t++) begin
        if (search_hit[b][t]) begin
          match_o[b].hit |= 1'b1;
          match_o[b].idx |= trk_idx_t'(t);
          match_o[b].rd_own |= rd_own_q[t];
          match_o[b].issued |= issued_q[t];
          match_o[b].go |= go_q[t];
          match_o[b].data |= data_q[t];
          match_o[b].grant = grant_e'(match_o[b].grant | grant_q[t]);
          match_o[b].err |= err_q[t];
          match_o[b].local_line |= local_q[t];
          match_o[b].way |= way_q[t];
          match_o[b].count |= count_q[t];
          match_o[b].list |= list_q[t];
          match_o[b].mask |= mask_q[t];
        end
      end
    end
  end

  // request issue on REQ and hbm
  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      req_ready[t] = valid_q[t] && !issued_q[t] && !wait_valid_q[t] && !local_q[t];
      hbm_ready[t] = valid_q[t] && !issued_q[t] && !wait_valid_q[t] && local_q[t];
      line_payload[t] = line_q[t];
    end
  end

  chc_mshr_pick #(
      .Entries(Entries),
      .Width  (LineAddrWidth)
  ) u_req_pick (
      .clk_i,
      .rst_ni,
      .ready_i  (req_ready),
      .payload_i(line_payload),
      .valid_o  (req_pick_valid),
      .idx_o    (req_pick_idx),
      .payload_o(req_pick_line),
      .take_i   (req_ready_i && req_pick_valid),
      .load_o   (req_load)
  );

  // the op is read from the tracker while the request waits, because a write
  // can join in the cycle of the pick
  assign req_valid_o = req_pick_valid;
  assign req_o = '{
          op: rd_own_q[req_pick_idx] ? ReqRdOwn : ReqRdShared,
          addr: req_pick_line,
          tag: trk_idx_t'(req_pick_idx)
      };

  chc_mshr_pick #(
      .Entries(Entries),
      .Width  (LineAddrWidth)
  ) u_hbm_pick (
      .clk_i,
      .rst_ni,
      .ready_i  (hbm_ready),
      .payload_i(line_payload),
      .valid_o  (hbm_pick_valid),
      .idx_o    (hbm_pick_idx),
      .payload_o(hbm_pick_line),
      .take_i   (hbm_rd_ready_i && hbm_pick_valid),
      .load_o   (hbm_load)
  );

  assign hbm_rd_valid_o = hbm_pick_valid;
  assign hbm_rd_o = '{id: trk_idx_t'(hbm_pick_idx), line: hbm_pick_line};

  // fill offers, one per cycle across banks. An offer is picked anew every
  // cycle to keep a stalled bank from holding up the fills of the others.
  always_comb begin
    for (int unsigned t = 0; t < Entries; t++) begin
      fill_ready[t] = valid_q[t] && go_q[t] && (data_q[t] || err_q[t]) && !fill_busy_q[t] &&
          !fill_taken[t];
      fill_payload[t] = {line_q[t], way_q[t]};
    end
  end

  chc_mshr_pick #(
      .Entries(Entries),
      .Width  (FillWidth)
  ) u_fill_pick (
      .clk_i,
      .rst_ni,
      .ready_i  (fill_ready),
      .payload_i(fill_payload),
      .valid_o  (offer_valid),
      .idx_o    (offer_idx),
      .payload_o(offer_payload),
      .take_i   (offer_valid),
      // verilator lint_off PINCONNECTEMPTY
      // fill_busy is set on the take, not on the offer
      .load_o   ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {offer_line, offer_way} = offer_payload;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      fill_o[b] = '{
          valid: offer_valid && (line_bank(offer_line) == bank_t'(b)),
          idx: trk_idx_t'(offer_idx),
          line: offer_line,
          way: offer_way
      };
    end
  end

  // fill buffer, link data before hbm data
  assign fbuf_wr_en   = (data_hit != '0) || (hbm_hit != '0);
  assign fbuf_wr_addr = fdat_valid_i ? idx_t'(fdat_i.tag) : idx_t'(hbm_rdata_i.id);
  assign fbuf_wr_data = fdat_valid_i ? fdat_i.data : hbm_rdata_i.data;

  always_comb begin
    fbuf_rd_en   = 1'b0;
    fbuf_rd_addr = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (fbuf_rd_i[b].valid) begin
        fbuf_rd_en = 1'b1;
        fbuf_rd_addr |= idx_t'(fbuf_rd_i[b].idx);
      end
    end
  end

  chc_ram_1r1w #(
      .Depth(Entries),
      .Width(DataWidth)
  ) u_fbuf (
      .clk_i,
      .rst_ni,
      .rd_en_i  (fbuf_rd_en),
      .rd_addr_i(fbuf_rd_addr),
      .rd_data_o(fbuf_rdata_o),
      .wr_en_i  (fbuf_wr_en),
      .wr_addr_i(fbuf_wr_addr),
      .wr_data_i(fbuf_wr_data)
  );

  // status, registered because the window compare is wide
  logic blk_busy_q, blk_busy_d;

  always_comb begin
    blk_busy_d = 1'b0;
    for (int unsigned t = 0; t < Entries; t++) begin
      blk_busy_d |= valid_q[t] && (line_region_addr(line_q[t]) == blk_region_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_busy_q <= 1'b0;
    end else begin
      blk_busy_q <= blk_busy_d;
    end
  end

  assign blk_busy_o = blk_busy_q;

  always_comb begin
    busy_count_d = busy_count_q;
    for (int unsigned b = 0; b < Banks; b++) begin
      busy_count_d += BusyWidth'(bank_alloc[b] && spare_valid[b]);
      busy_count_d -= BusyWidth'(update_i[b].cmd == TrkFillRetire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= busy_count_d;
    end
  end

  assign busy_count_o = busy_count_q;
  assign err_go_o = err_go_q;
  assign err_data_o = err_data_q;

  // checks
  function automatic logic lines_unique(logic [Entries-1:0] valid, line_t [Entries-1:0] line);
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (valid[i] && valid[j] && (line[i] == line[j])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic updates_distinct(trk_update_t [Banks-1:0] update);
    for (int unsigned a = 0; a < Banks; a++) begin
      for (int unsigned b = a + 1; b < Banks; b++) begin
        if ((update[a].cmd inside {TrkAppend, TrkFillRetire, TrkFillReown}) &&
            (update[b].cmd inside {TrkAppend, TrkFillRetire, TrkFillReown}) &&
            (update[a].idx == update[b].idx)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic [Banks-1:0] fill_valid;
  logic [Banks-1:0] fbuf_rd_valid;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      fill_valid[b] = fill_o[b].valid;
      fbuf_rd_valid[b] = fbuf_rd_i[b].valid;
    end
  end

  `CHC_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `CHC_ASSERT_KNOWN(HbmRdValidKnown, hbm_rd_valid_o)
  `CHC_ASSERT_KNOWN(FillValidKnown, fill_valid)
  `CHC_ASSERT_KNOWN(SpareValidKnown, spare_valid)
  `CHC_ASSERT_KNOWN(HbmRdataReadyKnown, hbm_rdata_ready_o)
  `CHC_ASSERT_KNOWN(ErrKnown, {err_go_o, err_data_o})
  `CHC_ASSERT_KNOWN(BlkBusyKnown, blk_busy_o)
  `CHC_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `CHC_ASSERT_KNOWN(FdatValidKnown, fdat_valid_i)
  `CHC_ASSERT_KNOWN(HbmRdataValidKnown, hbm_rdata_valid_i)
  `CHC_ASSERT_KNOWN(RetireKnown, wbt_retire_i)
  `CHC_ASSERT_KNOWN(FillTakeKnown, fill_take_i)
  `CHC_ASSERT_KNOWN(FbufReadKnown, fbuf_rd_valid)

  // bank commands
  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `CHC_ASSERT_KNOWN(SearchValidKnown, search_i[b].valid)
    `CHC_ASSERT_KNOWN(UpdateCmdKnown, update_i[b].cmd)
    `CHC_ASSERT(SearchOneHit, $onehot0(search_hit[b]))
    `CHC_ASSERT(AllocHasSpare, (update_i[b].cmd == TrkAlloc) |-> spare_valid[b])
    `CHC_ASSERT(AllocOwnBank,
                (update_i[b].cmd == TrkAlloc) |-> (line_bank(update_i[b].line) == bank_t'(b)))
    `CHC_ASSERT(
        AllocLineNew,
        (update_i[b].cmd == TrkAlloc) |-> (line_hits(valid_q, line_q, update_i[b].line) == '0))
    // a miss in the cycle its entry retires must not wait on that entry
    `CHC_ASSERT(AllocWaitNotRetiring,
                (update_i[b].cmd == TrkAlloc) && update_i[b].wait_valid |->
                !wbt_retire_i[wait_idx_t'(update_i[b].wait_idx)])
    `CHC_ASSERT(UpdateNamesOwnTracker,
                (update_i[b].cmd inside {TrkAppend, TrkFillRetire, TrkFillReown}) |->
                (32'(update_i[b].idx) < Entries) && valid_q[update_i[b].idx] &&
                (line_bank(
                    line_q[update_i[b].idx]
                ) == bank_t'(b)))
    `CHC_ASSERT(AppendListRoom,
                (update_i[b].cmd == TrkAppend) |-> (32'(count_q[update_i[b].idx]) < ListDepth))
    `CHC_ASSERT(
        FillUpdateInFlight,
        (update_i[b].cmd inside {TrkFillRetire, TrkFillReown}) |-> fill_busy_q[update_i[b].idx])
    `CHC_ASSERT(ReownAfterSharedGrant,
                (update_i[b].cmd == TrkFillReown) |->
                (grant_q[update_i[b].idx] == GrantS) && !err_q[update_i[b].idx] &&
                (mask_q[update_i[b].idx] != '0))
    `CHC_ASSERT(FillTakeOffered, fill_take_i[b] |-> fill_o[b].valid)
    `CHC_COVER(AllocWithWait, (update_i[b].cmd == TrkAlloc) && update_i[b].wait_valid)
    `CHC_COVER(AppendFull,
               (update_i[b].cmd == TrkAppend) && (32'(count_q[update_i[b].idx]) == ListDepth - 1))
    `CHC_COVER(Reown, update_i[b].cmd == TrkFillReown)
    `CHC_COVER(OfferNotTaken, fill_o[b].valid && !fill_take_i[b])
  end

  `CHC_ASSERT(UpdatesDistinct, updates_distinct(update_i))
  `CHC_ASSERT(OneFbufRead, $onehot0(fbuf_rd_valid))
  `CHC_ASSERT(FbufNoCollision, !(fbuf_wr_en && fbuf_rd_en && (fbuf_wr_addr == fbuf_rd_addr)))

  // link and hbm handshakes
  `CHC_ASSERT(ReqHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `CHC_ASSERT(HbmRdHeld, hbm_rd_valid_o && !hbm_rd_ready_i |=> hbm_rd_valid_o && $stable(hbm_rd_o))
  `CHC_ASSERT(HbmRdataHeldOff, fdat_valid_i |-> !hbm_rdata_ready_o)
  `CHC_ASSERT(HbmRdataExpected, hbm_rdata_take |-> (hbm_hit != '0))
  `CHC_ASSERT(RspOpForTrackers, rsp_valid_i |-> (rsp_is_go || rsp_is_go_err))
  `CHC_COVER(GoBeforeData, (go_hit != '0) && ((go_hit & data_q) == '0))
  `CHC_COVER(DataBeforeGo, (data_hit != '0) && ((data_hit & go_q) == '0))
  `CHC_COVER(GoErr, (go_hit != '0) && rsp_is_go_err)
  `CHC_COVER(HbmErr, (hbm_hit != '0) && hbm_rdata_i.err)
  `CHC_COVER(UnexpectedGo, err_go_q)
  `CHC_COVER(UnexpectedData, err_data_q)
  `CHC_COVER(WaitReleased, wait_release != '0)
  `CHC_COVER(AllBusy, valid_q == '1)

  // invariants, each also in the single-expression form for the proofs
  `CHC_ASSERT(OneTrackerPerLine, lines_unique(valid_q, line_q))
  `CHC_ASSERT(SpareNotInUse, (spare_mask & valid_q) == '0)
  `CHC_ASSERT(
      PoolPartition,
      (((free & valid_q) | (free & spare_mask) | (valid_q & spare_mask)) == '0) && ((free | valid_q | spare_mask) == '1))
  `CHC_ASSERT(
      ReqNotWaiting,
      !req_valid_o || (valid_q[req_pick_idx] && !wait_valid_q[req_pick_idx] && !local_q[req_pick_idx] && issued_q[req_pick_idx]))
  `CHC_ASSERT(
      HbmRdNotWaiting,
      !hbm_rd_valid_o || (valid_q[hbm_pick_idx] && !wait_valid_q[hbm_pick_idx] && local_q[hbm_pick_idx] && issued_q[hbm_pick_idx]))
  `CHC_ASSERT(WaitReleasedOnRetire, (wait_valid_q & wait_release & wait_valid_d) == '0)
  `CHC_ASSERT(OneFillOffer, (fill_valid & (fill_valid - 1'b1)) == '0)
  `CHC_ASSERT(
      OfferReady,
      !offer_valid || (valid_q[offer_idx] && go_q[offer_idx] && (data_q[offer_idx] || err_q[offer_idx]) && !fill_busy_q[offer_idx]))
  `CHC_ASSERT(FlagsNeedValid,
              ((issued_q | wait_valid_q | go_q | data_q | fill_busy_q) & ~valid_q) == '0)
  `CHC_ASSERT(ResponsesNeedIssue, ((go_q | data_q) & ~issued_q) == '0)
  `CHC_ASSERT(WaitBeforeIssue, (wait_valid_q & issued_q) == '0)
  `CHC_ASSERT(FillNeedsGo, (fill_busy_q & ~go_q) == '0)
  `CHC_ASSERT(BusyCount, 32'(busy_count_q) == 32'($countones(valid_q)))

  `CHC_PROVE(ProveSpareNotInUse, (spare_mask & valid_q) == '0)
  `CHC_PROVE(
      ProvePoolPartition,
      (((free & valid_q) | (free & spare_mask) | (valid_q & spare_mask)) == '0) && ((free | valid_q | spare_mask) == '1))
  `CHC_PROVE(
      ProveReqNotWaiting,
      !req_valid_o || (valid_q[req_pick_idx] && !wait_valid_q[req_pick_idx] && !local_q[req_pick_idx] && issued_q[req_pick_idx]))
  `CHC_PROVE(
      ProveHbmRdNotWaiting,
      !hbm_rd_valid_o || (valid_q[hbm_pick_idx] && !wait_valid_q[hbm_pick_idx] && local_q[hbm_pick_idx] && issued_q[hbm_pick_idx]))
  `CHC_PROVE(ProveWaitReleasedOnRetire, (wait_valid_q & wait_release & wait_valid_d) == '0)
  `CHC_PROVE(ProveOneFillOffer, (fill_valid & (fill_valid - 1'b1)) == '0)
  `CHC_PROVE(
      ProveOfferReady,
      !offer_valid || (valid_q[offer_idx] && go_q[offer_idx] && (data_q[offer_idx] || err_q[offer_idx]) && !fill_busy_q[offer_idx]))
  `CHC_PROVE(ProveFlagsNeedValid,
             ((issued_q | wait_valid_q | go_q | data_q | fill_busy_q) & ~valid_q) == '0)
  `CHC_PROVE(ProveResponsesNeedIssue, ((go_q | data_q) & ~issued_q) == '0)
  `CHC_PROVE(ProveWaitBeforeIssue, (wait_valid_q & issued_q) == '0)

  for (genvar i = 0; i < Entries; i++) begin : g_line_pairs
    `CHC_ASSERT(ListCountBound,
                !valid_q[i] || ((count_q[i] != '0) && (32'(count_q[i]) <= ListDepth)))
    `CHC_PROVE(ProveListCountBound,
               !valid_q[i] || ((count_q[i] != '0) && (32'(count_q[i]) <= ListDepth)))
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      `CHC_PROVE(ProveOneTrackerPerLine, !(valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])))
    end
  end

endmodule
