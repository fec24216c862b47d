`include "chc_assert.svh"

module chc_bank
  import chc_pkg::*;
  import chc_bank_pkg::*;
#(
    parameter int unsigned Sets = SetsDefault,
    parameter int unsigned BankIndex = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // cluster operations, each into the input queue that op_i.write selects
    input  logic   op_valid_i,
    input  cl_op_t op_i,
    output logic   op_rd_ready_o,
    output logic   op_wr_ready_o,

    // responses
    output logic    rsp_valid_o,
    output cl_rsp_t rsp_o,
    input  logic    rsp_ready_i,

    // snoops
    input  snp_op_t     snp_i,
    output logic        snp_take_o,
    output snp_result_t snp_result_o,

    // fills
    input  fill_offer_t fill_i,
    output logic        fill_take_o,
    output fbuf_rd_t    fbuf_rd_o,
    input  data_t       fbuf_rdata_i,

    // tracker search and update
    output search_t     trk_search_o,
    input  trk_match_t  trk_match_i,
    input  spare_t      trk_spare_i,
    output trk_update_t trk_update_o,

    // ordering table search and update
    output search_t     wbt_search_o,
    input  wbt_match_t  wbt_match_i,
    input  spare_t      wbt_spare_i,
    output wbt_update_t wbt_update_o,
    output victim_t     victim_o,
    input  logic        victim_busy_i,

    // flush steps
    input  flush_op_t     flush_i,
    output logic          flush_take_o,
    output flush_result_t flush_result_o,

    // tag writes for checkers
    output tag_obs_t tag_obs_o
);

  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned InputCountWidth = $clog2(InputDepth + 1);

  typedef logic [SetWidth-1:0] set_t;

  function automatic line_t set_line(set_t set);
    line_t line;
    line = '0;
    line[BankWidth+:SetWidth] = set;
    line[BankWidth-1:0] = bank_t'(BankIndex);
    return line;
  endfunction

  // init walk
  logic init_active_q;
  set_t init_set_q;
  logic init_done_q;

  // input queues
  cl_read_t rd_in_push_op;
  logic rd_in_full;
  logic rd_in_valid;
  logic rd_in_pop;
  cl_read_t rd_in_op;
  logic [InputCountWidth-1:0] rd_in_count;
  logic wr_in_full;
  logic wr_in_valid;
  logic wr_in_pop;
  cl_op_t wr_in_op;
  logic [InputCountWidth-1:0] wr_in_count;

  // S0
  logic snp_req;
  logic fill_req;
  logic wpark_req;
  logic park_req;
  logic flush_req;
  logic rd_new_req;
  logic wr_new_req;
  logic new_req;
  logic pick_snp;
  logic pick_fill;
  logic pick_wpark;
  logic pick_park;
  logic pick_flush;
  logic pick_init;
  logic pick_new;
  logic pick_read;
  logic pick_write;
  logic [7:0] picks;
  logic s0_fire;
  logic prefer_fill_q;
  logic prefer_write_q;
  logic prefer_new_q;
  logic prefer_park_q;
  logic prefer_write_new_q;
  logic park_go;
  logic wpark_go;
  logic wpark_yield;
  logic wpark_keep;
  logic park_yield;
  logic new_can;
  op_ctl_t s0_op;
  logic hold;
  logic advance;
  logic rsp_room;

  // stages
  set_t s0_set;
  set_t s1_set;
  set_t s2_set;
  set_t s4_set;
  set_t fill_set;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  op_ctl_t s1_q;
  data_t s1_data_q;
  strb_t s1_strb_q;
  lookup_t s1_lookup;
  op_ctl_t s2_q;
  lookup_t s2_lookup_q;
  data_t s2_data_q;
  strb_t s2_strb_q;
  park_line_t s1_probe_line_q;
  park_count_t s2_ahead_q;
  decision_t decision;
  late_t s3_q;
  data_t s3_data_q;
  // verilator lint_off UNUSEDSIGNAL
  // the fill index is used in S3 only
  late_t s4_q;
  // verilator lint_on UNUSEDSIGNAL
  data_t s4_data_q;

  // write park
  logic wpark_head_valid;
  logic wpark_head_ready;
  logic wpark_head_spare;
  park_write_t wpark_head_op;
  park_count_t wpark_probe_count;
  logic wpark_push;
  logic wpark_push_q;
  park_write_t wpark_push_op_q;
  park_count_t wpark_push_ahead_q;
  logic wpark_leave;
  logic wpark_leave_q;
  park_line_t wpark_leave_line_q;
  park_count_t wpark_count;
  park_count_t wpark_trk_count;
  park_count_t wpark_claim;
  park_count_t wpark_held_q;
  logic wpark_room;
  logic wpark_trk_full;
  logic s2_cluster;
  logic s2_write_queued;
  logic s2_has_line;

  // read park
  logic park_head_valid;
  logic park_head_ready;
  logic park_head_spare;
  cl_read_t park_head_op;
  logic park_push;
  logic park_push_q;
  cl_read_t park_push_op_q;
  park_wait_t park_wait_q;
  park_count_t park_count;
  park_count_t park_trk_count;
  // verilator lint_off UNUSEDSIGNAL
  // the read park keeps no line order
  park_count_t park_probe_count;
  // verilator lint_on UNUSEDSIGNAL
  logic park_trk_full;
  logic park_wake_q;
  logic park_deep;
  logic wpark_deep;
  logic s2_read_done;

  // S4 data
  data_t old_row;
  data_t merged_row;
  data_t rsp_data;
  logic victim_room;
  tag_obs_t tag_obs_q;

  // init walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_set_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      if (pick_init && s0_fire) begin
        init_set_q <= init_set_q + 1'b1;
        if (init_set_q == set_t'(Sets - 1)) begin
          init_active_q <= 1'b0;
        end
      end
      if (s2_valid_q && (s2_q.kind == OpInit) && (s2_set == set_t'(Sets - 1))) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o   = init_done_q;
  assign op_rd_ready_o = init_done_q && !rd_in_full && !park_trk_full;
  assign op_wr_ready_o = init_done_q && !wr_in_full && !wpark_trk_full;

  // input queues
  assign rd_in_push_op = '{line: op_i.line, local_line: op_i.local_line, idx: op_i.idx};

  chc_fifo #(
      .Width($bits(cl_read_t)),
      .Depth(InputDepth)
  ) u_rd_input (
      .clk_i,
      .rst_ni,
      .push_i (op_valid_i && !op_i.write && op_rd_ready_o),
      .data_i (rd_in_push_op),
      .full_o (rd_in_full),
      .pop_i  (rd_in_pop),
      .valid_o(rd_in_valid),
      .data_o (rd_in_op),
      .count_o(rd_in_count)
  );

  chc_fifo #(
      .Width($bits(cl_op_t)),
      .Depth(InputDepth)
  ) u_wr_input (
      .clk_i,
      .rst_ni,
      .push_i (op_valid_i && op_i.write && op_wr_ready_o),
      .data_i (op_i),
      .full_o (wr_in_full),
      .pop_i  (wr_in_pop),
      .valid_o(wr_in_valid),
      .data_o (wr_in_op),
      .count_o(wr_in_count)
  );

  // S0 arbitration
  assign s0_set = s0_op.line[BankWidth+:SetWidth];
  assign s1_set = s1_q.line[BankWidth+:SetWidth];
  assign s2_set = s2_q.line[BankWidth+:SetWidth];
  assign s4_set = s4_q.line[BankWidth+:SetWidth];
  assign fill_set = fill_i.line[BankWidth+:SetWidth];
  // an operation right behind its own set waits a cycle and takes the row from the write
  // register, because a bypass from the decide logic would not close timing
  assign hold = s1_valid_q && s2_valid_q && (s1_set == s2_set);
  assign advance = !hold;

  // a parked write gives up its place when it leaves, so every write in S1, S2 and the push
  // register may need one again. the writes that hold a place that way are counted in a
  // register, which rises when a new write enters S1 and falls when S2 completes a write, so
  // the room check in S0 is a single flop
  always_comb begin
    wpark_claim = wpark_count + ParkCountWidth'(wpark_push_q);
    if (s1_valid_q && (s1_q.kind == OpCluster) && s1_q.write) begin
      wpark_claim = wpark_claim + ParkCountWidth'(1'b1);
    end
    if (s2_valid_q && (s2_q.kind == OpCluster) && s2_q.write) begin
      wpark_claim = wpark_claim + ParkCountWidth'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wpark_held_q <= '0;
    end else begin
      wpark_held_q <= wpark_held_q + ParkCountWidth'(pick_write && advance) -
          ParkCountWidth'(s2_cluster && s2_q.write && !decision.reject);
    end
  end

  assign wpark_room = wpark_held_q < ParkCountWidth'(ParkDepth);

  // a fill must never be held in S1, since its fill buffer read is timed from the take
  assign snp_req = init_done_q && snp_i.valid;
  assign fill_req = init_done_q && fill_i.valid && rsp_room &&
      !(s1_valid_q && (s1_set == fill_set));
  assign wpark_req = wpark_head_ready && rsp_room;
  assign park_req = park_head_ready && rsp_room;
  assign flush_req = init_done_q && flush_i.valid;

  // a new write needs room in the write park, a new read nothing more
  assign rd_new_req = init_done_q && rd_in_valid && rsp_room;
  assign wr_new_req = init_done_q && wr_in_valid && rsp_room && wpark_room;
  assign new_req = rd_new_req || wr_new_req;

  assign pick_snp = snp_req && !(fill_req && prefer_fill_q);
  assign pick_fill = fill_req && !pick_snp;

  // a park head that a change of the tags woke alternates with new operations, so parked
  // operations that all wake at once do not shut out hits. a head that leaves on its spare goes
  // first, which keeps the spares in arrival order. the write park yields on its turn flag
  // alone, even with no new operation waiting, so that its pick does not look at new_can; the
  // flag drops in the next cycle then
  assign new_can = new_req && !init_active_q && !flush_req;
  assign wpark_yield = prefer_write_new_q && !wpark_head_spare;
  assign wpark_go = wpark_req && !wpark_yield;
  assign park_yield = prefer_new_q && !park_head_spare;
  assign park_go = park_req && (wpark_go || !(new_can && park_yield));

  // the two parks take turns while both can go, so that a stream of parked write misses does
  // not take every tracker spare from the parked reads
  assign pick_wpark = wpark_go && !snp_req && !fill_req && !(park_req && prefer_park_q);
  assign pick_park = park_go && !snp_req && !fill_req && !pick_wpark;
  assign pick_init = init_active_q && !snp_req && !fill_req && !wpark_go && !park_req;
  assign pick_flush = flush_req && !init_active_q && !snp_req && !fill_req && !wpark_go &&
      !park_req;
  assign pick_new = new_can && !snp_req && !fill_req && !wpark_go && (!park_req || park_yield);
  assign pick_write = pick_new && wr_new_req && (!rd_new_req || prefer_write_q);
  assign pick_read = pick_new && !pick_write;

  assign picks = {
    pick_snp, pick_fill, pick_wpark, pick_park, pick_init, pick_flush, pick_read, pick_write
  };
  assign s0_fire = advance && (picks != '0);
  assign snp_take_o = pick_snp && advance;
  assign fill_take_o = pick_fill && advance;
  assign flush_take_o = pick_flush && advance;
  assign rd_in_pop = pick_read && advance;
  assign wr_in_pop = pick_write && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_fill_q <= 1'b0;
    end else if (snp_take_o) begin
      prefer_fill_q <= 1'b1;
    end else if (fill_take_o) begin
      prefer_fill_q <= 1'b0;
    end
  end

  // new reads and writes alternate while both can go
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      prefer_new_q <= 1'b0;
      prefer_park_q <= 1'b0;
      prefer_write_new_q <= 1'b0;
    end else begin
      if (pick_wpark && advance) begin
        prefer_write_new_q <= 1'b1;
      end else if ((advance && (pick_new || pick_flush || pick_init)) ||
                   (!new_can && !flush_req && !init_active_q)) begin
        prefer_write_new_q <= 1'b0;
      end
      if (pick_new && advance) begin
        prefer_write_q <= pick_read;
        prefer_new_q   <= 1'b0;
      end
      if (pick_park && advance) begin
        prefer_new_q  <= 1'b1;
        prefer_park_q <= 1'b0;
      end
      if (pick_wpark && advance) begin
        prefer_park_q <= 1'b1;
      end
    end
  end

  always_comb begin
    s0_op = '0;
    if (pick_snp) begin
      s0_op.kind = OpSnoop;
      s0_op.line = snp_i.line;
      s0_op.snp_op = snp_i.op;
      s0_op.snp_qidx = snp_i.qidx;
    end else if (pick_fill) begin
      s0_op.kind = OpFill;
      s0_op.line = fill_i.line;
      s0_op.fill_idx = fill_i.idx;
      s0_op.fill_way = fill_i.way;
    end else if (pick_wpark) begin
      s0_op.kind = OpCluster;
      s0_op.from_write_park = 1'b1;
      s0_op.write = 1'b1;
      s0_op.line = wpark_head_op.line;
      s0_op.local_line = wpark_head_op.local_line;
      s0_op.idx = wpark_head_op.idx;
    end else if (pick_park) begin
      s0_op.kind = OpCluster;
      s0_op.line = park_head_op.line;
      s0_op.local_line = park_head_op.local_line;
      s0_op.idx = park_head_op.idx;
    end else if (pick_init) begin
      s0_op.kind = OpInit;
      s0_op.line = set_line(init_set_q);
    end else if (pick_flush) begin
      s0_op.kind   = OpFlush;
      s0_op.line   = set_line(set_t'(flush_i.set));
      s0_op.region = flush_i.region;
    end else if (pick_write) begin
      s0_op.kind = OpCluster;
      s0_op.write = wr_in_op.write;
      s0_op.line = wr_in_op.line;
      s0_op.local_line = wr_in_op.local_line;
      s0_op.idx = wr_in_op.idx;
    end else begin
      s0_op.kind = OpCluster;
      s0_op.line = rd_in_op.line;
      s0_op.local_line = rd_in_op.local_line;
      s0_op.idx = rd_in_op.idx;
    end
  end

  // S0 to S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid_q <= s0_fire;
      end
      s2_valid_q <= s1_valid_q && advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_q <= s0_op;
      s1_probe_line_q <= park_line_t'(s0_op.line >> BankWidth);
      s1_data_q <= pick_wpark ? wpark_head_op.data : wr_in_op.data;
      s1_strb_q <= pick_wpark ? wpark_head_op.strb : wr_in_op.strb;
      s2_q <= s1_q;
      s2_lookup_q <= s1_lookup;
      s2_data_q <= s1_data_q;
      s2_strb_q <= s1_strb_q;
      s2_ahead_q <= wpark_probe_count;
    end
  end

  chc_bank_tags #(
      .Sets     (Sets),
      .BankIndex(BankIndex)
  ) u_tags (
      .clk_i,
      .rst_ni,
      .rd_en_i        (s0_fire),
      .rd_set_i       (s0_set),
      .s1_valid_i     (s1_valid_q),
      .s1_op_i        (s1_q),
      .s1_hold_i      (hold),
      .s1_advance_i   (advance && s1_valid_q),
      .s1_lookup_o    (s1_lookup),
      .s2_set_i       (s2_set),
      .s2_write_i     (decision.tag_write),
      .s2_plru_touch_i(decision.plru_touch)
  );

  // the victim register shows busy only once S4 has written it, so evictions still in S3
  // and S4 count as well
  assign victim_room = !victim_busy_i && !(s3_valid_q && s3_q.victim) &&
      !(s4_valid_q && s4_q.victim);

  // S2 decide
  chc_bank_decide u_decide (
      .clk_i,
      .rst_ni,
      .op_valid_i   (s2_valid_q),
      .op_i         (s2_q),
      .strb_i       (s2_strb_q),
      .lookup_i     (s2_lookup_q),
      .queued_line_i(s2_write_queued),
      .trk_match_i,
      .trk_spare_i,
      .wbt_match_i,
      .wbt_spare_i,
      .victim_room_i(victim_room),
      .trk_search_o,
      .wbt_search_o,
      .trk_update_o,
      .wbt_update_o,
      .decision_o   (decision)
  );

  assign s2_has_line = s2_q.kind inside {OpCluster, OpFill, OpSnoop};

  // same-line order binds writes only, so a read passes the parked writes of its line. the
  // probe in S1 counts the parked writes of the line and the one being pushed. an operation of
  // the line in S2 holds S1 by the same-set rule, so S1 probes again once that one is parked
  // or done, and the count stays exact until S2
  assign s2_cluster = s2_valid_q && (s2_q.kind == OpCluster);
  assign s2_write_queued = s2_q.write && (s2_ahead_q != '0);

  // the probe compares S1's line with every place, so it has its own copy of that line, which
  // keeps the load off the flops of the tag compare
  `CHC_ASSERT(ProbeLineAgrees,
              s1_valid_q |-> (s1_probe_line_q == park_line_t'(s1_q.line >> BankWidth)))

  // an operation rejected in S2 reaches its park's tail a cycle later, which keeps the decision
  // off the park's flags. the wake is registered as well, so a change of the tags in S2 behind
  // the operation still wakes it. the payloads load every cycle to keep the reject off their
  // enables
  assign park_push   = decision.reject && !s2_q.write;
  assign wpark_push  = decision.reject && s2_q.write;
  assign wpark_leave = s2_cluster && s2_q.from_write_park && !decision.reject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_push_q   <= 1'b0;
      wpark_push_q  <= 1'b0;
      wpark_leave_q <= 1'b0;
    end else begin
      park_push_q   <= park_push;
      wpark_push_q  <= wpark_push;
      wpark_leave_q <= wpark_leave;
    end
  end

  // a write rejected again after leaving the park has no older write of its line left
  always_ff @(posedge clk_i) begin
    park_push_op_q <= '{line: s2_q.line, local_line: s2_q.local_line, idx: s2_q.idx};
    wpark_push_op_q <= '{
        line: s2_q.line,
        local_line: s2_q.local_line,
        idx: s2_q.idx,
        strb: s2_strb_q,
        data: s2_data_q
    };
    wpark_push_ahead_q <= s2_q.from_write_park ? '0 : s2_ahead_q;
    wpark_leave_line_q <= park_line_t'(s2_q.line >> BankWidth);
    park_wait_q <= '{
        tracker: decision.wait_tracker,
        table_entry: decision.wait_table,
        fill: decision.wait_fill
    };
  end

  chc_bank_park u_park (
      .clk_i,
      .rst_ni,
      .push_i           (park_push_q),
      .push_data_i      (park_push_op_q),
      .wait_tracker_i   (park_wait_q.tracker),
      .wait_table_i     (park_wait_q.table_entry),
      .wait_fill_i      (park_wait_q.fill),
      .head_valid_o     (park_head_valid),
      .head_ready_o     (park_head_ready),
      .head_spare_o     (park_head_spare),
      .head_data_o      (park_head_op),
      .pop_i            (pick_park && advance),
      .trk_spare_valid_i(trk_spare_i.valid),
      .wbt_spare_valid_i(wbt_spare_i.valid),
      .wake_i           (park_wake_q),
      .push_line_i      ('0),
      .push_ahead_i     ('0),
      .probe_line_i     ('0),
      .probe_count_o    (park_probe_count),
      .leave_i          (1'b0),
      .leave_line_i     ('0),
      .keep_head_i      (1'b0),
      .count_o          (park_count),
      .trk_count_o      (park_trk_count)
  );

  // a write park head behind an older write of its line stays at the head while that write is
  // in S1, S2 or the leave register, because it can leave once the count drops, and a rotation
  // would send it round the whole park
  assign wpark_keep = (s1_valid_q && s1_q.from_write_park && (s1_q.line == wpark_head_op.line)) ||
      (s2_valid_q && s2_q.from_write_park && (s2_q.line == wpark_head_op.line)) ||
      (wpark_leave_q && (wpark_leave_line_q == park_line_t'(wpark_head_op.line >> BankWidth)));

  chc_bank_park #(
      .Width  ($bits(park_write_t)),
      .Ordered(1'b1)
  ) u_wpark (
      .clk_i,
      .rst_ni,
      .push_i           (wpark_push_q),
      .push_data_i      (wpark_push_op_q),
      .wait_tracker_i   (park_wait_q.tracker),
      .wait_table_i     (park_wait_q.table_entry),
      .wait_fill_i      (park_wait_q.fill),
      .head_valid_o     (wpark_head_valid),
      .head_ready_o     (wpark_head_ready),
      .head_spare_o     (wpark_head_spare),
      .head_data_o      (wpark_head_op),
      .pop_i            (pick_wpark && advance),
      .trk_spare_valid_i(trk_spare_i.valid),
      .wbt_spare_valid_i(wbt_spare_i.valid),
      .wake_i           (park_wake_q),
      .push_line_i      (park_line_t'(wpark_push_op_q.line >> BankWidth)),
      .push_ahead_i     (wpark_push_ahead_q),
      .probe_line_i     (s1_probe_line_q),
      .probe_count_o    (wpark_probe_count),
      .leave_i          (wpark_leave_q),
      .leave_line_i     (wpark_leave_line_q),
      .keep_head_i      (wpark_keep),
      .count_o          (wpark_count),
      .trk_count_o      (wpark_trk_count)
  );

  // a fill or an invalidation in S2 can turn a parked read into a hit or free it a way. the
  // wake is registered, which only wakes a read that has already seen the change once more
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_wake_q <= 1'b0;
    end else begin
      park_wake_q <= s2_valid_q && ((s2_q.kind == OpFill) ||
                                    (decision.tag_write.valid && !decision.tag_write.init &&
                                     (decision.tag_write.state == StI)));
    end
  end

  // once four reads or four writes wait for trackers, new operations of that kind wait at the
  // port, because more parked ones would hold the slots or burst entries that a miss stream
  // needs. every tracker is busy then, and the interface leaves free whether hits wait behind
  // misses
  assign park_trk_full = (park_trk_count + ParkCountWidth'(park_push_q && park_wait_q.tracker)) >=
      ParkCountWidth'(TrackerWaitLimit);
  assign wpark_trk_full = (wpark_trk_count +
                           ParkCountWidth'(wpark_push_q && park_wait_q.tracker)) >=
      ParkCountWidth'(TrackerWaitLimit);

  assign park_deep = park_count > ParkCountWidth'(TrackerWaitLimit);
  assign wpark_deep = wpark_count > ParkCountWidth'(TrackerWaitLimit);
  assign s2_read_done = s2_cluster && !s2_q.write && !decision.reject;

  // S2 to S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      tag_obs_q  <= '0;
    end else begin
      s3_valid_q <= decision.late_valid;
      s4_valid_q <= s3_valid_q;
      tag_obs_q <= '{
          valid: decision.tag_write.valid && !decision.tag_write.init,
          line: decision.tag_write.line,
          way: decision.tag_write.way,
          state: decision.tag_write.state,
          local_line: decision.tag_write.local_line
      };
    end
  end

  always_ff @(posedge clk_i) begin
    s3_q <= decision.late;
    s3_data_q <= s2_data_q;
    s4_q <= s3_q;
    s4_data_q <= s3_data_q;
  end

  assign tag_obs_o = tag_obs_q;

  // S3 fill buffer read
  assign fbuf_rd_o = '{valid: s3_valid_q && s3_q.fill, idx: s3_q.fill_idx};

  chc_data_array #(
      .Sets(Sets)
  ) u_data (
      .clk_i,
      .rst_ni,
      .rd_en_i    (s2_valid_q && decision.data_read),
      .rd_row_i   ({s2_set, decision.late.way}),
      .rd_data_o  (old_row),
      .wr_en_i    (s4_valid_q && s4_q.data_write),
      .wr_row_i   ({s4_set, s4_q.way}),
      .wr_data_i  (s4_q.fill ? fbuf_rdata_i : s4_data_q),
      .wr_strb_i  (s4_q.merge_strb),
      .wr_merged_o(merged_row)
  );

  // S4 results
  always_comb begin
    if (s4_q.rsp_err || (s4_q.rsp_list[0].write && !s4_q.fill)) begin
      rsp_data = '0;
    end else if (s4_q.fill) begin
      rsp_data = merged_row;
    end else begin
      rsp_data = old_row;
    end
  end

  assign victim_o = '{valid: s4_valid_q && s4_q.victim, idx: s4_q.victim_idx, data: old_row};

  assign snp_result_o = '{
          valid: s4_valid_q && s4_q.snoop,
          qidx: s4_q.snp_qidx,
          reject: s4_q.snp_reject,
          op: s4_q.snp_op,
          has_data: s4_q.snp_has_data,
          from_table: s4_q.snp_from_table,
          table_idx: s4_q.snp_table_idx,
          data: (s4_q.snp_has_data && !s4_q.snp_from_table) ? old_row : '0
      };

  assign flush_result_o = '{
          valid: s4_valid_q && s4_q.flush,
          evicted: s4_q.flush_evicted,
          dirty: s4_q.flush_dirty,
          more: s4_q.flush_more
      };

  chc_bank_rspq #(
      .Depth(RspQueueDepth)
  ) u_rspq (
      .clk_i,
      .rst_ni,
      .reserve_i   (s0_fire && (pick_fill || pick_wpark || pick_park || pick_new)),
      .release_i   (s2_valid_q && decision.release_rsp),
      .room_o      (rsp_room),
      .push_i      (s4_valid_q && s4_q.rsp),
      .push_count_i(s4_q.rsp_count),
      .push_list_i (s4_q.rsp_list),
      .push_err_i  (s4_q.rsp_err),
      .push_data_i (rsp_data),
      .rsp_valid_o,
      .rsp_o,
      .rsp_ready_i
  );

  // handshakes
  `CHC_ASSERT(SnoopTakeOffered, snp_take_o |-> snp_i.valid)
  `CHC_ASSERT(FillTakeOffered, fill_take_o |-> fill_i.valid)
  `CHC_ASSERT(FlushTakeOffered, flush_take_o |-> flush_i.valid)
  `CHC_ASSERT(ReadInputPopValid, rd_in_pop |-> rd_in_valid)
  `CHC_ASSERT(WriteInputPopValid, wr_in_pop |-> wr_in_valid)
  `CHC_ASSERT(ReadInputCountInRange, rd_in_count <= InputCountWidth'(InputDepth))
  `CHC_ASSERT(WriteInputCountInRange, wr_in_count <= InputCountWidth'(InputDepth))
  `CHC_ASSERT(
      NothingBeforeInit,
      (snp_take_o || fill_take_o || flush_take_o || op_rd_ready_o || op_wr_ready_o) |-> init_done_q)
  `CHC_ASSERT(InitDoneStays, init_done_q |=> init_done_q)
  `CHC_ASSERT(OnePick, $onehot0(picks))
  `CHC_ASSERT(FillBufferReadTimed, fbuf_rd_o.valid |-> $past(fill_take_o, 3))
  `CHC_ASSERT(VictimRegisterFree, victim_o.valid |-> !victim_busy_i)

  // pipeline
  `CHC_ASSERT(HoldOneCycle, hold |=> !hold)
  `CHC_ASSERT(FillNeverHeld, hold |-> (s1_q.kind != OpFill))
  `CHC_ASSERT(WriteParkHeldCounted, wpark_held_q == wpark_claim)
  `CHC_ASSERT(WriteParkNeverOverflows, wpark_held_q <= ParkCountWidth'(ParkDepth))
  `CHC_ASSERT(ParkedOpIsWrite, s2_valid_q && s2_q.from_write_park |-> s2_q.write)
  `CHC_ASSERT(WriteBehindLineRejected,
              s2_cluster && s2_write_queued && !s2_q.from_write_park |-> decision.reject)
  `CHC_ASSERT(LeaveNotPushed, !(wpark_leave_q && wpark_push_q))
  `CHC_ASSERT(LineInBank, s2_valid_q && s2_has_line |-> (32'(line_bank(s2_q.line)) == BankIndex))
  `CHC_ASSERT_KNOWN(TakesKnown, {
                    snp_take_o, fill_take_o, flush_take_o, op_rd_ready_o, op_wr_ready_o})
  `CHC_ASSERT_KNOWN(ResultsKnown, {snp_result_o.valid, victim_o.valid, flush_result_o.valid,
                                   fbuf_rd_o.valid, tag_obs_o.valid})
  `CHC_ASSERT_KNOWN(SearchKnown, {trk_search_o.valid, wbt_search_o.valid})
  `CHC_COVER(SameSetHold, hold)
  `CHC_COVER(SnoopAndFillMeet, snp_req && fill_req)
  `CHC_COVER(ReadWriteAlternate, rd_new_req && wr_new_req && pick_new)
  `CHC_COVER(WriteParkHeadWaits, wpark_head_valid && !wpark_head_ready)
  `CHC_COVER(WriteParkLeavesOnSpare, pick_wpark && advance && wpark_head_spare)
  `CHC_COVER(ReadPassesParkedWrite, s2_read_done && (s2_ahead_q != '0))
  `CHC_COVER(HitBesideDeepWritePark, s2_cluster && s2_q.write && decision.late.rsp && wpark_deep)
  `CHC_COVER(ReadPassesParkedRead, rd_in_pop && park_head_valid && !park_head_ready)
  `CHC_COVER(ReadPassesHeldWrite, rd_in_pop && wr_in_valid && !wr_new_req)
  `CHC_COVER(HitBesideDeepPark, s2_read_done && decision.late.rsp && park_deep)

endmodule
