package trk_tb_pkg;
  import chc_pkg::*;

  localparam int unsigned Stages = 5;

  // the banks are modelled as one set each; more ways than the product has
  // let every tracker be busy at once
  localparam int unsigned MaxWays = 32;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  typedef enum int {
    OpRead,
    OpWrite,
    OpFill,
    OpSnoop
  } op_kind_e;

  typedef enum int {
    MsgGo,
    MsgData,
    MsgWback,
    MsgHbmData,
    MsgHbmDone
  } msg_kind_e;

  // xorshift generator, so both simulators draw the same sequence
  class trk_rng;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 17) ^ longint'(seed);
      if (state == 0) begin
        state = 1;
      end
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0] ^ state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function data_t data();
      data_t value;
      for (int i = 0; i < DataWidth / 32; i++) begin
        value[i*32+:32] = next();
      end
      return value;
    endfunction

    function strb_t strb();
      strb_t value;
      value = {next(), next()};
      if (value == '0) begin
        value[0] = 1'b1;
      end
      return value;
    endfunction
  endclass

  // knobs of one test phase
  class trk_cfg;
    int unsigned ways = 8;
    int unsigned hot_lines = 24;
    int unsigned local_pct = 25;
    int unsigned op_pct = 40;
    int unsigned write_pct = 40;
    int unsigned snoop_pct = 4;
    int unsigned take_pct = 75;
    int unsigned req_ready_pct = 80;
    int unsigned wbt_ready_pct = 80;
    int unsigned hbm_rd_ready_pct = 70;
    int unsigned hbm_wr_ready_pct = 70;
    int unsigned go_min = 3;
    int unsigned go_max = 40;
    int unsigned data_min = 3;
    int unsigned data_max = 40;
    int unsigned wback_min = 3;
    int unsigned wback_max = 60;
    int unsigned hbm_min = 2;
    int unsigned hbm_max = 20;
    int unsigned go_err_pct = 3;
    int unsigned hbm_err_pct = 3;
    int unsigned inject_pct = 1;
    int unsigned grant_s_pct = 40;
    bit hold_go = 0;
    bit hold_wback = 0;
    bit hold_wbt_ready = 0;
  endclass

  class trk_tracker;
    bit valid;
    line_t line;
    way_t way;
    bit rd_own;
    bit local_line;
    bit wait_valid;
    int unsigned wait_idx;
    list_req_t list[$];
    strb_t mask;
    bit issued;
    bit sent;
    bit go;
    bit data;
    bit err;
    bit fill_busy;
    grant_e grant;
    data_t fill_data;
    int unsigned passed_over;
    int unsigned offers_missed;
  endclass

  class trk_entry;
    bit valid;
    line_t line;
    evict_kind_e kind;
    bit data_in;
    bit snooped;
    bit sent;
    bit hold;
    data_t data;
    longint victim_cycle;
  endclass

  class trk_way;
    bit valid;
    line_t line;
    line_state_e state;
    bit local_line;
    data_t data;
  endclass

  class trk_op;
    op_kind_e kind;
    line_t line;
    list_req_t req;
    strb_t strb;
    snp_op_e snoop;
    int unsigned fill_idx;
    line_t prefer_victim;
    bit has_preference;
    bit evicts;
    int unsigned victim_idx;
    data_t victim_data;
    bit fbuf_read;
    bit fill_err;
    data_t fill_expect;
    bit snoop_read;
    int unsigned snoop_idx;
    data_t snoop_expect;
  endclass

  class trk_msg;
    msg_kind_e kind;
    longint due;
    int unsigned idx;
    bit go_err;
    grant_e grant;
    data_t data;
    bit err;
  endclass

  class trk_snoop_read;
    longint earliest;
    int unsigned idx;
    data_t expect_data;
  endclass

  class trk_env;
    virtual trk_if vif;
    string name;
    int unsigned seed;
    trk_rng rng;
    trk_cfg cfg;

    longint now;
    int unsigned errors;
    bit generate_ops;
    bit inject_next;
    line_t hold_line;
    bit hold_line_valid;

    // reference model of the trackers and the table
    trk_tracker trk[Trackers];
    trk_entry wbt[TableEntries];

    // banks: one set of ways each, a five stage pipeline and a script
    trk_way ways[Banks][MaxWays];
    trk_op pipe[Banks][Stages];
    trk_op script[Banks][$];
    line_t hot[Banks][$];
    bit hot_local[Banks][$];

    // home, hbm and snoop engine
    trk_msg rsp_queue[$];
    trk_msg fdat_queue[$];
    trk_msg hbm_data_queue[$];
    trk_msg hbm_done_queue[$];
    trk_snoop_read snoop_reads[$];
    trk_snoop_read snoop_check;

    // per cycle state
    logic [TableEntries-1:0] retiring;
    bit expect_err_go;
    bit expect_err_data;
    bit expect_err_wback;
    bit next_err_go;
    bit next_err_data;
    bit next_err_wback;
    bit req_prev_valid;
    bit req_prev_taken;
    bit hbm_prev_valid;
    bit hbm_prev_taken;
    logic [Trackers-1:0] req_ready_prev;
    logic [Trackers-1:0] hbm_ready_prev;
    logic [Trackers-1:0] fill_ready_prev;
    int unsigned spare_missing[Banks];
    bit trk_free_prev;
    bit wbt_free_prev;
    int unsigned wbt_spare_missing[Banks];
    trk_match_t trk_expect[Banks];
    bit trk_expect_valid[Banks];
    int wbt_expect_idx[Banks];
    bit wbt_expect_valid[Banks];
    trk_update_t trk_cmd[Banks];
    wbt_update_t wbt_cmd[Banks];
    bit fill_taken[Banks];

    // statistics
    int unsigned allocs;
    int unsigned appends;
    int unsigned rejects_full_list;
    int unsigned rejects_no_tracker;
    int unsigned rejects_no_entry;
    int unsigned fills;
    int unsigned reowns;
    int unsigned evictions;
    int unsigned snoop_marks;
    int unsigned waits;
    int unsigned wait_releases;
    int unsigned injected;
    int unsigned go_errs;
    int unsigned wbt_sent;
    int unsigned go_first;
    int unsigned data_first;
    int unsigned max_trk_busy;
    bit trk_blk_busy_next;
    bit wbt_blk_busy_next;
    int unsigned max_wbt_busy;
    int unsigned same_cycle_misses;

    function new(virtual trk_if vif, string name, int unsigned seed);
      this.vif = vif;
      this.name = name;
      this.seed = seed;
      rng = new(seed);
      cfg = new();
      for (int t = 0; t < Trackers; t++) begin
        trk[t] = new();
      end
      for (int e = 0; e < TableEntries; e++) begin
        wbt[e] = new();
      end
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < MaxWays; w++) begin
          ways[b][w] = new();
        end
      end
    endfunction

    function void fail(string message);
      errors++;
      $error("[%0d] %s", now, message);
    endfunction

    // -------------------------------------------------------------------
    // hot lines: pairs differ in one high bit so the full compare is used

    function void make_hot_lines();
      for (int b = 0; b < Banks; b++) begin
        hot[b].delete();
        hot_local[b].delete();
        for (int i = 0; i < int'(cfg.hot_lines); i += 2) begin
          line_t base;
          base = line_t'({rng.next(), rng.next()});
          base[BankWidth-1:0] = bank_t'(b);
          hot[b].push_back(base);
          hot_local[b].push_back(rng.chance(cfg.local_pct));
          base[2+rng.below(LineAddrWidth-2)] ^= 1'b1;
          hot[b].push_back(base);
          hot_local[b].push_back(rng.chance(cfg.local_pct));
        end
      end
    endfunction

    function bit is_local(int b, line_t line);
      for (int i = 0; i < hot[b].size(); i++) begin
        if (hot[b][i] == line) begin
          return hot_local[b][i];
        end
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------
    // model lookups

    function int trk_lookup(line_t line);
      for (int t = 0; t < Trackers; t++) begin
        if (trk[t].valid && trk[t].line == line) begin
          return t;
        end
      end
      return -1;
    endfunction

    function int wbt_lookup(line_t line);
      for (int e = 0; e < TableEntries; e++) begin
        if (wbt[e].valid && !retiring[e] && wbt[e].line == line) begin
          return e;
        end
      end
      return -1;
    endfunction

    function int trk_count();
      int count = 0;
      for (int t = 0; t < Trackers; t++) begin
        count += trk[t].valid;
      end
      return count;
    endfunction

    function int wbt_count();
      int count = 0;
      for (int e = 0; e < TableEntries; e++) begin
        count += wbt[e].valid;
      end
      return count;
    endfunction

    function trk_match_t trk_view(int t);
      trk_match_t view;
      view = '0;
      if (t < 0) begin
        return view;
      end
      view.hit = 1'b1;
      view.idx = trk_idx_t'(t);
      view.rd_own = trk[t].rd_own;
      view.issued = trk[t].issued;
      view.go = trk[t].go;
      view.data = trk[t].data;
      view.grant = trk[t].grant;
      view.err = trk[t].err;
      view.local_line = trk[t].local_line;
      view.way = trk[t].way;
      view.count = ListCountWidth'(trk[t].list.size());
      for (int i = 0; i < trk[t].list.size(); i++) begin
        view.list[i] = trk[t].list[i];
      end
      view.mask = trk[t].mask;
      return view;
    endfunction

    // data_in is set one to four cycles after the victim register loads,
    // depending on the round-robin drain; it must be set after that
    function int data_in_expect(int e);
      if (wbt[e].data_in) begin
        return 1;
      end
      if (wbt[e].victim_cycle < 0) begin
        return 0;
      end
      if (now < wbt[e].victim_cycle + 2) begin
        return 0;
      end
      if (now >= wbt[e].victim_cycle + 1 + longint'(Banks)) begin
        return 1;
      end
      return -1;
    endfunction

    function bit go_expected(int unsigned tag);
      if (tag >= Trackers) begin
        return 1'b0;
      end
      return trk[tag].valid && trk[tag].sent && !trk[tag].local_line && !trk[tag].go;
    endfunction

    function bit data_expected(int unsigned tag);
      if (tag >= Trackers) begin
        return 1'b0;
      end
      return trk[tag].valid && trk[tag].sent && !trk[tag].local_line && !trk[tag].data &&
          !trk[tag].err;
    endfunction

    function bit wback_expected(int unsigned idx);
      return wbt[idx].valid && wbt[idx].sent && (wbt[idx].kind != EvictHbm);
    endfunction

    // -------------------------------------------------------------------
    // reset

    task do_reset(int unsigned cycles);
      vif.rst_ni = 1'b0;
      drive_idle();
      for (int t = 0; t < Trackers; t++) begin
        trk[t] = new();
      end
      for (int e = 0; e < TableEntries; e++) begin
        wbt[e] = new();
      end
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < MaxWays; w++) begin
          ways[b][w] = new();
        end
        for (int s = 0; s < Stages; s++) begin
          pipe[b][s] = null;
        end
        script[b].delete();
        spare_missing[b] = 0;
        wbt_spare_missing[b] = 0;
      end
      rsp_queue.delete();
      fdat_queue.delete();
      hbm_data_queue.delete();
      hbm_done_queue.delete();
      snoop_reads.delete();
      snoop_check = null;
      expect_err_go = 0;
      expect_err_data = 0;
      expect_err_wback = 0;
      req_prev_valid = 0;
      req_prev_taken = 0;
      hbm_prev_valid = 0;
      hbm_prev_taken = 0;
      req_ready_prev = '0;
      hbm_ready_prev = '0;
      trk_free_prev = 0;
      wbt_free_prev = 0;
      fill_ready_prev = '0;
      trk_blk_busy_next = 0;
      wbt_blk_busy_next = 0;
      repeat (cycles) @(posedge vif.clk_i);
      #1;
      vif.rst_ni = 1'b1;
    endtask

    function void drive_idle();
      for (int b = 0; b < Banks; b++) begin
        vif.trk_search[b] = '0;
        vif.trk_update[b] = '0;
        vif.wbt_search[b] = '0;
        vif.wbt_update[b] = '0;
        vif.victim[b] = '0;
        vif.fbuf_rd[b] = '0;
      end
      vif.fill_take = '0;
      vif.snp_rd_valid = 1'b0;
      vif.snp_rd_idx = '0;
      vif.trk_req_ready = 1'b0;
      vif.wbt_req_ready = 1'b0;
      vif.rsp_valid = 1'b0;
      vif.rsp = '0;
      vif.fdat_valid = 1'b0;
      vif.fdat = '0;
      vif.wback_valid = 1'b0;
      vif.wback_idx = '0;
      vif.hbm_rd_ready = 1'b0;
      vif.hbm_rdata_valid = 1'b0;
      vif.hbm_rdata = '0;
      vif.hbm_wr_ready = 1'b0;
      vif.hbm_wr_done_valid = 1'b0;
      vif.hbm_wr_done = '0;
      vif.blk_region = '0;
    endfunction

    // -------------------------------------------------------------------
    // phase A: registered outputs of the units

    function void observe();
      logic [Banks-1:0] offer_banks;
      logic [Trackers-1:0] spare_seen;
      logic [TableEntries-1:0] wbt_spare_seen;

      // error flags are registered one cycle after the message
      if (vif.err_go !== expect_err_go) begin
        fail($sformatf("err_go_o %b, expected %b", vif.err_go, expect_err_go));
      end
      if (vif.err_data !== expect_err_data) begin
        fail($sformatf("err_data_o %b, expected %b", vif.err_data, expect_err_data));
      end
      if (vif.err_wback !== expect_err_wback) begin
        fail($sformatf("err_wback_o %b, expected %b", vif.err_wback, expect_err_wback));
      end

      // snoop data read last cycle
      if (snoop_check != null) begin
        if (vif.snp_rd_data !== snoop_check.expect_data) begin
          fail($sformatf("snoop read of entry %0d returned wrong data", snoop_check.idx));
        end
        snoop_check = null;
      end

      // fill buffer data reaches S4 one cycle after the S3 read
      for (int b = 0; b < Banks; b++) begin
        trk_op op = pipe[b][3];
        if (op != null && op.kind == OpFill && !op.fill_err) begin
          if (vif.fbuf_rdata !== op.fill_expect) begin
            fail($sformatf("fill buffer data of tracker %0d wrong", op.fill_idx));
          end
        end
      end

      // an emptied request register is refilled at once when a tracker was ready
      if ((!req_prev_valid || req_prev_taken) && req_ready_prev != '0 && !vif.trk_req_valid) begin
        fail("REQ idle while a tracker was ready to issue");
      end
      if ((!hbm_prev_valid || hbm_prev_taken) && hbm_ready_prev != '0 && !vif.hbm_rd_valid) begin
        fail("hbm read idle while a tracker was ready to issue");
      end

      // request picked last cycle
      if (vif.trk_req_valid && (!req_prev_valid || req_prev_taken)) begin
        int t = int'(vif.trk_req.tag);
        if (!req_ready_prev[t]) begin
          fail($sformatf("REQ for tracker %0d that was not ready to issue", t));
        end else begin
          trk[t].issued = 1'b1;
          note_pick(req_ready_prev, t, 0);
        end
      end
      if (vif.trk_req_valid) begin
        int t = int'(vif.trk_req.tag);
        if (vif.trk_req.addr !== trk[t].line ||
            vif.trk_req.op !== (trk[t].rd_own ? ReqRdOwn : ReqRdShared)) begin
          fail($sformatf(
               "REQ op %0d for tracker %0d line %h, expected %s line %h",
               vif.trk_req.op,
               t,
               vif.trk_req.addr,
               trk[t].rd_own ? "RdOwn" : "RdShared",
               trk[t].line
               ));
        end
        for (int e = 0; e < TableEntries; e++) begin
          if (wbt[e].valid && wbt[e].line == trk[t].line) begin
            fail($sformatf("REQ for line %h while its table entry %0d is pending", trk[t].line, e));
          end
        end
      end
      if (vif.hbm_rd_valid && (!hbm_prev_valid || hbm_prev_taken)) begin
        int t = int'(vif.hbm_rd.id);
        if (!hbm_ready_prev[t]) begin
          fail($sformatf("hbm read for tracker %0d that was not ready to issue", t));
        end else begin
          trk[t].issued = 1'b1;
          note_pick(hbm_ready_prev, t, 0);
        end
      end
      if (vif.hbm_rd_valid) begin
        int t = int'(vif.hbm_rd.id);
        if (vif.hbm_rd.line !== trk[t].line) begin
          fail($sformatf(
               "hbm read line %h for tracker %0d, expected %h", vif.hbm_rd.line, t, trk[t].line));
        end
        for (int e = 0; e < TableEntries; e++) begin
          if (wbt[e].valid && wbt[e].line == trk[t].line) begin
            fail($sformatf(
                 "hbm read of line %h while its table entry %0d is pending", trk[t].line, e));
          end
        end
      end

      // fill offer, at most one across banks
      offer_banks = '0;
      for (int b = 0; b < Banks; b++) begin
        offer_banks[b] = vif.fill_offer[b].valid;
      end
      if (fill_ready_prev != '0 && offer_banks == '0) begin
        fail("no fill offered while a tracker was ready to fill");
      end
      if (!$onehot0(offer_banks)) begin
        fail($sformatf("fill offered to banks %b in one cycle", offer_banks));
      end
      for (int b = 0; b < Banks; b++) begin
        if (vif.fill_offer[b].valid) begin
          int t = int'(vif.fill_offer[b].idx);
          if (!fill_ready_prev[t]) begin
            fail($sformatf("fill offer of tracker %0d that was not ready", t));
          end else if (vif.fill_offer[b].line !== trk[t].line ||
                       vif.fill_offer[b].way !== trk[t].way ||
                       line_bank(
                  trk[t].line
              ) != bank_t'(b)) begin
            fail($sformatf("fill offer of tracker %0d to bank %0d has wrong line or way", t, b));
          end
          note_pick(fill_ready_prev, t, 1);
        end
      end

      // spares must be free trackers and entries, one bank each
      spare_seen = '0;
      wbt_spare_seen = '0;
      for (int b = 0; b < Banks; b++) begin
        if (vif.trk_spare[b].valid) begin
          int t = int'(vif.trk_spare[b].idx);
          if (trk[t].valid || spare_seen[t]) begin
            fail($sformatf("tracker spare %0d of bank %0d is in use", t, b));
          end
          spare_seen[t] = 1'b1;
        end
        if (vif.wbt_spare[b].valid) begin
          int e = int'(vif.wbt_spare[b].idx);
          if (wbt[e].valid || wbt_spare_seen[e]) begin
            fail($sformatf("table spare %0d of bank %0d is in use", e, b));
          end
          wbt_spare_seen[e] = 1'b1;
        end
      end
      // a bank without a spare is served within one round of the banks,
      // counting only cycles in which the pool had something to give
      for (int b = 0; b < Banks; b++) begin
        if (vif.trk_spare[b].valid) begin
          spare_missing[b] = 0;
        end else if (trk_free_prev) begin
          spare_missing[b]++;
        end
        if (vif.wbt_spare[b].valid) begin
          wbt_spare_missing[b] = 0;
        end else if (wbt_free_prev) begin
          wbt_spare_missing[b]++;
        end
        if (spare_missing[b] > Banks) begin
          fail($sformatf("bank %0d has no tracker spare while trackers are free", b));
        end
        if (wbt_spare_missing[b] > Banks) begin
          fail($sformatf("bank %0d has no table spare while entries are free", b));
        end
      end
      trk_free_prev = trk_count() + $countones(spare_seen) < Trackers;
      wbt_free_prev = wbt_count() + $countones(wbt_spare_seen) < TableEntries;

      if (int'(vif.trk_busy_count) != trk_count()) begin
        fail($sformatf("tracker busy count %0d, expected %0d", vif.trk_busy_count, trk_count()));
      end
      if (int'(vif.wbt_busy_count) != wbt_count()) begin
        fail($sformatf("table busy count %0d, expected %0d", vif.wbt_busy_count, wbt_count()));
      end
      if (trk_count() > int'(max_trk_busy)) begin
        max_trk_busy = trk_count();
      end
      if (wbt_count() > int'(max_wbt_busy)) begin
        max_wbt_busy = wbt_count();
      end
    endfunction

    // round-robin fairness: a ready tracker is passed over fewer times than
    // there are trackers
    function void note_pick(logic [Trackers-1:0] ready, int picked, bit fill);
      for (int t = 0; t < Trackers; t++) begin
        if (t == picked) begin
          if (fill) begin
            trk[t].offers_missed = 0;
          end else begin
            trk[t].passed_over = 0;
          end
        end else if (ready[t]) begin
          if (fill) begin
            trk[t].offers_missed++;
            if (trk[t].offers_missed > Trackers) begin
              fail($sformatf("tracker %0d passed over by %0d fill offers", t, Trackers));
            end
          end else begin
            trk[t].passed_over++;
            if (trk[t].passed_over > Trackers) begin
              fail($sformatf("tracker %0d passed over by %0d requests", t, Trackers));
            end
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------
    // phase B: home, hbm and snoop engine inputs

    function trk_msg pop_due(ref trk_msg messages[$]);
      for (int i = 0; i < messages.size(); i++) begin
        if (messages[i].due <= now) begin
          trk_msg msg = messages[i];
          messages.delete(i);
          return msg;
        end
      end
      return null;
    endfunction

    function void drive_link();
      trk_msg msg;
      retiring = '0;
      next_err_go = 0;
      next_err_data = 0;
      next_err_wback = 0;
      vif.rsp_valid = 1'b0;
      vif.rsp = '0;
      vif.wback_valid = 1'b0;
      vif.wback_idx = '0;
      vif.fdat_valid = 1'b0;
      vif.fdat = '0;
      vif.hbm_wr_done_valid = 1'b0;
      vif.hbm_wr_done = '0;

      // one RSP per cycle: GO, GO_ERR or WbAck
      msg = pop_due(rsp_queue);
      if (msg == null && (inject_next || rng.chance(cfg.inject_pct))) begin
        msg = unexpected_rsp();
      end
      if (msg != null && msg.kind == MsgGo) begin
        vif.rsp_valid = 1'b1;
        vif.rsp = '{
            op: msg.go_err ? RspGoErr : RspGo,
            grant: msg.grant,
            err: 1'b0,
            tag: trk_idx_t'(msg.idx)
        };
        next_err_go = !go_expected(msg.idx);
      end else if (msg != null && msg.kind == MsgWback) begin
        vif.wback_valid = 1'b1;
        vif.wback_idx   = wbt_idx_t'(msg.idx);
        if (wback_expected(msg.idx)) begin
          retiring[msg.idx] = 1'b1;
        end else begin
          next_err_wback = 1;
        end
      end

      msg = pop_due(fdat_queue);
      if (msg == null && (inject_next || rng.chance(cfg.inject_pct))) begin
        msg = unexpected_data();
      end
      if (msg != null) begin
        vif.fdat_valid = 1'b1;
        vif.fdat = '{tag: trk_idx_t'(msg.idx), data: msg.data};
        next_err_data = !data_expected(msg.idx);
      end

      // hbm read data is held until taken
      vif.hbm_rdata_valid = 1'b0;
      vif.hbm_rdata = '0;
      if (hbm_data_queue.size() > 0 && hbm_data_queue[0].due <= now) begin
        vif.hbm_rdata_valid = 1'b1;
        vif.hbm_rdata = '{
            id: trk_idx_t'(hbm_data_queue[0].idx),
            data: hbm_data_queue[0].data,
            err: hbm_data_queue[0].err
        };
      end

      msg = pop_due(hbm_done_queue);
      if (msg != null) begin
        vif.hbm_wr_done_valid = 1'b1;
        vif.hbm_wr_done = '{id: wbt_idx_t'(msg.idx), err: msg.err};
        if (wbt[msg.idx].valid && wbt[msg.idx].sent && wbt[msg.idx].kind == EvictHbm) begin
          retiring[msg.idx] = 1'b1;
        end else begin
          fail($sformatf("testbench sent an hbm write response for entry %0d", msg.idx));
        end
      end

      inject_next = 0;
      vif.trk_req_ready = rng.chance(cfg.req_ready_pct);
      vif.wbt_req_ready = cfg.hold_wbt_ready ? 1'b0 : rng.chance(cfg.wbt_ready_pct);
      vif.hbm_rd_ready = rng.chance(cfg.hbm_rd_ready_pct);
      vif.hbm_wr_ready = rng.chance(cfg.hbm_wr_ready_pct);

      // snoop engine table reads, one per cycle
      vif.snp_rd_valid = 1'b0;
      vif.snp_rd_idx = '0;
      for (int i = 0; i < snoop_reads.size(); i++) begin
        if (snoop_reads[i].earliest <= now) begin
          vif.snp_rd_valid = 1'b1;
          vif.snp_rd_idx = wbt_idx_t'(snoop_reads[i].idx);
          snoop_check = snoop_reads[i];
          if (now > snoop_reads[i].earliest + 2) begin
            fail("testbench snoop read later than three cycles after the snoop result");
          end
          snoop_reads.delete(i);
          break;
        end
      end

      // flip drain region: a line in use now and then
      vif.blk_region = region_addr_t'(rng.next());
      if (rng.chance(50)) begin
        int b = rng.below(Banks);
        if (hot[b].size() > 0) begin
          vif.blk_region = line_region_addr(hot[b][rng.below(hot[b].size())]);

          // same region index in another window, which must not match
          if (rng.chance(30)) begin
            vif.blk_region[RegionAddrWidth-1-:WindowBaseWidth] ^= window_base_t'(1 + rng.below(7));
          end
        end
      end
    endfunction

    function trk_msg unexpected_rsp();
      trk_msg msg = new();
      injected++;
      if (rng.chance(50)) begin
        msg.kind   = MsgGo;
        msg.go_err = rng.chance(30);
        msg.grant  = rng.chance(50) ? GrantE : GrantS;
        for (int tries = 0; tries < 64; tries++) begin
          msg.idx = rng.below(Trackers);
          if (!go_expected(msg.idx)) begin
            return msg;
          end
        end
      end else begin
        msg.kind = MsgWback;
        for (int tries = 0; tries < 64; tries++) begin
          msg.idx = rng.below(TableEntries);
          if (!wback_expected(msg.idx)) begin
            return msg;
          end
        end
      end
      injected--;
      return null;
    endfunction

    function trk_msg unexpected_data();
      trk_msg msg = new();
      msg.kind = MsgData;
      msg.data = rng.data();
      for (int tries = 0; tries < 64; tries++) begin
        msg.idx = rng.below(Trackers);
        if (!data_expected(msg.idx)) begin
          injected++;
          return msg;
        end
      end
      return null;
    endfunction

    // -------------------------------------------------------------------
    // phase B: banks

    function trk_op new_cluster_op(int b);
      trk_op op = new();
      int pick;
      if (hot[b].size() == 0) begin
        return null;
      end
      pick = rng.below(hot[b].size());
      op.line = hot[b][pick];
      op.kind = rng.chance(cfg.write_pct) ? OpWrite : OpRead;
      op.req = '{write: op.kind == OpWrite, idx: slot_t'(rng.next())};
      op.strb = (op.kind == OpWrite) ? rng.strb() : '0;
      return op;
    endfunction

    function trk_op new_snoop_op(int b);
      trk_op op = new();
      int candidates[$];
      for (int e = 0; e < TableEntries; e++) begin
        if (wbt[e].valid && line_bank(wbt[e].line) == bank_t'(b)) begin
          candidates.push_back(e);
        end
      end
      op.kind  = OpSnoop;
      op.snoop = snp_op_e'(rng.below(3));
      if (candidates.size() > 0 && rng.chance(80)) begin
        op.line = wbt[candidates[rng.below(candidates.size())]].line;
      end else begin
        op.line = hot[b][rng.below(hot[b].size())];
      end
      return op;
    endfunction

    function bit snoop_in_flight(int b);
      for (int s = 0; s < Stages; s++) begin
        if (pipe[b][s] != null && pipe[b][s].kind == OpSnoop) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void bank_s0(int b);
      trk_op op;
      fill_taken[b] = 0;
      if (vif.fill_offer[b].valid && rng.chance(cfg.take_pct)) begin
        op = new();
        op.kind = OpFill;
        op.fill_idx = int'(vif.fill_offer[b].idx);
        op.line = vif.fill_offer[b].line;
        fill_taken[b] = 1;
      end else if (script[b].size() > 0) begin
        if (script[b][0] != null) begin
          op = script[b][0];
        end
        void'(script[b].pop_front());
      end else if (generate_ops && !snoop_in_flight(b) && rng.chance(cfg.snoop_pct)) begin
        op = new_snoop_op(b);
      end else if (generate_ops && rng.chance(cfg.op_pct)) begin
        op = new_cluster_op(b);
      end
      pipe[b][0] = op;
    endfunction

    function int find_way(int b, line_t line);
      for (int w = 0; w < int'(cfg.ways); w++) begin
        if (ways[b][w].valid && ways[b][w].line == line) begin
          return w;
        end
      end
      return -1;
    endfunction

    function bit eviction_behind(int b);
      return (pipe[b][3] != null && pipe[b][3].evicts) || (pipe[b][4] != null && pipe[b][4].evicts);
    endfunction

    function int choose_victim(int b, trk_op op);
      int candidates[$];
      for (int w = 0; w < int'(cfg.ways); w++) begin
        if (!ways[b][w].valid) begin
          return w;
        end
      end
      if (op.has_preference) begin
        int w = find_way(b, op.prefer_victim);
        if (w >= 0 && ways[b][w].state != StP) begin
          return w;
        end
      end
      for (int w = 0; w < int'(cfg.ways); w++) begin
        if (ways[b][w].state != StP) begin
          candidates.push_back(w);
        end
      end
      if (candidates.size() == 0) begin
        return -1;
      end
      return candidates[rng.below(candidates.size())];
    endfunction

    // S2: both searches, the decision and the update commands
    function void bank_s2(int b);
      trk_op op = pipe[b][2];
      int t;
      int e;
      trk_cmd[b] = '0;
      wbt_cmd[b] = '0;
      trk_expect_valid[b] = 0;
      wbt_expect_valid[b] = 0;
      vif.trk_search[b] = '0;
      vif.wbt_search[b] = '0;
      if (op == null) begin
        return;
      end
      vif.trk_search[b] = '{valid: 1'b1, line: op.line};
      vif.wbt_search[b] = '{valid: 1'b1, line: op.line};
      t = trk_lookup(op.line);
      e = wbt_lookup(op.line);
      trk_expect[b] = trk_view(t);
      trk_expect_valid[b] = 1;
      wbt_expect_idx[b] = e;
      wbt_expect_valid[b] = 1;

      case (op.kind)
        OpFill:  decide_fill(b, op, t);
        OpSnoop: decide_snoop(b, op, e);
        default: decide_cluster(b, op, t, e);
      endcase
    endfunction

    function void decide_fill(int b, trk_op op, int t);
      int w;
      if (t != int'(op.fill_idx)) begin
        fail($sformatf("fill of tracker %0d found tracker %0d for its line", op.fill_idx, t));
        return;
      end
      w = find_way(b, trk[t].line);
      op.fbuf_read = 1;
      op.fill_err = trk[t].err;
      op.fill_expect = trk[t].fill_data;
      fills++;
      if (trk[t].err) begin
        trk_cmd[b] = '{cmd: TrkFillRetire, idx: trk_idx_t'(t), default: '0};
        ways[b][w].valid = 0;
        ways[b][w].state = StI;
      end else if (trk[t].grant == GrantS && trk[t].mask != '0) begin
        trk_cmd[b] = '{cmd: TrkFillReown, idx: trk_idx_t'(t), default: '0};
        reowns++;
      end else begin
        trk_cmd[b] = '{cmd: TrkFillRetire, idx: trk_idx_t'(t), default: '0};
        ways[b][w].state = (trk[t].mask != '0) ? StM : ((trk[t].grant == GrantE) ? StE : StS);
        ways[b][w].data = rng.data();
      end
    endfunction

    function void decide_snoop(int b, trk_op op, int e);
      int data_in;
      if (e < 0 || wbt[e].kind != EvictDirty) begin
        return;
      end
      data_in = data_in_expect(e);
      if (data_in < 0) begin
        data_in = int'(vif.wbt_match[b].data_in);
      end
      if (data_in == 0 || wbt[e].snooped) begin
        return;
      end
      if (op.snoop != SnpProbe) begin
        wbt_cmd[b].mark_snooped = 1'b1;
        wbt_cmd[b].snoop_idx = wbt_idx_t'(e);
        snoop_marks++;
      end
      op.snoop_read = 1;
      op.snoop_idx = e;
      op.snoop_expect = wbt[e].data;
    endfunction

    function void decide_cluster(int b, trk_op op, int t, int e);
      int w;
      int victim;
      bit needs_entry;
      evict_kind_e kind;

      // join the tracker of the line
      if (t >= 0) begin
        if (trk[t].list.size() == ListDepth) begin
          rejects_full_list++;
          return;
        end
        trk_cmd[b] = '{
            cmd: TrkAppend,
            idx: trk_idx_t'(t),
            req: op.req,
            strb: op.strb,
            default: '0
        };
        appends++;
        return;
      end

      // hits
      w = find_way(b, op.line);
      if (w >= 0) begin
        if (e >= 0) begin
          fail($sformatf("line %h cached while table entry %0d holds it", op.line, e));
        end
        if (op.kind == OpRead) begin
          return;
        end
        if (ways[b][w].state != StS) begin
          ways[b][w].state = StM;
          ways[b][w].data  = rng.data();
          return;
        end
        if (!vif.trk_spare[b].valid) begin
          rejects_no_tracker++;
          return;
        end
        trk_cmd[b] = '{
            cmd: TrkAlloc,
            idx: vif.trk_spare[b].idx,
            line: op.line,
            way: way_t'(w),
            rd_own: 1'b1,
            local_line: ways[b][w].local_line,
            req: op.req,
            strb: op.strb,
            default: '0
        };
        ways[b][w].state = StP;
        allocs++;
        return;
      end

      // miss, possibly in the cycle its line's entry retires
      for (int i = 0; i < TableEntries; i++) begin
        if (retiring[i] && wbt[i].line == op.line) begin
          same_cycle_misses++;
        end
      end
      if (!vif.trk_spare[b].valid) begin
        rejects_no_tracker++;
        return;
      end
      victim = choose_victim(b, op);
      if (victim < 0) begin
        rejects_no_tracker++;
        return;
      end
      needs_entry = ways[b][victim].valid &&
          !(ways[b][victim].local_line && ways[b][victim].state != StM);
      kind = ways[b][victim].local_line ? EvictHbm :
          ((ways[b][victim].state == StM) ? EvictDirty : EvictClean);
      if (needs_entry) begin
        if (!vif.wbt_spare[b].valid) begin
          rejects_no_entry++;
          return;
        end
        if (kind != EvictClean && (vif.victim_busy[b] || eviction_behind(b))) begin
          rejects_no_entry++;
          return;
        end
      end

      trk_cmd[b] = '{
          cmd: TrkAlloc,
          idx: vif.trk_spare[b].idx,
          line: op.line,
          way: way_t'(victim),
          rd_own: op.kind == OpWrite,
          local_line: is_local(b, op.line),
          wait_valid: e >= 0,
          wait_idx: wbt_idx_t'((e >= 0) ? e : 0),
          req: op.req,
          strb: op.strb
      };
      allocs++;
      if (e >= 0) begin
        waits++;
      end
      if (needs_entry) begin
        wbt_cmd[b].alloc = 1'b1;
        wbt_cmd[b].idx   = vif.wbt_spare[b].idx;
        wbt_cmd[b].line  = ways[b][victim].line;
        wbt_cmd[b].kind  = kind;
        if (kind != EvictClean) begin
          op.evicts = 1;
          op.victim_idx = int'(vif.wbt_spare[b].idx);
          op.victim_data = ways[b][victim].data;
        end
        evictions++;
      end
      ways[b][victim].valid = 1;
      ways[b][victim].line = op.line;
      ways[b][victim].state = StP;
      ways[b][victim].local_line = is_local(b, op.line);
    endfunction

    function void bank_s3_s4(int b);
      trk_op op3 = pipe[b][3];
      trk_op op4 = pipe[b][4];
      vif.fbuf_rd[b] = '0;
      vif.victim[b]  = '0;
      if (op3 != null && op3.fbuf_read) begin
        vif.fbuf_rd[b] = '{valid: 1'b1, idx: trk_idx_t'(op3.fill_idx)};
      end
      if (op4 != null && op4.evicts) begin
        vif.victim[b] = '{valid: 1'b1, idx: wbt_idx_t'(op4.victim_idx), data: op4.victim_data};
      end
      if (op4 != null && op4.snoop_read) begin
        trk_snoop_read read = new();
        read.earliest = now + 1;
        read.idx = op4.snoop_idx;
        read.expect_data = op4.snoop_expect;
        snoop_reads.push_back(read);
      end
    endfunction

    // -------------------------------------------------------------------
    // phase C: combinational outputs and handshakes

    function void check_outputs();
      bit trk_busy;
      bit wbt_busy;
      for (int b = 0; b < Banks; b++) begin
        if (trk_expect_valid[b] && vif.trk_match[b] !== trk_expect[b]) begin
          fail($sformatf(
               "bank %0d tracker match %p, expected %p", b, vif.trk_match[b], trk_expect[b]));
        end
        if (wbt_expect_valid[b]) begin
          int e = wbt_expect_idx[b];
          wbt_match_t got = vif.wbt_match[b];
          if (e < 0) begin
            if (got !== '0) begin
              fail($sformatf("bank %0d table match %p, expected none", b, got));
            end
          end else begin
            int data_in = data_in_expect(e);
            if (!got.hit || int'(got.idx) != e || got.kind !== wbt[e].kind ||
                got.snooped !== wbt[e].snooped ||
                (data_in >= 0 && got.data_in !== data_in[0])) begin
              fail($sformatf("bank %0d table match %p, expected entry %0d", b, got, e));
            end
            if (got.data_in === 1'b1) begin
              wbt[e].data_in = 1'b1;
            end
          end
        end
        if (!vif.trk_search[b].valid && vif.trk_match[b] !== '0) begin
          fail($sformatf("bank %0d tracker match without a search", b));
        end
      end
      if (vif.wbt_retire !== retiring) begin
        fail($sformatf("retire mask %h, expected %h", vif.wbt_retire, retiring));
      end
      if (vif.hbm_rdata_ready !== !vif.fdat_valid) begin
        fail("hbm read data not held off exactly when fill data arrives");
      end
      if (vif.trk_blk_busy !== trk_blk_busy_next || vif.wbt_blk_busy !== wbt_blk_busy_next) begin
        fail($sformatf(
             "region busy %b %b, expected %b %b",
             vif.trk_blk_busy,
             vif.wbt_blk_busy,
             trk_blk_busy_next,
             wbt_blk_busy_next
             ));
      end

      // the busy flags are registered, so this cycle's state shows in the next
      trk_busy = 0;
      wbt_busy = 0;
      for (int t = 0; t < Trackers; t++) begin
        trk_busy |= trk[t].valid && line_region_addr(trk[t].line) == vif.blk_region;
      end
      for (int e = 0; e < TableEntries; e++) begin
        wbt_busy |= wbt[e].valid && line_region_addr(wbt[e].line) == vif.blk_region;
      end
      trk_blk_busy_next = trk_busy;
      wbt_blk_busy_next = wbt_busy;
    endfunction

    // phase D: the reference model takes the cycle's events

    function void schedule(ref trk_msg messages[$], trk_msg msg);
      int i;
      for (i = 0; i < messages.size(); i++) begin
        if (messages[i].due > msg.due) begin
          break;
        end
      end
      messages.insert(i, msg);
    endfunction

    function void home_takes_request(int t, bit rd_own);
      trk_msg go = new();
      go.kind = MsgGo;
      go.idx = t;
      go.go_err = rng.chance(cfg.go_err_pct);
      go.grant = (rd_own || !rng.chance(cfg.grant_s_pct)) ? GrantE : GrantS;
      go.due = cfg.hold_go ? Never : now + longint'(rng.between(cfg.go_min, cfg.go_max));
      schedule(rsp_queue, go);
      if (!go.go_err) begin
        trk_msg data = new();
        data.kind = MsgData;
        data.idx  = t;
        data.data = rng.data();
        data.due  = cfg.hold_go ? Never : now + longint'(rng.between(cfg.data_min, cfg.data_max));
        schedule(fdat_queue, data);
      end else begin
        go_errs++;
      end
    endfunction

    function void release_holds();
      foreach (rsp_queue[i]) begin
        if (rsp_queue[i].due == Never) begin
          rsp_queue[i].due = now + longint'(rng.between(1, 30));
        end
      end
      foreach (fdat_queue[i]) begin
        if (fdat_queue[i].due == Never) begin
          fdat_queue[i].due = now + longint'(rng.between(1, 30));
        end
      end
      resort(rsp_queue);
      resort(fdat_queue);
    endfunction

    function void resort(ref trk_msg messages[$]);
      trk_msg items[$];
      items = messages;
      messages.delete();
      foreach (items[i]) begin
        schedule(messages, items[i]);
      end
    endfunction

    function void update_model();
      // snapshots of what the units may pick next cycle
      for (int t = 0; t < Trackers; t++) begin
        req_ready_prev[t] = trk[t].valid && !trk[t].issued && !trk[t].wait_valid &&
            !trk[t].local_line;
        hbm_ready_prev[t] = trk[t].valid && !trk[t].issued && !trk[t].wait_valid &&
            trk[t].local_line;
        fill_ready_prev[t] = trk[t].valid && trk[t].go && (trk[t].data || trk[t].err) &&
            !trk[t].fill_busy;
      end
      for (int b = 0; b < Banks; b++) begin
        if (vif.fill_offer[b].valid && fill_taken[b]) begin
          fill_ready_prev[vif.fill_offer[b].idx] = 1'b0;
        end
      end

      // link requests
      req_prev_valid = vif.trk_req_valid;
      req_prev_taken = vif.trk_req_valid && vif.trk_req_ready;
      if (req_prev_taken) begin
        int t = int'(vif.trk_req.tag);
        trk[t].sent = 1'b1;
        home_takes_request(t, vif.trk_req.op == ReqRdOwn);
      end
      hbm_prev_valid = vif.hbm_rd_valid;
      hbm_prev_taken = vif.hbm_rd_valid && vif.hbm_rd_ready;
      if (hbm_prev_taken) begin
        trk_msg msg = new();
        int t = int'(vif.hbm_rd.id);
        trk[t].sent = 1'b1;
        msg.kind = MsgHbmData;
        msg.idx = t;
        msg.data = rng.data();
        msg.err = rng.chance(cfg.hbm_err_pct);
        msg.due = now + longint'(rng.between(cfg.hbm_min, cfg.hbm_max));
        schedule(hbm_data_queue, msg);
      end
      if (vif.wbt_req_valid && vif.wbt_req_ready) begin
        take_eviction();
      end
      if (vif.hbm_wr_valid && vif.hbm_wr_ready) begin
        take_hbm_write();
      end

      // responses into trackers
      if (vif.rsp_valid && !next_err_go) begin
        int t = int'(vif.rsp.tag);
        trk[t].go = 1'b1;
        trk[t].grant = vif.rsp.grant;
        trk[t].err = vif.rsp.op == RspGoErr;
        if (!trk[t].data && vif.rsp.op == RspGo) begin
          go_first++;
        end
      end
      if (vif.fdat_valid && !next_err_data) begin
        int t = int'(vif.fdat.tag);
        if (!trk[t].go) begin
          data_first++;
        end
        trk[t].data = 1'b1;
        trk[t].fill_data = vif.fdat.data;
      end
      if (vif.hbm_rdata_valid && vif.hbm_rdata_ready) begin
        int t = int'(vif.hbm_rdata.id);
        void'(hbm_data_queue.pop_front());
        if (!(trk[t].valid && trk[t].sent && trk[t].local_line && !trk[t].go)) begin
          fail($sformatf("testbench hbm data for tracker %0d not expected", t));
        end
        trk[t].go = 1'b1;
        trk[t].data = 1'b1;
        trk[t].grant = GrantE;
        trk[t].err = vif.hbm_rdata.err;
        trk[t].fill_data = vif.hbm_rdata.data;
      end

      // waits end with the entry
      for (int t = 0; t < Trackers; t++) begin
        if (trk[t].wait_valid && retiring[trk[t].wait_idx]) begin
          trk[t].wait_valid = 1'b0;
          wait_releases++;
        end
      end

      // bank commands
      for (int b = 0; b < Banks; b++) begin
        apply_trk_command(b);
        apply_wbt_command(b);
        if (vif.fill_offer[b].valid && fill_taken[b]) begin
          trk[vif.fill_offer[b].idx].fill_busy = 1'b1;
        end
        if (vif.victim[b].valid) begin
          wbt[vif.victim[b].idx].victim_cycle = now;
        end
      end

      // retirements
      for (int e = 0; e < TableEntries; e++) begin
        if (retiring[e]) begin
          wbt[e] = new();
        end
      end

      expect_err_go = next_err_go;
      expect_err_data = next_err_data;
      expect_err_wback = next_err_wback;
    endfunction

    function void apply_trk_command(int b);
      trk_update_t cmd = trk_cmd[b];
      int t = int'(cmd.idx);
      case (cmd.cmd)
        TrkAlloc: begin
          trk[t] = new();
          trk[t].valid = 1'b1;
          trk[t].line = cmd.line;
          trk[t].way = cmd.way;
          trk[t].rd_own = cmd.rd_own;
          trk[t].local_line = cmd.local_line;
          trk[t].wait_valid = cmd.wait_valid && !retiring[cmd.wait_idx];
          trk[t].wait_idx = int'(cmd.wait_idx);
          trk[t].list.push_back(cmd.req);
          trk[t].mask  = cmd.req.write ? cmd.strb : '0;
          trk[t].grant = GrantS;
          if (cmd.wait_valid && retiring[cmd.wait_idx]) begin
            fail("testbench allocated a tracker waiting on a retiring entry");
          end
        end
        TrkAppend: begin
          trk[t].list.push_back(cmd.req);
          if (cmd.req.write) begin
            trk[t].mask |= cmd.strb;
            if (!trk[t].issued) begin
              trk[t].rd_own = 1'b1;
            end
          end
        end
        TrkFillRetire: begin
          trk[t] = new();
        end
        TrkFillReown: begin
          trk[t].rd_own = 1'b1;
          trk[t].issued = 1'b0;
          trk[t].sent = 1'b0;
          trk[t].go = 1'b0;
          trk[t].data = 1'b0;
          trk[t].fill_busy = 1'b0;
        end
        default: ;
      endcase
    endfunction

    function void apply_wbt_command(int b);
      wbt_update_t cmd = wbt_cmd[b];
      if (cmd.alloc) begin
        int e = int'(cmd.idx);
        wbt[e] = new();
        wbt[e].valid = 1'b1;
        wbt[e].line = cmd.line;
        wbt[e].kind = cmd.kind;
        wbt[e].victim_cycle = -1;
        wbt[e].hold = cfg.hold_wback || (hold_line_valid && cmd.line == hold_line);
        for (int s = 0; s < Stages; s++) begin
          if (pipe[b][s] != null && pipe[b][s].evicts && pipe[b][s].victim_idx == e) begin
            wbt[e].data = pipe[b][s].victim_data;
          end
        end
      end
      if (cmd.mark_snooped) begin
        wbt[cmd.snoop_idx].snooped = 1'b1;
      end
    endfunction

    function void take_eviction();
      int e = int'(vif.wbt_req.tag);
      trk_msg ack;
      if (!wbt[e].valid || wbt[e].sent) begin
        fail($sformatf("eviction for entry %0d that is not waiting to issue", e));
        return;
      end
      if (vif.wbt_req.addr !== wbt[e].line) begin
        fail($sformatf(
             "eviction of entry %0d has line %h, expected %h", e, vif.wbt_req.addr, wbt[e].line));
      end
      if (wbt[e].kind == EvictDirty) begin
        if (vif.wbt_req.op !== ReqDirtyEvict) begin
          fail($sformatf("entry %0d is dirty but sent op %0d", e, vif.wbt_req.op));
        end
        if (vif.wbt_edat.tag !== vif.wbt_req.tag || vif.wbt_edat.data !== wbt[e].data) begin
          fail($sformatf("DirtyEvict of entry %0d carries wrong data", e));
        end
      end else if (wbt[e].kind == EvictClean) begin
        if (vif.wbt_req.op !== ReqCleanEvict) begin
          fail($sformatf("entry %0d is clean but sent op %0d", e, vif.wbt_req.op));
        end
      end else begin
        fail($sformatf("hbm entry %0d sent on REQ", e));
      end
      wbt[e].sent = 1'b1;
      wbt_sent++;
      ack = new();
      ack.kind = MsgWback;
      ack.idx = e;
      ack.due = wbt[e].hold ? Never : now + longint'(rng.between(cfg.wback_min, cfg.wback_max));
      schedule(rsp_queue, ack);
    endfunction

    function void take_hbm_write();
      int e = int'(vif.hbm_wr.id);
      trk_msg done;
      if (!wbt[e].valid || wbt[e].sent || wbt[e].kind != EvictHbm) begin
        fail($sformatf("hbm write for entry %0d that is not waiting to issue", e));
        return;
      end
      if (vif.hbm_wr.line !== wbt[e].line || vif.hbm_wr.data !== wbt[e].data) begin
        fail($sformatf("hbm write of entry %0d has wrong line or data", e));
      end
      wbt[e].sent = 1'b1;
      wbt_sent++;
      done = new();
      done.kind = MsgHbmDone;
      done.idx = e;
      done.err = rng.chance(cfg.hbm_err_pct);
      done.due = wbt[e].hold ? Never : now + longint'(rng.between(cfg.hbm_min, cfg.hbm_max));
      schedule(hbm_done_queue, done);
    endfunction

    // -------------------------------------------------------------------
    // one clock cycle

    task step();
      @(posedge vif.clk_i);
      #1;
      now++;
      observe();
      for (int b = 0; b < Banks; b++) begin
        for (int s = Stages - 1; s > 0; s--) begin
          pipe[b][s] = pipe[b][s-1];
        end
        pipe[b][0] = null;
      end
      drive_link();
      for (int b = 0; b < Banks; b++) begin
        bank_s0(b);
        vif.fill_take[b] = fill_taken[b];
        bank_s3_s4(b);
      end
      for (int b = 0; b < Banks; b++) begin
        vif.trk_search[b] = '0;
        vif.wbt_search[b] = '0;
        if (pipe[b][2] != null) begin
          vif.trk_search[b] = '{valid: 1'b1, line: pipe[b][2].line};
          vif.wbt_search[b] = '{valid: 1'b1, line: pipe[b][2].line};
        end
      end
      #1;
      for (int b = 0; b < Banks; b++) begin
        bank_s2(b);
        vif.trk_update[b] = trk_cmd[b];
        vif.wbt_update[b] = wbt_cmd[b];
      end
      #1;
      check_outputs();
      update_model();
    endtask

    task run_cycles(int unsigned cycles);
      repeat (cycles) step();
    endtask

    function bit idle();
      if (trk_count() != 0 || wbt_count() != 0) begin
        return 0;
      end
      for (int b = 0; b < Banks; b++) begin
        if (script[b].size() != 0) begin
          return 0;
        end
        for (int s = 0; s < Stages; s++) begin
          if (pipe[b][s] != null) begin
            return 0;
          end
        end
      end
      return rsp_queue.size() == 0 && fdat_queue.size() == 0 && hbm_data_queue.size() == 0 &&
          hbm_done_queue.size() == 0 && snoop_reads.size() == 0;
    endfunction

    task drain(int unsigned limit);
      int unsigned cycles = 0;
      generate_ops = 0;
      cfg.hold_go = 0;
      cfg.hold_wback = 0;
      cfg.hold_wbt_ready = 0;
      cfg.inject_pct = 0;
      for (int e = 0; e < TableEntries; e++) begin
        wbt[e].hold = 0;
      end
      release_holds();
      while (!idle() && cycles < limit) begin
        step();
        cycles++;
      end
      if (!idle()) begin
        fail($sformatf(
             "not idle %0d cycles after traffic stopped: %0d trackers, %0d entries",
             limit,
             trk_count(),
             wbt_count()
             ));
      end
      run_cycles(8);
      for (int b = 0; b < Banks; b++) begin
        if (!vif.trk_spare[b].valid || !vif.wbt_spare[b].valid) begin
          fail($sformatf("bank %0d has no spare when idle", b));
        end
      end
    endtask

    // -------------------------------------------------------------------
    // tests

    task run();
      vif.rst_ni = 1'b0;
      drive_idle();
      make_hot_lines();
      do_reset(5);
      case (name)
        "random": test_random();
        "reset": test_reset();
        "dr5": test_dr5();
        "full": test_full();
        "order": test_order();
        "evict_rate": test_evict_rate();
        default: fail($sformatf("unknown test %s", name));
      endcase
      report();
    endtask

    task test_random();
      generate_ops = 1;
      cfg.inject_pct = 2;
      cfg.ways = 4;
      run_cycles(6000);
      cfg.ways = 8;
      cfg.op_pct = 70;
      cfg.req_ready_pct = 40;
      cfg.wbt_ready_pct = 30;
      run_cycles(6000);
      cfg.ways = 16;
      cfg.hot_lines = 40;
      make_hot_lines();
      cfg.go_min = 80;
      cfg.go_max = 140;
      cfg.data_min = 80;
      cfg.data_max = 140;
      cfg.wback_min = 100;
      cfg.wback_max = 140;
      cfg.req_ready_pct = 95;
      cfg.wbt_ready_pct = 95;
      cfg.op_pct = 90;
      run_cycles(8000);
      drain(20000);
    endtask

    // reset in mid-traffic, then traffic from the first cycle after it
    task test_reset();
      generate_ops   = 1;
      cfg.inject_pct = 2;
      for (int round = 0; round < 4; round++) begin
        run_cycles(rng.between(200, 2000));
        @(posedge vif.clk_i);
        #1;
        do_reset(rng.between(1, 4));
        make_hot_lines();
        for (int b = 0; b < Banks; b++) begin
          if (vif.trk_spare[b].valid !== 1'b0 || vif.wbt_spare[b].valid !== 1'b0 ||
              vif.trk_req_valid !== 1'b0 || vif.wbt_req_valid !== 1'b0 ||
              vif.fill_offer[b].valid !== 1'b0) begin
            fail("state left over after reset");
          end
        end
        // an access and unexpected messages in the first cycle after reset
        for (int b = 0; b < Banks; b++) begin
          pipe[b][1] = new_cluster_op(b);
        end
        inject_next = 1;
      end
      run_cycles(2000);
      drain(20000);
    endtask

    // a miss meets the WbAck or hbm write response of its line's entry in
    // the cycle before, the same cycle and the cycle after
    task test_dr5();
      cfg.ways = 2;
      cfg.hot_lines = 40;
      cfg.local_pct = 50;
      make_hot_lines();
      cfg.inject_pct = 0;
      cfg.go_err_pct = 0;
      cfg.hbm_err_pct = 0;
      cfg.take_pct = 100;
      cfg.req_ready_pct = 100;
      cfg.wbt_ready_pct = 100;
      cfg.hbm_rd_ready_pct = 100;
      cfg.hbm_wr_ready_pct = 100;
      cfg.go_min = 3;
      cfg.go_max = 6;
      cfg.data_min = 3;
      cfg.data_max = 6;
      for (int round = 0; round < 48; round++) begin
        int b = round % Banks;
        int offset = (round / Banks) % 3 - 1;
        bit local_line = ((round / (3 * Banks)) % 2) != 0;
        dr5_round(b, offset, local_line);
      end
      drain(5000);
      if (same_cycle_misses < 8) begin
        fail($sformatf("only %0d misses met their entry's retirement", same_cycle_misses));
      end
    endtask

    function line_t pick_line(int b, bit local_line, line_t avoid);
      for (int tries = 0; tries < 1000; tries++) begin
        int i = rng.below(hot[b].size());
        if (hot_local[b][i] == local_line && hot[b][i] != avoid && find_way(
                b, hot[b][i]
            ) < 0 && trk_lookup(
                hot[b][i]
            ) < 0 && wbt_lookup(
                hot[b][i]
            ) < 0) begin
          return hot[b][i];
        end
      end
      fail("no free hot line");
      return '0;
    endfunction

    task wait_quiet(int b, int unsigned limit);
      int unsigned cycles = 0;
      while (cycles < limit) begin
        bit busy = script[b].size() != 0;
        for (int s = 0; s < Stages; s++) begin
          busy |= pipe[b][s] != null;
        end
        for (int t = 0; t < Trackers; t++) begin
          busy |= trk[t].valid && line_bank(trk[t].line) == bank_t'(b);
        end
        if (!busy) begin
          return;
        end
        step();
        cycles++;
      end
      fail($sformatf("bank %0d not quiet after %0d cycles", b, limit));
    endtask

    task dr5_round(int b, int offset, bit local_line);
      line_t target;
      line_t other;
      trk_op op;
      int e;
      int unsigned cycles;

      // make the target line dirty, then evict it behind a held acknowledgment
      target = pick_line(b, local_line, '0);
      op = new();
      op.kind = OpWrite;
      op.line = target;
      op.req = '{write: 1'b1, idx: slot_t'(round_slot())};
      op.strb = rng.strb();
      script[b].push_back(op);
      wait_quiet(b, 500);
      if (find_way(b, target) < 0 || ways[b][find_way(b, target)].state != StM) begin
        fail("target line did not become dirty");
        return;
      end
      hold_line = target;
      hold_line_valid = 1;
      while (find_way(
          b, target
      ) >= 0) begin
        other = pick_line(b, rng.chance(50), target);
        op = new();
        op.kind = OpRead;
        op.line = other;
        op.req = '{write: 1'b0, idx: slot_t'(round_slot())};
        op.has_preference = 1;
        op.prefer_victim = target;
        script[b].push_back(op);
        wait_quiet(b, 500);
      end
      hold_line_valid = 0;
      e = wbt_lookup(target);
      if (e < 0) begin
        fail("target line has no table entry");
        return;
      end

      // wait until the eviction has left and its acknowledgment is held
      cycles = 0;
      while (!wbt[e].sent && cycles < 500) begin
        step();
        cycles++;
      end
      if (!wbt[e].sent) begin
        fail("eviction did not issue");
        return;
      end

      // the miss enters S0 two cycles before its S2
      script[b].push_back(null);
      op = new();
      op.kind = OpRead;
      op.line = target;
      op.req = '{write: 1'b0, idx: slot_t'(round_slot())};
      script[b].push_back(op);
      release_entry(e, now + 4 - longint'(offset));
      wait_quiet(b, 1000);
    endtask

    function int unsigned round_slot();
      return rng.below(ReadSlots);
    endfunction

    // move the held acknowledgment of entry e to cycle due, ahead of others
    function void release_entry(int e, longint due);
      msg_kind_e kind = (wbt[e].kind == EvictHbm) ? MsgHbmDone : MsgWback;
      wbt[e].hold = 0;
      if (kind == MsgHbmDone) begin
        foreach (hbm_done_queue[i]) begin
          if (hbm_done_queue[i].idx == e) begin
            hbm_done_queue[i].due = due;
          end
        end
        resort(hbm_done_queue);
      end else begin
        foreach (rsp_queue[i]) begin
          if (rsp_queue[i].kind == MsgWback && rsp_queue[i].idx == e) begin
            rsp_queue[i].due = due;
          end else if (rsp_queue[i].due <= due + 1) begin
            rsp_queue[i].due = due + 2;
          end
        end
        resort(rsp_queue);
      end
    endfunction

    // every tracker busy, then a full table, then full secondary lists
    task test_full();
      int unsigned cycles;
      cfg.ways = MaxWays;
      cfg.hot_lines = 48;
      cfg.inject_pct = 0;
      cfg.go_err_pct = 0;
      cfg.hbm_err_pct = 0;
      cfg.op_pct = 90;
      cfg.snoop_pct = 0;
      make_hot_lines();

      // trackers: the home holds every answer
      cfg.hold_go   = 1;
      cfg.local_pct = 0;
      make_hot_lines();
      generate_ops = 1;
      cycles = 0;
      while (trk_count() < Trackers && cycles < 5000) begin
        step();
        cycles++;
      end
      if (trk_count() != Trackers) begin
        fail($sformatf("only %0d trackers busy", trk_count()));
      end
      run_cycles(200);
      for (int b = 0; b < Banks; b++) begin
        if (vif.trk_spare[b].valid) begin
          fail("spare offered with every tracker busy");
        end
      end
      if (rejects_no_tracker == 0) begin
        fail("no operation was turned away with every tracker busy");
      end
      drain(20000);

      // table: dirty lines are evicted and never acknowledged
      cfg.hold_go   = 0;
      cfg.hot_lines = 160;
      make_hot_lines();
      cfg.write_pct = 100;
      generate_ops  = 1;
      run_cycles(1500);
      cfg.write_pct = 30;
      cfg.hold_wback = 1;
      cycles = 0;
      while (wbt_count() < TableEntries && cycles < 10000) begin
        step();
        cycles++;
      end
      if (wbt_count() != TableEntries) begin
        fail($sformatf("only %0d table entries busy", wbt_count()));
      end
      begin
        int unsigned fills_before = fills;
        run_cycles(300);
        if (fills == fills_before) begin
          fail("fills stopped while the table was full");
        end
      end
      if (rejects_no_entry == 0) begin
        fail("no eviction was turned away with the table full");
      end
      drain(20000);

      // secondary lists: many operations on one line per bank
      cfg.hold_go  = 1;
      generate_ops = 0;
      for (int b = 0; b < Banks; b++) begin
        line_t line = pick_line(b, 0, '0);
        for (int i = 0; i < 9; i++) begin
          trk_op op = new();
          op.kind = rng.chance(50) ? OpWrite : OpRead;
          op.line = line;
          op.req  = '{write: op.kind == OpWrite, idx: slot_t'(round_slot())};
          op.strb = (op.kind == OpWrite) ? rng.strb() : '0;
          script[b].push_back(op);
        end
      end
      run_cycles(40);
      for (int b = 0; b < Banks; b++) begin
        int full_lists = 0;
        for (int t = 0; t < Trackers; t++) begin
          if (trk[t].valid && line_bank(
                  trk[t].line
              ) == bank_t'(b) && trk[t].list.size() == ListDepth) begin
            full_lists++;
          end
        end
        if (full_lists != 1) begin
          fail($sformatf("bank %0d has %0d full lists", b, full_lists));
        end
      end
      if (rejects_full_list < 4 * Banks) begin
        fail($sformatf("only %0d operations turned away by full lists", rejects_full_list));
      end
      drain(20000);
    endtask

    // GO before data, data before GO, GO_ERR, hbm errors and unexpected messages
    task test_order();
      generate_ops = 1;
      cfg.op_pct = 60;
      cfg.go_err_pct = 10;
      cfg.hbm_err_pct = 10;
      cfg.inject_pct = 15;
      cfg.go_min = 2;
      cfg.go_max = 4;
      cfg.data_min = 10;
      cfg.data_max = 20;
      run_cycles(3000);
      cfg.go_min   = 10;
      cfg.go_max   = 20;
      cfg.data_min = 2;
      cfg.data_max = 4;
      run_cycles(3000);
      cfg.go_min   = 2;
      cfg.go_max   = 12;
      cfg.data_min = 2;
      cfg.data_max = 12;
      run_cycles(3000);
      drain(20000);
      if (go_first == 0 || data_first == 0 || go_errs == 0 || injected < 100) begin
        fail($sformatf(
             "orders not covered: %0d go first, %0d data first, %0d GO_ERR, %0d unexpected",
             go_first,
             data_first,
             go_errs,
             injected
             ));
      end
    endtask

    // a full table of dirty victims, then the link opens: one eviction every
    // two cycles is the least the issue path must sustain
    task test_evict_rate();
      int unsigned cycles;
      int unsigned sent_before;
      int unsigned backlog;
      real rate;
      cfg.ways = 16;
      cfg.hot_lines = 160;
      cfg.local_pct = 0;
      cfg.inject_pct = 0;
      cfg.go_err_pct = 0;
      cfg.snoop_pct = 0;
      cfg.op_pct = 90;
      cfg.write_pct = 100;
      cfg.req_ready_pct = 100;
      make_hot_lines();
      generate_ops = 1;
      run_cycles(1500);
      cfg.hold_wbt_ready = 1;
      cycles = 0;
      while (waiting_entries() < TableEntries - 8 && cycles < 10000) begin
        step();
        cycles++;
      end
      generate_ops = 0;
      run_cycles(40);
      backlog = waiting_entries();
      if (backlog < TableEntries - 8) begin
        fail($sformatf("only %0d evictions waiting to issue", backlog));
      end
      cfg.hold_wbt_ready = 0;
      cfg.wbt_ready_pct = 100;
      sent_before = wbt_sent;
      cycles = 0;
      while (wbt_sent - sent_before < backlog && cycles < 1000) begin
        step();
        cycles++;
      end
      rate = real'(wbt_sent - sent_before) / real'(cycles);
      $display("MEASURE eviction_issue_rate %0.3f TARGET 0.500 %s", rate,
               (rate >= 0.5) ? "PASS" : "FAIL");
      if (rate < 0.5) begin
        fail($sformatf("eviction issue rate %0.3f per cycle", rate));
      end
      drain(20000);
    endtask

    function int unsigned waiting_entries();
      int unsigned count = 0;
      for (int e = 0; e < TableEntries; e++) begin
        count += wbt[e].valid && !wbt[e].sent && wbt[e].kind == EvictDirty;
      end
      return count;
    endfunction

    function void report();
      $display("trackers: %0d allocs, %0d appends, %0d fills, %0d reowns, %0d waits, %0d releases",
               allocs, appends, fills, reowns, waits, wait_releases);
      $display(
          "table: %0d evictions, %0d sent, %0d snoop marks; most busy %0d trackers, %0d entries",
          evictions, wbt_sent, snoop_marks, max_trk_busy, max_wbt_busy);
      $display("turned away: %0d no tracker, %0d no entry, %0d full list; %0d unexpected messages",
               rejects_no_tracker, rejects_no_entry, rejects_full_list, injected);
      $display(
          "orders: %0d GO first, %0d data first, %0d GO_ERR; %0d misses at their entry's retirement",
          go_first, data_first, go_errs, same_cycle_misses);
      if (allocs == 0 || fills == 0) begin
        fail("no traffic");
      end
      if (errors == 0) begin
        $display("TEST %s PASSED", name);
      end else begin
        $display("TEST %s FAILED (%0d errors)", name, errors);
      end
    endfunction

  endclass

endpackage
