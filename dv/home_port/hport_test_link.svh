class hport_test_link extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_unexpected_reserved_op": reserved_op();
      "port_unexpected_edat_orphan": edat_orphan();
      "port_unexpected_evict_no_data": evict_no_data();
      "port_unexpected_srsp": srsp_unexpected();
      "port_unexpected_rdshared_held": rdshared_held();
      "port_unexpected_rdown_exclusive": rdown_exclusive();
      "port_credits": credits();
      default: found = 0;
    endcase
  endtask

  // unexpected messages

  function req_msg_t req(int op, line_t line, int tag);
    req_msg_t msg;
    msg.op   = req_op_e'(3'(op));
    msg.addr = line;
    msg.tag  = TrackerWidth'(tag);
    return msg;
  endfunction

  task after_error(int unsigned cause, int d, addr_t addr);
    model.record_error(cause, d, addr);
    env.check_registers(0);
  endtask

  task reserved_op();
    bring_up();
    devs[1].raw(1, req(6, host_line(), 5), 0, '0);
    expect_dropped(1, "opcode 6");
    after_error(CauseReservedOp, 1, '0);
    devs[3].raw(1, req(7, region_line(region_t'($urandom_range(Regions - 1, 0))), 63), 0, '0);
    expect_dropped(3, "opcode 7");
    after_error(CauseReservedOp, 3, '0);

    // sent while ERR_STATUS is not zero, because the first cause of such a pair is not specified
    devs[0].raw(1, req(7, host_line(), 0), 1, '{tag: 6'd0, data: hport_random_data()});
    expect_dropped(0, "opcode 7 with an EDAT beat");
    after_error(CauseReservedOp, 0, '0);
    clear_errors();

    // burst from every device
    foreach (devs[d])
      for (int i = 0; i < int'(ReqCredits); i++)
        devs[d].raw(1, req(6 + i % 2, host_line(), i), 0, '0);
    foreach (devs[d]) expect_dropped(d, "a burst of reserved opcodes");
    foreach (devs[d]) model.record_error(CauseReservedOp, d, '0);
    env.check_registers(0);
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  task usable(int d);
    hport_tracker t;
    hport_table_entry w;
    line_t line = host_line();
    env.dev_req(d, ReqRdOwn, line, t);
    env.dev_evict(d, line, w);
  endtask

  task edat_orphan();
    hport_tracker t;
    hport_table_entry w;
    line_t line;
    longint start;
    bring_up();

    // EDAT alone
    start = env.cycle + 1;
    devs[2].raw(0, '0, 1, '{tag: 6'd17, data: hport_random_data()});
    expect_dropped(2, "EDAT alone");
    after_error(CauseEdatOrphan, 2, '0);
    if (env.mem.count_all(start) != 0) error("EDAT alone reached memory");

    // beside a CleanEvict
    line = host_line();
    take(1, line, StE);
    env.dev_evict(1, line, w, 0, 1);
    expect_dropped(1, "EDAT beside a CleanEvict");
    model.record_error(CauseEdatOrphan, 1, '0);
    env.dev_req(3, ReqRdShared, line, t);

    // beside a request
    line = host_line();
    env.dev_req(0, ReqRdOwn, line, t, 1, 1);
    expect_dropped(0, "EDAT beside a RdOwn");
    model.record_error(CauseEdatOrphan, 0, '0);
    env.check_registers(0);

    // burst from one device
    start = env.cycle + 1;
    for (int i = 0; i < int'(EdatCredits); i++)
      devs[3].raw(0, '0, 1, '{tag: 6'(i), data: hport_random_data()});
    expect_dropped(3, "a burst of EDAT beats");
    model.record_error(CauseEdatOrphan, 3, '0);
    if (env.mem.count_all(start) != 0) error("EDAT beats reached memory");
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  task evict_no_data();
    hport_tracker t;
    hport_table_entry w;
    line_t line = host_line();
    longint start;
    bring_up();

    // line stays with its holder
    take(1, line, StM);
    start = env.cycle + 1;
    devs[1].raw(1, req(ReqDirtyEvict, line, 40), 0, '0);
    expect_dropped(1, "DirtyEvict without data");
    after_error(CauseEvictNoData, 1, hport_addr(line));
    if (env.mem.count(line, 1, start) != 0) error("DirtyEvict without data wrote memory");
    env.dev_req(2, ReqRdShared, line, t);

    // line not held
    line = region_line(region_t'($urandom_range(Regions - 1, 0)));
    devs[3].raw(1, req(ReqDirtyEvict, line, 2), 0, '0);
    expect_dropped(3, "DirtyEvict without data of a line not held");
    model.record_error(CauseEvictNoData, 3, hport_addr(line));
    env.check_registers(0);

    // beat of another tag
    line = host_line();
    take(0, line, StM);
    start = env.cycle + 1;
    devs[0].raw(1, req(ReqDirtyEvict, line, 12), 1,
                '{tag: 6'd13, data: devs[0].lines[line].data});
    expect_dropped(0, "DirtyEvict with a beat of another tag");
    model.record_error(CauseEvictNoData, 0, hport_addr(line));
    model.record_error(CauseEdatOrphan, 0, '0);
    env.check_registers(0);
    if (env.mem.count(line, 1, start) != 0)
      error("DirtyEvict with a beat of another tag wrote memory");
    env.dev_evict(0, line, w);
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  task srsp_unexpected();
    hport_tracker t;
    line_t line;
    longint start;
    int first;
    hport_snoop snoop;
    bring_up();

    // free transaction
    start = env.cycle + 1;
    devs[0].raw_srsp('{op: SrspRspI, has_data: 1'b0, tag: snp_tag_of(2'd1, 7'd5), data: '0});
    expect_dropped(0, "SRSP for a free transaction");
    after_error(CauseSrspUnexpected, 0, '0);
    devs[2].raw_srsp('{op: SrspRspS, has_data: 1'b1, tag: snp_tag_of(2'd3, 7'd127),
                     data: hport_random_data()});
    expect_dropped(2, "SRSP with data for a free transaction");
    model.record_error(CauseSrspUnexpected, 2, '0);
    if (env.mem.count_all(start) != 0) error("SRSP for a free transaction reached memory");

    // second answer
    clear_errors();
    line = host_line();
    take(1, line, StM);
    first = env.snoop_log.size();
    env.dev_req(2, ReqRdShared, line, t);
    snoop = null;
    for (int i = first; i < env.snoop_log.size(); i++)
      if (env.snoop_log[i].dev == 1) snoop = env.snoop_log[i];
    if (snoop == null) begin
      error("no snoop to device 1 to answer twice");
    end else begin
      start = env.cycle + 1;
      devs[1].raw_srsp(snoop.rsp);
      expect_dropped(1, "second answer to one snoop");
      after_error(CauseSrspUnexpected, 1, '0);
      if (env.mem.count_all(start) != 0) error("second answer to one snoop reached memory");
    end

    // answer from a device not snooped
    clear_errors();
    line = host_line();
    take(1, line, StE);
    devs[1].hold(line);
    first = env.snoop_log.size();
    start = env.cycle + 1;
    open_forks++;
    fork
      begin
        hport_tracker owned;
        env.dev_req(0, ReqRdOwn, line, owned);
        open_forks--;
      end
    join_none
    snoop = null;
    for (int waited = 0; waited < 2000 && snoop == null; waited++) begin
      cycles(1);
      for (int i = first; i < env.snoop_log.size(); i++)
      if (env.snoop_log[i].dev == 1 && env.snoop_log[i].msg.addr == line) snoop = env.snoop_log[i];
    end
    if (snoop == null) begin
      error("RdOwn of a held line sent no snoop");
    end else begin
      devs[3].raw_srsp('{op: SrspRspI, has_data: 1'b1, tag: snoop.msg.tag,
                       data: hport_random_data()});
      expect_dropped(3, "answer from a device that was not snooped");
      model.record_error(CauseSrspUnexpected, 3, '0);
      cycles(50);
      if (answered(0, line, start)) error("RdOwn answered before the snooped device answered");
    end
    devs[1].release_line(line);
    join_forks();
    env.check_registers(0);
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  task rdshared_held();
    hport_tracker t;
    line_t line;
    bring_up();

    // sole holder
    line = host_line();
    take(2, line, StE);
    env.dev_req(2, ReqRdShared, line, t);
    line = host_line();
    take(3, line, StM);
    env.dev_req(3, ReqRdShared, line, t);
    clear_errors();

    // one of two sharers
    line = host_line();
    share(4'b0011, line);
    env.dev_req(0, ReqRdShared, line, t);
    env.check_registers(0);
    env.dev_req(3, ReqRdOwn, line, t);
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  task rdown_exclusive();
    hport_tracker t;
    line_t line;
    bring_up();

    line = host_line();
    take(1, line, StE);
    env.dev_req(1, ReqRdOwn, line, t);
    env.check_registers(0);
    line = host_line();
    take(0, line, StM);
    env.dev_req(0, ReqRdOwn, line, t);
    clear_errors();

    // legal RdOwn from a sharer
    line = host_line();
    share(4'b1101, line);
    env.dev_req(2, ReqRdOwn, line, t);
    env.check_registers(0);
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  // credits

  task credits();
    hport_tracker t;
    longint waiting;
    line_t a;
    line_t b;
    line_t others[$];
    int snoops_before;

    // device 0 is up from the release, and every LINK_STATE read that shows the init walk running
    // is checked against its credits while the other links stay low past the walk
    devs[3].give_snp = 0;
    devs[1].give_rsp = 2;
    devs[1].give_fdat = 1;
    devs[1].give_snp = 1;
    devs[1].credit_delay = 40;
    cycles(8);
    release_reset();
    devs[0].rise();
    wait_init();
    cycles(300);

    // initial credits
    foreach (devs[d]) begin
      longint risen;
      if (d != 0) devs[d].rise();
      risen = devs[d].t_rise;
      cycles(300);
      if (devs[d].req_pulses != ReqCredits || devs[d].edat_pulses != EdatCredits ||
          devs[d].srsp_pulses != SrspCredits)
        error($sformatf(
              "device %0d got %0d/%0d/%0d credit pulses, expected %0d/%0d/%0d",
              d,
              devs[d].req_pulses,
              devs[d].edat_pulses,
              devs[d].srsp_pulses,
              ReqCredits,
              EdatCredits,
              SrspCredits
              ));
      if (devs[d].t_first_credit <= risen)
        error($sformatf(
              "device %0d got a credit in cycle %0d, not after its link rose in cycle %0d",
              d,
              devs[d].t_first_credit,
              risen
              ));
      if (d == 0 && env.last_init_zero < 0) error("no LINK_STATE read saw the init walk running");
    end

    // device 1 short of credits
    for (int i = 0; i < 10; i++) others.push_back(host_line());
    foreach (others[i]) begin
      automatic line_t line = others[i];
      automatic int n = i;
      open_forks++;
      fork
        begin
          hport_tracker tr;
          hport_table_entry w;
          env.dev_req(1, n % 2 ? ReqRdOwn : ReqRdShared, line, tr);
          if (n % 3 == 0) env.dev_evict(1, line, w);
          open_forks--;
        end
      join_none
    end
    join_forks();
    foreach (others[i]) begin
      automatic line_t line = others[i];
      automatic int n = i;
      open_forks++;
      fork
        begin
          hport_tracker tr;
          int requester[] = '{0, 2, 3};
          env.dev_req(requester[n%3], ReqRdOwn, line, tr);
          open_forks--;
        end
      join_none
    end
    join_forks();
    devs[1].credit_delay = cfg.credit_delay;

    // a slice offers one snoop at a time, so while the snoop of a waits for device 3's credit only
    // requests of its slice that need no snoop, and snooping traffic of other slices, must go on
    a = host_line();
    b = host_line((line_slice(a) + 1) % Slices);
    take(3, a, StM);
    take(3, b, StE);
    snoops_before = devs[3].snoops.size();
    waiting = env.cycle;
    open_forks++;
    fork
      begin
        hport_tracker owned;
        env.dev_req(0, ReqRdOwn, a, owned);
        open_forks--;
      end
    join_none
    for (int i = 0; i < 12; i++) begin
      hport_host_op op;
      line_t line = host_line((line_slice(a) + 1 + i % 3) % Slices);
      take(i % 3, line, i % 2 ? StM : StE);
      env.host_read(line, op);
      env.dev_req(i % 3, ReqRdShared, host_line(line_slice(a)), t);
    end
    cycles(200);
    if (devs[3].snoops.size() != snoops_before)
      error("snoop sent to device 3, which holds no SNP credit");
    if (answered(0, a, waiting))
      error("RdOwn answered while the snoop of its line waited for a credit");
    devs[3].snp_owed.push_back(env.cycle);
    join_forks();
    if (devs[3].snoops.size() != snoops_before + 1)
      error("the waiting snoop did not leave with the credit");

    // returned credit carries the next snoop
    env.dev_req(2, ReqRdShared, b, t);
    repeat (SnpCreditsDefault - 1) devs[3].snp_owed.push_back(env.cycle);
    table_full();
    env.finish_checks();
  endtask

  // full transaction table
  task table_full();
    line_t lines[$];
    int held_credits = 0;
    int sent = 0;
    int requesters[] = '{0, 1, 3};
    for (int i = 0; i < 150; i++) lines.push_back(host_line(1));
    for (int i = 0; i < lines.size(); i++) begin
      automatic line_t line = lines[i];
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(2, ReqRdOwn, line, t);
          open_forks--;
        end
      join_none
      if (i % 40 == 39) join_forks();
    end
    join_forks();
    env.drain();

    devs[2].hold_all = 1;
    foreach (lines[i]) begin
      automatic line_t line = lines[i];
      automatic int requester = requesters[i%3];
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(requester, ReqRdOwn, line, t);
          open_forks--;
        end
      join_none
    end
    cycles(800);
    foreach (requesters[i]) begin
      int d = requesters[i];
      held_credits += int'(ReqCredits) - devs[d].req_credits;
      foreach (devs[d].trk[k]) if (devs[d].trk[k] != null && devs[d].trk[k].t_sent >= 0) sent++;
    end
    if (sent - held_credits != int'(TxnReserved))
      error($sformatf(
            "%0d requests of one slice sent and %0d REQ credits held: %0d entered the table, expected %0d",
            sent,
            held_credits,
            sent - held_credits,
            TxnReserved
            ));
    begin
      hport_tracker t;
      env.dev_req(2, ReqRdShared, host_line(0), t);
    end
    devs[2].hold_all = 0;
    join_forks(120000);
    env.note($sformatf(
             "full table: %0d of %0d requests waited with their credits", held_credits, sent));
  endtask

endclass
