// four instances streaming misses at once through the home, every victim dirty, with memory set
// so that a lone request sees a 120-cycle round trip from its REQ to its FDAT
class tb_home_test_stream extends tb_home_test;
  localparam int unsigned RoundTrip = 120;
  localparam real Target = 0.45;

  bit write;
  int unsigned sets = 64;
  int unsigned tags = 8;
  line_t bases[Devices];
  real rates[Devices];

  function new(tb_home_env env, bit write);
    super.new(env);
    this.write = write;
    void'($value$plusargs("MEASURE_SETS=%d", sets));
    void'($value$plusargs("MEASURE_TAGS=%d", tags));
    if (sets > TbSets) sets = TbSets;
  endfunction

  virtual function void configure();
    env.cfg.mem_jitter = 0;
    env.cfg.mem_ready_pct = 100;
    env.cfg.b_jitter = 0;
    env.cfg.b_late_pct = 0;
    env.memory.fixed_latency = 1;
    foreach (env.agent[d]) begin
      env.agent[d].r_ready_pct = 100;
      env.agent[d].b_ready_pct = 100;
      env.agent[d].addr_valid_pct = 100;
      env.agent[d].w_valid_pct = 100;
      env.agent[d].max_reads = 1024;
      env.agent[d].max_writes = 1024;
      env.agent[d].max_pending = 1 << 20;
    end
  endfunction

  // cycles from the line's REQ at the home's port to its GO and FDAT
  task fetch_timed(line_t line, output longint cycles);
    longint sent = -1;
    fork
      env.fetch_line(0, line);
      while (sent < 0) begin
        foreach (env.links.requests[0][t])
        if (env.links.requests[0][t].line == line) sent = env.links.requests[0][t].sent;
        env.wait_cycles(1);
      end
    join
    cycles = env.links.last_go[0][line] - sent;
  endtask

  function line_t sweep_line(int d, int unsigned tag, int unsigned n);
    return bases[d] + line_t'(tag) * line_t'(Banks * TbSets) + line_t'(n);
  endfunction

  function int unsigned sweep_lines();
    return sets * Banks;
  endfunction

  // every way of every measured set written, so that each later miss evicts a dirty line
  task fill_dirty(int d);
    for (int unsigned tag = 0; tag < Ways; tag++)
    for (int unsigned n = 0; n < sweep_lines(); n += 16) begin
      chc_axi_txn t = new;
      t.write = 1;
      t.id = axi_id_t'($urandom_range(AxiIds - 1));
      t.burst = BurstIncr;
      t.len = 15;
      t.size = 6;
      t.block = {sweep_line(d, tag, n), 6'b0};
      t.offset = 0;
      t.partial_pct = 0;
      t.zero_strobe_pct = 0;
      t.build();
      foreach (t.strb[k]) t.strb[k] = '1;
      env.agent[d].submit(t);
    end
    env.agent[d].wait_idle();
  endtask

  task sweep(int d);
    chc_axi_agent a = env.agent[d];
    a.done_times.delete();
    a.record_times = 1;
    for (int unsigned tag = Ways; tag < Ways + tags; tag++)
    for (int unsigned n = 0; n < sweep_lines(); n++) begin
      chc_axi_txn t = env.line_txn(write, sweep_line(d, tag, n));
      if (write) begin
        env.random_data(t, 0);
        t.strb[0] = '1;
      end
      a.submit(t);
    end
    a.wait_idle();
    a.record_times = 0;
  endtask

  function real rate(longint times[$], int unsigned skip);
    int unsigned first = skip;
    int unsigned last = times.size() - 1 - skip;
    if (times.size() <= 2 * skip + 1 || times[last] == times[first]) return 0.0;
    return real'(last - first) / real'(times[last] - times[first]);
  endfunction

  virtual task body();
    longint measured;
    int unsigned latency;
    line_t top = area & ~line_t'((1 << 24) - 1);
    foreach (bases[d]) bases[d] = top + (line_t'(d + 1) << 20);

    // memory latency for the round trip, from one lone read
    latency = env.cfg.mem_latency;
    fetch_timed(fresh_line(), measured);
    latency = latency + RoundTrip - int'(measured);
    env.memory.latency_override = latency;
    env.cfg.b_latency = latency;
    void'($value$plusargs("STREAM_B_LATENCY=%d", env.cfg.b_latency));
    fetch_timed(fresh_line(), measured);
    $display("stream: memory latency %0d cycles gives a round trip of %0d cycles, B after %0d cycles",
             latency, measured, env.cfg.b_latency);
    if (measured != RoundTrip) fail($sformatf("round trip of %0d cycles, not %0d", measured, RoundTrip));

    foreach (bases[d]) begin
      automatic int dev = d;
      fork
        fill_dirty(dev);
      join_none
    end
    wait fork;
    env.links.clear_latency();
    foreach (bases[d]) begin
      automatic int dev = d;
      fork
        sweep(dev);
      join_none
    end
    wait fork;
  endtask

  virtual task finish();
    real lowest = 1.0;
    string name = write ? "stream_write" : "stream_read";
    foreach (rates[d]) begin
      rates[d] = rate(env.agent[d].done_times, env.agent[d].done_times.size() / 8);
      $display("MEASURE %s_device%0d %0.3f TARGET %0.2f %s", name, d, rates[d], Target,
               rates[d] >= Target ? "PASS" : "FAIL");
      if (rates[d] < lowest) lowest = rates[d];
    end
    $display("MEASURE %s %0.3f TARGET %0.2f %s", name, lowest, Target, lowest >= Target ? "PASS" : "FAIL");
    if (lowest < Target)
      fail($sformatf("%s of %0.3f lines per cycle per instance misses the target of %0.2f", name,
                     lowest, Target));
    for (int k = 0; k < 32; k++) host_check(sweep_line(k % Devices, $urandom_range(Ways + tags - 1),
                                                        $urandom_range(sweep_lines() - 1)));
  endtask
endclass
