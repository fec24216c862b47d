`timescale 1ns / 1ps

module tb_slice;

  import chc_pkg::*;
  import chc_home_pkg::*;
  import tb_slice_pkg::*;

`ifndef TB_SF_SETS
  `define TB_SF_SETS 16
`endif

  localparam int unsigned SfSets = `TB_SF_SETS;
  localparam int unsigned SliceIndex = 2;

  logic clk;

  tb_slice_if vif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  chc_home_slice #(
      .SfSets    (SfSets),
      .SliceIndex(SliceIndex)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .hbm_base_i      (vif.hbm_base),
      .req_valid_i     (vif.req_valid),
      .req_i           (vif.req),
      .req_pop_o       (vif.req_pop),
      .srsp_valid_i    (vif.srsp_valid),
      .srsp_i          (vif.srsp),
      .srsp_ready_o    (vif.srsp_ready),
      .rsp_valid_o     (vif.rsp_valid),
      .rsp_o           (vif.rsp),
      .rsp_with_data_o (vif.rsp_with_data),
      .rsp_data_o      (vif.rsp_data),
      .rsp_grant_i     (vif.rsp_grant),
      .snp_valid_o     (vif.snp_lane_valid),
      .snp_o           (vif.snp_lane),
      .snp_grant_i     (vif.snp_grant),
      .host_valid_i    (vif.host_valid),
      .host_i          (vif.host),
      .host_pop_o      (vif.host_pop),
      .host_rsp_valid_o(vif.host_rsp_valid),
      .host_rsp_o      (vif.host_rsp),
      .host_rsp_ready_i(vif.host_rsp_ready),
      .owner_line_o    (vif.owner_line),
      .owner_i         (vif.owner),
      .walk_valid_i    (vif.walk_valid),
      .walk_i          (vif.walk),
      .walk_ready_o    (vif.walk_ready),
      .walk_done_o     (vif.walk_done),
      .walk_more_o     (vif.walk_more),
      .claim_valid_i   (vif.claim_valid),
      .claim_region_i  (vif.claim_region),
      .claim_live_o    (vif.claim_live),
      .dev_masked_i    (vif.dev_masked),
      .init_done_o     (vif.init_done),
      .mem_aw_valid_o  (vif.mem_aw_valid),
      .mem_aw_ready_i  (vif.mem_aw_ready),
      .mem_aw_o        (vif.mem_aw),
      .mem_w_valid_o   (vif.mem_w_valid),
      .mem_w_ready_i   (vif.mem_w_ready),
      .mem_w_o         (vif.mem_w),
      .mem_b_valid_i   (vif.mem_b_valid),
      .mem_b_ready_o   (vif.mem_b_ready),
      .mem_b_i         (vif.mem_b),
      .mem_ar_valid_o  (vif.mem_ar_valid),
      .mem_ar_ready_i  (vif.mem_ar_ready),
      .mem_ar_o        (vif.mem_ar),
      .mem_r_valid_i   (vif.mem_r_valid),
      .mem_r_ready_o   (vif.mem_r_ready),
      .mem_r_i         (vif.mem_r),
      .evt_o           (vif.evt),
      .err_o           (vif.err)
  );

  // driver discipline of the stand-in links: a request head and a snoop response stay put
  // until they are taken
  for (genvar d = 0; d < Devices; d++) begin : g_hold
    HeadHeld :
    assert property (@(posedge clk) disable iff (!vif.rst_n || vif.link_down[d])
        vif.req_valid[d] && !vif.req_pop[d] |=> vif.req_valid[d] && $stable(vif.req[d]))
    else $error("testbench changed the request head of device %0d before its pop", d);

    SrspHeld :
    assert property (@(posedge clk) disable iff (!vif.rst_n || vif.link_down[d])
        vif.srsp_valid[d] && !vif.srsp_ready[d] |=> vif.srsp_valid[d] && $stable(vif.srsp[d]))
    else $error("testbench changed the snoop response of device %0d before it was taken", d);
  end

  HostHeld :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
      vif.host_valid && !vif.host_pop |=> vif.host_valid && $stable(vif.host))
  else $error("testbench changed the host head before its pop");

  initial begin
    slice_test env;
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "smoke";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    env = new(vif, name, seed, SfSets, SliceIndex);
    env.run();
    $finish;
  end

  // a hung slice ends the run as failed
  initial begin
    longint unsigned limit;
    string name;
    if (!$value$plusargs("TIMEOUT=%d", limit)) begin
      limit = 400000;
    end
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "smoke";
    end
    repeat (limit) @(posedge clk);
    $display("TEST %s FAILED (cycle watchdog after %0d cycles)", name, limit);
    $error("cycle watchdog");
    $finish;
  end

endmodule
