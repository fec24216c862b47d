// four instances streaming misses at once through the home, every victim dirty, with memory set
// so that a lone request sees a 120-cycle round trip from its REQ to its FDAT
class tb_home_test_stream extends tb_home_test;
  localparam int unsigned RoundTrip = 120;
  localparam real Target = 0.45;
  localparam int unsigned WarmUpRequests = 8;

  string name;
  bit writes[Devices];
  bit streaming[Devices];
  int unsigned sets = 64;
  int unsigned tags = 8;
  int unsigned stream_ids = AxiIds;
  int unsigned queue_limit = 0;
  line_t top;
  line_t bases[Devices];
  int unsigned next_spare;
  real rates[Devices];

  // REQ to GO, and memory R data to GO, of one request at a time and under the sweeps
  real unloaded_go = -1.0;
  real unloaded_r_to_go = -1.0;
  real loaded_go = -1.0;
  real loaded_r_to_go = -1.0;

  function new(tb_home_env env, bit write);
    super.new(env);
    name = write ? "stream_write" : "stream_read";
    foreach (writes[d]) writes[d] = write;
    foreach (streaming[d]) streaming[d] = 1;
    void'($value$plusargs("MEASURE_SETS=%d", sets));
    void'($value$plusargs("MEASURE_TAGS=%d", tags));
    if (sets > TbSets) sets = TbSets;
    top = area & ~line_t'((1 << 24) - 1);
    foreach (bases[d]) bases[d] = top + (line_t'(d + 1) << 20);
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

  // a line of the given slice on a device set that the sweeps leave alone
  function line_t spare_line(int slice);
    int unsigned free_sets = sets < TbSets ? TbSets - sets : 1;
    int unsigned k = next_spare++;
    line_t line = top + (line_t'(6) << 20) + line_t'(k / free_sets) * line_t'(Banks * TbSets) +
        line_t'((sets + k % free_sets) % TbSets) * line_t'(Banks);
    line[SliceWidth-1:0] = slice_t'(slice);
    return line;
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

  // memory latency for the round trip, from one lone read
  task calibrate();
    longint measured;
    int unsigned latency = env.cfg.mem_latency;
    fetch_timed(spare_line(0), measured);
    latency = latency + RoundTrip - int'(measured);
    env.memory.latency_override = latency;
    env.cfg.b_latency = latency;
    void'($value$plusargs("STREAM_B_LATENCY=%d", env.cfg.b_latency));
    fetch_timed(spare_line(1), measured);
    $display("stream: memory latency %0d cycles gives a round trip of %0d cycles, B after %0d cycles",
             latency, measured, env.cfg.b_latency);
    if (measured != RoundTrip) fail($sformatf("round trip of %0d cycles, not %0d", measured, RoundTrip));
  endtask

  function void take_latency(output real go, output real r_to_go);
    go = -1.0;
    r_to_go = -1.0;
    if (env.links.go_latency_count != 0)
      go = real'(env.links.go_latency_sum) / real'(env.links.go_latency_count);
    if (env.links.split_count != 0)
      r_to_go = real'(env.links.r_to_go_sum) / real'(env.links.split_count);
  endfunction

  // one request at a time from every streaming device, each on a line of its own
  task warm_up();
    env.links.clear_latency();
    for (int k = 0; k < WarmUpRequests; k++) begin
      int d = k % Devices;
      line_t line = spare_line((k / Devices) % Slices);
      if (!streaming[d]) continue;
      if (writes[d]) env.dirty_line(d, line);
      else env.fetch_line(d, line);
      while (env.links.requests[d].size() != 0) env.wait_cycles(1);
    end
    take_latency(unloaded_go, unloaded_r_to_go);
    env.links.clear_latency();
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
      t.id = axi_id_t'($urandom_range(stream_ids - 1));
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

  task fill_all();
    fork
      begin
        foreach (bases[d]) begin
          automatic int dev = d;
          if (streaming[dev])
            fork
              fill_dirty(dev);
            join_none
        end
        wait fork;
      end
    join
  endtask

  task sweep(int d);
    chc_axi_agent a = env.agent[d];
    a.done_times.delete();
    a.record_times = 1;
    for (int unsigned tag = Ways; tag < Ways + tags; tag++)
    for (int unsigned n = 0; n < sweep_lines(); n++) begin
      chc_axi_txn t = env.line_txn(writes[d], sweep_line(d, tag, n), $urandom_range(stream_ids - 1));
      if (writes[d]) begin
        env.random_data(t, 0);
        t.strb[0] = '1;
      end
      while (queue_limit != 0 && a.ar_q.size() + a.aw_q.size() >= queue_limit) env.wait_cycles(1);
      a.submit(t);
    end
    a.wait_idle();
    a.record_times = 0;
  endtask

  task sweep_all();
    fork
      begin
        foreach (bases[d]) begin
          automatic int dev = d;
          if (streaming[dev])
            fork
              sweep(dev);
            join_none
        end
        wait fork;
      end
    join
  endtask

  function real rate(longint times[$], int unsigned skip);
    int unsigned first = skip;
    int unsigned last = times.size() - 1 - skip;
    if (times.size() <= 2 * skip + 1 || times[last] == times[first]) return 0.0;
    return real'(last - first) / real'(times[last] - times[first]);
  endfunction

  // lines completed per cycle from cycle from up to cycle to
  function real rate_in(longint times[$], longint from, longint to);
    int unsigned count = 0;
    foreach (times[k]) if (times[k] >= from && times[k] < to) count++;
    return to > from ? real'(count) / real'(to - from) : 0.0;
  endfunction

  virtual task body();
    calibrate();
    warm_up();
    fill_all();
    env.links.clear_latency();
    sweep_all();
    take_latency(loaded_go, loaded_r_to_go);
  endtask

  function void report_latency();
    $display("MEASURE %s_req_to_go %0.1f cycles loaded, %0.1f unloaded", name, loaded_go, unloaded_go);
    $display("MEASURE %s_r_to_go %0.1f cycles loaded, %0.1f unloaded", name, loaded_r_to_go,
             unloaded_r_to_go);
    if (unloaded_go < 0 || unloaded_r_to_go < 0)
      fail("the warm-up measured no REQ-to-GO or memory-data-to-GO time");
    if (loaded_go < 0 || loaded_r_to_go < 0)
      fail("the sweeps measured no REQ-to-GO or memory-data-to-GO time");
  endfunction

  virtual task finish();
    real lowest = 1.0;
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
    report_latency();
    for (int k = 0; k < 32; k++) host_check(sweep_line(k % Devices, $urandom_range(Ways + tags - 1),
                                                        $urandom_range(sweep_lines() - 1)));
  endtask
endclass

// one device keeps the credits of one channel for a window of several thousand cycles while the
// other devices stream, reads on even devices and writes on odd ones; the streams must keep the
// target over the window
virtual class tb_home_withheld_test extends tb_home_test_stream;
  int held;
  int unsigned hold = 3000;
  int unsigned steady = 256;
  longint window_start = -1;
  longint window_end = -1;
  int device_rsp_credits;
  int device_snp_credits;

  function new(tb_home_env env, string name);
    super.new(env, 0);
    this.name = name;
    held = $urandom_range(Devices - 1);
    void'($value$plusargs("HELD_DEVICE=%d", held));
    void'($value$plusargs("HOLD_CYCLES=%d", hold));
    if (!$value$plusargs("MEASURE_SETS=%d", sets)) sets = 32;
    if (!$value$plusargs("MEASURE_TAGS=%d", tags)) tags = 16;
    stream_ids = 48;

    // a short queue in the cluster master, so that the other traffic of a device does not wait
    // behind the rest of its sweep
    queue_limit = 16;
    foreach (writes[d]) writes[d] = d % 2;
  endfunction

  // credits toward the held device as its own side of the link counts them, the returns that
  // the hold stage keeps back included
  task count_device_credits();
    device_rsp_credits = env.links.rsp_credits[held];
    device_snp_credits = env.links.snp_credits[held];
    forever begin
      @(posedge env.ctl.clk_i);
      if (env.link[held].link_active !== 1'b1) begin
        device_rsp_credits = 0;
        device_snp_credits = 0;
      end else begin
        device_rsp_credits += int'(env.link[held].rsp_credit === 1'b1) -
            int'(env.link[held].rsp_valid === 1'b1);
        device_snp_credits += int'(env.link[held].snp_credit === 1'b1) -
            int'(env.link[held].snp_valid === 1'b1);
      end
    end
  endtask

  // every cycle around a point of the window, with +CREDIT_TRACE
  task trace(string what, int unsigned cycles);
    if (!$test$plusargs("CREDIT_TRACE")) return;
    repeat (cycles) begin
      @(posedge env.ctl.clk_i);
      $display("%s cycle %0d: device %0d RSP %b/%b valid %b owed %0d count %0d/%0d, SNP %b/%b valid %b owed %0d count %0d/%0d",
               what, env.model.now, held, env.link[held].rsp_credit, env.port[held].rsp_credit,
               env.port[held].rsp_valid, env.ctl.rsp_owed[held], env.links.rsp_credits[held],
               device_rsp_credits, env.link[held].snp_credit, env.port[held].snp_credit,
               env.port[held].snp_valid, env.ctl.snp_owed[held], env.links.snp_credits[held],
               device_snp_credits);
    end
  endtask

  // the hold stage and the home sample the credit at the same edge, so the hold changes between
  // edges only
  pure virtual function void hold_credits(bit on);

  task set_hold(bit on);
    @(negedge env.ctl.clk_i);
    hold_credits(on);
  endtask

  // every streaming device well into its sweep
  task wait_steady();
    longint start = env.model.now;
    for (int d = 0; d < Devices; d++)
    while (streaming[d] && env.agent[d].done_times.size() < steady) begin
      if (env.model.now - start > 20000) begin
        fail($sformatf("device %0d completed %0d lines in %0d cycles of its sweep", d,
                       env.agent[d].done_times.size(), env.model.now - start));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // the window's rate of every device that streams beside the held one
  function void check_window();
    real lowest = 1.0;
    $display("COUNT %s_window %0d to %0d, %0d cycles, device %0d held", name, window_start,
             window_end, window_end - window_start, held);
    if (window_start < 0 || window_end <= window_start) begin
      fail("the window of withheld credits never closed");
      return;
    end
    for (int d = 0; d < Devices; d++) begin
      longint times[$] = env.agent[d].done_times;
      real r;
      if (d == held || !streaming[d]) continue;
      r = rate_in(times, window_start, window_end);
      $display("MEASURE %s_device%0d %0.3f TARGET %0.2f %s", name, d, r, Target,
               r >= Target ? "PASS" : "FAIL");
      if (r < lowest) lowest = r;
      if (times.size() == 0 || times[0] >= window_start || times[$] < window_end)
        fail($sformatf("the sweep of device %0d does not span the window (%0d lines, cycles %0d to %0d)",
                       d, times.size(), times.size() ? times[0] : -1, times.size() ? times[$] : -1));
    end
    $display("MEASURE %s %0.3f TARGET %0.2f %s", name, lowest, Target, lowest >= Target ? "PASS" : "FAIL");
    if (lowest < Target)
      fail($sformatf("%0.3f lines per cycle per instance while device %0d held its credits, below %0.2f",
                     lowest, held, Target));
  endfunction
