`include "chc_assert.svh"

module chc_bank_rspq
  import chc_pkg::*;
#(
    parameter  int unsigned Depth      = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // places are reserved in S0 and given back in S2 by operations that will not answer
    input  logic reserve_i,
    input  logic release_i,
    output logic room_o,

    // one entry per answering operation from S4
    input logic                           push_i,
    input logic      [ListCountWidth-1:0] push_count_i,
    input list_req_t [     ListDepth-1:0] push_list_i,
    input logic                           push_err_i,
    input data_t                          push_data_i,

    output logic    rsp_valid_o,
    output cl_rsp_t rsp_o,
    input  logic    rsp_ready_i
);

  typedef struct packed {
    logic [ListCountWidth-1:0] count;
    list_req_t [ListDepth-1:0] list;
    logic err;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  data_t head_data;
  logic fifo_full;
  logic fifo_valid;
  logic [CountWidth-1:0] fifo_count;
  logic data_full;
  logic data_valid;
  logic [CountWidth-1:0] data_count;
  logic head_last;
  logic pop;
  logic [ListCountWidth-1:0] next_q;
  logic [CountWidth-1:0] reserved_q;
  list_req_t request;

  assign push_entry = '{count: push_count_i, list: push_list_i, err: push_err_i};

  // line data goes into a fifo of its own, so that its eight entries (4,096 bits) stay in flops
  // rather than in mostly empty macros
  chc_fifo #(
      .Width($bits(entry_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .push_i,
      .data_i (push_entry),
      .full_o (fifo_full),
      .pop_i  (pop),
      .valid_o(fifo_valid),
      .data_o (head),
      .count_o(fifo_count)
  );

  chc_fifo #(
      .Width(DataWidth),
      .Depth(Depth)
  ) u_data (
      .clk_i,
      .rst_ni,
      .push_i,
      .data_i (push_data_i),
      .full_o (data_full),
      .pop_i  (pop),
      .valid_o(data_valid),
      .data_o (head_data),
      .count_o(data_count)
  );

  // a fill's entry is sent one request per cycle, in list order
  always_comb begin
    request = head.list[0];
    for (int unsigned position = 1; position < ListDepth; position++) begin
      if (next_q == ListCountWidth'(position)) begin
        request = head.list[position];
      end
    end
  end

  assign rsp_valid_o = fifo_valid;
  assign rsp_o = '{write: request.write, idx: request.idx, err: head.err, data: head_data};
  assign head_last = (next_q == head.count - 1'b1);
  assign pop = rsp_valid_o && rsp_ready_i && head_last;
  assign room_o = reserved_q < CountWidth'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      reserved_q <= '0;
    end else begin
      if (rsp_valid_o && rsp_ready_i) begin
        next_q <= head_last ? '0 : next_q + 1'b1;
      end
      reserved_q <= reserved_q + CountWidth'(reserve_i) - CountWidth'(release_i) - CountWidth'(pop);
    end
  end

  `CHC_ASSERT(NoOverflow, push_i |-> !fifo_full)
  `CHC_ASSERT(FifosInStep,
              {data_full, data_valid, data_count} == {fifo_full, fifo_valid, fifo_count})
  `CHC_ASSERT(ReserveWithRoom, reserve_i |-> room_o)
  `CHC_ASSERT(ReservedInRange, reserved_q <= CountWidth'(Depth))
  `CHC_ASSERT(EntriesReserved, fifo_count <= reserved_q)
  `CHC_ASSERT(ReleaseReserved, release_i |-> (reserved_q != '0) || reserve_i)
  `CHC_ASSERT(HeadCountInRange,
              fifo_valid |-> (head.count != '0) && (head.count <= ListCountWidth'(ListDepth)))
  `CHC_ASSERT(PushCountInRange,
              push_i |-> (push_count_i != '0) && (push_count_i <= ListCountWidth'(ListDepth)))
  `CHC_ASSERT(RspHeldUntilTaken, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `CHC_ASSERT_KNOWN(RspValidKnown, rsp_valid_o)
  `CHC_ASSERT_KNOWN(RspControlKnown, rsp_valid_o ? {rsp_o.write, rsp_o.idx, rsp_o.err} : '0)

endmodule
