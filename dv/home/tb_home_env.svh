typedef class tb_home_test;

// a line that a reset of the home or a failed memory write may have lost. Reads of it go
// unchecked until the home has settled, and it then reads as memory holds it.
class tb_home_lost;
  chc_write_rec record;
  longint settle_after;
endclass

class tb_home_env;

  tb_home_cfg cfg;
  chc_bhome_pkg::chc_bhome store;
  chc_model model;
  chc_axi_agent agent[Devices];
  chc_axi_agent host;
  chc_race_monitor race;
  tb_home_memory memory;
  tb_home_links links;
  tb_home_raw raw;
  tb_home_apb apb;
  tb_home_aim aim;
  tb_home_fallback fallback;

  virtual chc_link_if link[Devices];
  virtual chc_link_if port[Devices];
  virtual chc_axi_if axi[Devices];
  virtual chc_axi_if host_vif;
  virtual tb_home_ctl_if ctl;

  string test_name;
  tb_home_test test;
  bit started;
  bit raw_mode;
  longint traffic_start = -1;
  longint traffic_end = -1;
  int unsigned prune_period = 64;
  longint drain_limit = 300000;

  // ERR_STATUS bits that the test provokes on purpose
  logic [31:0] allowed_err_status;

  tb_home_lost lost[line_t];
  longint unsigned lost_reads_skipped;
  int unsigned device_resets;
  longint unsigned host_order_checked;

  function new(tb_home_cfg cfg, chc_bhome_pkg::chc_bhome store, virtual chc_link_if link[Devices],
               virtual chc_link_if port[Devices], virtual chc_axi_if axi[Devices],
               virtual chc_axi_if host_vif, virtual chc_hbm_if hbm, virtual tb_home_mem_if mem,
               virtual tb_home_ctl_if ctl, virtual chc_link_if raw_vif);
    this.cfg = cfg;
    this.store = store;
    this.link = link;
    this.port = port;
    this.axi = axi;
    this.host_vif = host_vif;
    this.ctl = ctl;
    model = new(store);
    model.hbm_base = cfg.hbm_base;
    foreach (agent[d]) agent[d] = new(d, axi[d], model);
    host = new(HostSource, host_vif, model);
    host.name = "host";
    host.max_reads = 48;
    host.max_writes = 48;
    race = new(axi, link, model);
    memory = new(cfg, store.mem, model, mem, hbm);
    links = new(cfg, model, port, ctl, host_vif);
    raw = new(raw_vif, model);
    links.raw = raw;
    links.memory = memory;
    fallback = tb_home_fallback::create(model);
    links.fallback = fallback;
    memory.fallback = fallback;
    apb = new(link, ctl);
    aim = new(cfg.sf_sets);
  endfunction

  function int unsigned error_count();
    return model.errors + store.error_count() + aim.errors;
  endfunction

  function string first_error();
    if (model.errors != 0) return model.first_error;
    if (store.error_count() != 0) return store.first_error;
    return "index mismatch";
  endfunction

  function void error(string msg);
    model.error($sformatf("cycle %0d: %s", model.now, msg));
  endfunction

  // clock and processes

  task start();
    if (started) return;
    started = 1;
    foreach (agent[d]) begin
      automatic int k = d;
      fork
        agent[k].run();
      join_none
    end
    fork
      host.run();
      memory.run();
      links.run();
      raw.run();
      race.run();
      tick();
      watch_resets();
    join_none
  endtask

  task tick();
    forever begin
      @(negedge ctl.clk_i);
      memory.now = model.now;
      links.now = model.now;
      raw.now = model.now;
      while (memory.failed_writes.size() != 0)
        mark_line_lost(memory.failed_writes.pop_front(), model.now + 400);
      settle_lost();
      check_reads();
      if (model.now % prune_period == 0) begin
        longint oldest = oldest_read();
        fallback.prune(oldest);
        model.prune(oldest);
      end
      model.now++;
    end
  endtask

  function void check_reads();
    skip_lost_reads();
    check_host_order();
    fallback.check_pending();
    model.check_pending();
  endfunction

  function longint oldest_read();
    longint oldest = model.now;
    foreach (agent[d]) begin
      longint t = agent[d].oldest_read();
      if (t < oldest) oldest = t;
    end
    begin
      longint t = host.oldest_read();
      if (t < oldest) oldest = t;
    end
    foreach (raw.requests[tag])
    if (raw.requests[tag].sent >= 0 && raw.requests[tag].sent < oldest)
      oldest = raw.requests[tag].sent;
    return oldest;
  endfunction

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge ctl.clk_i);
  endtask

  // resets

  task watch_resets();
    forever begin
      @(posedge ctl.clk_i);
      memory.home_down = ctl.rst_n !== 1'b1;
    end
  endtask

  // Called in the cycle before the device's reset. Reads that ended up to this cycle are checked
  // first, because a write that the reset cuts off is dropped here and its value then stays
  // legal only through the device's messages.
  function void lose_device(int d);
    bit dirty[line_t];
    check_reads();
    foreach (links.held[d][line]) if (links.held[d][line] == StM) dirty[line] = 1;
    foreach (links.dirty_left[d][line]) dirty[line] = 1;
    foreach (links.srsp_data_held[d][line]) dirty[line] = 1;
    foreach (links.evictions[d][tag])
    if (links.evictions[d][tag].op == ReqDirtyEvict) dirty[links.evictions[d][tag].line] = 1;
    drop_cut_writes(agent[d]);
    fallback.device_reset(d, dirty, model.now);
    $display("cycle %0d: reset of device %0d with %0d lines held dirty", model.now, d, dirty.size());
  endfunction

  function void drop_cut_writes(chc_axi_agent a);
    chc_axi_txn open[$];
    foreach (a.wr_out[id]) foreach (a.wr_out[id][k]) open.push_back(a.wr_out[id][k]);
    foreach (a.w_q[k]) open.push_back(a.w_q[k]);
    foreach (open[k])
    foreach (open[k].record[n])
    if (open[k].record[n] != null && open[k].record[n].t_done == Never) open[k].record[n].strb = '0;
  endfunction

  // A line lost again before it settled gets a new record when renew is set, so that the record
  // that settles to memory comes after everything the new reset cut off.
  function void mark_line_lost(line_t line, longint settle_after, bit renew = 0);
    tb_home_lost l;
    if (lost.exists(line)) begin
      if (lost[line].settle_after > settle_after) settle_after = lost[line].settle_after;
      if (!renew || lost[line].record.t_acc == model.now) begin
        lost[line].settle_after = settle_after;
        return;
      end
      lost[line].record.data = memory.mem.read(line);
    end
    l = new;
    l.record = model.add_write(LostSource, -1, line, '0, '1, model.now);
    model.write_done(l.record, model.now);
    l.settle_after = settle_after;
    lost[line] = l;
  endfunction

  // a lost line reads as memory holds it once the home has dealt with the reset
  function void settle_lost();
    line_t done[$];
    foreach (lost[line]) begin
      if (model.now < lost[line].settle_after) continue;
      if (!all_links_up()) continue;
      lost[line].record.data = memory.mem.read(line);
      done.push_back(line);
    end
    foreach (done[k]) lost.delete(done[k]);
  endfunction

  function void skip_lost_reads();
    chc_read_obs_t keep[$];
    foreach (model.pending[k]) begin
      if (lost.exists(model.pending[k].line)) lost_reads_skipped++;
      else keep.push_back(model.pending[k]);
    end
    model.pending = keep;
  endfunction

  function bit all_links_up();
    for (int d = 0; d < Devices; d++) begin
      if (d == RawDevice && raw_mode) continue;
      if (link[d].link_active !== 1'b1) return 0;
    end
    return 1;
  endfunction

  // a host read returns the bytes of every host write accepted before it, or newer ones
  function void check_host_order();
    foreach (model.pending[k]) begin
      chc_read_obs_t obs = model.pending[k];
      chc_line_rec rec;
      if (obs.who.substr(0, 3) != "host") continue;
      if (!model.lines.exists(obs.line)) continue;
      rec = model.lines[obs.line];
      host_order_checked++;
      for (int b = 0; b < StrbWidth; b++) begin
        chc_write_rec last = null;
        bit ok = 0;
        foreach (rec.writes[j]) begin
          chc_write_rec w = rec.writes[j];
          if (w.source == HostSource && w.strb[b] && w.t_acc <= obs.ta &&
              (last == null || w.seq > last.seq))
            last = w;
        end
        if (last == null) continue;
        if (fallback.allows_after(obs, b, last.t_done)) continue;
        foreach (rec.writes[j]) begin
          chc_write_rec w = rec.writes[j];
          if (!w.strb[b] || w.data[b*8+:8] !== obs.data[b*8+:8]) continue;
          if (w == last) ok = 1;
          else if (w.source == HostSource && w.seq < last.seq) continue;
          else if (w.source != ImageSource && w.t_acc < obs.tc && w.t_done >= last.t_acc) ok = 1;
        end
        if (!ok) begin
          error($sformatf(
                "%s of line %h (accepted %0d): byte %0d is %h, older than the host write accepted in cycle %0d (%h)",
                obs.who,
                obs.line,
                obs.ta,
                b,
                obs.data[b*8+:8],
                last.t_acc,
                last.data[b*8+:8]
                ));
          break;
        end
      end
    end
  endfunction

  // the home and every device, as the home's reset requires
  task reset_all(int unsigned cycles);
    device_resets++;
    @(negedge ctl.clk_i);
    foreach (model.lines[line]) mark_line_lost(line, model.now + 2000, 1);
    foreach (agent[d]) fallback.forget(d);
    ctl.rst_n = 1'b0;
    foreach (link[d]) link[d].rst_n = 1'b0;
    if (raw_mode) raw.stop();
    links.evt_reset();
    wait_cycles(cycles);
    @(negedge ctl.clk_i);
    ctl.rst_n = 1'b1;
    foreach (link[d]) if (!(raw_mode && d == RawDevice)) link[d].rst_n = 1'b1;
  endtask

  task reset_device(int d, int unsigned cycles);
    device_resets++;
    @(negedge ctl.clk_i);
    lose_device(d);
    link[d].rst_n = 1'b0;
    for (int r = 0; r < Regions; r++) model.owners[d][r] = OwnerHome;
    wait_cycles(cycles);
    @(negedge ctl.clk_i);
    link[d].rst_n = 1'b1;
  endtask

  // the home has walked its filter and handed out its credits
  task wait_ready();
    longint start = model.now;
    while (!(links.all_up_with_credits() && host_vif.ar_ready === 1'b1)) begin
      if (model.now - start > 50000) begin
        error("the home never became ready after reset");
        return;
      end
      @(posedge ctl.clk_i);
    end
  endtask

  // cluster and host accesses

  function chc_axi_txn line_txn(bit write, line_t line, int id = -1);
    chc_axi_txn t = new;
    t.write = write;
    t.id = axi_id_t'(id < 0 ? $urandom_range(AxiIds - 1) : id);
    t.burst = BurstIncr;
    t.len = 0;
    t.size = 6;
    t.block = {line, 6'b0};
    t.offset = 0;
    t.partial_pct = 0;
    t.zero_strobe_pct = 0;
    t.build();
    return t;
  endfunction

  function void random_data(chc_axi_txn t, bit partial);
    foreach (t.data[n]) begin
      for (int w = 0; w < DataWidth / 32; w++) t.data[n][w*32+:32] = $urandom();
      t.strb[n] = '1;
      if (partial) for (int w = 0; w < StrbWidth / 32; w++) t.strb[n][w*32+:32] = $urandom();
    end
  endfunction

  // SLVERR on the host port: an illegal burst, or a line of a region that a device owns
  function bit host_refused(line_t line);
    return line_in_window(line, cfg.hbm_base) && model.home_owner[line_region(line)] != OwnerHome;
  endfunction

  function void host_submit(chc_axi_txn t);
    t.expected_slverr.delete();
    for (int unsigned n = 0; n < t.beats(); n++)
    t.expected_slverr.push_back(t.illegal || host_refused(t.beat_line(n)));
    host.submit(t);
  endfunction

  // a write refused with SLVERR was not performed, so it can no longer be the value of a read
  function void drop_if_refused(chc_axi_txn t);
    if (!t.write || t.resp_seen.size() == 0 || t.resp_seen[0] != RespSlvErr) return;
    foreach (t.record[n]) if (t.record[n] != null) t.record[n].strb = '0;
  endfunction

  task host_read(line_t line, output data_t data, output bit err);
    chc_axi_txn t = line_txn(0, line);
    host_submit(t);
    host.wait_done(t);
    data = t.rdata.size() != 0 ? t.rdata[0] : '0;
    err = t.lost || t.resp_seen.size() == 0 || t.resp_seen[0] != RespOkay;
  endtask

  task host_write(line_t line, data_t data, strb_t strb, output bit err);
    chc_axi_txn t = line_txn(1, line);
    t.data[0] = data;
    t.strb[0] = strb;
    host_submit(t);
    host.wait_done(t);
    err = t.lost || t.resp_seen.size() == 0 || t.resp_seen[0] != RespOkay;
  endtask

  task read_line(int d, line_t line, output data_t data, output bit err, input int id = -1);
    chc_axi_txn t = line_txn(0, line, id);
    agent[d].submit(t);
    agent[d].wait_done(t);
    data = t.rdata.size() != 0 ? t.rdata[0] : '0;
    err = t.lost || t.resp_seen.size() == 0 || t.resp_seen[0] != RespOkay;
  endtask

  task write_line(int d, line_t line, data_t data, strb_t strb, output bit err, input int id = -1);
    chc_axi_txn t = line_txn(1, line, id);
    t.data[0] = data;
    t.strb[0] = strb;
    agent[d].submit(t);
    agent[d].wait_done(t);
    err = t.lost || t.resp_seen.size() == 0 || t.resp_seen[0] != RespOkay;
  endtask

  // a line of the device made dirty with fresh data
  task dirty_line(int d, line_t line, int id = -1);
    data_t data;
    bit err;
    for (int w = 0; w < DataWidth / 32; w++) data[w*32+:32] = $urandom();
    write_line(d, line, data, '1, err, id);
    if (err) error($sformatf("write of line %h by device %0d failed", line, d));
  endtask

  task fetch_line(int d, line_t line, int id = -1);
    data_t data;
    bit err;
    read_line(d, line, data, err, id);
    if (err) error($sformatf("read of line %h by device %0d failed", line, d));
  endtask

  // ownership flips through a device's registers

  task flip(int d, region_t region, owner_t owner, bit refusal_expected, output bit refused);
    bit slverr;
    logic [ApbDataWidth-1:0] status;
    int polls = 0;
    refused = 0;
    apb.write(d, 12'h010, (32'h1 << 31) | (32'(owner) << 16) | 32'(region), slverr);
    if (slverr) begin
      error($sformatf("flip start refused by device %0d", d));
      return;
    end
    do begin
      wait_cycles(16);
      apb.read(d, 12'h014, status, slverr);
      polls++;
    end while (status[0] && polls < 20000);
    if (status[0]) begin
      error($sformatf("flip of region %0d in device %0d never ended", region, d));
      return;
    end
    refused = status[2];
    if (refused != refusal_expected)
      error($sformatf(
            "flip of region %0d to owner %0d in device %0d ended with status %h, %s expected",
            region,
            owner,
            d,
            status,
            refusal_expected ? "a refusal" : "success"
            ));
    if (status[1] && !status[2]) model.owners[d][region] = owner;
  endtask

  // end of test

  function bit all_idle();
    foreach (agent[d]) if (!agent[d].idle()) return 0;
    if (!host.idle()) return 0;
    if (raw_mode && raw.enabled && !raw.idle_now()) return 0;
    return 1;
  endfunction

  task drain();
    longint start = model.now;
    while (!all_idle()) begin
      if (model.now - start > drain_limit) begin
        foreach (agent[d])
        if (!agent[d].idle())
          error($sformatf("%s did not drain:%s", agent[d].name, agent[d].outstanding()));
        if (!host.idle()) error($sformatf("host did not drain:%s", host.outstanding()));
        if (raw_mode && !raw.idle_now()) error("the scripted link did not drain");
        dump_state();
        return;
      end
      @(posedge ctl.clk_i);
    end
    wait_cycles(300);
    for (int d = 0; d < Devices; d++)
    if (!links.quiet(d) && !(raw_mode && d == RawDevice && raw.holding_snoops))
      error($sformatf("link %0d still has messages open after the drain", d));
    @(negedge ctl.clk_i);
    check_reads();
  endtask

  function void dump_state();
    foreach (agent[d]) if (!agent[d].idle()) $display("%s open:%s", agent[d].name, agent[d].outstanding());
    if (!host.idle()) $display("host open:%s", host.outstanding());
    links.dump();
    for (int p = 0; p < tb_home_memory::Ports; p++)
    if (memory.outstanding(p) != 0)
      $display("%s: %0d open", memory.port_name(p), memory.outstanding(p));
  endfunction

  // the home's counters against the slice events, and no error that the test did not provoke
  task check_registers();
    logic [31:0] value;
    bit slverr;
    string names[4] = '{"CNT_BACK_INVAL", "CNT_RECALL", "CNT_STALE", "CNT_GO_ERR"};
    wait_cycles(20);
    for (int k = 0; k < 4; k++) begin
      apb.read(tb_home_apb::HomeTarget, 12'h020 + 12'(4 * k), value, slverr);
      if (slverr || longint'(value) != longint'(links.evt_since_reset[k]))
        error($sformatf("%s reads %0d, the slices reported %0d", names[k], value,
                        links.evt_since_reset[k]));
    end
    // the events that the links show: every SnpProbe is a host read's, and an eviction that a
    // SnpInv or SnpData met on its way is stale
    if (device_resets == 0 && links.probes_since_reset != links.evt_since_reset[6])
      error($sformatf("%0d SnpProbe on the links, %0d host probes reported by the slices",
                      links.probes_since_reset, links.evt_since_reset[6]));
    if (links.stale_since_reset > links.evt_since_reset[2])
      error($sformatf("%0d evictions met a snoop on the links, only %0d stale reported by the slices",
                      links.stale_since_reset, links.evt_since_reset[2]));
    apb.read(tb_home_apb::HomeTarget, 12'h030, value, slverr);
    if ((value & ~allowed_err_status) != 0)
      error($sformatf("ERR_STATUS %h at the end of the test", value));
    apb.read(tb_home_apb::HomeTarget, 12'h010, value, slverr);
    if (value[16] !== 1'b1 || value[11:8] != 0)
      error($sformatf("LINK_STATE %h at the end of the test", value));
  endtask

  function longint traffic_cycles();
    longint last = traffic_end < 0 ? model.now : traffic_end;
    return traffic_start < 0 ? 0 : last - traffic_start;
  endfunction

  // the counters of the run, one EVENT line each for the regression's table
  function void report_counters();
    longint unsigned probe = links.snp_total(SnpProbe);
    $display("COUNT traffic_cycles %0d", traffic_cycles());
    for (int e = 0; e < 10; e++)
    $display("EVENT home_%s %0d", tb_home_links::evt_name(e), links.evt_total(e));
    $display("EVENT home_snp_probe_sent %0d", probe);
    $display("EVENT home_snoop_meets_eviction %0d", links.snoop_meets_eviction);
    $display("COUNT snoop_before_go %0d", links.snoop_before_go);
    $display("COUNT snp_credit_zero_cycles %0d", links.snp_credit_zero_cycles);
    $display("COUNT host_writes_checked %0d", links.host_writes_checked);
    $display("COUNT host_order_checked %0d", host_order_checked);
    $display("COUNT lost_reads_skipped %0d", lost_reads_skipped);
    $display("COUNT reset_alternatives %0d", fallback.alternatives_made);
    $display("COUNT reads_on_alternatives %0d", fallback.reads_on_alternatives);
  endfunction

  function void report();
    foreach (agent[d])
    if (agent[d].read_bursts + agent[d].write_bursts != 0)
      $display("%s: %0d reads, %0d writes, %0d SLVERR beats", agent[d].name, agent[d].read_bursts,
               agent[d].write_bursts, agent[d].slverr_beats);
    $display("host: %0d reads, %0d writes, %0d SLVERR beats", host.read_bursts,
             host.write_bursts, host.slverr_beats);
    memory.report();
    links.report();
    $display("model: %0d reads checked, %0d bytes, %0d racing bytes, %0d errors, %0d cycles",
             model.reads_checked, model.bytes_checked, model.races_seen, model.errors, model.now);
    report_counters();
  endfunction

  task run_test(string name);
    test_name = name;
    test = tb_home_test::create(name, this);
    if (test == null) begin
      error($sformatf("no test named %s", name));
      return;
    end
    test.configure();
    $display("test %s: %s", name, cfg.describe());
    start();
    if (raw_mode) ctl.raw_sel = 1'b1;
    wait_cycles(10);
    @(negedge ctl.clk_i);
    ctl.rst_n = 1'b1;
    foreach (link[d]) if (!(raw_mode && d == RawDevice)) link[d].rst_n = 1'b1;
    if (raw_mode) raw.start();
    wait_ready();
    traffic_start = model.now;

    // the test runs in processes of its own, so that its wait fork never waits on the
    // environment's
    fork
      test.body();
    join
    drain();
    traffic_end = model.now;
    fork
      test.finish();
    join
    drain();
    test.check();
    check_registers();
    report();
  endtask

  function void conclude(int unsigned seed);
    if (error_count() == 0) begin
      $display("TEST %s SEED %0d PASSED", test_name, seed);
    end else begin
      $display("TEST %s SEED %0d FAILED (%0d errors, first: %s)", test_name, seed, error_count(),
               first_error());
      $error("test failed");
    end
  endfunction

endclass
