typedef class chc_env;
typedef class chc_test;
typedef class chc_env_cluster;

class chc_host_op;
  line_t line;
  longint start;
  bit write;
  bit done;
  bit refused;
  chc_write_rec record;
endclass

class chc_env_observer extends chc_home_observer;
  chc_env env;

  function new(chc_env env);
    this.env = env;
  endfunction

  virtual function void host_write_done(line_t line, data_t data, strb_t strb, longint t_start,
                                        longint t_end);
    env.host_write_seen(line, data, strb);
  endfunction

  virtual function void host_started(line_t line, bit write, data_t data, strb_t strb);
    env.host_started(line, write, data, strb);
  endfunction

  virtual function void host_read_done(line_t line, data_t data, longint t_start, longint t_end);
    env.host_read_seen(line, data);
  endfunction

  virtual function void protocol_error(string msg);
    env.model.error({"home: ", msg});
  endfunction

  virtual function void host_refused(line_t line, bit write);
    env.host_refused(line, write);
  endfunction

  virtual function void instance_reset(int inst);
    env.instance_reset(inst);
  endfunction

  virtual function void data_lost(int inst, line_t line, data_t memory_value);
    env.model.data_lost(line, memory_value);
  endfunction

  virtual function void region_reclaimed(int inst, region_t region);
    env.model.home_owner[region] = OwnerHome;
  endfunction

  virtual function void region_owner_changed(region_t region, int owner);
    env.model.home_owner[region] = owner < 0 ? OwnerHome : owner_of_instance(inst_id_t'(owner));
  endfunction

  virtual function void instance_owner_changed(int inst, region_t region, owner_t owner);
    env.model.owners[inst][region] = owner;
  endfunction

  virtual function void hbm_error(int inst, bit write, line_t line);
    env.agent[inst].allow_error(line);
  endfunction

  virtual function void stale_writeback(int inst, line_t line, bit dirty);
    env.race.stale(dirty);
  endfunction

endclass

class chc_env;
  virtual chc_axi_if axi[Devices];
  chc_bhome home;
  chc_model model;
  chc_axi_agent agent[Devices];
  chc_env_observer observer;
  chc_env_cluster cluster;
  chc_race_monitor race;
  string test_name;
  int unsigned seed;
  bit started;

  // host agent traffic in flight
  bit chasing;
  longint chased;
  chc_host_op host_ops[$];
  longint host_read_ops;
  longint host_write_ops;

  int unsigned prune_period = 64;
  longint drain_limit = 200000;

  function new(virtual chc_axi_if axi[Devices], chc_bhome home);
    this.axi = axi;
    this.home = home;
    model = new(home);
    model.hbm_base = home.cfg.hbm_base;
    foreach (agent[i]) agent[i] = new(i, axi[i], model);
    race = new(axi, home.vif, model);
    observer = new(this);
    home.add_observer(observer);
    cluster = new(this);
    home.set_cluster(cluster);
  endfunction

  function int unsigned error_count();
    return model.errors;
  endfunction

  function string first_error();
    return model.first_error;
  endfunction

  // clock

  task start();
    if (started) return;
    started = 1;
    foreach (agent[i]) begin
      automatic int k = i;
      fork
        agent[k].run();
      join_none
    end
    fork
      tick();
      race.run();
    join_none
  endtask

  task tick();
    forever begin
      @(negedge axi[0].clk_i);
      model.check_pending();
      if (model.now % prune_period == 0) model.prune(oldest_read());
      model.now++;
    end
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge axi[0].clk_i);
  endtask

  task wait_reset_done();
    foreach (axi[i]) while (axi[i].rst_ni !== 1'b1) @(posedge axi[0].clk_i);
  endtask

  function longint oldest_read();
    longint oldest = model.now;
    foreach (agent[i]) begin
      longint t = agent[i].oldest_read();
      if (t < oldest) oldest = t;
    end
    foreach (host_ops[k])
    if (!host_ops[k].write && host_ops[k].start - 1 < oldest) oldest = host_ops[k].start - 1;
    return oldest;
  endfunction

  // traffic generation

  function addr_t pick_block(chc_stream_cfg cfg);
    if (cfg.other_blocks.size() != 0 && $urandom_range(99) < cfg.other_pct)
      return cfg.other_blocks[$urandom_range(cfg.other_blocks.size()-1)];
    if (cfg.blocks.size() != 0) return cfg.blocks[$urandom_range(cfg.blocks.size()-1)];
    return cfg.range_base + (longint'($urandom_range(cfg.range_blocks() - 1)) * cfg.block_bytes);
  endfunction

  function chc_axi_txn make_txn(chc_stream_cfg cfg);
    chc_axi_txn  t = new;
    int unsigned ids = cfg.id_count;
    t.write = $urandom_range(99) < cfg.write_pct;
    t.lock = $urandom_range(99) < cfg.lock_pct;
    t.block_bytes = cfg.block_bytes;
    t.partial_pct = cfg.partial_pct;
    t.zero_strobe_pct = cfg.zero_strobe_pct;
    t.stray_strobe_pct = cfg.stray_strobe_pct;
    t.block = pick_block(cfg);
    t.pick_shape();
    if (!t.randomize() with {id < ids;})
      model.error($sformatf("randomize failed: %s", t.describe()));
    if ($urandom_range(99) < cfg.illegal_pct) t.make_illegal();
    t.build();
    return t;
  endfunction

  function chc_axi_txn burst_txn(bit write, addr_t addr, int unsigned len, int unsigned size,
                                 axi_burst_e burst, axi_id_t id);
    chc_axi_txn t = new;
    t.write = write;
    t.id = id;
    t.burst = burst;
    t.len = len;
    t.size = size;
    t.block = addr;
    t.offset = 0;
    t.partial_pct = 0;
    t.zero_strobe_pct = 0;
    t.build();
    return t;
  endfunction

  // one full line, INCR of one 64-byte beat
  function chc_axi_txn line_txn(bit write, addr_t addr, axi_id_t id);
    return burst_txn(write, {addr[AddrWidth-1:LineOffsetWidth], 6'b0}, 0, 6, BurstIncr, id);
  endfunction

  task run_stream(int inst, chc_stream_cfg cfg);
    for (int unsigned n = 0; n < cfg.txns; n++) begin
      agent[inst].wait_room();
      agent[inst].submit(make_txn(cfg));
    end
  endtask

  // one line of the stream's address set, for the host agent
  function line_t pick_line(chc_stream_cfg cfg);
    addr_t a = pick_block(cfg) + $urandom_range(cfg.block_bytes - 1);
    return a[AddrWidth-1:LineOffsetWidth];
  endfunction

  task run_host(chc_stream_cfg cfg, int unsigned ops, int unsigned max_gap);
    for (int unsigned n = 0; n < ops; n++) begin
      line_t line = pick_line(cfg);
      if ($urandom_range(99) < cfg.write_pct) begin
        data_t d;
        strb_t s = '1;
        for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom();
        if ($urandom_range(99) < cfg.partial_pct)
          for (int w = 0; w < StrbWidth / 32; w++) s[w*32+:32] = $urandom();
        host_write(line, d, s);
      end else begin
        data_t d;
        host_read(line, d);
      end
      wait_cycles($urandom_range(max_gap));
    end
  endtask

  // host accesses to lines whose eviction was just sent, so that the home snoops them while the
  // writeback is still pending. A chaser acts in the cycle it sees the eviction, because the home
  // takes the eviction after its inbound latency and a later host access finds the line gone.
  // Writes reach sharers as well, so most chases write.
  task run_chaser(chc_stream_cfg cfg, int unsigned pct, int unsigned write_pct);
    while (chasing) begin
      line_t line;
      @(posedge axi[0].clk_i);
      if (race.evictions == chased) continue;
      chased = race.evictions;
      if ($urandom_range(99) >= pct) continue;
      line = race.last_line;
      if ($urandom_range(99) < write_pct) begin
        data_t d;
        strb_t s = '1;
        for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom();
        if ($urandom_range(99) < cfg.partial_pct)
          for (int w = 0; w < StrbWidth / 32; w++) s[w*32+:32] = $urandom();
        host_write(line, d, s);
      end else begin
        data_t d;
        host_read(line, d);
      end
    end
  endtask

  // reads by an instance of the lines that it has just evicted, ahead of its queued reads, so
  // that they miss while the writeback is pending
  task run_cluster_chaser(int inst, int unsigned pct);
    longint chased_here = race.evicted_count[inst];
    while (chasing) begin
      @(posedge axi[0].clk_i);
      if (race.evicted_count[inst] == chased_here) continue;
      chased_here = race.evicted_count[inst];
      if ($urandom_range(99) >= pct) continue;
      agent[inst].submit(
          line_txn(0, {race.last_evicted[inst], 6'b0}, axi_id_t'($urandom_range(AxiIds - 1))), 1);
    end
  endtask

  // host agent, timed with the environment's own cycle count

  function void host_retire(chc_host_op op);
    foreach (host_ops[k])
    if (host_ops[k] == op) begin
      host_ops.delete(k);
      return;
    end
  endfunction

  // oldest operation of the host on the line that has not been answered
  function chc_host_op host_open(line_t line, bit write);
    foreach (host_ops[k])
    if (host_ops[k].line == line && host_ops[k].write == write && !host_ops[k].done &&
        !host_ops[k].refused)
      return host_ops[k];
    return null;
  endfunction

  task host_read(line_t line, output data_t data);
    home.host_read({line, 6'b0}, data);
    host_read_ops++;
  endtask

  task host_write(line_t line, data_t data, strb_t strb);
    home.host_write({line, 6'b0}, data, strb);
    host_write_ops++;
  endtask

  function void host_started(line_t line, bit write, data_t data, strb_t strb);
    chc_host_op op = new;
    op.line = line;
    op.start = model.now;
    op.write = write;
    if (write) op.record = model.add_write(HostSource, -1, line, data, strb, model.now - 1);
    else model.touch(line);
    host_ops.push_back(op);
  endfunction

  function void host_read_seen(line_t line, data_t data);
    chc_host_op op = host_open(line, 0);
    if (op == null) return;
    op.done = 1;
    model.read_seen("host", line, data, op.start - 1, model.now + 1);
    host_retire(op);
  endfunction

  function void host_write_seen(line_t line, data_t data, strb_t strb);
    chc_host_op op = host_open(line, 1);
    if (op == null) return;
    op.done = 1;
    model.write_done(op.record, model.now + 1);
    host_retire(op);
  endfunction

  // a refused host access has no effect on memory
  function void host_refused(line_t line, bit write);
    chc_host_op op = host_open(line, write);
    if (op == null) return;
    op.refused = 1;
    if (write) op.record.strb = '0;
    host_retire(op);
  endfunction

  // the instance forgot its owner table and dropped every burst
  function void instance_reset(int inst);
    for (int r = 0; r < Regions; r++) model.owners[inst][r] = OwnerHome;
  endfunction

  // end of test

  function bit all_idle();
    foreach (agent[i]) if (!agent[i].idle()) return 0;
    return host_ops.size() == 0;
  endfunction

  task drain();
    longint start = model.now;
    while (!all_idle()) begin
      if (model.now - start > drain_limit) begin
        foreach (agent[i])
        if (!agent[i].idle())
          model.error($sformatf("%s did not drain:%s", agent[i].name, agent[i].outstanding()));
        if (host_ops.size() != 0)
          model.error($sformatf("%0d host operations did not finish", host_ops.size()));
        return;
      end
      @(posedge axi[0].clk_i);
    end

    // responses that arrive now answer nothing and are flagged by the agents
    wait_cycles(200);
    foreach (agent[i])
      if (!agent[i].idle())
        model.error($sformatf(
                    "%s has traffic left after the drain:%s", agent[i].name, agent[i].outstanding()
                    ));
    @(negedge axi[0].clk_i);
    model.check_pending();
  endtask

  // what is still open, for a hung test
  function void dump_state();
    foreach (agent[i])
    if (!agent[i].idle()) $display("%s open:%s", agent[i].name, agent[i].outstanding());
    foreach (host_ops[k])
    $display(
        "host %s of line %h open since %0d",
        host_ops[k].write ? "write" : "read",
        host_ops[k].line,
        host_ops[k].start
    );
  endfunction

  function void report();
    foreach (agent[i])
    if (agent[i].read_bursts + agent[i].write_bursts != 0)
      $display(
          "%s: %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d exclusive, %0d SLVERR beats, %0d zero-strobe beats",
          agent[i].name,
          agent[i].read_bursts,
          agent[i].read_beats,
          agent[i].write_bursts,
          agent[i].write_beats,
          agent[i].lock_bursts,
          agent[i].slverr_beats,
          agent[i].zero_strobe_beats
      );
    if (host_read_ops + host_write_ops != 0)
      $display("host: %0d reads, %0d writes", host_read_ops, host_write_ops);
    home.print_stats();
    $display("model: %0d reads checked, %0d bytes, %0d racing bytes, %0d errors, %0d cycles",
             model.reads_checked, model.bytes_checked, model.races_seen, model.errors, model.now);
    race.report();
  endfunction

  // measurement, in lines per cycle between two completions well inside the
  // stream so that neither the ramp nor the tail counts
  function real rate(longint times[$], int unsigned skip);
    int unsigned first = skip;
    int unsigned last = times.size() - 1 - skip;
    if (times.size() <= 2 * skip + 1 || times[last] == times[first]) return 0.0;
    return real'(last - first) / real'(times[last] - times[first]);
  endfunction

  function void measure(string name, real value, real target);
    bit pass = value >= target;
    $display("MEASURE %s %0.3f TARGET %0.2f %s", name, value, target, pass ? "PASS" : "FAIL");
    if (!pass)
      model.error($sformatf("%s of %0.3f misses the target of %0.2f", name, value, target));
  endfunction

  task run_test(string name);
    chc_test test;
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    test_name = name;
    test = chc_test::create(name, this);
    $display("test %s seed %0d, %s", name, seed, home.cfg.describe());
    start();
    if (test == null) begin
      bit handled;
      wait_reset_done();
      race.begin_traffic();
      home.run_home_test(name, handled);
      if (!handled) model.error($sformatf("no test named %s", name));
    end else begin
      test.configure();
      wait_reset_done();
      race.begin_traffic();
      test.body();
    end
    drain();
    race.end_traffic();
    if (test != null) test.finish();
    drain();
    report();
  endtask

endclass
