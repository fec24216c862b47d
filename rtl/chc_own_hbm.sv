`include "chc_assert.svh"

module chc_own_hbm
  import chc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

    // requests from trackers and ordering table
    input  logic        hbm_rd_valid_i,
    input  hbm_rd_req_t hbm_rd_i,
    output logic        hbm_rd_ready_o,
    output logic        hbm_rdata_valid_o,
    output hbm_rd_rsp_t hbm_rdata_o,
    input  logic        hbm_rdata_ready_i,
    input  logic        hbm_wr_valid_i,
    input  hbm_wr_req_t hbm_wr_i,
    output logic        hbm_wr_ready_o,
    output logic        hbm_wr_done_valid_o,
    output hbm_wr_rsp_t hbm_wr_done_o,

    // axi4 master
    output logic    m_aw_valid_o,
    input  logic    m_aw_ready_i,
    output axi_ax_t m_aw_o,
    output logic    m_w_valid_o,
    input  logic    m_w_ready_i,
    output axi_w_t  m_w_o,
    input  logic    m_b_valid_i,
    output logic    m_b_ready_o,
    input  axi_b_t  m_b_i,
    output logic    m_ar_valid_o,
    input  logic    m_ar_ready_i,
    output axi_ax_t m_ar_o,
    input  logic    m_r_valid_i,
    output logic    m_r_ready_o,
    input  axi_r_t  m_r_i,

    // errors, with the line of the failing access
    output logic  rd_err_o,
    output line_t rd_err_line_o,
    output logic  wr_err_o,
    output line_t wr_err_line_o
);

  // only the offset inside the window is kept per outstanding id
  localparam int unsigned OffsetWidth = LineAddrWidth - WindowBaseWidth;
  localparam int unsigned SkidDepth = 2;
  localparam logic [2:0] LineSize = 3'd6;
  localparam logic [3:0] CacheNormal = 4'b0011;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [$clog2(SkidDepth + 1)-1:0] skid_count_t;

  localparam skid_count_t SkidFull = skid_count_t'(SkidDepth);

  typedef struct packed {
    axi_id_t id;
    data_t data;
    logic err;
  } rbeat_t;

  logic active_q;

  logic ar_full;
  logic ar_push;
  hbm_rd_req_t ar_head;
  logic aw_full;
  logic w_full;
  logic wr_push;
  wbt_idx_t aw_id;
  line_t aw_line;
  data_t w_head;
  logic r_full;
  logic r_push;
  rbeat_t r_in;
  rbeat_t r_head;

  skid_count_t ar_count;
  skid_count_t aw_count;
  skid_count_t w_count;
  skid_count_t r_count;

  logic b_valid_q;
  axi_b_t b_q;
  logic rd_err_q;
  offset_t rd_offset;
  offset_t wr_offset;

  // ports open only after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // read requests
  assign hbm_rd_ready_o = active_q && !ar_full;
  assign ar_push = hbm_rd_valid_i && hbm_rd_ready_o;

  chc_fifo #(
      .Width($bits(hbm_rd_req_t)),
      .Depth(SkidDepth)
  ) u_ar_fifo (
      .clk_i,
      .rst_ni,
      .push_i (ar_push),
      .data_i (hbm_rd_i),
      .full_o (ar_full),
      .pop_i  (m_ar_valid_o && m_ar_ready_i),
      .valid_o(m_ar_valid_o),
      .data_o (ar_head),
      .count_o(ar_count)
  );

  assign m_ar_o = '{
          id: axi_id_t'(ar_head.id),
          addr: {ar_head.line, LineOffsetWidth'(0)},
          len: 8'd0,
          size: LineSize,
          burst: BurstIncr,
          lock: 1'b0,
          cache: CacheNormal,
          prot: 3'b000
      };

  // write address and data enter together
  assign hbm_wr_ready_o = active_q && !aw_full && !w_full;
  assign wr_push = hbm_wr_valid_i && hbm_wr_ready_o;

  chc_fifo #(
      .Width($bits(wbt_idx_t) + LineAddrWidth),
      .Depth(SkidDepth)
  ) u_aw_fifo (
      .clk_i,
      .rst_ni,
      .push_i (wr_push),
      .data_i ({hbm_wr_i.id, hbm_wr_i.line}),
      .full_o (aw_full),
      .pop_i  (m_aw_valid_o && m_aw_ready_i),
      .valid_o(m_aw_valid_o),
      .data_o ({aw_id, aw_line}),
      .count_o(aw_count)
  );

  chc_fifo #(
      .Width(DataWidth),
      .Depth(SkidDepth)
  ) u_w_fifo (
      .clk_i,
      .rst_ni,
      .push_i (wr_push),
      .data_i (hbm_wr_i.data),
      .full_o (w_full),
      .pop_i  (m_w_valid_o && m_w_ready_i),
      .valid_o(m_w_valid_o),
      .data_o (w_head),
      .count_o(w_count)
  );

  assign m_aw_o = '{
          id: axi_id_t'(aw_id),
          addr: {aw_line, LineOffsetWidth'(0)},
          len: 8'd0,
          size: LineSize,
          burst: BurstIncr,
          lock: 1'b0,
          cache: CacheNormal,
          prot: 3'b000
      };

  assign m_w_o = '{data: w_head, strb: '1, last: 1'b1};

  // read data, any order
  assign m_r_ready_o = active_q && !r_full;
  assign r_push = m_r_valid_i && m_r_ready_o;
  assign r_in = '{id: m_r_i.id, data: m_r_i.data, err: m_r_i.resp[1]};

  chc_fifo #(
      .Width($bits(rbeat_t)),
      .Depth(SkidDepth)
  ) u_r_fifo (
      .clk_i,
      .rst_ni,
      .push_i (r_push),
      .data_i (r_in),
      .full_o (r_full),
      .pop_i  (hbm_rdata_valid_o && hbm_rdata_ready_i),
      .valid_o(hbm_rdata_valid_o),
      .data_o (r_head),
      .count_o(r_count)
  );

  assign hbm_rdata_o = '{id: trk_idx_t'(r_head.id), data: r_head.data, err: r_head.err};

  // write responses are always sunk
  assign m_b_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
      rd_err_q <= 1'b0;
    end else begin
      b_valid_q <= m_b_valid_i && m_b_ready_o;
      if (m_b_valid_i) begin
        b_q <= m_b_i;
      end
      rd_err_q <= r_push && r_in.err;
    end
  end

  assign hbm_wr_done_valid_o = b_valid_q;
  assign hbm_wr_done_o = '{id: wbt_idx_t'(b_q.id), err: b_q.resp[1]};

  // line of each outstanding id, read back only to report an error
  chc_ram_1r1w #(
      .Depth(Trackers),
      .Width(OffsetWidth)
  ) u_rd_lines (
      .clk_i,
      .rst_ni,
      .rd_en_i  (r_push && r_in.err),
      .rd_addr_i(trk_idx_t'(m_r_i.id)),
      .rd_data_o(rd_offset),
      .wr_en_i  (ar_push),
      .wr_addr_i(hbm_rd_i.id),
      .wr_data_i(offset_t'(hbm_rd_i.line))
  );

  chc_ram_1r1w #(
      .Depth(TableEntries),
      .Width(OffsetWidth)
  ) u_wr_lines (
      .clk_i,
      .rst_ni,
      .rd_en_i  (m_b_valid_i && m_b_ready_o && m_b_i.resp[1]),
      .rd_addr_i(wbt_idx_t'(m_b_i.id)),
      .rd_data_o(wr_offset),
      .wr_en_i  (wr_push),
      .wr_addr_i(hbm_wr_i.id),
      .wr_data_i(offset_t'(hbm_wr_i.line))
  );

  assign rd_err_o = rd_err_q;
  assign rd_err_line_o = {hbm_base_i, rd_offset};
  assign wr_err_o = b_valid_q && b_q.resp[1];
  assign wr_err_line_o = {hbm_base_i, wr_offset};

`ifdef CHC_SVA_ON
  // outstanding ids, kept for the checks only
  logic [Trackers-1:0] rd_busy_q;
  logic [TableEntries-1:0] wr_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
    end else begin
      for (int i = 0; i < Trackers; i++) begin
        if (ar_push && hbm_rd_i.id == trk_idx_t'(i)) begin
          rd_busy_q[i] <= 1'b1;
        end else if (r_push && m_r_i.id == axi_id_t'(i)) begin
          rd_busy_q[i] <= 1'b0;
        end
      end
      for (int i = 0; i < TableEntries; i++) begin
        if (wr_push && hbm_wr_i.id == wbt_idx_t'(i)) begin
          wr_busy_q[i] <= 1'b1;
        end else if (m_b_valid_i && m_b_ready_o && m_b_i.id == axi_id_t'(i)) begin
          wr_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  `CHC_ASSERT(ReadIdFree, ar_push |-> !rd_busy_q[hbm_rd_i.id])
  `CHC_ASSERT(WriteIdFree, wr_push |-> !wr_busy_q[hbm_wr_i.id])
  `CHC_ASSERT(ReadDataForOutstandingId, r_push |-> rd_busy_q[trk_idx_t'(m_r_i.id)])
  `CHC_ASSERT(WriteRespForOutstandingId,
              m_b_valid_i && m_b_ready_o |-> wr_busy_q[wbt_idx_t'(m_b_i.id)])
`endif

  // axi4 handshakes
  `CHC_ASSERT(ArHeld, m_ar_valid_o && !m_ar_ready_i |=> m_ar_valid_o && $stable(m_ar_o))
  `CHC_ASSERT(AwHeld, m_aw_valid_o && !m_aw_ready_i |=> m_aw_valid_o && $stable(m_aw_o))
  `CHC_ASSERT(WHeld, m_w_valid_o && !m_w_ready_i |=> m_w_valid_o && $stable(m_w_o))
  `CHC_ASSERT(RSingleBeat, m_r_valid_i |-> m_r_i.last)
  `CHC_ASSERT(RdataHeld, hbm_rdata_valid_o && !hbm_rdata_ready_i |=> hbm_rdata_valid_o && $stable
                         (hbm_rdata_o))
  `CHC_ASSERT_KNOWN(ArValidKnown, m_ar_valid_o)
  `CHC_ASSERT_KNOWN(AwValidKnown, m_aw_valid_o)
  `CHC_ASSERT_KNOWN(WValidKnown, m_w_valid_o)
  `CHC_ASSERT_KNOWN(ReadyOutKnown, {m_r_ready_o, m_b_ready_o})
  `CHC_ASSERT_KNOWN(RespValidKnown, {m_r_valid_i, m_b_valid_i})
  `CHC_ASSERT(ReadLineInWindow, ar_push |-> line_in_window(hbm_rd_i.line, hbm_base_i))
  `CHC_ASSERT(WriteLineInWindow, wr_push |-> line_in_window(hbm_wr_i.line, hbm_base_i))

  `CHC_COVER(ReadError, rd_err_o)
  `CHC_COVER(WriteError, wr_err_o)
  `CHC_COVER(ReadRequestsBackedUp, ar_count == SkidFull)
  `CHC_COVER(WriteAddressBackedUp, aw_count == SkidFull && w_count != SkidFull)
  `CHC_COVER(WriteDataBackedUp, w_count == SkidFull && aw_count != SkidFull)
  `CHC_COVER(ReadDataBackedUp, r_count == SkidFull)
  `CHC_COVER(ReadDataHeldOff, hbm_rdata_valid_o && !hbm_rdata_ready_i)

endmodule
