`include "chc_assert.svh"

module chc_wbt
  import chc_pkg::*;
#(
    parameter int unsigned Entries = TableEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // bank decide stages
    input  search_t     [Banks-1:0] search_i,
    output wbt_match_t  [Banks-1:0] match_o,
    output spare_t      [Banks-1:0] spare_o,
    input  wbt_update_t [Banks-1:0] update_i,

    // victim registers
    input  victim_t [Banks-1:0] victim_i,
    output logic    [Banks-1:0] victim_busy_o,

    // retirements, for waiting trackers
    output logic [Entries-1:0] retire_o,

    // snoop data read, data on the next cycle
    input  logic     snp_rd_valid_i,
    input  wbt_idx_t snp_rd_idx_i,
    output data_t    snp_rd_data_o,

    // link
    output logic     req_valid_o,
    output req_msg_t req_o,
    output dat_msg_t edat_o,
    input  logic     req_ready_i,
    input  logic     wback_valid_i,
    input  wbt_idx_t wback_idx_i,

    // hbm writes
    output logic        hbm_wr_valid_o,
    output hbm_wr_req_t hbm_wr_o,
    input  logic        hbm_wr_ready_i,
    input  logic        hbm_wr_done_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // a failed hbm write still retires its entry, and the hbm master reports it
    input  hbm_wr_rsp_t hbm_wr_done_i,
    // verilator lint_on UNUSEDSIGNAL

    // flip drain
    input  region_addr_t blk_region_i,
    output logic         blk_busy_o,

    // status
    output logic                err_wback_o,
    output logic [TableWidth:0] busy_count_o
);

  localparam int unsigned IdxWidth = $clog2(Entries);
  localparam int unsigned BusyWidth = TableWidth + 1;
  localparam int unsigned BankIdxWidth = $clog2(Banks);
  localparam int unsigned PickWidth = $bits(evict_kind_e) + LineAddrWidth;
  localparam int unsigned ReqQueueWidth = $bits(req_msg_t) + DataWidth;
  localparam int unsigned HbmQueueWidth = $bits(hbm_wr_req_t);
  localparam int unsigned QueueDepth = 2;

  typedef logic [IdxWidth-1:0] idx_t;

  // entry state
  logic [Entries-1:0] valid_q, valid_d;
  logic [Entries-1:0] data_in_q, data_in_d;
  logic [Entries-1:0] queued_q, queued_d;
  logic [Entries-1:0] issued_q, issued_d;
  logic [Entries-1:0] snooped_q, snooped_d;
  evict_kind_e [Entries-1:0] kind_q, kind_d;
  line_t [Entries-1:0] line_q;

  // per entry events
  logic [Entries-1:0] alloc;
  logic [Entries-1:0] data_written;
  logic [Entries-1:0] snooped_set;
  logic [Entries-1:0] wback_hit;
  logic [Entries-1:0] hbm_done_hit;
  logic [Entries-1:0] retire;
  logic [Entries-1:0] req_sent;
  logic [Entries-1:0] hbm_sent;
  logic [Entries-1:0] req_load;
  logic [Entries-1:0] hbm_load;
  wbt_update_t [Entries-1:0] own_update;

  // spares
  logic [Banks-1:0] bank_alloc;
  logic [Banks-1:0] spare_valid;
  logic [Banks-1:0][IdxWidth-1:0] spare_idx;
  logic [Entries-1:0] spare_mask;
  logic [Entries-1:0] free;

  // victim registers
  logic [Banks-1:0] victim_valid_q;
  idx_t [Banks-1:0] victim_idx_q;
  data_t [Banks-1:0] victim_data_q;
  logic [Banks-1:0] drain;
  logic [BankIdxWidth-1:0] drain_bank;
  logic drain_valid;
  idx_t ram_wr_addr;

  // issue pipeline
  logic [Entries-1:0] req_ready;
  logic [Entries-1:0] hbm_ready;
  logic [Entries-1:0][PickWidth-1:0] pick_payload;
  logic [Entries-1:0][LineAddrWidth-1:0] line_payload;
  logic req_pick_valid;
  idx_t req_pick_idx;
  logic [PickWidth-1:0] req_pick_payload;
  evict_kind_e req_pick_kind;
  line_t req_pick_line;
  logic hbm_pick_valid;
  idx_t hbm_pick_idx;
  line_t hbm_pick_line;
  logic req_wants_read;
  logic hbm_wants_read;
  logic req_space;
  logic hbm_space;
  logic req_read;
  logic hbm_read;
  logic req_advance;
  logic hbm_advance;
  logic read_turn_q;
  logic ram_rd_en;
  idx_t ram_rd_addr;
  data_t ram_rd_data;
  logic req_stage_valid_q;
  logic req_stage_read_q;
  req_msg_t req_stage_q;
  logic hbm_stage_valid_q;
  idx_t hbm_stage_idx_q;
  line_t hbm_stage_line_q;
  logic [ReqQueueWidth-1:0] req_queue_in;
  logic [ReqQueueWidth-1:0] req_queue_out;
  logic [1:0] req_queue_count;
  logic [HbmQueueWidth-1:0] hbm_queue_in;
  logic [HbmQueueWidth-1:0] hbm_queue_out;
  logic [1:0] hbm_queue_count;
  req_msg_t req_head;
  data_t req_head_data;

  // searches and status
  logic [Banks-1:0][Entries-1:0] search_hit;
  logic [BusyWidth-1:0] busy_count_q, busy_count_d;
  logic err_wback_q;

  function automatic logic index_is(logic [TableWidth-1:0] idx, int unsigned entry);
    return 32'(idx) == entry;
  endfunction

  // spare pool
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_alloc[b] = update_i[b].alloc;
      spare_o[b] = '{valid: spare_valid[b], idx: trk_idx_t'(spare_idx[b])};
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

  // a free entry can only be allocated by the bank that holds it as spare
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      own_update[e] = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (spare_valid[b] && (32'(spare_idx[b]) == e)) begin
          own_update[e] = update_i[b];
        end
      end
      alloc[e] = spare_mask[e] && own_update[e].alloc;
    end
  end

  // victim registers, drained round-robin into the data ram
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (victim_i[b].valid) begin
          victim_valid_q[b] <= 1'b1;
        end else if (drain[b]) begin
          victim_valid_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (victim_i[b].valid) begin
        victim_idx_q[b]  <= idx_t'(victim_i[b].idx);
        victim_data_q[b] <= victim_i[b].data;
      end
    end
  end

  chc_rr_arb #(
      .N(Banks)
  ) u_drain_arb (
      .clk_i,
      .rst_ni,
      .req_i      (victim_valid_q),
      .advance_i  (1'b1),
      .grant_o    (drain),
      .grant_idx_o(drain_bank),
      .valid_o    (drain_valid)
  );

  assign victim_busy_o = victim_valid_q;
  assign ram_wr_addr   = victim_idx_q[drain_bank];

  // retirement on WbAck or on the hbm write response
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      wback_hit[e] = wback_valid_i && index_is(wback_idx_i, e) && valid_q[e] && issued_q[e] &&
          (kind_q[e] != EvictHbm);
      hbm_done_hit[e] = hbm_wr_done_valid_i && index_is(hbm_wr_done_i.id, e) && valid_q[e] &&
          issued_q[e] && (kind_q[e] == EvictHbm);
      data_written[e] = drain_valid && (32'(ram_wr_addr) == e);
      snooped_set[e] = 1'b0;
      for (int unsigned b = 0; b < Banks; b++) begin
        snooped_set[e] |= update_i[b].mark_snooped && index_is(update_i[b].snoop_idx, e);
      end
      req_sent[e] = req_valid_o && req_ready_i && index_is(req_o.tag, e);
      hbm_sent[e] = hbm_wr_valid_o && hbm_wr_ready_i && index_is(hbm_wr_o.id, e);
    end
  end

  assign retire   = wback_hit | hbm_done_hit;
  assign retire_o = retire;

  // next state
  always_comb begin
    valid_d = (valid_q | alloc) & ~retire;
    data_in_d = (data_in_q | data_written) & ~alloc & ~retire;
    queued_d = (queued_q | req_load | hbm_load) & ~alloc & ~retire;
    issued_d = (issued_q | req_sent | hbm_sent) & ~alloc & ~retire;
    snooped_d = (snooped_q | snooped_set) & ~alloc & ~retire;
    kind_d = kind_q;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc[e]) begin
        kind_d[e] = own_update[e].kind;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      data_in_q <= '0;
      queued_q <= '0;
      issued_q <= '0;
      snooped_q <= '0;
      kind_q <= {Entries{EvictClean}};
      err_wback_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      data_in_q <= data_in_d;
      queued_q <= queued_d;
      issued_q <= issued_d;
      snooped_q <= snooped_d;
      kind_q <= kind_d;
      err_wback_q <= wback_valid_i && (wback_hit == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc[e]) begin
        line_q[e] <= own_update[e].line;
      end
    end
  end

  // searches skip entries that retire in the same cycle
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        search_hit[b][e] = search_i[b].valid && valid_q[e] && !retire[e] &&
            (line_q[e] == search_i[b].line);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      match_o[b] = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (search_hit[b][e]) begin
          match_o[b].hit |= 1'b1;
          match_o[b].idx |= wbt_idx_t'(e);
          match_o[b].kind = evict_kind_e'(match_o[b].kind | kind_q[e]);
          match_o[b].data_in |= data_in_q[e];
          match_o[b].snooped |= snooped_q[e];
        end
      end
    end
  end

  // one issue pick per channel, to keep a stalled channel from blocking the other
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      req_ready[e] = valid_q[e] && !queued_q[e] && (kind_q[e] != EvictHbm) &&
          (data_in_q[e] || (kind_q[e] == EvictClean));
      hbm_ready[e] = valid_q[e] && !queued_q[e] && (kind_q[e] == EvictHbm) && data_in_q[e];
      pick_payload[e] = {kind_q[e], line_q[e]};
      line_payload[e] = line_q[e];
    end
  end

  chc_mshr_pick #(
      .Entries(Entries),
      .Width  (PickWidth)
  ) u_req_pick (
      .clk_i,
      .rst_ni,
      .ready_i  (req_ready),
      .payload_i(pick_payload),
      .valid_o  (req_pick_valid),
      .idx_o    (req_pick_idx),
      .payload_o(req_pick_payload),
      .take_i   (req_advance),
      .load_o   (req_load)
  );

  assign {req_pick_kind, req_pick_line} = req_pick_payload;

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
      .take_i   (hbm_advance),
      .load_o   (hbm_load)
  );

  // data ram read, snoops first and then the two channels in turn. A channel
  // reads only when its queue has room for the read in flight as well.
  assign req_space = 32'(req_queue_count) + 32'(req_stage_valid_q) < QueueDepth;
  assign hbm_space = 32'(hbm_queue_count) + 32'(hbm_stage_valid_q) < QueueDepth;
  assign req_wants_read = req_pick_valid && req_space && (req_pick_kind == EvictDirty);
  assign hbm_wants_read = hbm_pick_valid && hbm_space;
  assign req_read = !snp_rd_valid_i && req_wants_read && (!hbm_wants_read || !read_turn_q);
  assign hbm_read = !snp_rd_valid_i && hbm_wants_read && (!req_wants_read || read_turn_q);
  assign req_advance = req_pick_valid && req_space && ((req_pick_kind == EvictClean) || req_read);
  assign hbm_advance = hbm_read;

  assign ram_rd_en = snp_rd_valid_i || req_read || hbm_read;
  assign ram_rd_addr = snp_rd_valid_i ? idx_t'(snp_rd_idx_i) : (req_read ? req_pick_idx : hbm_pick_idx);
  assign snp_rd_data_o = ram_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
      req_stage_valid_q <= 1'b0;
      req_stage_read_q <= 1'b0;
      hbm_stage_valid_q <= 1'b0;
    end else begin
      if (req_read || hbm_read) begin
        read_turn_q <= req_read;
      end
      req_stage_valid_q <= req_advance;
      req_stage_read_q  <= req_read;
      hbm_stage_valid_q <= hbm_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_advance) begin
      req_stage_q <= '{
          op: (req_pick_kind == EvictDirty) ? ReqDirtyEvict : ReqCleanEvict,
          addr: req_pick_line,
          tag: trk_idx_t'(req_pick_idx)
      };
    end
    if (hbm_advance) begin
      hbm_stage_idx_q  <= hbm_pick_idx;
      hbm_stage_line_q <= hbm_pick_line;
    end
  end

  chc_ram_1r1w #(
      .Depth(Entries),
      .Width(DataWidth)
  ) u_data (
      .clk_i,
      .rst_ni,
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (drain_valid),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(victim_data_q[drain_bank])
  );

  // link and hbm output queues
  assign req_queue_in = {req_stage_q, req_stage_read_q ? ram_rd_data : '0};
  assign hbm_queue_in = {wbt_idx_t'(hbm_stage_idx_q), hbm_stage_line_q, ram_rd_data};

  chc_wbt_outq #(
      .Width(ReqQueueWidth)
  ) u_req_queue (
      .clk_i,
      .rst_ni,
      .push_i (req_stage_valid_q),
      .data_i (req_queue_in),
      .valid_o(req_valid_o),
      .data_o (req_queue_out),
      .ready_i(req_ready_i),
      .count_o(req_queue_count)
  );

  assign {req_head, req_head_data} = req_queue_out;
  assign req_o = req_head;
  assign edat_o = '{tag: req_head.tag, data: req_head_data};

  chc_wbt_outq #(
      .Width(HbmQueueWidth)
  ) u_hbm_queue (
      .clk_i,
      .rst_ni,
      .push_i (hbm_stage_valid_q),
      .data_i (hbm_queue_in),
      .valid_o(hbm_wr_valid_o),
      .data_o (hbm_queue_out),
      .ready_i(hbm_wr_ready_i),
      .count_o(hbm_queue_count)
  );

  assign hbm_wr_o = hbm_queue_out;

  // status, registered because the window compare is wide
  logic blk_busy_q, blk_busy_d;

  always_comb begin
    blk_busy_d = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      blk_busy_d |= valid_q[e] && (line_region_addr(line_q[e]) == blk_region_i);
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
    busy_count_d = busy_count_q - BusyWidth'(wback_hit != '0) - BusyWidth'(hbm_done_hit != '0);
    for (int unsigned b = 0; b < Banks; b++) begin
      busy_count_d += BusyWidth'(bank_alloc[b] && spare_valid[b]);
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
  assign err_wback_o  = err_wback_q;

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

  function automatic logic [Entries-1:0] line_hits(logic [Entries-1:0] valid,
                                                   line_t [Entries-1:0] line, line_t probe);
    logic [Entries-1:0] hits;
    for (int unsigned e = 0; e < Entries; e++) begin
      hits[e] = valid[e] && (line[e] == probe);
    end
    return hits;
  endfunction

  function automatic logic [Entries-1:0] carries_data(evict_kind_e [Entries-1:0] kind);
    logic [Entries-1:0] result;
    for (int unsigned e = 0; e < Entries; e++) begin
      result[e] = kind[e] != EvictClean;
    end
    return result;
  endfunction

  function automatic int unsigned in_flight(logic [Entries-1:0] queued, logic [Entries-1:0] issued,
                                            evict_kind_e [Entries-1:0] kind, logic hbm);
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (queued[e] && !issued[e] && ((kind[e] == EvictHbm) == hbm)) begin
        count++;
      end
    end
    return count;
  endfunction

  logic [Banks-1:0] victim_valid;
  logic [Banks-1:0] snoop_mark;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      victim_valid[b] = victim_i[b].valid;
      snoop_mark[b]   = update_i[b].mark_snooped;
    end
  end

  `CHC_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `CHC_ASSERT_KNOWN(HbmWrValidKnown, hbm_wr_valid_o)
  `CHC_ASSERT_KNOWN(SpareValidKnown, spare_valid)
  `CHC_ASSERT_KNOWN(RetireKnown, retire_o)
  `CHC_ASSERT_KNOWN(VictimBusyKnown, victim_busy_o)
  `CHC_ASSERT_KNOWN(ErrKnown, err_wback_o)
  `CHC_ASSERT_KNOWN(BlkBusyKnown, blk_busy_o)
  `CHC_ASSERT_KNOWN(VictimValidKnown, victim_valid)
  `CHC_ASSERT_KNOWN(SnoopMarkKnown, snoop_mark)
  `CHC_ASSERT_KNOWN(SnoopReadKnown, snp_rd_valid_i)
  `CHC_ASSERT_KNOWN(WbackValidKnown, wback_valid_i)
  `CHC_ASSERT_KNOWN(HbmDoneValidKnown, hbm_wr_done_valid_i)
  `CHC_ASSERT_KNOWN(ReqReadyKnown, req_ready_i)
  `CHC_ASSERT_KNOWN(HbmWrReadyKnown, hbm_wr_ready_i)

  // bank commands
  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `CHC_ASSERT_KNOWN(SearchValidKnown, search_i[b].valid)
    `CHC_ASSERT_KNOWN(AllocKnown, update_i[b].alloc)
    `CHC_ASSERT(SearchOneHit, $onehot0(search_hit[b]))
    `CHC_ASSERT(AllocHasSpare, update_i[b].alloc |-> spare_valid[b])
    `CHC_ASSERT(AllocKind,
                update_i[b].alloc |-> (update_i[b].kind inside {EvictDirty, EvictClean, EvictHbm}))
    `CHC_ASSERT(AllocOwnBank, update_i[b].alloc |-> (line_bank(update_i[b].line) == bank_t'(b)))
    `CHC_ASSERT(
        AllocLineNew,
        update_i[b].alloc |-> ((line_hits(valid_q, line_q, update_i[b].line) & ~retire) == '0))
    `CHC_ASSERT(SnoopMarkDirty,
                update_i[b].mark_snooped |->
                (32'(update_i[b].snoop_idx) < Entries) && valid_q[update_i[b].snoop_idx] &&
                (kind_q[update_i[b].snoop_idx] == EvictDirty) &&
                data_in_q[update_i[b].snoop_idx])
    `CHC_ASSERT(VictimRegisterFree, victim_i[b].valid |-> !victim_valid_q[b] || drain[b])
    `CHC_ASSERT(VictimForAllocated,
                victim_i[b].valid |->
                (32'(victim_i[b].idx) < Entries) && valid_q[victim_i[b].idx] &&
                !data_in_q[victim_i[b].idx])
    `CHC_COVER(VictimWaits, victim_valid_q[b] && !drain[b])
    `CHC_COVER(SearchAtRetire, search_i[b].valid && ((line_hits(valid_q, line_q, search_i[b].line
               ) & retire) != '0))
  end

  `CHC_ASSERT(RamWriteNeedsEntry, drain_valid |-> valid_q[ram_wr_addr] && !data_in_q[ram_wr_addr])
  `CHC_ASSERT(RamNoCollision, !(ram_rd_en && drain_valid && (ram_rd_addr == ram_wr_addr)))

  // link and hbm handshakes
  `CHC_ASSERT(ReqHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o) && $stable
                       (edat_o))
  `CHC_ASSERT(HbmWrHeld, hbm_wr_valid_o && !hbm_wr_ready_i |=> hbm_wr_valid_o && $stable(hbm_wr_o))
  `CHC_ASSERT(EvictDataTag, req_valid_o |-> (edat_o.tag == req_o.tag))
  `CHC_ASSERT(EvictOp, req_valid_o |-> (req_o.op inside {ReqDirtyEvict, ReqCleanEvict}))
  `CHC_ASSERT(HbmDoneExpected, hbm_wr_done_valid_i |-> (hbm_done_hit != '0))
  `CHC_COVER(UnexpectedWback, err_wback_q)
  `CHC_COVER(SnoopBeatsIssue, snp_rd_valid_i && (req_wants_read || hbm_wants_read))
  `CHC_COVER(ReqBackpressure, req_valid_o && !req_ready_i)
  `CHC_COVER(TableFull, valid_q == '1)
  `CHC_COVER(TwoRetires, (wback_hit != '0) && (hbm_done_hit != '0))

  // invariants, each also in the single-expression form for the proofs
  `CHC_ASSERT(OneEntryPerLine, lines_unique(valid_q, line_q))
  `CHC_ASSERT(SpareNotInUse, (spare_mask & valid_q) == '0)
  `CHC_ASSERT(
      PoolPartition,
      (((free & valid_q) | (free & spare_mask) | (valid_q & spare_mask)) == '0) && ((free | valid_q | spare_mask) == '1))
  `CHC_ASSERT(
      ReqEntryState,
      !req_valid_o || (valid_q[req_o.tag] && queued_q[req_o.tag] && !issued_q[req_o.tag] && (kind_q[req_o.tag] != EvictHbm) && ((req_o.op == ReqDirtyEvict) == (kind_q[req_o.tag] == EvictDirty))))
  `CHC_ASSERT(DirtyEvictHasData,
              !req_valid_o || (req_o.op != ReqDirtyEvict) || data_in_q[req_o.tag])
  `CHC_ASSERT(
      HbmWriteEntryState,
      !hbm_wr_valid_o || (valid_q[hbm_wr_o.id] && queued_q[hbm_wr_o.id] && !issued_q[hbm_wr_o.id] && data_in_q[hbm_wr_o.id] && (kind_q[hbm_wr_o.id] == EvictHbm)))
  `CHC_ASSERT(RetireIssued, (retire & ~(valid_q & issued_q)) == '0)
  `CHC_ASSERT(FlagsNeedValid, ((data_in_q | queued_q | issued_q | snooped_q) & ~valid_q) == '0)
  `CHC_ASSERT(IssuedAfterQueued, (issued_q & ~queued_q) == '0)
  `CHC_ASSERT(QueuedAfterData, (queued_q & ~data_in_q & carries_data(kind_q)) == '0)
  `CHC_ASSERT(ReqNothingLost, in_flight(queued_q, issued_q, kind_q, 1'b0
              ) == 32'(req_pick_valid) + 32'(req_stage_valid_q) + 32'(req_queue_count))
  `CHC_ASSERT(HbmNothingLost, in_flight(queued_q, issued_q, kind_q, 1'b1
              ) == 32'(hbm_pick_valid) + 32'(hbm_stage_valid_q) + 32'(hbm_queue_count))
  `CHC_ASSERT(BusyCount, 32'(busy_count_q) == 32'($countones(valid_q)))

  `CHC_PROVE(ProveSpareNotInUse, (spare_mask & valid_q) == '0)
  `CHC_PROVE(
      ProvePoolPartition,
      (((free & valid_q) | (free & spare_mask) | (valid_q & spare_mask)) == '0) && ((free | valid_q | spare_mask) == '1))
  `CHC_PROVE(
      ProveReqEntryState,
      !req_valid_o || (valid_q[req_o.tag] && queued_q[req_o.tag] && !issued_q[req_o.tag] && (kind_q[req_o.tag] != EvictHbm) && ((req_o.op == ReqDirtyEvict) == (kind_q[req_o.tag] == EvictDirty))))
  `CHC_PROVE(ProveDirtyEvictHasData,
             !req_valid_o || (req_o.op != ReqDirtyEvict) || data_in_q[req_o.tag])
  `CHC_PROVE(
      ProveHbmWriteEntryState,
      !hbm_wr_valid_o || (valid_q[hbm_wr_o.id] && queued_q[hbm_wr_o.id] && !issued_q[hbm_wr_o.id] && data_in_q[hbm_wr_o.id] && (kind_q[hbm_wr_o.id] == EvictHbm)))
  `CHC_PROVE(ProveRetireIssued, (retire & ~(valid_q & issued_q)) == '0)
  `CHC_PROVE(ProveFlagsNeedValid, ((data_in_q | queued_q | issued_q | snooped_q) & ~valid_q) == '0)
  `CHC_PROVE(ProveIssuedAfterQueued, (issued_q & ~queued_q) == '0)
  `CHC_PROVE(ProveQueuedAfterData, (queued_q & ~data_in_q & carries_data(kind_q)) == '0)
  `CHC_PROVE(ProveReqNothingLost, in_flight(queued_q, issued_q, kind_q, 1'b0
             ) == 32'(req_pick_valid) + 32'(req_stage_valid_q) + 32'(req_queue_count))
  `CHC_PROVE(ProveHbmNothingLost, in_flight(queued_q, issued_q, kind_q, 1'b1
             ) == 32'(hbm_pick_valid) + 32'(hbm_stage_valid_q) + 32'(hbm_queue_count))

  for (genvar i = 0; i < Entries; i++) begin : g_line_pairs
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      `CHC_PROVE(ProveOneEntryPerLine, !(valid_q[i] && valid_q[j] && (line_q[i] == line_q[j])))
    end
  end

endmodule
