`include "chc_assert.svh"

module chc_home_host
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // axi4 slave
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    // burst, cache and prot do not change how an access is handled, and lock is served as normal
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t aw_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    w_valid_i,
    output logic    w_ready_o,
    // a write takes len + 1 beats whatever last says
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_w_t  w_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output axi_b_t  b_o,
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t ar_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output axi_r_t  r_o,

    // operations to the slices
    output logic     [Slices-1:0] op_valid_o,
    output host_op_t [Slices-1:0] op_o,
    input  logic     [Slices-1:0] op_pop_i,

    // responses from the slices
    input  logic      [Slices-1:0] rsp_valid_i,
    input  host_rsp_t [Slices-1:0] rsp_i,
    output logic      [Slices-1:0] rsp_ready_o
);

  localparam int unsigned RDepth = 2;
  localparam int unsigned BDepth = 2;
  localparam int unsigned RCountWidth = $clog2(RDepth + 1);
  localparam int unsigned BCountWidth = $clog2(BDepth + 1);
  localparam int unsigned PairCountWidth = $clog2(HostWrites + 1);
  localparam int unsigned ReadOpenWidth = $clog2(HostReads + 1);
  localparam int unsigned WriteOpenWidth = $clog2(HostWrites + 1);

  // a write waiting for its w beats
  typedef struct packed {
    host_idx_t  entry;
    slice_t     slice;
    logic       refused;
    logic [7:0] len;
  } pair_t;

  // reads
  logic rd_alloc_valid;
  host_idx_t rd_alloc_entry;
  logic ar_take;
  logic ar_legal;
  logic [HostReads-1:0] rd_done;
  logic rd_out_valid;
  host_idx_t rd_out_entry;
  axi_id_t rd_out_id;
  logic rd_out_take;
  logic [HostReads-1:0] rd_busy;
  logic [HostReads-1:0] rd_err_q, rd_err_d;
  logic [HostReads-1:0][7:0] rd_len_q;
  logic [ReadOpenWidth-1:0] rd_open_q;
  logic r_done;

  // writes
  logic wr_alloc_valid;
  host_idx_t wr_alloc_entry;
  logic aw_take;
  logic aw_legal;
  logic [HostWrites-1:0] wr_done;
  logic wr_out_valid;
  host_idx_t wr_out_entry;
  axi_id_t wr_out_id;
  logic wr_out_take;
  logic [HostWrites-1:0] wr_busy;
  logic [HostWrites-1:0] wr_err_q, wr_err_d;
  logic [WriteOpenWidth-1:0] wr_open_q;
  logic b_done;

  // w beats
  pair_t pair_in;
  logic pair_full;
  logic pair_valid;
  pair_t pair_head;
  logic [PairCountWidth-1:0] pair_count;
  logic w_take;
  logic w_last;
  logic [7:0] w_beat_q;

  // slice responses
  logic [Slices-1:0] rsp_read;
  logic [Slices-1:0] rsp_write;
  logic [Slices-1:0] rsp_read_grant;
  slice_t rsp_read_slice;
  logic rsp_read_valid;
  host_idx_t rsp_read_idx;
  logic rsp_read_err;
  data_t rsp_read_data;
  logic ret_write;

  // r
  logic r_issue;
  logic r_last;
  logic [7:0] r_beat_q;
  logic r1_valid_q;
  axi_id_t r1_id_q;
  logic r1_last_q;
  logic r1_err_q;
  data_t ret_data;
  axi_r_t r1_beat;
  logic r_full;
  logic [RCountWidth-1:0] r_count;

  // b
  logic b_issue;
  axi_b_t b_beat;
  logic b_full;
  logic [BCountWidth-1:0] b_count;

  // one beat of a whole line, whatever the burst type
  function automatic logic single_line(logic [7:0] len, logic [2:0] size);
    return (len == 8'd0) && (size == 3'(LineOffsetWidth));
  endfunction

  // An access stays outstanding until its last R beat or its B is taken on the port. Its table
  // entry is freed earlier, when the response enters the output buffer, so these counts keep
  // the port at 32 reads and 32 writes.
  assign r_done = r_valid_o && r_ready_i && r_o.last;
  assign b_done = b_valid_o && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + ReadOpenWidth'(ar_take) - ReadOpenWidth'(r_done);
      wr_open_q <= wr_open_q + WriteOpenWidth'(aw_take) - WriteOpenWidth'(b_done);
    end
  end

  // ar
  assign ar_ready_o = enable_i && rd_alloc_valid && (rd_open_q != ReadOpenWidth'(HostReads));
  assign ar_take = ar_valid_i && ar_ready_o;
  assign ar_legal = single_line(ar_i.len, ar_i.size);

  chc_home_host_order #(
      .Entries(HostReads),
      .Ids    (AxiIds)
  ) u_rd_order (
      .clk_i,
      .rst_ni,
      .alloc_valid_o(rd_alloc_valid),
      .alloc_entry_o(rd_alloc_entry),
      .push_i       (ar_take),
      .push_id_i    (ar_i.id),
      .push_done_i  (!ar_legal),
      .done_i       (rd_done),
      .out_valid_o  (rd_out_valid),
      .out_entry_o  (rd_out_entry),
      .out_id_o     (rd_out_id),
      .out_take_i   (rd_out_take),
      .busy_o       (rd_busy)
  );

  // aw
  assign aw_ready_o = enable_i && wr_alloc_valid && (wr_open_q != WriteOpenWidth'(HostWrites));
  assign aw_take = aw_valid_i && aw_ready_o;
  assign aw_legal = single_line(aw_i.len, aw_i.size);

  chc_home_host_order #(
      .Entries(HostWrites),
      .Ids    (AxiIds)
  ) u_wr_order (
      .clk_i,
      .rst_ni,
      .alloc_valid_o(wr_alloc_valid),
      .alloc_entry_o(wr_alloc_entry),
      .push_i       (aw_take),
      .push_id_i    (aw_i.id),
      .push_done_i  (1'b0),
      .done_i       (wr_done),
      .out_valid_o  (wr_out_valid),
      .out_entry_o  (wr_out_entry),
      .out_id_o     (wr_out_id),
      .out_take_i   (wr_out_take),
      .busy_o       (wr_busy)
  );

  // w beats pair with aw in order, and w waits for its aw
  assign pair_in = '{
          entry: wr_alloc_entry,
          slice: line_slice(aw_i.addr[AddrWidth-1:LineOffsetWidth]),
          refused: !aw_legal,
          len: aw_i.len
      };

  chc_fifo #(
      .Width($bits(pair_t)),
      .Depth(HostWrites)
  ) u_pair (
      .clk_i,
      .rst_ni,
      .push_i (aw_take),
      .data_i (pair_in),
      .full_o (pair_full),
      .pop_i  (w_take && w_last),
      .valid_o(pair_valid),
      .data_o (pair_head),
      .count_o(pair_count)
  );

  assign w_ready_o = enable_i && pair_valid;
  assign w_take = w_valid_i && w_ready_o;
  assign w_last = (w_beat_q == pair_head.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  // operations to the slices, a write in the order of its w beat
  chc_home_host_issue u_issue (
      .clk_i,
      .rst_ni,
      .rd_push_i (ar_take && ar_legal),
      .rd_entry_i(rd_alloc_entry),
      .rd_line_i (ar_i.addr[AddrWidth-1:LineOffsetWidth]),
      .aw_write_i(aw_take && aw_legal),
      .aw_entry_i(wr_alloc_entry),
      .aw_line_i (aw_i.addr[AddrWidth-1:LineOffsetWidth]),
      .wr_push_i (w_take && !pair_head.refused),
      .wr_entry_i(pair_head.entry),
      .wr_slice_i(pair_head.slice),
      .wr_strb_i (w_i.strb),
      .wr_data_i (w_i.data),
      .op_valid_o,
      .op_o,
      .op_pop_i
  );

  // slice responses: all writes at once, one read per cycle into the return buffer
  for (genvar s = 0; s < Slices; s++) begin : g_rsp
    assign rsp_read[s]  = rsp_valid_i[s] && !rsp_i[s].write;
    assign rsp_write[s] = rsp_valid_i[s] && rsp_i[s].write;
  end

  chc_rr_arb #(
      .N(Slices)
  ) u_rsp_arb (
      .clk_i,
      .rst_ni,
      .req_i      (rsp_read),
      .advance_i  (1'b1),
      .grant_o    (rsp_read_grant),
      .grant_idx_o(rsp_read_slice),
      .valid_o    (rsp_read_valid)
  );

  assign rsp_ready_o = rsp_read_grant | rsp_write;
  assign rsp_read_idx = rsp_i[rsp_read_slice].idx;
  assign rsp_read_err = rsp_i[rsp_read_slice].err;
  assign rsp_read_data = rsp_i[rsp_read_slice].data;
  assign ret_write = rsp_read_valid && !rsp_read_err;

  always_comb begin
    rd_done  = '0;
    wr_done  = '0;
    rd_err_d = rd_err_q;
    wr_err_d = wr_err_q;

    if (ar_take) begin
      rd_err_d[rd_alloc_entry] = !ar_legal;
    end
    if (rsp_read_valid) begin
      rd_done[rsp_read_idx]  = 1'b1;
      rd_err_d[rsp_read_idx] = rsp_read_err;
    end

    // a refused write completes on its last w beat
    if (aw_take) begin
      wr_err_d[wr_alloc_entry] = !aw_legal;
    end
    if (w_take && w_last && pair_head.refused) begin
      wr_done[pair_head.entry] = 1'b1;
    end
    for (int unsigned s = 0; s < Slices; s++) begin
      if (rsp_write[s]) begin
        wr_done[rsp_i[s].idx]  = 1'b1;
        wr_err_d[rsp_i[s].idx] = rsp_i[s].err;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_q <= '0;
      wr_err_q <= '0;
      rd_len_q <= '0;
    end else begin
      rd_err_q <= rd_err_d;
      wr_err_q <= wr_err_d;
      if (ar_take) begin
        rd_len_q[rd_alloc_entry] <= ar_i.len;
      end
    end
  end

  // read return buffer
  chc_ram_1r1w #(
      .Depth(HostReads),
      .Width(DataWidth)
  ) u_ret (
      .clk_i,
      .rst_ni,
      .rd_en_i  (r_issue && !rd_err_q[rd_out_entry]),
      .rd_addr_i(rd_out_entry),
      .rd_data_o(ret_data),
      .wr_en_i  (ret_write),
      .wr_addr_i(rsp_read_idx),
      .wr_data_i(rsp_read_data)
  );

  // r, the beats of one burst back to back, with room kept for every beat in flight
  assign r_issue = rd_out_valid &&
                   ((RCountWidth + 1)'(r_count) + (RCountWidth + 1)'(r1_valid_q)) <
                   (RCountWidth + 1)'(RDepth);
  assign r_last = (r_beat_q == rd_len_q[rd_out_entry]);
  assign rd_out_take = r_issue && r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
      r1_valid_q <= 1'b0;
      r1_id_q <= '0;
      r1_last_q <= 1'b0;
      r1_err_q <= 1'b0;
    end else begin
      r1_valid_q <= r_issue;
      if (r_issue) begin
        r_beat_q  <= r_last ? '0 : r_beat_q + 1'b1;
        r1_id_q   <= rd_out_id;
        r1_last_q <= r_last;
        r1_err_q  <= rd_err_q[rd_out_entry];
      end
    end
  end

  // an errored beat carries zero data
  assign r1_beat = '{
          id: r1_id_q,
          data: r1_err_q ? '0 : ret_data,
          resp: r1_err_q ? RespSlvErr : RespOkay,
          last: r1_last_q
      };

  chc_fifo #(
      .Width($bits(axi_r_t)),
      .Depth(RDepth)
  ) u_r (
      .clk_i,
      .rst_ni,
      .push_i (r1_valid_q),
      .data_i (r1_beat),
      .full_o (r_full),
      .pop_i  (r_valid_o && r_ready_i),
      .valid_o(r_valid_o),
      .data_o (r_o),
      .count_o(r_count)
  );

  // b
  assign b_issue = wr_out_valid && !b_full;
  assign wr_out_take = b_issue;
  assign b_beat = '{id: wr_out_id, resp: wr_err_q[wr_out_entry] ? RespSlvErr : RespOkay};

  chc_fifo #(
      .Width($bits(axi_b_t)),
      .Depth(BDepth)
  ) u_b (
      .clk_i,
      .rst_ni,
      .push_i (b_issue),
      .data_i (b_beat),
      .full_o (b_full),
      .pop_i  (b_valid_o && b_ready_i),
      .valid_o(b_valid_o),
      .data_o (b_o),
      .count_o(b_count)
  );

`ifdef CHC_SVA_ON
  // operations handed to a slice and not yet answered
  logic [HostReads-1:0] rd_sent_q;
  logic [HostWrites-1:0] wr_sent_q;
  int unsigned rd_open;
  int unsigned wr_open;
  int unsigned rd_busy_count;
  int unsigned wr_busy_count;

  assign rd_open = 32'(rd_open_q);
  assign wr_open = 32'(wr_open_q);
  assign rd_busy_count = $countones(rd_busy);
  assign wr_busy_count = $countones(wr_busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sent_q <= '0;
      wr_sent_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slices; s++) begin
        if (op_valid_o[s] && op_pop_i[s]) begin
          if (op_o[s].write) begin
            wr_sent_q[op_o[s].idx] <= 1'b1;
          end else begin
            rd_sent_q[op_o[s].idx] <= 1'b1;
          end
        end
        if (rsp_valid_i[s] && rsp_ready_o[s]) begin
          if (rsp_i[s].write) begin
            wr_sent_q[rsp_i[s].idx] <= 1'b0;
          end else begin
            rd_sent_q[rsp_i[s].idx] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_check_rsp
    `CHC_ASSERT(ReadAnswersSent,
                (rsp_valid_i[s] && rsp_ready_o[s] && !rsp_i[s].write) |->
                                 (rd_sent_q[rsp_i[s].idx] && rd_busy[rsp_i[s].idx]))
    `CHC_ASSERT(WriteAnswersSent,
                (rsp_valid_i[s] && rsp_ready_o[s] && rsp_i[s].write) |->
                                  (wr_sent_q[rsp_i[s].idx] && wr_busy[rsp_i[s].idx]))
    `CHC_ASSERT(OpNotSentTwice,
                (op_valid_o[s] && op_pop_i[s]) |->
                                !(op_o[s].write ? wr_sent_q[op_o[s].idx] : rd_sent_q[op_o[s].idx]))
    `CHC_ASSERT(RspStable,
                (rsp_valid_i[s] && !rsp_ready_o[s]) |=> (rsp_valid_i[s] && $stable(rsp_i[s])))
  end

  // an entry is freed when its last beat is read out, so beats in the r pipeline count
  `CHC_ASSERT(ReadsOutstanding,
              (rd_open >= rd_busy_count) && (rd_open <= rd_busy_count + RDepth + 1))
  `CHC_ASSERT(WritesOutstanding, (wr_open >= wr_busy_count) && (wr_open <= wr_busy_count + BDepth))
  `CHC_ASSERT(ReadsWithinLimit, rd_open <= HostReads)
  `CHC_ASSERT(WritesWithinLimit, wr_open <= HostWrites)
  `CHC_ASSERT(PairPerOpenWrite, 32'(pair_count) <= wr_busy_count)
`endif

  // axi4 handshakes
  `CHC_ASSERT(NoReadyBeforeEnable, !enable_i |-> !(ar_ready_o || aw_ready_o || w_ready_o))
  `CHC_ASSERT(EnableStays, enable_i |=> enable_i)
  `CHC_ASSERT(ArHeld, (ar_valid_i && !ar_ready_o) |=> (ar_valid_i && $stable(ar_i)))
  `CHC_ASSERT(AwHeld, (aw_valid_i && !aw_ready_o) |=> (aw_valid_i && $stable(aw_i)))
  `CHC_ASSERT(WHeld, (w_valid_i && !w_ready_o) |=> (w_valid_i && $stable(w_i)))
  `CHC_ASSERT(RHeld, (r_valid_o && !r_ready_i) |=> (r_valid_o && $stable(r_o)))
  `CHC_ASSERT(BHeld, (b_valid_o && !b_ready_i) |=> (b_valid_o && $stable(b_o)))
  `CHC_ASSERT(RKnown, r_valid_o |-> !$isunknown(r_o))
  `CHC_ASSERT(BKnown, b_valid_o |-> !$isunknown(b_o))
  `CHC_ASSERT_KNOWN(ArReadyKnown, ar_ready_o)
  `CHC_ASSERT_KNOWN(AwReadyKnown, aw_ready_o)
  `CHC_ASSERT_KNOWN(WReadyKnown, w_ready_o)
  `CHC_ASSERT_KNOWN(RValidKnown, r_valid_o)
  `CHC_ASSERT_KNOWN(BValidKnown, b_valid_o)
  `CHC_ASSERT_KNOWN(RspReadyKnown, rsp_ready_o)

  // buffers
  `CHC_ASSERT(PairRoom, aw_take |-> !pair_full)
  `CHC_ASSERT(RRoom, r1_valid_q |-> !r_full)
  `CHC_ASSERT(BRoom, b_issue |-> !b_full)
  `CHC_ASSERT(ReturnNotReadWhileWritten, !(ret_write && r_issue && (rsp_read_idx == rd_out_entry)))
  `CHC_ASSERT(RspReadyOnValid, (rsp_ready_o & ~rsp_valid_i) == '0)
  `CHC_ASSERT(OneReadResponse, $onehot0(rsp_read_grant))
  `CHC_ASSERT(ReadBurstRefused,
              (rd_out_valid && (rd_len_q[rd_out_entry] != '0)) |-> rd_err_q[rd_out_entry])

  `CHC_COVER(RefusedRead, ar_take && !ar_legal)
  `CHC_COVER(RefusedWrite, aw_take && !aw_legal)
  `CHC_COVER(RefusedReadBurst, ar_take && !ar_legal && (ar_i.len != '0))
  `CHC_COVER(ReadsExhausted, enable_i && !rd_alloc_valid)
  `CHC_COVER(WritesExhausted, enable_i && !wr_alloc_valid)
  `CHC_COVER(RBackpressure, r_valid_o && !r_ready_i)
  `CHC_COVER(BBackpressure, b_valid_o && !b_ready_i)
  `CHC_COVER(BBufferFull, 32'(b_count) == BDepth)
  `CHC_COVER(ReadAndWriteAccepted, ar_take && aw_take)
  `CHC_COVER(ReadResponsesMeet, $countones(rsp_read) > 1)
  `CHC_COVER(SlaveError, r_valid_o && r_ready_i && (r_o.resp == RespSlvErr))

endmodule
