// one single-beat write of the tests, with the cycles in which the port took and answered it
class chc_wait_write;
  int handle;
  int unsigned seq;
  addr_t addr;
  int unsigned id;
  data_t data;
  strb_t strb;
  longint issued;
  longint aw_at = -1;
  longint w_at = -1;
  longint b_at = -1;
  bit err;
endclass

// write misses of bank 0 fill the ordering table and wait for entries, while writes to lines
// that the instance holds in M go on
class chc_test_write_wait extends chc_test_table_full;

  localparam int unsigned HitFirstWriteId = 32;
  localparam int unsigned WriteHitBound = 64;
  localparam int unsigned HitWait = 1000;
  localparam int unsigned FillLimit = 40000;
  localparam int unsigned DrainLimit = 40000;
  localparam int unsigned MinWaiting = 5;
  localparam int unsigned HitSets = 4;
  localparam int unsigned OrderSettle = 200;

  // 0: bank 0 hits one at a time, 1: hits of banks 1 to 3 one at a time, 2: all banks at once
  int mode;
  int unsigned miss_count;
  int unsigned hit_count;
  int unsigned next_seq;
  chc_wait_write miss_writes[$];
  chc_wait_write hit_writes[$];
  chc_wait_write order_writes[$];

  function new(chc_bhome home, string name, int mode);
    super.new(home, name, 1'b1);
    this.mode = mode;
  endfunction

  // at 16 sets the held lines of bank 0 take the last four sets
  function int unsigned hit_set(int unsigned index);
    return `CHC_SETS > 16 ? 1 + index : `CHC_SETS - HitSets + index;
  endfunction

  function addr_t hit_line(int unsigned index);
    case (mode)
      0: return set_line(0, hit_set(index % HitSets), index / HitSets);
      1: return set_line(1 + index / HitSets, hit_set(index % HitSets), 0);
      default: return set_line(index % Banks, hit_set(index / Banks), 0);
    endcase
  endfunction

  function bit held_in_m(addr_t addr);
    line_t line = line_of(addr);
    int bank = int'(line[BankWidth-1:0]);
    for (int way = 0; way < Ways; way++) begin
      longint key = monitor.way_key(bank, line, way_t'(way));
      if (!monitor.way_line[inst].exists(key)) continue;
      if (monitor.way_line[inst][key] == line && monitor.way_state[inst][key] == StM) return 1;
    end
    return 0;
  endfunction

  // one INCR beat of size 6
  function chc_wait_write send(addr_t addr, int unsigned id, strb_t strobes = '1);
    chc_wait_write write = new();
    axi_ax_t ax = '0;
    data_t data[$];
    strb_t strb[$];
    bit slverr[$];
    write.seq = next_seq++;
    write.addr = addr;
    write.id = id;
    write.data = random_data();
    write.strb = strobes;
    write.issued = monitor.now;
    void'(value_of(addr));
    ax.id = axi_id_t'(id);
    ax.addr = addr;
    ax.size = 3'd6;
    ax.burst = BurstIncr;
    ax.cache = 4'b0011;
    data.push_back(write.data);
    strb.push_back(strobes);
    write.handle = cluster.start_axi(inst, 1'b1, ax, 1'b0, data, strb, slverr);
    return write;
  endfunction

  function void poll(chc_wait_write writes[$]);
    foreach (writes[i]) begin
      chc_wait_write write = writes[i];
      int unsigned w_beats;
      int unsigned r_beats;
      bit done;
      bit err;
      if (write.b_at >= 0) continue;
      if (write.aw_at < 0) begin
        realtime accepted;
        axi_resp_e resp[$];
        data_t rdata[$];
        realtime times[$];
        cluster.axi_result(write.handle, done, accepted, resp, rdata, times);
        if (accepted >= 0) write.aw_at = monitor.now;
      end
      cluster.burst_state(write.handle, w_beats, r_beats, done, err);
      if (write.w_at < 0 && w_beats != 0) write.w_at = monitor.now;
      if (done) begin
        write.b_at = monitor.now;
        write.err  = err;
      end
    end
  endfunction

  task step();
    home.wait_cycles(1);
    scan();
    poll(miss_writes);
    poll(hit_writes);
  endtask

  function int unsigned count_open(chc_wait_write writes[$]);
    int unsigned open = 0;
    foreach (writes[i]) open += writes[i].b_at < 0;
    return open;
  endfunction

  function string cycle_text(longint cycle, string what);
    return cycle < 0 ? $sformatf("%s not by %0d", what, monitor.now) :
        $sformatf("%s at %0d", what, cycle);
  endfunction

  // the lines that get the hits go to M, then every way of the miss sets
  task warm_up_writes();
    chc_race_op writes[$];
    chc_race_op op;
    bit ok;

    for (int unsigned i = 0; i < hit_count; i++) begin
      held.push_back(hit_line(i));
      start_write(inst, held[i], 0, op);
      writes.push_back(op);
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 5000, "write of a held line", ok);
      if (ok && writes[i].err) fail($sformatf("write of held line %h answered SLVERR", held[i]));
    end

    writes.delete();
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
    wait_quiet();
  endtask

  // new lines of the miss sets
  task send_misses();
    for (int unsigned i = 0; i < miss_count; i++)
      send_miss(set_line(0, miss_set(i % miss_sets), Ways + i / miss_sets), i % MissIds);
  endtask

  task send_miss(addr_t addr, int unsigned id, strb_t strobes = '1);
    missed.push_back(addr);
    miss_writes.push_back(send(addr, id, strobes));
    misses.push_back(miss_writes[$].handle);
  endtask

  function strb_t low_bytes(int unsigned count);
    strb_t strobes = '0;
    for (int unsigned n = 0; n < count; n++) strobes[n] = 1'b1;
    return strobes;
  endfunction

  // three more writes of a line whose miss waits for a table entry: another id, that id again,
  // then the first write's id. Each sets fewer low bytes than the one before, so the read-back
  // shows any two of the four applied out of W order.
  task send_order_writes();
    chc_wait_write first = null;
    int unsigned   other_id;
    foreach (miss_writes[i]) begin
      if (miss_writes[i].b_at >= 0 || requested.exists(line_of(miss_writes[i].addr))) continue;
      first = miss_writes[i];
      break;
    end
    if (first == null) begin
      fail("no write miss waits for a table entry, so no line can take the ordered writes");
      return;
    end
    other_id = (first.id + 1) % MissIds;
    order_writes.push_back(first);
    send_miss(first.addr, other_id, low_bytes(48));
    order_writes.push_back(miss_writes[$]);
    send_miss(first.addr, other_id, low_bytes(32));
    order_writes.push_back(miss_writes[$]);
    send_miss(first.addr, first.id, low_bytes(16));
    order_writes.push_back(miss_writes[$]);
    for (int unsigned n = 0; n < OrderSettle; n++) step();
  endtask

  // a write whose B waits for that of an older write of its id
  function bit behind_its_id(chc_wait_write write);
    foreach (miss_writes[i]) begin
      if (miss_writes[i].seq < write.seq && miss_writes[i].id == write.id &&
          miss_writes[i].b_at < 0)
        return 1;
    end
    return 0;
  endfunction

  function string open_misses();
    string text = "";
    foreach (miss_writes[i]) begin
      if (miss_writes[i].b_at < 0)
        text = {text, $sformatf(" %h/%0d", miss_writes[i].addr, miss_writes[i].id)};
    end
    return text;
  endfunction

  // the table is full, the misses beyond it wait, and the lines to hit are still M
  function int unsigned check_full(longint start_cycle);
    int unsigned open = 0;
    int unsigned for_entry = 0;
    int unsigned behind_id = 0;
    int unsigned with_aw = 0;
    int unsigned with_w = 0;
    foreach (miss_writes[i]) begin
      chc_wait_write write = miss_writes[i];
      bit has_request = requested.exists(line_of(write.addr));
      if (write.b_at >= 0) begin
        if (!has_request)
          fail($sformatf(
               "write of %h with id %0d got B at %0d, but its line sent no RdOwn",
               write.addr,
               write.id,
               write.b_at
               ));
        continue;
      end
      open++;
      with_aw += write.aw_at >= 0;
      with_w += write.w_at >= 0;
      if (!has_request) for_entry++;
      else if (behind_its_id(write)) behind_id++;
      else
        fail($sformatf(
             "write of %h with id %0d sent RdOwn but has no B, and no older write of its id waits",
             write.addr,
             write.id
             ));
    end
    $display(
        "%s: %0d evictions (%0d dirty) from cycle %0d to %0d, none in the %0d cycles to %0d, %0d WbAcks held",
        name, evictions, dirty_evictions, start_cycle, last_eviction, monitor.now - last_eviction,
        monitor.now, home.held_wbacks[inst].size());
    $display(
        "%s: %0d of %0d write misses wait without B as the hits go out, %0d for a table entry and %0d behind an older write of their id, %0d with AW and %0d with W accepted",
        name, open, miss_writes.size(), for_entry, behind_id, with_aw, with_w);
    $display("%s: misses waiting (line/id):%s", name, open_misses());

    if (evictions != TableFill || dirty_evictions != evictions)
      fail($sformatf(
           "%0d evictions (%0d dirty) before the table stopped taking entries, expected %0d DirtyEvicts",
           evictions,
           dirty_evictions,
           TableFill
           ));
    if (home.held_wbacks[inst].size() != evictions)
      fail($sformatf(
           "home holds %0d WbAcks for %0d evictions", home.held_wbacks[inst].size(), evictions));
    if (miss_requests != evictions)
      fail($sformatf(
           "%0d new lines sent RdOwn, expected one for each of the %0d evictions",
           miss_requests,
           evictions
           ));
    if (for_entry < MinWaiting)
      fail($sformatf(
           "only %0d write misses wait for a table entry, the test needs at least %0d",
           for_entry,
           MinWaiting
           ));
    foreach (order_writes[i]) begin
      if (order_writes[i].b_at >= 0)
        fail($sformatf(
             "write of %h with id %0d got B at %0d while the line's first write waits for a table entry",
             order_writes[i].addr,
             order_writes[i].id,
             order_writes[i].b_at
             ));
    end
    foreach (held[i]) begin
      if (!held_in_m(held[i])) fail($sformatf("line %h is not M before its write hit", held[i]));
    end
    return for_entry;
  endfunction

  // one hit after the other, each waiting for its B
  task hits_in_turn();
    foreach (held[i]) begin
      int waited = 0;
      hit_writes.push_back(send(held[i], HitFirstWriteId + i));
      while (hit_writes[i].b_at < 0 && waited < HitWait) begin
        step();
        waited++;
      end
    end
  endtask

  task hits_at_once();
    int waited = 0;
    foreach (held[i]) hit_writes.push_back(send(held[i], HitFirstWriteId + i));
    while (waited < HitWait) begin
      if (count_open(hit_writes) == 0) break;
      step();
      waited++;
    end
  endtask

  function void check_hits(int unsigned waiting);
    int unsigned in_time = 0;
    longint worst = -1;
    string longest = "none answered";
    foreach (hit_writes[i]) begin
      chc_wait_write hit = hit_writes[i];
      int bank = int'(line_of(hit.addr) % Banks);
      longint took = hit.b_at < 0 ? monitor.now - hit.issued : hit.b_at - hit.issued;
      string aw_text = cycle_text(hit.aw_at, "AW accepted");
      string w_text = cycle_text(hit.w_at, "W accepted");
      string b_text = cycle_text(hit.b_at, "B");
      string seen = $sformatf("sent at %0d, %s, %s, %s", hit.issued, aw_text, w_text, b_text);
      $display("%s: write hit of %h (bank %0d) id %0d, %s", name, hit.addr, bank, hit.id, seen);
      if (hit.b_at >= 0) worst = max_of(worst, took);
      if (hit.b_at >= 0 && took <= WriteHitBound && !hit.err) begin
        in_time++;
        continue;
      end
      if (hit.b_at >= 0 && hit.err) fail($sformatf("write hit of %h answered SLVERR", hit.addr));
      else
        fail($sformatf(
             "write hit of %h (bank %0d) with id %0d, %s, %0d cycles, bound %0d",
             hit.addr,
             bank,
             hit.id,
             seen,
             took,
             WriteHitBound
             ));
    end
    if (worst >= 0) longest = $sformatf("longest %0d cycles", worst);
    $display(
        "MEASURE %s %0d write misses waiting for a table entry, %0d evictions, %0d of %0d write hits within %0d cycles, %s",
        name, waiting, evictions, in_time, hit_writes.size(), WriteHitBound, longest);
  endfunction

  // WbAcks go out, every write completes, and the last W beat of each line sets its value
  task release_and_check();
    chc_wait_write all[$];
    longint released;
    int waited = 0;

    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    released = monitor.now;
    while (waited < DrainLimit) begin
      if (count_open(miss_writes) + count_open(hit_writes) == 0) break;
      step();
      waited++;
    end
    all = miss_writes;
    foreach (hit_writes[i]) all.push_back(hit_writes[i]);
    foreach (all[i]) begin
      if (all[i].b_at < 0)
        fail($sformatf(
             "write of %h with id %0d got no B by %0d, after the release at %0d",
             all[i].addr,
             all[i].id,
             monitor.now,
             released
             ));
      else if (all[i].err)
        fail($sformatf("write of %h with id %0d answered SLVERR", all[i].addr, all[i].id));
    end

    waited = 0;
    while ((evictions < miss_count || wbacks < evictions) && waited < 20000) begin
      step();
      waited++;
    end
    $display("%s: WbAcks released at %0d, writes done by %0d, %0d evictions and %0d WbAcks", name,
             released, monitor.now, evictions, wbacks);
    if (evictions != miss_count || wbacks != evictions)
      fail($sformatf(
           "table did not drain: %0d evictions for %0d new lines, %0d WbAcks",
           evictions,
           miss_count,
           wbacks
           ));
    wait_quiet();
    if (home.held_wbacks[inst].size() != 0)
      fail($sformatf("%0d WbAcks still held", home.held_wbacks[inst].size()));

    // one W channel, so ties in the sampled cycle keep the order of issue
    all.sort(entry) with (entry.w_at * 4096 + entry.seq);
    foreach (all[i]) begin
      line_t line = line_of(all[i].addr);
      latest[line] = chc_merge(latest[line], all[i].data, all[i].strb);
    end
    foreach (order_writes[i])
      $display(
          "%s: write %0d of %h, id %0d, strobes %h, W accepted at %0d, B at %0d",
          name,
          i,
          order_writes[i].addr,
          order_writes[i].id,
          order_writes[i].strb,
          order_writes[i].w_at,
          order_writes[i].b_at
      );
    read_back();
    home.print_stats();
  endtask

  task body();
    longint start_cycle;
    int unsigned waiting;
    string pace = "one at a time";

    start();
    hit_count  = mode == 2 ? Banks * HitSets : (Banks - 1) * HitSets;
    miss_count = mode == 0 ? TableEntries + 6 : TableEntries + 12;
    // at 16 sets the held lines of bank 0 leave twelve sets for the misses
    miss_sets  = `CHC_SETS > 16 || mode == 1 ? 16 : `CHC_SETS - HitSets;
    if (mode == 2) pace = "issued together";
    $display("%s: %0d write misses on %0d sets of bank 0, %0d write hits %s", name, miss_count,
             miss_sets, hit_count, pace);
    warm_up_writes();

    // the table fills from here on, because the home keeps every WbAck
    monitor.clear();
    scanned = 0;
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    last_eviction = start_cycle;
    send_misses();
    while (monitor.now - last_eviction < QuietCycles && monitor.now - start_cycle < FillLimit)
      step();
    if (mode == 2) send_order_writes();
    waiting = check_full(start_cycle);

    if (mode == 2) hits_at_once();
    else hits_in_turn();
    check_hits(waiting);
    scan();
    if (evictions != TableFill)
      fail($sformatf("%0d evictions while the table was full, expected %0d", evictions, TableFill));
    if (held_requests != 0)
      fail($sformatf("%0d requests for lines held in M, which must hit", held_requests));
    if (wbacks != 0) fail($sformatf("%0d WbAcks reached the instance", wbacks));

    release_and_check();
  endtask

endclass

function automatic chc_home_test chc_write_wait_test_create(string name, chc_bhome home);
  case (name)
    "table_wait_write_hit_same_bank": begin
      chc_test_write_wait t = new(home, name, 0);
      return t;
    end
    "table_wait_write_hit_other_banks": begin
      chc_test_write_wait t = new(home, name, 1);
      return t;
    end
    "table_full_write_miss_write_hits": begin
      chc_test_write_wait t = new(home, name, 2);
      return t;
    end
    default: return null;
  endcase
endfunction
