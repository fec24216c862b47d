class hport_test_region extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_claim_release": claim_release();
      default: found = 0;
    endcase
  endtask

  task claim_release();
    bring_up();
    refusals();
    same_cycle();
    claim_held();
    env.finish_checks();
  endtask

  task refusals();
    region_t first = region_t'($urandom_range(Regions - 1, 0));
    region_t second = first ^ 10'h155;
    bit err;
    env.region_msg(0, ReqRegionClaim, first, err);
    env.region_msg(0, ReqRegionClaim, first, err);
    env.region_msg(1, ReqRegionClaim, first, err);
    env.region_msg(1, ReqRegionRelease, first, err);
    env.region_msg(2, ReqRegionRelease, second, err);
    env.check_registers(0);
    clear_errors();
    env.region_msg(3, ReqRegionRelease, first, err);
    env.region_msg(0, ReqRegionRelease, first, err);
    env.region_msg(0, ReqRegionRelease, first, err);
    env.region_msg(3, ReqRegionClaim, first, err);
    env.region_msg(3, ReqRegionRelease, first, err);
    env.check_registers();
    env.note("refusals: done");
  endtask

  // claims in one cycle
  task same_cycle();
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    int waited = 0;
    int winner;
    bit err;
    while (model.owner[region] != OwnerHome) region++;
    devs[1].region(ReqRegionClaim, region);
    devs[2].region(ReqRegionClaim, region);
    while ((devs[1].region_open != 0 || devs[2].region_open != 0) && waited++ < 40000) cycles(1);
    if (devs[1].region_open != 0 || devs[2].region_open != 0) begin
      error("claims of one region in one cycle got no RegionAck");
      return;
    end
    if (devs[1].region_err == devs[2].region_err) begin
      error($sformatf(
            "claims of one region in one cycle answered err %0d and %0d",
            devs[1].region_err,
            devs[2].region_err
            ));
      return;
    end
    winner = devs[1].region_err ? 2 : 1;
    model.owner[region] = owner_of_instance(inst_id_t'(winner));
    model.record_error(CauseRegionRefused, 3 - winner, hport_region_base(cfg.hbm_base, region));
    env.check_registers();
    env.region_msg(winner, ReqRegionRelease, region, err);
    clear_errors();
    env.note("claims in one cycle: done");
  endtask

  // claim with lines held and write responses late
  task claim_held();
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    region_addr_t where;
    line_t mine[Devices][$];
    line_t shared;
    line_t fresh[$];
    hport_tracker t;
    hport_host_op op;
    bit err;
    longint start;
    int unsigned set;
    while (model.owner[region] != OwnerHome) region++;
    where = {cfg.hbm_base, region};

    foreach (devs[d]) begin
      for (int i = 0; i < 3; i++) begin
        line_t line = region_line(region);
        mine[d].push_back(line);
        take(d, line, i == 1 ? StE : StM);
      end
    end
    shared = region_line(region);
    share(4'b1111, shared);
    if (cfg.sf_sets <= 64) fill_region_set(region, set);
    env.drain();

    env.mem.hold_region[where] = 1;
    start = env.cycle + 1;

    // back-invalidation of a region line
    if (cfg.sf_sets <= 64) begin
      hport_victim v = null;
      int waited = 0;
      open_forks++;
      fork
        begin
          hport_tracker owned;
          env.dev_req(0, ReqRdOwn, aimed_line(2, set), owned);
          open_forks--;
        end
      join_none
      while (v == null &&
      waited++
      < 2000) begin
        cycles(1);
        foreach (env.victims[line])
        if (model.in_window(line) && line_region_addr(line) == where) v = env.victims[line];
      end
      if (v == null) error("no back-invalidation of a line of the region");
    end

    foreach (devs[d]) begin
      automatic int n = d;
      automatic line_t line = mine[d][2];
      open_forks++;
      fork
        begin
          hport_table_entry w;
          env.dev_evict(n, line, w, 1);
          open_forks--;
        end
      join_none
    end
    for (int i = 0; i < 3; i++) begin
      automatic line_t line = region_line(region);
      fresh.push_back(line);
      open_forks++;
      fork
        begin
          hport_host_op host_op;
          env.host_write(line, hport_random_data(), hport_random_strb(), host_op, -1, 0, 1);
          open_forks--;
        end
      join_none
    end
    cycles(2);
    open_forks++;
    fork
      begin
        bit claim_err;
        env.region_msg(1, ReqRegionClaim, region, claim_err);
        open_forks--;
      end
    join_none

    cycles(400);
    if (devs[1].t_region_ack > start)
      error("RegionAck while memory writes of the region had no response");
    env.mem.hold_region.delete(where);
    join_forks();
    env.check_registers();

    // owned, then released
    env.dev_req(0, ReqRdShared, mine[0][1], t);
    env.dev_req(1, ReqRdOwn, mine[1][1], t);
    env.host_read(shared, op);
    env.host_write(fresh[0], hport_random_data(), AllBytes, op);
    env.region_msg(1, ReqRegionRelease, region, err);
    env.dev_req(3, ReqRdShared, shared, t);
    env.host_read(fresh[1], op);
    env.note("claim with lines held: done");
  endtask

  // full set of region lines
  task automatic fill_region_set(region_t region, output int unsigned set);
    line_t probe = region_line(region, 2);
    int guard = 0;
    set = model.set_of(probe);
    take(3, probe, StM);
    while (model.set_fill(
        probe
    ) < int'(SfWays) &&
    guard++
    < 4000) begin
      line_t line = model.aim(region_line(region, 2), 2, set);
      if (model.filter.exists(line)) continue;
      take(guard % Devices, line, StM);
    end
  endtask

endclass
