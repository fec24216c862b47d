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
      "credit_overflow": credit_overflow();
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

  // messages beyond the credits

  task wait_for(string what, int limit, ref bit done);
    int waited = 0;
    while (!done) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: not seen within %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task expect_overflow(int d, addr_t addr, string what);
    if (devs[d].overdraw_raced)
      error(
          $sformatf(
          "%s: a credit pulse came in its cycle or the next, so it was not beyond the credits", what
          ));
    model.record_error(CauseCreditOverflow, d, addr);
    cycles(20);
    expect_value(RegErrStatus, model.err_status, $sformatf("ERR_STATUS after %s", what));
    expect_value(RegErrFirst, model.err_first, $sformatf("ERR_FIRST after %s", what));
    expect_value(RegIrqStatus, model.irq_status, $sformatf("IRQ_STATUS after %s", what));
    expect_value(RegErrAddrLo, model.err_addr[31:0], $sformatf("ERR_ADDR_LO after %s", what));
    expect_value(RegErrAddrHi, {16'b0, model.err_addr[47:32]}, $sformatf(
                 "ERR_ADDR_HI after %s", what));
  endtask

  // +OVERFLOW=REQ, SRSP or REQ_STREAM runs one case alone
  task credit_overflow();
    string which = "BOTH";
    void'($value$plusargs("OVERFLOW=%s", which));
    bring_up();
    if (which == "REQ_STREAM") begin
      req_stream_overflow();
    end else begin
      if (which != "SRSP") req_overflow();
      if (which == "BOTH") clear_errors();
      if (which != "REQ") srsp_overflow();
    end
    foreach (devs[d]) usable(d);
    env.finish_checks();
  endtask

  // slice 0 holds 16 requests of device 0 behind one that cannot be placed, so its REQ buffer is
  // full when the extra REQ arrives
  task req_overflow();
    int unsigned set = $urandom_range(cfg.sf_sets - 1, 0);
    line_t extra = host_line(1);
    hport_tracker dropped = new();
    int tag;
    int waited;
    longint start;
    longint legal_sent;

    // every way of one set of slice 0 locked by reads that memory holds back
    env.mem.ar_block[0] = 1;
    for (int i = 0; i < int'(SfWays); i++) begin
      automatic line_t line = aimed_line(0, set);
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(1, ReqRdShared, line, t);
          open_forks--;
        end
      join_none
    end
    for (waited = 0; waited < 1000; waited++) begin
      cycles(1);
      if (devs[1].out_q.size() == 0 && devs[1].req_credits == int'(ReqCredits)) break;
    end
    if (waited == 1000) error("the requests that lock the set did not all enter the home");

    // a new line of that set cannot be placed, and 15 more requests to slice 0 wait behind it
    for (int i = 0; i < int'(ReqCredits); i++) begin
      automatic line_t   line = i == 0 ? aimed_line(0, set) : host_line(0);
      automatic req_op_e op = i % 2 ? ReqRdShared : ReqRdOwn;
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(0, op, line, t);
          open_forks--;
        end
      join_none
    end
    for (waited = 0; waited < 500; waited++) begin
      cycles(1);
      if (devs[0].out_q.size() == 0) break;
    end
    cycles(40);
    if (devs[0].req_credits != 0 || devs[0].out_q.size() != 0)
      error($sformatf(
            "device 0 holds %0d REQ credits with %0d requests unsent, so its REQ buffer is not full",
            devs[0].req_credits,
            devs[0].out_q.size()
            ));

    // one REQ beyond the credits, to another slice
    tag = devs[0].free_trk();
    dropped.dev = 0;
    dropped.tag = tag;
    dropped.line = extra;
    dropped.must_drop = 1;
    devs[0].trk[tag] = dropped;
    start = env.cycle + 1;
    devs[0].raw(1, req(ReqRdShared, extra, tag), 0, '0, 0, 1);
    waited = 0;
    while (devs[0].req_overdrawn == 0 && waited++ < 100) cycles(1);
    if (devs[0].req_overdrawn != 1) error("the REQ beyond the credits was not sent");
    dropped.t_sent = devs[0].t_overdraw;
    expect_overflow(0, hport_addr(extra), "a REQ beyond the credits");
    env.note($sformatf(
             "REQ overflow: sent in cycle %0d with %0d requests of device 0 held in the home",
             devs[0].t_overdraw,
             ReqCredits
             ));

    // the buffered requests are all served, and the dropped one returns no credit
    env.mem.ar_block[0] = 0;
    join_forks();
    env.drain();
    legal_sent = devs[0].req_sent;
    if (devs[0].req_pulses != ReqCredits + legal_sent)
      error($sformatf(
            "device 0 got %0d REQ credit pulses for %0d requests within its credits, expected %0d",
            devs[0].req_pulses,
            legal_sent,
            ReqCredits + legal_sent
            ));
    if (env.mem.count(extra, 0, start) != 0) error("the dropped REQ read memory");
    devs[0].trk[tag] = null;
    begin
      hport_tracker t;
      env.dev_req(2, ReqRdOwn, extra, t);
    end
  endtask

  // a stream to one slice, which takes one request of a device every three cycles, runs device 0
  // out of REQ credits while the home still owes it some for requests already placed
  task req_stream_overflow();
    hport_tracker dropped;
    hport_tracker raced[$];
    int attempts = 0;
    int waited;
    longint start = env.cycle + 1;
    longint legal_sent;

    // the other devices stream to the same slice, so device 0 gets one intake turn in four and
    // its credits come further apart than the three cycles of its own intake
    foreach (devs[d]) begin
      for (int i = 0; i < (d == 0 ? 40 : 24); i++) begin
        automatic line_t line = host_line(2);
        automatic int requester = d;
        open_forks++;
        fork
          begin
            hport_tracker t;
            env.dev_req(requester, i % 3 ? ReqRdShared : ReqRdOwn, line, t);
            open_forks--;
          end
        join_none
      end
    end

    // an extra REQ that meets a credit pulse in its cycle or the next is legal, is served, and is
    // tried again
    do begin
      int sends = devs[0].overdraw_sends;
      dropped = new();
      dropped.dev = 0;
      dropped.tag = devs[0].free_trk();
      dropped.line = host_line(1);
      dropped.op = ReqRdShared;
      dropped.must_drop = 1;
      devs[0].trk[dropped.tag] = dropped;
      devs[0].overdraw_raced = 0;
      devs[0].raw(1, req(ReqRdShared, dropped.line, dropped.tag), 0, '0, 0, 1, 1);
      waited = 0;
      while (devs[0].overdraw_sends == sends && waited++ < 400) cycles(1);
      if (devs[0].overdraw_sends == sends) break;
      dropped.t_sent = devs[0].t_overdraw;
      cycles(2);
      if (devs[0].overdraw_raced) begin
        dropped.must_drop = 0;
        raced.push_back(dropped);
      end
    end while (devs[0].overdraw_raced &&
    ++attempts
    < 12);

    if (devs[0].req_overdrawn != 1) begin
      error(
          $sformatf(
          "no REQ beyond the credits was sent in the stream, %0d attempts met a pulse", raced.size()
          ));
    end else begin
      env.note($sformatf(
               "REQ stream overflow: sent in cycle %0d after %0d requests, %0d REQ credits returned by then, %0d earlier attempts met a pulse",
               devs[0].t_overdraw,
               devs[0].req_sent,
               devs[0].req_pulses - ReqCredits,
               raced.size()
               ));
      expect_overflow(0, hport_addr(dropped.line), "a REQ beyond the credits in a stream");
    end
    join_forks();
    waited = 0;
    foreach (raced[i]) while (!raced[i].done && waited++ < 2000) cycles(1);
    foreach (raced[i]) begin
      if (!raced[i].done || raced[i].go_err || raced[i].data != model.value(raced[i].line))
        error($sformatf(
              "REQ for line %h sent with the credit of its own cycle was not served", raced[i].line
              ));
      model.set_entry(raced[i].line, 4'b0001, 1);
    end
    env.drain();
    legal_sent = devs[0].req_sent;
    if (devs[0].req_pulses != ReqCredits + legal_sent)
      error($sformatf(
            "device 0 got %0d REQ credit pulses for %0d requests within its credits, expected %0d",
            devs[0].req_pulses,
            legal_sent,
            ReqCredits + legal_sent
            ));
    if (devs[0].req_overdrawn == 1) begin
      if (env.mem.count(dropped.line, 0, start) != 0) error("the dropped REQ read memory");
      devs[0].trk[dropped.tag] = null;
    end
  endtask

  // four devices answer snoops of one slice in the same cycles, so device 0 spends its SRSP
  // credits faster than they return
  task srsp_overflow();
    int slice = 2;
    int lines_per_dev[] = '{16, 5, 5, 5};
    line_t lines[$];
    longint legal_sent;
    int waited;
    bit ready;

    foreach (devs[d])
      for (int i = 0; i < lines_per_dev[d]; i++) begin
        line_t line = host_line(slice);
        take(d, line, StM);
        lines.push_back(line);
      end
    foreach (devs[d]) devs[d].hold_all = 1;

    // device 0 last, because its snoops beyond its SNP credits wait in the slice
    for (int pass = 0; pass < 2; pass++) begin
      int first = pass == 0 ? lines_per_dev[0] : 0;
      int last = pass == 0 ? lines.size() : lines_per_dev[0];
      for (int i = first; i < last; i++) begin
        automatic line_t line = lines[i];
        open_forks++;
        fork
          begin
            hport_host_op op;
            env.host_write(line, hport_random_data(), hport_random_strb(), op);
            open_forks--;
          end
        join_none
      end
      for (waited = 0; waited < 1000 && pass == 0; waited++) begin
        cycles(1);
        ready = 1;
        for (int d = 1; d < Devices; d++) if (devs[d].srsp_q.size() != lines_per_dev[d]) ready = 0;
        if (ready) break;
      end
    end
    for (waited = 0; waited < 3000; waited++) begin
      cycles(1);
      ready = devs[0].srsp_q.size() == int'(SnpCreditsDefault);
      for (int d = 1; d < Devices; d++) if (devs[d].srsp_q.size() != lines_per_dev[d]) ready = 0;
      if (ready) break;
    end
    if (!ready) error("the snoops of the SRSP burst did not all arrive");

    devs[0].raw_srsp(
        '{op: SrspRspI, has_data: 1'b0, tag: snp_tag_of(slice_t'(slice), 7'd126), data: '0}, 1);
    foreach (devs[d]) devs[d].hold_all = 0;
    waited = 0;
    while (devs[0].srsp_overdrawn == 0 && waited++ < 400) cycles(1);
    cycles(2);
    if (devs[0].srsp_overdrawn != 1) begin
      error("device 0 never ran out of SRSP credits, so no SRSP beyond them could be sent");
    end else begin
      env.note($sformatf(
               "SRSP overflow: sent in cycle %0d after %0d answers of device 0",
               devs[0].t_overdraw,
               devs[0].srsp_sent
               ));
      expect_overflow(0, '0, "an SRSP beyond the credits");
    end
    join_forks();
    env.drain();
    legal_sent = devs[0].srsp_sent;
    if (devs[0].srsp_pulses != SrspCredits + legal_sent)
      error($sformatf(
            "device 0 got %0d SRSP credit pulses for %0d answers within its credits, expected %0d",
            devs[0].srsp_pulses,
            legal_sent,
            SrspCredits + legal_sent
            ));
  endtask

endclass
