`timescale 1ns / 1ps

module tb_bank;

  import chc_pkg::*;
  import tb_bank_pkg::*;

`ifndef TB_SETS
  `define TB_SETS 16
`endif

  localparam int unsigned Sets = `TB_SETS;
  localparam int unsigned BankIndex = 1;

  logic clk;
  logic [TableEntries-1:0] retire;
  logic victim_busy;
  spare_t trk_spare;
  spare_t wbt_spare;
  data_t fbuf_rdata;

  tb_bank_if vif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // a fill of the line of the cluster operation in S1, and a read joining a tracker in the
  // cycle in which the fill of its line enters S0
  assign vif.fill_behind_s1 = vif.fill.valid && u_dut.s1_valid_q &&
      (u_dut.s1_q.kind == chc_bank_pkg::OpCluster) && (u_dut.s1_q.line == vif.fill.line);
  assign vif.join_at_fill = u_dut.s2_valid_q && (u_dut.s2_q.kind == chc_bank_pkg::OpCluster) &&
      !u_dut.s2_q.write && (vif.trk_update.cmd == TrkAppend) && vif.fill_take &&
      (vif.fill.line == u_dut.s2_q.line);
  assign vif.rsp_reserved = 4'(u_dut.u_rspq.reserved_q);
  assign vif.wpark_count = 8'(u_dut.wpark_count);
  assign vif.park_count = 8'(u_dut.park_count);

  assign vif.snp_req = u_dut.snp_req;
  assign vif.fill_req = u_dut.fill_req;
  assign vif.wpark_req = u_dut.wpark_req;
  assign vif.park_req = u_dut.park_req;
  assign vif.park_head_spare = u_dut.park_head_spare;
  assign vif.prefer_park = u_dut.prefer_park_q;
  assign vif.prefer_new = u_dut.prefer_new_q;
  assign vif.new_can = u_dut.new_can;
  assign vif.pick_wpark = u_dut.pick_wpark;
  assign vif.pick_park = u_dut.pick_park;
  assign vif.pick_new = u_dut.pick_new;
  assign vif.advance = u_dut.advance;

  // same-line order of the write park: a leave of a line in the cycle in which the head, a
  // younger write of that line, is kept at the head or rotates to the tail, or in which S1
  // probes that line again
  assign vif.leave_meets_kept_head = u_dut.u_wpark.leave_i && !u_dut.u_wpark.push_i &&
      u_dut.u_wpark.head_valid_o && u_dut.u_wpark.head_behind_q && u_dut.u_wpark.keep_head_i &&
      u_dut.u_wpark.g_order.fifo_leave_hit;
  assign vif.leave_meets_rotation = u_dut.u_wpark.leave_i && u_dut.u_wpark.rotate &&
      u_dut.u_wpark.g_order.fifo_leave_hit;
  assign vif.leave_meets_probe = u_dut.u_wpark.leave_i && u_dut.s1_valid_q &&
      (u_dut.s1_q.kind == chc_bank_pkg::OpCluster) && u_dut.s1_q.write &&
      (u_dut.u_wpark.leave_line_i == u_dut.u_wpark.probe_line_i);
  assign vif.push_meets_probe = u_dut.u_wpark.push_i && u_dut.s1_valid_q &&
      (u_dut.s1_q.kind == chc_bank_pkg::OpCluster) && u_dut.s1_q.write &&
      (u_dut.u_wpark.push_line_i == u_dut.u_wpark.probe_line_i);
  assign vif.write_behind = u_dut.s2_valid_q && (u_dut.s2_q.kind == chc_bank_pkg::OpCluster) &&
      u_dut.s2_write_queued && !u_dut.s2_q.from_write_park;

  // a cluster operation that S2 does not reject, in the order in which it takes effect
  assign vif.s2_taken = u_dut.s2_valid_q && (u_dut.s2_q.kind == chc_bank_pkg::OpCluster) &&
      !u_dut.decision.reject;
  assign vif.s2_line = u_dut.s2_q.line;
  assign vif.s2_req = '{write: u_dut.s2_q.write, idx: u_dut.s2_q.idx};

  chc_bank #(
      .Sets     (Sets),
      .BankIndex(BankIndex)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (vif.rst_n),
      .init_done_o   (vif.init_done),
      .op_valid_i    (vif.op_valid),
      .op_i          (vif.op),
      .op_rd_ready_o (vif.op_rd_ready),
      .op_wr_ready_o (vif.op_wr_ready),
      .rsp_valid_o   (vif.rsp_valid),
      .rsp_o         (vif.rsp),
      .rsp_ready_i   (vif.rsp_ready),
      .snp_i         (vif.snp),
      .snp_take_o    (vif.snp_take),
      .snp_result_o  (vif.snp_result),
      .fill_i        (vif.fill),
      .fill_take_o   (vif.fill_take),
      .fbuf_rd_o     (vif.fbuf_rd),
      .fbuf_rdata_i  (fbuf_rdata),
      .trk_search_o  (vif.trk_search),
      .trk_match_i   (vif.trk_match),
      .trk_spare_i   (trk_spare),
      .trk_update_o  (vif.trk_update),
      .wbt_search_o  (vif.wbt_search),
      .wbt_match_i   (vif.wbt_match),
      .wbt_spare_i   (wbt_spare),
      .wbt_update_o  (vif.wbt_update),
      .victim_o      (vif.victim),
      .victim_busy_i (victim_busy),
      .flush_i       (vif.flush),
      .flush_take_o  (vif.flush_take),
      .flush_result_o(vif.flush_result),
      .tag_obs_o     (vif.tag_obs)
  );

  tb_bank_trackers u_trackers (
      .clk_i       (clk),
      .rst_ni      (vif.rst_n),
      .search_i    (vif.trk_search),
      .match_o     (vif.trk_match),
      .spare_o     (trk_spare),
      .update_i    (vif.trk_update),
      .fill_o      (vif.fill),
      .fill_take_i (vif.fill_take),
      .fbuf_rd_i   (vif.fbuf_rd),
      .fbuf_rdata_o(fbuf_rdata),
      .retire_i    (retire)
  );

  tb_bank_table u_table (
      .clk_i        (clk),
      .rst_ni       (vif.rst_n),
      .search_i     (vif.wbt_search),
      .match_o      (vif.wbt_match),
      .spare_o      (wbt_spare),
      .update_i     (vif.wbt_update),
      .victim_i     (vif.victim),
      .victim_busy_o(victim_busy),
      .retire_o     (retire)
  );

  initial begin
    string name;
    env test_env;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "random";
    end
    vif.rst_n = 1'b0;
    test_env  = new(vif, Sets, BankIndex);
    fork
      test_env.run(name);
      begin
        repeat (4) @(posedge clk);
        @(negedge clk);
        vif.rst_n = 1'b1;
      end
    join
    $finish;
  end

endmodule
