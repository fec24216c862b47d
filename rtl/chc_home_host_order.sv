`include "chc_assert.svh"

module chc_home_host_order #(
    parameter int unsigned Entries = 32,
    parameter int unsigned Ids = 64,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned IdWidth = $clog2(Ids)
) (
    input logic clk_i,
    input logic rst_ni,

    // free entry, taken at acceptance
    output logic                  alloc_valid_o,
    output logic [EntryWidth-1:0] alloc_entry_o,
    input  logic                  push_i,
    input  logic [   IdWidth-1:0] push_id_i,
    input  logic                  push_done_i,

    // completions, several per cycle
    input logic [Entries-1:0] done_i,

    // completed entry with no older entry of its id
    output logic                  out_valid_o,
    output logic [EntryWidth-1:0] out_entry_o,
    output logic [   IdWidth-1:0] out_id_o,
    input  logic                  out_take_i,

    output logic [Entries-1:0] busy_o
);

  // every entry waits on the entry of its id accepted just before it
  logic [Entries-1:0] busy_q, busy_d;
  logic [Entries-1:0] done_q, done_d;
  logic [Entries-1:0][IdWidth-1:0] id_q, id_d;
  logic [Entries-1:0][EntryWidth-1:0] pred_q, pred_d;
  logic [Entries-1:0] pred_valid_q, pred_valid_d;
  logic [Ids-1:0][EntryWidth-1:0] tail_q, tail_d;
  logic [Ids-1:0] tail_valid_q, tail_valid_d;

  // a taken entry is freed in the next cycle, off the take path
  logic freed_q;
  logic [EntryWidth-1:0] freed_entry_q;
  logic [IdWidth-1:0] freed_id;

  logic alloc_valid_q;
  logic [EntryWidth-1:0] alloc_entry_q;
  logic [Entries-1:0] alloc_candidates;
  logic alloc_found;
  logic [EntryWidth-1:0] alloc_found_entry;
  logic alloc_load;
  logic push_has_pred;

  logic pick_valid_q;
  logic [EntryWidth-1:0] pick_entry_q;
  logic [Entries-1:0] ready;
  logic [Entries-1:0] pick_req;
  logic [Entries-1:0] pick_grant;
  logic [EntryWidth-1:0] pick_grant_entry;
  logic pick_found;
  logic pick_load;

  // lowest set bit by a log-depth prefix or
  function automatic logic [EntryWidth-1:0] lowest_entry(logic [Entries-1:0] vector);
    logic [Entries-1:0] seen;
    logic [Entries-1:0] lowest;
    logic [EntryWidth-1:0] index;
    seen = vector;
    for (int unsigned step = 1; step < Entries; step *= 2) begin
      seen |= seen << step;
    end
    lowest = vector & ~(seen << 1);
    index  = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      index |= lowest[i] ? EntryWidth'(i) : '0;
    end
    return index;
  endfunction

  // free entry, picked a cycle ahead
  always_comb begin
    alloc_candidates = ~busy_q;
    if (alloc_valid_q) begin
      alloc_candidates[alloc_entry_q] = 1'b0;
    end
  end

  assign alloc_found = (alloc_candidates != '0);
  assign alloc_found_entry = lowest_entry(alloc_candidates);
  assign alloc_load = !alloc_valid_q || push_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_entry_q <= '0;
    end else if (alloc_load) begin
      alloc_valid_q <= alloc_found;
      alloc_entry_q <= alloc_found_entry;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_entry_o = alloc_entry_q;

  // output pick, round robin over the heads of their ids that are done
  assign ready = busy_q & done_q & ~pred_valid_q;

  always_comb begin
    pick_req = ready;
    if (pick_valid_q) begin
      pick_req[pick_entry_q] = 1'b0;
    end
    if (freed_q) begin
      pick_req[freed_entry_q] = 1'b0;
    end
  end

  assign pick_load = !pick_valid_q || out_take_i;

  chc_rr_arb #(
      .N(Entries)
  ) u_pick (
      .clk_i,
      .rst_ni,
      .req_i      (pick_req),
      .advance_i  (pick_load),
      .grant_o    (pick_grant),
      .grant_idx_o(pick_grant_entry),
      .valid_o    (pick_found)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
      freed_q <= 1'b0;
      freed_entry_q <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= pick_found;
        pick_entry_q <= pick_grant_entry;
      end
      freed_q <= out_take_i;
      freed_entry_q <= pick_entry_q;
    end
  end

  assign out_valid_o = pick_valid_q;
  assign out_entry_o = pick_entry_q;
  assign out_id_o = id_q[pick_entry_q];
  assign busy_o = busy_q;

  // entry state
  assign freed_id = id_q[freed_entry_q];
  assign push_has_pred = tail_valid_q[push_id_i] &&
                         !(freed_q && (tail_q[push_id_i] == freed_entry_q));

  always_comb begin
    busy_d = busy_q;
    done_d = done_q | done_i;
    id_d = id_q;
    pred_d = pred_q;
    pred_valid_d = pred_valid_q;
    tail_d = tail_q;
    tail_valid_d = tail_valid_q;

    // release the entry taken last cycle and its successor
    if (freed_q) begin
      busy_d[freed_entry_q] = 1'b0;
      done_d[freed_entry_q] = 1'b0;
      if (tail_q[freed_id] == freed_entry_q) begin
        tail_valid_d[freed_id] = 1'b0;
      end
      for (int unsigned i = 0; i < Entries; i++) begin
        if (pred_q[i] == freed_entry_q) begin
          pred_valid_d[i] = 1'b0;
        end
      end
    end

    // append behind the youngest entry of the id
    if (push_i) begin
      busy_d[alloc_entry_q] = 1'b1;
      done_d[alloc_entry_q] = push_done_i;
      id_d[alloc_entry_q] = push_id_i;
      pred_d[alloc_entry_q] = tail_q[push_id_i];
      pred_valid_d[alloc_entry_q] = push_has_pred;
      tail_d[push_id_i] = alloc_entry_q;
      tail_valid_d[push_id_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      id_q <= '0;
      pred_q <= '0;
      pred_valid_q <= '0;
      tail_q <= '0;
      tail_valid_q <= '0;
    end else begin
      busy_q <= busy_d;
      done_q <= done_d;
      id_q <= id_d;
      pred_q <= pred_d;
      pred_valid_q <= pred_valid_d;
      tail_q <= tail_d;
      tail_valid_q <= tail_valid_d;
    end
  end

`ifdef CHC_SVA_ON
  // at most one entry per id has no predecessor
  function automatic logic heads_unique(logic [Entries-1:0] heads,
                                        logic [Entries-1:0][IdWidth-1:0] ids);
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (heads[i] && heads[j] && (ids[i] == ids[j])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  for (genvar entry = 0; entry < Entries; entry++) begin : g_check_entry
    `CHC_ASSERT(PredIsBusySameId,
                pred_valid_q[entry] |->
                (busy_q[entry] && busy_q[pred_q[entry]] && (id_q[pred_q[entry]] == id_q[entry])))
    `CHC_ASSERT(PredNotSelf, pred_valid_q[entry] |-> (pred_q[entry] != EntryWidth'(entry)))
  end

  for (genvar id = 0; id < Ids; id++) begin : g_check_id
    `CHC_ASSERT(TailIsBusySameId,
                tail_valid_q[id] |-> (busy_q[tail_q[id]] && (id_q[tail_q[id]] == IdWidth'(id))))
  end

  `CHC_ASSERT(OneHeadPerId, heads_unique(busy_q & ~pred_valid_q, id_q))
`endif

  `CHC_ASSERT(PushHasEntry, push_i |-> alloc_valid_q)
  `CHC_ASSERT(AllocIsFree, alloc_valid_q |-> !busy_q[alloc_entry_q])
  `CHC_ASSERT(DoneOnWaiting, (done_i & ~(busy_q & ~done_q)) == '0)
  `CHC_ASSERT(DoneNotPushed, push_i |-> !done_i[alloc_entry_q])
  `CHC_ASSERT(TakeWhenValid, out_take_i |-> out_valid_o)
  `CHC_ASSERT(OutHeld, (out_valid_o && !out_take_i) |=> (out_valid_o && $stable(out_entry_o)
                       && $stable(out_id_o)))
  `CHC_ASSERT(
      PickIsReadyHead,
      pick_valid_q |-> (busy_q[pick_entry_q] && done_q[pick_entry_q] && !pred_valid_q[pick_entry_q]))
  `CHC_ASSERT(PickNotFreed, (pick_valid_q && freed_q) |-> (pick_entry_q != freed_entry_q))
  `CHC_ASSERT(PickGrantAgrees, pick_found |-> pick_grant[pick_grant_entry])
  `CHC_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `CHC_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `CHC_COVER(Exhausted, !alloc_valid_q)
  `CHC_COVER(ChainedOnId, push_i && push_has_pred)
  `CHC_COVER(PushBehindFreed,
             push_i && freed_q && tail_valid_q[push_id_i] && (tail_q[push_id_i] == freed_entry_q))
  `CHC_COVER(TakeBackToBack, out_take_i && freed_q)

endmodule
