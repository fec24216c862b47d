`include "chc_assert.svh"

module chc_bank_park
  import chc_pkg::*;
  import chc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // reads rejected in S2, new or replayed from here
    input logic     push_i,
    input cl_read_t push_op_i,
    input logic     wait_tracker_i,
    input logic     wait_table_i,
    input logic     wait_fill_i,

    // head read, which leaves only once its reason has cleared
    output logic     head_valid_o,
    output logic     head_ready_o,
    output logic     head_spare_o,
    output cl_read_t head_op_o,
    input  logic     pop_i,

    // wake-up conditions
    input logic trk_spare_valid_i,
    input logic wbt_spare_valid_i,
    input logic wake_i,

    output logic [ParkCountWidth-1:0] count_o,
    output logic [ParkCountWidth-1:0] trk_count_o
);

  park_entry_t push_entry;
  park_entry_t head;
  park_entry_t fifo_entry;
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
  logic stay_asleep;
  logic next_asleep;
  logic push_lands_head;
  logic [ParkCountWidth-1:0] trk_count_q;

  // a read that waits for a table entry or a fill sleeps until the bank's tags change, since a
  // fill or an invalidation can make its line a hit or free a victim without an eviction. a read
  // that waits for a tracker needs the spare in any case
  assign push_entry = '{op: push_op_i, wait_tracker: wait_tracker_i, wait_table: wait_table_i};
  assign push_asleep = wait_table_i || wait_fill_i;

  // a head that cannot leave goes to the tail without a bank pass, so a read behind it whose
  // reason has cleared is not held. a push from S2 takes the cycle instead, and a full park keeps
  // its head in place, because the FIFO takes no push while full even with a pop
  assign rotate = head_valid_o && !head_ready_o && !push_i && !full;
  assign fifo_push = push_i || rotate;
  assign fifo_pop = pop_i || rotate;
  assign fifo_entry = push_i ? push_entry : head;
  assign fifo_asleep = push_i ? push_asleep : (head_asleep_q && !wake_i);

  chc_fifo #(
      .Width($bits(park_entry_t)),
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

  assign head_op_o = head.op;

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
  // the tags woke is only trying again
  assign head_spare_o = head_valid_o && ((head.wait_tracker && trk_spare_valid_i) ||
                                         (head.wait_table && wbt_spare_valid_i));
  assign head_ready_o = head_valid_o && !(head.wait_tracker && !trk_spare_valid_i) &&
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

  `CHC_ASSERT(NeverPushedFull, fifo_push |-> !full)
  `CHC_ASSERT(RotateNotPopped, rotate |-> !pop_i)
  `CHC_ASSERT(PopReady, pop_i |-> head_ready_o)
  `CHC_ASSERT(PlacesAgree, park_place_t'(tail_place_q - head_place_q) == park_place_t'(count_o))
  `CHC_ASSERT(HeadFlagAgrees, head_valid_o |-> (head_asleep_q == asleep_q[head_place_q]))
  `CHC_ASSERT(OneReason, push_i |-> $onehot0({wait_tracker_i, wait_table_i, wait_fill_i}))
  `CHC_ASSERT(TrackerCountInRange, trk_count_q <= count_o)
  `CHC_ASSERT(EmptyCountsNone, (count_o == '0) |-> (trk_count_q == '0))
  `CHC_ASSERT_KNOWN(ControlKnown, {head_valid_o, head_ready_o, count_o, trk_count_q})
  `CHC_COVER(ParkNotEmpty, head_valid_o)
  `CHC_COVER(ParkDeep, count_o > ParkCountWidth'(ReplayDepth))
  `CHC_COVER(HeadRotates, rotate && (count_o > ParkCountWidth'(1)))
  `CHC_COVER(FullHeadWaits, full && head_valid_o && !head_ready_o)
  `CHC_COVER(HeadWaitsTracker, head_valid_o && head.wait_tracker && !trk_spare_valid_i)
  `CHC_COVER(HeadWaitsTable, head_valid_o && head.wait_table && !wbt_spare_valid_i)
  `CHC_COVER(HeadWaitsFill, head_valid_o && head_asleep_q && !head.wait_table)
  `CHC_COVER(TableWaitWoken, head_ready_o && head.wait_table && !wbt_spare_valid_i)
  `CHC_COVER(WakeMeetsHead, head_valid_o && head_asleep_q && wake_i)

endmodule