endclass

// the held device streams too and returns no RSP credit in the window, so its GOs and WbAcks
// wait at the home
class tb_home_test_rsp_withheld extends tb_home_withheld_test;
  longint last_answer = -1;
  longint unsigned answers_in_window;
  int unsigned open_at_release;
  int unsigned done_in_window;
  int unsigned done_after;

  function new(tb_home_env env);
    super.new(env, "rsp_credits_withheld");
  endfunction

  virtual function void hold_credits(bit on);
    env.ctl.hold_rsp[held] = on;
  endfunction

  function longint unsigned answers();
    return env.links.go_count[held] + env.links.go_err_count[held] + env.links.wback_count[held];
  endfunction

  // the credits that the home holds at the start are spent, and then nothing more reaches the
  // held device until the release
  task window();
    longint unsigned first;
    longint unsigned seen;
    wait_steady();
    window_start = env.model.now;
    first = answers();
    seen = first;
    set_hold(1'b1);
    $display("rsp_credits_withheld: window opens in cycle %0d with %0d RSP (%0d by the device's count) and %0d FDAT credits toward device %0d",
             env.model.now, env.links.rsp_credits[held], device_rsp_credits,
             env.links.fdat_credits[held], held);
    fork
      trace("window opens", 40);
    join_none
    repeat (hold) begin
      @(posedge env.ctl.clk_i);
      if (answers() != seen) begin
        seen = answers();
        last_answer = env.model.now;
      end
    end
    window_end = env.model.now;
    answers_in_window = answers() - first;
    open_at_release = env.links.requests[held].size() + env.links.evictions[held].size();
    $display("rsp_credits_withheld: window closes in cycle %0d with %0d RSP (%0d by the device's count, %0d held back) and %0d FDAT credits toward device %0d",
             env.model.now, env.links.rsp_credits[held], device_rsp_credits, env.ctl.rsp_owed[held],
             env.links.fdat_credits[held], held);
    set_hold(1'b0);
    trace("window closes", 40);
  endtask

  virtual task body();
    fork
      count_device_credits();
    join_none
    calibrate();
    fill_all();
    env.links.clear_latency();
    fork
      sweep_all();
      window();
    join
  endtask

  virtual task finish();
    longint times[$] = env.agent[held].done_times;
    longint quiet = window_end - (last_answer < 0 ? window_start : last_answer);
    foreach (times[k]) begin
      if (times[k] >= window_start && times[k] < window_end) done_in_window++;
      if (times[k] >= window_end) done_after++;
    end
    check_window();
    $display("COUNT rsp_credits_held %0d", env.ctl.rsp_held[held]);
    $display("COUNT held_answers_in_window %0d, none in the last %0d cycles", answers_in_window, quiet);
    $display("COUNT held_open_at_release %0d", open_at_release);
    $display("COUNT held_lines_in_window %0d, after %0d", done_in_window, done_after);
    expect_at_least("RSP credits held back", env.ctl.rsp_held[held], 1);
    expect_at_least("cycles at the end of the window without an answer to the held device", quiet,
                    hold / 2);
    expect_at_least("requests and evictions of the held device open at the release",
                    open_at_release, 1);
    expect_at_least("lines of the held device completed after the release", done_after, 1);
    for (int k = 0; k < 32; k++) host_check(sweep_line(k % Devices, $urandom_range(Ways + tags - 1),
                                                        $urandom_range(sweep_lines() - 1)));
  endtask
endclass

// the held device keeps lines that the others and the host ask for and returns no SNP credit in
// the window; the traffic that needs it waits, and all other traffic, with snoops to the other
// devices, goes on
class tb_home_test_snp_withheld extends tb_home_withheld_test;
  localparam int unsigned HeldLines = 40;
  localparam int unsigned TheirLines = 8;

  line_t mine[$];
  line_t shared_busy[$];
  line_t shared_free[$];
  line_t theirs[Devices][$];
  int neighbour;
  int unsigned needing_sent;
  int unsigned free_sent;
  longint free_done[$];
  string free_what[$];
  int unsigned needing_done;
  int unsigned needing_open_at_release;
  longint last_snoop = -1;
  longint unsigned snoops_in_window;

  virtual function void hold_credits(bit on);
    env.ctl.hold_snp[held] = on;
  endfunction

  function longint unsigned snoops();
    return snoops_to(held, SnpInv) + snoops_to(held, SnpData) + snoops_to(held, SnpProbe);
  endfunction

  function new(tb_home_env env);
    super.new(env, "snp_credits_withheld");
    streaming[held] = 0;
    neighbour = (held + 1) % Devices;
    if (sets > TbSets / 2) sets = TbSets / 2;
  endfunction

  // the held device takes lines in M, E and, with its neighbour, S; each streaming device takes
  // lines in M for the others to ask for
  task take_lines();
    line_t dirty[$];
    line_t clean[$];
    for (int k = 0; k < HeldLines; k++) begin
      line_t line = spare_line((k + k / 4) % Slices);
      case (k % 4)
        0, 2: begin
          dirty.push_back(line);
          mine.push_back(line);
        end
        1: begin
          clean.push_back(line);
          mine.push_back(line);
        end
        default: begin
          if ((k / 4) % 2) shared_busy.push_back(line);
          else shared_free.push_back(line);
        end
      endcase
    end
    for (int d = 0; d < Devices; d++)
    if (d != held) for (int k = 0; k < TheirLines; k++) theirs[d].push_back(spare_line(k % Slices));
    fork
      begin
        foreach (dirty[k]) begin
          automatic line_t line = dirty[k];
          fork
            env.dirty_line(held, line);
          join_none
        end
        foreach (clean[k]) begin
          automatic line_t line = clean[k];
          fork
            env.fetch_line(held, line);
          join_none
        end
        foreach (shared_busy[k]) begin
          automatic line_t line = shared_busy[k];
          fork
            begin
              env.fetch_line(held, line);
              env.fetch_line(neighbour, line);
            end
          join_none
        end
        foreach (shared_free[k]) begin
          automatic line_t line = shared_free[k];
          fork
            begin
              env.fetch_line(held, line);
              env.fetch_line(neighbour, line);
            end
          join_none
        end
        foreach (theirs[d])
        foreach (theirs[d][k]) begin
          automatic int owner = d;
          automatic line_t line = theirs[d][k];
          fork
            env.dirty_line(owner, line);
          join_none
        end
        wait fork;
      end
    join
    env.wait_cycles(100);
    foreach (mine[k]) expect_state(held, mine[k], k % 3 == 1 ? StE : StM);
  endtask

  function chc_axi_txn side_txn(bit write, line_t line, bit needing);
    chc_axi_txn t = env.line_txn(write, line, needing ? $urandom_range(48, 55) : $urandom_range(56, 63));
    if (write) env.random_data(t, 1);
    return t;
  endfunction

  // a request that needs the held device, or one that must end inside the window
  task side(int d, bit write, line_t line, bit needing);
    chc_axi_txn t = side_txn(write, line, needing);
    string what = $sformatf("%s %s of line %h (id %0d)", d < 0 ? "host" : $sformatf("device %0d", d),
                            write ? "write" : "read", line, t.id);
    longint sent = -1;
    if (needing) needing_sent++;
    else free_sent++;
    env.links.watch(line);
    if (d < 0) begin
      env.host_submit(t);
      env.host.wait_done(t);
    end else begin
      env.agent[d].submit(t);
      fork
        env.agent[d].wait_done(t);
        while (!t.complete) begin
          if (sent < 0)
            foreach (env.links.requests[d][tag])
            if (env.links.requests[d][tag].line == line) sent = env.links.requests[d][tag].sent;
          env.wait_cycles(1);
        end
      join
    end
    if (needing) needing_done++;
    else begin
      if (d >= 0 && sent >= 0)
        what = {what, $sformatf(", REQ at the home in cycle %0d, GO in cycle %0d", sent,
                                env.links.last_go[d].exists(line) ? env.links.last_go[d][line] : -1)};
      foreach (env.links.snoop_history[line][k])
      what = {what, $sformatf(", %s to device %0d in cycle %0d", env.links.snoop_history[line][k].op.name(),
                              env.links.snoop_history[line][k].dev, env.links.snoop_history[line][k].sent)};
      free_done.push_back(env.model.now);
      free_what.push_back(what);
    end
  endtask

  task side_traffic();
    int others[$];
    int k = 0;
    longint start;
    for (int d = 0; d < Devices; d++) if (d != held) others.push_back(d);

    // host reads and writes of the held device's lines use up its SNP credits, which are spent
    // once no snoop has left for it in 200 cycles
    for (int n = 0; n < 12; n++) begin
      automatic line_t line = mine[n];
      automatic bit write = n >= 8;
      fork
        side(-1, write, line, 1);
      join_none
    end
    start = env.model.now;
    while (env.model.now - (last_snoop < 0 ? start : last_snoop) < 200) env.wait_cycles(1);

    // two requests of each streaming device that need the held device
    foreach (others[j]) begin
      automatic int d = others[j];
      automatic line_t read_line = mine[12+j];
      automatic line_t write_line = shared_busy[j];
      fork
        side(d, 0, read_line, 1);
        side(d, 1, write_line, 1);
      join_none
    end
    foreach (shared_busy[n])
    if (n >= others.size()) begin
      automatic line_t line = shared_busy[n];
      fork
        side(-1, 1, line, 1);
      join_none
    end

    // snoops to the other devices, and reads that need memory only
    foreach (others[j]) begin
      automatic int d = others[j];
      automatic int owner = others[(j+1)%others.size()];
      for (int n = 0; n < 3; n++) begin
        automatic line_t line = theirs[owner][n];
        automatic bit write = n == 1;
        fork
          side(d, write, line, 0);
        join_none
      end
      begin
        automatic line_t line = shared_free[j];
        fork
          side(d, 0, line, 0);
        join_none
      end
    end
    foreach (others[j]) begin
      automatic int owner = others[j];
      for (int n = 3; n < 6; n++) begin
        automatic line_t line = theirs[owner][n];
        automatic bit write = n == 5;
        fork
          side(-1, write, line, 0);
        join_none
      end
    end
    foreach (shared_free[n])
    if (n >= others.size()) begin
      automatic line_t line = shared_free[n];
      fork
        side(-1, 0, line, 0);
      join_none
    end
  endtask

  // the credits that the home holds at the start are spent, and then no snoop reaches the held
  // device until the release
  task window();
    longint unsigned first;
    longint unsigned seen;
    wait_steady();
    window_start = env.model.now;
    first = snoops();
    seen = first;
    set_hold(1'b1);
    $display("snp_credits_withheld: window opens in cycle %0d with %0d SNP credits (%0d by the device's count) toward device %0d",
             env.model.now, env.links.snp_credits[held], device_snp_credits, held);
    fork
      trace("window opens", 40);
    join_none
    fork
      begin
        side_traffic();
        wait fork;
      end
      begin
        repeat (hold) begin
          @(posedge env.ctl.clk_i);
          if (snoops() != seen) begin
            seen = snoops();
            last_snoop = env.model.now;
          end
        end
        window_end = env.model.now;
        snoops_in_window = snoops() - first;
        needing_open_at_release = needing_sent - needing_done;
        $display("snp_credits_withheld: window closes in cycle %0d with %0d SNP credits (%0d by the device's count, %0d held back) toward device %0d",
                 env.model.now, env.links.snp_credits[held], device_snp_credits,
                 env.ctl.snp_owed[held], held);
        set_hold(1'b0);
        trace("window closes", 40);
      end
    join
  endtask

  virtual task body();
    fork
      count_device_credits();
    join_none
    calibrate();
    take_lines();
    fill_all();
    env.links.clear_latency();
    fork
      sweep_all();
      window();
    join
  endtask

  virtual task finish();
    longint last_free = -1;
    longint quiet = window_end - (last_snoop < 0 ? window_start : last_snoop);
    line_t lines[$];
    check_window();
    foreach (free_done[k]) begin
      if (free_done[k] > last_free) last_free = free_done[k];
      if (free_done[k] >= window_end)
        $display("snp_credits_withheld: %s, which needs nothing from device %0d, ended in cycle %0d",
                 free_what[k], held, free_done[k]);
    end
    $display("COUNT snp_credits_held %0d", env.ctl.snp_held[held]);
    $display("COUNT snoops_to_held_in_window %0d, none in the last %0d cycles", snoops_in_window, quiet);
    $display("COUNT needing_held %0d sent, %0d open at the release", needing_sent,
             needing_open_at_release);
    $display("COUNT free_of_held %0d sent, %0d done, the last in cycle %0d, release in cycle %0d",
             free_sent, free_done.size(), last_free, window_end);
    expect_at_least("cycles at the end of the window without a snoop to the held device", quiet,
                    hold / 2);
    expect_at_least("SNP credits held back", env.ctl.snp_held[held], 1);
    expect_at_least("requests needing the held device open at the release", needing_open_at_release,
                    4);
    expect_count("requests needing the held device done", needing_done, needing_sent);
    expect_count("requests free of the held device done", free_done.size(), free_sent);
    if (last_free >= window_end)
      fail($sformatf("traffic that needs nothing from device %0d ended in cycle %0d, after the release in cycle %0d",
                     held, last_free, window_end));
    lines = mine;
    foreach (shared_busy[k]) lines.push_back(shared_busy[k]);
    foreach (shared_free[k]) lines.push_back(shared_free[k]);
    foreach (theirs[d]) foreach (theirs[d][k]) lines.push_back(theirs[d][k]);
    read_back(lines);
    for (int k = 0; k < 32; k++) begin
      int d = (held + 1 + k % 3) % Devices;
      host_check(sweep_line(d, $urandom_range(Ways + tags - 1), $urandom_range(sweep_lines() - 1)));
    end
  endtask
endclass
