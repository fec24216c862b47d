`include "chc_assert.svh"

module chc_dcc
  import chc_pkg::*;
#(
    parameter int unsigned Sets        = SetsDefault,
    parameter int unsigned RspCredits  = RspCreditsDefault,
    parameter int unsigned FillCredits = FillCreditsDefault,
    parameter int unsigned SnpCredits  = SnpCreditsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input inst_id_t     instance_id_i,
    input window_base_t hbm_base_i,

    // cluster axi4 slave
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

    // host link, device to home
    output logic      req_valid_o,
    output req_msg_t  req_msg_o,
    input  logic      req_credit_i,
    output logic      edat_valid_o,
    output dat_msg_t  edat_msg_o,
    input  logic      edat_credit_i,
    output logic      srsp_valid_o,
    output srsp_msg_t srsp_msg_o,
    input  logic      srsp_credit_i,

    // host link, home to device
    input  logic     rsp_valid_i,
    input  rsp_msg_t rsp_msg_i,
    output logic     rsp_credit_o,
    input  logic     fdat_valid_i,
    input  dat_msg_t fdat_msg_i,
    output logic     fdat_credit_o,
    input  logic     snp_valid_i,
    input  snp_msg_t snp_msg_i,
    output logic     snp_credit_o,
    output logic     link_active_o,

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

  // init
  logic [Banks-1:0] bank_init_done;
  logic init_done;

  // port and banks
  line_t port_own_line;
  owner_t port_owner;
  logic blk_valid;
  region_addr_t blk_region;
  logic blk_port_drained;
  logic [Banks-1:0] op_valid;
  cl_op_t op;
  logic [Banks-1:0] op_rd_ready;
  logic [Banks-1:0] op_wr_ready;
  logic [Banks-1:0] rsp_valid;
  cl_rsp_t [Banks-1:0] rsp;
  logic [Banks-1:0] rsp_ready;

  // snoops
  snp_op_t [Banks-1:0] bank_snp;
  logic [Banks-1:0] bank_snp_take;
  snp_result_t [Banks-1:0] bank_snp_result;
  line_t snp_own_line;
  owner_t snp_owner;
  logic snp_rd_valid;
  wbt_idx_t snp_rd_idx;
  data_t snp_rd_data;
  logic snp_srsp_valid;
  srsp_msg_t snp_srsp;
  logic snp_srsp_ready;
  logic snp_done;

  // trackers
  search_t [Banks-1:0] trk_search;
  trk_match_t [Banks-1:0] trk_match;
  spare_t [Banks-1:0] trk_spare;
  trk_update_t [Banks-1:0] trk_update;
  fill_offer_t [Banks-1:0] fill_offer;
  logic [Banks-1:0] fill_take;
  fbuf_rd_t [Banks-1:0] fbuf_rd;
  data_t fbuf_rdata;
  logic trk_req_valid;
  req_msg_t trk_req;
  logic trk_req_ready;
  logic trk_blk_busy;
  logic err_go;
  logic err_data;
  logic [TrackerWidth:0] trk_busy_count;

  // ordering table
  search_t [Banks-1:0] wbt_search;
  wbt_match_t [Banks-1:0] wbt_match;
  spare_t [Banks-1:0] wbt_spare;
  wbt_update_t [Banks-1:0] wbt_update;
  victim_t [Banks-1:0] victim;
  logic [Banks-1:0] victim_busy;
  logic [TableEntries-1:0] wbt_retire;
  logic wbt_req_valid;
  req_msg_t wbt_req;
  dat_msg_t wbt_edat;
  logic wbt_req_ready;
  logic wbt_blk_busy;
  logic err_wback;
  logic [TableWidth:0] wbt_busy_count;

  // link to units
  logic link_trk_rsp_valid;
  rsp_msg_t link_trk_rsp;
  logic link_wback_valid;
  wbt_idx_t link_wback_idx;
  logic link_rack_valid;
  logic link_rack_err;
  logic link_fdat_valid;
  dat_msg_t link_fdat;
  logic link_snp_valid;
  snp_msg_t link_snp;
  logic err_reserved;

  // hbm requests
  logic hbm_rd_valid;
  hbm_rd_req_t hbm_rd;
  logic hbm_rd_ready;
  logic hbm_rdata_valid;
  hbm_rd_rsp_t hbm_rdata;
  logic hbm_rdata_ready;
  logic hbm_wr_valid;
  hbm_wr_req_t hbm_wr;
  logic hbm_wr_ready;
  logic hbm_wr_done_valid;
  hbm_wr_rsp_t hbm_wr_done;

  // flip
  flush_op_t [Banks-1:0] flush_op;
  logic [Banks-1:0] flush_take;
  flush_result_t [Banks-1:0] flush_result;
  logic own_req_valid;
  req_msg_t own_req;
  logic own_req_ready;
  proto_err_t proto_err;

  // observation point for the testbench's state checkers
  tag_obs_t [Banks-1:0] tag_obs;

  assign init_done = &bank_init_done;

  assign proto_err = '{
          unexpected_go: err_go,
          unexpected_data: err_data,
          unexpected_wback: err_wback,
          unexpected_rack: 1'b0,
          reserved_op: err_reserved
      };

  chc_port u_port (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .init_done_i  (init_done),
      .s_aw_valid_i,
      .s_aw_ready_o,
      .s_aw_i,
      .s_w_valid_i,
      .s_w_ready_o,
      .s_w_i,
      .s_b_valid_o,
      .s_b_ready_i,
      .s_b_o,
      .s_ar_valid_i,
      .s_ar_ready_o,
      .s_ar_i,
      .s_r_valid_o,
      .s_r_ready_i,
      .s_r_o,
      .own_line_o   (port_own_line),
      .own_owner_i  (port_owner),
      .blk_valid_i  (blk_valid),
      .blk_region_i (blk_region),
      .blk_drained_o(blk_port_drained),
      .op_valid_o   (op_valid),
      .op_o         (op),
      .op_rd_ready_i(op_rd_ready),
      .op_wr_ready_i(op_wr_ready),
      .rsp_valid_i  (rsp_valid),
      .rsp_i        (rsp),
      .rsp_ready_o  (rsp_ready)
  );

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    chc_bank #(
        .Sets     (Sets),
        .BankIndex(bank)
    ) u_bank (
        .clk_i,
        .rst_ni,
        .init_done_o   (bank_init_done[bank]),
        .op_valid_i    (op_valid[bank]),
        .op_i          (op),
        .op_rd_ready_o (op_rd_ready[bank]),
        .op_wr_ready_o (op_wr_ready[bank]),
        .rsp_valid_o   (rsp_valid[bank]),
        .rsp_o         (rsp[bank]),
        .rsp_ready_i   (rsp_ready[bank]),
        .snp_i         (bank_snp[bank]),
        .snp_take_o    (bank_snp_take[bank]),
        .snp_result_o  (bank_snp_result[bank]),
        .fill_i        (fill_offer[bank]),
        .fill_take_o   (fill_take[bank]),
        .fbuf_rd_o     (fbuf_rd[bank]),
        .fbuf_rdata_i  (fbuf_rdata),
        .trk_search_o  (trk_search[bank]),
        .trk_match_i   (trk_match[bank]),
        .trk_spare_i   (trk_spare[bank]),
        .trk_update_o  (trk_update[bank]),
        .wbt_search_o  (wbt_search[bank]),
        .wbt_match_i   (wbt_match[bank]),
        .wbt_spare_i   (wbt_spare[bank]),
        .wbt_update_o  (wbt_update[bank]),
        .victim_o      (victim[bank]),
        .victim_busy_i (victim_busy[bank]),
        .flush_i       (flush_op[bank]),
        .flush_take_o  (flush_take[bank]),
        .flush_result_o(flush_result[bank]),
        .tag_obs_o     (tag_obs[bank])
    );
  end

  chc_mshr u_mshr (
      .clk_i,
      .rst_ni,
      .search_i         (trk_search),
      .match_o          (trk_match),
      .spare_o          (trk_spare),
      .update_i         (trk_update),
      .fill_o           (fill_offer),
      .fill_take_i      (fill_take),
      .fbuf_rd_i        (fbuf_rd),
      .fbuf_rdata_o     (fbuf_rdata),
      .wbt_retire_i     (wbt_retire),
      .req_valid_o      (trk_req_valid),
      .req_o            (trk_req),
      .req_ready_i      (trk_req_ready),
      .rsp_valid_i      (link_trk_rsp_valid),
      .rsp_i            (link_trk_rsp),
      .fdat_valid_i     (link_fdat_valid),
      .fdat_i           (link_fdat),
      .hbm_rd_valid_o   (hbm_rd_valid),
      .hbm_rd_o         (hbm_rd),
      .hbm_rd_ready_i   (hbm_rd_ready),
      .hbm_rdata_valid_i(hbm_rdata_valid),
      .hbm_rdata_i      (hbm_rdata),
      .hbm_rdata_ready_o(hbm_rdata_ready),
      .blk_region_i     (blk_region),
      .blk_busy_o       (trk_blk_busy),
      .err_go_o         (err_go),
      .err_data_o       (err_data),
      .busy_count_o     (trk_busy_count)
  );

  chc_wbt u_wbt (
      .clk_i,
      .rst_ni,
      .search_i           (wbt_search),
      .match_o            (wbt_match),
      .spare_o            (wbt_spare),
      .update_i           (wbt_update),
      .victim_i           (victim),
      .victim_busy_o      (victim_busy),
      .retire_o           (wbt_retire),
      .snp_rd_valid_i     (snp_rd_valid),
      .snp_rd_idx_i       (snp_rd_idx),
      .snp_rd_data_o      (snp_rd_data),
      .req_valid_o        (wbt_req_valid),
      .req_o              (wbt_req),
      .edat_o             (wbt_edat),
      .req_ready_i        (wbt_req_ready),
      .wback_valid_i      (link_wback_valid),
      .wback_idx_i        (link_wback_idx),
      .hbm_wr_valid_o     (hbm_wr_valid),
      .hbm_wr_o           (hbm_wr),
      .hbm_wr_ready_i     (hbm_wr_ready),
      .hbm_wr_done_valid_i(hbm_wr_done_valid),
      .hbm_wr_done_i      (hbm_wr_done),
      .blk_region_i       (blk_region),
      .blk_busy_o         (wbt_blk_busy),
      .err_wback_o        (err_wback),
      .busy_count_o       (wbt_busy_count)
  );

  chc_snoop #(
      .SnpCredits(SnpCredits)
  ) u_snoop (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .snp_valid_i   (link_snp_valid),
      .snp_i         (link_snp),
      .snp_done_o    (snp_done),
      .own_line_o    (snp_own_line),
      .own_owner_i   (snp_owner),
      .bank_snp_o    (bank_snp),
      .bank_take_i   (bank_snp_take),
      .bank_result_i (bank_snp_result),
      .wbt_rd_valid_o(snp_rd_valid),
      .wbt_rd_idx_o  (snp_rd_idx),
      .wbt_rd_data_i (snp_rd_data),
      .srsp_valid_o  (snp_srsp_valid),
      .srsp_o        (snp_srsp),
      .srsp_ready_i  (snp_srsp_ready)
  );

  chc_link #(
      .RspCredits (RspCredits),
      .FillCredits(FillCredits),
      .SnpCredits (SnpCredits)
  ) u_link (
      .clk_i,
      .rst_ni,
      .init_done_i    (init_done),
      .link_active_o,
      .req_valid_o,
      .req_msg_o,
      .req_credit_i,
      .edat_valid_o,
      .edat_msg_o,
      .edat_credit_i,
      .srsp_valid_o,
      .srsp_msg_o,
      .srsp_credit_i,
      .rsp_valid_i,
      .rsp_msg_i,
      .rsp_credit_o,
      .fdat_valid_i,
      .fdat_msg_i,
      .fdat_credit_o,
      .snp_valid_i,
      .snp_msg_i,
      .snp_credit_o,
      .trk_req_valid_i(trk_req_valid),
      .trk_req_i      (trk_req),
      .trk_req_ready_o(trk_req_ready),
      .wbt_req_valid_i(wbt_req_valid),
      .wbt_req_i      (wbt_req),
      .wbt_edat_i     (wbt_edat),
      .wbt_req_ready_o(wbt_req_ready),
      .own_req_valid_i(own_req_valid),
      .own_req_i      (own_req),
      .own_req_ready_o(own_req_ready),
      .srsp_valid_i   (snp_srsp_valid),
      .srsp_i         (snp_srsp),
      .srsp_ready_o   (snp_srsp_ready),
      .trk_rsp_valid_o(link_trk_rsp_valid),
      .trk_rsp_o      (link_trk_rsp),
      .wback_valid_o  (link_wback_valid),
      .wback_idx_o    (link_wback_idx),
      .rack_valid_o   (link_rack_valid),
      .rack_err_o     (link_rack_err),
      .fdat_valid_o   (link_fdat_valid),
      .fdat_o         (link_fdat),
      .snp_valid_o    (link_snp_valid),
      .snp_o          (link_snp),
      .snp_done_i     (snp_done),
      .err_reserved_o (err_reserved)
  );

  chc_own #(
      .Sets(Sets)
  ) u_own (
      .clk_i,
      .rst_ni,
      .instance_id_i,
      .hbm_base_i,
      .init_done_i        (init_done),
      .port_line_i        (port_own_line),
      .port_owner_o       (port_owner),
      .snp_line_i         (snp_own_line),
      .snp_owner_o        (snp_owner),
      .hbm_rd_valid_i     (hbm_rd_valid),
      .hbm_rd_i           (hbm_rd),
      .hbm_rd_ready_o     (hbm_rd_ready),
      .hbm_rdata_valid_o  (hbm_rdata_valid),
      .hbm_rdata_o        (hbm_rdata),
      .hbm_rdata_ready_i  (hbm_rdata_ready),
      .hbm_wr_valid_i     (hbm_wr_valid),
      .hbm_wr_i           (hbm_wr),
      .hbm_wr_ready_o     (hbm_wr_ready),
      .hbm_wr_done_valid_o(hbm_wr_done_valid),
      .hbm_wr_done_o      (hbm_wr_done),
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
      .blk_valid_o        (blk_valid),
      .blk_region_o       (blk_region),
      .port_drained_i     (blk_port_drained),
      .trk_busy_i         (trk_blk_busy),
      .wbt_busy_i         (wbt_blk_busy),
      .flush_o            (flush_op),
      .flush_take_i       (flush_take),
      .flush_result_i     (flush_result),
      .req_valid_o        (own_req_valid),
      .req_o              (own_req),
      .req_ready_i        (own_req_ready),
      .rack_valid_i       (link_rack_valid),
      .rack_err_i         (link_rack_err),
      .proto_err_i        (proto_err),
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

  `CHC_COVER(AllTrackersBusy, trk_busy_count == (TrackerWidth + 1)'(Trackers))
  `CHC_COVER(TableFull, wbt_busy_count == (TableWidth + 1)'(TableEntries))

  `CHC_ASSERT(OneFillBufferRead, $onehot0({fbuf_rd[3].valid, fbuf_rd[2].valid, fbuf_rd[1].valid,
                                           fbuf_rd[0].valid}))

endmodule
