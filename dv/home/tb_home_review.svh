// the failing cases of the plan's review, each driven at the ports

// snoop data written to memory with a late response, and the line read again at once by another
// device and by the host; the memory model flags a read or write of the line, or a reuse of the
// transaction's index, before that response
class tb_home_test_hr1 extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency = 20;
    env.cfg.mem_jitter = 10;
    env.cfg.b_latency = 150;
    env.cfg.b_jitter = 150;
    env.cfg.b_late_pct = 30;
    env.cfg.b_late_max = 400;
  endfunction

  virtual task body();
    int unsigned rounds = scaled(24);
    for (int unsigned n = 0; n < rounds; n++) begin
      int a, b, c;
      line_t line = fresh_line(n % Slices);
      line_t others[$];
      pick_devices(a, b, c);
      env.dirty_line(a, line);

      // other lines keep the indexes cycling, so that a freed index is soon reused
      for (int k = 0; k < 6; k++) others.push_back(fresh_line(n % Slices));
      fork
        env.fetch_line(b, line);
        begin
          env.wait_cycles($urandom_range(0, 6));
          if (n % 2) env.fetch_line(c, line);
          else env.dirty_line(c, line);
        end
        begin
          env.wait_cycles($urandom_range(0, 10));
          host_check(line);
        end
        begin
          foreach (others[k]) begin
            automatic int j = k;
            fork
              if (j % 2) env.dirty_line(j % Devices, others[j]);
              else env.fetch_line(j % Devices, others[j]);
            join_none
          end
          wait fork;
        end
      join
    end
  endtask
endclass

