`include "chc_assert.svh"

module chc_port_write
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // axi4 write channels
    input  logic    s_aw_valid_i,
    output logic    s_aw_ready_o,
    // lock, cache and prot are accepted and do not change how a burst is handled
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t s_aw_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    s_w_valid_i,
    output logic    s_w_ready_o,
    input  axi_w_t  s_w_i,
    output logic    s_b_valid_o,
    input  logic    s_b_ready_i,
    output axi_b_t  s_b_o,
    input  logic    aw_hold_i,

    // beats to the issue stage
    output logic   beat_valid_o,
    output line_t  beat_line_o,
    output logic   beat_illegal_o,
    output burst_t beat_burst_o,
    output strb_t  beat_strb_o,
    output data_t  beat_data_o,
    input  logic   beat_take_i,

    // beat completions
    input logic   done_i,
    input burst_t done_burst_i,
    input logic   done_err_i,

    // flip block
    input  logic blk_valid_i,
    output logic drained_o
);

  localparam int unsigned AwDepth = 2;
  localparam int unsigned WDepth = 2;
  localparam int unsigned BDepth = 2;
  localparam int unsigned AwCountWidth = $clog2(AwDepth + 1);
  localparam int unsigned WCountWidth = $clog2(WDepth + 1);
  localparam int unsigned BCountWidth = $clog2(BDepth + 1);
  localparam int unsigned BeatCountWidth = 9;

  typedef struct packed {
    burst_t     entry;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
  } aw_entry_t;

  // aw and w buffers
  logic aw_push;
  aw_entry_t aw_in;
  logic aw_valid;
  aw_entry_t aw_head;
  logic aw_pop;
  logic [AwCountWidth-1:0] aw_count;
  logic w_push;
  logic w_valid;
  axi_w_t w_head;
  logic [WCountWidth-1:0] w_count;

  // burst entries
  logic entry_valid;
  burst_t entry_idx;
  logic [WriteBursts-1:0][BeatCountWidth-1:0] remaining_q;
  logic [WriteBursts-1:0] error_q;
  logic [WriteBursts-1:0] pending;
  logic burst_done_q;
  burst_t burst_done_idx_q;
  logic [BeatCountWidth-1:0] done_remaining;

  // beat split
  logic split_valid;
  line_t split_line;
  logic split_last;
  logic split_illegal;
  burst_t split_burst;

  // b
  logic out_valid;
  axi_id_t out_id;
  burst_t out_burst;
  logic out_take;
  logic [BCountWidth-1:0] b_count;
  axi_b_t b_beat;

  // drain tracking
  logic blk_valid_q;
  logic rise;
  logic [WriteBursts-1:0] old_q;

  // a burst entry is taken when aw is accepted, so it fixes the id order of b
  assign s_aw_ready_o = init_done_i && entry_valid && (aw_count < AwCountWidth'(AwDepth)) &&
                        !aw_hold_i;
  assign aw_push = s_aw_valid_i && s_aw_ready_o;
  assign aw_in = '{
          entry: entry_idx,
          addr: s_aw_i.addr,
          len: s_aw_i.len,
          size: s_aw_i.size,
          burst: s_aw_i.burst
      };

  chc_port_alloc #(
      .Entries(WriteBursts)
  ) u_entries (
      .clk_i,
      .rst_ni,
      .valid_o   (entry_valid),
      .idx_o     (entry_idx),
      .take_i    (aw_push),
      .free_i    (out_take),
      .free_idx_i(out_burst)
  );

  chc_port_buf #(
      .Width($bits(aw_entry_t)),
      .Depth(AwDepth)
  ) u_aw (
      .clk_i,
      .rst_ni,
      .push_i (aw_push),
      .data_i (aw_in),
      .pop_i  (aw_pop),
      .valid_o(aw_valid),
      .data_o (aw_head),
      .count_o(aw_count)
  );

  assign s_w_ready_o = init_done_i && (w_count < WCountWidth'(WDepth));
  assign w_push = s_w_valid_i && s_w_ready_o;

  chc_port_buf #(
      .Width($bits(axi_w_t)),
      .Depth(WDepth)
  ) u_w (
      .clk_i,
      .rst_ni,
      .push_i (w_push),
      .data_i (s_w_i),
      .pop_i  (beat_take_i),
      .valid_o(w_valid),
      .data_o (w_head),
      .count_o(w_count)
  );

  // w beats pair with aw bursts in order; wlast is not used
  chc_port_split #(
      .TagWidth(BurstWidth)
  ) u_split (
      .clk_i,
      .rst_ni,
      .load_valid_i(aw_valid),
      .load_addr_i(aw_head.addr),
      .load_len_i(aw_head.len),
      .load_size_i(aw_head.size),
      .load_burst_i(aw_head.burst),
      .load_tag_i(aw_head.entry),
      .load_take_o(aw_pop),
      .beat_valid_o(split_valid),
      .beat_line_o(split_line),
      .beat_last_o(split_last),
      .beat_illegal_o(split_illegal),
      .beat_tag_o(split_burst),
      .beat_take_i(beat_take_i)
  );

  assign beat_valid_o = split_valid && w_valid;
  assign beat_line_o = split_line;
  assign beat_illegal_o = split_illegal;
  assign beat_burst_o = split_burst;
  assign beat_strb_o = w_head.strb;
  assign beat_data_o = w_head.data;

  // beat counting per burst
  assign done_remaining = remaining_q[done_burst_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      error_q <= '0;
      burst_done_q <= 1'b0;
      burst_done_idx_q <= '0;
    end else begin
      if (aw_push) begin
        remaining_q[entry_idx] <= BeatCountWidth'(s_aw_i.len) + 1'b1;
        error_q[entry_idx] <= 1'b0;
      end
      if (done_i) begin
        remaining_q[done_burst_i] <= done_remaining - 1'b1;
        error_q[done_burst_i] <= error_q[done_burst_i] || done_err_i;
      end
      burst_done_q <= done_i && (done_remaining == BeatCountWidth'(1));
      burst_done_idx_q <= done_burst_i;
    end
  end

  chc_port_order #(
      .Entries(WriteBursts),
      .Ids    (AxiIds)
  ) u_order (
      .clk_i,
      .rst_ni,
      .push_i      (aw_push),
      .push_id_i   (s_aw_i.id),
      .push_entry_i(entry_idx),
      .done_i      (burst_done_q),
      .done_entry_i(burst_done_idx_q),
      .out_valid_o (out_valid),
      .out_id_o    (out_id),
      .out_entry_o (out_burst),
      .out_take_i  (out_take),
      .pending_o   (pending)
  );

  // b
  assign out_take = out_valid && (b_count < BCountWidth'(BDepth));
  assign b_beat   = '{id: out_id, resp: error_q[out_burst] ? RespSlvErr : RespOkay};

  chc_port_buf #(
      .Width($bits(axi_b_t)),
      .Depth(BDepth)
  ) u_b (
      .clk_i,
      .rst_ni,
      .push_i (out_take),
      .data_i (b_beat),
      .pop_i  (s_b_ready_i && s_b_valid_o),
      .valid_o(s_b_valid_o),
      .data_o (s_b_o),
      .count_o(b_count)
  );

  // drain tracking: bursts accepted by the cycle the block rose
  assign rise = blk_valid_i && !blk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q <= 1'b0;
      old_q <= '0;
      drained_o <= 1'b0;
    end else begin
      blk_valid_q <= blk_valid_i;
      if (!blk_valid_i) begin
        old_q <= '0;
        drained_o <= 1'b0;
      end else begin
        for (int unsigned burst = 0; burst < WriteBursts; burst++) begin
          if (burst_done_q && burst_done_idx_q == BurstWidth'(burst)) begin
            old_q[burst] <= 1'b0;
          end else if (rise) begin
            old_q[burst] <= pending[burst];
          end
        end
        drained_o <= blk_valid_q && (old_q == '0);
      end
    end
  end

  `CHC_ASSERT(WLastMatchesLen, beat_take_i |-> (w_head.last == split_last))
  `CHC_ASSERT(DoneOnOpenBurst, done_i |-> (pending[done_burst_i] && done_remaining != '0))
  `CHC_ASSERT(DoneNotNewBurst, done_i |-> !(aw_push && entry_idx == done_burst_i))
  `CHC_ASSERT(BStable, (s_b_valid_o && !s_b_ready_i) |=> (s_b_valid_o && $stable(s_b_o)))
  `CHC_ASSERT(BKnown, s_b_valid_o |-> !$isunknown(s_b_o))
  `CHC_ASSERT(OldIsPending, ((old_q & ~pending) == '0))
  `CHC_COVER(AllBurstsBusy, !entry_valid)
  `CHC_COVER(BBackpressure, s_b_valid_o && !s_b_ready_i)
  `CHC_COVER(WBeforeAw, w_valid && !split_valid)
  `CHC_COVER(BurstError, burst_done_q && error_q[burst_done_idx_q])

endmodule
