// read misses of all four banks fill the ordering table and wait for entries in every bank,
// while one hit of each bank is answered
class chc_test_table_spread extends chc_test_table_wait;

  localparam int unsigned SpreadSets = 4;
  localparam int unsigned MissesPerBank = 28;
  localparam int unsigned SpreadMisses = MissesPerBank * Banks;
  localparam int unsigned WaitingPerBank = 4;
  localparam int unsigned HeldHitBound = 64;
  localparam int unsigned HitWait = 1000;
  localparam int unsigned ReachLimit = 40000;

  int miss_bank[$];
  int unsigned waiting_in[Banks];

  function new(chc_bhome home);
    super.new(home, "table_full_spread_hits");
  endfunction

  function bit was_accepted(int handle);
    bit done;
    realtime accepted;
    axi_resp_e resp[$];
    data_t rdata[$];
    realtime times[$];
    cluster.axi_result(handle, done, accepted, resp, rdata, times);
    return accepted >= 0;
  endfunction

  // bank 0's sets and the held lines of every bank come from warm_up
  task warm_up_banks();
    chc_race_op writes[$];
    chc_race_op op;
    bit ok;

    for (int bank = 1; bank < Banks; bank++) begin
      for (int unsigned k = 0; k < miss_sets; k++) begin
        for (int tag = 0; tag < Ways; tag++) begin
          start_write(inst, set_line(bank, miss_set(k), tag), 0, op);
          writes.push_back(op);
        end
      end
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 20000, "write of a miss set", ok);
      if (ok && writes[i].err) fail($sformatf("write %0d of the miss sets answered SLVERR", i));
    end
    warm_up();
  endtask

  // misses that took no table entry, counted per bank, only once their AR was accepted
  function int unsigned count_waiting();
    int found[$];
    int unsigned total = 0;
    waiting_reads(found);
    foreach (waiting_in[bank]) waiting_in[bank] = 0;
    foreach (found[i]) begin
      if (!was_accepted(misses[found[i]])) continue;
      waiting_in[miss_bank[found[i]]]++;
      total++;
    end
    return total;
  endfunction

  task body();
    int issued_in[Banks];
    longint start_cycle;
    longint full_cycle;
    int unsigned waiting;
    int unsigned answered = 0;
    int unsigned hits_done = 0;
    longint worst = -1;
    addr_t hit_lines[$];
    int others[$];
    int waited;

    start();
    miss_sets = SpreadSets;
    held_set  = `CHC_SETS > 16 ? 1 : `CHC_SETS - 1;
    cluster.set_ready(inst, 100, 100);
    $display("%s: read misses on %0d sets of every bank, held lines in set %0d", name, miss_sets,
             held_set);
    warm_up_banks();

    // the table fills from all four banks, because the home keeps every WbAck
    monitor.clear();
    scanned = 0;
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    last_eviction = start_cycle;
    foreach (issued_in[bank]) issued_in[bank] = 0;
    for (int unsigned i = 0; i < SpreadMisses; i++) begin
      int bank = (i + i / MissIds) % Banks;
      int unsigned n = issued_in[bank];
      addr_t addr = set_line(bank, miss_set(n % miss_sets), Ways + n / miss_sets);
      issued_in[bank]++;
      void'(value_of(addr));
      missed.push_back(addr);
      miss_bank.push_back(bank);
      misses.push_back(issue(1'b0, addr, i % MissIds));
    end
    while (monitor.now - last_eviction < QuietCycles && monitor.now - start_cycle < ReachLimit)
      wait_scan(1);
    full_cycle = monitor.now;

    // the race: a full table of DirtyEvicts and misses of every bank waiting in the cache
    waiting = count_waiting();
    $display(
        "%s: %0d evictions (%0d dirty) from cycle %0d to %0d, none in the %0d cycles to %0d; %0d requests, %0d answered, %0d WbAcks held",
        name, evictions, dirty_evictions, start_cycle, last_eviction, full_cycle - last_eviction,
        full_cycle, miss_requests, count_done(misses), home.held_wbacks[inst].size());
    $display("%s: misses waiting for an entry by bank: %0d %0d %0d %0d, %0d in all", name,
             waiting_in[0], waiting_in[1], waiting_in[2], waiting_in[3], waiting);
    $display("%s: misses waiting (line/id):%s", name, waiting_misses());
    if (dirty_evictions != TableEntries || evictions != dirty_evictions)
      fail($sformatf(
           "%0d evictions (%0d dirty) before the table stopped taking entries, expected %0d DirtyEvicts",
           evictions,
           dirty_evictions,
           TableEntries
           ));
    if (monitor.now - last_eviction < QuietCycles)
      fail($sformatf("evictions went on until %0d, the table never stopped", last_eviction));
    if (home.held_wbacks[inst].size() != evictions)
      fail($sformatf(
           "home holds %0d WbAcks for %0d evictions", home.held_wbacks[inst].size(), evictions));
    if (miss_requests != evictions)
      fail($sformatf(
           "%0d misses sent their request, expected one for each of the %0d evictions",
           miss_requests,
           evictions
           ));
    if (waiting != SpreadMisses - TableEntries)
      fail($sformatf(
           "%0d accepted misses wait for a table entry, expected %0d",
           waiting,
           SpreadMisses - TableEntries
           ));
    foreach (waiting_in[bank])
      if (waiting_in[bank] < WaitingPerBank)
        fail($sformatf(
             "%0d misses of bank %0d wait for a table entry, at least %0d needed for the race",
             waiting_in[bank],
             bank,
             WaitingPerBank
             ));
    void'(unanswered_heads());

    // one read of a held line in every bank
    for (int bank = 0; bank < Banks; bank++) begin
      hit_start.push_back(monitor.now);
      hit_accept.push_back(-1);
      hit_end.push_back(-1);
      hit_lines.push_back(held[bank*HeldPerBank]);
      hits.push_back(issue(1'b0, hit_lines[bank], HitFirstId + bank));
    end
    waited = 0;
    while (hits_done < Banks && waited < HitWait) begin
      wait_scan(1);
      note_hits();
      hits_done = count_done(hits);
      waited++;
    end
    foreach (hits[bank]) begin
      addr_t addr = hit_lines[bank];
      longint took = hit_end[bank] < 0 ? monitor.now - hit_start[bank] :
          hit_end[bank] - hit_start[bank];
      if (hit_end[bank] >= 0) begin
        answered++;
        worst = max_of(worst, took);
      end
      $display("%s: hit of %h (bank %0d) id %0d, AR at %0d, accepted %0d, R %0d", name, addr, bank,
               HitFirstId + bank, hit_start[bank], hit_accept[bank], hit_end[bank]);
      if (hit_end[bank] >= 0 && took <= HeldHitBound) continue;
      fail($sformatf(
           "hit of %h (bank %0d) with id %0d, AR at %0d, %s, %s, bound %0d cycles",
           addr,
           bank,
           HitFirstId + bank,
           hit_start[bank],
           hit_accept[bank] < 0 ? "AR not accepted" : $sformatf(
               "AR accepted by %0d", hit_accept[bank]
           ),
           hit_end[bank] < 0 ? $sformatf(
               "no R by %0d", monitor.now
           ) : $sformatf(
               "R at %0d after %0d cycles", hit_end[bank], took
           ),
           HeldHitBound
           ));
    end
    $display("MEASURE table_full_spread_hits %0d of %0d hits answered within %0d cycles, worst %0d",
             answered, hits.size(), HeldHitBound, worst);
    scan();
    if (evictions != TableEntries)
      fail($sformatf("%0d evictions with the table full, expected %0d", evictions, TableEntries));
    if (held_requests != 0)
      fail($sformatf("%0d requests for held lines, which must hit", held_requests));
    if (wbacks != 0) fail($sformatf("%0d WbAcks reached the instance", wbacks));

    // every read completes once the WbAcks go out
    others = misses;
    foreach (hits[bank]) others.push_back(hits[bank]);
    drain(SpreadMisses, others);
    foreach (misses[i])
      check_read_data(misses[i], missed[i], $sformatf("miss id %0d", i % MissIds));
    foreach (hits[bank])
      check_read_data(hits[bank], hit_lines[bank], $sformatf("hit id %0d", HitFirstId + bank));
  endtask

endclass

function automatic chc_home_test chc_table_spread_test_create(string name, chc_bhome home);
  case (name)
    "table_full_spread_hits": begin
      chc_test_table_spread t = new(home);
      return t;
    end
    default: return null;
  endcase
endfunction
