class hport_test_rules extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_rules": rules();
      default: found = 0;
    endcase
  endtask

  task rules();
    bring_up();
    rdshared_exclusive();
    rdshared_shared();
    rdshared_none();
    rdown_holders();
    rdown_none();
    evictions();
    stale();
    host_reads();
    host_writes();
    owned();
    env.finish_checks();
  endtask

  // RdShared, exclusive holder
  task rdshared_exclusive();
    hport_tracker t;
    line_t line = host_line();
    take(1, line, StM);
    env.dev_req(2, ReqRdShared, line, t);
    if (devs[1].state_of(line) != StS) error("exclusive holder not left in S after SnpData");
    env.dev_req(3, ReqRdShared, line, t);
    env.dev_req(0, ReqRdOwn, line, t);

    // read at once by a third device
    for (int i = 0; i < 6; i++) begin
      line = host_line();
      take(i % Devices, line, StM);
      env.dev_req((i + 1) % Devices, ReqRdShared, line, t);
      env.dev_req((i + 2) % Devices, ReqRdShared, line, t);
    end

    // E holder
    line = region_line(region_t'($urandom_range(Regions - 1, 0)));
    take(0, line, StE);
    env.dev_req(3, ReqRdShared, line, t);
    env.note("RdShared, exclusive holder: done");
  endtask

  task rdshared_shared();
    hport_tracker t;
    line_t line = host_line();
    share(4'b0011, line);
    env.dev_req(2, ReqRdShared, line, t);
    env.dev_req(3, ReqRdShared, line, t);
    env.note("RdShared, sharers: done");
  endtask

  task rdshared_none();
    hport_tracker t;
    for (int d = 0; d < Devices; d++)
      env.dev_req(d, ReqRdShared, d % 2 ? host_line() : region_line(10'(d)), t);
    env.note("RdShared, no holder: done");
  endtask

  // RdOwn, holders
  task rdown_holders();
    hport_tracker t;
    line_t line = host_line();
    share(4'b0111, line);
    env.dev_req(3, ReqRdOwn, line, t);
    env.dev_req(0, ReqRdOwn, line, t);
    env.dev_req(1, ReqRdShared, line, t);

    // sharer asks to own
    line = host_line();
    share(4'b1011, line);
    env.dev_req(1, ReqRdOwn, line, t);

    // data from a non-exclusive holder
    line = host_line();
    share(4'b0011, line);
    devs[0].junk_line[line] = 1;
    env.dev_req(2, ReqRdOwn, line, t);
    devs[0].junk_line.delete(line);
    env.note("RdOwn, holders: done");
  endtask

  task rdown_none();
    hport_tracker t;
    for (int d = 0; d < Devices; d++) env.dev_req(d, ReqRdOwn, host_line(d), t, d % 2);
    env.note("RdOwn, no holder: done");
  endtask

  task evictions();
    hport_tracker t;
    hport_table_entry w;
    line_t line;

    // DirtyEvict
    line = host_line();
    take(2, line, StM);
    env.dev_evict(2, line, w);
    env.dev_req(0, ReqRdShared, line, t);

    // CleanEvict
    line = host_line();
    take(1, line, StE);
    env.dev_evict(1, line, w);
    env.dev_req(3, ReqRdShared, line, t);
    line = host_line();
    share(4'b1110, line);
    env.dev_evict(2, line, w);
    env.dev_req(0, ReqRdOwn, line, t);
    env.note("evictions: done");
  endtask

  // stale evictions
  task stale();
    hport_tracker t;
    hport_table_entry w;
    line_t line;

    env.dev_force_evict(0, host_line(), 0, '0, w);
    env.dev_force_evict(3, host_line(), 1, hport_random_data(), w);

    // DirtyEvict from a sharer
    line = host_line();
    share(4'b0110, line);
    env.dev_force_evict(1, line, 1, hport_random_data(), w);
    env.dev_req(3, ReqRdOwn, line, t);

    // DirtyEvict after the snoop
    line = host_line();
    take(0, line, StM);
    devs[0].evict_on_snoop[line] = 1;
    evict_meets_snoop(0, line, 1);
    env.note("stale evictions: done");
  endtask

  // eviction that meets a snoop
  task evict_meets_snoop(int holder, line_t line, int requester);
    hport_tracker t;
    hport_table_entry w = null;
    longint start;
    int waited = 0;
    env.dev_req(requester, ReqRdOwn, line, t);
    start = env.cycle + 1;
    foreach (env.snoop_evictions[i])
      if (env.snoop_evictions[i].dev == holder && env.snoop_evictions[i].line == line)
        w = env.snoop_evictions[i];
    if (w == null) begin
      error($sformatf("device %0d did not evict line %h at its snoop", holder, line));
      return;
    end
    while (!w.done && waited++ < 4000) cycles(1);
    if (!w.done) error($sformatf("no WbAck for the eviction of line %h that met a snoop", line));
    cycles(60);
    if (env.mem.count(line, 1, start) != 0)
      error($sformatf("stale DirtyEvict of line %h wrote memory", line));
    model.cnt_stale++;
  endtask

  task host_reads();
    hport_host_op op;
    hport_tracker t;
    line_t line;

    // host read, exclusive holder
    line = host_line();
    take(3, line, StM);
    env.host_read(line, op);
    if (devs[3].state_of(line) != StM) error("SnpProbe changed the holder's state");
    env.dev_req(1, ReqRdShared, line, t);
    line = host_line();
    take(2, line, StE);
    env.host_read(line, op);
    env.dev_req(0, ReqRdShared, line, t);

    // host read, other states
    line = host_line();
    share(4'b1001, line);
    env.host_read(line, op);
    env.host_read(host_line(), op);
    env.host_read(region_line(10'd33), op);
    env.note("host reads: done");
  endtask

  task host_writes();
    hport_host_op op;
    hport_tracker t;
    line_t line;

    // host write, M holder
    line = host_line();
    take(0, line, StM);
    env.host_write(line, hport_random_data(), hport_random_strb(), op);
    env.dev_req(2, ReqRdShared, line, t);

    // host write, sharers
    line = host_line();
    share(4'b1011, line);
    env.host_write(line, hport_random_data(), hport_random_strb(), op);
    env.dev_req(1, ReqRdShared, line, t);

    // host write, E holder
    line = host_line();
    take(1, line, StE);
    env.host_write(line, hport_random_data(), hport_random_strb(), op);

    // no holder
    line = host_line();
    env.host_write(line, hport_random_data(), hport_random_strb(), op);
    env.host_read(line, op);
    env.note("host writes: done");
  endtask

  // device-owned region
  task owned();
    hport_tracker t;
    hport_table_entry w;
    hport_host_op op;
    region_t region = region_t'($urandom_range(Regions - 1, 100));
    line_t line = region_line(region);
    bit err;
    env.region_msg(2, ReqRegionClaim, region, err);
    env.dev_req(0, ReqRdShared, line, t);
    env.dev_req(2, ReqRdOwn, line, t);
    env.dev_req(2, ReqRdShared, region_line(region), t);
    env.host_read(line, op);
    env.dev_force_evict(1, region_line(region), 0, '0, w);
    env.dev_force_evict(3, region_line(region), 1, hport_random_data(), w);
    env.region_msg(2, ReqRegionRelease, region, err);
    env.dev_req(0, ReqRdShared, line, t);
    env.note("owned region: done");
  endtask

endclass
