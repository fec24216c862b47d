class hport_test_filter extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_backinval": backinval();
      default: found = 0;
    endcase
  endtask

  task backinval();
    int unsigned sets[$];
    bring_up();
    index();
    // one set per case
    for (int i = 0; i < 6; i++) sets.push_back($urandom_range(cfg.sf_sets - 1, 0));
    while (sets[4] == sets[2]) sets[4] = $urandom_range(cfg.sf_sets - 1, 0);
    while (sets[5] == sets[0]) sets[5] = $urandom_range(cfg.sf_sets - 1, 0);
    one_holder(0, sets[0], StM);
    one_holder(3, sets[1], StE);
    several_holders(1, sets[2]);
    meets_eviction(2, sets[3]);
    request_waits(1, sets[4]);
    all_locked(0, sets[5]);
    env.finish_checks();
  endtask

  // index cross-check
  task index();
    for (int i = 0; i < 4000; i++) begin
      line_t line = {$urandom(), $urandom()};
      if (model.set_of(line) != sf_set_of(line, model.set_bits))
        error($sformatf(
              "set of line %h: ours %h, chc_home_pkg::sf_set_of %h",
              line,
              model.set_of(
                  line
              ),
              sf_set_of(
                  line, model.set_bits
              )
              ));
    end
    for (int i = 0; i < 200; i++) begin
      int unsigned set = $urandom_range(cfg.sf_sets - 1, 0);
      int unsigned slice = $urandom_range(Slices - 1, 0);
      line_t line = aimed_line(slice, set);
      if (sf_set_of(line, model.set_bits) != sf_set_t'(set) || line_slice(line) != slice_t'(slice))
        error($sformatf(
              "line %h aimed at slice %0d set %0d lands in slice %0d set %0d",
              line,
              slice,
              set,
              line_slice(
                  line
              ),
              sf_set_of(
                  line, model.set_bits
              )
              ));
    end
  endtask

  // fill a set
  task fill_set(int unsigned slice, int unsigned set, ref line_t lines[$], input line_state_e state,
                input bit [Devices-1:0] mask);
    line_t probe = aimed_line(slice, set);
    while (model.set_fill(
        probe
    ) < int'(SfWays)) begin
      line_t line = aimed_line(slice, set);
      lines.push_back(line);
      if (state == StS) share(mask, line);
      else take(holder_of(mask, lines.size()), line, state);
    end
  endtask

  function int holder_of(bit [Devices-1:0] mask, int n);
    int found[$];
    for (int d = 0; d < Devices; d++) if (mask[d]) found.push_back(d);
    return found[n%found.size()];
  endfunction

  // one holder per line
  task one_holder(int unsigned slice, int unsigned set, line_state_e state);
    hport_tracker t;
    line_t lines[$];
    longint unsigned earlier = model.cnt_back_inval;
    fill_set(slice, set, lines, state, 4'b1111);
    for (int i = 0; i < 3; i++) env.dev_req(i, ReqRdShared, aimed_line(slice, set), t);
    env.drain();
    if (model.cnt_back_inval != earlier + 3)
      error(
          $sformatf(
          "%0d back-invalidations for three new lines of a full set", model.cnt_back_inval - earlier
          ));
    env.check_registers(0);
    env.note($sformatf("one holder in %s: done", state.name()));
  endtask

  // three holders per line
  task several_holders(int unsigned slice, int unsigned set);
    hport_tracker t;
    line_t lines[$];
    fill_set(slice, set, lines, StS, 4'b1101);
    env.dev_req(1, ReqRdOwn, aimed_line(slice, set), t);
    env.dev_req(0, ReqRdShared, aimed_line(slice, set), t);
    env.drain();
    env.check_registers(0);
    env.note("several holders: done");
  endtask

  // victim evicted as its snoop arrives
  task meets_eviction(int unsigned slice, int unsigned set);
    hport_tracker t;
    line_t lines[$];
    int earlier = env.snoop_evictions.size();
    longint start;
    fill_set(slice, set, lines, StM, 4'b0100);
    start = env.cycle + 1;
    foreach (lines[i]) devs[2].evict_on_snoop[lines[i]] = 1;
    env.dev_req(0, ReqRdOwn, aimed_line(slice, set), t);
    env.drain();
    if (env.snoop_evictions.size() != earlier + 1) begin
      error($sformatf(
            "%0d evictions met the back-invalidation, expected one",
            env.snoop_evictions.size() - earlier
            ));
    end else begin
      hport_table_entry w = env.snoop_evictions[$];
      if (!w.done)
        error($sformatf("eviction of line %h that met its back-invalidation got no WbAck", w.line));
      if (env.mem.count(w.line, 1, start) != 0 || env.mem.count(w.line, 1, start, 1) != 1)
        error($sformatf(
              "line %h written %0d times by the eviction that met its back-invalidation and %0d times by the back-invalidation",
              w.line,
              env.mem.count(
                  w.line, 1, start
              ),
              env.mem.count(
                  w.line, 1, start, 1
              )
              ));
      model.cnt_stale++;
    end
    devs[2].evict_on_snoop.delete();
    env.check_registers(0);
    env.note("back-invalidation meets an eviction: done");
  endtask

  // request for the victim line
  task request_waits(int unsigned slice, int unsigned set);
    line_t lines[$];
    line_t victim;
    line_t probe = aimed_line(slice, set);
    hport_victim v = null;
    int first = env.snoop_log.size();
    int waited = 0;
    longint start;
    fill_set(slice, set, lines, StM, 4'b0001);
    devs[0].hold_all = 1;
    open_forks++;
    fork
      begin
        hport_tracker t;
        env.dev_req(3, ReqRdShared, aimed_line(slice, set), t);
        open_forks--;
      end
    join_none
    while (v == null &&
    waited++
    < 3000) begin
      cycles(1);
      foreach (env.victims[line]) if (model.same_set(line, probe)) v = env.victims[line];
    end
    if (v == null) begin
      error("no back-invalidation for a request into a full set");
      devs[0].hold_all = 0;
      join_forks();
      return;
    end
    victim = v.line;
    start  = env.cycle + 1;
    model.write(victim, v.data);
    open_forks++;
    fork
      begin
        hport_tracker t;
        env.dev_req(2, ReqRdShared, victim, t);
        open_forks--;
      end
    join_none
    cycles(300);
    if (answered(2, victim, start))
      error($sformatf("request for line %h answered while its back-invalidation waited", victim));
    devs[0].hold_all = 0;
    join_forks();
    env.note("request for the victim: done");
  endtask

  // every way of the set locked
  task all_locked(int unsigned slice, int unsigned set);
    line_t lines[$];
    line_t waiting_line = aimed_line(slice, set);
    line_t same_slice = aimed_line(slice, (set + 1) % cfg.sf_sets);
    line_t other_slice = host_line((slice + 1) % Slices);
    longint start;
    int waited = 0;
    fill_set(slice, set, lines, StM, 4'b0100);
    devs[2].hold_all = 1;
    foreach (lines[i]) begin
      automatic line_t line = lines[i];
      automatic int requester = i % 2 ? 0 : 1;
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(requester, ReqRdOwn, line, t);
          open_forks--;
        end
      join_none
    end
    while (devs[2].snoops.size() == 0 && waited++ < 2000) cycles(1);
    cycles(100);
    start = env.cycle + 1;
    for (int i = 0; i < 3; i++) begin
      automatic line_t line = i == 0 ? waiting_line : i == 1 ? same_slice : other_slice;
      open_forks++;
      fork
        begin
          hport_tracker t;
          env.dev_req(3, ReqRdShared, line, t);
          open_forks--;
        end
      join_none
      cycles(2);
    end
    cycles(300);
    if (!answered(3, other_slice, start))
      error("request to another slice waited behind a set with every way locked");
    if (answered(3, waiting_line, start))
      error("request into a set with every way locked was answered");
    if (answered(3, same_slice, start))
      error("request behind one waiting for a locked set was answered");
    if (devs[3].req_credits != int'(ReqCredits) - 2)
      error($sformatf(
            "device 3 holds %0d REQ credits with two requests waiting, expected %0d",
            devs[3].req_credits,
            ReqCredits - 2
            ));
    devs[2].hold_all = 0;
    join_forks();
    env.note("every way locked: done");
  endtask

endclass
