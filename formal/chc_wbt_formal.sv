`include "chc_assert.svh"

module chc_wbt_formal
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input search_t     [Banks-1:0] search_i,
    input wbt_update_t [Banks-1:0] update_i,
    input data_t       [Banks-1:0] victim_data_i,
    input logic                    snp_rd_valid_i,
    input wbt_idx_t                snp_rd_idx_i,
    input logic                    req_ready_i,
    input logic                    wback_valid_i,
    input wbt_idx_t                wback_idx_i,
    input logic                    hbm_wr_ready_i,
    input logic                    hbm_wr_done_valid_i,
    input hbm_wr_rsp_t             hbm_wr_done_i,
    input region_addr_t            blk_region_i
);

  localparam int unsigned Entries = 8;
  localparam int unsigned IdxWidth = $clog2(Entries);

  typedef logic [IdxWidth-1:0] idx_t;

  wbt_match_t [Banks-1:0] match_o;
  spare_t [Banks-1:0] spare_o;
  victim_t [Banks-1:0] victim_i;
  logic [Banks-1:0] victim_busy_o;
  logic [Entries-1:0] retire_o;
  data_t snp_rd_data_o;
  logic req_valid_o;
  req_msg_t req_o;
  dat_msg_t edat_o;
  logic hbm_wr_valid_o;
  hbm_wr_req_t hbm_wr_o;
  logic blk_busy_o;
  logic err_wback_o;
  logic [TableWidth:0] busy_count_o;

  chc_wbt #(
      .Entries(Entries)
  ) u_wbt (
      .clk_i,
      .rst_ni,
      .search_i,
      .match_o,
      .spare_o,
      .update_i,
      .victim_i,
      .victim_busy_o,
      .retire_o,
      .snp_rd_valid_i,
      .snp_rd_idx_i,
      .snp_rd_data_o,
      .req_valid_o,
      .req_o,
      .edat_o,
      .req_ready_i,
      .wback_valid_i,
      .wback_idx_i,
      .hbm_wr_valid_o,
      .hbm_wr_o,
      .hbm_wr_ready_i,
      .hbm_wr_done_valid_i,
      .hbm_wr_done_i,
      .blk_region_i,
      .blk_busy_o,
      .err_wback_o,
      .busy_count_o
  );

  chc_wbt_check #(
      .Entries(Entries)
  ) u_check (
      .clk_i,
      .rst_ni,
      .search_i,
      .match_o,
      .spare_o,
      .update_i,
      .victim_i,
      .victim_busy_o,
      .retire_o,
      .snp_rd_valid_i,
      .req_valid_o,
      .req_o,
      .edat_o,
      .req_ready_i,
      .wback_valid_i,
      .wback_idx_i,
      .hbm_wr_valid_o,
      .hbm_wr_o,
      .hbm_wr_ready_i,
      .hbm_wr_done_valid_i,
      .hbm_wr_done_i,
      .busy_count_o
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // banks: a data-carrying victim leaves S4 two cycles after its S2
  logic [  Banks-1:0] evict_s3_q;
  logic [  Banks-1:0] evict_s4_q;
  idx_t [  Banks-1:0] evict_idx_s3_q;
  idx_t [  Banks-1:0] evict_idx_s4_q;
  logic [  Banks-1:0] evict_data;

  // home and hbm: evictions received and not yet acknowledged
  logic [Entries-1:0] home_pending_q;
  logic [Entries-1:0] hbm_pending_q;

  // snoop engine: entries whose data a snoop has seen in the table
  logic [Entries-1:0] snoop_seen_q;
  logic [Entries-1:0] snoop_seen_d;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      evict_data[b] = update_i[b].alloc && (update_i[b].kind != EvictClean);
      victim_i[b] = '{
          valid: evict_s4_q[b],
          idx: wbt_idx_t'(evict_idx_s4_q[b]),
          data: victim_data_i[b]
      };
    end
  end

  always_comb begin
    snoop_seen_d = snoop_seen_q & ~retire_o;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (search_i[b].valid && match_o[b].hit && match_o[b].data_in &&
          (match_o[b].kind == EvictDirty)) begin
        snoop_seen_d[idx_t'(match_o[b].idx)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_s3_q <= '0;
      evict_s4_q <= '0;
      home_pending_q <= '0;
      hbm_pending_q <= '0;
      snoop_seen_q <= '0;
    end else begin
      evict_s3_q <= evict_data;
      evict_s4_q <= evict_s3_q;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (req_valid_o && req_ready_i && (32'(req_o.tag) == e)) begin
          home_pending_q[e] <= 1'b1;
        end else if (wback_valid_i && (32'(wback_idx_i) == e)) begin
          home_pending_q[e] <= 1'b0;
        end
        if (hbm_wr_valid_o && hbm_wr_ready_i && (32'(hbm_wr_o.id) == e)) begin
          hbm_pending_q[e] <= 1'b1;
        end else if (hbm_wr_done_valid_i && (32'(hbm_wr_done_i.id) == e)) begin
          hbm_pending_q[e] <= 1'b0;
        end
      end
      snoop_seen_q <= snoop_seen_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      evict_idx_s3_q[b] <= idx_t'(spare_o[b].idx);
      evict_idx_s4_q[b] <= evict_idx_s3_q[b];
    end
  end

  // neighbours
  always_comb begin
    assume (rst_ni == started_q);

    for (int unsigned b = 0; b < Banks; b++) begin
      // an evicting operation searched its victim line, missed and holds a spare
      if (update_i[b].alloc) begin
        assume (search_i[b].valid && (search_i[b].line == update_i[b].line));
        assume (!match_o[b].hit && spare_o[b].valid && (update_i[b].idx == spare_o[b].idx));
        assume (line_bank(update_i[b].line) == bank_t'(b));
        assume (update_i[b].kind inside {EvictDirty, EvictClean, EvictHbm});
        assume (!update_i[b].mark_snooped);
      end

      // victim register free and no eviction of this bank in S3 or S4
      if (evict_data[b]) begin
        assume (!victim_busy_o[b] && !evict_s3_q[b] && !evict_s4_q[b]);
      end

      // a snoop takes data only from a dirty entry whose data is in
      if (update_i[b].mark_snooped) begin
        assume (search_i[b].valid && match_o[b].hit && (update_i[b].snoop_idx == match_o[b].idx));
        assume ((match_o[b].kind == EvictDirty) && match_o[b].data_in && !match_o[b].snooped);
      end
    end

    if (snp_rd_valid_i) begin
      assume ((32'(snp_rd_idx_i) < Entries) && snoop_seen_q[idx_t'(snp_rd_idx_i)]);
    end

    if (wback_valid_i) begin
      assume ((32'(wback_idx_i) < Entries) && home_pending_q[idx_t'(wback_idx_i)]);
    end

    if (hbm_wr_done_valid_i) begin
      assume ((32'(hbm_wr_done_i.id) < Entries) && hbm_pending_q[idx_t'(hbm_wr_done_i.id)]);
    end
  end

  // helper invariants that make the properties inductive
  localparam int unsigned MsgWidth = $bits(req_msg_t);
  localparam int unsigned ReqQueueWidth = MsgWidth + DataWidth;
  localparam int unsigned HbmQueueWidth = $bits(hbm_wr_req_t);

  function automatic logic bits_match(data_t data, logic low, logic high);
    return (data[0] == low) && (data[DataWidth-1] == high);
  endfunction

  function automatic logic msg_matches(req_msg_t msg, logic [IdxWidth-1:0] idx);
    return (msg.addr == u_check.line_q[idx]) && (u_wbt.kind_q[idx] != EvictHbm) &&
        ((msg.op == ReqDirtyEvict) == (u_wbt.kind_q[idx] == EvictDirty)) &&
        (msg.op inside {ReqDirtyEvict, ReqCleanEvict});
  endfunction

  function automatic logic waits_to_issue(int unsigned e);
    return u_wbt.valid_q[e] && u_wbt.queued_q[e] && !u_wbt.issued_q[e];
  endfunction

  logic [Entries-1:0] copy_ok;
  logic [Entries-1:0] home_ok;
  logic [Entries-1:0] path_ok;
  logic [Entries-1:0] ram_ok;
  logic [Banks-1:0] victim_ok;
  logic [Entries-1:0] issue_slot_ok;
  logic req_pipe_ok;
  logic hbm_pipe_ok;

  req_msg_t req_head_msg;
  req_msg_t req_tail_msg;
  hbm_wr_req_t hbm_head;
  hbm_wr_req_t hbm_tail;
  logic [3:0] req_holder_valid;
  idx_t [3:0] req_holder_idx;
  logic [3:0] hbm_holder_valid;
  idx_t [3:0] hbm_holder_idx;

  assign req_head_msg = u_wbt.u_req_queue.head_q[ReqQueueWidth-1-:MsgWidth];
  assign req_tail_msg = u_wbt.u_req_queue.tail_q[ReqQueueWidth-1-:MsgWidth];
  assign hbm_head = u_wbt.u_hbm_queue.head_q;
  assign hbm_tail = u_wbt.u_hbm_queue.tail_q;

  always_comb begin
    req_holder_valid = {
      u_wbt.u_req_queue.tail_valid_q,
      u_wbt.u_req_queue.head_valid_q,
      u_wbt.req_stage_valid_q,
      u_wbt.req_pick_valid
    };
    req_holder_idx = {
      idx_t'(req_tail_msg.tag),
      idx_t'(req_head_msg.tag),
      idx_t'(u_wbt.req_stage_q.tag),
      u_wbt.req_pick_idx
    };
    hbm_holder_valid = {
      u_wbt.u_hbm_queue.tail_valid_q,
      u_wbt.u_hbm_queue.head_valid_q,
      u_wbt.hbm_stage_valid_q,
      u_wbt.hbm_pick_valid
    };
    hbm_holder_idx = {
      idx_t'(hbm_tail.id), idx_t'(hbm_head.id), u_wbt.hbm_stage_idx_q, u_wbt.hbm_pick_idx
    };

    // one owner per entry on the way to the link and hbm
    req_pipe_ok = 1'b1;
    hbm_pipe_ok = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      for (int unsigned j = i + 1; j < 4; j++) begin
        req_pipe_ok &= !(req_holder_valid[i] && req_holder_valid[j] &&
                         (req_holder_idx[i] == req_holder_idx[j]));
        hbm_pipe_ok &= !(hbm_holder_valid[i] && hbm_holder_valid[j] &&
                         (hbm_holder_idx[i] == hbm_holder_idx[j]));
      end
      if (req_holder_valid[i]) begin
        req_pipe_ok &= waits_to_issue(req_holder_idx[i]) &&
            (u_wbt.kind_q[req_holder_idx[i]] != EvictHbm);
      end
      if (hbm_holder_valid[i]) begin
        hbm_pipe_ok &= waits_to_issue(hbm_holder_idx[i]) &&
            (u_wbt.kind_q[hbm_holder_idx[i]] == EvictHbm) && u_wbt.data_in_q[hbm_holder_idx[i]];
      end
    end

    // payloads
    if (u_wbt.req_pick_valid) begin
      req_pipe_ok &= (u_wbt.req_pick_line == u_check.line_q[u_wbt.req_pick_idx]) &&
          (u_wbt.req_pick_kind == u_wbt.kind_q[u_wbt.req_pick_idx]);
    end
    if (u_wbt.req_stage_valid_q) begin
      req_pipe_ok &= msg_matches(
          u_wbt.req_stage_q, req_holder_idx[1]
      ) && (u_wbt.req_stage_read_q == (u_wbt.req_stage_q.op == ReqDirtyEvict)) &&
          (!u_wbt.req_stage_read_q || bits_match(
          u_wbt.ram_rd_data,
          u_check.low_bit_q[req_holder_idx[1]],
          u_check.high_bit_q[req_holder_idx[1]]
      ));
    end
    if (u_wbt.u_req_queue.head_valid_q) begin
      req_pipe_ok &= msg_matches(
          req_head_msg, req_holder_idx[2]
      ) && ((req_head_msg.op != ReqDirtyEvict) || bits_match(
          u_wbt.u_req_queue.head_q[DataWidth-1:0],
          u_check.low_bit_q[req_holder_idx[2]],
          u_check.high_bit_q[req_holder_idx[2]]
      ));
    end
    if (u_wbt.u_req_queue.tail_valid_q) begin
      req_pipe_ok &= msg_matches(
          req_tail_msg, req_holder_idx[3]
      ) && ((req_tail_msg.op != ReqDirtyEvict) || bits_match(
          u_wbt.u_req_queue.tail_q[DataWidth-1:0],
          u_check.low_bit_q[req_holder_idx[3]],
          u_check.high_bit_q[req_holder_idx[3]]
      ));
    end
    if (u_wbt.hbm_pick_valid) begin
      hbm_pipe_ok &= u_wbt.hbm_pick_line == u_check.line_q[u_wbt.hbm_pick_idx];
    end
    if (u_wbt.hbm_stage_valid_q) begin
      hbm_pipe_ok &= (u_wbt.hbm_stage_line_q == u_check.line_q[hbm_holder_idx[1]]) && bits_match(
          u_wbt.ram_rd_data,
          u_check.low_bit_q[hbm_holder_idx[1]],
          u_check.high_bit_q[hbm_holder_idx[1]]
      );
    end
    if (u_wbt.u_hbm_queue.head_valid_q) begin
      hbm_pipe_ok &= (32'(hbm_head.id) < Entries) &&
          (hbm_head.line == u_check.line_q[hbm_holder_idx[2]]) && bits_match(
          hbm_head.data, u_check.low_bit_q[hbm_holder_idx[2]],
              u_check.high_bit_q[hbm_holder_idx[2]]);
    end
    if (u_wbt.u_hbm_queue.tail_valid_q) begin
      hbm_pipe_ok &= (32'(hbm_tail.id) < Entries) &&
          (hbm_tail.line == u_check.line_q[hbm_holder_idx[3]]) && bits_match(
          hbm_tail.data, u_check.low_bit_q[hbm_holder_idx[3]],
              u_check.high_bit_q[hbm_holder_idx[3]]);
    end
    req_pipe_ok &= !(u_wbt.req_stage_valid_q && u_wbt.req_stage_read_q && u_wbt.hbm_stage_valid_q);
    req_pipe_ok &= 32'(u_wbt.req_queue_count) + 32'(u_wbt.req_stage_valid_q) <= 2;
    hbm_pipe_ok &= 32'(u_wbt.hbm_queue_count) + 32'(u_wbt.hbm_stage_valid_q) <= 2;
    if (u_wbt.u_req_queue.head_valid_q) begin
      req_pipe_ok &= 32'(req_head_msg.tag) < Entries;
    end
    if (u_wbt.u_req_queue.tail_valid_q) begin
      req_pipe_ok &= 32'(req_tail_msg.tag) < Entries;
    end
    if (u_wbt.req_stage_valid_q) begin
      req_pipe_ok &= 32'(u_wbt.req_stage_q.tag) < Entries;
    end

    // every queued entry not yet issued has exactly one holder
    for (int unsigned e = 0; e < Entries; e++) begin
      logic held;
      held = 1'b0;
      for (int unsigned i = 0; i < 4; i++) begin
        if (u_wbt.kind_q[e] == EvictHbm) begin
          held |= hbm_holder_valid[i] && (32'(hbm_holder_idx[i]) == e);
        end else begin
          held |= req_holder_valid[i] && (32'(req_holder_idx[i]) == e);
        end
      end
      issue_slot_ok[e] = waits_to_issue(e) == held;
    end

    // entries against the reference copy, the victim path and the home
    for (int unsigned e = 0; e < Entries; e++) begin
      logic in_s3;
      logic in_s4;
      logic in_register;
      logic carries;
      in_s3 = 1'b0;
      in_s4 = 1'b0;
      in_register = 1'b0;
      for (int unsigned b = 0; b < Banks; b++) begin
        in_s3 |= evict_s3_q[b] && (32'(evict_idx_s3_q[b]) == e);
        in_s4 |= evict_s4_q[b] && (32'(evict_idx_s4_q[b]) == e);
        in_register |= u_wbt.victim_valid_q[b] && (32'(u_wbt.victim_idx_q[b]) == e);
      end
      carries = u_check.kind_q[e] != EvictClean;

      copy_ok[e] = (u_wbt.valid_q[e] == u_check.valid_q[e]) && (!u_check.valid_q[e] ||
          ((u_wbt.line_q[e] == u_check.line_q[e]) && (u_wbt.kind_q[e] == u_check.kind_q[e]) &&
          (u_check.kind_q[e] inside {EvictDirty, EvictClean, EvictHbm}) &&
          (u_wbt.issued_q[e] == u_check.sent_q[e])));

      home_ok[e] = u_check.valid_q[e] ?
          ((home_pending_q[e] == (u_check.sent_q[e] && (u_check.kind_q[e] != EvictHbm))) &&
          (hbm_pending_q[e] == (u_check.sent_q[e] && (u_check.kind_q[e] == EvictHbm))) &&
          (!snoop_seen_q[e] || ((u_check.kind_q[e] == EvictDirty) && u_wbt.data_in_q[e]))) :
          (!home_pending_q[e] && !hbm_pending_q[e] && !snoop_seen_q[e]);

      path_ok[e] = u_check.valid_q[e] ?
          ((!u_wbt.data_in_q[e] || u_check.victim_in_q[e]) &&
          (carries || (!u_check.victim_in_q[e] && !in_s3 && !in_s4 && !in_register)) &&
          (!carries || u_check.victim_in_q[e] || (in_s3 != in_s4)) &&
          (!u_check.victim_in_q[e] || (!in_s3 && !in_s4)) &&
          (in_register == (u_check.victim_in_q[e] && !u_wbt.data_in_q[e]))) :
          (!in_s3 && !in_s4 && !in_register);

      ram_ok[e] = !u_check.valid_q[e] || !u_wbt.data_in_q[e] ||
          bits_match(u_wbt.u_data.g_flops.mem_q[e], u_check.low_bit_q[e], u_check.high_bit_q[e]);
    end

    // one victim in flight per bank, from an entry of that bank
    for (int unsigned b = 0; b < Banks; b++) begin
      victim_ok[b] = 32'(evict_s3_q[b]) + 32'(evict_s4_q[b]) + 32'(u_wbt.victim_valid_q[b]) <= 1;
      if (evict_s3_q[b]) begin
        victim_ok[b] &= line_bank(u_check.line_q[evict_idx_s3_q[b]]) == bank_t'(b);
      end
      if (evict_s4_q[b]) begin
        victim_ok[b] &= line_bank(u_check.line_q[evict_idx_s4_q[b]]) == bank_t'(b);
      end
      if (u_wbt.victim_valid_q[b]) begin
        victim_ok[b] &= (line_bank(
            u_check.line_q[u_wbt.victim_idx_q[b]]
        ) == bank_t'(b)) && bits_match(
            u_wbt.victim_data_q[b],
            u_check.low_bit_q[u_wbt.victim_idx_q[b]],
            u_check.high_bit_q[u_wbt.victim_idx_q[b]]
        );
      end
    end
  end

  `CHC_PROVE(LemmaCopy, copy_ok == '1)
  `CHC_PROVE(LemmaHome, home_ok == '1)
  `CHC_PROVE(LemmaVictimPath, path_ok == '1)
  `CHC_PROVE(LemmaTableData, ram_ok == '1)
  `CHC_PROVE(LemmaVictims, victim_ok == '1)
  `CHC_PROVE(LemmaIssueSlots, issue_slot_ok == '1)
  `CHC_PROVE(LemmaReqPipe, req_pipe_ok)
  `CHC_PROVE(LemmaHbmPipe, hbm_pipe_ok)

  // corners the assumptions must leave reachable
  logic dirty_retire;
  logic hbm_retire;
  logic search_at_retire;

  always_comb begin
    dirty_retire = 1'b0;
    hbm_retire = 1'b0;
    search_at_retire = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      dirty_retire |= retire_o[e] && (u_check.kind_q[e] == EvictDirty);
      hbm_retire |= retire_o[e] && (u_check.kind_q[e] == EvictHbm);
      for (int unsigned b = 0; b < Banks; b++) begin
        search_at_retire |= retire_o[e] && search_i[b].valid &&
            (search_i[b].line == u_check.line_q[e]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CoverTableFull : cover (u_check.valid_q == '1);
      CoverDirtyRetire : cover (dirty_retire);
      CoverHbmRetire : cover (hbm_retire);
      CoverSnoopRead : cover (snp_rd_valid_i);
      CoverSearchAtRetire : cover (search_at_retire);
    end
  end

endmodule
