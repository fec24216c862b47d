  // walk share

  int unsigned share_wait;
  int unsigned share_wait_max;
  int unsigned share_steps;
  int unsigned share_due_steps;
  // a busy slice gives walk steps one slot in eight, so a step waits at most seven cycles
  int unsigned share_limit = 7;

  // a cycle, with the wait of a walk step counted from walk_valid_i high to walk_ready_o
  task share_step();
    step();
    if (vif.walk_valid === 1'b1 && vif.walk_ready === 1'b1) begin
      share_steps++;
      if (share_wait + 1 >= share_limit) begin
        share_due_steps++;
      end
      share_wait = 0;
    end else if (vif.walk_valid === 1'b1) begin
      share_wait++;
      if (share_wait > share_wait_max) begin
        share_wait_max = share_wait;
      end
    end
  endtask

  task share_cycles(int unsigned cycles);
    repeat (cycles) begin
      share_step();
    end
  endtask

  task share_walk_wait();
    while (walk_busy || walk_q.size() != 0) begin
      share_step();
    end
  endtask

  // every device intake and the host intake keep a message at their heads
  function void full_load();
    cfg.req_pct = 100;
    cfg.intake_gap_max = 0;
    cfg.dev_outstanding = 48;
    cfg.host_pct = 100;
    traffic = 1'b1;
    host_traffic = 1'b1;
  endfunction

  function void share_report(string phase);
    $display("walk share, %s: %0d steps, longest wait %0d cycles, %0d within a cycle of the limit",
             phase, share_steps, share_wait_max, share_due_steps);
  endfunction

  task test_walk_share();
    int region = 41;
    int unsigned worst = 0;
    int unsigned due = 0;

    // claim walks of a region without traffic, on a few hot sets
    hot_lines(2, 10);
    full_load();
    share_cycles(300);
    share_wait_max = 0;
    share_steps = 0;
    share_due_steps = 0;
    for (int pass = 0; pass < 8; pass++) begin
      set_owner(region, owner_of_instance(inst_id_t'(pass % Devices)));
      claim_open = 1'b1;
      claim_region = {base, region_t'(region)};
      claim_cycle = now;
      share_cycles(4);
      for (int s = 0; s < sf_sets; s++) begin
        walk_q.push_back('{kind: WalkClaim, set: sf_set_t'(s), region: claim_region, devices: '0});
      end
      share_walk_wait();
      share_cycles(3);
      while (vif.claim_live === 1'b1) begin
        share_step();
      end
      claim_open = 1'b0;
      set_owner(region, OwnerHome);
      share_cycles(20);
    end
    share_report("claim walks");
    worst = share_wait_max;
    due += share_due_steps;

    // directory walks of a device whose link fell with nothing outstanding, the other devices
    // and the host at full load. The model would serve a waiter of the device decided after the
    // mask falls, which the slice discards, so the device is drained first.
    traffic = 1'b0;
    host_traffic = 1'b0;
    settle_discarded(20000);
    link_fall(3);
    hot_lines(3, 12);
    full_load();
    share_cycles(200);
    share_wait_max = 0;
    share_steps = 0;
    share_due_steps = 0;
    for (int pass = 0; pass < 4; pass++) begin
      for (int s = 0; s < sf_sets; s++) begin
        walk_q.push_back('{kind: WalkDevice, set: sf_set_t'(s), region: '0, devices: 4'b1000});
      end
      share_walk_wait();
      share_cycles(20);
    end
    share_report("directory walks");
    if (share_wait_max > worst) begin
      worst = share_wait_max;
    end
    due += share_due_steps;
    traffic = 1'b0;
    host_traffic = 1'b0;
    settle_discarded(20000);
    link_rise(3);

    $display("walk share: longest wait of a walk step %0d cycles, limit %0d", worst,
             share_limit);
    if (worst > share_limit) begin
      fail($sformatf("a walk step waited %0d cycles under load, more than %0d", worst,
                     share_limit));
    end
    if (due == 0) begin
      fail("no walk step waited near the limit, so the intakes were not loaded");
    end
  endtask

  // link falls

  // settle, with the operations that the slice discarded without a trace dropped from the model
  task settle_discarded(int unsigned limit = 4000);
    int unsigned cycles = 0;
    while (!idle() && cycles < limit) begin
      step();
      drop_discarded_all();
      cycles++;
    end
    if (!idle()) begin
      fail($sformatf("not quiet after %0d cycles, %0d operations open", limit, open_ops()));
    end
    run_cycles(4);
  endtask

  // the link drops the device's messages and the mask rises. The mask rises in the same cycle,
  // not a cycle later as in the home, because the model would decide an operation of the device
  // in the cycle between as served.
  task link_fall(int d);
    device_down(d);
    set_masked(masked | (Devices'(1) << d));
    foreach (by_txn[txn]) begin
      by_txn[txn].srsp_wait[d] = 1'b0;
    end
    step();
  endtask

  // the directory walk of the device, then the link comes back
  task link_rise(int d);
    for (int s = 0; s < sf_sets; s++) begin
      walk_q.push_back('{kind: WalkDevice, set: sf_set_t'(s), region: '0,
                         devices: Devices'(1) << d});
    end
    while (walk_busy || walk_q.size() != 0) begin
      step();
    end
    run_cycles(2);
    set_masked(masked & ~(Devices'(1) << d));
    devices[d].down = 1'b0;
    devices[d].snp_credits = cfg.snp_credits;
  endtask

  function bit answered_since(int from, int d, rsp_op_e op);
    for (int i = from; i < answer_log.size(); i++) begin
      if (answer_log[i].dev == d && answer_log[i].msg.op == op) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // device 0 evicts a line that it holds, so that its eviction is never stale, while a
  // transaction on the line keeps it waiting. The waiter wakes when that transaction ends, and
  // device 0's link falls k cycles after the release. Variant 0 chains a CleanEvict behind the
  // WbAck of device 1, which its link holds back. Variant 1 chains a DirtyEvict behind a host
  // read whose response the host holds back.
  task stale_wake(int variant, int k, int unsigned number, ref int unsigned answered,
                  ref int unsigned silent);
    line_t line;
    int unsigned chained;
    int unsigned stale;
    int mark;
    longint released;
    longint falls;
    line = make_line(number % sf_sets, 2400 + number);
    if (variant == 0) begin
      request(0, line, 1'b0);
      settle();
      request(1, line, 1'b0);
      settle();
      rsp_block[1] = 1'b1;
      evict(1, line);
    end else begin
      request(0, line, 1'b1);
      settle();
      devices[0].state[line] = StM;
      devices[0].data[line] = rng.data();
      cfg.host_ready_pct = 0;
      host_read(line);
    end
    run_cycles(40);
    chained = evt_count[EvChained];
    stale = evt_count[EvStale];
    mark = answer_log.size();
    evict(0, line);
    while (devices[0].intake.size() != 0) begin
      step();
    end
    run_cycles(6);
    if (evt_count[EvChained] != chained + 1) begin
      fail($sformatf("eviction of %h was not chained behind its predecessor", line));
    end
    released = now + 4;
    falls = released + k;
    while (now < released || now < falls) begin
      if (now == released - 1) begin
        rsp_block[1] = 1'b0;
        cfg.host_ready_pct = 100;
      end
      if (now == falls - 1) begin
        link_fall(0);
      end else begin
        step();
      end
    end
    run_cycles(40);
    if (answered_since(mark, 0, RspWbAck)) begin
      answered++;
    end else begin
      silent++;
    end
    if (evt_count[EvStale] != stale) begin
      fail($sformatf("variant %0d, link fall %0d cycles after the release: %0d stale events",
                     variant, k, evt_count[EvStale] - stale));
    end
    stale = evt_count[EvStale];
    settle_discarded();
    link_rise(0);

    // nobody holds the line now, and device 0's intake serves again
    mark = snoop_log.size();
    request(2, line, 1'b1);
    settle();
    expect_no_snoop(mark);
    expect_answer(2, RspGo, GrantE);
    evict(2, line);
    request(0, make_line((number + 1) % sf_sets, 2600 + number), 1'b0);
    settle();
    expect_answer(0, RspGo, GrantE);
    evict(0, make_line((number + 1) % sf_sets, 2600 + number));
    settle();
    if (evt_count[EvStale] != stale) begin
      fail("stale events after the link came back");
    end
  endtask

  // an intake eviction whose device's link falls around its pick, in S0, S1 or S2
  task stale_intake(int k, int unsigned number);
    line_t line;
    int unsigned stale;
    line = make_line(number % sf_sets, 2800 + number);
    request(0, line, 1'b0);
    settle();
    request(1, line, 1'b0);
    settle();
    stale = evt_count[EvStale];
    evict(0, line);
    for (int c = 0; c < k; c++) begin
      step();
    end
    link_fall(0);
    run_cycles(20);
    if (evt_count[EvStale] != stale) begin
      fail($sformatf("intake eviction, link fall %0d cycles after it was presented: %0d stale",
                     k, evt_count[EvStale] - stale));
    end
    settle_discarded();
    link_rise(0);
    request(0, line, 1'b1);
    settle();
    expect_answer(0, RspGo, GrantE);
    evict(0, line);
    settle();
  endtask

  task test_stale_link_fall();
    int unsigned number = 0;
    cfg.rsp_stall_pct = 0;
    cfg.fdat_stall_pct = 0;
    cfg.snp_stall_pct = 0;
    cfg.intake_gap_max = 0;
    cfg.b_late_pct = 0;
    for (int variant = 0; variant < 2; variant++) begin
      int unsigned answered = 0;
      int unsigned silent = 0;
      for (int k = -3; k <= 16; k++) begin
        number++;
        stale_wake(variant, k, number, answered, silent);
      end
      $display("stale link fall, variant %0d: %0d evictions answered before the fall, %0d not",
               variant, answered, silent);
      // the sweep must reach from a fall before the waiter's decide stage to one after its answer
      if (answered == 0 || silent == 0) begin
        fail($sformatf("variant %0d: the link falls did not bracket the decide stage", variant));
      end
    end
    for (int k = 0; k <= 5; k++) begin
      number++;
      stale_intake(k, number);
    end
    if (evt_count[EvStale] != 0) begin
      fail($sformatf("%0d stale events, none of the evictions was stale", evt_count[EvStale]));
    end
  endtask
