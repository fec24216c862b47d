`include "chc_assert.svh"

module chc_home_slice_decide
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       op_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the set and the region of the record are used by the filter
    input  op_t        op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       intake_valid_i,
    input  dev_mask_t  masked_i,
    input  sf_lookup_t lookup_i,
    input  logic       pred_valid_i,
    input  logic       pred_back_inval_i,
    input  logic       pred_ending_i,
    input  owner_t     owner_i,
    input  logic       first_valid_i,
    input  txn_idx_t   first_idx_i,
    input  logic       second_valid_i,
    input  txn_idx_t   second_idx_i,
    input  logic       reserve_free_i,
    output decision_t  decision_o
);

  logic is_intake;
  logic is_wake;
  logic is_fix;
  logic is_claim;
  logic is_device;
  logic is_init;
  logic line_op;
  logic kill;
  logic req_masked;
  logic wake_discard;
  logic home_line;
  logic refused;
  logic chained;
  logic needs_way;
  logic needs_back_inval;
  logic place_ok;
  logic table_ok;
  logic victim_ok;
  logic victim_use_second;
  txn_idx_t victim_idx;
  logic ways_ok;
  logic placed;

  dev_mask_t req_bit;
  dev_mask_t holders;
  dev_mask_t others;
  logic excl_holder;
  logic req_present;
  logic held_err;
  logic stale;

  // rule outcome
  txn_init_t rule;
  dev_mask_t final_pres;
  logic final_excl;
  logic write_entry;
  logic touch;
  sf_way_t way;
  logic evt_host_probe;
  logic evt_host_inval;

  function automatic dev_t dev_of(dev_mask_t mask);
    dev_t dev;
    dev = '0;
    for (int unsigned d = 0; d < Devices; d++) begin
      if (mask[d]) begin
        dev |= dev_t'(d);
      end
    end
    return dev;
  endfunction

  assign is_intake = op_valid_i && (op_i.src == OpIntake);
  assign is_wake = op_valid_i && (op_i.src == OpWake);
  assign is_fix = op_valid_i && (op_i.src == OpFix);
  assign is_claim = op_valid_i && (op_i.src == OpClaim);
  assign is_device = op_valid_i && (op_i.src == OpDevice);
  assign is_init = op_valid_i && (op_i.src == OpInit);
  assign line_op = is_intake || is_wake;

  // the requester's link is down: an intake message was dropped by its link, and a woken waiter
  // ends at once. The discard flag of a waiter was taken when it was loaded for re-entry, so a
  // mask that rose since then is seen only here.
  assign req_masked = !(op_i.kind inside {TxnHostRead, TxnHostWrite}) && masked_i[op_i.dev];
  assign kill = is_intake && (!intake_valid_i || req_masked);
  assign wake_discard = is_wake && (op_i.discard || req_masked);

  // filter state as the requester sees it
  assign req_bit = (op_i.kind inside {TxnHostRead, TxnHostWrite}) ? '0 : dev_mask_t'(1) << op_i.dev;
  assign holders = lookup_i.hit ? lookup_i.hit_pres : '0;
  assign excl_holder = lookup_i.hit && lookup_i.hit_excl && (holders != '0);
  assign req_present = (holders & req_bit) != '0;

  assign home_line = owner_i == OwnerHome;
  assign refused = !home_line && (op_i.kind inside {TxnRdShared, TxnRdOwn, TxnHostRead, TxnHostWrite});
  assign chained = is_intake && !refused && pred_valid_i && !pred_ending_i;

  // rule table
  always_comb begin
    rule = '0;
    rule.kind = op_i.kind;
    rule.dev = op_i.dev;
    rule.tag = op_i.tag;
    rule.line = line_hi_of(op_i.line);
    rule.snp_op = SnpInv;
    rule.rsp_op = RspGo;
    rule.grant = GrantS;
    rule.rsp_when = RspNone;
    held_err = 1'b0;
    stale = 1'b0;
    others = holders & ~req_bit;
    final_pres = holders;
    final_excl = lookup_i.hit_excl;
    write_entry = 1'b0;
    touch = 1'b0;
    needs_way = 1'b0;
    evt_host_probe = 1'b0;
    evt_host_inval = 1'b0;

    unique case (op_i.kind)
      TxnRdShared: begin
        // a requester already present is logged and served as if it held nothing
        held_err = req_present;
        needs_way = 1'b1;
        write_entry = 1'b1;
        touch = 1'b1;
        rule.rsp_when = RspOnData;
        if (excl_holder && (others != '0)) begin
          rule.snp_op = SnpData;
          rule.snp_send = others;
          rule.owner_valid = 1'b1;
          rule.owner = dev_of(others);
          rule.fix_on_rspi = 1'b1;
          rule.rd_late = 1'b1;
          final_pres = others | req_bit;
          final_excl = 1'b0;
        end else if (others != '0) begin
          rule.rd_now = 1'b1;
          final_pres  = others | req_bit;
          final_excl  = 1'b0;
        end else begin
          rule.rd_now = 1'b1;
          rule.grant  = GrantE;
          final_pres  = req_bit;
          final_excl  = 1'b1;
        end
      end
      TxnRdOwn: begin
        held_err = excl_holder && (holders == req_bit);
        needs_way = 1'b1;
        write_entry = 1'b1;
        touch = 1'b1;
        rule.rsp_when = RspOnData;
        rule.grant = GrantE;
        final_pres = req_bit;
        final_excl = 1'b1;
        if (others != '0) begin
          rule.snp_send = others;
          if (excl_holder) begin
            rule.owner_valid = 1'b1;
            rule.owner = dev_of(others);
            rule.rd_late = 1'b1;
          end else begin
            rule.rd_now = 1'b1;
          end
        end else begin
          rule.rd_now = 1'b1;
        end
      end
      TxnDirtyEvict: begin
        rule.rsp_op = RspWbAck;
        if (excl_holder && (holders == req_bit)) begin
          rule.wr_need = 1'b1;
          rule.rsp_when = RspOnWrite;
          final_pres = '0;
          final_excl = 1'b0;
          write_entry = lookup_i.hit;
        end else begin
          stale = 1'b1;
          rule.rsp_when = RspAtOnce;
          final_pres = others;
          final_excl = 1'b0;
          write_entry = req_present;
        end
      end
      TxnCleanEvict: begin
        rule.rsp_op = RspWbAck;
        rule.rsp_when = RspAtOnce;
        stale = !req_present;
        final_pres = others;
        final_excl = lookup_i.hit_excl && (others != '0);
        write_entry = req_present;
      end
      TxnHostRead: begin
        rule.rsp_when = RspOnData;
        if (excl_holder) begin
          rule.snp_op = SnpProbe;
          rule.snp_send = holders;
          rule.owner_valid = 1'b1;
          rule.owner = dev_of(holders);
          rule.rd_late = 1'b1;
          evt_host_probe = 1'b1;
        end else begin
          rule.rd_now = 1'b1;
        end
      end
      TxnHostWrite: begin
        rule.wr_need  = 1'b1;
        rule.rsp_when = RspOnWrite;
        if (holders != '0) begin
          rule.snp_send = holders;
          rule.owner_valid = excl_holder;
          rule.owner = dev_of(holders);
          final_pres = '0;
          final_excl = 1'b0;
          write_entry = 1'b1;
          evt_host_inval = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // the way of the line: its hit, a free way, or a victim that is back-invalidated
  always_comb begin
    needs_back_inval = 1'b0;
    ways_ok = 1'b1;
    way = lookup_i.hit_way;
    if (needs_way && !lookup_i.hit) begin
      if (lookup_i.free_valid) begin
        way = lookup_i.free_way;
      end else if (lookup_i.victim_valid) begin
        way = lookup_i.victim_way;
        needs_back_inval = 1'b1;
      end else begin
        ways_ok = 1'b0;
      end
    end
  end

  // a new message takes the first spare entry. A back-invalidation takes the next spare, and
  // the reserved entry when no spare is left.
  always_comb begin
    table_ok = 1'b1;
    victim_use_second = 1'b0;
    victim_idx = txn_idx_t'(TxnReserved);
    victim_ok = reserve_free_i;
    if (is_intake) begin
      table_ok = first_valid_i;
      if (second_valid_i) begin
        victim_use_second = 1'b1;
        victim_idx = second_idx_i;
        victim_ok = 1'b1;
      end
    end else if (first_valid_i) begin
      victim_idx = first_idx_i;
      victim_ok  = 1'b1;
    end
    if (line_op && !refused && !chained && needs_back_inval && !victim_ok) begin
      table_ok = 1'b0;
    end
  end

  assign place_ok = (refused || chained || ways_ok) && table_ok;
  assign placed   = line_op && !kill && (place_ok || wake_discard);

  always_comb begin
    decision_o = '0;
    decision_o.leave = op_valid_i;
    decision_o.pop = is_intake && placed;
    decision_o.retry = line_op && !kill && !placed;

    // device walk steps and the init walk
    if (is_init) begin
      decision_o.row.cmd = RowInit;
    end
    if (is_device) begin
      decision_o.row.cmd = RowClear;
      decision_o.row.devices = op_i.devices;
      decision_o.walk_done = 1'b1;
    end

    // a claim step recalls one unlocked line of the region
    if (is_claim) begin
      decision_o.walk_done = 1'b1;
      decision_o.walk_more = lookup_i.claim_more;
      if (lookup_i.claim_valid) begin
        if ((lookup_i.claim_pres != '0) && !first_valid_i) begin
          decision_o.walk_more = 1'b1;
        end else begin
          decision_o.row.cmd  = RowWay;
          decision_o.row.way  = lookup_i.claim_way;
          decision_o.row.line = lookup_i.claim_line;
          decision_o.row.pres = '0;
          decision_o.row.excl = 1'b0;
          if (lookup_i.claim_pres != '0) begin
            decision_o.alloc = 1'b1;
            decision_o.use_first = 1'b1;
            decision_o.init.kind = TxnRecall;
            decision_o.init.line = line_hi_of(lookup_i.claim_line);
            decision_o.init.snp_op = SnpInv;
            decision_o.init.snp_send = lookup_i.claim_pres;
            decision_o.init.owner_valid = lookup_i.claim_excl;
            decision_o.init.owner = dev_of(lookup_i.claim_pres);
            decision_o.init.rsp_when = RspNone;
            decision_o.evt.recall = 1'b1;
          end
        end
      end
    end

    // a fix clears the devices that no longer hold the line
    if (is_fix) begin
      decision_o.fix_done = 1'b1;
      if (lookup_i.hit) begin
        decision_o.row.cmd  = RowWay;
        decision_o.row.way  = lookup_i.hit_way;
        decision_o.row.line = op_i.line;
        decision_o.row.pres = lookup_i.hit_pres & ~op_i.devices;
        decision_o.row.excl = lookup_i.hit_excl && ((lookup_i.hit_pres & ~op_i.devices) != '0);
      end
    end

    // requests, evictions and host accesses
    if (placed) begin
      decision_o.alloc = is_intake;
      decision_o.use_first = is_intake;
      decision_o.update = is_wake;
      if (wake_discard) begin
        // a discarded waiter ends at once and leaves the line to its successor
        decision_o.init = '0;
        decision_o.init.kind = op_i.kind;
        decision_o.init.dev = op_i.dev;
        decision_o.init.tag = op_i.tag;
        decision_o.init.line = line_hi_of(op_i.line);
      end else if (refused) begin
        decision_o.init = '0;
        decision_o.init.kind = op_i.kind;
        decision_o.init.dev = op_i.dev;
        decision_o.init.tag = op_i.tag;
        decision_o.init.line = line_hi_of(op_i.line);
        decision_o.init.refuse = 1'b1;
        decision_o.init.rsp_when = RspAtOnce;
        decision_o.init.rsp_op = RspGoErr;
        decision_o.init.rsp_err = 1'b1;
      end else if (chained) begin
        decision_o.chain = 1'b1;
        decision_o.init = '0;
        decision_o.init.kind = op_i.kind;
        decision_o.init.dev = op_i.dev;
        decision_o.init.tag = op_i.tag;
        decision_o.init.line = line_hi_of(op_i.line);
        decision_o.init.waiting = 1'b1;
        decision_o.buf_write = op_i.kind inside {TxnDirtyEvict, TxnHostWrite};
        decision_o.evt.chained = 1'b1;
        decision_o.evt.back_inval_evict = pred_back_inval_i &&
            (op_i.kind inside {TxnDirtyEvict, TxnCleanEvict});
      end else begin
        decision_o.init = rule;
        decision_o.init.way_set = 1'b1;
        decision_o.init.way = way;
        decision_o.init.way_lock = (final_pres != '0) && (lookup_i.hit || needs_way);
        decision_o.buf_write = is_intake && (rule.wr_need || (op_i.kind == TxnHostWrite));
        decision_o.err_held = held_err;
        decision_o.evt.stale = stale;
        decision_o.evt.host_probe = evt_host_probe;
        decision_o.evt.host_inval = evt_host_inval;
        decision_o.evt.back_inval_evict = is_intake && pred_valid_i && pred_back_inval_i &&
            (op_i.kind inside {TxnDirtyEvict, TxnCleanEvict});
        if (write_entry || touch) begin
          decision_o.row.cmd   = write_entry ? RowWay : RowKeep;
          decision_o.row.way   = way;
          decision_o.row.line  = op_i.line;
          decision_o.row.pres  = final_pres;
          decision_o.row.excl  = final_excl;
          decision_o.row.touch = touch;
        end
        if (needs_back_inval) begin
          decision_o.victim_alloc = 1'b1;
          decision_o.victim_idx = victim_idx;
          decision_o.use_first = decision_o.use_first || (is_wake && (victim_idx != txn_idx_t'(TxnReserved)));
          decision_o.use_second = victim_use_second;
          decision_o.victim = '0;
          decision_o.victim.kind = TxnBackInval;
          decision_o.victim.line = line_hi_of(lookup_i.victim_line);
          decision_o.victim.snp_op = SnpInv;
          decision_o.victim.snp_send = lookup_i.victim_pres;
          decision_o.victim.owner_valid = lookup_i.victim_excl;
          decision_o.victim.owner = dev_of(lookup_i.victim_pres);
          decision_o.victim.rsp_when = RspNone;
          decision_o.evt.back_inval = 1'b1;
        end
      end
    end

    if (decision_o.retry) begin
      decision_o.evt.set_locked = !ways_ok;
      decision_o.evt.table_full = ways_ok && !table_ok;
    end
  end

  `CHC_ASSERT(NoStaleOfMaskedDevice, decision_o.evt.stale |-> !req_masked)
  `CHC_ASSERT(NoPopOfMaskedDevice, decision_o.pop |-> !req_masked)
  `CHC_ASSERT(RetryOnlyLineOps, decision_o.retry |-> line_op)
  `CHC_ASSERT(PopOnlyIntake, decision_o.pop |-> is_intake)
  `CHC_ASSERT(VictimWithWay, decision_o.victim_alloc |-> (needs_way && !lookup_i.hit))
  `CHC_ASSERT(VictimHasHolders, decision_o.victim_alloc |-> (lookup_i.victim_pres != '0))
  `CHC_ASSERT(ChainNeedsSpare, decision_o.chain |-> first_valid_i)
  `CHC_ASSERT(AllocUsesFirst, decision_o.alloc |-> decision_o.use_first)
  `CHC_ASSERT(
      ExclusiveGrant,
      placed && !chained && !refused && (op_i.kind == TxnRdShared) && (rule.grant == GrantE) |-> (others == '0))
  `CHC_ASSERT_KNOWN(
      DecisionKnown,
      op_valid_i ? {decision_o.pop, decision_o.retry, decision_o.alloc, decision_o.victim_alloc} : '0)

endmodule
