virtual class tb_home_test;
  tb_home_env env;
  line_t area;
  line_t window;
  int unsigned next_line;

  function new(tb_home_env env);
    this.env = env;
    area = line_t'((longint'($urandom_range(4, 31)) << 26) >> LineOffsetWidth);
    window = line_t'(((longint'(env.cfg.hbm_base) << 31) + (longint'($urandom_range(
        100, 900)) << 21)) >> LineOffsetWidth);
  endfunction

  extern static function tb_home_test create(string name, tb_home_env env);

  virtual function void configure();
  endfunction

  pure virtual task body();

  virtual task finish();
  endtask

  virtual function void check();
  endfunction

  function void fail(string msg);
    env.error($sformatf("%s: %s", env.test_name, msg));
  endfunction

  function int unsigned scaled(int unsigned count);
    int unsigned value;
    if ($value$plusargs("TXNS=%d", value)) return value;
    return count;
  endfunction

  function int unsigned pick(int unsigned choices[$]);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // a line of host memory no other step of the test has used, on the given slice
  function line_t fresh_line(int slice = -1);
    line_t line;
    next_line++;
    line = area + line_t'(next_line) * 64 + line_t'(next_line % 61) * 4;
    line[SliceWidth-1:0] = slice_t'(slice < 0 ? $urandom_range(Slices - 1) : slice);
    return line;
  endfunction

  // a line of a home-owned region of the window
  function line_t fresh_window_line(int slice = -1);
    line_t line;
    next_line++;
    line = window + line_t'(next_line) * 64 + line_t'(next_line % 61) * 4;
    line[SliceWidth-1:0] = slice_t'(slice < 0 ? $urandom_range(Slices - 1) : slice);
    return line;
  endfunction

  function data_t random_data();
    data_t data;
    for (int w = 0; w < DataWidth / 32; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  function strb_t random_strb();
    strb_t strb;
    for (int w = 0; w < StrbWidth / 32; w++) strb[w*32+:32] = $urandom();
    return strb;
  endfunction

  // lines of the host's and the devices' reads, checked by the scoreboard
  task host_check(line_t line);
    data_t data;
    bit err;
    env.host_read(line, data, err);
    if (err && !env.host_refused(line)) fail($sformatf("host read of line %h failed", line));
  endtask

  // memory at its default speed again, for a read-back whose latency the test is not about
  function void memory_at_speed();
    tb_home_cfg defaults = new();
    env.cfg.mem_latency = defaults.mem_latency;
    env.cfg.mem_jitter = defaults.mem_jitter;
  endfunction

  // lines that a test left behind are read once more by the host, so that lost data shows
  task read_back(line_t lines[$], int unsigned threads = 4);
    fork
      begin
        for (int unsigned t = 0; t < threads; t++)
        fork
          automatic int unsigned first = t;
          for (int unsigned n = first; n < lines.size(); n += threads) begin
            data_t data;
            bit err;
            env.host_read(lines[n], data, err);
          end
        join_none
        wait fork;
      end
    join
  endtask

  // messages that a directed step expects on the links

  function longint unsigned snoops_to(int d, snp_op_e op);
    return env.links.snp_count[d][int'(op)];
  endfunction

  function void expect_count(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) fail($sformatf("%s: %0d seen, %0d expected", what, seen, expected));
  endfunction

  function void expect_at_least(string what, longint unsigned seen, longint unsigned least);
    if (seen < least) fail($sformatf("%s: %0d seen, at least %0d expected", what, seen, least));
  endfunction

  // the snoops of a watched line since the watch began, in any order
  function void expect_snoops(string step, line_t line, string expected[$]);
    string seen[$];
    string want[$] = expected;
    if (env.links.snoop_history.exists(line))
      foreach (env.links.snoop_history[line][k])
      seen.push_back($sformatf("%0d:%s", env.links.snoop_history[line][k].dev,
                               env.links.snoop_history[line][k].op.name()));
    seen.sort();
    want.sort();
    if (seen != want) begin
      string a = "", b = "";
      foreach (seen[k]) a = {a, " ", seen[k]};
      foreach (want[k]) b = {b, " ", want[k]};
      fail($sformatf("%s, line %h: snoops seen {%s }, expected {%s }", step, line, a, b));
    end
  endfunction

  function void expect_grant(string step, int d, line_t line, grant_e grant);
    if (!env.links.last_grant[d].exists(line))
      fail($sformatf("%s: device %0d got no GO for line %h", step, d, line));
    else if (env.links.last_grant[d][line] != grant)
      fail($sformatf("%s: device %0d got %s for line %h, expected %s", step, d,
                     env.links.last_grant[d][line].name(), line, grant.name()));
  endfunction

  // two or three different devices
  function void pick_devices(output int a, output int b, output int c);
    int order[$] = '{0, 1, 2, 3};
    order.shuffle();
    a = order[0];
    b = order[1];
    c = order[2];
  endfunction

  // lines that share the device's set in its bank, so that reading them pushes the line out
  function line_t alias_line(line_t line, int k);
    return line + line_t'(k) * line_t'(Banks * TbSets) + line_t'(1 << 22);
  endfunction

  // reads aliases until the device has evicted the line and its eviction is answered
  task evict_line(int d, line_t line);
    int k = 0;
    while (env.links.held[d].exists(line) && k < 48) begin
      env.fetch_line(d, alias_line(line, k));
      k++;
    end
    if (env.links.held[d].exists(line)) begin
      fail($sformatf("device %0d keeps line %h after %0d aliases", d, line, k));
      return;
    end
    while (env.links.eviction_of[d].exists(line)) env.wait_cycles(1);
  endtask

  function void expect_state(int d, line_t line, line_state_e state);
    line_state_e seen = env.links.held[d].exists(line) ? env.links.held[d][line] : StI;
    if (seen != state)
      fail($sformatf("device %0d holds line %h in %s, expected %s", d, line, seen.name(),
                     state.name()));
  endfunction

endclass
