`ifndef CHC_HOME_SF_SETS
`define CHC_HOME_SF_SETS 2048
`endif
`ifndef CHC_HBM_BASE
`define CHC_HBM_BASE 17'h1
`endif

module chc_hport_tb_top;

  timeunit 1ns; timeprecision 1ps;

  import chc_pkg::*;
  import chc_home_pkg::*;
  import hport_pkg::*;

  localparam int unsigned SfSets = `CHC_HOME_SF_SETS;
  localparam window_base_t HbmBase = `CHC_HBM_BASE;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  hport_ctl_if u_ctl (.clk_i(clk));
  hport_host_if u_host (.clk_i(clk));
  hport_mem_if u_mem (.clk_i(clk));

  logic      [Devices-1:0] dev_req_valid;
  req_msg_t  [Devices-1:0] dev_req_msg;
  logic      [Devices-1:0] dev_req_credit;
  logic      [Devices-1:0] dev_edat_valid;
  dat_msg_t  [Devices-1:0] dev_edat_msg;
  logic      [Devices-1:0] dev_edat_credit;
  logic      [Devices-1:0] dev_srsp_valid;
  srsp_msg_t [Devices-1:0] dev_srsp_msg;
  logic      [Devices-1:0] dev_srsp_credit;
  logic      [Devices-1:0] dev_rsp_valid;
  rsp_msg_t  [Devices-1:0] dev_rsp_msg;
  logic      [Devices-1:0] dev_rsp_credit;
  logic      [Devices-1:0] dev_fdat_valid;
  dat_msg_t  [Devices-1:0] dev_fdat_msg;
  logic      [Devices-1:0] dev_fdat_credit;
  logic      [Devices-1:0] dev_snp_valid;
  snp_msg_t  [Devices-1:0] dev_snp_msg;
  logic      [Devices-1:0] dev_snp_credit;
  logic      [Devices-1:0] dev_link_active;

  for (genvar d = 0; d < Devices; d++) begin : g_dev
    hport_link_if u_link (.clk_i(clk));

    assign dev_req_valid[d] = u_link.req_valid;
    assign dev_req_msg[d] = u_link.req_msg;
    assign u_link.req_credit = dev_req_credit[d];
    assign dev_edat_valid[d] = u_link.edat_valid;
    assign dev_edat_msg[d] = u_link.edat_msg;
    assign u_link.edat_credit = dev_edat_credit[d];
    assign dev_srsp_valid[d] = u_link.srsp_valid;
    assign dev_srsp_msg[d] = u_link.srsp_msg;
    assign u_link.srsp_credit = dev_srsp_credit[d];
    assign u_link.rsp_valid = dev_rsp_valid[d];
    assign u_link.rsp_msg = dev_rsp_msg[d];
    assign dev_rsp_credit[d] = u_link.rsp_credit;
    assign u_link.fdat_valid = dev_fdat_valid[d];
    assign u_link.fdat_msg = dev_fdat_msg[d];
    assign dev_fdat_credit[d] = u_link.fdat_credit;
    assign u_link.snp_valid = dev_snp_valid[d];
    assign u_link.snp_msg = dev_snp_msg[d];
    assign dev_snp_credit[d] = u_link.snp_credit;
    assign dev_link_active[d] = u_link.link_active;
  end

  chc_home #(
      .SfSets(SfSets)
  ) u_home (
      .clk_i            (clk),
      .rst_ni           (u_ctl.rst_n),
      .hbm_base_i       (HbmBase),
      .dev_req_valid_i  (dev_req_valid),
      .dev_req_msg_i    (dev_req_msg),
      .dev_req_credit_o (dev_req_credit),
      .dev_edat_valid_i (dev_edat_valid),
      .dev_edat_msg_i   (dev_edat_msg),
      .dev_edat_credit_o(dev_edat_credit),
      .dev_srsp_valid_i (dev_srsp_valid),
      .dev_srsp_msg_i   (dev_srsp_msg),
      .dev_srsp_credit_o(dev_srsp_credit),
      .dev_rsp_valid_o  (dev_rsp_valid),
      .dev_rsp_msg_o    (dev_rsp_msg),
      .dev_rsp_credit_i (dev_rsp_credit),
      .dev_fdat_valid_o (dev_fdat_valid),
      .dev_fdat_msg_o   (dev_fdat_msg),
      .dev_fdat_credit_i(dev_fdat_credit),
      .dev_snp_valid_o  (dev_snp_valid),
      .dev_snp_msg_o    (dev_snp_msg),
      .dev_snp_credit_i (dev_snp_credit),
      .dev_link_active_i(dev_link_active),
      .host_aw_valid_i  (u_host.aw_valid),
      .host_aw_ready_o  (u_host.aw_ready),
      .host_aw_i        (u_host.aw),
      .host_w_valid_i   (u_host.w_valid),
      .host_w_ready_o   (u_host.w_ready),
      .host_w_i         (u_host.w),
      .host_b_valid_o   (u_host.b_valid),
      .host_b_ready_i   (u_host.b_ready),
      .host_b_o         (u_host.b),
      .host_ar_valid_i  (u_host.ar_valid),
      .host_ar_ready_o  (u_host.ar_ready),
      .host_ar_i        (u_host.ar),
      .host_r_valid_o   (u_host.r_valid),
      .host_r_ready_i   (u_host.r_ready),
      .host_r_o         (u_host.r),
      .mem_aw_valid_o   (u_mem.aw_valid),
      .mem_aw_ready_i   (u_mem.aw_ready),
      .mem_aw_o         (u_mem.aw),
      .mem_w_valid_o    (u_mem.w_valid),
      .mem_w_ready_i    (u_mem.w_ready),
      .mem_w_o          (u_mem.w),
      .mem_b_valid_i    (u_mem.b_valid),
      .mem_b_ready_o    (u_mem.b_ready),
      .mem_b_i          (u_mem.b),
      .mem_ar_valid_o   (u_mem.ar_valid),
      .mem_ar_ready_i   (u_mem.ar_ready),
      .mem_ar_o         (u_mem.ar),
      .mem_r_valid_i    (u_mem.r_valid),
      .mem_r_ready_o    (u_mem.r_ready),
      .mem_r_i          (u_mem.r),
      .apb_psel_i       (u_ctl.psel),
      .apb_penable_i    (u_ctl.penable),
      .apb_pwrite_i     (u_ctl.pwrite),
      .apb_paddr_i      (u_ctl.paddr),
      .apb_pwdata_i     (u_ctl.pwdata),
      .apb_pstrb_i      (u_ctl.pstrb),
      .apb_pprot_i      (u_ctl.pprot),
      .apb_prdata_o     (u_ctl.prdata),
      .apb_pready_o     (u_ctl.pready),
      .apb_pslverr_o    (u_ctl.pslverr),
      .irq_o            (u_ctl.irq)
  );

  // reset and every device input start at rest
  initial begin
    u_ctl.rst_n = 1'b1;
    u_ctl.psel = 1'b0;
    u_ctl.penable = 1'b0;
    u_ctl.pwrite = 1'b0;
    u_ctl.paddr = '0;
    u_ctl.pwdata = '0;
    u_ctl.pstrb = '0;
    u_ctl.pprot = '0;
    u_host.aw_valid = 1'b0;
    u_host.w_valid = 1'b0;
    u_host.ar_valid = 1'b0;
    u_host.b_ready = 1'b0;
    u_host.r_ready = 1'b0;
    u_host.aw = '0;
    u_host.w = '0;
    u_host.ar = '0;
    u_mem.aw_ready = '0;
    u_mem.w_ready = '0;
    u_mem.ar_ready = '0;
    u_mem.b_valid = '0;
    u_mem.r_valid = '0;
    u_mem.b = '0;
    u_mem.r = '0;
  end

  virtual hport_link_if link_vif[Devices];
  hport_cfg cfg;
  hport_flow env;
  hport_tests tests;
  string test_name = "none";
  int unsigned seed = 1;

  initial begin
    cfg = new();
    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    cfg.sf_sets  = SfSets;
    cfg.hbm_base = HbmBase;
    cfg.from_plusargs();
    $display("chc_hport_tb_top: %0d filter sets per slice, window base %h", SfSets, HbmBase);

    link_vif = '{g_dev[0].u_link, g_dev[1].u_link, g_dev[2].u_link, g_dev[3].u_link};
    foreach (link_vif[d]) begin
      link_vif[d].req_valid = 1'b0;
      link_vif[d].edat_valid = 1'b0;
      link_vif[d].srsp_valid = 1'b0;
      link_vif[d].rsp_credit = 1'b0;
      link_vif[d].fdat_credit = 1'b0;
      link_vif[d].snp_credit = 1'b0;
      link_vif[d].link_active = 1'b0;
      link_vif[d].req_msg = '0;
      link_vif[d].edat_msg = '0;
      link_vif[d].srsp_msg = '0;
    end
    env   = new(cfg, u_ctl, link_vif, u_host, u_mem);
    tests = new(env);

    // reset edge before the first clock
    #0.5;
    u_ctl.rst_n = 1'b0;
    fork
      env.run();
    join_none

    tests.run(test_name);
    if (env.errors == 0) begin
      $display("TEST %s SEED %0d PASSED (%0d cycles)", test_name, seed, env.cycle);
    end else begin
      $display("TEST %s SEED %0d FAILED (%0d errors, first: %s)", test_name, seed, env.errors,
               env.first_error);
      $error("test failed");
    end
    $finish;
  end

  longint unsigned limit = 400000;

  initial begin
    void'($value$plusargs("TIMEOUT=%d", limit));
    repeat (limit) @(posedge clk);
    if (env != null) env.dump();
    $display("TEST %s SEED %0d FAILED (watchdog after %0d cycles)", test_name, seed, limit);
    $error("watchdog after %0d cycles", limit);
    $finish;
  end

endmodule
