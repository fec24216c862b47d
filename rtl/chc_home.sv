`include "chc_assert.svh"

module chc_home
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

    // device links, from the device
    input  logic      [Devices-1:0] dev_req_valid_i,
    input  req_msg_t  [Devices-1:0] dev_req_msg_i,
    output logic      [Devices-1:0] dev_req_credit_o,
    input  logic      [Devices-1:0] dev_edat_valid_i,
    input  dat_msg_t  [Devices-1:0] dev_edat_msg_i,
    output logic      [Devices-1:0] dev_edat_credit_o,
    input  logic      [Devices-1:0] dev_srsp_valid_i,
    input  srsp_msg_t [Devices-1:0] dev_srsp_msg_i,
    output logic      [Devices-1:0] dev_srsp_credit_o,

    // device links, to the device
    output logic     [Devices-1:0] dev_rsp_valid_o,
    output rsp_msg_t [Devices-1:0] dev_rsp_msg_o,
    input  logic     [Devices-1:0] dev_rsp_credit_i,
    output logic     [Devices-1:0] dev_fdat_valid_o,
    output dat_msg_t [Devices-1:0] dev_fdat_msg_o,
    input  logic     [Devices-1:0] dev_fdat_credit_i,
    output logic     [Devices-1:0] dev_snp_valid_o,
    output snp_msg_t [Devices-1:0] dev_snp_msg_o,
    input  logic     [Devices-1:0] dev_snp_credit_i,
    input  logic     [Devices-1:0] dev_link_active_i,

    // host port, AXI4 slave
    input  logic    host_aw_valid_i,
    output logic    host_aw_ready_o,
    input  axi_ax_t host_aw_i,
    input  logic    host_w_valid_i,
    output logic    host_w_ready_o,
    input  axi_w_t  host_w_i,
    output logic    host_b_valid_o,
    input  logic    host_b_ready_i,
    output axi_b_t  host_b_o,
    input  logic    host_ar_valid_i,
    output logic    host_ar_ready_o,
    input  axi_ax_t host_ar_i,
    output logic    host_r_valid_o,
    input  logic    host_r_ready_i,
    output axi_r_t  host_r_o,

    // memory ports, one AXI4 master per slice
    output logic    [Slices-1:0] mem_aw_valid_o,
    input  logic    [Slices-1:0] mem_aw_ready_i,
    output mem_ax_t [Slices-1:0] mem_aw_o,
    output logic    [Slices-1:0] mem_w_valid_o,
    input  logic    [Slices-1:0] mem_w_ready_i,
    output axi_w_t  [Slices-1:0] mem_w_o,
    input  logic    [Slices-1:0] mem_b_valid_i,
    output logic    [Slices-1:0] mem_b_ready_o,
    input  mem_b_t  [Slices-1:0] mem_b_i,
    output logic    [Slices-1:0] mem_ar_valid_o,
    input  logic    [Slices-1:0] mem_ar_ready_i,
    output mem_ax_t [Slices-1:0] mem_ar_o,
    input  logic    [Slices-1:0] mem_r_valid_i,
    output logic    [Slices-1:0] mem_r_ready_o,
    input  mem_r_t  [Slices-1:0] mem_r_i,

    // registers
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

  // link to slice, indexed [device][slice]
  logic      [Devices-1:0][Slices-1:0] req_valid;
  home_req_t [Devices-1:0][Slices-1:0] req;
  logic      [Devices-1:0][Slices-1:0] req_pop;
  logic      [Devices-1:0][Slices-1:0] srsp_valid;
  srsp_msg_t [Devices-1:0][Slices-1:0] srsp;
  logic      [Devices-1:0][Slices-1:0] srsp_ready;

  // slice lanes, indexed [slice][device]
  logic     [Slices-1:0][Devices-1:0] slice_rsp_valid;
  rsp_msg_t [Slices-1:0][Devices-1:0] slice_rsp;
  logic     [Slices-1:0][Devices-1:0] slice_rsp_with_data;
  data_t    [Slices-1:0][Devices-1:0] slice_rsp_data;
  logic     [Slices-1:0][Devices-1:0] slice_rsp_grant;
  logic     [Slices-1:0][Devices-1:0] slice_snp_valid;
  snp_msg_t [Slices-1:0][Devices-1:0] slice_snp;
  logic     [Slices-1:0][Devices-1:0] slice_snp_grant;

  // per link view of the lanes, indexed [device][source]
  logic     [Devices-1:0][RspSources-1:0] send_rsp_valid;
  rsp_msg_t [Devices-1:0][RspSources-1:0] send_rsp;
  logic     [Devices-1:0][RspSources-1:0] send_rsp_with_data;
  data_t    [Devices-1:0][    Slices-1:0] send_fdat;
  logic     [Devices-1:0][RspSources-1:0] send_rsp_grant;
  logic     [Devices-1:0][    Slices-1:0] send_snp_valid;
  snp_msg_t [Devices-1:0][    Slices-1:0] send_snp;
  logic     [Devices-1:0][    Slices-1:0] send_snp_grant;

  // region messages and RegionAck
  logic     [Devices-1:0] region_msg_valid;
  req_msg_t [Devices-1:0] region_msg;
  logic     [Devices-1:0] region_msg_ready;
  logic     [Devices-1:0] region_rsp_valid;
  rsp_msg_t [Devices-1:0] region_rsp;
  logic     [Devices-1:0] region_rsp_grant;

  // host port to slices
  logic      [Slices-1:0] host_op_valid;
  host_op_t  [Slices-1:0] host_op;
  logic      [Slices-1:0] host_op_pop;
  logic      [Slices-1:0] host_rsp_valid;
  host_rsp_t [Slices-1:0] host_rsp;
  logic      [Slices-1:0] host_rsp_ready;

  // region unit and slices
  line_t      [Slices-1:0] owner_line;
  owner_t     [Slices-1:0] owner;
  logic       [Slices-1:0] walk_valid;
  walk_step_t [Slices-1:0] walk;
  logic       [Slices-1:0] walk_ready;
  logic       [Slices-1:0] walk_done;
  logic       [Slices-1:0] walk_more;
  logic                    claim_valid;
  region_addr_t            claim_region;
  logic       [Slices-1:0] claim_live;
  logic      [Devices-1:0] dev_masked;
  logic      [Devices-1:0] dev_ready;
  logic      [Devices-1:0] dev_walk_busy;
  logic      [Devices-1:0] link_active;
  logic       [Slices-1:0] slice_init_done;
  logic                    init_done;

  // events and registers
  slice_evt_t [Slices-1:0] slice_evt;
  home_err_t [ErrSources-1:0] err;
  logic [OwnerWordWidth-1:0] owner_word;
  owner_t [OwnersPerWord-1:0] owner_word_data;

  assign init_done = &slice_init_done;

  // link d takes lane d of every slice
  for (genvar d = 0; d < Devices; d++) begin : g_send_view
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      assign send_rsp_valid[d][s] = slice_rsp_valid[s][d];
      assign send_rsp[d][s] = slice_rsp[s][d];
      assign send_rsp_with_data[d][s] = slice_rsp_with_data[s][d];
      assign send_fdat[d][s] = slice_rsp_data[s][d];
      assign slice_rsp_grant[s][d] = send_rsp_grant[d][s];
      assign send_snp_valid[d][s] = slice_snp_valid[s][d];
      assign send_snp[d][s] = slice_snp[s][d];
      assign slice_snp_grant[s][d] = send_snp_grant[d][s];
    end
    assign send_rsp_valid[d][RspSourceRegion] = region_rsp_valid[d];
    assign send_rsp[d][RspSourceRegion] = region_rsp[d];
    assign send_rsp_with_data[d][RspSourceRegion] = 1'b0;
    assign region_rsp_grant[d] = send_rsp_grant[d][RspSourceRegion];
  end

  // errors: links, slices, region unit
  home_err_t [Devices-1:0] link_err;
  home_err_t [Slices-1:0] slice_err;
  home_err_t region_err;

  for (genvar d = 0; d < Devices; d++) begin : g_err_link
    assign err[d] = link_err[d];
  end
  for (genvar s = 0; s < Slices; s++) begin : g_err_slice
    assign err[Devices+s] = slice_err[s];
  end
  assign err[Devices+Slices] = region_err;

  // device links
  for (genvar d = 0; d < Devices; d++) begin : g_link
    logic      [Slices-1:0] link_req_pop;
    logic      [Slices-1:0] link_srsp_ready;
    logic      [Slices-1:0] link_req_valid;
    home_req_t [Slices-1:0] link_req;
    logic      [Slices-1:0] link_srsp_valid;
    srsp_msg_t [Slices-1:0] link_srsp;

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      assign link_req_pop[s] = req_pop[d][s];
      assign link_srsp_ready[s] = srsp_ready[d][s];
      assign req_valid[d][s] = link_req_valid[s];
      assign req[d][s] = link_req[s];
      assign srsp_valid[d][s] = link_srsp_valid[s];
      assign srsp[d][s] = link_srsp[s];
    end

    chc_home_link #(
        .DeviceIndex(d)
    ) u_link (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .req_valid_i        (dev_req_valid_i[d]),
        .req_msg_i          (dev_req_msg_i[d]),
        .req_credit_o       (dev_req_credit_o[d]),
        .edat_valid_i       (dev_edat_valid_i[d]),
        .edat_msg_i         (dev_edat_msg_i[d]),
        .edat_credit_o      (dev_edat_credit_o[d]),
        .srsp_valid_i       (dev_srsp_valid_i[d]),
        .srsp_msg_i         (dev_srsp_msg_i[d]),
        .srsp_credit_o      (dev_srsp_credit_o[d]),
        .rsp_valid_o        (dev_rsp_valid_o[d]),
        .rsp_msg_o          (dev_rsp_msg_o[d]),
        .rsp_credit_i       (dev_rsp_credit_i[d]),
        .fdat_valid_o       (dev_fdat_valid_o[d]),
        .fdat_msg_o         (dev_fdat_msg_o[d]),
        .fdat_credit_i      (dev_fdat_credit_i[d]),
        .snp_valid_o        (dev_snp_valid_o[d]),
        .snp_msg_o          (dev_snp_msg_o[d]),
        .snp_credit_i       (dev_snp_credit_i[d]),
        .link_active_i      (dev_link_active_i[d]),
        .active_o           (link_active[d]),
        .credits_enable_i   (dev_ready[d]),
        .slice_req_valid_o  (link_req_valid),
        .slice_req_o        (link_req),
        .slice_req_pop_i    (link_req_pop),
        .slice_srsp_valid_o (link_srsp_valid),
        .slice_srsp_o       (link_srsp),
        .slice_srsp_ready_i (link_srsp_ready),
        .region_valid_o     (region_msg_valid[d]),
        .region_msg_o       (region_msg[d]),
        .region_ready_i     (region_msg_ready[d]),
        .send_rsp_valid_i   (send_rsp_valid[d]),
        .send_rsp_i         (send_rsp[d]),
        .send_rsp_with_data_i(send_rsp_with_data[d]),
        .send_fdat_i        (send_fdat[d]),
        .send_rsp_grant_o   (send_rsp_grant[d]),
        .send_snp_valid_i   (send_snp_valid[d]),
        .send_snp_i         (send_snp[d]),
        .send_snp_grant_o   (send_snp_grant[d]),
        .err_o              (link_err[d])
    );
  end

  // slices
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    logic      [Devices-1:0] slice_req_valid;
    home_req_t [Devices-1:0] slice_req;
    logic      [Devices-1:0] slice_req_pop;
    logic      [Devices-1:0] slice_srsp_valid;
    srsp_msg_t [Devices-1:0] slice_srsp;
    logic      [Devices-1:0] slice_srsp_ready;

    for (genvar d = 0; d < Devices; d++) begin : g_dev
      assign slice_req_valid[d] = req_valid[d][s];
      assign slice_req[d] = req[d][s];
      assign req_pop[d][s] = slice_req_pop[d];
      assign slice_srsp_valid[d] = srsp_valid[d][s];
      assign slice_srsp[d] = srsp[d][s];
      assign srsp_ready[d][s] = slice_srsp_ready[d];
    end

    chc_home_slice #(
        .SfSets    (SfSets),
        .SliceIndex(s)
    ) u_slice (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .hbm_base_i       (hbm_base_i),
        .req_valid_i      (slice_req_valid),
        .req_i            (slice_req),
        .req_pop_o        (slice_req_pop),
        .srsp_valid_i     (slice_srsp_valid),
        .srsp_i           (slice_srsp),
        .srsp_ready_o     (slice_srsp_ready),
        .rsp_valid_o      (slice_rsp_valid[s]),
        .rsp_o            (slice_rsp[s]),
        .rsp_with_data_o  (slice_rsp_with_data[s]),
        .rsp_data_o       (slice_rsp_data[s]),
        .rsp_grant_i      (slice_rsp_grant[s]),
        .snp_valid_o      (slice_snp_valid[s]),
        .snp_o            (slice_snp[s]),
        .snp_grant_i      (slice_snp_grant[s]),
        .host_valid_i     (host_op_valid[s]),
        .host_i           (host_op[s]),
        .host_pop_o       (host_op_pop[s]),
        .host_rsp_valid_o (host_rsp_valid[s]),
        .host_rsp_o       (host_rsp[s]),
        .host_rsp_ready_i (host_rsp_ready[s]),
        .owner_line_o     (owner_line[s]),
        .owner_i          (owner[s]),
        .walk_valid_i     (walk_valid[s]),
        .walk_i           (walk[s]),
        .walk_ready_o     (walk_ready[s]),
        .walk_done_o      (walk_done[s]),
        .walk_more_o      (walk_more[s]),
        .claim_valid_i    (claim_valid),
        .claim_region_i   (claim_region),
        .claim_live_o     (claim_live[s]),
        .dev_masked_i     (dev_masked),
        .init_done_o      (slice_init_done[s]),
        .mem_aw_valid_o   (mem_aw_valid_o[s]),
        .mem_aw_ready_i   (mem_aw_ready_i[s]),
        .mem_aw_o         (mem_aw_o[s]),
        .mem_w_valid_o    (mem_w_valid_o[s]),
        .mem_w_ready_i    (mem_w_ready_i[s]),
        .mem_w_o          (mem_w_o[s]),
        .mem_b_valid_i    (mem_b_valid_i[s]),
        .mem_b_ready_o    (mem_b_ready_o[s]),
        .mem_b_i          (mem_b_i[s]),
        .mem_ar_valid_o   (mem_ar_valid_o[s]),
        .mem_ar_ready_i   (mem_ar_ready_i[s]),
        .mem_ar_o         (mem_ar_o[s]),
        .mem_r_valid_i    (mem_r_valid_i[s]),
        .mem_r_ready_o    (mem_r_ready_o[s]),
        .mem_r_i          (mem_r_i[s]),
        .evt_o            (slice_evt[s]),
        .err_o            (slice_err[s])
    );
  end

  // host port
  chc_home_host u_host (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (init_done),
      .aw_valid_i   (host_aw_valid_i),
      .aw_ready_o   (host_aw_ready_o),
      .aw_i         (host_aw_i),
      .w_valid_i    (host_w_valid_i),
      .w_ready_o    (host_w_ready_o),
      .w_i          (host_w_i),
      .b_valid_o    (host_b_valid_o),
      .b_ready_i    (host_b_ready_i),
      .b_o          (host_b_o),
      .ar_valid_i   (host_ar_valid_i),
      .ar_ready_o   (host_ar_ready_o),
      .ar_i         (host_ar_i),
      .r_valid_o    (host_r_valid_o),
      .r_ready_i    (host_r_ready_i),
      .r_o          (host_r_o),
      .op_valid_o   (host_op_valid),
      .op_o         (host_op),
      .op_pop_i     (host_op_pop),
      .rsp_valid_i  (host_rsp_valid),
      .rsp_i        (host_rsp),
      .rsp_ready_o  (host_rsp_ready)
  );

  // regions
  chc_home_region #(
      .SfSets(SfSets)
  ) u_region (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hbm_base_i     (hbm_base_i),
      .msg_valid_i    (region_msg_valid),
      .msg_i          (region_msg),
      .msg_ready_o    (region_msg_ready),
      .rsp_valid_o    (region_rsp_valid),
      .rsp_o          (region_rsp),
      .rsp_grant_i    (region_rsp_grant),
      .lookup_line_i  (owner_line),
      .lookup_owner_o (owner),
      .walk_valid_o   (walk_valid),
      .walk_o         (walk),
      .walk_ready_i   (walk_ready),
      .walk_done_i    (walk_done),
      .walk_more_i    (walk_more),
      .claim_valid_o  (claim_valid),
      .claim_region_o (claim_region),
      .claim_live_i   (claim_live),
      .link_active_i  (link_active),
      .init_done_i    (init_done),
      .dev_masked_o   (dev_masked),
      .dev_ready_o    (dev_ready),
      .walk_busy_o    (dev_walk_busy),
      .owner_word_i   (owner_word),
      .owner_word_o   (owner_word_data),
      .err_o          (region_err)
  );

  // registers
  chc_home_regs #(
      .SfSets(SfSets)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hbm_base_i     (hbm_base_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .irq_o          (irq_o),
      .slice_evt_i    (slice_evt),
      .err_i          (err),
      .link_active_i  (link_active),
      .walk_busy_i    (dev_walk_busy),
      .init_done_i    (init_done),
      .owner_word_o   (owner_word),
      .owner_word_i   (owner_word_data)
  );

  // one sender per link and channel and cycle
  for (genvar d = 0; d < Devices; d++) begin : g_check_link
    `CHC_ASSERT(OneRspGrant, $onehot0(send_rsp_grant[d]))
    `CHC_ASSERT(OneSnpGrant, $onehot0(send_snp_grant[d]))
    `CHC_ASSERT(RspGrantOnValid, (send_rsp_grant[d] & ~send_rsp_valid[d]) == '0)
    `CHC_ASSERT(SnpGrantOnValid, (send_snp_grant[d] & ~send_snp_valid[d]) == '0)
  end

  for (genvar s = 0; s < Slices; s++) begin : g_check_slice
    `CHC_ASSERT(HostOpToItsSlice, host_op_valid[s] |-> (line_slice(host_op[s].line) == slice_t'(s)))
    for (genvar d = 0; d < Devices; d++) begin : g_lane
      `CHC_ASSERT(SnoopTagOfItsSlice,
                  slice_snp_valid[s][d] |-> (snp_tag_slice(slice_snp[s][d].tag) == slice_t'(s)))
    end
  end

endmodule
