`include "chc_assert.svh"

module chc_port_read
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // axi4 read channels
    input  logic    s_ar_valid_i,
    output logic    s_ar_ready_o,
    // lock, cache and prot are accepted and do not change how a burst is handled
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_ax_t s_ar_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    s_r_valid_o,
    input  logic    s_r_ready_i,
    output axi_r_t  s_r_o,
    input  logic    ar_hold_i,

    // beats to the line order stage
    output logic    beat_valid_o,
    output line_t   beat_line_o,
    output axi_id_t beat_id_o,
    output logic    beat_illegal_o,
    output slot_t   beat_slot_o,
    input  logic    beat_take_i,

    // return data and completions
    input logic  ret_wr_en_i,
    input slot_t ret_wr_slot_i,
    input data_t ret_wr_data_i,
    input logic  done_i,
    input slot_t done_slot_i,
    input logic  done_err_i,

    // flip block
    input  logic blk_valid_i,
    output logic drained_o
);

  localparam int unsigned ArDepth = 2;
  localparam int unsigned RDepth = 3;
  localparam int unsigned ArCountWidth = $clog2(ArDepth + 1);
  localparam int unsigned RCountWidth = $clog2(RDepth + 1);

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
  } ar_entry_t;

  // ar buffer and burst split
  logic ar_push;
  ar_entry_t ar_in;
  logic ar_valid;
  ar_entry_t ar_head;
  logic ar_pop;
  logic [ArCountWidth-1:0] ar_count;
  logic split_valid;
  line_t split_line;
  logic split_last;
  logic split_illegal;
  axi_id_t split_id;
  logic take;

  // slots
  logic slot_valid;
  slot_t slot_idx;
  logic [ReadSlots-1:0] slot_last_q;
  logic [ReadSlots-1:0] slot_err_q;
  logic [ReadSlots-1:0] pending;

  // return
  logic out_valid;
  axi_id_t out_id;
  slot_t out_slot;
  logic out_take;
  logic r1_valid_q;
  axi_id_t r1_id_q;
  logic r1_last_q;
  logic r1_err_q;
  data_t ram_rdata;
  axi_r_t r1_beat;
  logic [RCountWidth-1:0] r_count;

  // drain tracking
  logic blk_valid_q;
  logic rise;
  logic [ReadSlots-1:0] old_q;
  logic [ArCountWidth-1:0] old_bursts_q;
  logic split_old_q;
  logic beat_old;

  assign s_ar_ready_o = init_done_i && (ar_count < ArCountWidth'(ArDepth)) && !ar_hold_i;
  assign ar_push = s_ar_valid_i && s_ar_ready_o;
  assign ar_in = '{
          id: s_ar_i.id,
          addr: s_ar_i.addr,
          len: s_ar_i.len,
          size: s_ar_i.size,
          burst: s_ar_i.burst
      };

  chc_port_buf #(
      .Width($bits(ar_entry_t)),
      .Depth(ArDepth)
  ) u_ar (
      .clk_i,
      .rst_ni,
      .push_i (ar_push),
      .data_i (ar_in),
      .pop_i  (ar_pop),
      .valid_o(ar_valid),
      .data_o (ar_head),
      .count_o(ar_count)
  );

  chc_port_split #(
      .TagWidth(AxiIdWidth)
  ) u_split (
      .clk_i,
      .rst_ni,
      .load_valid_i(ar_valid),
      .load_addr_i(ar_head.addr),
      .load_len_i(ar_head.len),
      .load_size_i(ar_head.size),
      .load_burst_i(ar_head.burst),
      .load_tag_i(ar_head.id),
      .load_take_o(ar_pop),
      .beat_valid_o(split_valid),
      .beat_line_o(split_line),
      .beat_last_o(split_last),
      .beat_illegal_o(split_illegal),
      .beat_tag_o(split_id),
      .beat_take_i(take)
  );

  // a slot is taken per beat in beat order, which fixes the id order of r
  assign beat_valid_o = split_valid && slot_valid;
  assign beat_line_o = split_line;
  assign beat_id_o = split_id;
  assign beat_illegal_o = split_illegal;
  assign beat_slot_o = slot_idx;
  assign take = beat_take_i;

  chc_port_alloc #(
      .Entries(ReadSlots)
  ) u_slots (
      .clk_i,
      .rst_ni,
      .valid_o   (slot_valid),
      .idx_o     (slot_idx),
      .take_i    (take),
      .free_i    (out_take),
      .free_idx_i(out_slot)
  );

  chc_port_order #(
      .Entries(ReadSlots),
      .Ids    (AxiIds)
  ) u_order (
      .clk_i,
      .rst_ni,
      .push_i      (take),
      .push_id_i   (split_id),
      .push_entry_i(slot_idx),
      .done_i,
      .done_entry_i(done_slot_i),
      .out_valid_o (out_valid),
      .out_id_o    (out_id),
      .out_entry_o (out_slot),
      .out_take_i  (out_take),
      .pending_o   (pending)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_last_q <= '0;
      slot_err_q  <= '0;
    end else begin
      if (take) begin
        slot_last_q[slot_idx] <= split_last;
      end
      if (done_i) begin
        slot_err_q[done_slot_i] <= done_err_i;
      end
    end
  end

  // return buffer
  chc_ram_1r1w #(
      .Depth(ReadSlots),
      .Width(DataWidth)
  ) u_ret (
      .clk_i,
      .rst_ni,
      .rd_en_i  (out_take),
      .rd_addr_i(out_slot),
      .rd_data_o(ram_rdata),
      .wr_en_i  (ret_wr_en_i),
      .wr_addr_i(ret_wr_slot_i),
      .wr_data_i(ret_wr_data_i)
  );

  // r pipeline, the output buffer has room for every beat already read
  assign out_take = out_valid &&
                    ((RCountWidth + 1)'(r_count) + (RCountWidth + 1)'(r1_valid_q)) <
                    (RCountWidth + 1)'(RDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_id_q <= '0;
      r1_last_q <= 1'b0;
      r1_err_q <= 1'b0;
    end else begin
      r1_valid_q <= out_take;
      if (out_take) begin
        r1_id_q   <= out_id;
        r1_last_q <= slot_last_q[out_slot];
        r1_err_q  <= slot_err_q[out_slot];
      end
    end
  end

  // an errored beat carries zero data whatever the bank returned
  assign r1_beat = '{
          id: r1_id_q,
          data: r1_err_q ? '0 : ram_rdata,
          resp: r1_err_q ? RespSlvErr : RespOkay,
          last: r1_last_q
      };

  chc_port_buf #(
      .Width($bits(axi_r_t)),
      .Depth(RDepth)
  ) u_r (
      .clk_i,
      .rst_ni,
      .push_i (r1_valid_q),
      .data_i (r1_beat),
      .pop_i  (s_r_ready_i && s_r_valid_o),
      .valid_o(s_r_valid_o),
      .data_o (s_r_o),
      .count_o(r_count)
  );

  // drain tracking: slots busy when the block rose, and slots that bursts
  // accepted by then take later, must all see their responses
  assign rise = blk_valid_i && !blk_valid_q;
  assign beat_old = split_old_q || rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q <= 1'b0;
      old_q <= '0;
      old_bursts_q <= '0;
      split_old_q <= 1'b0;
      drained_o <= 1'b0;
    end else begin
      blk_valid_q <= blk_valid_i;
      if (!blk_valid_i) begin
        old_q <= '0;
        old_bursts_q <= '0;
        split_old_q <= 1'b0;
        drained_o <= 1'b0;
      end else begin
        for (int unsigned slot = 0; slot < ReadSlots; slot++) begin
          if (take && beat_old && slot_idx == SlotWidth'(slot)) begin
            old_q[slot] <= 1'b1;
          end else if (done_i && done_slot_i == SlotWidth'(slot)) begin
            old_q[slot] <= 1'b0;
          end else if (rise) begin
            old_q[slot] <= pending[slot];
          end
        end
        if (rise) begin
          old_bursts_q <= ar_count + ArCountWidth'(ar_push) - ArCountWidth'(ar_pop);
        end else if (ar_pop && old_bursts_q != '0) begin
          old_bursts_q <= old_bursts_q - 1'b1;
        end
        if (ar_pop) begin
          split_old_q <= (old_bursts_q != '0) || rise;
        end else if (take && split_last) begin
          split_old_q <= 1'b0;
        end else if (rise) begin
          split_old_q <= split_valid;
        end
        drained_o <= blk_valid_q && (old_q == '0) && (old_bursts_q == '0) && !split_old_q;
      end
    end
  end

  `CHC_ASSERT(TakeHasSlot, take |-> (split_valid && slot_valid))
  `CHC_ASSERT(ReturnWriteOnPending, ret_wr_en_i |-> pending[ret_wr_slot_i])
  `CHC_ASSERT(ReturnNotRead, !(ret_wr_en_i && out_take && ret_wr_slot_i == out_slot))
  `CHC_ASSERT(RStable, (s_r_valid_o && !s_r_ready_i) |=> (s_r_valid_o && $stable(s_r_o)))
  `CHC_ASSERT(RDataKnown, s_r_valid_o |-> !$isunknown(s_r_o))
  `CHC_ASSERT(OldIsPending, ((old_q & ~pending) == '0))
  `CHC_COVER(AllSlotsBusy, !slot_valid)
  `CHC_COVER(RBackpressure, s_r_valid_o && !s_r_ready_i)
  `CHC_COVER(ArHeld, s_ar_valid_i && ar_hold_i)
  `CHC_COVER(BlockWithOpenSlots, rise && pending != '0)

endmodule
