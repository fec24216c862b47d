module tb_bank_trackers
  import chc_pkg::*;
  import tb_bank_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  search_t                        search_i,
    output trk_match_t                     match_o,
    output spare_t                         spare_o,
    input  trk_update_t                    update_i,
    output fill_offer_t                    fill_o,
    input  logic                           fill_take_i,
    input  fbuf_rd_t                       fbuf_rd_i,
    output data_t                          fbuf_rdata_o,
    input  logic        [TableEntries-1:0] retire_i
);

  typedef struct packed {
    bit valid;
    line_t line;
    way_t way;
    bit rd_own;
    bit local_line;
    bit wait_valid;
    wbt_idx_t wait_idx;
    list_req_t [ListDepth-1:0] list;
    int unsigned count;
    strb_t mask;
    bit issued;
    bit issued_own;
    bit go;
    bit data_in;
    grant_e grant;
    bit err;
    bit filling;
    longint unsigned go_at;
    longint unsigned data_at;
    data_t fill_data;
  } tracker_t;

  tracker_t trk[Trackers];
  bit withhold_spare;
  fill_offer_t offer_q;
  trk_idx_t taken_q[3];
  bit taken_valid_q[3];

  // search
  always_comb begin
    match_o = '0;
    match_o.grant = GrantS;
    for (int unsigned t = 0; t < Trackers; t++) begin
      if (search_i.valid && trk[t].valid && (trk[t].line == search_i.line)) begin
        match_o.hit = 1'b1;
        match_o.idx = trk_idx_t'(t);
        match_o.rd_own = trk[t].rd_own;
        match_o.issued = trk[t].issued;
        match_o.go = trk[t].go;
        match_o.data = trk[t].data_in;
        match_o.grant = trk[t].grant;
        match_o.err = trk[t].err;
        match_o.local_line = trk[t].local_line;
        match_o.way = trk[t].way;
        match_o.count = ListCountWidth'(trk[t].count);
        match_o.mask = trk[t].mask;
        for (int unsigned k = 0; k < ListDepth; k++) begin
          match_o.list[k] = (k < trk[t].count) ? trk[t].list[k] : '0;
        end
      end
    end
  end

  always_comb begin
    spare_o = '0;
    for (int t = int'(cfg_trackers) - 1; t >= 0; t--) begin
      if (!trk[t].valid) begin
        spare_o.valid = !withhold_spare;
        spare_o.idx   = trk_idx_t'(t);
      end
    end
  end

  assign fill_o = offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < Trackers; t++) begin
        trk[t].valid   <= 1'b0;
        trk[t].filling <= 1'b0;
      end
      withhold_spare <= 1'b0;
      offer_q <= '0;
      taken_valid_q <= '{default: 1'b0};
    end else begin
      withhold_spare <= ($urandom_range(99) < cfg_spare_gap_percent);

      // updates from the decide stage
      unique case (update_i.cmd)
        TrkAlloc: begin
          if (!spare_o.valid || (update_i.idx != spare_o.idx) || trk[update_i.idx].valid) begin
            fail($sformatf("tracker alloc %0d without a free spare", update_i.idx));
          end
          trk[update_i.idx].valid <= 1'b1;
          trk[update_i.idx].line <= update_i.line;
          trk[update_i.idx].way <= update_i.way;
          trk[update_i.idx].rd_own <= update_i.rd_own;
          trk[update_i.idx].local_line <= update_i.local_line;
          trk[update_i.idx].wait_valid <= update_i.wait_valid;
          trk[update_i.idx].wait_idx <= update_i.wait_idx;
          trk[update_i.idx].list[0] <= update_i.req;
          trk[update_i.idx].count <= 1;
          trk[update_i.idx].mask <= update_i.strb;
          trk[update_i.idx].issued <= 1'b0;
          trk[update_i.idx].go <= 1'b0;
          trk[update_i.idx].data_in <= 1'b0;
          trk[update_i.idx].err <= 1'b0;
          trk[update_i.idx].filling <= 1'b0;
        end
        TrkAppend: begin
          if (!trk[update_i.idx].valid || (trk[update_i.idx].count >= ListDepth)) begin
            fail($sformatf("append to tracker %0d that is free or full", update_i.idx));
          end else begin
            trk[update_i.idx].list[trk[update_i.idx].count] <= update_i.req;
            trk[update_i.idx].count <= trk[update_i.idx].count + 1;
            trk[update_i.idx].mask <= trk[update_i.idx].mask | update_i.strb;
            if (update_i.req.write && !trk[update_i.idx].issued) begin
              trk[update_i.idx].rd_own <= 1'b1;
            end
          end
        end
        TrkFillRetire: begin
          if (!trk[update_i.idx].valid || !trk[update_i.idx].filling) begin
            fail($sformatf("retire of tracker %0d that is not filling", update_i.idx));
          end
          trk[update_i.idx].valid   <= 1'b0;
          trk[update_i.idx].filling <= 1'b0;
        end
        TrkFillReown: begin
          if (!trk[update_i.idx].valid || !trk[update_i.idx].filling ||
              (trk[update_i.idx].grant != GrantS)) begin
            fail($sformatf("reown of tracker %0d without an S fill", update_i.idx));
          end
          trk[update_i.idx].go <= 1'b0;
          trk[update_i.idx].data_in <= 1'b0;
          trk[update_i.idx].issued <= 1'b0;
          trk[update_i.idx].rd_own <= 1'b1;
          trk[update_i.idx].filling <= 1'b0;
        end
        default: ;
      endcase

      // requests, grants and fill data from the home
      for (int unsigned t = 0; t < Trackers; t++) begin
        if (trk[t].valid && !(update_i.cmd inside {TrkFillRetire, TrkFillReown} &&
                              (int'(update_i.idx) == t))) begin
          if (trk[t].wait_valid && retire_i[trk[t].wait_idx]) begin
            trk[t].wait_valid <= 1'b0;
          end
          if (!trk[t].issued && !trk[t].wait_valid) begin
            trk[t].issued <= 1'b1;
            trk[t].issued_own <= trk[t].rd_own;
            trk[t].go_at <= cycle + 64'($urandom_range(cfg_go_max, cfg_go_min));
            trk[t].data_at <= cycle + 64'($urandom_range(cfg_go_max, cfg_go_min));
          end
          if (trk[t].issued && !trk[t].go && !cfg_hold_go && (cycle >= trk[t].go_at)) begin
            trk[t].go  <= 1'b1;
            trk[t].err <= ($urandom_range(99) < cfg_err_percent);
            if (trk[t].issued_own || trk[t].local_line || ($urandom_range(
                    99
                ) >= cfg_grant_s_percent)) begin
              trk[t].grant <= GrantE;
            end else begin
              trk[t].grant <= GrantS;
            end
          end
          if (trk[t].issued && !trk[t].data_in && (cycle >= trk[t].data_at)) begin
            trk[t].data_in   <= 1'b1;
            trk[t].fill_data <= mem_read(trk[t].line);
          end
        end
      end

      // one fill offer at a time, which may be withdrawn before it is taken
      if (offer_q.valid && fill_take_i) begin
        trk[offer_q.idx].filling <= 1'b1;
        offer_q <= '0;
      end else if (offer_q.valid && ($urandom_range(99) < cfg_offer_skip_percent)) begin
        offer_q <= '0;
      end else if (!offer_q.valid && cfg_fill_gate) begin
        for (int t = Trackers - 1; t >= 0; t--) begin
          if (trk[t].valid && trk[t].go && (trk[t].data_in || trk[t].err) && !trk[t].filling &&
              !(update_i.cmd inside {TrkFillRetire, TrkFillReown} && (int'(update_i.idx) == t))) begin
            offer_q <= '{valid: 1'b1, idx: trk_idx_t'(t), line: trk[t].line, way: trk[t].way};
          end
        end
      end
      if (fill_take_i && !offer_q.valid) begin
        fail("fill taken without an offer");
      end

      // the fill buffer is read exactly three cycles after the take
      taken_q[0] <= offer_q.idx;
      taken_valid_q[0] <= offer_q.valid && fill_take_i;
      taken_q[1] <= taken_q[0];
      taken_valid_q[1] <= taken_valid_q[0];
      taken_q[2] <= taken_q[1];
      taken_valid_q[2] <= taken_valid_q[1];
      if (fbuf_rd_i.valid && !(taken_valid_q[2] && (taken_q[2] == fbuf_rd_i.idx))) begin
        fail($sformatf("fill buffer read of %0d not three cycles after its take", fbuf_rd_i.idx));
      end
      if (fbuf_rd_i.valid && trk[fbuf_rd_i.idx].err) begin
        fail($sformatf("fill buffer read for errored tracker %0d", fbuf_rd_i.idx));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fbuf_rd_i.valid) begin
      fbuf_rdata_o <= trk[fbuf_rd_i.idx].fill_data;
    end
  end

endmodule
