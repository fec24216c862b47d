`include "chc_assert.svh"

module chc_home_slice_mem
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SliceIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // transaction table
    input  line_hi_t [Txns-1:0] line_i,
    input  txn_vec_t            rd_ready_i,
    output logic                rd_pick_o,
    output txn_idx_t            rd_pick_idx_o,
    output logic                rd_done_o,
    output txn_idx_t            rd_done_idx_o,
    output logic                rd_done_err_o,
    input  txn_vec_t            wr_ready_i,
    output logic                wr_pick_o,
    output txn_idx_t            wr_pick_idx_o,
    output logic                aw_done_o,
    output txn_idx_t            aw_done_idx_o,
    output logic                w_done_o,
    output txn_idx_t            w_done_idx_o,
    output logic                b_done_o,
    output txn_idx_t            b_done_idx_o,

    // data buffer
    output logic                     buf_rd_req_o,
    output txn_idx_t                 buf_rd_idx_o,
    input  logic                     buf_rd_grant_i,
    input  buf_word_t [BufBanks-1:0] buf_rd_data_i,
    output logic                     buf_wr_o,
    output txn_idx_t                 buf_wr_idx_o,
    output buf_word_t                buf_wr_word_o,
    input  logic                     buf_wr_grant_i,

    // errors, held until taken
    output logic      rd_err_valid_o,
    output home_err_t rd_err_o,
    input  logic      rd_err_take_i,
    output logic      wr_err_valid_o,
    output home_err_t wr_err_o,
    input  logic      wr_err_take_i,

    // memory master
    output logic    mem_aw_valid_o,
    input  logic    mem_aw_ready_i,
    output mem_ax_t mem_aw_o,
    output logic    mem_w_valid_o,
    input  logic    mem_w_ready_i,
    output axi_w_t  mem_w_o,
    input  logic    mem_b_valid_i,
    output logic    mem_b_ready_o,
    input  mem_b_t  mem_b_i,
    output logic    mem_ar_valid_o,
    input  logic    mem_ar_ready_i,
    output mem_ax_t mem_ar_o,
    input  logic    mem_r_valid_i,
    output logic    mem_r_ready_o,
    input  mem_r_t  mem_r_i
);

  // read address register, which holds the pick as a one-hot vector
  logic ar_valid_q;
  logic ar_sent_q;
  txn_vec_t ar_pick_q;
  txn_idx_t ar_idx_q;
  logic ar_still_ready;
  logic ar_live;
  logic ar_load;
  txn_vec_t ar_cand;
  txn_vec_t ar_grant;
  txn_idx_t ar_grant_idx;
  logic ar_grant_valid;
  line_hi_t ar_line;

  // write address and data
  logic out_valid;
  txn_idx_t out_idx;
  line_hi_t out_line;
  buf_word_t out_word;
  logic out_take;
  logic aw_sent_q;
  logic w_sent_q;

  // read data buffer, two entries
  logic r_take;
  logic r_valid;
  mem_r_t r_head;
  mem_r_t [1:0] r_slot_q;
  logic r_wr_ptr_q;
  logic r_rd_ptr_q;
  logic [1:0] r_count_q;
  logic r_err;
  logic r_finish;

  // write response error register
  logic b_err_valid_q;
  home_err_t b_err_q;
  logic b_take;

  function automatic mem_ax_t line_request(txn_idx_t idx, line_hi_t line_hi);
    return
    '{
        id: idx,
        addr: {line_of(line_hi, slice_t'(SliceIndex)), LineOffsetWidth'(0)},
        len: 8'd0,
        size: MemSizeLine,
        burst: BurstIncr,
        lock: 1'b0,
        cache: MemCacheNormal,
        prot: 3'b000
    }
    ;
  endfunction

  function automatic logic resp_err(axi_resp_e resp);
    return resp inside {RespSlvErr, RespDecErr};
  endfunction

  // AR
  // The table takes the pick one cycle after the arbiter, when the request first goes out, so that
  // neither its index decode nor the address mux follows the arbiter. A request whose entry is no
  // longer ready by then (its requester's link fell) is dropped.
  assign ar_still_ready = (rd_ready_i & ar_pick_q) != '0;
  assign ar_live = ar_valid_q && (ar_sent_q || ar_still_ready);
  assign ar_load = !ar_live || mem_ar_ready_i;
  assign ar_cand = rd_ready_i & ~ar_pick_q;

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_ar_pick (
      .clk_i,
      .rst_ni,
      .req_i      (ar_cand),
      .advance_i  (ar_load),
      .grant_o    (ar_grant),
      .grant_idx_o(ar_grant_idx),
      .valid_o    (ar_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_sent_q  <= 1'b0;
      ar_pick_q  <= '0;
      ar_idx_q   <= '0;
    end else if (ar_load) begin
      ar_valid_q <= ar_grant_valid;
      ar_sent_q  <= 1'b0;
      ar_pick_q  <= ar_grant;
      ar_idx_q   <= ar_grant_idx;
    end else begin
      ar_sent_q <= 1'b1;
    end
  end

  assign rd_pick_o = ar_valid_q && !ar_sent_q && ar_still_ready;
  assign rd_pick_idx_o = ar_idx_q;

  // the line of a picked entry stays put until its read has its response
  always_comb begin
    ar_line = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      ar_line |= ar_pick_q[i] ? line_i[i] : '0;
    end
  end

  assign mem_ar_valid_o = ar_live;
  assign mem_ar_o = line_request(ar_idx_q, ar_line);

  // AW and W can leave in different cycles, and the pair is done when both have left
  chc_home_slice_out #(
      .HeadWidth(LineHiWidth)
  ) u_write (
      .clk_i,
      .rst_ni,
      .ready_i    (wr_ready_i),
      .head_i     (line_i),
      .with_data_i('1),
      .pick_o     (wr_pick_o),
      .pick_idx_o (wr_pick_idx_o),
      .rd_req_o   (buf_rd_req_o),
      .rd_idx_o   (buf_rd_idx_o),
      .rd_grant_i (buf_rd_grant_i),
      .rd_data_i  (buf_rd_data_i),
      .out_valid_o(out_valid),
      .out_idx_o  (out_idx),
      .out_head_o (out_line),
      .out_word_o (out_word),
      .take_i     (out_take)
  );

  assign mem_aw_valid_o = out_valid && !aw_sent_q;
  assign mem_w_valid_o = out_valid && !w_sent_q;
  assign out_take = out_valid && (aw_sent_q || mem_aw_ready_i) && (w_sent_q || mem_w_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (out_take) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      if (mem_aw_valid_o && mem_aw_ready_i) begin
        aw_sent_q <= 1'b1;
      end
      if (mem_w_valid_o && mem_w_ready_i) begin
        w_sent_q <= 1'b1;
      end
    end
  end

  assign mem_aw_o = line_request(out_idx, out_line);
  assign mem_w_o = '{data: out_word.data, strb: out_word.strb, last: 1'b1};

  assign aw_done_o = mem_aw_valid_o && mem_aw_ready_i;
  assign aw_done_idx_o = out_idx;
  assign w_done_o = mem_w_valid_o && mem_w_ready_i;
  assign w_done_idx_o = out_idx;

  // R enters a two-entry buffer, so that ready comes from flops and not from the buffer grant.
  // The head is held until it is written into the data buffer or its error is taken.
  assign mem_r_ready_o = enable_i && (r_count_q != 2'd2);
  assign r_take = mem_r_valid_i && mem_r_ready_o;
  assign r_valid = r_count_q != 2'd0;
  assign r_head = r_slot_q[r_rd_ptr_q];
  assign r_err = resp_err(r_head.resp);
  assign r_finish = r_valid && (r_err ? rd_err_take_i : buf_wr_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_wr_ptr_q <= 1'b0;
      r_rd_ptr_q <= 1'b0;
      r_count_q  <= 2'd0;
    end else begin
      if (r_take) begin
        r_wr_ptr_q <= !r_wr_ptr_q;
      end
      if (r_finish) begin
        r_rd_ptr_q <= !r_rd_ptr_q;
      end
      r_count_q <= r_count_q + 2'(r_take) - 2'(r_finish);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_slot_q[r_wr_ptr_q] <= mem_r_i;
    end
  end

  assign buf_wr_o = r_valid && !r_err;
  assign buf_wr_idx_o = r_head.id;
  assign buf_wr_word_o = '{strb: '1, data: r_head.data};

  assign rd_done_o = r_finish;
  assign rd_done_idx_o = r_head.id;
  assign rd_done_err_o = r_err;

  assign rd_err_valid_o = r_valid && r_err;
  assign rd_err_o = '{
          valid: 1'b1,
          cause: ErrMemRead,
          dev: '0,
          addr: {line_of(line_i[r_head.id], slice_t'(SliceIndex)), LineOffsetWidth'(0)}
      };

  // a B error is kept for the error output, and B waits while one is kept
  assign mem_b_ready_o = enable_i && !b_err_valid_q;
  assign b_take = mem_b_valid_i && mem_b_ready_o;
  assign b_done_o = b_take;
  assign b_done_idx_o = mem_b_i.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_err_valid_q <= 1'b0;
    end else if (b_take && resp_err(mem_b_i.resp)) begin
      b_err_valid_q <= 1'b1;
    end else if (wr_err_take_i) begin
      b_err_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take) begin
      b_err_q <= '{
          valid: 1'b1,
          cause: ErrMemWrite,
          dev: '0,
          addr: {line_of(line_i[mem_b_i.id], slice_t'(SliceIndex)), LineOffsetWidth'(0)}
      };
    end
  end

  assign wr_err_valid_o = b_err_valid_q;
  assign wr_err_o = b_err_q;

  `CHC_ASSERT(ArStable, mem_ar_valid_o && !mem_ar_ready_i |=> mem_ar_valid_o && $stable(mem_ar_o))
  `CHC_ASSERT(AwStable, mem_aw_valid_o && !mem_aw_ready_i |=> mem_aw_valid_o && $stable(mem_aw_o))
  `CHC_ASSERT(WStable, mem_w_valid_o && !mem_w_ready_i |=> mem_w_valid_o && $stable(mem_w_o))
  `CHC_ASSERT(ROneBeat, r_valid |-> r_head.last)
  `CHC_ASSERT(RCountInRange, r_count_q <= 2'd2)
  `CHC_ASSERT(ArPickOneHot, $onehot0(ar_pick_q))
  `CHC_ASSERT(ArIndexOfPick, ar_valid_q |-> ar_pick_q[ar_idx_q])
  `CHC_ASSERT(ErrTakeHeld, wr_err_take_i |-> b_err_valid_q)
  `CHC_ASSERT(ReadErrTakeHeld, rd_err_take_i |-> rd_err_valid_o)
  `CHC_ASSERT_KNOWN(AxiValidKnown, {mem_ar_valid_o, mem_aw_valid_o, mem_w_valid_o})
  `CHC_ASSERT_KNOWN(AxiReadyKnown, {mem_r_ready_o, mem_b_ready_o})
  `CHC_ASSERT_KNOWN(ArKnown, mem_ar_valid_o ? mem_ar_o : '0)
  `CHC_ASSERT_KNOWN(AwKnown, mem_aw_valid_o ? mem_aw_o : '0)

endmodule
