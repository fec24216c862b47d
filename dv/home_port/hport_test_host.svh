class hport_test_host extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_every_slverr": every_slverr();
      "host_read_fairness": read_fairness();
      default: found = 0;
    endcase
  endtask

  task every_slverr();
    bring_up();
    illegal_bursts();
    exclusive();
    owned_region();
    memory_errors();
    same_cycle();
    outstanding();
    id_order();
    env.finish_checks();
  endtask

  function hport_host_op pool_read(line_t line, axi_id_t id);
    hport_host_op op = env.host.read(
        hport_addr(
            line
        ) | addr_t'($urandom_range(
            63, 0
        )),
        id,
        0,
        6,
        axi_burst_e'($urandom_range(
            2, 0
        )),
        $urandom_range(
            3, 0) == 0
    );
    op.pool = 1;
    return op;
  endfunction

  function hport_host_op pool_write(line_t line, axi_id_t id, int w_delay = 0);
    hport_host_op op = env.host.write(
        hport_addr(
            line
        ) | addr_t'($urandom_range(
            63, 0
        )),
        id,
        hport_random_data(),
        hport_random_strb(),
        0,
        6,
        axi_burst_e'($urandom_range(
            2, 0
        )),
        $urandom_range(
            3, 0
        ) == 0,
        $urandom_range(
            2, 0
        ),
        w_delay
    );
    op.pool = 1;
    op.expect_set = 1;
    op.expect_resp = RespOkay;
    env.host_written[line] = 1;
    return op;
  endfunction

  task wait_ops(ref hport_host_op ops[$], input string what, input int limit = 20000);
    int waited = 0;
    forever begin
      bit all = 1;
      foreach (ops[i]) if (!ops[i].done) all = 0;
      if (all) return;
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: accesses still open after %0d cycles", what, limit));
        env.dump();
        return;
      end
    end
  endtask

  // illegal burst forms
  task illegal_bursts();
    int lens[] = '{1, 3, 15, 255, 0, 0, 0, 0, 0, 0, 0, 2, 7, 1};
    int sizes[] = '{6, 6, 6, 6, 0, 1, 2, 3, 4, 5, 7, 3, 5, 7};
    hport_host_op ops[$];
    line_t lines[$];
    longint start = env.cycle + 1;
    foreach (lens[f]) begin
      for (int write = 0; write < 2; write++) begin
        line_t line = host_line();
        hport_host_op op;
        axi_id_t id = axi_id_t'($urandom_range(AxiIds - 1, 0));
        axi_burst_e burst = axi_burst_e'($urandom_range(2, 0));
        if (write)
          op = env.host.write(
              hport_addr(
                  line
              ) + addr_t'($urandom_range(
                  63, 0
              )),
              id,
              hport_random_data(),
              hport_random_strb(),
              lens[f],
              sizes[f],
              burst,
              $urandom_range(
                  1, 0
              ),
              $urandom_range(
                  2, 0)
          );
        else
          op = env.host.read(
              hport_addr(
                  line
              ) + addr_t'($urandom_range(
                  63, 0
              )),
              id,
              lens[f],
              sizes[f],
              burst,
              $urandom_range(
                  1, 0)
          );
        op.expect_set  = 1;
        op.expect_resp = RespSlvErr;
        ops.push_back(op);
        lines.push_back(line);
      end
    end

    // legal writes with odd last flags and no strobe
    for (int i = 0; i < 4; i++) begin
      line_t line = host_line();
      hport_host_op op = env.host.write(
          hport_addr(
              line
          ),
          axi_id_t'($urandom_range(
              AxiIds - 1, 0
          )),
          hport_random_data(),
          i == 3 ? '0 : hport_random_strb(),
          0,
          6,
          BurstIncr,
          0,
          1
      );
      op.pool = 1;
      op.expect_set = 1;
      op.expect_resp = RespOkay;
      env.host_written[line] = 1;
      ops.push_back(op);
    end
    wait_ops(ops, "illegal bursts");
    foreach (lines[i])
      if (env.mem.count(lines[i], 0, start) + env.mem.count(lines[i], 1, start) != 0)
        error($sformatf("illegal burst to line %h reached memory", lines[i]));
    foreach (ops[i])
      if (ops[i].write && ops[i].done && ops[i].w_beats != int'(ops[i].ax.len) + 1)
        error($sformatf("write with len %0d took %0d W beats", ops[i].ax.len, ops[i].w_beats));

    // read back
    ops.delete();
    foreach (lines[i]) ops.push_back(pool_read(lines[i], axi_id_t'($urandom_range(AxiIds - 1, 0))));
    wait_ops(ops, "reads after illegal bursts");
    env.note("illegal bursts done");
  endtask

  // exclusive accesses
  task exclusive();
    hport_host_op op;
    line_t line = host_line();
    line_t held = host_line();
    env.host_write(line, hport_random_data(), hport_random_strb(), op, -1, 1);
    env.host_read(line, op, -1, 1);
    take(1, held, StM);
    env.host_read(held, op, -1, 1);
    env.host_write(held, hport_random_data(), hport_random_strb(), op, -1, 1);
    env.host_read(held, op, -1, 1);
    env.note("exclusive accesses done");
  endtask

  // device-owned region
  task owned_region();
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    line_t line = region_line(region);
    hport_host_op op;
    hport_host_op burst;
    bit err;
    longint start;
    env.host_write(line, hport_random_data(), hport_random_strb(), op);
    env.region_msg(2, ReqRegionClaim, region, err);
    start = env.cycle + 1;
    env.host_read(line, op);
    env.host_write(line, hport_random_data(), AllBytes, op);
    burst = env.host.read(hport_addr(line), axi_id_t'(5), 3, 6);
    burst.expect_set = 1;
    burst.expect_resp = RespSlvErr;
    env.wait_host("illegal burst to an owned line", burst);
    if (env.mem.count(line, 0, start) + env.mem.count(line, 1, start) != 0)
      error($sformatf("access to line %h of an owned region reached memory", line));
    env.region_msg(2, ReqRegionRelease, region, err);
    env.host_read(line, op);
    env.note("owned region done");
  endtask

  // memory errors
  task memory_errors();
    line_t bad_read = host_line();
    line_t dec_read = region_line(region_t'($urandom_range(Regions - 1, 0)));
    line_t bad_write = host_line();
    hport_host_op op;
    env.mem.read_fail[bad_read]   = RespSlvErr;
    env.mem.read_fail[dec_read]   = RespDecErr;
    env.mem.write_fail[bad_write] = RespSlvErr;
    env.host_read(bad_read, op);
    env.host_read(dec_read, op);
    env.host_write(bad_write, hport_random_data(), hport_random_strb(), op);
    env.mem.read_fail.delete();
    env.mem.write_fail.delete();
    env.host_read(bad_read, op);
    env.host_read(bad_write, op);
    env.note("memory errors done");
  endtask

  // read and write accepted together
  task same_cycle();
    int hits = 0;
    for (int attempt = 0; attempt < 40 && hits < 6; attempt++) begin
      line_t line = host_line();
      hport_host_op w;
      hport_host_op r;
      hport_host_op ops[$];
      int mode = attempt % 2;
      while (!env.host.idle()) cycles(1);
      cycles(2);
      w = pool_write(line, axi_id_t'($urandom_range(AxiIds - 1, 0)), 2 * mode);
      r = pool_read(line, axi_id_t'($urandom_range(AxiIds - 1, 0)));
      r.addr_not_before = env.cycle + 2 * mode;
      ops = '{w, r};
      wait_ops(ops, "read and write of one line");
      if (w.t_accept == r.t_addr) hits++;
    end
    if (hits == 0) error("no read and write of one line were accepted in the same cycle");
    env.note($sformatf("same-cycle read and write: %0d hits", hits));
  endtask

  // outstanding limits
  task outstanding();
    hport_host_op ops[$];
    line_t lines[$];
    for (int i = 0; i < 40; i++) lines.push_back(host_line());
    env.host.hold_r = 1;
    env.host.hold_b = 1;
    for (int i = 0; i < 40; i++)
      ops.push_back(pool_read(lines[i], axi_id_t'($urandom_range(AxiIds - 1, 0))));
    for (int i = 0; i < 40; i++)
      ops.push_back(pool_write(lines[(i+7)%40], axi_id_t'($urandom_range(AxiIds - 1, 0))));
    cycles(600);
    if (env.host.reads_open != int'(HostReads))
      error(
          $sformatf(
          "host port: %0d reads accepted with R held, expected %0d", env.host.reads_open, HostReads
          ));
    if (env.host.writes_open != int'(HostWrites))
      error($sformatf(
            "host port: %0d writes accepted with B held, expected %0d",
            env.host.writes_open,
            HostWrites
            ));
    env.host.hold_r = 0;
    env.host.hold_b = 0;
    wait_ops(ops, "outstanding limit");
    env.note("outstanding limits done");
  endtask

  // per-ID order
  task id_order();
    hport_host_op ops[$];
    line_t lines[$];
    int saved_r = env.host.r_ready_pct;
    int saved_b = env.host.b_ready_pct;
    for (int i = 0; i < 24; i++) lines.push_back(host_line());
    env.host.r_ready_pct = 55;
    env.host.b_ready_pct = 55;
    for (int i = 0; i < 600; i++) begin
      axi_id_t id = axi_id_t'($urandom_range(
          3, 0
      ) == 0 ? $urandom_range(
          AxiIds - 1, 0
      ) : $urandom_range(
          5, 0
      ));
      line_t line = lines[$urandom_range(lines.size()-1, 0)];
      int kind = $urandom_range(19, 0);
      if (kind < 9) begin
        ops.push_back(pool_read(line, id));
      end else if (kind < 18) begin
        ops.push_back(pool_write(line, id, $urandom_range(2, 0)));
      end else begin
        hport_host_op op;
        if (kind == 18) op = env.host.read(hport_addr(line), id, $urandom_range(4, 1), 6);
        else
          op = env.host.write(
              hport_addr(line), id, hport_random_data(), AllBytes, 0, $urandom_range(5, 0)
          );
        op.expect_set  = 1;
        op.expect_resp = RespSlvErr;
        ops.push_back(op);
      end
      if ($urandom_range(3, 0) == 0) cycles($urandom_range(3, 0));
      while (env.host.ar_q.size() + env.host.aw_q.size() > 8) cycles(1);
    end
    wait_ops(ops, "per-ID order", 60000);
    env.host.r_ready_pct = saved_r;
    env.host.b_ready_pct = saved_b;
    env.note($sformatf(
             "per-ID order done, at most %0d reads and %0d writes open",
             env.host.max_reads_open,
             env.host.max_writes_open
             ));
  endtask

  // one read of slice 3 inside bursts of reads of slices 0 to 2

  // memory AR of the read's line, or -1
  function longint issued_at(hport_host_op op);
    hport_mem_op issued;
    if (op.t_addr < 0) return -1;
    issued = env.mem.first_read(op.line(), op.t_addr);
    return issued == null ? -1 : issued.t_addr;
  endfunction

  // Bound of the loaded wait. The read head loader is round robin over the four slices, so a read
  // waiting for its load is passed only by slices that lie between the last loaded slice and its
  // own, one load per cycle. The three loads of the microarchitecture include the case in which
  // the waiting slice was itself the last one loaded. Here slices 0 to 2 are always loaded after
  // the previous read of slice 3, so at most two loads go ahead of it, and nothing after the load
  // is shared with them. A loader that puts slice 3 last lets three loads pass whenever slices 0
  // to 2 come free in three cycles in a row, which the bursts bring about.
  localparam int LoadsAhead = 2;

  task read_fairness();
    localparam int Samples = 24;
    hport_host_op targets[$];
    hport_host_op stream[$];
    hport_host_op ops[$];
    longint stream_load[$];
    int unloaded = 0;
    int worst = 0;
    int crowded_total = 0;
    int waits[int];
    bring_up();
    foreach (env.mem.ar_always[s]) env.mem.ar_always[s] = 1;

    // unloaded path of slice 3
    for (int i = 0; i < 4; i++) begin
      hport_host_op op = pool_read(host_line(3), axi_id_t'(AxiIds - 1));
      ops = '{op};
      wait_ops(ops, "unloaded read of slice 3");
      if (issued_at(op) < 0) error("unloaded read of slice 3 did not reach its memory port");
      else if (int'(issued_at(op) - op.t_addr) > unloaded)
        unloaded = int'(issued_at(op) - op.t_addr);
    end

    // bursts of 31 reads, one AR per cycle, against one read per slice every four cycles at best
    for (int k = 0; k < Samples; k++) begin
      int ahead = $urandom_range(HostReads - 3, 16);
      while (!env.host.idle()) cycles(1);
      cycles($urandom_range(6, 2));
      for (int i = 0; i < HostReads - 1; i++) begin
        if (i == ahead) targets.push_back(pool_read(host_line(3), axi_id_t'(AxiIds - 1)));
        stream.push_back(pool_read(host_line((i + k) % 3), axi_id_t'($urandom_range(AxiIds - 2, 0))
                         ));
      end
    end
    ops = targets;
    foreach (stream[i]) ops.push_back(stream[i]);
    wait_ops(ops, "bursts of reads");

    // Place each load the unloaded load-to-AR time before the memory AR. That time does not
    // grow here, because each slice pipeline holds one host read and every memory AR is ready.
    foreach (stream[i]) begin
      longint issued = issued_at(stream[i]);
      if (issued < 0)
        error($sformatf("read of line %h never reached its memory port", stream[i].line()));
      stream_load.push_back(issued < 0 ? -1 : issued - (unloaded - 1));
    end

    foreach (targets[k]) begin
      longint issued = issued_at(targets[k]);
      int loaded;
      if (issued < 0) begin
        error("a read of slice 3 inside a burst never reached its memory port");
        continue;
      end
      loaded = int'(issued - targets[k].t_addr);

      // cycles of the wait in which each of slices 0 to 2 had a read accepted and not loaded
      for (longint c = targets[k].t_addr + 1; c <= issued - (unloaded - 1); c++) begin
        bit [2:0] queued = '0;
        foreach (stream[i])
        if (stream[i].t_addr < c && stream_load[i] > c) queued[line_slice(stream[i].line())] = 1'b1;
        if (&queued) crowded_total++;
      end
      if (!waits.exists(loaded)) waits[loaded] = 0;
      waits[loaded]++;
      if (loaded > worst) worst = loaded;
      if (loaded > unloaded + LoadsAhead)
        error($sformatf(
              "read of slice 3 accepted in cycle %0d reached memory after %0d cycles, unloaded %0d, bound %0d",
              targets[k].t_addr,
              loaded,
              unloaded,
              unloaded + LoadsAhead
              ));
    end

    begin
      string spread = "";
      foreach (waits[w]) spread = {spread, $sformatf(" %0d:%0d", w, waits[w])};
      $display(
          "MEASURE host_read_fairness slice 3 AR to memory AR: unloaded %0d, loaded worst %0d of %0d reads (bound %0d), loaded waits%s; slices 0 to 2 all had reads waiting for their load in %0d cycles of those waits",
          unloaded, worst, targets.size(), unloaded + LoadsAhead, spread, crowded_total);
    end
    if (crowded_total < Samples)
      error($sformatf(
            "slices 0 to 2 all had reads waiting for their load in only %0d cycles of %0d waits",
            crowded_total,
            Samples
            ));
    env.finish_checks();
  endtask

endclass
