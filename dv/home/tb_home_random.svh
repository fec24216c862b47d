// more lines than a filter set has ways, aimed at a few sets of every slice and shared by the
// four devices and the host
class tb_home_test_hot_set extends tb_home_test;
  chc_stream_cfg streams[Devices];
  line_t lines[$];
  int unsigned sets_per_slice;
  int unsigned lines_per_set;
  int unsigned host_ops;
  bit slow_memory;
  bit chasing;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned value;
    sets_per_slice = pick('{2, 3, 3});
    lines_per_set = pick('{24, 32, 40});
    if ($value$plusargs("HOT_SETS=%d", value)) sets_per_slice = value;
    if ($value$plusargs("HOT_LINES=%d", value)) lines_per_set = value;
    slow_memory = $test$plusargs("SLOW_MEMORY");
    if (slow_memory) begin
      env.cfg.mem_latency = 250;
      env.cfg.mem_jitter = 150;
    end
  endfunction

  function bit known(line_t line);
    foreach (lines[k]) if (lines[k] == line) return 1;
    return 0;
  endfunction

  // Twelve lines on each set of a slice share one device set, which the devices' sets cover when
  // they are as few as the filter's (the layout size), so that the devices evict them while
  // others want them. With one set per slice the filter alone decides what the devices keep.
  function void aim_lines();
    line_t host_base = area & ~line_t'((1 << 24) - 1);
    line_t window_base = window & ~line_t'((1 << 15) - 1);
    for (int s = 0; s < Slices; s++) begin
      int unsigned device_set = $urandom_range(env.aim.sets - 1);
      for (int k = 0; k < sets_per_slice; k++) begin
        int unsigned set = $urandom_range(env.aim.sets - 1);
        for (int n = 0; n < lines_per_set; n++) begin
          line_t line;
          if (n < 12)
            line = env.aim.line_of(host_base, s, set, device_set ^ set, longint'(n + 1 + 16 * k));
          else if (n % 4 == 3) line = env.aim.line_of(window_base, s, set, n, 0);
          else line = env.aim.line_of(host_base, s, set, n, n / env.aim.sets + 64);
          if (!env.aim.check(line, s, set)) continue;
          if (known(line)) continue;
          lines.push_back(line);
        end
      end
    end
  endfunction

  virtual task body();
    aim_lines();
    $display("hot set: %0d sets of each slice, %0d lines each, %0d lines in all, %0d filter sets",
             sets_per_slice, lines_per_set, lines.size(), env.aim.sets);
    foreach (streams[d]) begin
      streams[d] = new;
      streams[d].block_bytes = 64;
      foreach (lines[k]) streams[d].blocks.push_back({lines[k], 6'b0});
      streams[d].write_pct = 40;
      streams[d].lock_pct = 3;
      streams[d].partial_pct = 30;
      streams[d].zero_strobe_pct = 3;
      streams[d].illegal_pct = 1;
      streams[d].id_count = pick('{64, 64, 8, 2});
      streams[d].txns = scaled(700);
      vary(d);
    end
    host_ops = streams[0].txns / 2;
    env.host.r_ready_pct = env.cfg.host_r_ready_pct;
    env.host.b_ready_pct = env.cfg.host_b_ready_pct;
    env.host.addr_valid_pct = env.cfg.host_valid_pct;

    env.race.begin_traffic();
    chasing = 1;
    fork
      begin
        foreach (env.agent[d]) begin
          automatic int dev = d;
          fork
            run_stream(dev);
          join_none
        end
        for (int h = 0; h < 2; h++)
        fork
          run_host(host_ops);
        join_none
        wait fork;
        chasing = 0;
      end
      chase();
    join
    env.race.end_traffic();
  endtask

  function void vary(int d);
    chc_axi_agent a = env.agent[d];
    a.r_ready_pct = pick('{100, 90, 50});
    a.b_ready_pct = pick('{100, 90, 50});
    a.addr_valid_pct = pick('{100, 100, 60});
    a.w_valid_pct = pick('{100, 100, 60});
    a.w_early_pct = pick('{0, 30});
  endfunction

  task run_stream(int d);
    for (int unsigned n = 0; n < streams[d].txns; n++) begin
      chc_axi_txn t = new;
      t.write = $urandom_range(99) < streams[d].write_pct;
      t.lock = $urandom_range(99) < streams[d].lock_pct;
      t.block_bytes = 64;
      t.partial_pct = streams[d].partial_pct;
      t.zero_strobe_pct = streams[d].zero_strobe_pct;
      t.block = streams[d].blocks[$urandom_range(streams[d].blocks.size()-1)];
      t.id = axi_id_t'($urandom_range(streams[d].id_count - 1));
      t.burst = BurstIncr;
      t.size = 6;
      t.len = 0;
      t.offset = 0;
      if ($urandom_range(99) < streams[d].illegal_pct) t.make_illegal();
      t.build();
      env.agent[d].wait_room();
      env.agent[d].submit(t);
      if ($urandom_range(3) == 0) env.wait_cycles($urandom_range(1, 12));
    end
    env.agent[d].wait_idle();
  endtask

  // single-line reads and writes with random strobes and ids, an unaligned address now and then,
  // and an illegal burst now and then
  task run_host(int unsigned ops);
    for (int unsigned n = 0; n < ops; n++) begin
      chc_axi_txn t = env.line_txn($urandom_range(99) < 40, lines[$urandom_range(lines.size()-1)]);
      if ($urandom_range(99) < 2) begin
        t.len = 8'($urandom_range(1, 3));
        t.illegal = 1;
        t.build();
      end
      env.random_data(t, $urandom_range(99) < 40);
      if (!t.illegal && $urandom_range(99) < 5) begin
        t.addr[LineOffsetWidth-1:0] = LineOffsetWidth'($urandom_range(63));
        t.beat_addr[0] = t.addr;
      end
      env.host_submit(t);
      if ($urandom_range(1) == 0) env.host.wait_done(t);
      env.wait_cycles($urandom_range(0, 25));
    end
    env.host.wait_idle();
  endtask

  // host accesses that chase evictions, so that they meet writebacks still on their way
  task chase();
    longint chased = env.race.evictions;
    while (chasing) begin
      chc_axi_txn t;
      env.wait_cycles(1);
      if (env.race.evictions == chased || $urandom_range(1) == 0) continue;
      chased = env.race.evictions;
      t = env.line_txn($urandom_range(99) < 60, env.race.last_line);
      env.random_data(t, $urandom_range(1));
      env.host_submit(t);
    end
  endtask

  virtual task finish();
    if (slow_memory) memory_at_speed();
    read_back(lines, 8);
  endtask

  // back-invalidations and chained waiters at least once per 500 cycles per slice
  virtual function void check();
    longint cycles = env.traffic_cycles();
    longint unsigned back_inval = env.links.evt_total(0);
    longint unsigned chained = env.links.evt_total(5);
    $display("hot set: %0d cycles, %0d back-invalidations, %0d chained waiters", cycles, back_inval,
             chained);
    if (back_inval * 500 < cycles * Slices)
      fail($sformatf("%0d back-invalidations in %0d cycles, below one per 500 cycles per slice",
                     back_inval, cycles));
    if (chained * 500 < cycles * Slices)
      fail($sformatf("%0d chained waiters in %0d cycles, below one per 500 cycles per slice", chained,
                     cycles));
  endfunction
endclass
