`include "chc_assert.svh"

module chc_port
  import chc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input inst_id_t instance_id_i,
    input logic     init_done_i,

    // axi4 slave
    input  logic    s_aw_valid_i,
    output logic    s_aw_ready_o,
    input  axi_ax_t s_aw_i,
    input  logic    s_w_valid_i,
    output logic    s_w_ready_o,
    input  axi_w_t  s_w_i,
    output logic    s_b_valid_o,
    input  logic    s_b_ready_i,
    output axi_b_t  s_b_o,
    input  logic    s_ar_valid_i,
    output logic    s_ar_ready_o,
    input  axi_ax_t s_ar_i,
    output logic    s_r_valid_o,
    input  logic    s_r_ready_i,
    output axi_r_t  s_r_o,

    // owner lookup
    output line_t  own_line_o,
    input  owner_t own_owner_i,

    // flip block
    input  logic         blk_valid_i,
    input  region_addr_t blk_region_i,
    output logic         blk_drained_o,

    // bank input queues
    output logic   [Banks-1:0] op_valid_o,
    output cl_op_t             op_o,
    input  logic   [Banks-1:0] op_rd_ready_i,
    input  logic   [Banks-1:0] op_wr_ready_i,

    // response bus
    input  logic    [Banks-1:0] rsp_valid_i,
    input  cl_rsp_t [Banks-1:0] rsp_i,
    output logic    [Banks-1:0] rsp_ready_o
);

  logic   ar_touch;
  logic   aw_touch;
  logic   ar_hold;
  logic   aw_hold;

  logic   rd_beat_valid;
  line_t  rd_beat_line;
  logic   rd_beat_illegal;
  slot_t  rd_beat_slot;
  logic   rd_beat_take;

  axi_id_t rd_beat_id;
  logic    rd_issue_valid;
  line_t   rd_issue_line;
  logic    rd_issue_illegal;
  slot_t   rd_issue_slot;
  logic    rd_issue_take;

  logic   wr_beat_valid;
  line_t  wr_beat_line;
  logic   wr_beat_illegal;
  burst_t wr_beat_burst;
  strb_t  wr_beat_strb;
  data_t  wr_beat_data;
  logic   wr_beat_take;

  logic   local_valid;
  logic   local_write;
  slot_t  local_idx;
  logic   local_err;
  logic   local_take;

  logic   ret_wr_en;
  slot_t  ret_wr_slot;
  data_t  ret_wr_data;
  logic   done_valid;
  logic   done_write;
  slot_t  done_idx;
  logic   done_err;

  logic   rd_drained;
  logic   wr_drained;

  // a legal burst stays inside one 4 KiB page and so inside one region, so
  // a flip holds only bursts that start in the blocked region of the window
  assign ar_touch = s_ar_i.addr[AddrWidth-1:RegionLsb] == blk_region_i;
  assign aw_touch = s_aw_i.addr[AddrWidth-1:RegionLsb] == blk_region_i;
  assign ar_hold = blk_valid_i && s_ar_valid_i && ar_touch;
  assign aw_hold = blk_valid_i && s_aw_valid_i && aw_touch;
  assign blk_drained_o = blk_valid_i && rd_drained && wr_drained;

  chc_port_read u_read (
      .clk_i,
      .rst_ni,
      .init_done_i,
      .s_ar_valid_i,
      .s_ar_ready_o,
      .s_ar_i,
      .s_r_valid_o,
      .s_r_ready_i,
      .s_r_o,
      .ar_hold_i     (ar_hold),
      .beat_valid_o  (rd_beat_valid),
      .beat_line_o   (rd_beat_line),
      .beat_id_o     (rd_beat_id),
      .beat_illegal_o(rd_beat_illegal),
      .beat_slot_o   (rd_beat_slot),
      .beat_take_i   (rd_beat_take),
      .ret_wr_en_i   (ret_wr_en),
      .ret_wr_slot_i (ret_wr_slot),
      .ret_wr_data_i (ret_wr_data),
      .done_i        (done_valid && !done_write),
      .done_slot_i   (done_idx),
      .done_err_i    (done_err),
      .blk_valid_i,
      .drained_o     (rd_drained)
  );

  chc_port_line_order u_line_order (
      .clk_i,
      .rst_ni,
      .beat_valid_i   (rd_beat_valid),
      .beat_line_i    (rd_beat_line),
      .beat_id_i      (rd_beat_id),
      .beat_illegal_i (rd_beat_illegal),
      .beat_slot_i    (rd_beat_slot),
      .beat_take_o    (rd_beat_take),
      .issue_valid_o  (rd_issue_valid),
      .issue_line_o   (rd_issue_line),
      .issue_illegal_o(rd_issue_illegal),
      .issue_slot_o   (rd_issue_slot),
      .issue_take_i   (rd_issue_take),
      .done_i         (done_valid && !done_write),
      .done_slot_i    (done_idx)
  );

  chc_port_write u_write (
      .clk_i,
      .rst_ni,
      .init_done_i,
      .s_aw_valid_i,
      .s_aw_ready_o,
      .s_aw_i,
      .s_w_valid_i,
      .s_w_ready_o,
      .s_w_i,
      .s_b_valid_o,
      .s_b_ready_i,
      .s_b_o,
      .aw_hold_i     (aw_hold),
      .beat_valid_o  (wr_beat_valid),
      .beat_line_o   (wr_beat_line),
      .beat_illegal_o(wr_beat_illegal),
      .beat_burst_o  (wr_beat_burst),
      .beat_strb_o   (wr_beat_strb),
      .beat_data_o   (wr_beat_data),
      .beat_take_i   (wr_beat_take),
      .done_i        (done_valid && done_write),
      .done_burst_i  (done_idx),
      .done_err_i    (done_err),
      .blk_valid_i,
      .drained_o     (wr_drained)
  );

  chc_port_issue u_issue (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .rd_valid_i   (rd_issue_valid),
      .rd_line_i    (rd_issue_line),
      .rd_illegal_i (rd_issue_illegal),
      .rd_slot_i    (rd_issue_slot),
      .rd_take_o    (rd_issue_take),
      .wr_valid_i   (wr_beat_valid),
      .wr_line_i    (wr_beat_line),
      .wr_illegal_i (wr_beat_illegal),
      .wr_burst_i   (wr_beat_burst),
      .wr_strb_i    (wr_beat_strb),
      .wr_data_i    (wr_beat_data),
      .wr_take_o    (wr_beat_take),
      .own_line_o,
      .own_owner_i,
      .op_valid_o,
      .op_o,
      .op_rd_ready_i,
      .op_wr_ready_i,
      .local_valid_o(local_valid),
      .local_write_o(local_write),
      .local_idx_o  (local_idx),
      .local_err_o  (local_err),
      .local_take_i (local_take)
  );

  chc_port_rsp u_rsp (
      .clk_i,
      .rst_ni,
      .rsp_valid_i,
      .rsp_i,
      .rsp_ready_o,
      .local_valid_i(local_valid),
      .local_write_i(local_write),
      .local_idx_i  (local_idx),
      .local_err_i  (local_err),
      .local_take_o (local_take),
      .ret_wr_en_o  (ret_wr_en),
      .ret_wr_slot_o(ret_wr_slot),
      .ret_wr_data_o(ret_wr_data),
      .done_valid_o (done_valid),
      .done_write_o (done_write),
      .done_idx_o   (done_idx),
      .done_err_o   (done_err)
  );

  `CHC_ASSERT(NoReadyBeforeInit, !init_done_i |-> !(s_ar_ready_o || s_aw_ready_o || s_w_ready_o))
  `CHC_ASSERT_KNOWN(ArReadyKnown, s_ar_ready_o)
  `CHC_ASSERT_KNOWN(AwReadyKnown, s_aw_ready_o)
  `CHC_ASSERT_KNOWN(WReadyKnown, s_w_ready_o)
  `CHC_ASSERT_KNOWN(RValidKnown, s_r_valid_o)
  `CHC_ASSERT_KNOWN(BValidKnown, s_b_valid_o)
  `CHC_ASSERT_KNOWN(OpValidKnown, op_valid_o)
  `CHC_ASSERT_KNOWN(RspReadyKnown, rsp_ready_o)
  `CHC_ASSERT_KNOWN(DrainedKnown, blk_drained_o)

endmodule
