`include "chc_assert.svh"

module chc_port_order #(
    parameter int unsigned Entries = 128,
    parameter int unsigned Ids = 64,
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned IdWidth = $clog2(Ids)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [   IdWidth-1:0] push_id_i,
    input  logic [EntryWidth-1:0] push_entry_i,
    input  logic                  done_i,
    input  logic [EntryWidth-1:0] done_entry_i,
    output logic                  out_valid_o,
    output logic [   IdWidth-1:0] out_id_o,
    output logic [EntryWidth-1:0] out_entry_o,
    input  logic                  out_take_i,
    output logic [   Entries-1:0] pending_o
);

  // per-id lists
  logic [Ids-1:0][EntryWidth-1:0] head_q, head_d;
  logic [Ids-1:0][EntryWidth-1:0] tail_q, tail_d;
  logic [Ids-1:0] used_q, used_d;
  logic [Ids-1:0] head_ready_q, head_ready_d;

  // per-entry links and flags
  logic [Entries-1:0][EntryWidth-1:0] next_q, next_d;
  logic [Entries-1:0][EntryWidth-1:0] prev_q, prev_d;
  logic [Entries-1:0][IdWidth-1:0] id_q, id_d;
  logic [Entries-1:0] busy_q, busy_d;
  logic [Entries-1:0] ready_q, ready_d;
  logic [Entries-1:0] next_ready_q, next_ready_d;

  // appends are registered to keep them off the pop path
  logic push_q;
  logic [IdWidth-1:0] push_id_q;
  logic [EntryWidth-1:0] push_entry_q;

  // the oldest ready entry of one id is picked a cycle before r or b takes
  // it, so the take does not wait on the round robin over 64 ids
  logic pick_valid_q;
  logic [IdWidth-1:0] pick_id_q;
  logic [Ids-1:0] pick_grant_q;
  logic [EntryWidth-1:0] pick_entry_q;

  logic [Ids-1:0] single;
  logic [Ids-1:0] other_req;
  logic [Ids-1:0] other_grant;
  logic [IdWidth-1:0] other_id;
  logic other_valid;
  logic [EntryWidth-1:0] other_entry;
  logic other_load;
  logic load;

  logic [EntryWidth-1:0] pop_entry;
  logic pop_last;
  logic pop_advance;
  logic [EntryWidth-1:0] pop_next;
  logic pop_next_ready;
  logic pop_continue;
  logic next_done_now;
  logic push_empty;
  logic [EntryWidth-1:0] push_tail;
  logic done_is_head;
  logic [IdWidth-1:0] done_id;
  logic [EntryWidth-1:0] done_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      push_id_q <= '0;
      push_entry_q <= '0;
    end else begin
      push_q <= push_i;
      push_id_q <= push_id_i;
      push_entry_q <= push_entry_i;
    end
  end

  // take of the picked head
  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      single[i] = (head_q[i] == tail_q[i]);
    end
  end

  assign pop_entry = pick_entry_q;
  assign pop_last = |(pick_grant_q & single);
  assign pop_advance = out_take_i && !pop_last;
  assign pop_next = next_q[pop_entry];

  // next_ready of an entry says its successor is done, so the head can
  // advance every cycle without a second lookup
  assign pop_next_ready = next_ready_q[pop_entry];
  assign next_done_now = done_i && !pop_last && (done_entry_i == pop_next);
  assign pop_continue = out_take_i && !pop_last && (pop_next_ready || next_done_now);

  // next pick, round robin over the ids whose oldest entry is ready, by
  // groups of eight ids. The id in the pick register was granted last and so
  // has the lowest priority. It is picked again only when no other id is
  // ready, which keeps the late successor check off the round robin.
  assign other_req = head_ready_q & ~pick_grant_q;

  chc_group_arb #(
      .N(Ids)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (other_req),
      .advance_i  (other_load),
      .grant_o    (other_grant),
      .grant_idx_o(other_id),
      .valid_o    (other_valid)
  );

  always_comb begin
    other_entry = '0;
    for (int unsigned i = 0; i < Ids; i++) begin
      other_entry |= other_grant[i] ? head_q[i] : '0;
    end
  end

  assign other_load = other_valid && (!pick_valid_q || out_take_i);
  assign load = other_load || pop_continue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_id_q <= '0;
      pick_grant_q <= '0;
      pick_entry_q <= '0;
    end else if (load) begin
      pick_valid_q <= 1'b1;
      if (other_valid) begin
        pick_id_q <= other_id;
        pick_grant_q <= other_grant;
        pick_entry_q <= other_entry;
      end else begin
        pick_entry_q <= pop_next;
      end
    end else if (out_take_i) begin
      pick_valid_q <= 1'b0;
      pick_grant_q <= '0;
    end
  end

  assign out_valid_o = pick_valid_q;
  assign out_id_o = pick_id_q;
  assign out_entry_o = pick_entry_q;

  // an entry is the head of its list when the list head points back at it
  assign done_id = id_q[done_entry_i];
  assign done_is_head = (head_q[done_id] == done_entry_i);
  assign done_prev = prev_q[done_entry_i];

  assign push_tail = tail_q[push_id_q];
  assign push_empty = !used_q[push_id_q] || (out_take_i && pick_grant_q[push_id_q] && pop_last);

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    used_d = used_q;
    head_ready_d = head_ready_q;
    next_d = next_q;
    prev_d = prev_q;
    id_d = id_q;
    busy_d = busy_q;
    ready_d = ready_q;
    next_ready_d = next_ready_q;

    // response in
    if (done_i) begin
      ready_d[done_entry_i] = 1'b1;
      if (done_is_head) begin
        head_ready_d[done_id] = 1'b1;
      end else begin
        next_ready_d[done_prev] = 1'b1;
      end
    end

    // oldest entry out
    if (out_take_i) begin
      busy_d[pop_entry]  = 1'b0;
      ready_d[pop_entry] = 1'b0;
      for (int unsigned i = 0; i < Ids; i++) begin
        if (pick_grant_q[i]) begin
          used_d[i] = !pop_last;
          head_d[i] = pop_next;
          head_ready_d[i] = pop_continue;
        end
      end
    end

    // append
    if (push_q) begin
      busy_d[push_entry_q] = 1'b1;
      ready_d[push_entry_q] = 1'b0;
      next_ready_d[push_entry_q] = 1'b0;
      id_d[push_entry_q] = push_id_q;
      tail_d[push_id_q] = push_entry_q;
      if (push_empty) begin
        head_d[push_id_q] = push_entry_q;
        used_d[push_id_q] = 1'b1;
        head_ready_d[push_id_q] = 1'b0;
      end else begin
        next_d[push_tail] = push_entry_q;
        prev_d[push_entry_q] = push_tail;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      head_ready_q <= '0;
      next_q <= '0;
      prev_q <= '0;
      id_q <= '0;
      busy_q <= '0;
      ready_q <= '0;
      next_ready_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      used_q <= used_d;
      head_ready_q <= head_ready_d;
      next_q <= next_d;
      prev_q <= prev_d;
      id_q <= id_d;
      busy_q <= busy_d;
      ready_q <= ready_d;
      next_ready_q <= next_ready_d;
    end
  end

  // an append still in its register counts as pending
  always_comb begin
    pending_o = busy_q & ~ready_q;
    if (push_q) begin
      pending_o[push_entry_q] = 1'b1;
    end
  end

  `CHC_ASSERT(AppendFreeEntry, push_q |-> !busy_q[push_entry_q])
  `CHC_ASSERT(AppendNotTaken, push_q |-> !(out_take_i && pop_entry == push_entry_q))
  `CHC_ASSERT(AppendRegisteredFree, (push_i && push_q) |-> (push_entry_i != push_entry_q))
  `CHC_ASSERT(DoneOnPending, done_i |-> (busy_q[done_entry_i] && !ready_q[done_entry_i]))
  `CHC_ASSERT(TakeWhenValid, out_take_i |-> out_valid_o)
  `CHC_ASSERT(
      PickIsReadyHead,
      pick_valid_q |-> (used_q[pick_id_q] && head_ready_q[pick_id_q] && (head_q[pick_id_q] == pick_entry_q)))
  `CHC_ASSERT(PickGrantMatchesId, pick_grant_q == (pick_valid_q ? (Ids'(1) << pick_id_q) : '0))
  `CHC_ASSERT(NextDoneIsSuccessor,
              (out_take_i && next_done_now) |-> (!done_is_head && (done_prev == pop_entry)))
  `CHC_ASSERT(TakeReadyHead, out_take_i |-> (busy_q[pop_entry] && ready_q[pop_entry]))
  `CHC_ASSERT(TakeMatchesId, out_take_i |-> (id_q[pop_entry] == out_id_o))
  `CHC_ASSERT(ReadyHeadsUsed, (head_ready_q & ~used_q) == '0)
  `CHC_ASSERT(ReadyFlagsBusy, (ready_q & ~busy_q) == '0)
  `CHC_ASSERT(NextBusy, pop_advance |-> busy_q[pop_next])
  `CHC_ASSERT(NextSameId, pop_advance |-> (id_q[pop_next] == out_id_o))
  `CHC_ASSERT(NextLinksBack, pop_advance |-> (prev_q[pop_next] == pop_entry))
  `CHC_ASSERT(NextReadyAgrees, pop_advance |-> (pop_next_ready == ready_q[pop_next]))
  `CHC_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `CHC_COVER(PopAndAppendSameId, out_take_i && push_q && (push_id_q == out_id_o))
  `CHC_COVER(PopLastAndAppendSameId, out_take_i && push_q && (push_id_q == out_id_o) && pop_last)
  `CHC_COVER(DoneOfNextWhilePopped, out_take_i && next_done_now)
  `CHC_COVER(SameIdBackToBack, pop_continue && !other_valid)
  `CHC_COVER(OtherIdBeforeSuccessor, pop_continue && other_valid)

endmodule
