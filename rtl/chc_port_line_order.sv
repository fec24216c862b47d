`include "chc_assert.svh"

module chc_port_line_order
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // beats from the read channel
    input  logic    beat_valid_i,
    input  line_t   beat_line_i,
    input  axi_id_t beat_id_i,
    input  logic    beat_illegal_i,
    input  slot_t   beat_slot_i,
    output logic    beat_take_o,

    // beats to the issue stage
    output logic  issue_valid_o,
    output line_t issue_line_o,
    output logic  issue_illegal_o,
    output slot_t issue_slot_o,
    input  logic  issue_take_i,

    // read completions
    input logic  done_i,
    input slot_t done_slot_i
);

  localparam int unsigned CountWidth = $clog2(ReadSlots + 1);

  // input register
  logic in_valid_q;
  line_t in_line_q;
  axi_id_t in_id_q;
  logic in_illegal_q;
  slot_t in_slot_q;
  logic in_leave;
  logic record;

  // per-slot state
  logic [ReadSlots-1:0] live_q, live_d;
  logic [ReadSlots-1:0] tail_q, tail_d;
  logic [ReadSlots-1:0] has_next_q, has_next_d;
  line_t [ReadSlots-1:0] line_q;
  axi_id_t [ReadSlots-1:0] id_q;
  slot_t [ReadSlots-1:0] next_q;

  // search
  logic [ReadSlots-1:0] done_hit;
  logic [ReadSlots-1:0] same_key;
  logic [ReadSlots-1:0] match;
  logic hold;

  // released beats
  logic release_push;
  logic release_full;
  logic release_valid;
  slot_t release_slot;
  logic release_pop;
  logic [CountWidth-1:0] release_count;
  logic [CountWidth-1:0] held_count_q;

  // search of the live tails
  always_comb begin
    for (int unsigned slot = 0; slot < ReadSlots; slot++) begin
      done_hit[slot] = done_i && (done_slot_i == SlotWidth'(slot));
      same_key[slot] = tail_q[slot] && (line_q[slot] == in_line_q) && (id_q[slot] == in_id_q);
    end
  end

  // a tail that completes in this cycle no longer looks at its successor, so
  // the beat is not linked behind it and goes straight on
  assign match = same_key & ~done_hit;

  assign hold = in_valid_q && !in_illegal_q && (match != '0);

  // released beats are older than the beat in the input register
  assign issue_valid_o = release_valid || (in_valid_q && !hold);
  assign issue_line_o = release_valid ? line_q[release_slot] : in_line_q;
  assign issue_illegal_o = !release_valid && in_illegal_q;
  assign issue_slot_o = release_valid ? release_slot : in_slot_q;
  assign release_pop = issue_take_i && release_valid;

  assign in_leave = in_valid_q && (hold || (issue_take_i && !release_valid));
  assign beat_take_o = beat_valid_i && (!in_valid_q || in_leave);
  assign record = in_leave && !in_illegal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_line_q <= '0;
      in_id_q <= '0;
      in_illegal_q <= 1'b0;
      in_slot_q <= '0;
    end else begin
      if (beat_take_o) begin
        in_valid_q <= 1'b1;
        in_line_q <= beat_line_i;
        in_id_q <= beat_id_i;
        in_illegal_q <= beat_illegal_i;
        in_slot_q <= beat_slot_i;
      end else if (in_leave) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  // completion, link and record
  always_comb begin
    live_d = live_q;
    tail_d = tail_q;
    has_next_d = has_next_q;
    if (done_i) begin
      live_d[done_slot_i] = 1'b0;
      tail_d[done_slot_i] = 1'b0;
      has_next_d[done_slot_i] = 1'b0;
    end
    if (hold) begin
      tail_d &= ~match;
      has_next_d |= match;
    end
    if (record) begin
      live_d[in_slot_q] = 1'b1;
      tail_d[in_slot_q] = 1'b1;
      has_next_d[in_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      tail_q <= '0;
      has_next_q <= '0;
    end else begin
      live_q <= live_d;
      tail_q <= tail_d;
      has_next_q <= has_next_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record) begin
      line_q[in_slot_q] <= in_line_q;
      id_q[in_slot_q]   <= in_id_q;
    end
    for (int unsigned slot = 0; slot < ReadSlots; slot++) begin
      if (hold && match[slot]) begin
        next_q[slot] <= in_slot_q;
      end
    end
  end

  // a slot is released at most once while live, so the fifo cannot overflow
  assign release_push = done_i && has_next_q[done_slot_i];

  chc_fifo #(
      .Width(SlotWidth),
      .Depth(ReadSlots)
  ) u_release (
      .clk_i,
      .rst_ni,
      .push_i (release_push),
      .data_i (next_q[done_slot_i]),
      .full_o (release_full),
      .pop_i  (release_pop),
      .valid_o(release_valid),
      .data_o (release_slot),
      .count_o(release_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_q + CountWidth'(hold) - CountWidth'(release_pop);
    end
  end

  `CHC_ASSERT(OneTailPerKey, in_valid_q |-> $onehot0(same_key))
  `CHC_ASSERT(TailIsLive, (tail_q & ~live_q) == '0)
  `CHC_ASSERT(SuccessorBehindLive, (has_next_q & ~live_q) == '0)
  `CHC_ASSERT(HeldBehindLive, hold |-> ((match & ~live_q) == '0))
  `CHC_ASSERT(RecordFreeSlot, record |-> !live_q[in_slot_q])
  `CHC_ASSERT(ReleaseNoOverflow, release_push |-> !release_full)
  `CHC_ASSERT(ReleasedIsLive, release_valid |-> live_q[release_slot])
  `CHC_ASSERT(HeldCountAgrees, held_count_q == CountWidth'($countones(has_next_q)) + release_count)
  `CHC_ASSERT(IdleHoldsNothing, (live_q == '0) |-> (held_count_q == '0))
  `CHC_ASSERT(TakeWithValid, beat_take_o |-> beat_valid_i)
  `CHC_ASSERT(IssueTakeWithValid, issue_take_i |-> issue_valid_o)
  `CHC_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)
  `CHC_COVER(BeatHeld, hold)
  `CHC_COVER(BeatReleased, release_push)
  `CHC_COVER(DoneInMatchCycle, in_valid_q && !in_illegal_q && ((same_key & done_hit) != '0))
  `CHC_COVER(ReleaseBeforeNewBeat, release_valid && in_valid_q && !hold)

endmodule
