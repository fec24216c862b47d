`ifndef CHC_SETS
`define CHC_SETS 256
`endif
`ifndef CHC_HBM_BASE
`define CHC_HBM_BASE 17'h1
`endif

module chc_tb_top;

  timeunit 1ns; timeprecision 1ps;

  import chc_pkg::*;
  import chc_bhome_pkg::*;
  import chc_env_pkg::*;

  localparam int unsigned Sets = `CHC_SETS;
  localparam int unsigned Instances = 4;
  localparam window_base_t HbmBase = `CHC_HBM_BASE;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  chc_hbm_if hbm_if (.clk_i(clk));

  logic [Instances-1:0] rst_n;
  tag_obs_t [Banks-1:0] tag_obs[Instances];

  for (genvar i = 0; i < Instances; i++) begin : g_dcc
    chc_link_if u_link_if (.clk_i(clk));
    chc_axi_if u_axi_if (
        .clk_i (clk),
        .rst_ni(u_link_if.rst_n)
    );

    assign rst_n[i] = u_link_if.rst_n;
    assign hbm_if.rst_n[i] = u_link_if.rst_n;

    chc_dcc #(
        .Sets(Sets)
    ) u_dcc (
        .clk_i        (clk),
        .rst_ni       (u_link_if.rst_n),
        .instance_id_i(inst_id_t'(i)),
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
        .m_aw_valid_o (hbm_if.aw_valid[i]),
        .m_aw_ready_i (hbm_if.aw_ready[i]),
        .m_aw_o       (hbm_if.aw[i]),
        .m_w_valid_o  (hbm_if.w_valid[i]),
        .m_w_ready_i  (hbm_if.w_ready[i]),
        .m_w_o        (hbm_if.w[i]),
        .m_b_valid_i  (hbm_if.b_valid[i]),
        .m_b_ready_o  (hbm_if.b_ready[i]),
        .m_b_i        (hbm_if.b[i]),
        .m_ar_valid_o (hbm_if.ar_valid[i]),
        .m_ar_ready_i (hbm_if.ar_ready[i]),
        .m_ar_o       (hbm_if.ar[i]),
        .m_r_valid_i  (hbm_if.r_valid[i]),
        .m_r_ready_o  (hbm_if.r_ready[i]),
        .m_r_i        (hbm_if.r[i]),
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

    chc_link_checker #(.Instance(i)) u_link_checker (.link(u_link_if));

    // a netlist has no tag writes or pipeline signals to watch
`ifdef CHC_GLS
    assign tag_obs[i] = '0;
    assign u_link_if.tag_obs = '0;
`else
    assign tag_obs[i] = u_dcc.tag_obs;
    assign u_link_if.tag_obs = u_dcc.tag_obs;

    chc_event_monitor u_events (
        .clk_i (clk),
        .rst_ni(u_link_if.rst_n)
    );
`endif
  end

  // one line per event, summed over the instances
  function automatic void print_events();
`ifndef CHC_GLS
    for (int unsigned e = 0; g_dcc[0].u_events.name_of(e) != ""; e++) begin
      longint unsigned total;
      total = g_dcc[0].u_events.count_of(e) + g_dcc[1].u_events.count_of(e) +
          g_dcc[2].u_events.count_of(e) + g_dcc[3].u_events.count_of(e);
      $display("EVENT %s %0d", g_dcc[0].u_events.name_of(e), total);
    end
`endif
  endfunction

`ifndef CHC_GLS
  chc_state_checker #(
      .Sets     (Sets),
      .Instances(Instances)
  ) u_state_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .tag_obs_i(tag_obs)
  );
`endif

  virtual chc_link_if link_vif[Instances];
  virtual chc_axi_if axi_vif[Instances];
  chc_bhome home;
  chc_env env;
  string test_name = "none";
  int unsigned seed = 1;
  longint unsigned timeout = 200000;

  initial begin
    automatic chc_home_cfg cfg = new();

    void'($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("TIMEOUT=%d", timeout));
    cfg.hbm_base = HbmBase;
    cfg.from_plusargs();
    $display("chc_tb_top: %0d sets per bank, window base %h", Sets, HbmBase);

    link_vif = '{g_dcc[0].u_link_if, g_dcc[1].u_link_if, g_dcc[2].u_link_if, g_dcc[3].u_link_if};
    axi_vif = '{g_dcc[0].u_axi_if, g_dcc[1].u_axi_if, g_dcc[2].u_axi_if, g_dcc[3].u_axi_if};
    home = new(link_vif, hbm_if, cfg);
    env = new(axi_vif, home);

    // assert reset with an edge before the first clock, so that flops started at random values
    // take it asynchronously
    foreach (link_vif[i]) link_vif[i].rst_n = 1'b1;
    #0.5;
    foreach (link_vif[i]) link_vif[i].rst_n = 1'b0;
    fork
      home.run();
    join_none
    home.reset_all(10);

    env.run_test(test_name);
    print_events();
    if (env.error_count() == 0 && home.error_count() == 0) begin
      $display("TEST %s SEED %0d PASSED", test_name, seed);
    end else if (env.error_count() != 0) begin
      $display("TEST %s SEED %0d FAILED (%0d errors, first: %s)", test_name, seed,
               env.error_count(), env.first_error());
      $error("test failed");
    end else begin
      $display("TEST %s SEED %0d FAILED (%0d errors, first: %s)", test_name, seed,
               home.error_count(), home.first_error);
      $error("test failed");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    void'($value$plusargs("TIMEOUT=%d", timeout));
    repeat (timeout) @(posedge clk);
    if (home != null) home.dump();
    print_events();
    $display("TEST %s SEED %0d FAILED (watchdog after %0d cycles)", test_name, seed, timeout);
    $error("watchdog after %0d cycles", timeout);
    $finish;
  end

endmodule
