module tb_trk;
  import chc_pkg::*;
  import trk_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  trk_if bus (.clk_i(clk));

  chc_mshr u_mshr (
      .clk_i            (clk),
      .rst_ni           (bus.rst_ni),
      .search_i         (bus.trk_search),
      .match_o          (bus.trk_match),
      .spare_o          (bus.trk_spare),
      .update_i         (bus.trk_update),
      .fill_o           (bus.fill_offer),
      .fill_take_i      (bus.fill_take),
      .fbuf_rd_i        (bus.fbuf_rd),
      .fbuf_rdata_o     (bus.fbuf_rdata),
      .wbt_retire_i     (bus.wbt_retire),
      .req_valid_o      (bus.trk_req_valid),
      .req_o            (bus.trk_req),
      .req_ready_i      (bus.trk_req_ready),
      .rsp_valid_i      (bus.rsp_valid),
      .rsp_i            (bus.rsp),
      .fdat_valid_i     (bus.fdat_valid),
      .fdat_i           (bus.fdat),
      .hbm_rd_valid_o   (bus.hbm_rd_valid),
      .hbm_rd_o         (bus.hbm_rd),
      .hbm_rd_ready_i   (bus.hbm_rd_ready),
      .hbm_rdata_valid_i(bus.hbm_rdata_valid),
      .hbm_rdata_i      (bus.hbm_rdata),
      .hbm_rdata_ready_o(bus.hbm_rdata_ready),
      .blk_region_i     (bus.blk_region),
      .blk_busy_o       (bus.trk_blk_busy),
      .err_go_o         (bus.err_go),
      .err_data_o       (bus.err_data),
      .busy_count_o     (bus.trk_busy_count)
  );

  chc_wbt u_wbt (
      .clk_i              (clk),
      .rst_ni             (bus.rst_ni),
      .search_i           (bus.wbt_search),
      .match_o            (bus.wbt_match),
      .spare_o            (bus.wbt_spare),
      .update_i           (bus.wbt_update),
      .victim_i           (bus.victim),
      .victim_busy_o      (bus.victim_busy),
      .retire_o           (bus.wbt_retire),
      .snp_rd_valid_i     (bus.snp_rd_valid),
      .snp_rd_idx_i       (bus.snp_rd_idx),
      .snp_rd_data_o      (bus.snp_rd_data),
      .req_valid_o        (bus.wbt_req_valid),
      .req_o              (bus.wbt_req),
      .edat_o             (bus.wbt_edat),
      .req_ready_i        (bus.wbt_req_ready),
      .wback_valid_i      (bus.wback_valid),
      .wback_idx_i        (bus.wback_idx),
      .hbm_wr_valid_o     (bus.hbm_wr_valid),
      .hbm_wr_o           (bus.hbm_wr),
      .hbm_wr_ready_i     (bus.hbm_wr_ready),
      .hbm_wr_done_valid_i(bus.hbm_wr_done_valid),
      .hbm_wr_done_i      (bus.hbm_wr_done),
      .blk_region_i       (bus.blk_region),
      .blk_busy_o         (bus.wbt_blk_busy),
      .err_wback_o        (bus.err_wback),
      .busy_count_o       (bus.wbt_busy_count)
  );

  // a waiting tracker names a live table entry that holds its line
  function automatic logic waits_on_live_entries();
    for (int t = 0; t < Trackers; t++) begin
      if (u_mshr.wait_valid_q[t]) begin
        if (!u_wbt.valid_q[u_mshr.wait_idx_q[t]] ||
            (u_wbt.line_q[u_mshr.wait_idx_q[t]] != u_mshr.line_q[t])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // a tracker whose line is in the table waits on that entry
  function automatic logic waits_while_in_table();
    for (int t = 0; t < Trackers; t++) begin
      for (int e = 0; e < TableEntries; e++) begin
        if (u_mshr.valid_q[t] && u_wbt.valid_q[e] && (u_wbt.line_q[e] == u_mshr.line_q[t]) &&
            !(u_mshr.wait_valid_q[t] && (int'(u_mshr.wait_idx_q[t]) == e))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // no request leaves while its line is in the table
  function automatic logic requests_clear_of_table();
    for (int e = 0; e < TableEntries; e++) begin
      if (u_wbt.valid_q[e] &&
          ((bus.trk_req_valid && (bus.trk_req.addr == u_wbt.line_q[e])) ||
           (bus.hbm_rd_valid && (bus.hbm_rd.line == u_wbt.line_q[e])))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  WaitOnLiveEntry :
  assert property (@(posedge clk) disable iff (!bus.rst_ni) waits_on_live_entries())
  else $error("a tracker waits on a table entry that does not hold its line");

  WaitWhileInTable :
  assert property (@(posedge clk) disable iff (!bus.rst_ni) waits_while_in_table())
  else $error("a tracker whose line is in the table does not wait on that entry");

  RequestAfterWriteback :
  assert property (@(posedge clk) disable iff (!bus.rst_ni) requests_clear_of_table())
  else $error("a request leaves while its line is in the table");

  initial begin
    trk_env env;
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    env = new(bus, name, seed);
    env.run();
    $display("cycles %0d", $time / 10);
    $finish;
  end

  // cycle watchdog: a hung unit ends the test as failed
  initial begin
    longint unsigned limit;
    string name;
    if (!$value$plusargs("TIMEOUT=%d", limit)) begin
      limit = 200000;
    end
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "random";
    end
    repeat (limit) @(posedge clk);
    $display("TEST %s FAILED (cycle watchdog after %0d cycles)", name, limit);
    $error("cycle watchdog");
    $finish;
  end

endmodule
