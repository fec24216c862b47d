`ifndef CHC_SETS
`define CHC_SETS 256
`endif
`ifndef CHC_HBM_BASE
`define CHC_HBM_BASE 17'h1
`endif
`ifndef CHC_HOME_SF_SETS
`define CHC_HOME_SF_SETS 2048
`endif

module chc_home_tb_top;

  timeunit 1ns; timeprecision 1ps;

  import chc_pkg::*;
  import chc_home_pkg::*;
  import tb_home_pkg::*;

  localparam int unsigned Sets = `CHC_SETS;
  localparam int unsigned SfSets = `CHC_HOME_SF_SETS;
  localparam window_base_t HbmBase = `CHC_HBM_BASE;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  chc_hbm_if hbm_if (.clk_i(clk));
  tb_home_mem_if mem_if (.clk_i(clk));
  tb_home_ctl_if ctl_if (.clk_i(clk));
  chc_link_if raw_if (.clk_i(clk));
  chc_axi_if host_if (
      .clk_i (clk),
      .rst_ni(ctl_if.rst_n)
  );

  // the behavioral home only holds the model's memory image; these go nowhere
  for (genvar d = 0; d < Devices; d++) begin : g_store
    chc_link_if u_link (.clk_i(clk));
  end
  chc_hbm_if u_store_hbm (.clk_i(clk));

  // home side of the four links
  logic      [Devices-1:0] req_valid;
  req_msg_t  [Devices-1:0] req_msg;
  logic      [Devices-1:0] req_credit;
  logic      [Devices-1:0] edat_valid;
  dat_msg_t  [Devices-1:0] edat_msg;
  logic      [Devices-1:0] edat_credit;
  logic      [Devices-1:0] srsp_valid;
  srsp_msg_t [Devices-1:0] srsp_msg;
  logic      [Devices-1:0] srsp_credit;
  logic      [Devices-1:0] rsp_valid;
  rsp_msg_t  [Devices-1:0] rsp_msg;
  logic      [Devices-1:0] rsp_credit;
  logic      [Devices-1:0] fdat_valid;
  dat_msg_t  [Devices-1:0] fdat_msg;
  logic      [Devices-1:0] fdat_credit;
  logic      [Devices-1:0] snp_valid;
  snp_msg_t  [Devices-1:0] snp_msg;
  logic      [Devices-1:0] snp_credit;
  logic      [Devices-1:0] link_active;

  logic [Devices-1:0] dev_rst_n;
  tag_obs_t [Banks-1:0] tag_obs[Devices];

  for (genvar d = 0; d < Devices; d++) begin : g_dcc
    chc_link_if u_link_if (.clk_i(clk));
    chc_link_if u_port_if (.clk_i(clk));
    chc_axi_if u_axi_if (
        .clk_i (clk),
        .rst_ni(u_link_if.rst_n)
    );

    logic raw;
    assign raw = (d == RawDevice) && ctl_if.raw_sel === 1'b1;
    assign dev_rst_n[d] = u_link_if.rst_n;
    assign hbm_if.rst_n[d] = u_link_if.rst_n;

    // the home sees the device, or the scripted driver in its place
    assign req_valid[d] = raw ? raw_if.req_valid : u_link_if.req_valid;
    assign req_msg[d] = raw ? raw_if.req_msg : u_link_if.req_msg;
    assign edat_valid[d] = raw ? raw_if.edat_valid : u_link_if.edat_valid;
    assign edat_msg[d] = raw ? raw_if.edat_msg : u_link_if.edat_msg;
    assign srsp_valid[d] = raw ? raw_if.srsp_valid : u_link_if.srsp_valid;
    assign srsp_msg[d] = raw ? raw_if.srsp_msg : u_link_if.srsp_msg;
    assign fdat_credit[d] = raw ? raw_if.fdat_credit : u_link_if.fdat_credit;

    // RSP and SNP credit returns pass a stage that a test can close for a while
    tb_home_credit_hold u_rsp_hold (
        .clk_i   (clk),
        .active_i(link_active[d] === 1'b1),
        .hold_i  (ctl_if.hold_rsp[d] === 1'b1),
        .credit_i(raw ? raw_if.rsp_credit : u_link_if.rsp_credit),
        .credit_o(rsp_credit[d]),
        .owed_o  (ctl_if.rsp_owed[d]),
        .held_o  (ctl_if.rsp_held[d])
    );

    tb_home_credit_hold u_snp_hold (
        .clk_i   (clk),
        .active_i(link_active[d] === 1'b1),
        .hold_i  (ctl_if.hold_snp[d] === 1'b1),
        .credit_i(raw ? raw_if.snp_credit : u_link_if.snp_credit),
        .credit_o(snp_credit[d]),
        .owed_o  (ctl_if.snp_owed[d]),
        .held_o  (ctl_if.snp_held[d])
    );
    assign link_active[d] = raw ? raw_if.link_active : u_link_if.link_active;

    // The home registers link_active and drives its outputs from flops, so it can still send in
    // the cycle after a device's reset makes link_active fall; the device drops what comes then.
    // The device side therefore sees nothing while its link is down, and the home side is
    // checked by the link monitor from the second cycle after the fall.
    logic down;
    assign down = u_link_if.link_active !== 1'b1;
    assign u_link_if.req_credit = !raw && !down && req_credit[d];
    assign u_link_if.edat_credit = !raw && !down && edat_credit[d];
    assign u_link_if.srsp_credit = !raw && !down && srsp_credit[d];
    assign u_link_if.rsp_valid = !raw && !down && rsp_valid[d];
    assign u_link_if.rsp_msg = rsp_msg[d];
    assign u_link_if.fdat_valid = !raw && !down && fdat_valid[d];
    assign u_link_if.fdat_msg = fdat_msg[d];
    assign u_link_if.snp_valid = !raw && !down && snp_valid[d];
    assign u_link_if.snp_msg = snp_msg[d];

    // what the home's port carries, whoever drives it
    assign u_port_if.rst_n = raw ? raw_if.rst_n : u_link_if.rst_n;
    assign u_port_if.req_valid = req_valid[d];
    assign u_port_if.req_msg = req_msg[d];
    assign u_port_if.req_credit = req_credit[d];
    assign u_port_if.edat_valid = edat_valid[d];
    assign u_port_if.edat_msg = edat_msg[d];
    assign u_port_if.edat_credit = edat_credit[d];
    assign u_port_if.srsp_valid = srsp_valid[d];
    assign u_port_if.srsp_msg = srsp_msg[d];
    assign u_port_if.srsp_credit = srsp_credit[d];
    assign u_port_if.rsp_valid = rsp_valid[d];
    assign u_port_if.rsp_msg = rsp_msg[d];
    assign u_port_if.rsp_credit = rsp_credit[d];
    assign u_port_if.fdat_valid = fdat_valid[d];
    assign u_port_if.fdat_msg = fdat_msg[d];
    assign u_port_if.fdat_credit = fdat_credit[d];
    assign u_port_if.snp_valid = snp_valid[d];
    assign u_port_if.snp_msg = snp_msg[d];
    assign u_port_if.snp_credit = snp_credit[d];
    assign u_port_if.link_active = link_active[d];
    assign u_port_if.tag_obs = raw ? '0 : u_link_if.tag_obs;

    chc_dcc #(
        .Sets(Sets)
    ) u_dcc (
        .clk_i        (clk),
        .rst_ni       (u_link_if.rst_n),
        .instance_id_i(inst_id_t'(d)),
        .hbm_base_i   (HbmBase),
        .s_aw_valid_i (u_axi_if.aw_valid),
        .s_aw_ready_o (u_axi_if.aw_ready),
        .s_aw_i       (u_axi_if.aw),
        .s_w_valid_i  (u_axi_if.w_valid),
        .s_w_ready_o  (u_axi_if.w_ready),
        .s_w_i        (u_axi_if.w),
        .s_b_valid_o  (u_axi_if.b_valid),
        .s_b_ready_i  (u_axi_if.b_ready),
        .s_b_o        (u_axi_if.b),
        .s_ar_valid_i (u_axi_if.ar_valid),
        .s_ar_ready_o (u_axi_if.ar_ready),
        .s_ar_i       (u_axi_if.ar),
        .s_r_valid_o  (u_axi_if.r_valid),
        .s_r_ready_i  (u_axi_if.r_ready),
        .s_r_o        (u_axi_if.r),
        .req_valid_o  (u_link_if.req_valid),
        .req_msg_o    (u_link_if.req_msg),
        .req_credit_i (u_link_if.req_credit),
        .edat_valid_o (u_link_if.edat_valid),
        .edat_msg_o   (u_link_if.edat_msg),
        .edat_credit_i(u_link_if.edat_credit),
        .srsp_valid_o (u_link_if.srsp_valid),
        .srsp_msg_o   (u_link_if.srsp_msg),
        .srsp_credit_i(u_link_if.srsp_credit),
        .rsp_valid_i  (u_link_if.rsp_valid),
        .rsp_msg_i    (u_link_if.rsp_msg),
        .rsp_credit_o (u_link_if.rsp_credit),
        .fdat_valid_i (u_link_if.fdat_valid),
        .fdat_msg_i   (u_link_if.fdat_msg),
        .fdat_credit_o(u_link_if.fdat_credit),
        .snp_valid_i  (u_link_if.snp_valid),
        .snp_msg_i    (u_link_if.snp_msg),
        .snp_credit_o (u_link_if.snp_credit),
        .link_active_o(u_link_if.link_active),
        .m_aw_valid_o (hbm_if.aw_valid[d]),
        .m_aw_ready_i (hbm_if.aw_ready[d]),
        .m_aw_o       (hbm_if.aw[d]),
        .m_w_valid_o  (hbm_if.w_valid[d]),
        .m_w_ready_i  (hbm_if.w_ready[d]),
        .m_w_o        (hbm_if.w[d]),
        .m_b_valid_i  (hbm_if.b_valid[d]),
        .m_b_ready_o  (hbm_if.b_ready[d]),
        .m_b_i        (hbm_if.b[d]),
        .m_ar_valid_o (hbm_if.ar_valid[d]),
        .m_ar_ready_i (hbm_if.ar_ready[d]),
        .m_ar_o       (hbm_if.ar[d]),
        .m_r_valid_i  (hbm_if.r_valid[d]),
        .m_r_ready_o  (hbm_if.r_ready[d]),
        .m_r_i        (hbm_if.r[d]),
        .apb_psel_i   (u_link_if.apb_psel),
        .apb_penable_i(u_link_if.apb_penable),
        .apb_pwrite_i (u_link_if.apb_pwrite),
        .apb_paddr_i  (u_link_if.apb_paddr),
        .apb_pwdata_i (u_link_if.apb_pwdata),
        .apb_pstrb_i  (u_link_if.apb_pstrb),
        .apb_pprot_i  (u_link_if.apb_pprot),
        .apb_prdata_o (u_link_if.apb_prdata),
        .apb_pready_o (u_link_if.apb_pready),
        .apb_pslverr_o(u_link_if.apb_pslverr),
        .irq_o        (u_link_if.irq)
    );

    chc_link_checker #(.Instance(d)) u_link_checker (.link(u_link_if));

    assign tag_obs[d] = u_dcc.tag_obs;
    assign u_link_if.tag_obs = u_dcc.tag_obs;

    chc_event_monitor u_events (
        .clk_i (clk),
        .rst_ni(u_link_if.rst_n)
    );
  end

  // the scripted driver gets the home's messages of its position only while selected
  assign raw_if.req_credit = ctl_if.raw_sel === 1'b1 && req_credit[RawDevice];
  assign raw_if.edat_credit = ctl_if.raw_sel === 1'b1 && edat_credit[RawDevice];
  assign raw_if.srsp_credit = ctl_if.raw_sel === 1'b1 && srsp_credit[RawDevice];
  assign raw_if.rsp_valid = ctl_if.raw_sel === 1'b1 && rsp_valid[RawDevice];
  assign raw_if.rsp_msg = rsp_msg[RawDevice];
  assign raw_if.fdat_valid = ctl_if.raw_sel === 1'b1 && fdat_valid[RawDevice];
  assign raw_if.fdat_msg = fdat_msg[RawDevice];
  assign raw_if.snp_valid = ctl_if.raw_sel === 1'b1 && snp_valid[RawDevice];
  assign raw_if.snp_msg = snp_msg[RawDevice];
  assign raw_if.tag_obs = '0;

  // memory ports, one per slice
  logic    [Slices-1:0] mem_aw_valid;
  logic    [Slices-1:0] mem_aw_ready;
  mem_ax_t [Slices-1:0] mem_aw;
  logic    [Slices-1:0] mem_w_valid;
  logic    [Slices-1:0] mem_w_ready;
  axi_w_t  [Slices-1:0] mem_w;
  logic    [Slices-1:0] mem_b_valid;
  logic    [Slices-1:0] mem_b_ready;
  mem_b_t  [Slices-1:0] mem_b;
  logic    [Slices-1:0] mem_ar_valid;
  logic    [Slices-1:0] mem_ar_ready;
  mem_ax_t [Slices-1:0] mem_ar;
  logic    [Slices-1:0] mem_r_valid;
  logic    [Slices-1:0] mem_r_ready;
  mem_r_t  [Slices-1:0] mem_r;

  for (genvar s = 0; s < Slices; s++) begin : g_mem
    assign mem_if.aw_valid[s] = mem_aw_valid[s];
    assign mem_aw_ready[s] = mem_if.aw_ready[s];
    assign mem_if.aw[s] = mem_aw[s];
    assign mem_if.w_valid[s] = mem_w_valid[s];
    assign mem_w_ready[s] = mem_if.w_ready[s];
    assign mem_if.w[s] = mem_w[s];
    assign mem_b_valid[s] = mem_if.b_valid[s];
    assign mem_if.b_ready[s] = mem_b_ready[s];
    assign mem_b[s] = mem_if.b[s];
    assign mem_if.ar_valid[s] = mem_ar_valid[s];
    assign mem_ar_ready[s] = mem_if.ar_ready[s];
    assign mem_if.ar[s] = mem_ar[s];
    assign mem_r_valid[s] = mem_if.r_valid[s];
    assign mem_if.r_ready[s] = mem_r_ready[s];
    assign mem_r[s] = mem_if.r[s];

    assign ctl_if.evt[s] = u_home.g_slice[s].u_slice.evt_o;
  end

  chc_home #(
      .SfSets(SfSets)
  ) u_home (
      .clk_i            (clk),
      .rst_ni           (ctl_if.rst_n),
      .hbm_base_i       (HbmBase),
      .dev_req_valid_i  (req_valid),
      .dev_req_msg_i    (req_msg),
      .dev_req_credit_o (req_credit),
      .dev_edat_valid_i (edat_valid),
      .dev_edat_msg_i   (edat_msg),
      .dev_edat_credit_o(edat_credit),
      .dev_srsp_valid_i (srsp_valid),
      .dev_srsp_msg_i   (srsp_msg),
      .dev_srsp_credit_o(srsp_credit),
      .dev_rsp_valid_o  (rsp_valid),
      .dev_rsp_msg_o    (rsp_msg),
      .dev_rsp_credit_i (rsp_credit),
      .dev_fdat_valid_o (fdat_valid),
      .dev_fdat_msg_o   (fdat_msg),
      .dev_fdat_credit_i(fdat_credit),
      .dev_snp_valid_o  (snp_valid),
      .dev_snp_msg_o    (snp_msg),
      .dev_snp_credit_i (snp_credit),
      .dev_link_active_i(link_active),
      .host_aw_valid_i  (host_if.aw_valid),
      .host_aw_ready_o  (host_if.aw_ready),
      .host_aw_i        (host_if.aw),
      .host_w_valid_i   (host_if.w_valid),
      .host_w_ready_o   (host_if.w_ready),
      .host_w_i         (host_if.w),
      .host_b_valid_o   (host_if.b_valid),
      .host_b_ready_i   (host_if.b_ready),
      .host_b_o         (host_if.b),
      .host_ar_valid_i  (host_if.ar_valid),
      .host_ar_ready_o  (host_if.ar_ready),
      .host_ar_i        (host_if.ar),
      .host_r_valid_o   (host_if.r_valid),
      .host_r_ready_i   (host_if.r_ready),
      .host_r_o         (host_if.r),
      .mem_aw_valid_o   (mem_aw_valid),
      .mem_aw_ready_i   (mem_aw_ready),
      .mem_aw_o         (mem_aw),
      .mem_w_valid_o    (mem_w_valid),
      .mem_w_ready_i    (mem_w_ready),
      .mem_w_o          (mem_w),
      .mem_b_valid_i    (mem_b_valid),
      .mem_b_ready_o    (mem_b_ready),
      .mem_b_i          (mem_b),
      .mem_ar_valid_o   (mem_ar_valid),
      .mem_ar_ready_i   (mem_ar_ready),
      .mem_ar_o         (mem_ar),
      .mem_r_valid_i    (mem_r_valid),
      .mem_r_ready_o    (mem_r_ready),
      .mem_r_i          (mem_r),
      .apb_psel_i       (ctl_if.apb_psel),
      .apb_penable_i    (ctl_if.apb_penable),
      .apb_pwrite_i     (ctl_if.apb_pwrite),
      .apb_paddr_i      (ctl_if.apb_paddr),
      .apb_pwdata_i     (ctl_if.apb_pwdata),
      .apb_pstrb_i      (ctl_if.apb_pstrb),
      .apb_pprot_i      (ctl_if.apb_pprot),
      .apb_prdata_o     (ctl_if.apb_prdata),
      .apb_pready_o     (ctl_if.apb_pready),
      .apb_pslverr_o    (ctl_if.apb_pslverr),
      .irq_o            (ctl_if.irq)
  );

  chc_state_checker #(
      .Sets     (Sets),
      .Instances(Devices)
  ) u_state_checker (
      .clk_i    (clk),
      .rst_ni   (dev_rst_n),
      .tag_obs_i(tag_obs)
  );

  // one line per event of the devices, summed over the instances
  function automatic void print_device_events();
    for (int unsigned e = 0; g_dcc[0].u_events.name_of(e) != ""; e++) begin
      longint unsigned total;
      total = g_dcc[0].u_events.count_of(e) + g_dcc[1].u_events.count_of(e) +
          g_dcc[2].u_events.count_of(e) + g_dcc[3].u_events.count_of(e);
      $display("EVENT %s %0d", g_dcc[0].u_events.name_of(e), total);
    end
  endfunction

  tb_home_env env;
  string test_name = "none";
  int unsigned seed = 1;
  longint unsigned timeout = 400000;

  initial begin
    automatic tb_home_cfg cfg = new();
    automatic chc_bhome_pkg::chc_home_cfg store_cfg = new();
    automatic chc_bhome_pkg::chc_bhome store;
    automatic virtual chc_link_if store_vif[Devices];
    automatic virtual chc_link_if link_vif[Devices];
    automatic virtual chc_link_if port_vif[Devices];
    automatic virtual chc_axi_if axi_vif[Devices];

    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    cfg.from_plusargs();
    cfg.hbm_base = HbmBase;
    cfg.sf_sets = SfSets;
    store_cfg.hbm_base = HbmBase;
    $display("chc_home_tb_top: %0d sets per bank, %0d filter sets per slice, window base %h",
             Sets, SfSets, HbmBase);

    store_vif = '{g_store[0].u_link, g_store[1].u_link, g_store[2].u_link, g_store[3].u_link};
    link_vif = '{g_dcc[0].u_link_if, g_dcc[1].u_link_if, g_dcc[2].u_link_if, g_dcc[3].u_link_if};
    port_vif = '{g_dcc[0].u_port_if, g_dcc[1].u_port_if, g_dcc[2].u_port_if, g_dcc[3].u_port_if};
    axi_vif = '{g_dcc[0].u_axi_if, g_dcc[1].u_axi_if, g_dcc[2].u_axi_if, g_dcc[3].u_axi_if};
    store = new(store_vif, u_store_hbm, store_cfg);
    env = new(cfg, store, link_vif, port_vif, axi_vif, host_if, hbm_if, mem_if, ctl_if, raw_if);

    // reset asserted with an edge before the first clock, so that flops started at random
    // values take it asynchronously
    ctl_if.rst_n = 1'b1;
    ctl_if.raw_sel = 1'b0;
    foreach (ctl_if.hold_rsp[d]) ctl_if.hold_rsp[d] = 1'b0;
    foreach (ctl_if.hold_snp[d]) ctl_if.hold_snp[d] = 1'b0;
    foreach (link_vif[d]) link_vif[d].rst_n = 1'b1;
    raw_if.rst_n = 1'b1;
    #0.5;
    ctl_if.rst_n = 1'b0;
    foreach (link_vif[d]) link_vif[d].rst_n = 1'b0;
    raw_if.rst_n = 1'b0;

    env.run_test(test_name);
    print_device_events();
    env.conclude(seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    void'($value$plusargs("TIMEOUT=%d", timeout));
    repeat (timeout) @(posedge clk);
    if (env != null) env.dump_state();
    $display("TEST %s SEED %0d FAILED (watchdog after %0d cycles)", test_name, seed, timeout);
    $error("watchdog after %0d cycles", timeout);
    $finish;
  end

endmodule
