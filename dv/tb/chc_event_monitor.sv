module chc_event_monitor
  import chc_pkg::*;
  import chc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  typedef enum int unsigned {
    EvSnoopRow1,
    EvSnoopRow2,
    EvSnoopRow3,
    EvSnoopRow4,
    EvSnoopRow5,
    EvSnoopRow6,
    EvSnoopRow7,
    EvSnoopRow8,
    EvRejectNoTracker,
    EvRejectNoTableEntry,
    EvRejectListFull,
    EvRejectAllWaysPending,
    EvRejectVictimBusy,
    EvRejectSameLineParked,
    EvSnoopRetry,
    EvSecondaryMerged,
    EvWriteMergedIntoFill,
    EvSGrantReowned,
    EvEvictionStalledTableFull,
    EvTableFull,
    EvTrackerPoolFull,
    EvSnoopQueueFull,
    EvReqCreditsZero,
    EvEdatCreditsZero,
    EvSrspCreditsZero,
    EvWriteParkDeep,
    EvFlipStepInit,
    EvFlipStepDrain,
    EvFlipStepWalk,
    EvFlipStepRetire,
    EvFlipStepMessage,
    EvSlverrIllegalBurst,
    EvSlverrForeignRegion,
    EvSlverrGoErr,
    EvSlverrHbmRead,
    EvApbRead,
    EvApbWrite,
    EvApbPslverr,
    EvCount
  } event_e;

  localparam int unsigned Events = EvCount;

  // names are printed as they are, and the regression runner keys on them
  function automatic string name_of(int unsigned index);
    case (event_e'(index))
      EvSnoopRow1: return "snoop_row1_table_dirty_no_data";
      EvSnoopRow2: return "snoop_row2_table_dirty";
      EvSnoopRow3: return "snoop_row3_table_clean_or_snooped";
      EvSnoopRow4: return "snoop_row4_tracker_go";
      EvSnoopRow5: return "snoop_row5_tracker_no_go";
      EvSnoopRow6: return "snoop_row6_line_m";
      EvSnoopRow7: return "snoop_row7_line_e_or_s";
      EvSnoopRow8: return "snoop_row8_line_i";
      EvRejectNoTracker: return "reject_no_tracker";
      EvRejectNoTableEntry: return "reject_no_table_entry";
      EvRejectListFull: return "reject_list_full";
      EvRejectAllWaysPending: return "reject_all_ways_pending";
      EvRejectVictimBusy: return "reject_victim_busy";
      EvRejectSameLineParked: return "reject_same_line_parked";
      EvSnoopRetry: return "snoop_retry";
      EvSecondaryMerged: return "secondary_merged";
      EvWriteMergedIntoFill: return "write_merged_into_fill";
      EvSGrantReowned: return "s_grant_reowned";
      EvEvictionStalledTableFull: return "eviction_stalled_table_full";
      EvTableFull: return "table_full";
      EvTrackerPoolFull: return "tracker_pool_full";
      EvSnoopQueueFull: return "snoop_queue_full";
      EvReqCreditsZero: return "req_credits_zero";
      EvEdatCreditsZero: return "edat_credits_zero";
      EvSrspCreditsZero: return "srsp_credits_zero";
      EvWriteParkDeep: return "write_park_deep";
      EvFlipStepInit: return "flip_step_init";
      EvFlipStepDrain: return "flip_step_drain";
      EvFlipStepWalk: return "flip_step_walk";
      EvFlipStepRetire: return "flip_step_retire";
      EvFlipStepMessage: return "flip_step_message";
      EvSlverrIllegalBurst: return "slverr_illegal_burst";
      EvSlverrForeignRegion: return "slverr_foreign_region";
      EvSlverrGoErr: return "slverr_go_err";
      EvSlverrHbmRead: return "slverr_hbm_read";
      EvApbRead: return "apb_read";
      EvApbWrite: return "apb_write";
      EvApbPslverr: return "apb_pslverr";
      default: return "";
    endcase
  endfunction

  longint unsigned unit_counts[Events];

  function automatic longint unsigned count_of(int unsigned index);
    return unit_counts[index] + g_bank[0].counts[index] + g_bank[1].counts[index] +
        g_bank[2].counts[index] + g_bank[3].counts[index];
  endfunction

  // every u_dcc reference resolves upward to the instance beside this monitor, in the
  // generate block of the testbench that holds both. Events are sampled once per clock, and
  // the counts survive an instance reset so that a run reports every event it saw.

  // decide stage and write park of each bank
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    longint unsigned counts[Events];
    logic write_park_deep_q = 1'b0;

    always @(posedge clk_i) begin
      logic snoop;
      logic reject;
      logic table_hit;
      logic table_row1;
      logic table_row2;
      logic tracker_hit;
      logic tracker_go;
      logic line_valid;
      logic line_dirty;
      logic same_line;
      logic list_full;
      logic all_pending;
      logic no_tracker;
      logic no_table;
      logic flush_stall;
      logic write_park_deep;
      trk_cmd_e command;

      snoop = u_dcc.g_bank[b].u_bank.u_decide.is_snoop;
      table_hit = u_dcc.g_bank[b].u_bank.u_decide.wbt_match_i.hit;
      table_row1 = table_hit && u_dcc.g_bank[b].u_bank.u_decide.table_dirty &&
          !u_dcc.g_bank[b].u_bank.u_decide.wbt_match_i.data_in;
      table_row2 = table_hit && u_dcc.g_bank[b].u_bank.u_decide.table_dirty &&
          u_dcc.g_bank[b].u_bank.u_decide.wbt_match_i.data_in &&
          !u_dcc.g_bank[b].u_bank.u_decide.wbt_match_i.snooped;
      tracker_hit = u_dcc.g_bank[b].u_bank.u_decide.trk_match_i.hit;
      tracker_go = u_dcc.g_bank[b].u_bank.u_decide.trk_match_i.go;
      line_valid = u_dcc.g_bank[b].u_bank.u_decide.hit_owned ||
          u_dcc.g_bank[b].u_bank.u_decide.hit_shared;
      line_dirty = u_dcc.g_bank[b].u_bank.u_decide.hit_dirty;

      reject = u_dcc.g_bank[b].u_bank.u_decide.is_cluster &&
          u_dcc.g_bank[b].u_bank.u_decide.decision_o.reject;
      same_line = !u_dcc.g_bank[b].u_bank.u_decide.op_i.from_write_park &&
          u_dcc.g_bank[b].u_bank.u_decide.queued_line_i;
      list_full = !same_line && tracker_hit;
      no_tracker = u_dcc.g_bank[b].u_bank.u_decide.decision_o.wait_tracker;
      no_table = u_dcc.g_bank[b].u_bank.u_decide.decision_o.wait_table;
      all_pending = !same_line && !tracker_hit &&
          u_dcc.g_bank[b].u_bank.u_decide.decision_o.wait_fill;
      flush_stall = u_dcc.g_bank[b].u_bank.u_decide.is_flush &&
          u_dcc.g_bank[b].u_bank.u_decide.lookup_i.victim_valid &&
          u_dcc.g_bank[b].u_bank.u_decide.victim_entry &&
          !u_dcc.g_bank[b].u_bank.u_decide.wbt_spare_i.valid;
      write_park_deep = u_dcc.g_bank[b].u_bank.wpark_count > ParkCountWidth'(TrackerWaitLimit);
      command = u_dcc.g_bank[b].u_bank.u_decide.trk_update_o.cmd;

      if (rst_ni !== 1'b1) begin
        write_park_deep_q <= 1'b0;
      end else begin
        write_park_deep_q <= write_park_deep;

        // snoop rule table, first matching row
        counts[EvSnoopRow1] += snoop && table_row1;
        counts[EvSnoopRow2] += snoop && table_row2;
        counts[EvSnoopRow3] += snoop && table_hit && !table_row1 && !table_row2;
        counts[EvSnoopRow4] += snoop && !table_hit && tracker_hit && tracker_go;
        counts[EvSnoopRow5] += snoop && !table_hit && tracker_hit && !tracker_go;
        counts[EvSnoopRow6] += snoop && !table_hit && !tracker_hit && line_dirty;
        counts[EvSnoopRow7] += snoop && !table_hit && !tracker_hit && line_valid && !line_dirty;
        counts[EvSnoopRow8] += snoop && !table_hit && !tracker_hit && !line_valid;

        // reject reasons, in the order in which the decide stage tests them
        counts[EvRejectSameLineParked] += reject && same_line;
        counts[EvRejectListFull] += reject && list_full;
        counts[EvRejectNoTracker] += reject && no_tracker;
        counts[EvRejectAllWaysPending] += reject && all_pending;
        counts[EvRejectNoTableEntry] += reject && no_table;
        counts[EvRejectVictimBusy] += reject &&
            !(same_line || list_full || no_tracker || all_pending || no_table);

        counts[EvSnoopRetry] += u_dcc.g_bank[b].u_bank.snp_result_o.valid &&
            u_dcc.g_bank[b].u_bank.snp_result_o.reject;
        counts[EvSecondaryMerged] += command == TrkAppend;
        counts[EvWriteMergedIntoFill] += (command == TrkAppend) &&
            u_dcc.g_bank[b].u_bank.u_decide.op_i.write;
        counts[EvSGrantReowned] += command == TrkFillReown;
        counts[EvEvictionStalledTableFull] += ((reject && no_table) || flush_stall) &&
            (u_dcc.u_wbt.free == '0);
        counts[EvWriteParkDeep] += write_park_deep && !write_park_deep_q;
      end
    end
  end

  // instance-wide points, counted when the condition begins
  logic table_full_q = 1'b0;
  logic trackers_full_q = 1'b0;
  logic snoops_full_q = 1'b0;
  logic req_some_q = 1'b0;
  logic edat_some_q = 1'b0;
  logic srsp_some_q = 1'b0;
  logic [2:0] step_q = '0;

  always @(posedge clk_i) begin
    logic table_full;
    logic trackers_full;
    logic snoops_full;
    logic req_some;
    logic edat_some;
    logic srsp_some;
    logic step_new;
    logic [2:0] step;
    logic apb_access;

    table_full = int'(u_dcc.u_wbt.busy_count_q) == TableEntries;
    trackers_full = int'(u_dcc.u_mshr.busy_count_q) == Trackers;
    snoops_full = u_dcc.u_snoop.valid_mask == '1;
    req_some = u_dcc.u_link.req_count_q != '0;
    edat_some = u_dcc.u_link.edat_count_q != '0;
    srsp_some = u_dcc.u_link.srsp_count_q != '0;
    step = u_dcc.u_own.u_flip.step_o;
    step_new = step != step_q;
    apb_access = u_dcc.apb_psel_i && u_dcc.apb_penable_i && u_dcc.apb_pready_o;

    if (rst_ni !== 1'b1) begin
      table_full_q <= 1'b0;
      trackers_full_q <= 1'b0;
      snoops_full_q <= 1'b0;
      req_some_q <= 1'b0;
      edat_some_q <= 1'b0;
      srsp_some_q <= 1'b0;
      step_q <= '0;
    end else begin
      table_full_q <= table_full;
      trackers_full_q <= trackers_full;
      snoops_full_q <= snoops_full;
      req_some_q <= req_some;
      edat_some_q <= edat_some;
      srsp_some_q <= srsp_some;
      step_q <= step;

      unit_counts[EvTableFull] += table_full && !table_full_q;
      unit_counts[EvTrackerPoolFull] += trackers_full && !trackers_full_q;
      unit_counts[EvSnoopQueueFull] += snoops_full && !snoops_full_q;

      // a pool that ran out, not one that is still empty after the link came up
      unit_counts[EvReqCreditsZero] += req_some_q && !req_some;
      unit_counts[EvEdatCreditsZero] += edat_some_q && !edat_some;
      unit_counts[EvSrspCreditsZero] += srsp_some_q && !srsp_some;

      unit_counts[EvFlipStepInit] += step_new && (step == 3'd1);
      unit_counts[EvFlipStepDrain] += step_new && (step == 3'd2);
      unit_counts[EvFlipStepWalk] += step_new && (step == 3'd3);
      unit_counts[EvFlipStepRetire] += step_new && (step == 3'd4);
      unit_counts[EvFlipStepMessage] += step_new && (step == 3'd5);

      unit_counts[EvSlverrIllegalBurst] += u_dcc.u_port.u_issue.lookup_valid_q &&
          u_dcc.u_port.u_issue.lookup_illegal_q;
      unit_counts[EvSlverrForeignRegion] += u_dcc.u_port.u_issue.lookup_valid_q &&
          !u_dcc.u_port.u_issue.lookup_illegal_q && u_dcc.u_port.u_issue.foreign;
      unit_counts[EvSlverrGoErr] += u_dcc.u_mshr.rsp_valid_i && u_dcc.u_mshr.rsp_is_go_err;
      unit_counts[EvSlverrHbmRead] += u_dcc.u_mshr.hbm_rdata_take && u_dcc.u_mshr.hbm_rdata_i.err;

      unit_counts[EvApbRead] += apb_access && !u_dcc.apb_pwrite_i;
      unit_counts[EvApbWrite] += apb_access && u_dcc.apb_pwrite_i;
      unit_counts[EvApbPslverr] += apb_access && u_dcc.apb_pslverr_o;
    end
  end

  // internal events for the race tests, sent only while a test has the trace enabled
  longint trace_cycle = 0;

  always @(posedge clk_i) trace_cycle <= trace_cycle + 1;

  function automatic void send(chc_bhome_pkg::rtl_event_e kind, int bank, int tracker, line_t line,
                               bit write = 1'b0, bit fill = 1'b0, int count = 0, int banks = 0);
    chc_bhome_pkg::rtl_event_t entry;
    entry.kind = kind;
    entry.cycle = trace_cycle;
    entry.bank = bank;
    entry.tracker = tracker;
    entry.line = line;
    entry.write = write;
    entry.fill = fill;
    entry.count = count;
    entry.banks = banks;
    chc_bhome_pkg::chc_rtl_trace::add(int'(u_dcc.instance_id_i), entry);
  endfunction

  for (genvar b = 0; b < Banks; b++) begin : g_trace
    // fill entries of the response queue, in queue order
    bit queued_fill[$];
    int queued_tracker[$];

    always @(posedge clk_i) begin
      logic [Banks-1:0] others;
      others = u_dcc.rsp_valid & ~(Banks'(1) << b);

      if (rst_ni !== 1'b1) begin
        queued_fill.delete();
        queued_tracker.delete();
      end else begin
        if (chc_bhome_pkg::chc_rtl_trace::enabled) begin
          if (u_dcc.g_bank[b].u_bank.fill_i.valid)
            send(chc_bhome_pkg::RtlFillOffer, b, int'(u_dcc.g_bank[b].u_bank.fill_i.idx),
                 u_dcc.g_bank[b].u_bank.fill_i.line);
          if (u_dcc.g_bank[b].u_bank.fill_req && u_dcc.g_bank[b].u_bank.snp_take_o)
            send(chc_bhome_pkg::RtlFillLost, b, int'(u_dcc.g_bank[b].u_bank.fill_i.idx),
                 u_dcc.g_bank[b].u_bank.fill_i.line);
          if (u_dcc.g_bank[b].u_bank.fill_take_o)
            send(chc_bhome_pkg::RtlFillStart, b, int'(u_dcc.g_bank[b].u_bank.fill_i.idx),
                 u_dcc.g_bank[b].u_bank.fill_i.line);
          if (u_dcc.g_bank[b].u_bank.snp_take_o)
            send(chc_bhome_pkg::RtlSnoopStart, b, -1, u_dcc.g_bank[b].u_bank.snp_i.line);
          if (u_dcc.g_bank[b].u_bank.u_decide.is_fill)
            send(chc_bhome_pkg::RtlFillDecide, b,
                 int'(u_dcc.g_bank[b].u_bank.u_decide.op_i.fill_idx),
                 u_dcc.g_bank[b].u_bank.u_decide.op_i.line);
          if (u_dcc.g_bank[b].u_bank.u_decide.trk_update_o.cmd == TrkAppend)
            send(chc_bhome_pkg::RtlMerge, b, int'(u_dcc.g_bank[b].u_bank.u_decide.trk_update_o.idx),
                 u_dcc.g_bank[b].u_bank.u_decide.op_i.line,
                 u_dcc.g_bank[b].u_bank.u_decide.op_i.write);
          if (u_dcc.g_bank[b].u_bank.s4_valid_q && u_dcc.g_bank[b].u_bank.s4_q.rsp)
            send(chc_bhome_pkg::RtlRspPush, b, int'(u_dcc.g_bank[b].u_bank.s4_q.fill_idx),
                 u_dcc.g_bank[b].u_bank.s4_q.line, 1'b0, u_dcc.g_bank[b].u_bank.s4_q.fill,
                 int'(u_dcc.g_bank[b].u_bank.s4_q.rsp_count));
          if (u_dcc.rsp_valid[b] && queued_fill.size() != 0 && queued_fill[0] && others != '0)
            send(chc_bhome_pkg::RtlRspMeet, b, queued_tracker[0], '0, 1'b0, 1'b1, 0, int'(others));
        end

        // the queue is followed at all times, so that it is right when a test enables the trace
        if (u_dcc.g_bank[b].u_bank.u_rspq.pop && queued_fill.size() != 0) begin
          void'(queued_fill.pop_front());
          void'(queued_tracker.pop_front());
        end
        if (u_dcc.g_bank[b].u_bank.s4_valid_q && u_dcc.g_bank[b].u_bank.s4_q.rsp) begin
          queued_fill.push_back(u_dcc.g_bank[b].u_bank.s4_q.fill);
          queued_tracker.push_back(int'(u_dcc.g_bank[b].u_bank.s4_q.fill_idx));
        end
      end
    end
  end

endmodule
