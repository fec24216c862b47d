virtual class chc_test;
  chc_env env;

  function new(chc_env env);
    this.env = env;
  endfunction

  extern static function chc_test create(string name, chc_env env);

  virtual function void configure();
  endfunction

  pure virtual task body();

  virtual task finish();
  endtask

  function int unsigned scaled(int unsigned txns);
    int unsigned value;
    if ($value$plusargs("TXNS=%d", value)) return value;
    return txns;
  endfunction

  function int unsigned pick(int unsigned choices[$]);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // a 64 MiB area of host memory, above the first 256 MiB
  function addr_t host_area();
    return addr_t'(longint'($urandom_range(4, 31)) << 26);
  endfunction

  // a 64 MiB area inside the hbm window, left owned by the home
  function addr_t window_area();
    return addr_t'((longint'(env.model.hbm_base) << 31) + (longint'($urandom_range(31)) << 26));
  endfunction

  function void add_blocks(chc_stream_cfg cfg, addr_t area, int unsigned count);
    int unsigned target = cfg.blocks.size() + count;
    while (cfg.blocks.size() < target) begin
      addr_t block = area + longint'($urandom_range(
          (1 << 26) / cfg.block_bytes - 1
      )) * cfg.block_bytes;
      bit fresh = 1;
      foreach (cfg.blocks[i]) if (cfg.blocks[i] == block) fresh = 0;
      if (fresh) cfg.blocks.push_back(block);
    end
  endfunction

  // blocks of one line per bank, with tags that differ and the same set, so that a block per
  // tag puts one line of each tag in every bank; one tag in four lies in the hbm window
  function void add_hot_tags(ref addr_t blocks[$], input int unsigned set_list[$],
                             int unsigned first_tag, int unsigned tags);
    addr_t  host = host_area();
    addr_t  window = window_area();
    longint stride = longint'(Banks) * TbSets * 64;
    foreach (set_list[s])
    for (int unsigned k = first_tag; k < first_tag + tags; k++)
    blocks.push_back(
        (k % 4 == 3 ? window : host) + longint'(set_list[s]) * Banks * 64 + longint'(k) * stride);
  endfunction

  // sets spread over the set index, taken from the set count so that Sets=16 aliases as well
  function void pick_sets(ref int unsigned set_list[$], input int unsigned count);
    int unsigned first = $urandom_range(TbSets - 1);
    for (int unsigned s = 0; s < count; s++)
    set_list.push_back((first + s * (TbSets / count)) % TbSets);
  endfunction

  // lines that differ only above bit 16 share one set of one bank
  function void add_set_group(chc_stream_cfg cfg, addr_t area, int unsigned lines);
    addr_t base = area + (longint'($urandom_range(1023)) << LineOffsetWidth);
    for (int unsigned k = 0; k < lines; k++) cfg.blocks.push_back(base + (longint'(k) << 16));
  endfunction

  function chc_stream_cfg copy_cfg(chc_stream_cfg cfg);
    chc_stream_cfg c = new;
    void'($value$plusargs("ILLEGAL_PCT=%d", cfg.illegal_pct));
    c.blocks = cfg.blocks;
    c.other_blocks = cfg.other_blocks;
    c.other_pct = cfg.other_pct;
    c.range_base = cfg.range_base;
    c.range_bytes = cfg.range_bytes;
    c.block_bytes = cfg.block_bytes;
    c.write_pct = cfg.write_pct;
    c.lock_pct = cfg.lock_pct;
    c.partial_pct = cfg.partial_pct;
    c.zero_strobe_pct = cfg.zero_strobe_pct;
    c.stray_strobe_pct = cfg.stray_strobe_pct;
    c.illegal_pct = cfg.illegal_pct;
    c.id_count = cfg.id_count;
    c.txns = cfg.txns;
    return c;
  endfunction

  // backpressure and issue gaps drawn from the seed
  function void vary_agent(int inst);
    chc_axi_agent a = env.agent[inst];
    a.r_ready_pct = pick('{100, 90, 50, 20});
    a.b_ready_pct = pick('{100, 90, 50, 20});
    a.addr_valid_pct = pick('{100, 100, 60});
    a.w_valid_pct = pick('{100, 100, 60});
    a.w_early_pct = pick('{0, 30});
    a.max_reads = pick('{128, 32, 4});
    a.max_writes = pick('{128, 32, 4});
    $display(
        "%s: R ready %0d%%, B ready %0d%%, address valid %0d%%, W valid %0d%%, early W %0d%%, reads %0d, writes %0d",
        a.name, a.r_ready_pct, a.b_ready_pct, a.addr_valid_pct, a.w_valid_pct, a.w_early_pct,
        a.max_reads, a.max_writes);
  endfunction

  function void always_ready(int inst);
    chc_axi_agent a = env.agent[inst];
    a.r_ready_pct = 100;
    a.b_ready_pct = 100;
    a.addr_valid_pct = 100;
    a.w_valid_pct = 100;
    a.max_reads = 1024;
    a.max_writes = 1024;
    a.max_pending = 1 << 20;
  endfunction

  // every line of the set read by the host once all traffic has ended, so
  // that lost or stale dirty data shows
  task read_back(chc_stream_cfg cfg, int unsigned threads = 1);
    bit done[line_t];
    line_t lines[$];
    foreach (cfg.blocks[i])
      for (int unsigned offset = 0; offset < cfg.block_bytes; offset += 64) begin
        addr_t a = cfg.blocks[i] + offset;
        line_t line = a[AddrWidth-1:LineOffsetWidth];
        if (done.exists(line)) continue;
        done[line] = 1;
        lines.push_back(line);
      end
    fork
      begin
        for (int unsigned t = 0; t < threads; t++)
        fork
          automatic int unsigned first = t;
          for (int unsigned n = first; n < lines.size(); n += threads) begin
            data_t data;
            env.host_read(lines[n], data);
          end
        join_none
        wait fork;
      end
    join
  endtask

  // the stream must have reached the protocol cases that it was made for
  function void expect_links(bit snoops, bit dirty_evictions);
    foreach (env.home.link[dev]) begin
      if (snoops && env.home.link[dev].sent_snp == 0)
        env.model.error($sformatf("%s: no snoop reached instance %0d", env.test_name, dev));
      if (dirty_evictions && env.home.link[dev].got_edat == 0)
        env.model.error($sformatf("%s: no dirty eviction from instance %0d", env.test_name, dev));
    end
  endfunction

  // one stream per instance and some host threads, until every one has issued
  // its share
  task run_all(chc_stream_cfg cfg, bit vary_ids, int unsigned host_threads, int unsigned host_gap);
    fork
      begin
        foreach (env.agent[i]) begin
          automatic int inst = i;
          automatic chc_stream_cfg mine = copy_cfg(cfg);
          if (vary_ids) mine.id_count = pick('{64, 64, 8, 2});
          fork
            env.run_stream(inst, mine);
          join_none
        end
        for (int k = 0; k < host_threads; k++)
        fork
          env.run_host(cfg, cfg.txns / 6, host_gap);
        join_none
        wait fork;
      end
    join
  endtask

endclass

class chc_test_smoke extends chc_test;
  function new(chc_env env);
    super.new(env);
  endfunction

  task issue(chc_axi_txn t);
    env.agent[0].submit(t);
    env.agent[0].wait_done(t);
  endtask

  virtual task body();
    addr_t base = host_area() + (longint'($urandom_range(1023)) << 12);
    addr_t window = window_area();
    chc_axi_txn t;
    data_t data;

    // full lines out and back
    issue(env.burst_txn(1, base, 7, 6, BurstIncr, 1));
    issue(env.burst_txn(0, base, 7, 6, BurstIncr, 2));

    // narrow bursts of each type
    t = env.burst_txn(1, base, 15, 2, BurstIncr, 3);
    issue(t);
    t = env.burst_txn(1, base + 64 + 8, 3, 3, BurstFixed, 3);
    issue(t);
    t = env.burst_txn(1, base + 128 + 32, 3, 4, BurstWrap, 4);
    issue(t);
    issue(env.burst_txn(0, base + 64 + 8, 3, 3, BurstFixed, 5));
    issue(env.burst_txn(0, base + 128 + 32, 3, 4, BurstWrap, 6));

    // zero strobe beat and exclusive pair
    t = env.burst_txn(1, base + 192, 1, 6, BurstIncr, 7);
    t.strb[0] = '0;
    issue(t);
    t = env.line_txn(0, base + 256, 8);
    t.lock = 1;
    issue(t);
    t = env.line_txn(1, base + 256, 8);
    t.lock = 1;
    issue(t);

    // illegal bursts end with SLVERR
    t = env.burst_txn(0, base, 2, 6, BurstWrap, 9);
    t.illegal = 1;
    t.build();
    issue(t);
    t = env.burst_txn(1, base, 0, 6, BurstIncr, 9);
    t.size = 3'd7;
    t.illegal = 1;
    t.build();
    issue(t);

    // a line of the hbm window owned by the home
    issue(env.line_txn(1, window, 10));
    issue(env.line_txn(0, window, 11));

    // through the host agent as well
    for (int unsigned n = 0; n < 8; n++) env.host_read(line_t'((base >> 6) + n), data);
    env.host_read(line_t'(window >> 6), data);
    issue(env.burst_txn(0, base, 7, 6, BurstIncr, 12));
  endtask
endclass

// a few sets of every bank, each with more tags than ways, shared by the four instances and the
// host. Each instance also has private tags on the same sets, which push the shared lines out
// while other agents still want them.
class chc_test_hot_set extends chc_test;
  chc_stream_cfg cfg;
  chc_stream_cfg streams[Devices];
  int unsigned set_list[$];
  int unsigned tags;
  int unsigned private_tags;

  function new(chc_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    string names = "";
    cfg = new;
    cfg.block_bytes = Banks * 64;
    pick_sets(set_list, pick('{1, 2, 2, 3}));
    tags = pick('{24, 32, 40});
    private_tags = pick('{6, 8, 12});
    add_hot_tags(cfg.blocks, set_list, 0, tags);
    cfg.write_pct = 40;
    cfg.lock_pct = 5;
    cfg.partial_pct = 30;
    cfg.zero_strobe_pct = 5;
    cfg.stray_strobe_pct = 5;
    cfg.illegal_pct = 1;
    cfg.txns = scaled(800);
    foreach (streams[i]) begin
      streams[i] = copy_cfg(cfg);
      streams[i].id_count = pick('{64, 64, 8, 2});
      add_hot_tags(streams[i].other_blocks, set_list, tags + i * private_tags, private_tags);
      streams[i].other_pct = 30;
    end
    foreach (set_list[s]) names = {names, $sformatf(" %0d", set_list[s])};
    $display("hot set: sets%s of %0d per bank, %0d shared and %0d private tags on each", names,
             TbSets, tags, private_tags);
    foreach (env.agent[i]) vary_agent(i);
  endfunction

  virtual task body();
    env.chasing = 1;
    fork
      env.run_chaser(cfg, 70, 60);
      env.run_chaser(cfg, 70, 60);
    join_none
    foreach (env.agent[i]) begin
      automatic int inst = i;
      fork
        env.run_cluster_chaser(inst, 30);
      join_none
    end
    fork
      begin
        foreach (env.agent[i]) begin
          automatic int inst = i;
          fork
            env.run_stream(inst, streams[inst]);
          join_none
        end
        for (int k = 0; k < 2; k++)
        fork
          env.run_host(cfg, cfg.txns / 6, 30);
        join_none
        wait fork;
      end
    join
    env.chasing = 0;
  endtask

  virtual task finish();
    chc_stream_cfg all = new;
    all.block_bytes = cfg.block_bytes;
    all.blocks = cfg.blocks;
    foreach (streams[i])
      foreach (streams[i].other_blocks[k]) all.blocks.push_back(streams[i].other_blocks[k]);
    read_back(all, 8);
    expect_links(1, 1);
    env.race.expect_rate(env.test_name, 500);
  endtask
endclass

// each instance keeps to its own group of lines that share one set, so its
// victims are mostly dirty, and reaches into the other groups often enough to
// snoop their evictions in flight
class chc_test_evict_stream extends chc_test;
  chc_stream_cfg cfg;
  chc_stream_cfg groups[Devices];

  function new(chc_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg = new;
    cfg.block_bytes = 64;
    cfg.write_pct = 70;
    cfg.lock_pct = 5;
    cfg.partial_pct = 30;
    cfg.zero_strobe_pct = 3;
    cfg.txns = scaled(800);
    foreach (groups[i]) begin
      groups[i] = copy_cfg(cfg);
      groups[i].blocks.delete();
      add_set_group(groups[i], i % 2 ? window_area() : host_area(), 20);
      foreach (groups[i].blocks[k]) cfg.blocks.push_back(groups[i].blocks[k]);
    end
    foreach (groups[i]) begin
      groups[i].other_blocks = cfg.blocks;
      groups[i].other_pct = 25;
    end
    foreach (env.agent[i]) vary_agent(i);
  endfunction

  virtual task body();
    fork
      begin
        foreach (env.agent[i]) begin
          automatic int inst = i;
          fork
            env.run_stream(inst, groups[inst]);
          join_none
        end
        fork
          env.run_host(cfg, cfg.txns / 6, 40);
        join_none
        wait fork;
      end
    join
  endtask

  virtual task finish();
    read_back(cfg);
    expect_links(1, 1);
  endtask
endclass

class chc_test_uniform extends chc_test;
  chc_stream_cfg cfg;

  function new(chc_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg = new;
    cfg.range_base = host_area();
    cfg.range_bytes = 64 << 20;
    cfg.block_bytes = 8192;
    cfg.write_pct = 50;
    cfg.lock_pct = 2;
    cfg.partial_pct = 20;
    cfg.zero_strobe_pct = 2;
    cfg.txns = scaled(400);
    foreach (env.agent[i]) vary_agent(i);
  endfunction

  virtual task body();
    run_all(cfg, 0, 1, 20);
  endtask
endclass

// partial writes that join a miss in flight, with E and S grants and with
// the line held dirty by another instance
class chc_test_partial_write_fill extends chc_test;
  function new(chc_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    vary_agent(0);
  endfunction

  function chc_axi_txn partial_txn(addr_t line_addr);
    chc_axi_txn t = new;
    t.write = 1;
    t.block = line_addr;
    t.block_bytes = 64;
    t.partial_pct = 60;
    t.zero_strobe_pct = 0;
    t.pick_shape();
    if (!t.randomize()) env.model.error("txn randomize failed");
    t.build();
    return t;
  endfunction

  virtual task body();
    addr_t area = host_area();
    int unsigned rounds = scaled(32);
    for (int unsigned round = 0; round < rounds; round++) begin
      addr_t line_addr = area + (longint'(round) << 14) + (longint'($urandom_range(255)) << 6);
      line_t line = line_addr[AddrWidth-1:LineOffsetWidth];
      chc_axi_txn first;
      data_t data;
      int unsigned variant = round % 4;

      // who holds the line before the miss
      if (variant == 1) env.host_read(line, data);
      if (variant == 3) begin
        chc_axi_txn t = env.line_txn(1, line_addr, 0);
        env.agent[1].submit(t);
        env.agent[1].wait_done(t);
      end

      // the miss, then writes and a read while it is in flight
      first = env.line_txn(variant == 2, line_addr, axi_id_t'($urandom_range(63)));
      if (variant == 2) first.strb[0] = first.strb[0] & {2{32'h0f0f_00ff}};
      env.agent[0].submit(first);
      while (first.t_addr < 0) @(posedge env.axi[0].clk_i);
      env.wait_cycles($urandom_range(2, 40));
      for (int k = 0; k < 3; k++) begin
        env.agent[0].submit(partial_txn(line_addr));
        env.wait_cycles($urandom_range(3));
      end
      env.agent[0].submit(env.line_txn(0, line_addr, axi_id_t'($urandom_range(63))));
      env.agent[0].wait_idle();

      // the merged line as the host sees it
      env.host_read(line, data);
    end
  endtask
endclass

// lines per cycle of one instance with R and B always taken. The streams use
// the first sets of every bank only, which keeps the dirty warm-up short.
virtual class chc_measure_test extends chc_test;
  int unsigned sets = 64;

  function new(chc_env env);
    super.new(env);
    void'($value$plusargs("MEASURE_SETS=%d", sets));
    if (sets > TbSets) sets = TbSets;
  endfunction

  // one sweep of a tag over the measured sets is contiguous
  function addr_t sweep_base(addr_t base, int unsigned tag);
    return base + (longint'(tag) << 16);
  endfunction

  function int unsigned sweep_lines();
    return sets * Banks;
  endfunction

  task submit_sweeps(bit write, addr_t base, int unsigned first_tag, int unsigned tags, bit record);
    chc_axi_agent a = env.agent[0];
    a.record_times = record;
    for (int unsigned tag = first_tag; tag < first_tag + tags; tag++)
      for (int unsigned n = 0; n < sweep_lines(); n++) begin
        chc_axi_txn t = env.line_txn(
            write, sweep_base(base, tag) + longint'(n) * 64, axi_id_t'($urandom_range(AxiIds - 1))
        );
        if (write) t.strb[0] = '1;
        a.submit(t);
      end
    a.wait_idle();
    a.record_times = 0;
  endtask

  // every way of every measured set made dirty
  task fill_dirty(addr_t base);
    chc_axi_agent a = env.agent[0];
    for (int unsigned tag = 0; tag < Ways; tag++)
      for (int unsigned n = 0; n < sweep_lines(); n += 16) begin
        chc_axi_txn t = env.burst_txn(
            1,
            sweep_base(
                base, tag
            ) + longint'(n) * 64,
            15,
            6,
            BurstIncr,
            axi_id_t'($urandom_range(
                AxiIds - 1))
        );
        foreach (t.strb[k]) t.strb[k] = '1;
        a.submit(t);
      end
    a.wait_idle();
  endtask

  task sample_back(addr_t base, int unsigned count);
    data_t data;
    for (int unsigned n = 0; n < count; n++) begin
      addr_t a = sweep_base(
          base, $urandom_range(Ways - 1)
      ) + longint'($urandom_range(
          sweep_lines() - 1
      )) * 64;
      env.host_read(a[AddrWidth-1:LineOffsetWidth], data);
    end
  endtask
endclass

class chc_test_read_hit_rate extends chc_measure_test;
  function new(chc_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    always_ready(0);
  endfunction

  virtual task body();
    addr_t base = host_area();
    int unsigned lines = TbSets * Banks * 4;
    for (int unsigned n = 0; n < lines; n += 16)
      env.agent[0].submit(
          env.burst_txn(
          0, base + longint'(n) * 64, 15, 6, BurstIncr, axi_id_t'($urandom_range(AxiIds - 1))));
    env.agent[0].wait_idle();
    env.agent[0].record_times = 1;
    for (int unsigned n = 0; n < scaled(4000); n++)
      env.agent[0].submit(
          env.line_txn(
          0, base + longint'($urandom_range(lines - 1)) * 64, axi_id_t'($urandom_range(AxiIds - 1))
          ));
    env.agent[0].wait_idle();
    env.agent[0].record_times = 0;
  endtask

  virtual task finish();
    env.measure("read_hit_rate", env.rate(
                env.agent[0].done_times, env.agent[0].done_times.size() / 8), 0.9);
  endtask
endclass

// the measured stream brings half as many new tags as there are ways into
// sets whose every way was written, so every victim is dirty
class chc_test_stream_miss extends chc_measure_test;
  bit write;
  addr_t base;

  function new(chc_env env, bit write);
    super.new(env);
    this.write = write;
  endfunction

  virtual function void configure();
    always_ready(0);
    env.home.cfg.round_trip = 120;
  endfunction

  virtual task body();
    base = host_area();
    fill_dirty(base);
    env.agent[0].done_times.delete();
    submit_sweeps(write, base, Ways, Ways / 2, 1);
  endtask

  virtual task finish();
    env.measure(write ? "stream_miss_write" : "stream_miss_read", env.rate(
                env.agent[0].done_times, env.agent[0].done_times.size() / 8), 0.45);
    sample_back(base, 32);
  endtask
endclass

function chc_test chc_test::create(string name, chc_env env);
  case (name)
    "smoke": begin
      chc_test_smoke t = new(env);
      return t;
    end
    "hot_set": begin
      chc_test_hot_set t = new(env);
      return t;
    end
    "evict_stream": begin
      chc_test_evict_stream t = new(env);
      return t;
    end
    "uniform": begin
      chc_test_uniform t = new(env);
      return t;
    end
    "partial_write_fill": begin
      chc_test_partial_write_fill t = new(env);
      return t;
    end
    "read_hit_rate": begin
      chc_test_read_hit_rate t = new(env);
      return t;
    end
    "stream_miss_read": begin
      chc_test_stream_miss t = new(env, 0);
      return t;
    end
    "stream_miss_write": begin
      chc_test_stream_miss t = new(env, 1);
      return t;
    end
    default: return null;
  endcase
endfunction
