`include "chc_assert.svh"

module chc_bank_park
  import chc_pkg::*;
  import chc_bank_pkg::*;
#(
    parameter int unsigned Width = $bits(cl_read_t),
    parameter bit Ordered = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // operations rejected in S2, new or back from here
    input logic             push_i,
    input logic [Width-1:0] push_data_i,
    input logic             wait_tracker_i,
    input logic             wait_table_i,
    input logic             wait_fill_i,

    // head operation, which leaves only once its reason has cleared
    output logic             head_valid_o,
    output logic             head_ready_o,
    output logic             head_spare_o,
    output logic [Width-1:0] head_data_o,
    input  logic             pop_i,

    // wake-up conditions
    input logic trk_spare_valid_i,
    input logic wbt_spare_valid_i,
    input logic wake_i,

    // same-line order, used only when Ordered is set
    // verilator lint_off UNUSEDSIGNAL
    input  park_line_t  push_line_i,
    input  park_count_t push_ahead_i,
    input  park_line_t  probe_line_i,
    output park_count_t probe_count_o,
    input  logic        leave_i,
    input  park_line_t  leave_line_i,
    input  logic        keep_head_i,
    // verilator lint_on UNUSEDSIGNAL

    output park_count_t count_o,
    output park_count_t trk_count_o
);

  // the wait for a fill is kept per place in flops, outside the entry
  typedef struct packed {
    logic [Width-1:0] data;
    logic wait_tracker;
    logic wait_table;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  entry_t fifo_entry;
  logic full;
  logic push_asleep;
  logic rotate;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_asleep;

  // places are handed out in push order, so the head always sits at the place of the oldest push
  park_place_t tail_place_q;
  park_place_t head_place_q;
  park_place_t next_place;
  logic [ParkDepth-1:0] asleep_q;
  logic head_asleep_q;
  logic head_asleep_d;
  logic head_behind_q;
  logic stay_asleep;
  logic next_asleep;
  logic push_lands_head;
  park_count_t trk_count_q;

  // an operation that waits for a table entry or a fill sleeps until the bank's tags change,
  // since a fill or an invalidation can make its line a hit or free a victim without an
  // eviction. one that waits for a tracker needs the spare in any case
  assign push_entry = '{
          data: push_data_i,
          wait_tracker: wait_tracker_i,
          wait_table: wait_table_i
      };
  assign push_asleep = wait_table_i || wait_fill_i;

  // a head that cannot leave goes to the tail without a bank pass, so an operation behind it
  // whose reason has cleared is not held. a push from S2 takes the cycle instead. a full read
  // park keeps its head in place, while a full ordered park must rotate, because its head can
  // wait for an older operation of its line further back. a head whose older operation is in
  // the pipeline stays, since it can leave a few cycles later
  assign rotate = head_valid_o && !head_ready_o && !push_i && (Ordered || !full) &&
      !(keep_head_i && head_behind_q);
  assign fifo_push = push_i || rotate;
  assign fifo_pop = pop_i || rotate;
  assign fifo_entry = push_i ? push_entry : head;
  assign fifo_asleep = push_i ? push_asleep : (head_asleep_q && !wake_i);

  chc_fifo #(
      .Width($bits(entry_t)),
      .Depth(ParkDepth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .push_i (fifo_push),
      .data_i (fifo_entry),
      .full_o (full),
      .pop_i  (fifo_pop),
      .valid_o(head_valid_o),
      .data_o (head),
      .count_o(count_o)
  );

  assign head_data_o = head.data;

  // sleep flag of the head, registered so that S0 sees a flop. Both candidates for the next
  // head are read from the flags, and the pop only selects between them.
  assign next_place = (head_place_q == park_place_t'(ParkDepth - 1)) ? '0 : head_place_q + 1'b1;
  assign stay_asleep = asleep_q[head_place_q];
  assign next_asleep = asleep_q[next_place];
  assign push_lands_head = fifo_push && (fifo_pop ? (tail_place_q == next_place) :
                                                    (tail_place_q == head_place_q));

  always_comb begin
    if (push_lands_head) begin
      head_asleep_d = fifo_asleep;
    end else begin
      head_asleep_d = !wake_i && (fifo_pop ? next_asleep : stay_asleep);
    end
  end

  // a head that leaves on its spare is the oldest waiter for it, while a head that a change of
  // the tags woke is only trying again. a head behind an older operation of its line waits for
  // neither
  assign head_spare_o = head_valid_o && !head_behind_q &&
      ((head.wait_tracker && trk_spare_valid_i) || (head.wait_table && wbt_spare_valid_i));
  assign head_ready_o = head_valid_o && !head_behind_q &&
      !(head.wait_tracker && !trk_spare_valid_i) &&
      !(head_asleep_q && !(head.wait_table && wbt_spare_valid_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_place_q <= '0;
      head_place_q <= '0;
      asleep_q <= '0;
      head_asleep_q <= 1'b0;
      trk_count_q <= '0;
    end else begin
      head_asleep_q <= head_asleep_d;
      if (wake_i) begin
        asleep_q <= '0;
      end
      if (fifo_push) begin
        asleep_q[tail_place_q] <= fifo_asleep;
        tail_place_q <= (tail_place_q == park_place_t'(ParkDepth - 1)) ? '0 : tail_place_q + 1'b1;
      end
      if (fifo_pop) begin
        head_place_q <= next_place;
      end
      trk_count_q <= trk_count_q + ParkCountWidth'(fifo_push && fifo_entry.wait_tracker) -
          ParkCountWidth'(fifo_pop && head.wait_tracker);
    end
  end

  assign trk_count_o = trk_count_q;

  if (Ordered) begin : g_order
    // per place, the line and the number of older operations of that line still parked or on
    // their way back. the head leaves only once that number is zero
    logic [ParkDepth-1:0] valid_q;
    park_line_t fifo_line;
    park_count_t fifo_ahead;
    park_line_t [ParkDepth-1:0] line_q;
    park_count_t [ParkDepth-1:0] ahead_q;
    park_count_t [ParkDepth-1:0] ahead_next;
    logic [ParkDepth-1:0] leave_hit;
    logic [ParkDepth-1:0] probe_hit;
    logic fifo_leave_hit;
    park_count_t fifo_ahead_next;
    park_count_t head_ahead_next;
    logic head_behind_d;

    assign fifo_line  = push_i ? push_line_i : line_q[head_place_q];
    assign fifo_ahead = push_i ? push_ahead_i : ahead_q[head_place_q];

    // an operation of the line that left drops one from its count
    for (genvar place = 0; place < ParkDepth; place++) begin : g_place
      assign leave_hit[place]  = leave_i && valid_q[place] && (line_q[place] == leave_line_i);
      assign ahead_next[place] = ahead_q[place] - ParkCountWidth'(leave_hit[place]);
      assign probe_hit[place]  = valid_q[place] && (line_q[place] == probe_line_i);
    end

    assign fifo_leave_hit  = leave_i && (fifo_line == leave_line_i);
    assign fifo_ahead_next = fifo_ahead - ParkCountWidth'(fifo_leave_hit);

    // places of the line, summed as a tree, and the push of this cycle, which is not yet in a
    // place
    localparam int unsigned Levels = $clog2(ParkDepth);
    park_count_t [Levels:0][ParkDepth-1:0] probe_sum;

    for (genvar place = 0; place < ParkDepth; place++) begin : g_leaf
      assign probe_sum[0][place] = ParkCountWidth'(probe_hit[place]);
    end
    for (genvar level = 1; level <= Levels; level++) begin : g_level
      for (genvar node = 0; node < ParkDepth; node++) begin : g_node
        if (node < (ParkDepth >> level)) begin : g_add
          assign probe_sum[level][node] = probe_sum[level-1][2*node] + probe_sum[level-1][2*node+1];
        end else begin : g_idle
          assign probe_sum[level][node] = '0;
        end
      end
    end

    assign probe_count_o = probe_sum[Levels][0] +
        ParkCountWidth'(push_i && (push_line_i == probe_line_i));

    assign head_ahead_next = push_lands_head ? fifo_ahead_next :
        (fifo_pop ? ahead_next[next_place] : ahead_next[head_place_q]);
    assign head_behind_d = head_ahead_next != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        ahead_q <= '0;
        head_behind_q <= 1'b0;
      end else begin
        head_behind_q <= head_behind_d;
        ahead_q <= ahead_next;
        if (fifo_pop) begin
          valid_q[head_place_q] <= 1'b0;
        end
        if (fifo_push) begin
          valid_q[tail_place_q] <= 1'b1;
          ahead_q[tail_place_q] <= fifo_ahead_next;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fifo_push) begin
        line_q[tail_place_q] <= fifo_line;
      end
    end

    for (genvar place = 0; place < ParkDepth; place++) begin : g_check
      `CHC_ASSERT(LeaveNeverUnderflows, leave_hit[place] |-> (ahead_q[place] != '0))
    end

    `CHC_ASSERT(PushedLeaveNeverUnderflows, (push_i && fifo_leave_hit) |-> (push_ahead_i != '0))
    `CHC_ASSERT(PopHasNoneAhead, pop_i |-> (ahead_q[head_place_q] == '0))
    `CHC_ASSERT(HeadBehindAgrees, head_valid_o |-> (head_behind_q == (ahead_q[head_place_q] != '0)))
    `CHC_ASSERT(PlacesCounted, $countones(valid_q) == int'(count_o))
    `CHC_ASSERT(AheadInRange, head_valid_o |-> (ahead_q[head_place_q] < ParkCountWidth'(ParkDepth)))
    // the probe line is unknown while S0 idles in four-state runs
    `CHC_ASSERT(ProbeInRange,
                !$isunknown(probe_line_i) |-> (probe_count_o <= ParkCountWidth'(ParkDepth)))
    `CHC_COVER(HeadBehind, head_valid_o && head_behind_q)
    `CHC_COVER(LeaveMeetsRotation, rotate && fifo_leave_hit)
    `CHC_COVER(FullParkRotates, rotate && full)
    `CHC_COVER(BehindHeadKept, head_valid_o && head_behind_q && keep_head_i && !push_i)
    `CHC_COVER(ProbeMeetsPush, push_i && (push_line_i == probe_line_i))
    `CHC_COVER(ProbeMeetsLeave, leave_i && (leave_line_i == probe_line_i))
  end else begin : g_no_order
    assign probe_count_o = '0;
    assign head_behind_q = 1'b0;
  end

  `CHC_ASSERT(NeverPushedFull, fifo_push |-> (!full || fifo_pop))
  `CHC_ASSERT(RotateNotPopped, rotate |-> !pop_i)
  `CHC_ASSERT(PopReady, pop_i |-> head_ready_o)
  `CHC_ASSERT(PlacesAgree, park_place_t'(tail_place_q - head_place_q) == park_place_t'(count_o))
  `CHC_ASSERT(HeadFlagAgrees, head_valid_o |-> (head_asleep_q == asleep_q[head_place_q]))
  `CHC_ASSERT(OneReason, push_i |-> $onehot0({wait_tracker_i, wait_table_i, wait_fill_i}))
  `CHC_ASSERT(TrackerCountInRange, trk_count_q <= count_o)
  `CHC_ASSERT(EmptyCountsNone, (count_o == '0) |-> (trk_count_q == '0))
  `CHC_ASSERT_KNOWN(ControlKnown, {head_valid_o, head_ready_o, count_o, trk_count_q})
  `CHC_COVER(ParkNotEmpty, head_valid_o)
  `CHC_COVER(ParkDeep, count_o > ParkCountWidth'(TrackerWaitLimit))
  `CHC_COVER(HeadRotates, rotate && (count_o > ParkCountWidth'(1)))
  `CHC_COVER(FullHeadWaits, full && head_valid_o && !head_ready_o)
  `CHC_COVER(HeadWaitsTracker, head_valid_o && head.wait_tracker && !trk_spare_valid_i)
  `CHC_COVER(HeadWaitsTable, head_valid_o && head.wait_table && !wbt_spare_valid_i)
  `CHC_COVER(HeadWaitsFill, head_valid_o && head_asleep_q && !head.wait_table)
  `CHC_COVER(TableWaitWoken, head_ready_o && head.wait_table && !wbt_spare_valid_i)
  `CHC_COVER(WakeMeetsHead, head_valid_o && head_asleep_q && wake_i)

endmodule
