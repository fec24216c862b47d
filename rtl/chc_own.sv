`include "chc_assert.svh"

module chc_own
  import chc_pkg::*;
#(
    parameter int unsigned Sets = SetsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input inst_id_t     instance_id_i,
    input window_base_t hbm_base_i,
    input logic         init_done_i,

    // owner lookups
    input  line_t  port_line_i,
    output owner_t port_owner_o,
    input  line_t  snp_line_i,
    output owner_t snp_owner_o,

    // hbm requests from trackers and ordering table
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

    // hbm axi4 master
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

    // flip sequencer
    output logic                      blk_valid_o,
    output region_addr_t              blk_region_o,
    input  logic                      port_drained_i,
    input  logic                      trk_busy_i,
    input  logic                      wbt_busy_i,
    output flush_op_t     [Banks-1:0] flush_o,
    input  logic          [Banks-1:0] flush_take_i,
    input  flush_result_t [Banks-1:0] flush_result_i,
    output logic                      req_valid_o,
    output req_msg_t                  req_o,
    input  logic                      req_ready_i,
    input  logic                      rack_valid_i,
    input  logic                      rack_err_i,

    // error events
    input proto_err_t proto_err_i,

    // apb4 registers
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o
);

  localparam int unsigned CountWidth = 16;

  owner_t [Regions-1:0] owner_q;

  logic flip_start;
  region_t flip_region;
  owner_t flip_owner;
  logic flip_busy;
  logic [2:0] flip_step;
  logic flip_done;
  logic flip_error;
  logic [CountWidth-1:0] flip_written_back;
  logic [CountWidth-1:0] flip_invalidated;
  logic unexpected_rack;
  logic table_wr;
  region_t table_region;
  owner_t table_owner;
  proto_err_t proto_err;

  logic rd_err;
  line_t rd_err_line;
  logic wr_err;
  line_t wr_err_line;

  // owner table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= {Regions{OwnerHome}};
    end else if (table_wr) begin
      owner_q[table_region] <= table_owner;
    end
  end

  // lookups are combinational, and a line outside the window belongs to the home
  assign port_owner_o = line_in_window(
      port_line_i, hbm_base_i
  ) ? owner_q[line_region(
      port_line_i
  )] : OwnerHome;
  assign snp_owner_o = line_in_window(
      snp_line_i, hbm_base_i
  ) ? owner_q[line_region(
      snp_line_i
  )] : OwnerHome;

  chc_own_hbm u_hbm (
      .clk_i,
      .rst_ni,
      .hbm_base_i,
      .hbm_rd_valid_i,
      .hbm_rd_i,
      .hbm_rd_ready_o,
      .hbm_rdata_valid_o,
      .hbm_rdata_o,
      .hbm_rdata_ready_i,
      .hbm_wr_valid_i,
      .hbm_wr_i,
      .hbm_wr_ready_o,
      .hbm_wr_done_valid_o,
      .hbm_wr_done_o,
      .m_aw_valid_o,
      .m_aw_ready_i,
      .m_aw_o,
      .m_w_valid_o,
      .m_w_ready_i,
      .m_w_o,
      .m_b_valid_i,
      .m_b_ready_o,
      .m_b_i,
      .m_ar_valid_o,
      .m_ar_ready_i,
      .m_ar_o,
      .m_r_valid_i,
      .m_r_ready_o,
      .m_r_i,
      .rd_err_o     (rd_err),
      .rd_err_line_o(rd_err_line),
      .wr_err_o     (wr_err),
      .wr_err_line_o(wr_err_line)
  );

  chc_own_flip #(
      .Sets      (Sets),
      .CountWidth(CountWidth)
  ) u_flip (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .hbm_base_i,
      .init_done_i,
      .start_i          (flip_start),
      .region_i         (flip_region),
      .owner_i          (flip_owner),
      .cur_owner_i      (owner_q[table_region]),
      .busy_o           (flip_busy),
      .step_o           (flip_step),
      .done_o           (flip_done),
      .error_o          (flip_error),
      .written_back_o   (flip_written_back),
      .invalidated_o    (flip_invalidated),
      .unexpected_rack_o(unexpected_rack),
      .table_wr_o       (table_wr),
      .region_o         (table_region),
      .owner_o          (table_owner),
      .blk_valid_o,
      .blk_region_o,
      .port_drained_i,
      .trk_busy_i,
      .wbt_busy_i,
      .flush_o,
      .flush_take_i,
      .flush_result_i,
      .req_valid_o,
      .req_o,
      .req_ready_i,
      .rack_valid_i,
      .rack_err_i
  );

  // the link flags every unexpected message except a RegionAck, which only
  // the sequencer can judge
  always_comb begin
    proto_err = proto_err_i;
    proto_err.unexpected_rack = proto_err_i.unexpected_rack || unexpected_rack;
  end

  chc_own_regs #(
      .Sets      (Sets),
      .CountWidth(CountWidth)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .hbm_base_i,
      .owners_i           (owner_q),
      .flip_start_o       (flip_start),
      .flip_region_o      (flip_region),
      .flip_owner_o       (flip_owner),
      .flip_busy_i        (flip_busy),
      .flip_step_i        (flip_step),
      .flip_done_i        (flip_done),
      .flip_error_i       (flip_error),
      .flip_written_back_i(flip_written_back),
      .flip_invalidated_i (flip_invalidated),
      .proto_err_i        (proto_err),
      .rd_err_i           (rd_err),
      .rd_err_line_i      (rd_err_line),
      .wr_err_i           (wr_err),
      .wr_err_line_i      (wr_err_line),
      .rack_err_i         (flip_done && flip_error),
      .rack_err_region_i  (table_region),
      .apb_psel_i,
      .apb_penable_i,
      .apb_pwrite_i,
      .apb_paddr_i,
      .apb_pwdata_i,
      .apb_pstrb_i,
      .apb_pprot_i,
      .apb_prdata_o,
      .apb_pready_o,
      .apb_pslverr_o,
      .irq_o
  );

  `CHC_ASSERT(OwnerCodesLegal, table_wr |-> table_owner == OwnerHome || table_owner[2])
  `CHC_ASSERT(TableWrittenOnlyByFlip, table_wr |-> flip_done && !flip_error)
  `CHC_ASSERT_KNOWN(PortOwnerKnown, port_owner_o)
  `CHC_COVER(OwnerChanged, table_wr && owner_q[table_region] != table_owner)

endmodule