// the table full of waiters on lines of one filter set, so that a woken waiter needs a
// back-invalidation while new requests take the free entries
class tb_home_test_hr2 extends tb_home_test;
  line_t lines[$];
  longint unsigned table_full_seen;
  longint unsigned back_inval_while_full;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency = 300;
    env.cfg.mem_jitter = 100;
    env.cfg.b_latency = 50;
    env.cfg.b_jitter = 100;
  endfunction

  // back-invalidations that start within 64 cycles of a table-full event of the same slice
  task watch_full();
    longint last_full[Slices];
    foreach (last_full[s]) last_full[s] = -1000;
    forever begin
      @(posedge env.ctl.clk_i);
      for (int s = 0; s < Slices; s++) begin
        if (env.ctl.evt[s].table_full === 1'b1) begin
          last_full[s] = env.model.now;
          table_full_seen++;
        end
        if (env.ctl.evt[s].back_inval === 1'b1 && env.model.now - last_full[s] < 64)
          back_inval_while_full++;
      end
    end
  endtask

  // lines of slice 0 on eight filter sets, twice as many as the sets hold; every device
  // reads and writes all of them in its own order, so that its 64 trackers and those of the
  // others keep more requests open at the slice than it has entries, many on the same lines
  virtual task body();
    line_t base = area & ~line_t'((1 << 24) - 1);
    int unsigned first = $urandom_range(env.aim.sets - 1);
    for (int k = 0; k < 8; k++) begin
      int unsigned set = (first + k * 3) % env.aim.sets;
      for (int n = 0; n < 32; n++) begin
        line_t line = env.aim.line_of(base, 0, set, n, n / env.aim.sets + 4 * k + 1);
        if (env.aim.check(line, 0, set)) lines.push_back(line);
      end
    end
    fork
      watch_full();
    join_none
    fork
      begin
        for (int d = 0; d < Devices; d++) begin
          automatic int dev = d;
          fork
            for (int r = 0; r < scaled(3); r++) begin
              line_t order[$] = lines;
              order.shuffle();
              foreach (order[k]) begin
                chc_axi_txn t = env.line_txn(r == 1 && k % 3 == dev % 3, order[k]);
                env.random_data(t, 0);
                env.agent[dev].wait_room();
                env.agent[dev].submit(t);
              end
            end
          join_none
        end
        wait fork;
      end
      for (int k = 0; k < 96; k++) begin
        chc_axi_txn t = env.line_txn(k % 3 == 0, lines[$urandom_range(lines.size() - 1)]);
        env.random_data(t, 1);
        env.host_submit(t);
      end
    join
    foreach (env.agent[d]) env.agent[d].wait_idle();
    env.host.wait_idle();
  endtask

  virtual task finish();
    memory_at_speed();
    read_back(lines, 8);
  endtask

  virtual function void check();
    $display("COUNT table_full_events %0d", table_full_seen);
    $display("COUNT back_inval_near_full_table %0d", back_inval_while_full);
    expect_at_least("table-full events", env.links.evt_total(9), 1);
    expect_at_least("back-invalidations", env.links.evt_total(0), 1);
    expect_at_least("chained waiters", env.links.evt_total(5), 1);
    expect_at_least("back-invalidations next to a full table", back_inval_while_full, 1);
  endfunction
endclass

// a claim while lines of its region are in every device, in dirty evictions, in host writes and
// in back-invalidations, with memory write responses held late; the new owner then reads the
// region from hbm, and the memory model flags a read that passes a write without response
class tb_home_test_hr3 extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.b_latency = 200;
    env.cfg.b_jitter = 200;
    env.cfg.b_late_pct = 40;
    env.cfg.b_late_max = 600;
  endfunction

  virtual task body();
    for (int unsigned n = 0; n < scaled(3); n++) claim_round(n);
  endtask

  task claim_round(int unsigned n);
    int owner = n % Devices;
    region_t region = region_t'(line_region(window) + 16 + n);
    line_t base = {env.cfg.hbm_base, region, 15'h0};
    int unsigned set = $urandom_range(env.aim.sets - 1);
    line_t lines[$];
    bit refused;
    bit stop_traffic = 0;

    // lines of the region on one filter set of each slice, more than the set holds
    for (int s = 0; s < Slices; s++)
    for (int k = 0; k < 24; k++) begin
      line_t line = env.aim.line_of(base, s, set, k, 0);
      if (env.aim.check(line, s, set)) lines.push_back(line);
    end
    foreach (lines[k]) begin
      if (k % 3 == 0) env.dirty_line(k % Devices, lines[k]);
      else env.fetch_line(k % Devices, lines[k]);
    end

    // traffic of the other devices and the host on the region while the claim runs; a request
    // crossing the claim may be served or refused
    fork
      begin
        env.wait_cycles($urandom_range(0, 40));
        env.flip(owner, region, owner_of_instance(inst_id_t'(owner)), 0, refused);
        stop_traffic = 1;
      end
      begin
        for (int d = 0; d < Devices; d++) begin
          automatic int dev = d;
          if (dev != owner)
            fork
              while (!stop_traffic) begin
                chc_axi_txn t = env.line_txn($urandom_range(1), lines[$urandom_range(lines.size()-1)]);
                env.random_data(t, 1);
                t.lenient = 1;
                env.agent[dev].submit(t);
                env.agent[dev].wait_done(t);
                env.drop_if_refused(t);
              end
            join_none
        end
        wait fork;
      end
      while (!stop_traffic) begin
        chc_axi_txn t = env.line_txn($urandom_range(1), lines[$urandom_range(lines.size()-1)]);
        env.random_data(t, 1);
        t.lenient = 1;
        host_submit_lenient(t);
        env.host.wait_done(t);
        env.drop_if_refused(t);
      end
    join
    foreach (env.agent[d]) env.agent[d].wait_idle();

    // the new owner reads every line straight from hbm
    foreach (lines[k]) env.fetch_line(owner, lines[k]);
    foreach (lines[k]) env.dirty_line(owner, lines[k]);
    env.flip(owner, region, OwnerHome, 0, refused);
    read_back(lines);
  endtask

  // SLVERR is allowed while the claim runs
  function void host_submit_lenient(chc_axi_txn t);
    t.expected_slverr.delete();
    t.expected_slverr.push_back(env.host_refused(t.beat_line(0)));
    env.host.submit(t);
  endfunction
endclass

// a same-line request sent in each cycle around the end of the transaction ahead of it; the
// scripted link sends the second request at a chosen offset from the first one's GO
class tb_home_test_hr4 extends tb_home_test;
  int unsigned span = 12;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.raw_mode = 1;
    env.cfg.mem_latency = 40;
    env.cfg.mem_jitter = 0;
    env.cfg.mem_ready_pct = 100;
    env.cfg.b_latency = 20;
    env.cfg.b_jitter = 0;
    env.cfg.b_late_pct = 0;
  endfunction

  // cycles from a device's REQ at the home's port to its GO, with nothing else running
  task measure(int d, bit write, output longint cycles);
    line_t line = fresh_line();
    longint sent;
    while (env.links.requests[d].size() != 0) env.wait_cycles(1);
    fork
      if (write) env.dirty_line(d, line);
      else env.fetch_line(d, line);
      begin
        while (!request_open(d, line, sent)) env.wait_cycles(1);
      end
    join
    cycles = env.links.last_go[d][line] - sent;
  endtask

  function bit request_open(int d, line_t line, output longint sent);
    foreach (env.links.requests[d][t])
    if (env.links.requests[d][t].line == line) begin
      sent = env.links.requests[d][t].sent;
      return 1;
    end
    return 0;
  endfunction

  virtual task body();
    longint unsigned chained_before = env.links.evt_total(5);
    int tag = 0;
    memory_fixed();
    for (int variant = 0; variant < 4; variant++) begin
      bit write = variant[0];
      req_op_e op = variant[1] ? ReqRdOwn : ReqRdShared;
      longint round_trip;
      measure(variant % 3, write, round_trip);
      $display("hr4: variant %0d, %0d cycles from REQ to GO", variant, round_trip);
      for (int offset = -int'(span); offset <= int'(span); offset++) begin
        line_t line = fresh_line();
        longint sent;
        int d = variant % 3;
        fork
          if (write) env.dirty_line(d, line);
          else env.fetch_line(d, line);
          begin
            while (!request_open(d, line, sent)) env.wait_cycles(1);
            env.raw.send(op, line, tag, sent + round_trip + offset);
            while (!env.raw.request_done(tag)) env.wait_cycles(1);
          end
        join
        tag = (tag + 1) % 64;

        // the scripted link gives the line back, so that the next round starts clean
        if (env.raw.holds(line)) begin
          env.raw.send(ReqCleanEvict, line, tag);
          while (!env.raw.idle_now()) env.wait_cycles(1);
          env.raw.lines.delete(line);
        end
      end
    end
    $display("COUNT hr4_chained %0d", env.links.evt_total(5) - chained_before);
    expect_at_least("requests chained around the end of a transaction",
                    env.links.evt_total(5) - chained_before, 1);
  endtask

  function void memory_fixed();
    env.memory.fixed_latency = 1;
  endfunction
endclass

// a device held in reset for long while the others and the host want the lines it held
class tb_home_test_hr5 extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual task body();
    int target = $urandom_range(Devices - 1);
    int unsigned hold = scaled(20000);
    line_t lines[$];
    longint reset_end;
    longint last_done = 0;
    for (int k = 0; k < 32; k++) lines.push_back(fresh_line(k % Slices));
    foreach (lines[k]) begin
      if (k % 2) env.dirty_line(target, lines[k]);
      else env.fetch_line(target, lines[k]);
    end
    foreach (lines[k]) if (k % 4 == 0) env.fetch_line((target + 1) % Devices, lines[k]);

    fork
      env.reset_device(target, hold);
      begin
        env.wait_cycles(20);
        for (int d = 0; d < Devices; d++) begin
          automatic int dev = d;
          if (dev != target)
            fork
              foreach (lines[k]) begin
                if ((k + dev) % 3 == 0) env.dirty_line(dev, lines[k]);
                else env.fetch_line(dev, lines[k]);
              end
            join_none
        end
        foreach (lines[k]) if (k % 5 == 0) host_check(lines[k]);
        wait fork;
        last_done = env.model.now;
      end
    join_any
    while (env.link[target].rst_n !== 1'b1) env.wait_cycles(1);
    reset_end = env.model.now;
    if (last_done == 0 || last_done >= reset_end)
      fail($sformatf("the other agents finished in cycle %0d, the reset of device %0d ended in cycle %0d",
                     last_done, target, reset_end));
    wait fork;
    env.wait_ready();
    foreach (lines[k]) env.fetch_line(target, lines[k]);
  endtask
endclass

// a device's link falls while reads of its requests are open at slow memory; the other devices
// and the host then fill the slice's table, and the device asks for the same lines again on the
// same ids, while those reads are still out. The memory model flags a read on an index whose
// read is still open, and the scoreboard any data that reaches the wrong request.
class tb_home_test_hr6 extends tb_home_test;
  localparam int unsigned Discarded = 40;

  int unsigned rounds = 2;
  line_t all_lines[$];
  longint unsigned open_at_fall;
  longint unsigned table_full_while_open;
  longint unsigned reads_while_open;
  longint unsigned asked_again_while_open;

  function new(tb_home_env env);
    super.new(env);
    void'($value$plusargs("ROUNDS=%d", rounds));
  endfunction

  virtual function void configure();
    env.cfg.mem_latency = 800;
    env.cfg.mem_jitter = 200;
  endfunction

  function bit read_open(int s, int id, line_t line);
    if (!env.memory.open_reads[s].exists(id)) return 0;
    foreach (env.memory.open_reads[s][id][k]) if (env.memory.open_reads[s][id][k] == line) return 1;
    return 0;
  endfunction

  function int unsigned count_open(int s, bit lines[line_t]);
    int unsigned count = 0;
    foreach (env.memory.open_reads[s][id])
    foreach (env.memory.open_reads[s][id][k])
    if (lines.exists(env.memory.open_reads[s][id][k])) count++;
    return count;
  endfunction

  function bit asking(int d, line_t line);
    foreach (env.links.requests[d][t]) if (env.links.requests[d][t].line == line) return 1;
    return 0;
  endfunction

  // every other device and the host read and write new lines of the slice, more than its
  // table holds
  task flood(int fallen, int s);
    fork
      begin
        for (int d = 0; d < Devices; d++) begin
          automatic int dev = d;
          if (dev != fallen)
            fork
              begin
                for (int k = 0; k < Trackers; k++) begin
                  chc_axi_txn t = env.line_txn(k % 4 == 3, fresh_line(s));
                  if (t.write) env.random_data(t, 1);
                  all_lines.push_back(t.beat_line(0));
                  env.agent[dev].submit(t);
                end
                env.agent[dev].wait_idle();
              end
            join_none
        end
        for (int k = 0; k < HostReads; k++) begin
          chc_axi_txn t = env.line_txn(0, fresh_line(s));
          all_lines.push_back(t.beat_line(0));
          env.host_submit(t);
        end
        wait fork;
        env.host.wait_idle();
      end
    join
  endtask

  // the discarded reads until the last has its data, with memory holding every read response
  // until the device has asked for a quarter of the lines again
  task watch(int fallen, int s, line_t discarded[int], longint unsigned reads_at_fall);
    bit again[line_t];
    longint fall = env.model.now;
    env.memory.hold_r_until = env.memory.now + 1000000;
    while (discarded.size() != 0) begin
      int gone[$];
      @(posedge env.ctl.clk_i);
      if (env.ctl.evt[s].table_full === 1'b1) table_full_while_open++;
      foreach (discarded[id]) begin
        if (!read_open(s, id, discarded[id])) gone.push_back(id);
        else if (!again.exists(discarded[id]) && asking(fallen, discarded[id])) again[discarded[id]] = 1;
      end
      foreach (gone[k]) discarded.delete(gone[k]);
      if (env.memory.hold_r_until > env.memory.now &&
          (again.size() >= Discarded / 4 || env.model.now - fall > 10000))
        env.memory.hold_r_until = 0;
    end
    env.memory.hold_r_until = 0;
    asked_again_while_open += again.size();
    reads_while_open += env.memory.reads[s] - reads_at_fall;
    $display("hr6: device %0d fell in cycle %0d, its last discarded read of slice %0d answered in cycle %0d, %0d lines asked again before",
             fallen, fall, s, env.model.now, again.size());
  endtask

  task round();
    int fallen = $urandom_range(Devices - 1);
    int s = $urandom_range(Slices - 1);
    bit asked[line_t];
    line_t lines[$];
    line_t discarded[int];
    longint start;
    for (int k = 0; k < Discarded; k++) begin
      line_t line = fresh_line(s);
      lines.push_back(line);
      all_lines.push_back(line);
      asked[line] = 1;
    end
    foreach (lines[k]) env.agent[fallen].submit(env.line_txn(0, lines[k], k));

    // most of them at memory, then the fall
    start = env.model.now;
    while (count_open(s, asked) < Discarded * 3 / 4 && env.model.now - start < 5000) env.wait_cycles(1);
    foreach (env.memory.open_reads[s][id])
    foreach (env.memory.open_reads[s][id][k])
    if (asked.exists(env.memory.open_reads[s][id][k])) discarded[id] = env.memory.open_reads[s][id][k];
    open_at_fall += discarded.size();
    fork
      begin
        env.reset_device(fallen, 100);
        foreach (lines[k]) env.agent[fallen].submit(env.line_txn(0, lines[k], k));
        env.agent[fallen].wait_idle();
      end
      begin
        while (env.link[fallen].link_active === 1'b1) env.wait_cycles(1);
        flood(fallen, s);
      end
      watch(fallen, s, discarded, env.memory.reads[s]);
    join
    env.wait_ready();
  endtask

  virtual task body();
    for (int unsigned n = 0; n < rounds; n++) round();
  endtask

  virtual task finish();
    memory_at_speed();
    read_back(all_lines, 16);
  endtask

  virtual function void check();
    $display("COUNT hr6_reads_open_at_fall %0d", open_at_fall);
    $display("COUNT hr6_table_full_while_open %0d", table_full_while_open);
    $display("COUNT hr6_slice_reads_while_open %0d", reads_while_open);
    $display("COUNT hr6_asked_again_while_open %0d", asked_again_while_open);
    expect_at_least("reads of the fallen device open at memory at its fall", open_at_fall,
                    rounds * Discarded / 2);
    expect_at_least("table-full events while discarded reads were open", table_full_while_open, 1);
    expect_at_least("reads of the slice issued while discarded reads were open", reads_while_open,
                    rounds * Trackers);
    expect_at_least("lines asked for again while their discarded read was open",
                    asked_again_while_open, rounds);
  endfunction
endclass
