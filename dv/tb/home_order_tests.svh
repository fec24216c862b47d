// read order within one id while the first read waits for a table entry
class chc_test_read_order extends chc_test_table_wait;

  localparam int unsigned OrderMisses = 104;
  localparam int unsigned OrderId = 48;
  localparam int unsigned WriteId = 56;
  localparam int unsigned ParkCheck = 100;
  localparam int unsigned SnoopWait = 1000;
  localparam int unsigned GoWait = 20;
  localparam int unsigned FillWait = 200;
  localparam int unsigned WriteWait = 2000;
  localparam int unsigned TrialWait = 2000;
  localparam int unsigned DelayStep = 4;
  localparam int unsigned FinishWait = 40000;
  localparam int unsigned ReadA = 0;
  localparam int unsigned ReadB = 1;
  localparam int unsigned Write = 2;

  int unsigned miss_count;
  int order[3];
  longint accepted_at[3];
  longint done_at[3];
  int trial_handles[$];

  // totals over the trials
  int unsigned trials;
  int unsigned parked;
  int unsigned waiting_at_b;
  int unsigned waiting_at_write;
  int unsigned early_requests;
  int unsigned outcomes[2][2];

  function new(chc_bhome home);
    super.new(home, "read_order_one_id");
  endfunction

  // 24 sets of bank 0, or all sets of a small build
  function int unsigned warm_count();
    return `CHC_SETS > 16 ? 24 : `CHC_SETS;
  endfunction

  function int unsigned warm_set(int unsigned k);
    return `CHC_SETS > 16 ? k * (`CHC_SETS / 32) : k;
  endfunction

  function bit accepted(int handle);
    bit done;
    realtime when;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    cluster.axi_result(handle, done, when, resp, rdata, times);
    return when >= 0;
  endfunction

  function void note_order();
    bit err;
    foreach (order[i]) begin
      if (order[i] < 0) continue;
      if (accepted_at[i] < 0 && accepted(order[i])) accepted_at[i] = monitor.now;
      if (done_at[i] < 0 && is_done(order[i], err)) done_at[i] = monitor.now;
    end
  endfunction

  task order_step();
    wait_scan(1);
    note_order();
  endtask

  // no response by that cycle
  function bit open_at(int unsigned index, longint cycle);
    return cycle >= 0 && (done_at[index] < 0 || done_at[index] > cycle);
  endfunction

  function int version_of(data_t value, data_t versions[$]);
    foreach (versions[v]) if (value === versions[v]) return v;
    return -1;
  endfunction

  function bit all_done();
    return count_done(misses) == misses.size() && count_done(trial_handles) == trial_handles.size();
  endfunction

  // read data as a version of the line
  function int read_version(string what, int unsigned index, addr_t addr, data_t versions[$]);
    bit done;
    realtime when;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    int version;
    cluster.axi_result(order[index], done, when, resp, rdata, times);
    if (!done || rdata.size() != 1) begin
      fail($sformatf("%s of %h with id %0d did not complete", what, addr, OrderId));
      return -1;
    end
    if (resp[0] != RespOkay) begin
      fail($sformatf("%s of %h with id %0d answered %s", what, addr, OrderId, resp[0].name()));
      return -1;
    end
    version = version_of(rdata[0], versions);
    if (version < 0)
      fail($sformatf(
           "%s of %h with id %0d returned %h, which the line never held (V0 %h, V1 %h)",
           what,
           addr,
           OrderId,
           rdata[0],
           versions[0],
           versions[1]
           ));
    return version;
  endfunction

  function string version_name(int version);
    return version < 0 ? "no version" : $sformatf("V%0d", version);
  endfunction

  // every way of the warm sets in M
  task warm_up_sets();
    chc_race_op writes[$];
    chc_race_op op;
    bit ok;

    for (int unsigned k = 0; k < warm_count(); k++) begin
      for (int tag = 0; tag < Ways; tag++) begin
        start_write(inst, set_line(0, warm_set(k), tag), 0, op);
        writes.push_back(op);
      end
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 20000, "write of a warm set", ok);
      if (ok && writes[i].err) fail($sformatf("write %0d of the warm sets answered SLVERR", i));
    end
    wait_quiet();
  endtask

  // misses fill the table, WbAck withheld
  task fill_order_table(output int unsigned waiting_count);
    longint start_cycle;
    int unsigned requests = 0;
    int waiting[$];

    monitor.clear();
    scanned = 0;
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    last_eviction = start_cycle;
    for (int unsigned i = 0; i < OrderMisses; i++) begin
      addr_t addr = set_line(0, warm_set(i % miss_count), Ways + i / miss_count);
      missed.push_back(addr);
      misses.push_back(issue(1'b0, addr, i % MissIds));
    end
    while (monitor.now - last_eviction < QuietCycles && monitor.now - start_cycle < 40000)
      wait_scan(1);

    foreach (missed[i]) requests += has_request(missed[i]);
    waiting_reads(waiting);
    waiting_count = waiting.size();
    $display(
        "%s: %0d evictions (%0d dirty) from cycle %0d to %0d, %0d requests, %0d answered, %0d WbAcks held, %0d misses wait",
        name, evictions, dirty_evictions, start_cycle, last_eviction, requests, count_done(misses),
        home.held_wbacks[inst].size(), waiting.size());
    if (evictions != TableFill || dirty_evictions != evictions)
      fail($sformatf(
           "%0d evictions (%0d dirty) before the table stopped, expected %0d DirtyEvicts",
           evictions,
           dirty_evictions,
           TableFill
           ));
    if (requests != evictions)
      fail($sformatf(
           "%0d misses sent their request, expected one for each of the %0d evictions",
           requests,
           evictions
           ));
    if (waiting.size() != OrderMisses - TableFill)
      fail(
          $sformatf(
          "%0d misses wait for a table entry, expected %0d", waiting.size(), OrderMisses - TableFill
          ));
  endtask

  // one pass over new line X and M line Y of its set
  task trial(int unsigned number, int unsigned delay, output bit finished);
    int unsigned others = warm_count() - miss_count;
    int unsigned x_set = warm_set(miss_count + number % others);
    addr_t x = set_line(0, x_set, Ways + number / others);
    addr_t y = set_line(0, x_set, number / others);
    string what = $sformatf("trial %0d", number);
    data_t y_value;
    data_t versions[$];
    chc_race_op host;
    chc_race_event snoop;
    chc_race_event answer;
    chc_race_event invalid;
    chc_race_event request;
    chc_race_event go;
    chc_race_event beat;
    longint a_issued;
    longint b_issued;
    longint write_issued;
    int unsigned requests_before_b = 0;
    bit a_parked;
    bit a_waits_at_b;
    bit a_waits_at_write;
    int a_version;
    int b_version;
    int waited;
    bit ok;

    foreach (order[i]) begin
      order[i] = -1;
      accepted_at[i] = -1;
      done_at[i] = -1;
    end
    finished = 0;

    // read A waits for a table entry
    versions.push_back(value_of(x));
    a_issued = monitor.now;
    order[ReadA] = issue(1'b0, x, OrderId);
    while (monitor.now < a_issued + ParkCheck) order_step();
    a_parked = accepted_at[ReadA] >= 0 && done_at[ReadA] < 0 &&
        monitor.find_req(inst, line_of(x), a_issued) == null && evictions == TableFill;
    repeat (delay) order_step();

    // host write of Y, SnpInv, way to I
    y_value = value_of(y);
    start_host(2, y, host);
    snoop  = null;
    answer = null;
    waited = 0;
    while (answer == null && waited < SnoopWait) begin
      order_step();
      waited++;
      if (snoop == null) snoop = monitor.find_snp(inst, line_of(y), host.t_start);
      if (snoop != null) answer = monitor.find_srsp(inst, snoop.snp.tag, snoop.cycle);
    end

    // read B right after the answer
    b_issued = monitor.now;
    order[ReadB] = issue(1'b0, x, OrderId);

    // The write goes in at the GO or data beat of X, so that it reaches the bank after B's fill
    // and before read A leaves the park. With no request for X it goes in GoWait cycles after B.
    request = null;
    go = null;
    beat = null;
    while (1) begin
      order_step();
      if (request == null) request = monitor.find_req(inst, line_of(x), b_issued);
      if (request == null) begin
        if (accepted_at[ReadB] >= 0 && monitor.now >= accepted_at[ReadB] + GoWait) break;
        if (monitor.now >= b_issued + FillWait) break;
        continue;
      end
      if (go == null) go = monitor.find_rsp(inst, RspGo, request.req.tag, request.cycle);
      if (beat == null) beat = monitor.find_fdat(inst, request.req.tag, request.cycle);
      if (go != null || beat != null || monitor.now >= request.cycle + FillWait) break;
    end
    write_issued = monitor.now;
    order[Write] = issue(1'b1, x, WriteId);
    versions.push_back(latest[line_of(x)]);
    trial_handles.push_back(order[ReadA]);
    trial_handles.push_back(order[ReadB]);
    trial_handles.push_back(order[Write]);
    waited = 0;
    while (done_at[Write] < 0 && waited < WriteWait) begin
      order_step();
      waited++;
    end

    // reads done, WbAck still withheld
    waited = 0;
    while ((done_at[ReadA] < 0 || done_at[ReadB] < 0) && waited < TrialWait) begin
      order_step();
      waited++;
    end
    finished = done_at[ReadA] >= 0 && done_at[ReadB] >= 0 && done_at[Write] >= 0;

    // case reached
    if (snoop != null) invalid = monitor.find_tag(inst, line_of(y), snoop.cycle, int'(StI));
    if (accepted_at[ReadB] >= 0)
      foreach (monitor.events[inst][i]) begin
        chc_race_event entry = monitor.events[inst][i];
        bit for_x = entry.kind == RaceReq && entry.req.addr == line_of(x);
        if (for_x && entry.req.op inside {ReqRdShared, ReqRdOwn} && entry.cycle >= a_issued &&
            entry.cycle <= accepted_at[ReadB])
          requests_before_b++;
      end
    a_waits_at_b = a_parked && accepted_at[ReadB] > accepted_at[ReadA] &&
        requests_before_b == 0 && open_at(ReadA, accepted_at[ReadB]);
    a_waits_at_write = a_waits_at_b && done_at[Write] >= 0 && open_at(ReadA, done_at[Write]);
    trials++;
    parked += a_parked;
    waiting_at_b += a_waits_at_b;
    waiting_at_write += a_waits_at_write;
    early_requests += requests_before_b != 0;
    $display(
        "%s: %s, delay %0d, X %h, Y %h: A accepted %0d, SnpInv answer %0d, B accepted %0d, request %0d GO %0d data %0d, write issued %0d B %0d, R of A %0d and B %0d%s",
        name, what, delay, x, y, accepted_at[ReadA], answer == null ? -1 : answer.cycle,
        accepted_at[ReadB], request == null ? -1 : request.cycle, go == null ? -1 : go.cycle,
        beat == null ? -1 : beat.cycle, write_issued, done_at[Write], done_at[ReadA],
        done_at[ReadB], a_waits_at_write ? ", A waited throughout" : "");

    if (!a_parked) fail($sformatf("%s: read A of %h did not wait for a table entry", what, x));
    if (snoop == null || answer == null) begin
      fail($sformatf(
           "%s: host write of %h at %0d: %s within %0d cycles",
           what,
           y,
           host.t_start,
           snoop == null ? "no snoop" : "no snoop response",
           SnoopWait
           ));
    end else begin
      if (snoop.snp.op != SnpInv)
        fail($sformatf("%s: host write of %h snooped with %s", what, y, snoop.snp.op.name()));
      check_answer(answer, $sformatf("%s: SnpInv of %h", what, y), SrspRspI, 1'b1, y_value);
    end
    if (invalid == null) fail($sformatf("%s: the way of %h did not go to I", what, y));
    if (go != null && go.rsp.grant != GrantE)
      fail($sformatf("%s: the home granted %s for %h", what, go.rsp.grant.name(), x));
    if (!finished) begin
      fail($sformatf(
           "%s: reads of %h and the write not done within %0d cycles: A %0d, B %0d, write %0d",
           what,
           x,
           TrialWait,
           done_at[ReadA],
           done_at[ReadB],
           done_at[Write]
           ));
      return;
    end

    // B sees the line as A saw it, or newer
    a_version = read_version($sformatf("%s: read A", what), ReadA, x, versions);
    b_version = read_version($sformatf("%s: read B", what), ReadB, x, versions);
    if (a_version < 0 || b_version < 0) return;
    outcomes[a_version][b_version]++;
    if (b_version < a_version)
      fail($sformatf(
           "%s: read B of %h with id %0d, accepted at %0d after read A at %0d, returned V%0d after read A returned V%0d",
           what,
           x,
           OrderId,
           accepted_at[ReadB],
           accepted_at[ReadA],
           b_version,
           a_version
           ));
    wait_done(host, 2000, $sformatf("%s: host write", what), ok);
    if (ok && host.refused) fail($sformatf("%s: host write of %h refused", what, y));
  endtask

  task body();
    int unsigned waiting_count;
    int unsigned park;
    longint released;
    int waited;
    bit finished;

    start();
    cluster.set_ready(inst, 100, 100);
    miss_count = warm_count() - (`CHC_SETS > 16 ? 8 : 4);
    $display("%s: %0d sets of bank 0 in M, misses on the first %0d, read order on the last %0d",
             name, warm_count(), miss_count, warm_count() - miss_count);
    warm_up_sets();
    fill_order_table(waiting_count);

    // Read A leaves the park at its first turn after the snoop wakes it, which depends on its
    // place there, so the snoop moves by DelayStep cycles per trial over one turn of the park.
    park = waiting_count + 1;
    for (int unsigned delay = 0; delay < park; delay += DelayStep) begin
      trial(trials, delay, finished);
      if (!finished) break;
    end
    scan();
    $display("%s: COUNT trials %0d", name, trials);
    $display("%s: COUNT read_a_parked %0d", name, parked);
    $display("%s: COUNT read_a_waiting_at_b_accept %0d", name, waiting_at_b);
    $display("%s: COUNT read_a_waiting_at_write_done %0d", name, waiting_at_write);
    $display("%s: COUNT requests_for_x_before_b_accept %0d", name, early_requests);
    $display("%s: COUNT outcome_v0_v0 %0d", name, outcomes[0][0]);
    $display("%s: COUNT outcome_v0_v1 %0d", name, outcomes[0][1]);
    $display("%s: COUNT outcome_v1_v1 %0d", name, outcomes[1][1]);
    $display("%s: COUNT outcome_v1_v0 %0d", name, outcomes[1][0]);
    $display("%s: COUNT evictions %0d wbacks %0d", name, evictions, wbacks);
    if (waiting_at_write == 0)
      fail($sformatf(
           "in none of %0d trials did read A wait while read B was accepted and the write completed",
           trials
           ));
    if (evictions != TableFill || wbacks != 0)
      fail($sformatf(
           "%0d evictions and %0d WbAcks during the trials, expected %0d and 0",
           evictions,
           wbacks,
           TableFill
           ));

    // release and drain
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    released = monitor.now;
    waited   = 0;
    while (!all_done() && waited < FinishWait) begin
      wait_scan(1);
      waited++;
    end
    waited = 0;
    while ((evictions < OrderMisses || wbacks < evictions) && waited < 20000) begin
      wait_scan(1);
      waited++;
    end
    $display("%s: WbAcks released at %0d, %0d evictions and %0d WbAcks by %0d", name, released,
             evictions, wbacks, monitor.now);
    foreach (misses[i])
      check_read_data(misses[i], missed[i], $sformatf("miss id %0d", i % MissIds));
    foreach (trial_handles[i]) begin
      bit err;
      if (!is_done(trial_handles[i], err))
        fail($sformatf("access %0d of trial %0d never completed", i % 3, i / 3));
      else if (err) fail($sformatf("access %0d of trial %0d answered an error", i % 3, i / 3));
    end
    if (evictions != OrderMisses || wbacks != evictions)
      fail($sformatf(
           "table did not drain: %0d evictions, expected %0d, %0d WbAcks",
           evictions,
           OrderMisses,
           wbacks
           ));
    wait_quiet();
    if (home.held_wbacks[inst].size() != 0)
      fail($sformatf("%0d WbAcks still held", home.held_wbacks[inst].size()));
    read_back();
    home.print_stats();
  endtask

endclass

function automatic chc_home_test chc_order_test_create(string name, chc_bhome home);
  case (name)
    "read_order_one_id": begin
      chc_test_read_order t = new(home);
      return t;
    end
    default: return null;
  endcase
endfunction
