// read misses that wait for a table entry of bank 0 hold up no other read of that bank
class chc_test_table_wait extends chc_test_table_full;

  localparam int unsigned AnswerBound = 64;
  localparam int unsigned DrainLimit = 40000;

  function new(chc_bhome home, string name);
    super.new(home, name, 1'b0);
  endfunction

  // the longest time from a request leaving the instance to its GO and data beat arriving
  function int unsigned round_trip();
    int unsigned jitter = home.cfg.jitter_on() ? home.cfg.jitter : 0;
    return home.cfg.latency_in() + home.cfg.latency_out() + 2 * jitter + home.cfg.fdat_skew;
  endfunction

  function bit has_request(addr_t addr);
    return monitor.count_req(inst, line_of(addr)) != 0;
  endfunction

  function int unsigned set_of_miss(int unsigned index);
    return miss_set(index % miss_sets);
  endfunction

  // misses that took no table entry, so they sent no request and wait in the cache
  function void waiting_reads(ref int found[$]);
    bit err;
    found.delete();
    foreach (misses[i]) if (!is_done(misses[i], err) && !has_request(missed[i])) found.push_back(i);
  endfunction

  function void note_reads(int handles[$], ref longint accepted[$], ref longint ended[$]);
    bit err;
    foreach (handles[i]) begin
      if (accepted[i] < 0) begin
        bit done;
        realtime when;
        axi_resp_e resp[$];
        data_t rdata[$];
        realtime times[$];
        cluster.axi_result(handles[i], done, when, resp, rdata, times);
        if (when >= 0) accepted[i] = monitor.now;
      end
      if (ended[i] < 0 && is_done(handles[i], err)) ended[i] = monitor.now;
    end
  endfunction

  function void check_read_data(int handle, addr_t addr, string what);
    bit done;
    realtime accepted;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    cluster.axi_result(handle, done, accepted, resp, rdata, times);
    if (!done || rdata.size() != 1) fail($sformatf("%s of %h did not complete", what, addr));
    else if (resp[0] != RespOkay)
      fail($sformatf("%s of %h answered %s", what, addr, resp[0].name()));
    else if (rdata[0] !== value_of(addr))
      fail($sformatf("%s of %h returned %h, expected %h", what, addr, rdata[0], value_of(addr)));
  endfunction

  // warm-up and misses of the full-table test, with WbAck withheld from here on
  task fill_table();
    longint start_cycle;
    longint full_cycle;
    int unsigned requests = 0;
    int waiting[$];

    start();
    miss_sets = `CHC_SETS > 16 ? 16 : `CHC_SETS - 1;
    held_set = `CHC_SETS > 16 ? 1 : `CHC_SETS - 1;
    $display("%s: read misses on %0d sets of bank 0, held lines in set %0d, home round trip %0d",
             name, miss_sets, held_set, round_trip());
    warm_up();

    monitor.clear();
    scanned = 0;
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    last_eviction = start_cycle;
    for (int unsigned i = 0; i < Misses; i++) begin
      addr_t addr = set_line(0, miss_set(i % miss_sets), Ways + i / miss_sets);
      missed.push_back(addr);
      misses.push_back(issue(1'b0, addr, i % MissIds));
    end
    while (monitor.now - last_eviction < QuietCycles && monitor.now - start_cycle < 40000)
      wait_scan(1);
    full_cycle = monitor.now;

    foreach (missed[i]) requests += has_request(missed[i]);
    waiting_reads(waiting);
    $display(
        "%s: %0d evictions from cycle %0d to %0d, none in the %0d cycles to %0d; %0d requests, %0d WbAcks held, %0d misses wait",
        name, evictions, start_cycle, last_eviction, full_cycle - last_eviction, full_cycle,
        requests, home.held_wbacks[inst].size(), waiting.size());
    $display("%s: misses waiting (line/id):%s", name, waiting_misses());
    if (evictions != TableFill)
      fail($sformatf("%0d evictions before the table stopped taking entries, expected %0d",
                     evictions, TableFill));
    if (home.held_wbacks[inst].size() != evictions)
      fail($sformatf("home holds %0d WbAcks for %0d evictions", home.held_wbacks[inst].size(),
                     evictions));
    if (requests != evictions)
      fail($sformatf("%0d misses sent their request, expected one for each of the %0d evictions",
                     requests, evictions));
    if (waiting.size() != Misses - TableFill)
      fail($sformatf("%0d misses wait for a table entry, expected %0d", waiting.size(),
                     Misses - TableFill));
  endtask

  // WbAcks go out, then every access and eviction completes
  task drain(int unsigned expected_evictions, int others[$]);
    longint released;
    longint done_at;
    int waited = 0;

    home.hold_grants[inst] = 0;
    home.release_grants(inst);
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    released = monitor.now;
    while ((count_done(misses) < Misses || count_done(others) < others.size()) &&
           waited < DrainLimit) begin
      wait_scan(1);
      waited++;
    end
    foreach (misses[i]) begin
      bit err;
      if (!is_done(misses[i], err))
        fail($sformatf("read of %h with id %0d never completed", missed[i], i % MissIds));
      else if (err)
        fail($sformatf("read of %h with id %0d answered with an error", missed[i], i % MissIds));
    end
    foreach (others[i]) begin
      bit err;
      if (!is_done(others[i], err)) fail($sformatf("read %0d of the test never completed", i));
    end

    done_at = monitor.now;

    waited = 0;
    while ((evictions < expected_evictions || wbacks < evictions) && waited < 20000) begin
      wait_scan(1);
      waited++;
    end
    $display("%s: WbAcks released at %0d, reads done by %0d, %0d evictions and %0d WbAcks by %0d",
             name, released, done_at, evictions, wbacks, monitor.now);
    if (evictions != expected_evictions || wbacks != evictions)
      fail($sformatf("table did not drain: %0d evictions, expected %0d, %0d WbAcks", evictions,
                     expected_evictions, wbacks));
    wait_quiet();
    if (home.held_wbacks[inst].size() != 0)
      fail($sformatf("%0d WbAcks still held", home.held_wbacks[inst].size()));
    read_back();
    home.print_stats();
  endtask

endclass

// more reads of one new line than its miss can take, while the table is full
class chc_test_table_joined_read extends chc_test_table_wait;

  localparam int unsigned JoinReads = 8;
  localparam int unsigned JoinFirstId = 48;
  localparam int unsigned ListPlaces = 5;
  localparam int unsigned GoHold = 200;
  localparam int unsigned RequestLimit = 500;

  function new(chc_bhome home);
    super.new(home, "table_full_joined_read");
  endfunction

  task body();
    addr_t joined;
    int reads[$];
    longint issued;
    longint accepted[$];
    longint ended[$];
    chc_race_event request;
    chc_race_event go;
    chc_race_event beat;
    rtl_event_t merges[$];
    int unsigned joins = 0;
    int unsigned before_release = 0;
    int unsigned late = 0;
    longint released = -1;
    longint fill_at = -1;
    int waited;

    fill_table();

    // the new line takes an invalid way of the held set, so its miss evicts nothing
    joined = set_line(0, held_set, HeldPerBank);
    void'(value_of(joined));
    chc_rtl_trace::clear(inst);
    chc_rtl_trace::enabled = 1;
    home.hold_grants[inst] = 1;
    issued = monitor.now;
    for (int unsigned n = 0; n < JoinReads; n++) begin
      reads.push_back(issue(1'b0, joined, JoinFirstId + n));
      accepted.push_back(-1);
      ended.push_back(-1);
    end

    waited = 0;
    request = monitor.find_req(inst, line_of(joined), issued);
    while (request == null && waited < RequestLimit) begin
      wait_scan(1);
      note_reads(reads, accepted, ended);
      waited++;
      request = monitor.find_req(inst, line_of(joined), issued);
    end

    if (request == null) begin
      fail($sformatf("%0d reads of %h issued at %0d, no request by %0d while WbAck is withheld",
                     JoinReads, joined, issued, monitor.now));
    end else begin
      // the GO stays at the home long enough for every read to reach the bank
      while (monitor.now < request.cycle + GoHold) begin
        wait_scan(1);
        note_reads(reads, accepted, ended);
      end
      if (!home.grant_held(inst, line_of(joined)))
        fail($sformatf("the GO of %h was not held at the home", joined));
      if (home.held_grants[inst].size() != 1)
        fail($sformatf("%0d GOs held for the instance, expected only that of %h",
                       home.held_grants[inst].size(), joined));
      foreach (accepted[n]) before_release += accepted[n] >= 0 && ended[n] < 0;
      home.release_grant(inst, line_of(joined));
      home.hold_grants[inst] = 0;
      released = monitor.now;

      waited = 0;
      while ((go == null || beat == null) && waited < 200) begin
        go = monitor.find_rsp(inst, RspGo, request.req.tag, released);
        beat = monitor.find_fdat(inst, request.req.tag, released);
        wait_scan(1);
        note_reads(reads, accepted, ended);
        waited++;
      end
      if (go == null || beat == null) begin
        fail($sformatf("GO of %h released at %0d, %s by %0d", joined, released,
                       go == null ? "no GO" : "no data beat", monitor.now));
      end else begin
        fill_at = max_of(go.cycle, beat.cycle);
        while (count_done(reads) < reads.size() && monitor.now < fill_at + 4 * AnswerBound) begin
          wait_scan(1);
          note_reads(reads, accepted, ended);
        end
      end
    end

    chc_rtl_trace::find(inst, RtlMerge, 0, -1, merges);
    foreach (merges[i]) joins += merges[i].line == line_of(joined) && !merges[i].write;
    chc_rtl_trace::enabled = 0;
    scan();
    $display(
        "%s: %0d reads of %h issued at %0d, request at %0d, %0d reads in the instance at the GO release at %0d, %0d joined the miss, GO and data in by %0d",
        name, JoinReads, joined, issued, request == null ? -1 : request.cycle, before_release,
        released, joins, fill_at);
    foreach (reads[n]) begin
      string seen = ended[n] < 0 ? $sformatf("no R by %0d", monitor.now) :
          $sformatf("R at %0d", ended[n]);
      $display("%s: read id %0d accepted at %0d, %s", name, JoinFirstId + n, accepted[n], seen);
      if (fill_at < 0) continue;
      if (ended[n] >= 0 && ended[n] <= fill_at + AnswerBound) continue;
      late++;
      fail($sformatf("read of %h with id %0d, GO and data in by %0d, %s, bound %0d cycles",
                     joined, JoinFirstId + n, fill_at, seen, AnswerBound));
    end

    // the situation: a full list and reads beyond it, all while the table is full
    if (before_release != JoinReads)
      fail($sformatf("%0d of %0d reads were accepted and waiting at the GO release",
                     before_release, JoinReads));
    if (joins != ListPlaces - 1)
      fail($sformatf("%0d reads joined the miss of %h, expected a full list of %0d", joins,
                     joined, ListPlaces - 1));
    if (wbacks != 0) fail($sformatf("%0d WbAcks reached the instance", wbacks));
    if (evictions != TableFill)
      fail($sformatf("%0d evictions with the table full, expected %0d", evictions, TableFill));
    if (monitor.count_req(inst, line_of(joined)) != 1)
      fail($sformatf("%0d requests for %h while WbAck was withheld, expected 1",
                     monitor.count_req(inst, line_of(joined)), joined));
    $display("%s: %0d of %0d reads of %h within %0d cycles of the GO and data, WbAcks seen %0d",
             name, fill_at < 0 ? 0 : JoinReads - late, JoinReads, joined, AnswerBound, wbacks);

    drain(Misses, reads);
    foreach (reads[n]) check_read_data(reads[n], joined, $sformatf("read id %0d", JoinFirstId + n));
    if (monitor.count_req(inst, line_of(joined)) != 1)
      fail($sformatf("%0d requests for %h in the test, expected 1",
                     monitor.count_req(inst, line_of(joined)), joined));
  endtask

endclass

// a snoop frees a way of a set whose reads wait for a table entry
class chc_test_table_invalidated extends chc_test_table_wait;

  localparam int unsigned SnoopLimit = 1000;

  function new(chc_bhome home);
    super.new(home, "table_full_invalidated");
  endfunction

  // a waiting read whose R no older read of its ID holds back
  function bit leads_its_id(int index);
    bit err;
    for (int j = 0; j < index; j++)
      if (j % MissIds == index % MissIds && !is_done(misses[j], err)) return 0;
    return 1;
  endfunction

  // a set of bank 0 whose waiting reads all lead their ID, and an M line still in it
  function bit choose(ref int set_reads[$], output addr_t dirty, output int unsigned set);
    int waiting[$];
    waiting_reads(waiting);
    foreach (waiting[w]) begin
      bit all_lead = 1;
      set = set_of_miss(waiting[w]);
      set_reads.delete();
      foreach (waiting[v]) begin
        if (set_of_miss(waiting[v]) != set) continue;
        set_reads.push_back(waiting[v]);
        all_lead &= leads_its_id(waiting[v]);
      end
      if (!all_lead) continue;
      for (int way = 0; way < Ways; way++) begin
        longint key = monitor.way_key(0, line_of(set_line(0, set, 0)), way_t'(way));
        line_t line;
        if (!monitor.way_line[inst].exists(key) || monitor.way_state[inst][key] != StM) continue;
        line = monitor.way_line[inst][key];
        for (int tag = 0; tag < Ways; tag++) begin
          if (line_of(set_line(0, set, tag)) != line) continue;
          dirty = set_line(0, set, tag);
          return 1;
        end
      end
    end
    return 0;
  endfunction

  task body();
    int set_reads[$];
    int none[$];
    addr_t dirty;
    int unsigned set;
    data_t held_data;
    chc_race_op host;
    chc_race_event snoop;
    chc_race_event answer;
    chc_race_event invalid;
    chc_race_event request;
    int taker = -1;
    longint taker_end = -1;
    int unsigned snoops = 0;
    int unsigned answers = 0;
    int unsigned bound;
    longint after;
    bit err;
    bit ok;

    fill_table();
    bound = round_trip() + AnswerBound;
    if (!choose(set_reads, dirty, set)) begin
      fail("no set of bank 0 with waiting reads that lead their id and a line still in M");
      drain(Misses, none);
      return;
    end
    held_data = value_of(dirty);
    begin
      string text = "";
      foreach (set_reads[i])
        text = {text, $sformatf(" %h/%0d", missed[set_reads[i]], set_reads[i] % MissIds)};
      $display("%s: set %0d of bank 0, reads waiting (line/id):%s, host writes M line %h", name,
               set, text, dirty);
    end

    // the host write makes the home send SnpInv, and the M way goes to I
    after = monitor.now;
    start_host(2, dirty, host);
    wait_answer(inst, line_of(dirty), after, SnoopLimit, snoop, answer);
    if (snoop == null || answer == null) begin
      fail($sformatf("host write of %h at %0d: %s within %0d cycles", dirty, after,
                     snoop == null ? "no snoop" : "no snoop response", SnoopLimit));
      drain(Misses, none);
      return;
    end
    if (snoop.snp.op != SnpInv)
      fail($sformatf("host write of %h snooped with %s", dirty, snoop.snp.op.name()));
    check_answer(answer, $sformatf("SnpInv of %h", dirty), SrspRspI, 1'b1, held_data);
    wait_tag(inst, line_of(dirty), snoop.cycle, StI, 100, invalid);

    // one waiting read of the set takes the way, with WbAck still withheld
    while (monitor.now < answer.cycle + bound) begin
      wait_scan(1);
      if (taker < 0)
        foreach (set_reads[i]) begin
          request = monitor.find_req(inst, line_of(missed[set_reads[i]]), answer.cycle);
          if (request != null) begin
            taker = set_reads[i];
            break;
          end
        end
      if (taker >= 0 && taker_end < 0 && is_done(misses[taker], err)) taker_end = monitor.now;
      if (taker_end >= 0) break;
    end
    scan();
    foreach (monitor.events[inst][i]) begin
      chc_race_event entry = monitor.events[inst][i];
      if (entry.cycle < after) continue;
      snoops += entry.kind == RaceSnp && entry.snp.addr == line_of(dirty);
      answers += entry.kind == RaceSrsp && entry.srsp.tag == snoop.snp.tag;
    end
    $display(
        "%s: host write at %0d, %s at %0d, %s%s at %0d, way to I at %0d; %0d snoops and %0d answers for the line",
        name, after, snoop.snp.op.name(), snoop.cycle, answer.srsp.op.name(),
        answer.srsp.has_data ? " with data" : "", answer.cycle,
        invalid == null ? -1 : invalid.cycle, snoops, answers);

    // the situation: one snoop, answered once, leaving an invalid way in the set
    if (snoops != 1 || answers != 1)
      fail($sformatf("%0d snoops and %0d answers for %h, expected one of each", snoops, answers,
                     dirty));
    if (invalid == null)
      fail($sformatf("no way of %h went to I within 100 cycles of the snoop at %0d", dirty,
                     snoop.cycle));
    if (taker < 0) begin
      fail($sformatf("no waiting read of set %0d sent its request by %0d, %0d cycles after the %s",
                     set, monitor.now, monitor.now - answer.cycle, answer.srsp.op.name()));
    end else begin
      string seen = taker_end < 0 ? $sformatf("not by %0d", monitor.now) :
          $sformatf("at %0d, %0d cycles after the answer", taker_end, taker_end - answer.cycle);
      $display("%s: read of %h with id %0d sent its request at %0d, R %s, bound %0d cycles", name,
               missed[taker], taker % MissIds, request.cycle, seen, bound);
      if (taker_end < 0)
        fail($sformatf("read of %h with id %0d sent its request at %0d, no R by %0d, bound %0d",
                       missed[taker], taker % MissIds, request.cycle, monitor.now, bound));
    end
    if (wbacks != 0) fail($sformatf("%0d WbAcks reached the instance", wbacks));
    if (evictions != TableFill)
      fail($sformatf("%0d evictions with the table full, expected %0d", evictions, TableFill));

    wait_done(host, 2000, "host write", ok);
    if (ok && host.refused) fail($sformatf("host write of %h refused", dirty));

    // the read that takes the free way, now or after the release, evicts nothing
    drain(invalid == null ? Misses : Misses - 1, none);
  endtask

endclass

function automatic chc_home_test chc_table_wait_test_create(string name, chc_bhome home);
  case (name)
    "table_full_joined_read": begin
      chc_test_table_joined_read t = new(home);
      return t;
    end
    "table_full_invalidated": begin
      chc_test_table_invalidated t = new(home);
      return t;
    end
    default: return null;
  endcase
endfunction
