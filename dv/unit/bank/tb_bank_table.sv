module tb_bank_table
  import chc_pkg::*;
  import tb_bank_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  search_t                        search_i,
    output wbt_match_t                     match_o,
    output spare_t                         spare_o,
    input  wbt_update_t                    update_i,
    input  victim_t                        victim_i,
    output logic                           victim_busy_o,
    output logic        [TableEntries-1:0] retire_o
);

  typedef struct packed {
    bit valid;
    line_t line;
    evict_kind_e kind;
    bit data_in;
    bit snooped;
    bit ack_pending;
    longint unsigned retire_at;
  } entry_t;

  entry_t entry[TableEntries];
  bit withhold_spare;
  bit reg_valid;
  wbt_idx_t reg_idx;
  data_t reg_data;
  longint unsigned reg_release_at;

  // an entry that retires in this cycle no longer matches, and none retires while WbAck is held
  always_comb begin
    for (int unsigned e = 0; e < TableEntries; e++) begin
      retire_o[e] = entry[e].valid && entry[e].ack_pending && !cfg_hold_ack &&
          (cycle >= entry[e].retire_at);
    end
  end

  always_comb begin
    match_o = '0;
    match_o.kind = EvictClean;
    for (int unsigned e = 0; e < TableEntries; e++) begin
      if (search_i.valid && entry[e].valid && !retire_o[e] && (entry[e].line == search_i.line)) begin
        match_o.hit = 1'b1;
        match_o.idx = wbt_idx_t'(e);
        match_o.kind = entry[e].kind;
        match_o.data_in = entry[e].data_in;
        match_o.snooped = entry[e].snooped;
      end
    end
  end

  always_comb begin
    spare_o = '0;
    for (int e = int'(cfg_entries) - 1; e >= 0; e--) begin
      if (!entry[e].valid) begin
        spare_o.valid = !withhold_spare;
        spare_o.idx   = wbt_idx_t'(e);
      end
    end
  end

  assign victim_busy_o = reg_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < TableEntries; e++) begin
        entry[e].valid <= 1'b0;
      end
      withhold_spare <= 1'b0;
      reg_valid <= 1'b0;
    end else begin
      withhold_spare <= ($urandom_range(99) < cfg_spare_gap_percent);

      for (int unsigned e = 0; e < TableEntries; e++) begin
        if (retire_o[e]) begin
          entry[e].valid <= 1'b0;
        end
      end

      if (update_i.alloc) begin
        if (!spare_o.valid || (update_i.idx != spare_o.idx) || entry[update_i.idx].valid) begin
          fail($sformatf("table alloc %0d without a free spare", update_i.idx));
        end
        entry[update_i.idx].valid <= 1'b1;
        entry[update_i.idx].line <= update_i.line;
        entry[update_i.idx].kind <= update_i.kind;
        entry[update_i.idx].snooped <= 1'b0;
        entry[update_i.idx].data_in <= (update_i.kind == EvictClean);
        entry[update_i.idx].ack_pending <= (update_i.kind == EvictClean);
        entry[update_i.idx].retire_at <= cycle + 64'($urandom_range(cfg_ack_max, cfg_ack_min));
      end

      if (update_i.mark_snooped) begin
        if (!entry[update_i.snoop_idx].valid || (entry[update_i.snoop_idx].kind == EvictClean) ||
            !entry[update_i.snoop_idx].data_in || entry[update_i.snoop_idx].snooped) begin
          fail($sformatf("snoop mark on table entry %0d in the wrong state", update_i.snoop_idx));
        end
        entry[update_i.snoop_idx].snooped <= 1'b1;
      end

      // victim register, drained after a few cycles as the shared table write port allows
      if (victim_i.valid) begin
        if (reg_valid) begin
          fail("victim written into an occupied register");
        end
        if (!entry[victim_i.idx].valid || (entry[victim_i.idx].kind == EvictClean) ||
            entry[victim_i.idx].data_in) begin
          fail($sformatf("victim data for table entry %0d in the wrong state", victim_i.idx));
        end
        reg_valid <= 1'b1;
        reg_idx <= victim_i.idx;
        reg_data <= victim_i.data;
        reg_release_at <= cycle + 64'($urandom_range(cfg_victim_hold_max, 1));
      end else if (reg_valid && (cycle >= reg_release_at)) begin
        reg_valid <= 1'b0;
        entry[reg_idx].data_in <= 1'b1;
        entry[reg_idx].ack_pending <= 1'b1;
        entry[reg_idx].retire_at <= cycle + 64'($urandom_range(cfg_ack_max, cfg_ack_min));
        table_data[reg_idx] = reg_data;
        mem_write(entry[reg_idx].line, reg_data);
      end
    end
  end

endmodule
