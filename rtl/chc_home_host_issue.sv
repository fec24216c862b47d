`include "chc_assert.svh"

module chc_home_host_issue
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // accepted reads
    input logic      rd_push_i,
    input host_idx_t rd_entry_i,
    input line_t     rd_line_i,

    // write addresses, then the write beats that complete their writes
    input logic      aw_write_i,
    input host_idx_t aw_entry_i,
    input line_t     aw_line_i,
    input logic      wr_push_i,
    input host_idx_t wr_entry_i,
    input slice_t    wr_slice_i,
    input strb_t     wr_strb_i,
    input data_t     wr_data_i,

    // operation heads, one per slice
    output logic     [Slices-1:0] op_valid_o,
    output host_op_t [Slices-1:0] op_o,
    input  logic     [Slices-1:0] op_pop_i
);

  // A read carries the number of writes to its slice accepted before it, and a write the
  // number of reads. The head of one queue goes once that many of the other kind have gone,
  // which keeps each slice in acceptance order with one push per queue and cycle.
  localparam int unsigned StampWidth = HostIdxWidth + 1;
  localparam int unsigned RdCountWidth = $clog2(HostReads + 1);
  localparam int unsigned WrCountWidth = $clog2(HostWrites + 1);
  localparam int unsigned WriteWordWidth = StrbWidth + DataWidth;

  typedef logic [StampWidth-1:0] stamp_t;

  typedef struct packed {
    host_idx_t entry;
    stamp_t    stamp;
  } queue_entry_t;

  typedef struct packed {
    strb_t strb;
    data_t data;
  } write_word_t;

  typedef struct packed {
    logic      write;
    line_t     line;
    host_idx_t idx;
  } head_ctrl_t;

  // lines of the accesses
  line_t [HostReads-1:0] rd_line_q;
  line_t [HostWrites-1:0] wr_line_q;

  // per slice queues
  slice_t rd_slice;
  logic [Slices-1:0] rd_push;
  logic [Slices-1:0] wr_push;
  stamp_t [Slices-1:0] rd_pushed_q;
  stamp_t [Slices-1:0] wr_pushed_q;
  stamp_t [Slices-1:0] rd_issued_q;
  stamp_t [Slices-1:0] wr_issued_q;
  queue_entry_t [Slices-1:0] rd_push_entry;
  queue_entry_t [Slices-1:0] wr_push_entry;
  logic [Slices-1:0] rd_full;
  logic [Slices-1:0] wr_full;
  logic [Slices-1:0] rd_valid;
  logic [Slices-1:0] wr_valid;
  queue_entry_t [Slices-1:0] rd_head;
  queue_entry_t [Slices-1:0] wr_head;
  logic [Slices-1:0][RdCountWidth-1:0] rd_count;
  logic [Slices-1:0][WrCountWidth-1:0] wr_count;

  // head loading
  logic [Slices-1:0] head_busy;
  logic [Slices-1:0] rd_go;
  logic [Slices-1:0] wr_go;
  logic [Slices-1:0] rd_grant;
  slice_t rd_grant_slice;
  logic rd_load;
  host_idx_t rd_load_entry;
  logic [Slices-1:0] wr_grant;
  slice_t wr_grant_slice;
  logic wr_load;
  host_idx_t wr_load_entry;
  logic fetch_valid_q;
  slice_t fetch_slice_q;
  host_idx_t fetch_entry_q;
  write_word_t fetch_word;
  write_word_t beat_word;

  logic [Slices-1:0] head_valid_q;
  head_ctrl_t [Slices-1:0] head_ctrl_q;
  strb_t [Slices-1:0] head_strb_q;
  data_t [Slices-1:0] head_data_q;

  // accesses into the queue of their slice
  assign rd_slice = line_slice(rd_line_i);

  for (genvar s = 0; s < Slices; s++) begin : g_queue
    assign rd_push[s] = rd_push_i && (rd_slice == slice_t'(s));
    assign wr_push[s] = wr_push_i && (wr_slice_i == slice_t'(s));

    // a write accepted in the same cycle as a read is the older one
    assign rd_push_entry[s] = '{entry: rd_entry_i, stamp: wr_pushed_q[s] + stamp_t'(wr_push[s])};
    assign wr_push_entry[s] = '{entry: wr_entry_i, stamp: rd_pushed_q[s]};

    chc_fifo #(
        .Width($bits(queue_entry_t)),
        .Depth(HostReads)
    ) u_rd_queue (
        .clk_i,
        .rst_ni,
        .push_i (rd_push[s]),
        .data_i (rd_push_entry[s]),
        .full_o (rd_full[s]),
        .pop_i  (rd_grant[s]),
        .valid_o(rd_valid[s]),
        .data_o (rd_head[s]),
        .count_o(rd_count[s])
    );

    chc_fifo #(
        .Width($bits(queue_entry_t)),
        .Depth(HostWrites)
    ) u_wr_queue (
        .clk_i,
        .rst_ni,
        .push_i (wr_push[s]),
        .data_i (wr_push_entry[s]),
        .full_o (wr_full[s]),
        .pop_i  (wr_grant[s]),
        .valid_o(wr_valid[s]),
        .data_o (wr_head[s]),
        .count_o(wr_count[s])
    );

    // a slice takes a new head once its last one is popped
    assign head_busy[s] = head_valid_q[s] || (fetch_valid_q && (fetch_slice_q == slice_t'(s)));
    assign rd_go[s] = !head_busy[s] && rd_valid[s] && (rd_head[s].stamp == wr_issued_q[s]);
    assign wr_go[s] = !head_busy[s] && wr_valid[s] && (wr_head[s].stamp == rd_issued_q[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pushed_q <= '0;
      wr_pushed_q <= '0;
      rd_issued_q <= '0;
      wr_issued_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slices; s++) begin
        rd_pushed_q[s] <= rd_pushed_q[s] + stamp_t'(rd_push[s]);
        wr_pushed_q[s] <= wr_pushed_q[s] + stamp_t'(wr_push[s]);
        rd_issued_q[s] <= rd_issued_q[s] + stamp_t'(rd_grant[s]);
        wr_issued_q[s] <= wr_issued_q[s] + stamp_t'(wr_grant[s]);
      end
    end
  end

  // one read head and one write fetch per cycle, each round robin over the slices
  chc_rr_arb #(
      .N(Slices)
  ) u_rd_arb (
      .clk_i,
      .rst_ni,
      .req_i      (rd_go),
      .advance_i  (1'b1),
      .grant_o    (rd_grant),
      .grant_idx_o(rd_grant_slice),
      .valid_o    (rd_load)
  );

  chc_rr_arb #(
      .N(Slices)
  ) u_wr_arb (
      .clk_i,
      .rst_ni,
      .req_i      (wr_go),
      .advance_i  (1'b1),
      .grant_o    (wr_grant),
      .grant_idx_o(wr_grant_slice),
      .valid_o    (wr_load)
  );

  assign rd_load_entry = rd_head[rd_grant_slice].entry;
  assign wr_load_entry = wr_head[wr_grant_slice].entry;

  // write data buffer
  assign beat_word = '{strb: wr_strb_i, data: wr_data_i};

  chc_ram_1r1w #(
      .Depth(HostWrites),
      .Width(WriteWordWidth)
  ) u_wdata (
      .clk_i,
      .rst_ni,
      .rd_en_i  (wr_load),
      .rd_addr_i(wr_load_entry),
      .rd_data_o(fetch_word),
      .wr_en_i  (wr_push_i),
      .wr_addr_i(wr_entry_i),
      .wr_data_i(beat_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_slice_q <= '0;
      fetch_entry_q <= '0;
    end else begin
      fetch_valid_q <= wr_load;
      fetch_slice_q <= wr_grant_slice;
      fetch_entry_q <= wr_load_entry;
    end
  end

  // lines
  always_ff @(posedge clk_i) begin
    if (rd_push_i) begin
      rd_line_q[rd_entry_i] <= rd_line_i;
    end
    if (aw_write_i) begin
      wr_line_q[aw_entry_i] <= aw_line_i;
    end
  end

  // heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_ctrl_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < Slices; s++) begin
        if (rd_grant[s]) begin
          head_valid_q[s] <= 1'b1;
          head_ctrl_q[s]  <= '{write: 1'b0, line: rd_line_q[rd_load_entry], idx: rd_load_entry};
        end else if (fetch_valid_q && (fetch_slice_q == slice_t'(s))) begin
          head_valid_q[s] <= 1'b1;
          head_ctrl_q[s]  <= '{write: 1'b1, line: wr_line_q[fetch_entry_q], idx: fetch_entry_q};
        end else if (op_pop_i[s]) begin
          head_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slices; s++) begin
      if (rd_grant[s]) begin
        head_strb_q[s] <= '0;
        head_data_q[s] <= '0;
      end else if (fetch_valid_q && (fetch_slice_q == slice_t'(s))) begin
        head_strb_q[s] <= fetch_word.strb;
        head_data_q[s] <= fetch_word.data;
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_head
    assign op_valid_o[s] = head_valid_q[s];
    assign op_o[s] = '{
            write: head_ctrl_q[s].write,
            line: head_ctrl_q[s].line,
            idx: head_ctrl_q[s].idx,
            strb: head_strb_q[s],
            data: head_data_q[s]
        };
  end

  for (genvar s = 0; s < Slices; s++) begin : g_check
    `CHC_ASSERT(ReadQueueRoom, rd_push[s] |-> !rd_full[s])
    `CHC_ASSERT(WriteQueueRoom, wr_push[s] |-> !wr_full[s])
    `CHC_ASSERT(OneQueueGoes, !(rd_go[s] && wr_go[s]))
    `CHC_ASSERT(PopWhenValid, op_pop_i[s] |-> op_valid_o[s])
    `CHC_ASSERT(HeadStable, (op_valid_o[s] && !op_pop_i[s]) |=> (op_valid_o[s] && $stable(op_o[s])))
    `CHC_ASSERT(HeadToItsSlice, op_valid_o[s] |-> (line_slice(op_o[s].line) == slice_t'(s)))
    `CHC_ASSERT(HeadKnown, op_valid_o[s] |-> !$isunknown(op_o[s]))
    `CHC_ASSERT(ReadsUnissued, 32'(rd_count[s]) == 32'(stamp_t'(rd_pushed_q[s] - rd_issued_q[s])))
    `CHC_ASSERT(WritesUnissued, 32'(wr_count[s]) == 32'(stamp_t'(wr_pushed_q[s] - wr_issued_q[s])))
    `CHC_ASSERT_KNOWN(OpValidKnown, op_valid_o[s])
  end

  `CHC_ASSERT(WriteAfterAddress, (wr_push_i && aw_write_i) |-> (wr_entry_i != aw_entry_i))
  `CHC_ASSERT(WriteSliceOfLine, wr_push_i |-> (wr_slice_i == line_slice(wr_line_q[wr_entry_i])))
  `CHC_ASSERT(BufferNotReadWhileWritten, !(wr_load && wr_push_i && (wr_load_entry == wr_entry_i)))
  `CHC_ASSERT(OneLoadPerSlice, (rd_grant & wr_grant) == '0)
  `CHC_COVER(ReadWaitsForWrite,
             rd_valid[0] && !head_busy[0] && (rd_head[0].stamp != wr_issued_q[0]))
  `CHC_COVER(WriteWaitsForRead,
             wr_valid[0] && !head_busy[0] && (wr_head[0].stamp != rd_issued_q[0]))
  `CHC_COVER(SameCycleReadWrite, (rd_push & wr_push) != '0)
  `CHC_COVER(ReadAndWriteLoaded, rd_load && wr_load)

endmodule
