// a full ordering table holds back the misses of bank 0 that need a victim, while hits of every
// bank, fills and snoops go on
class chc_test_table_full extends chc_race_test;

  // each of the three idle banks keeps one spare entry, so bank 0 gets the rest of the table
  localparam int unsigned TableFill = TableEntries - (Banks - 1);
  localparam int unsigned Misses = 76;
  localparam int unsigned MissIds = 32;
  localparam int unsigned HitFirstId = 32;
  localparam int unsigned HeldPerBank = 3;
  localparam int unsigned QuietCycles = 2000;
  localparam int unsigned HitBound = 64;
  localparam int unsigned SnoopBound = 12;

  bit write;
  int unsigned miss_sets;
  int unsigned held_set;
  addr_t held[$];
  addr_t missed[$];
  int misses[$];
  int hits[$];
  longint hit_start[$];
  longint hit_accept[$];
  longint hit_end[$];

  // link counts of the instance since the table began to fill
  int scanned;
  int unsigned evictions;
  int unsigned dirty_evictions;
  int unsigned wbacks;
  int unsigned held_requests;
  int unsigned miss_requests;
  bit requested[line_t];
  longint last_eviction;

  function new(chc_bhome home, string name, bit write);
    super.new(home, name);
    this.write = write;
  endfunction

  // at 16 sets the last set of bank 0 is kept for its held lines
  function int unsigned miss_set(int unsigned k);
    return k * (`CHC_SETS / 16);
  endfunction

  static function longint max_of(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function bit is_held(line_t line);
    foreach (held[i]) if (line_of(held[i]) == line) return 1;
    return 0;
  endfunction

  function bit is_missed(line_t line);
    foreach (missed[i]) if (line_of(missed[i]) == line) return 1;
    return 0;
  endfunction

  function void scan();
    while (scanned < monitor.events[inst].size()) begin
      chc_race_event entry = monitor.events[inst][scanned++];
      if (entry.kind == RaceReq && entry.req.op inside {ReqDirtyEvict, ReqCleanEvict}) begin
        evictions++;
        if (entry.req.op == ReqDirtyEvict) dirty_evictions++;
        last_eviction = entry.cycle;
      end else if (entry.kind == RaceReq && entry.req.op inside {ReqRdShared, ReqRdOwn}) begin
        if (is_held(entry.req.addr)) held_requests++;
        if (is_missed(entry.req.addr) && !requested.exists(entry.req.addr)) begin
          requested[entry.req.addr] = 1;
          miss_requests++;
        end
      end else if (entry.kind == RaceRsp && entry.rsp.op == RspWbAck) begin
        wbacks++;
      end
    end
  endfunction

  task wait_scan(int cycles);
    repeat (cycles) begin
      home.wait_cycles(1);
      scan();
    end
  endtask

  // one INCR beat of size 6 over the whole line, full strobes for a write
  function int issue(bit is_write, addr_t addr, int unsigned id);
    axi_ax_t ax = '0;
    data_t data[$];
    strb_t strb[$];
    bit slverr[$];
    ax.id = axi_id_t'(id);
    ax.addr = addr;
    ax.size = 3'd6;
    ax.burst = BurstIncr;
    ax.cache = 4'b0011;
    if (is_write) begin
      data_t value = random_data();
      void'(value_of(addr));
      latest[line_of(addr)] = value;
      data.push_back(value);
      strb.push_back('1);
    end
    return cluster.start_axi(inst, is_write, ax, 1'b0, data, strb, slverr);
  endfunction

  function bit is_done(int handle, output bit err);
    int unsigned w_beats;
    int unsigned r_beats;
    bit done;
    cluster.burst_state(handle, w_beats, r_beats, done, err);
    return done;
  endfunction

  function int unsigned count_done(int handles[$]);
    int unsigned done = 0;
    bit err;
    foreach (handles[i]) done += is_done(handles[i], err);
    return done;
  endfunction

  function void note_hits();
    bit err;
    foreach (hits[i]) begin
      if (hit_accept[i] < 0) begin
        bit done;
        realtime accepted;
        axi_resp_e resp[$];
        data_t rdata[$];
        realtime times[$];
        cluster.axi_result(hits[i], done, accepted, resp, rdata, times);
        if (accepted >= 0) hit_accept[i] = monitor.now;
      end
      if (hit_end[i] < 0 && is_done(hits[i], err)) hit_end[i] = monitor.now;
    end
  endfunction

  // misses that sent their request but have no response, although no older miss of their ID
  // waits; the responses of one ID leave in order, so a miss behind a waiting one may wait too
  function int unsigned unanswered_heads();
    int unsigned count = 0;
    bit err;
    foreach (misses[i]) begin
      bit older_waits = 0;
      if (is_done(misses[i], err) || !requested.exists(line_of(missed[i]))) continue;
      for (int j = 0; j < i; j++)
        if (j % MissIds == i % MissIds && !is_done(misses[j], err)) older_waits = 1;
      if (!older_waits) begin
        count++;
        fail($sformatf("%s of %h with id %0d sent its request but has no response",
                       write ? "write" : "read", missed[i], i % MissIds));
      end
    end
    return count;
  endfunction

  function string waiting_misses();
    string text = "";
    bit err;
    foreach (misses[i])
      if (!is_done(misses[i], err)) text = {text, $sformatf(" %h/%0d", missed[i], i % MissIds)};
    return text;
  endfunction

  // every way of the miss sets dirty, and three E lines in each bank
  task warm_up();
    chc_race_op writes[$];
    chc_race_op reads[$];
    chc_race_op op;
    bit ok;

    for (int unsigned k = 0; k < miss_sets; k++) begin
      for (int tag = 0; tag < Ways; tag++) begin
        start_write(inst, set_line(0, miss_set(k), tag), 0, op);
        writes.push_back(op);
      end
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 20000, "write of a miss set", ok);
      if (ok && writes[i].err) fail($sformatf("write %0d of the miss sets answered SLVERR", i));
    end

    for (int bank = 0; bank < Banks; bank++) begin
      for (int tag = 0; tag < HeldPerBank; tag++) begin
        held.push_back(set_line(bank, held_set, tag));
        start_read(inst, held[$], op);
        reads.push_back(op);
      end
    end
    foreach (reads[i]) begin
      wait_done(reads[i], 5000, "read of a held line", ok);
      if (ok) check_read(reads[i], held[i], value_of(held[i]), "held line");
    end
    wait_quiet();
  endtask

  // the host reads a held E line, so the instance gets SnpData and answers RspS
  task snoop_held(addr_t addr, int bank);
    chc_race_op host;
    chc_race_event snoop;
    chc_race_event answer;
    longint after = monitor.now;
    string what = $sformatf("snoop of held line %h in bank %0d", addr, bank);
    bit ok;

    start_host(0, addr, host);
    wait_answer(inst, line_of(addr), after, 1000, snoop, answer);
    if (snoop == null) begin
      fail($sformatf("%s: the home sent no snoop", what));
    end else if (answer == null) begin
      fail($sformatf("%s: SNP at %0d, no answer within 1000 cycles", what, snoop.cycle));
    end else begin
      check_answer(answer, what, SrspRspS, 1'b0, '0);
      $display("%s: %s, SNP at %0d, %s at %0d, %0d cycles", name, what, snoop.cycle,
               answer.srsp.op.name(), answer.cycle, answer.cycle - snoop.cycle);
      if (answer.cycle - snoop.cycle > SnoopBound)
        fail($sformatf(
             "%s: SNP at %0d answered at %0d, %0d cycles, bound %0d",
             what,
             snoop.cycle,
             answer.cycle,
             answer.cycle - snoop.cycle,
             SnoopBound
             ));
    end
    wait_done(host, 2000, what, ok);
    if (ok && host.data !== value_of(addr))
      fail($sformatf("%s: host read returned %h, expected %h", what, host.data, value_of(addr)));
  endtask

  task body();
    longint start_cycle;
    longint full_cycle;
    longint released;
    int unsigned answered;
    int unsigned late_hits = 0;
    longint longest = -1;
    int waited;

    start();
    miss_sets = `CHC_SETS > 16 ? 16 : `CHC_SETS - 1;
    held_set = `CHC_SETS > 16 ? 1 : `CHC_SETS - 1;
    $display("%s: %s misses on %0d sets of bank 0, held lines in set %0d", name,
             write ? "write" : "read", miss_sets, held_set);
    warm_up();

    // the table fills from here on, because the home keeps every WbAck
    monitor.clear();
    scanned = 0;
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    last_eviction = start_cycle;
    for (int unsigned i = 0; i < Misses; i++) begin
      addr_t addr = set_line(0, miss_set(i % miss_sets), Ways + i / miss_sets);
      missed.push_back(addr);
      misses.push_back(issue(write, addr, i % MissIds));
    end
    while (monitor.now - last_eviction < QuietCycles && monitor.now - start_cycle < 40000)
      wait_scan(1);
    full_cycle = monitor.now;
    answered = count_done(misses);
    $display(
        "%s: %0d evictions (%0d dirty) from cycle %0d to %0d, none in the %0d cycles to %0d; %0d of %0d misses answered, %0d WbAcks held",
        name, evictions, dirty_evictions, start_cycle, last_eviction, full_cycle - last_eviction,
        full_cycle, answered, Misses, home.held_wbacks[inst].size());
    if (evictions != TableFill)
      fail($sformatf(
           "%0d evictions before the table stopped taking entries, expected %0d, so the table did not fill",
           evictions,
           TableFill
           ));
    if (home.held_wbacks[inst].size() != evictions)
      fail($sformatf("home holds %0d WbAcks for %0d evictions", home.held_wbacks[inst].size(),
                     evictions));
    $display("%s: misses waiting (line/id):%s", name, waiting_misses());
    $display("%s: %0d misses sent their request, %0d of them answered", name, miss_requests,
             answered);
    if (miss_requests != evictions)
      fail($sformatf(
           "%0d misses sent their request %0d cycles after the last eviction, expected one for each of the %0d evictions",
           miss_requests,
           full_cycle - last_eviction,
           evictions
           ));
    void'(unanswered_heads());

    // hits of all four banks while the table is full
    foreach (held[i]) begin
      hit_start.push_back(monitor.now);
      hit_accept.push_back(-1);
      hit_end.push_back(-1);
      hits.push_back(issue(0, held[i], HitFirstId + i));
    end
    waited = 0;
    while (count_done(hits) < hits.size() && waited < 1000) begin
      wait_scan(1);
      note_hits();
      waited++;
    end
    foreach (held[i]) begin
      longint took = hit_end[i] < 0 ? monitor.now - hit_start[i] : hit_end[i] - hit_start[i];
      if (hit_end[i] >= 0) longest = max_of(longest, took);
      if (hit_end[i] >= 0 && took <= HitBound) continue;
      late_hits++;
      fail($sformatf(
           "hit of %h (bank %0d) with id %0d, issued at %0d, %s, %s, bound %0d cycles",
           held[i],
           i / HeldPerBank,
           HitFirstId + i,
           hit_start[i],
           hit_accept[i] < 0 ? "AR not accepted" : $sformatf("AR accepted by %0d", hit_accept[i]),
           hit_end[i] < 0 ? $sformatf(
               "no R by %0d", monitor.now
           ) : $sformatf(
               "R at %0d after %0d cycles", hit_end[i], took
           ),
           HitBound
           ));
    end
    $display("%s: %0d of %0d hits within %0d cycles of their AR, %s", name,
             hits.size() - late_hits, hits.size(), HitBound,
             longest < 0 ? "none answered" : $sformatf("longest %0d cycles", longest));

    // snoops of the stalled bank and of an idle one
    snoop_held(held[HeldPerBank], 1);
    snoop_held(held[0], 0);
    scan();
    if (evictions != TableFill)
      fail($sformatf("%0d evictions while the table was full, expected %0d", evictions, TableFill));
    if (held_requests != 0)
      fail($sformatf("%0d requests for held lines, which must hit", held_requests));

    // the WbAcks go out, and every access and eviction completes
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    released = monitor.now;
    waited = 0;
    while ((count_done(misses) < Misses || count_done(hits) < hits.size()) && waited < 40000) begin
      wait_scan(1);
      note_hits();
      waited++;
    end
    foreach (hit_end[i]) begin
      if (hit_end[i] >= 0 && hit_end[i] > released)
        $display("%s: hit of %h answered at %0d, %0d cycles after the release", name, held[i],
                 hit_end[i], hit_end[i] - released);
    end
    foreach (misses[i]) begin
      bit err;
      if (!is_done(misses[i], err))
        fail($sformatf("%s of %h with id %0d never completed", write ? "write" : "read",
                       missed[i], i % MissIds));
      else if (err)
        fail($sformatf("%s of %h with id %0d answered with an error", write ? "write" : "read",
                       missed[i], i % MissIds));
    end
    foreach (hits[i]) begin
      bit err;
      if (is_done(hits[i], err) && err) fail($sformatf("hit of %h answered with an error", held[i]));
    end
    waited = 0;
    while ((evictions < Misses || wbacks < evictions) && waited < 20000) begin
      wait_scan(1);
      waited++;
    end
    $display("%s: released at %0d, %0d evictions and %0d WbAcks by %0d", name, released,
             evictions, wbacks, monitor.now);
    if (evictions != Misses || wbacks != evictions)
      fail($sformatf("table did not drain: %0d evictions for %0d misses, %0d WbAcks", evictions,
                     Misses, wbacks));
    wait_quiet();
    if (home.held_wbacks[inst].size() != 0)
      fail($sformatf("%0d WbAcks still held", home.held_wbacks[inst].size()));

    read_back();
    home.print_stats();
  endtask

endclass

function automatic chc_home_test chc_table_test_create(string name, chc_bhome home);
  case (name)
    "table_full_hits": begin
      chc_test_table_full t = new(home, name, 1'b0);
      return t;
    end
    "table_full_write_hits": begin
      chc_test_table_full t = new(home, name, 1'b1);
      return t;
    end
    default: return null;
  endcase
endfunction
