class hport_test_reset extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_device_reset": device_reset();
      "port_home_reset": home_reset();
      default: found = 0;
    endcase
  endtask

  // device reset

  task wait_snoop(int d, line_t line, int first, string what, int limit = 3000);
    int waited = 0;
    forever begin
      for (int i = first; i < devs[d].snoops.size(); i++)
      if (devs[d].snoops[i].msg.addr == line) return;
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: no snoop of line %h to device %0d", what, line, d));
        return;
      end
    end
  endtask

  // walk seen running, then ended
  task wait_walk(int d, bit must_see = 1);
    logic [31:0] value;
    bit slverr;
    bit seen = 0;
    int reads = 0;
    do begin
      env.reg_read(RegLinkState, value, slverr);
      if (value[HdrLinkWalkShift+d]) seen = 1;
      reads++;
    end while ((value[HdrLinkWalkShift+d] || (!seen && must_see)) && reads < 20000);
    if (!seen && must_see) error($sformatf("LINK_STATE.WALK of device %0d never seen set", d));
    else if (value[HdrLinkWalkShift+d])
      error($sformatf("directory walk of device %0d did not end", d));
    model.irq_status[HdrIrqWalkDone] = 1'b1;
    model.free_ghosts(d);
  endtask

  task device_reset();
    line_t own_x;
    line_t snooped;
    line_t evicted;
    line_t clean;
    line_t shared_a;
    line_t shared_b;
    line_t set_lines[$];
    line_t sent[$];
    data_t owner_data;
    data_t evict_data;
    hport_tracker t;
    hport_tracker late;
    hport_table_entry w;
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    int unsigned set = $urandom_range(cfg.sf_sets - 1, 0);
    int first0;
    int first1;
    longint fell;
    bit err;

    bring_up();

    // device 0 state
    // slice 3 keeps the full set and the other lines go elsewhere, so that no request meets the
    // set before the walk frees it
    snooped = host_line(0);
    evicted = host_line(1);
    clean = host_line(2);
    shared_a = host_line(0);
    shared_b = host_line(1);
    own_x = host_line(2);
    take(0, snooped, StM);
    take(0, evicted, StM);
    take(0, clean, StE);
    share(4'b0011, shared_a);
    share(4'b0011, shared_b);
    take(1, own_x, StM);
    begin
      line_t probe = aimed_line(3, set);
      while (model.set_fill(
          probe
      ) < int'(SfWays)) begin
        line_t line = aimed_line(3, set);
        set_lines.push_back(line);
        take(0, line, StE);
      end
    end
    env.region_msg(0, ReqRegionClaim, region, err);
    env.drain();

    // in flight at the fall
    first0 = devs[0].snoops.size();
    first1 = devs[1].snoops.size();
    devs[1].hold(own_x);
    devs[0].hold(snooped);
    env.own_snoops(own_x);
    env.own_snoops(snooped);
    void'(devs[0].request(ReqRdOwn, own_x));
    late = devs[2].request(ReqRdOwn, snooped);
    owner_data = devs[1].lines[own_x].data;
    wait_snoop(1, own_x, first1, "RdOwn of device 0");
    wait_snoop(0, snooped, first0, "RdOwn of device 2");
    env.mem.hold_line[evicted] = 1;
    w = devs[0].evict(evicted);
    evict_data = w.data;
    for (int i = 0; i < 6; i++) begin
      line_t line = host_line(i % 3);
      sent.push_back(line);
      void'(devs[0].request(i % 2 ? ReqRdOwn : ReqRdShared, line));
    end
    cycles(6);

    devs[0].fall();
    fell = devs[0].t_fall;
    model.drop_device(0);
    open_forks++;
    fork
      begin
        wait_walk(0);
        open_forks--;
      end
    join_none
    cycles(2);

    // held snoop counts as RspI
    begin
      int waited = 0;
      while (!late.done && waited++ < 3000) cycles(1);
      if (!late.done) error("RdOwn whose snoop went to the reset device was not answered");
      else if (late.go_err || late.grant != GrantE || late.data != model.value(snooped))
        error($sformatf(
              "RdOwn of line %h after the holder's reset: go_err %0d grant %0d data %s, expected GrantE and %s",
              snooped,
              late.go_err,
              late.grant,
              hport_hex(
                  late.data
              ),
              hport_hex(
                  model.value(snooped)
              )
              ));
      if (env.mem.count(snooped, 1, fell) != 0)
        error("the reset device's dirty line was written to memory");
      model.set_entry(snooped, 4'b0100, 1);
      env.free_snoops(snooped);
    end

    // discarded request's snoop data
    devs[1].release_line(own_x);
    env.wait_write("snoop data of a discarded request", own_x, fell - 40);
    model.write(own_x, owner_data);
    model.set_entry(own_x, '0, 0);
    env.free_snoops(own_x);

    // long reset, lines taken by others
    begin
      hport_host_op op;
      env.dev_req(1, ReqRdShared, clean, t);
      env.dev_req(3, ReqRdOwn, shared_a, t);
      env.dev_req(2, ReqRdShared, own_x, t);
      env.host_read(snooped, op);
      foreach (sent[i]) env.dev_req(i % 3 + 1, ReqRdShared, sent[i], t);
    end
    join_forks();

    // eviction issued or lost
    env.mem.hold_line.delete(evicted);
    cycles(200);
    if (env.mem.count(evicted, 1, fell - 200) != 0) model.write(evicted, evict_data);
    env.check_registers();

    // freed entries
    for (int i = 0; i < int'(SfWays); i++)
      env.dev_req(1 + i % 3, ReqRdShared, aimed_line(3, set), t);
    cycles(3000);

    // link back up
    devs[0].initial_delay = 150;
    devs[0].rise();
    begin
      hport_tracker again;
      longint risen = devs[0].t_rise;
      wait_credits(0, 400);
      env.dev_req(0, ReqRdShared, shared_b, again);
      if (devs[0].req_pulses != ReqCredits + 1 || devs[0].t_first_credit <= risen)
        error($sformatf(
              "device 0 got %0d REQ credit pulses after its link rose, expected %0d",
              devs[0].req_pulses,
              ReqCredits + 1
              ));
      if (again.t_done < risen + devs[0].initial_delay)
        error("GO to device 0 before it returned its RSP and FDAT credits");
    end
    devs[0].initial_delay = 1;
    if (devs[0].dropped_after_fall != 0)
      env.note($sformatf(
               "%0d messages to device 0 were still in the output registers at the fall",
               devs[0].dropped_after_fall
               ));

    quick_reset(2);
    abandoned_claim();
    env.finish_checks();
  endtask

  // two links fall together
  task quick_reset(int d);
    hport_tracker t;
    line_t line = host_line();
    line_t other = host_line();
    int other_dev = d + 1;
    take(d, line, StM);
    take(other_dev, other, StE);
    devs[d].fall();
    devs[other_dev].fall();
    model.drop_device(d);
    model.drop_device(other_dev);
    open_forks++;
    fork
      begin
        wait_walk(other_dev);
        open_forks--;
      end
    join_none
    wait_walk(d);
    join_forks();
    devs[d].rise();
    devs[other_dev].rise();
    wait_credits(d, 400);
    wait_credits(other_dev, 400);
    env.dev_req(d, ReqRdShared, line, t);
    env.dev_req(other_dev, ReqRdOwn, other, t);
    cycles(12);

    // early rise
    take(d, line, StM);
    devs[d].fall();
    model.drop_device(d);
    cycles(12);
    devs[d].rise();
    wait_walk(d, cfg.sf_sets >= 256);
    wait_credits(d, 400);
    env.dev_req(d, ReqRdShared, line, t);
    env.note("quick reset: done");
  endtask

  // claim abandoned by a reset
  task abandoned_claim();
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    line_t line;
    int first;
    hport_tracker t;
    while (model.owner[region] != OwnerHome) region++;
    line = region_line(region);
    take(1, line, StM);
    devs[1].hold(line);
    first = devs[1].snoops.size();
    env.claim_busy = 1;
    env.claim_region = {cfg.hbm_base, region};
    env.claim_dev = 3;
    model.owner[region] = owner_of_instance(2'd3);
    devs[3].region(ReqRegionClaim, region);
    // the walk visits every set, so the recall can come late
    wait_snoop(1, line, first, "recall", 40000);
    devs[3].fall();
    model.drop_device(3);
    cycles(20);
    open_forks++;
    fork
      begin
        wait_walk(3);
        open_forks--;
      end
    join_none
    devs[1].release_line(line);
    env.drain();
    env.claim_busy = 0;
    join_forks();
    devs[3].rise();
    wait_credits(3, 400);
    cycles(200);
    env.dev_req(0, ReqRdShared, line, t);
    env.check_registers();
    env.note("abandoned claim: done");
  endtask

  // home reset

  // traffic cut off by the reset
  task traffic();
    for (int i = 0; i < 40; i++) begin
      line_t line = host_line();
      int kind = $urandom_range(3, 0);
      case (kind)
        0: void'(env.host.read(hport_addr(line), axi_id_t'($urandom_range(AxiIds - 1, 0))));
        1:
        void'(env.host.write(
            hport_addr(
                line
            ),
            axi_id_t'($urandom_range(
                AxiIds - 1, 0
            )),
            hport_random_data(),
            hport_random_strb()
        ));
        default: void'(devs[i%Devices].request(kind == 2 ? ReqRdShared : ReqRdOwn, line));
      endcase
      env.host_written[line] = 1;
    end
    env.mem.cfg.b_late_pct = 30;
  endtask

  task home_reset();
    line_t line;
    bit err;
    hport_tracker t;
    bring_up();

    // state cleared by the reset
    env.region_msg(2, ReqRegionClaim, region_t'($urandom_range(Regions - 1, 0)), err);
    line = host_line();
    take(1, line, StM);
    env.dev_req(3, ReqRdShared, line, t);
    devs[0].raw(1, '{op: req_op_e'(3'd7), addr: host_line(), tag: '0}, 0, '0);
    model.record_error(CauseReservedOp, 0, '0);
    env.drain();
    env.check_registers(0);

    traffic();
    cycles(60);
    env.reset_home(20);
    first_cycle("mid-traffic reset");
    env.mem.cfg.b_late_pct = 0;

    // reset during the init walk
    env.reset_home(5);
    release_reset();
    cycles(12);
    env.reset_home(5);
    first_cycle("reset during the init walk");

    env.finish_checks();
  endtask

  // accesses in the first cycle after the release
  task first_cycle(string what);
    line_t read_line = host_line();
    line_t write_line = host_line();
    line_t req_line = host_line();
    hport_host_op rd;
    hport_host_op wr;
    hport_apb_xfer xfer;
    hport_tracker t;
    data_t data = hport_random_data();
    strb_t strb = hport_random_strb();
    longint released;
    int waited = 0;

    rd = env.host.read(hport_addr(read_line), axi_id_t'(3));
    rd.expect_set = 1;
    rd.expect_resp = RespOkay;
    rd.expect_data = model.value(read_line);
    wr = env.host.write(hport_addr(write_line), axi_id_t'(9), data, strb);
    wr.expect_set = 1;
    wr.expect_resp = RespOkay;
    env.host_written[write_line] = 1;
    xfer = env.apb.post(0, RegLinkState);
    foreach (devs[d]) devs[d].rise();
    t = devs[0].request(ReqRdShared, req_line);
    release_reset();
    released = env.t_reset_end;
    wait_init();

    while (!(rd.done && wr.done && t.done && xfer.done) && waited++ < 20000) cycles(1);
    if (!xfer.done || xfer.t_setup != released)
      error($sformatf(
            "%s: APB transfer of the first cycle started in cycle %0d, expected %0d",
            what,
            xfer.t_setup,
            released
            ));
    if (!rd.done || !wr.done)
      error($sformatf("%s: host accesses of the first cycle not answered", what));
    if (!t.done) error($sformatf("%s: first request of device 0 not answered", what));
    if (rd.t_addr < 0 || rd.t_addr <= released)
      error($sformatf("%s: AR taken in the first cycle", what));
    if (!t.done || t.go_err || t.grant != GrantE || t.data != model.value(req_line))
      error($sformatf("%s: first request after reset answered wrongly", what));
    if (t.t_sent != devs[0].t_first_req + 1)
      error($sformatf(
            "%s: first REQ left in cycle %0d, the first REQ credit came in %0d",
            what,
            t.t_sent,
            devs[0].t_first_req
            ));
    if (env.host.first_ready <= released)
      error($sformatf("%s: host port ready in the first cycle", what));
    model.write(write_line, hport_merge(model.value(write_line), data, strb));
    model.set_entry(req_line, 4'b0001, 1);
    foreach (devs[d]) wait_credits(d, 4000);
    env.drain();
    env.check_registers();
    env.note($sformatf("%s: done", what));
  endtask

endclass
