`include "chc_assert.svh"

module chc_bank_decide
  import chc_pkg::*;
  import chc_bank_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        op_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the stage record and the tracker match carry fields that other stages and units use
    input  op_ctl_t     op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  strb_t       strb_i,
    input  lookup_t     lookup_i,
    input  logic        queued_line_i,
    // verilator lint_off UNUSEDSIGNAL
    input  trk_match_t  trk_match_i,
    // verilator lint_on UNUSEDSIGNAL
    input  spare_t      trk_spare_i,
    input  wbt_match_t  wbt_match_i,
    input  spare_t      wbt_spare_i,
    input  logic        victim_room_i,
    output search_t     trk_search_o,
    output search_t     wbt_search_o,
    output trk_update_t trk_update_o,
    output wbt_update_t wbt_update_o,
    output decision_t   decision_o
);

  logic is_cluster;
  logic is_fill;
  logic is_snoop;
  logic is_flush;
  logic is_init;
  logic hit_owned;
  logic hit_shared;
  logic hit_pending;
  logic hit_dirty;
  logic victim_present;
  logic victim_dirty;
  logic victim_entry;
  logic victim_data;
  evict_kind_e victim_kind;
  logic evict_ok;
  logic table_dirty;
  logic fill_merged;
  strb_t write_strb;
  list_req_t request;

  assign is_cluster = op_valid_i && (op_i.kind == OpCluster);
  assign is_fill = op_valid_i && (op_i.kind == OpFill);
  assign is_snoop = op_valid_i && (op_i.kind == OpSnoop);
  assign is_flush = op_valid_i && (op_i.kind == OpFlush);
  assign is_init = op_valid_i && (op_i.kind == OpInit);

  assign trk_search_o = '{valid: is_cluster || is_fill || is_snoop, line: op_i.line};
  assign wbt_search_o = '{valid: is_cluster || is_snoop, line: op_i.line};

  assign hit_owned = lookup_i.hit && (lookup_i.hit_state inside {StE, StM});
  assign hit_shared = lookup_i.hit && (lookup_i.hit_state == StS);
  assign hit_pending = lookup_i.hit && (lookup_i.hit_state == StP);
  assign hit_dirty = lookup_i.hit && (lookup_i.hit_state == StM);

  // victim handling, shared by misses and flush steps
  assign victim_present = lookup_i.victim_valid && (lookup_i.victim_state inside {StS, StE, StM});
  assign victim_dirty = lookup_i.victim_state == StM;
  assign victim_entry = victim_present && (victim_dirty || !lookup_i.victim_local);
  assign victim_data = victim_present && victim_dirty;
  assign evict_ok = (!victim_entry || wbt_spare_i.valid) && (!victim_data || victim_room_i);

  always_comb begin
    if (lookup_i.victim_local) begin
      victim_kind = EvictHbm;
    end else if (victim_dirty) begin
      victim_kind = EvictDirty;
    end else begin
      victim_kind = EvictClean;
    end
  end

  assign table_dirty = wbt_match_i.kind != EvictClean;
  assign fill_merged = trk_match_i.mask != '0;
  assign write_strb = op_i.write ? strb_i : '0;
  assign request = '{write: op_i.write, idx: op_i.idx};

  always_comb begin
    decision_o = '0;
    decision_o.late_valid = op_valid_i && !is_init;
    decision_o.late.line = op_i.line;
    decision_o.late.merge_strb = write_strb;
    decision_o.late.snp_qidx = op_i.snp_qidx;
    decision_o.tag_write.line = op_i.line;
    decision_o.tag_write.local_line = lookup_i.hit_local;

    trk_update_o = '0;
    trk_update_o.cmd = TrkNone;
    trk_update_o.line = op_i.line;
    trk_update_o.local_line = op_i.local_line;
    trk_update_o.req = request;
    trk_update_o.strb = write_strb;
    trk_update_o.rd_own = op_i.write;

    wbt_update_o = '0;
    wbt_update_o.idx = wbt_spare_i.idx;
    wbt_update_o.line = lookup_i.victim_line;
    wbt_update_o.kind = victim_kind;

    if (is_cluster) begin
      decision_o.release_rsp = 1'b1;

      if (!op_i.from_write_park && queued_line_i) begin
        // an older write to this line waits in the write park
        decision_o.reject = 1'b1;
      end else if (trk_match_i.hit) begin
        if (trk_match_i.count == ListCountWidth'(ListDepth)) begin
          decision_o.reject = 1'b1;
          decision_o.wait_fill = 1'b1;
        end else begin
          trk_update_o.cmd = TrkAppend;
          trk_update_o.idx = trk_match_i.idx;
          decision_o.plru_touch = 1'b1;
          decision_o.late.way = trk_match_i.way;
          decision_o.data_read = op_i.write;
          decision_o.late.data_write = op_i.write;
        end
      end else if (hit_owned || (hit_shared && !op_i.write)) begin
        decision_o.release_rsp = 1'b0;
        decision_o.plru_touch = 1'b1;
        decision_o.data_read = 1'b1;
        decision_o.late.way = lookup_i.hit_way;
        decision_o.late.data_write = op_i.write;
        decision_o.late.rsp = 1'b1;
        decision_o.late.rsp_count = ListCountWidth'(1);
        decision_o.late.rsp_list[0] = request;
        if (op_i.write && (lookup_i.hit_state == StE)) begin
          decision_o.tag_write.valid = 1'b1;
          decision_o.tag_write.way   = lookup_i.hit_way;
          decision_o.tag_write.state = StM;
        end
      end else if (hit_shared) begin
        // shared write waits in P for RdOwn
        if (!trk_spare_i.valid) begin
          decision_o.reject = 1'b1;
          decision_o.wait_tracker = 1'b1;
        end else begin
          trk_update_o.cmd = TrkAlloc;
          trk_update_o.idx = trk_spare_i.idx;
          trk_update_o.way = lookup_i.hit_way;
          trk_update_o.rd_own = 1'b1;
          decision_o.plru_touch = 1'b1;
          decision_o.data_read = 1'b1;
          decision_o.late.way = lookup_i.hit_way;
          decision_o.late.data_write = 1'b1;
          decision_o.tag_write.valid = 1'b1;
          decision_o.tag_write.way = lookup_i.hit_way;
          decision_o.tag_write.state = StP;
        end
      end else if (!trk_spare_i.valid) begin
        decision_o.reject = 1'b1;
        decision_o.wait_tracker = 1'b1;
      end else if (!lookup_i.victim_valid) begin
        decision_o.reject = 1'b1;
        decision_o.wait_fill = 1'b1;
      end else if (victim_entry && !wbt_spare_i.valid) begin
        decision_o.reject = 1'b1;
        decision_o.wait_table = 1'b1;
      end else if (victim_data && !victim_room_i) begin
        decision_o.reject = 1'b1;
      end else begin
        // miss takes the victim way in P
        trk_update_o.cmd = TrkAlloc;
        trk_update_o.idx = trk_spare_i.idx;
        trk_update_o.way = lookup_i.victim_way;
        trk_update_o.wait_valid = wbt_match_i.hit;
        trk_update_o.wait_idx = wbt_match_i.idx;
        wbt_update_o.alloc = victim_entry;
        decision_o.plru_touch = 1'b1;
        decision_o.data_read = victim_data || op_i.write;
        decision_o.late.way = lookup_i.victim_way;
        decision_o.late.data_write = op_i.write;
        decision_o.late.victim = victim_data;
        decision_o.late.victim_idx = wbt_spare_i.idx;
        decision_o.tag_write.valid = 1'b1;
        decision_o.tag_write.way = lookup_i.victim_way;
        decision_o.tag_write.state = StP;
        decision_o.tag_write.local_line = op_i.local_line;
      end

      if (decision_o.reject) begin
        decision_o.late_valid = 1'b0;
      end
    end

    if (is_fill) begin
      trk_update_o.idx = op_i.fill_idx;
      decision_o.late.way = op_i.fill_way;
      decision_o.late.rsp_count = trk_match_i.count;
      decision_o.late.rsp_list = trk_match_i.list;
      decision_o.tag_write.way = op_i.fill_way;
      decision_o.tag_write.local_line = trk_match_i.local_line;

      if (trk_match_i.err) begin
        trk_update_o.cmd = TrkFillRetire;
        decision_o.late.rsp = 1'b1;
        decision_o.late.rsp_err = 1'b1;
        decision_o.tag_write.valid = 1'b1;
        decision_o.tag_write.state = StI;
        decision_o.tag_write.local_line = 1'b0;
      end else begin
        decision_o.data_read = 1'b1;
        decision_o.late.data_write = 1'b1;
        decision_o.late.merge_strb = ~trk_match_i.mask;
        decision_o.late.fill = 1'b1;
        decision_o.late.fill_idx = op_i.fill_idx;
        if ((trk_match_i.grant == GrantS) && fill_merged) begin
          // keep the way in P and ask for ownership, because merged writes are never
          // published under S
          trk_update_o.cmd = TrkFillReown;
          decision_o.release_rsp = 1'b1;
        end else begin
          trk_update_o.cmd = TrkFillRetire;
          decision_o.plru_touch = 1'b1;
          decision_o.late.rsp = 1'b1;
          decision_o.tag_write.valid = 1'b1;
          if (fill_merged) begin
            decision_o.tag_write.state = StM;
          end else if (trk_match_i.grant == GrantE) begin
            decision_o.tag_write.state = StE;
          end else begin
            decision_o.tag_write.state = StS;
          end
        end
      end
    end

    if (is_snoop) begin
      decision_o.late.snoop = 1'b1;
      decision_o.late.snp_op = SrspRspI;
      decision_o.late.way = lookup_i.hit_way;

      if (wbt_match_i.hit) begin
        if (table_dirty && !wbt_match_i.data_in) begin
          decision_o.late.snp_reject = 1'b1;
        end else if (table_dirty && !wbt_match_i.snooped) begin
          decision_o.late.snp_has_data   = 1'b1;
          decision_o.late.snp_from_table = 1'b1;
          decision_o.late.snp_table_idx  = wbt_match_i.idx;
          if (op_i.snp_op == SnpProbe) begin
            decision_o.late.snp_op = SrspRspV;
          end else begin
            wbt_update_o.mark_snooped = 1'b1;
            wbt_update_o.snoop_idx = wbt_match_i.idx;
          end
        end
      end else if (trk_match_i.hit) begin
        decision_o.late.snp_reject = trk_match_i.go;
      end else if (hit_owned || hit_shared) begin
        decision_o.late.snp_has_data = hit_dirty;
        decision_o.data_read = hit_dirty;
        decision_o.tag_write.way = lookup_i.hit_way;
        unique case (op_i.snp_op)
          SnpInv: begin
            decision_o.tag_write.valid = 1'b1;
            decision_o.tag_write.state = StI;
          end
          SnpData: begin
            decision_o.late.snp_op = SrspRspS;
            decision_o.tag_write.valid = !hit_shared;
            decision_o.tag_write.state = StS;
          end
          SnpProbe: begin
            decision_o.late.snp_op = SrspRspV;
          end
        endcase
      end
    end

    if (is_flush) begin
      decision_o.late.flush = 1'b1;
      decision_o.late.way   = lookup_i.victim_way;
      if (lookup_i.victim_valid && !evict_ok) begin
        decision_o.late.flush_more = 1'b1;
      end else if (lookup_i.victim_valid) begin
        wbt_update_o.alloc = victim_entry;
        decision_o.data_read = victim_data;
        decision_o.late.victim = victim_data;
        decision_o.late.victim_idx = wbt_spare_i.idx;
        decision_o.late.flush_evicted = 1'b1;
        decision_o.late.flush_dirty = victim_dirty;
        decision_o.late.flush_more = lookup_i.flush_more;
        decision_o.tag_write.valid = 1'b1;
        decision_o.tag_write.way = lookup_i.victim_way;
        decision_o.tag_write.line = lookup_i.victim_line;
        decision_o.tag_write.state = StI;
        decision_o.tag_write.local_line = 1'b0;
      end
    end

    if (is_init) begin
      decision_o.tag_write.valid = 1'b1;
      decision_o.tag_write.init  = 1'b1;
      decision_o.tag_write.state = StI;
    end
  end

  // the tracker, the reserved way and the table agree on every line
  logic line_known;
  logic tracker_way;
  logic fill_way;
  logic fill_count_ok;
  logic reject_quiet;

  assign line_known = is_cluster || is_snoop;
  assign tracker_way = hit_pending && (lookup_i.hit_way == trk_match_i.way);
  assign fill_way = hit_pending && (lookup_i.hit_way == op_i.fill_way);
  assign fill_count_ok = (trk_match_i.count != '0) &&
      (trk_match_i.count <= ListCountWidth'(ListDepth));
  assign reject_quiet = (trk_update_o.cmd == TrkNone) && !wbt_update_o.alloc &&
      !decision_o.tag_write.valid && !decision_o.plru_touch && !decision_o.data_read;

  `CHC_ASSERT(TrackerHasReservedWay, line_known && trk_match_i.hit |-> tracker_way)
  `CHC_ASSERT(ReservedWayHasTracker, line_known && hit_pending |-> trk_match_i.hit)
  `CHC_ASSERT(TableLineNotCached, line_known && wbt_match_i.hit |-> !(hit_owned || hit_shared))
  `CHC_ASSERT(FillFindsTracker, is_fill |-> trk_match_i.hit && (trk_match_i.idx == op_i.fill_idx))
  `CHC_ASSERT(FillFindsReservedWay, is_fill |-> fill_way && fill_count_ok)
  `CHC_ASSERT(AllocUsesSpare, (trk_update_o.cmd == TrkAlloc) |-> trk_spare_i.valid)
  `CHC_ASSERT(TableAllocUsesSpare, wbt_update_o.alloc |-> wbt_spare_i.valid)
  `CHC_ASSERT(RejectOnlyCluster, decision_o.reject |-> is_cluster)
  `CHC_ASSERT(RejectChangesNothing, decision_o.reject |-> reject_quiet)
  `CHC_ASSERT_KNOWN(RejectKnown, op_valid_i ? decision_o.reject : 1'b0)
  `CHC_ASSERT_KNOWN(UpdatesKnown, op_valid_i ? {trk_update_o.cmd, wbt_update_o.alloc} : '0)
  `CHC_COVER(RejectListFull, is_cluster && trk_match_i.hit && decision_o.reject)
  `CHC_COVER(RejectNoTracker, decision_o.wait_tracker)
  `CHC_COVER(RejectNoTable, decision_o.wait_table)
  `CHC_COVER(RejectAllPending, is_cluster && !lookup_i.hit && !lookup_i.victim_valid)
  `CHC_COVER(FillReown, trk_update_o.cmd == TrkFillReown)

endmodule
