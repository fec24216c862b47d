`include "chc_assert.svh"

module chc_home_link_lists #(
    parameter  int unsigned Entries  = 16,
    parameter  int unsigned Queues   = 5,
    localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // one entry taken per cycle, by the queue of the one-hot push
    input  logic [  Queues-1:0] push_i,
    output logic [IdxWidth-1:0] push_idx_o,
    output logic                full_o,

    // heads, each freed by its own pop
    input  logic [Queues-1:0]               pop_i,
    output logic [Queues-1:0]               valid_o,
    output logic [Queues-1:0][IdxWidth-1:0] head_o
);

  typedef logic [IdxWidth-1:0] idx_t;

  logic [Entries-1:0] free_q, free_d;
  idx_t [Entries-1:0] next_q, next_d;
  idx_t [Queues-1:0] head_q, head_d;
  idx_t [Queues-1:0] tail_q, tail_d;
  logic [Queues-1:0] valid_q, valid_d;

  logic [Queues-1:0] do_push;
  logic [Queues-1:0] do_pop;

  // lowest free entry
  always_comb begin
    push_idx_o = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        push_idx_o = idx_t'(i);
      end
    end
  end

  assign full_o  = (free_q == '0);
  assign do_push = (full_o || flush_i) ? '0 : push_i;
  assign do_pop  = pop_i & valid_q;

  always_comb begin
    free_d  = free_q;
    next_d  = next_q;
    head_d  = head_q;
    tail_d  = tail_q;
    valid_d = valid_q;

    // pops first, so that a push sees a queue that has just emptied
    for (int q = 0; q < Queues; q++) begin
      if (do_pop[q]) begin
        free_d[head_q[q]] = 1'b1;
        if (head_q[q] == tail_q[q]) begin
          valid_d[q] = 1'b0;
        end else begin
          head_d[q] = next_q[head_q[q]];
        end
      end
    end

    // link the new entry behind the tail
    for (int q = 0; q < Queues; q++) begin
      if (do_push[q]) begin
        free_d[push_idx_o] = 1'b0;
        if (valid_d[q]) begin
          next_d[tail_q[q]] = push_idx_o;
        end else begin
          head_d[q] = push_idx_o;
        end
        tail_d[q]  = push_idx_o;
        valid_d[q] = 1'b1;
      end
    end

    if (flush_i) begin
      free_d  = '1;
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '1;
      next_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      valid_q <= '0;
    end else begin
      free_q  <= free_d;
      next_q  <= next_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      valid_q <= valid_d;
    end
  end

  assign valid_o = valid_q;
  assign head_o  = head_q;

  // parameters
  if (Entries < 2 || Queues < 1) begin : g_bad_size
    $error("lists need two entries and one queue");
  end

  // handshakes and bounds
  `CHC_ASSERT_KNOWN(ControlKnown, {push_i, pop_i, flush_i})
  `CHC_ASSERT(OnePush, $onehot0(push_i))
  `CHC_ASSERT(NoPushWhenFull, push_i != '0 && !flush_i |-> !full_o)
  `CHC_ASSERT(NoPopWhenEmpty, pop_i != '0 && !flush_i |-> (pop_i & ~valid_q) == '0)

  // every entry is free or in exactly one queue
  for (genvar q = 0; q < Queues; q++) begin : g_check_queue
    `CHC_ASSERT(HeadTaken, valid_q[q] |-> !free_q[head_q[q]])
    `CHC_ASSERT(TailTaken, valid_q[q] |-> !free_q[tail_q[q]])
    `CHC_ASSERT(HeadHeld, valid_q[q] && !pop_i[q] && !flush_i |=> valid_q[q] && $stable(head_q[q]))
  end
  `CHC_ASSERT(EntriesAccounted, $countones(~free_q) >= $countones(valid_q))
  `CHC_ASSERT(NoneTakenWhenEmpty, (valid_q == '0) |-> (free_q == '1))
  `CHC_PROVE(ProveNoneTakenWhenEmpty, (valid_q != '0) || (free_q == '1))

endmodule
