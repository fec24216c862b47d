`include "chc_assert.svh"

module chc_bank_replay
  import chc_pkg::*;
  import chc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // first rejection of a cluster operation in S2
    input logic    alloc_i,
    input cl_ctl_t alloc_op_i,
    input data_t   alloc_data_i,
    input strb_t   alloc_strb_i,
    input logic    wait_tracker_i,
    input logic    wait_table_i,
    input logic    wait_fill_i,

    // outcome of a replayed operation in S2
    input logic         rearm_i,
    input logic         retire_i,
    input replay_slot_t outcome_slot_i,

    // oldest ready operation, whose payload follows the pop by a cycle
    output logic         head_valid_o,
    output replay_slot_t head_slot_o,
    output cl_ctl_t      head_op_o,
    input  logic         pop_i,
    output data_t        pop_data_o,
    output strb_t        pop_strb_o,

    // wake-up conditions
    input logic trk_spare_valid_i,
    input logic wbt_spare_valid_i,
    input logic fill_done_i,

    // line lookups for the input queue head and for S2
    input  line_t [                 1:0] probe_line_i,
    output logic  [                 1:0] probe_hit_o,
    output logic  [ReplayCountWidth-1:0] count_o
);

  typedef struct packed {
    data_t data;
    strb_t strb;
  } payload_t;

  logic [ReplayDepth-1:0] valid_q;
  logic [ReplayDepth-1:0] inflight_q;
  logic [ReplayDepth-1:0] wait_tracker_q;
  logic [ReplayDepth-1:0] wait_table_q;
  logic [ReplayDepth-1:0] wait_fill_q;
  cl_ctl_t [ReplayDepth-1:0] op_q;

  // older_q[i][j] is set when entry i was queued before entry j, same_q[i][j] when both
  // hold one line
  logic [ReplayDepth-1:0][ReplayDepth-1:0] older_q;
  logic [ReplayDepth-1:0][ReplayDepth-1:0] same_q;

  logic [ReplayDepth-1:0] blocked;
  logic [ReplayDepth-1:0] ready;
  logic [ReplayDepth-1:0] head;
  logic [ReplayDepth-1:0] alloc_same;
  replay_slot_t alloc_slot;
  payload_t rd_payload;
  payload_t wr_payload;

  // free slot
  always_comb begin
    alloc_slot = '0;
    for (int slot = ReplayDepth - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        alloc_slot = replay_slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      alloc_same[slot] = valid_q[slot] && (op_q[slot].line == alloc_op_i.line);
    end
  end

  // an entry waits for its cause to clear and for every older entry of its line
  always_comb begin
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      blocked[slot] = 1'b0;
      for (int unsigned other = 0; other < ReplayDepth; other++) begin
        if (valid_q[other] && older_q[other][slot] && same_q[other][slot]) begin
          blocked[slot] = 1'b1;
        end
      end
      ready[slot] = valid_q[slot] && !inflight_q[slot] && !blocked[slot] &&
          (!wait_tracker_q[slot] || trk_spare_valid_i) &&
          (!wait_table_q[slot] || wbt_spare_valid_i) && !wait_fill_q[slot];
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      head[slot] = ready[slot];
      for (int unsigned other = 0; other < ReplayDepth; other++) begin
        if (ready[other] && older_q[other][slot]) begin
          head[slot] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_slot_o = '0;
    for (int slot = ReplayDepth - 1; slot >= 0; slot--) begin
      if (head[slot]) begin
        head_slot_o = replay_slot_t'(slot);
      end
    end
  end

  assign head_valid_o = ready != '0;
  assign head_op_o = op_q[head_slot_o];

  always_comb begin
    for (int unsigned probe = 0; probe < 2; probe++) begin
      probe_hit_o[probe] = 1'b0;
      for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
        if (valid_q[slot] && (op_q[slot].line == probe_line_i[probe])) begin
          probe_hit_o[probe] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      count_o = count_o + ReplayCountWidth'(valid_q[slot]);
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      inflight_q <= '0;
      wait_tracker_q <= '0;
      wait_table_q <= '0;
      wait_fill_q <= '0;
      older_q <= '0;
      same_q <= '0;
    end else begin
      if (fill_done_i) begin
        wait_fill_q <= '0;
      end
      if (pop_i) begin
        inflight_q[head_slot_o] <= 1'b1;
      end
      if (retire_i) begin
        valid_q[outcome_slot_i] <= 1'b0;
        inflight_q[outcome_slot_i] <= 1'b0;
      end
      if (rearm_i) begin
        inflight_q[outcome_slot_i] <= 1'b0;
        wait_tracker_q[outcome_slot_i] <= wait_tracker_i;
        wait_table_q[outcome_slot_i] <= wait_table_i;
        wait_fill_q[outcome_slot_i] <= wait_fill_i;
      end
      if (alloc_i) begin
        valid_q[alloc_slot] <= 1'b1;
        inflight_q[alloc_slot] <= 1'b0;
        wait_tracker_q[alloc_slot] <= wait_tracker_i;
        wait_table_q[alloc_slot] <= wait_table_i;
        wait_fill_q[alloc_slot] <= wait_fill_i;
        for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
          older_q[slot][alloc_slot] <= valid_q[slot];
          older_q[alloc_slot][slot] <= 1'b0;
          same_q[slot][alloc_slot]  <= alloc_same[slot];
          same_q[alloc_slot][slot]  <= alloc_same[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      op_q[alloc_slot] <= alloc_op_i;
    end
  end

  assign wr_payload = '{data: alloc_data_i, strb: alloc_strb_i};

  chc_ram_1r1w #(
      .Depth(ReplayDepth),
      .Width($bits(payload_t))
  ) u_payload (
      .clk_i,
      .rst_ni,
      .rd_en_i  (pop_i),
      .rd_addr_i(head_slot_o),
      .rd_data_o(rd_payload),
      .wr_en_i  (alloc_i),
      .wr_addr_i(alloc_slot),
      .wr_data_i(wr_payload)
  );

  assign pop_data_o = rd_payload.data;
  assign pop_strb_o = rd_payload.strb;

  `CHC_ASSERT(NoOverflow, alloc_i |-> (valid_q != '1))
  `CHC_ASSERT(PopReady, pop_i |-> head_valid_o)
  `CHC_ASSERT(OutcomeInflight,
              (rearm_i || retire_i) |-> valid_q[outcome_slot_i] && inflight_q[outcome_slot_i])
  `CHC_ASSERT(OneOutcome, !(alloc_i && (rearm_i || retire_i)) && !(rearm_i && retire_i))
  `CHC_ASSERT(PayloadNoCollision, !(pop_i && alloc_i && (head_slot_o == alloc_slot)))
  `CHC_ASSERT(HeadOneHot, $onehot0(head) && ((head != '0) == head_valid_o))
  `CHC_ASSERT_KNOWN(ControlKnown, {valid_q, inflight_q, head_valid_o})

endmodule
