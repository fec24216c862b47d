typedef enum int {
  RaceReq,
  RaceSrsp,
  RaceRsp,
  RaceFdat,
  RaceSnp,
  RaceTag
} race_event_e;

// internal events of the instances, sent by chc_event_monitor while a race test asks for them.
// Cycles are counted by the monitor from the start of simulation, so they compare only with one
// another, not with the link cycles of chc_race_monitor.
typedef enum int {
  RtlFillOffer,
  RtlFillLost,
  RtlFillStart,
  RtlFillDecide,
  RtlSnoopStart,
  RtlMerge,
  RtlRspPush,
  RtlRspMeet
} rtl_event_e;

typedef struct {
  rtl_event_e kind;
  longint cycle;
  int bank;
  int tracker;
  bit write;
  bit fill;
  line_t line;
  int count;
  int banks;
} rtl_event_t;

class chc_rtl_trace;
  static bit enabled;
  static rtl_event_t events[Devices][$];

  static function void add(int dev, rtl_event_t entry);
    if (enabled && dev >= 0 && dev < Devices) events[dev].push_back(entry);
  endfunction

  static function void clear(int dev);
    events[dev].delete();
  endfunction

  // events of one kind and bank (any bank when negative), for one tracker when not negative
  static function void find(int dev, rtl_event_e kind, int bank, int tracker,
                            ref rtl_event_t found[$]);
    found.delete();
    for (int i = 0; i < events[dev].size(); i++) begin
      if (events[dev][i].kind != kind) continue;
      if (bank >= 0 && events[dev][i].bank != bank) continue;
      if (tracker >= 0 && events[dev][i].tracker != tracker) continue;
      found.push_back(events[dev][i]);
    end
  endfunction

  static function string describe(rtl_event_t entry);
    case (entry.kind)
      RtlFillOffer:
      return $sformatf("fill of tracker %0d offered to bank %0d", entry.tracker, entry.bank);
      RtlFillLost:
      return $sformatf(
          "fill of tracker %0d lost S0 of bank %0d to a snoop", entry.tracker, entry.bank
      );
      RtlFillStart:
      return $sformatf("fill of tracker %0d enters S0 of bank %0d", entry.tracker, entry.bank);
      RtlFillDecide:
      return $sformatf("fill of tracker %0d decides in bank %0d", entry.tracker, entry.bank);
      RtlSnoopStart: return $sformatf("snoop of %h enters S0 of bank %0d", entry.line, entry.bank);
      RtlMerge:
      return $sformatf(
          "secondary %s merged into tracker %0d in bank %0d",
          entry.write ? "write" : "read",
          entry.tracker,
          entry.bank
      );
      RtlRspPush:
      return $sformatf(
          "bank %0d S4 queues %0d responses%s",
          entry.bank,
          entry.count,
          entry.fill ? $sformatf(
              " of the fill of tracker %0d", entry.tracker
          ) : ""
      );
      default:
      return $sformatf(
          "fill responses of tracker %0d in bank %0d meet banks %b on the bus",
          entry.tracker,
          entry.bank,
          entry.banks[Banks-1:0]
      );
    endcase
  endfunction

endclass

// one message or tag write seen at an instance
class chc_race_event;
  race_event_e kind;
  longint cycle;
  req_msg_t req;
  dat_msg_t edat;
  srsp_msg_t srsp;
  rsp_msg_t rsp;
  dat_msg_t fdat;
  snp_msg_t snp;
  int bank;
  tag_obs_t tag;
  bit old_valid;
  line_t old_line;
  line_state_e old_state;
endclass

// link messages and tag writes of every instance, in cycles counted here
class chc_race_monitor;

  chc_bhome home;
  longint now;
  bit recording;
  chc_race_event events[Devices][$];
  line_t way_line[Devices][longint];
  line_state_e way_state[Devices][longint];

  function new(chc_bhome home);
    this.home = home;
  endfunction

  task run();
    forever begin
      @(posedge home.vif[0].clk_i);
      now++;
      for (int dev = 0; dev < Devices; dev++) sample (dev);
    end
  endtask

  function longint way_key(int bank, line_t line, way_t way);
    longint set = longint'(line >> BankWidth) % `CHC_SETS;
    return (longint'(bank) * `CHC_SETS + set) * Ways + longint'(way);
  endfunction

  function void record(int dev, chc_race_event entry);
    entry.cycle = now;
    if (recording) events[dev].push_back(entry);
  endfunction

  function void sample (int dev);
    virtual chc_link_if vif = home.vif[dev];
    chc_race_event entry;

    if (vif.rst_n !== 1'b1) begin
      way_line[dev].delete();
      way_state[dev].delete();
      return;
    end

    // tag writes, with what the way held old_value
    for (int bank = 0; bank < Banks; bank++) begin
      if (vif.tag_obs[bank].valid === 1'b1) begin
        tag_obs_t obs = vif.tag_obs[bank];
        longint   key = way_key(bank, obs.line, obs.way);
        entry = new();
        entry.kind = RaceTag;
        entry.bank = bank;
        entry.tag = obs;
        entry.old_valid = way_line[dev].exists(key);
        if (entry.old_valid) begin
          entry.old_line  = way_line[dev][key];
          entry.old_state = way_state[dev][key];
        end
        way_line[dev][key]  = obs.line;
        way_state[dev][key] = obs.state;
        record(dev, entry);
      end
    end

    if (vif.link_active !== 1'b1) return;
    if (vif.req_valid === 1'b1) begin
      entry = new();
      entry.kind = RaceReq;
      entry.req = vif.req_msg;
      if (vif.edat_valid === 1'b1) entry.edat = vif.edat_msg;
      record(dev, entry);
    end
    if (vif.srsp_valid === 1'b1) begin
      entry = new();
      entry.kind = RaceSrsp;
      entry.srsp = vif.srsp_msg;
      record(dev, entry);
    end
    if (vif.rsp_valid === 1'b1) begin
      entry = new();
      entry.kind = RaceRsp;
      entry.rsp = vif.rsp_msg;
      record(dev, entry);
    end
    if (vif.fdat_valid === 1'b1) begin
      entry = new();
      entry.kind = RaceFdat;
      entry.fdat = vif.fdat_msg;
      record(dev, entry);
    end
    if (vif.snp_valid === 1'b1) begin
      entry = new();
      entry.kind = RaceSnp;
      entry.snp = vif.snp_msg;
      record(dev, entry);
    end
  endfunction

  function void clear();
    for (int dev = 0; dev < Devices; dev++) events[dev].delete();
  endfunction

  // queries, each for the first match at or after a cycle

  function chc_race_event find_req(int dev, line_t line, longint after = 0, bit requests = 1);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind != RaceReq || entry.cycle < after || entry.req.addr != line) continue;
      if (requests == (entry.req.op inside {ReqRdShared, ReqRdOwn})) return entry;
    end
    return null;
  endfunction

  function int count_req(int dev, line_t line);
    int found = 0;
    for (int i = 0; i < events[dev].size(); i++) begin
      if (events[dev][i].kind == RaceReq && events[dev][i].req.addr == line &&
          events[dev][i].req.op inside {ReqRdShared, ReqRdOwn})
        found++;
    end
    return found;
  endfunction

  function chc_race_event find_evict(int dev, longint after = 0);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind == RaceReq && entry.cycle >= after &&
          entry.req.op inside {ReqDirtyEvict, ReqCleanEvict})
        return entry;
    end
    return null;
  endfunction

  function chc_race_event find_snp(int dev, line_t line, longint after = 0);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind == RaceSnp && entry.cycle >= after && entry.snp.addr == line) return entry;
    end
    return null;
  endfunction

  function chc_race_event find_srsp(int dev, snp_tag_t tag, longint after = 0);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind == RaceSrsp && entry.cycle >= after && entry.srsp.tag == tag) return entry;
    end
    return null;
  endfunction

  function chc_race_event find_rsp(int dev, rsp_op_e op, logic [TrackerWidth-1:0] tag,
                                   longint after = 0);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind == RaceRsp && entry.cycle >= after && entry.rsp.op == op &&
          entry.rsp.tag == tag)
        return entry;
    end
    return null;
  endfunction

  function chc_race_event find_fdat(int dev, logic [TrackerWidth-1:0] tag, longint after = 0);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind == RaceFdat && entry.cycle >= after && entry.fdat.tag == tag) return entry;
    end
    return null;
  endfunction

  // a tag write of the line, into any state or into one state
  function chc_race_event find_tag(int dev, line_t line, longint after = 0, int state = -1);
    for (int i = 0; i < events[dev].size(); i++) begin
      chc_race_event entry = events[dev][i];
      if (entry.kind != RaceTag || entry.cycle < after || entry.tag.line != line) continue;
      if (state < 0 || int'(entry.tag.state) == state) return entry;
    end
    return null;
  endfunction

endclass

// a cluster or host access left running while the test goes on
class chc_race_op;
  bit done;
  bit err;
  bit refused;
  data_t data;
  data_t written;
  strb_t strb;
  longint t_start;
  longint t_end;
endclass

virtual class chc_race_test extends chc_home_test;

  chc_race_monitor monitor;
  data_t latest[line_t];
  int inst;

  function new(chc_bhome home, string name);
    super.new(home, name);
    monitor = new(home);
  endfunction

  task start();
    fork
      monitor.run();
    join_none
    inst = $urandom_range(Devices - 1);
    monitor.recording = 1;
    for (int dev = 0; dev < Devices; dev++) while (!home.link_up(dev)) home.wait_cycles(1);
    home.wait_cycles(20);
    $display("%s: instance %0d", name, inst);
  endtask

  // lines of one bank and set, one tag per 64 KiB, away from the other tests
  function addr_t set_line(int bank, int set, int tag);
    return addr_t'(48'h0000_6000_0000) + (addr_t'(tag) << 16) + (addr_t'(set) << 8) +
        (addr_t'(bank) << LineOffsetWidth);
  endfunction

  function data_t value_of(addr_t addr);
    line_t line = line_of(addr);
    if (!latest.exists(line)) latest[line] = home.mem_peek(line);
    return latest[line];
  endfunction

  task write_full(int dev, addr_t addr);
    data_t data = random_data();
    void'(value_of(addr));
    cluster_write(dev, addr, data, '1);
    latest[line_of(addr)] = data;
  endtask

  // sixteen dirty lines fill every way of the set. Written one after the other, they leave the
  // same pseudo-LRU state in every set, so the victim of the next miss can be told in advance.
  task fill_set(int dev, int bank, int set, ref addr_t lines[$], input bit in_order = 0);
    chc_race_op writes[$];
    chc_race_op op;
    bit ok;
    lines.delete();
    for (int tag = 0; tag <= Ways; tag++) lines.push_back(set_line(bank, set, tag));
    for (int tag = 0; tag < Ways; tag++) begin
      start_write(dev, lines[tag], 0, op);
      writes.push_back(op);
      if (in_order) wait_done(op, 2000, "write of a set", ok);
    end
    foreach (writes[i]) begin
      wait_done(writes[i], 2000, "write of a set", ok);
      if (writes[i].err) fail($sformatf("write of %h answered SLVERR", lines[i]));
    end
  endtask

  function int index_of(addr_t lines[$], line_t line);
    foreach (lines[i]) if (line_of(lines[i]) == line) return i;
    return -1;
  endfunction

  // accesses in the background

  task start_read(int dev, addr_t addr, output chc_race_op op);
    chc_race_op record = new();
    void'(value_of(addr));
    record.t_start = monitor.now;
    op = record;
    fork
      begin
        cluster.read_line(dev, addr, record.data, record.err);
        record.t_end = monitor.now;
        record.done  = 1;
      end
    join_none
  endtask

  // the expected value moves on when the write is started, as no other agent writes the line
  task start_write(int dev, addr_t addr, bit partial, output chc_race_op op);
    chc_race_op record = new();
    line_t line = line_of(addr);
    record.written = random_data();
    record.strb = partial ? random_strb() : '1;
    record.t_start = monitor.now;
    latest[line] = chc_merge(value_of(addr), record.written, record.strb);
    op = record;
    fork
      begin
        cluster.write_line(dev, addr, record.written, record.strb, record.err);
        record.t_end = monitor.now;
        record.done  = 1;
      end
    join_none
  endtask

  // host read (SnpData), host probe (SnpProbe) or partial host write (SnpInv)
  task start_host(int kind, addr_t addr, output chc_race_op op);
    chc_race_op record = new();
    line_t line = line_of(addr);
    record.t_start = monitor.now;
    op = record;
    if (kind == 2) begin
      record.written = random_data();
      record.strb = random_strb();
      latest[line] = chc_merge(value_of(addr), record.written, record.strb);
    end
    fork
      begin
        if (kind == 2) home.host_try_write(addr, record.written, record.strb, record.refused);
        else home.host_read_as(addr, kind == 1, record.data, record.refused);
        record.t_end = monitor.now;
        record.done  = 1;
      end
    join_none
  endtask

  static function snp_op_e snoop_of(int kind);
    case (kind)
      0: return SnpData;
      1: return SnpProbe;
      default: return SnpInv;
    endcase
  endfunction

  static function string kind_name(int kind);
    case (kind)
      0: return "host read";
      1: return "host probe";
      default: return "host write";
    endcase
  endfunction

  task wait_done(chc_race_op op, int limit, string what, output bit ok);
    int waited = 0;
    while (!op.done && waited < limit) begin
      home.wait_cycles(1);
      waited++;
    end
    ok = op.done;
    if (!ok) fail($sformatf("%s did not finish within %0d cycles", what, limit));
  endtask

  // the internal events of the last trial, for a race that was not reached
  function void show_trace();
    for (int i = 0; i < chc_rtl_trace::events[inst].size(); i++)
    $display(
        "%s: cycle %0d, %s",
        name,
        chc_rtl_trace::events[inst][i].cycle,
        chc_rtl_trace::describe(
            chc_rtl_trace::events[inst][i]
        )
    );
  endfunction

  task wait_cycles_until(longint cycle);
    while (monitor.now < cycle) home.wait_cycles(1);
  endtask

  function void check_read(chc_race_op op, addr_t addr, data_t expected, string what);
    if (op.err) fail($sformatf("%s: read of %h answered SLVERR", what, addr));
    else if (op.data !== expected)
      fail($sformatf("%s: read of %h returned %h, expected %h", what, addr, op.data, expected));
  endfunction

  // the device's answer to its snoop of a line: op, data and the value that it must carry
  function void check_answer(chc_race_event answer, string what, srsp_op_e op, bit has_data,
                             data_t expected);
    if (answer == null) begin
      fail($sformatf("%s: no snoop response", what));
      return;
    end
    if (answer.srsp.op != op || answer.srsp.has_data != has_data)
      fail($sformatf(
           "%s: answered %s%s, expected %s%s",
           what,
           answer.srsp.op.name(),
           answer.srsp.has_data ? " with data" : "",
           op.name(),
           has_data ? " with data" : ""
           ));
    else if (has_data && answer.srsp.data !== expected)
      fail($sformatf("%s: snoop data %h, expected %h", what, answer.srsp.data, expected));
  endfunction

  // the snoop of a line after a cycle and its answer, waiting up to limit cycles for both
  task wait_answer(int dev, line_t line, longint after, int limit, output chc_race_event snoop,
                   output chc_race_event answer);
    int waited = 0;
    answer = null;
    snoop  = monitor.find_snp(dev, line, after);
    while (waited < limit) begin
      if (snoop == null) snoop = monitor.find_snp(dev, line, after);
      if (snoop != null) answer = monitor.find_srsp(dev, snoop.snp.tag, snoop.cycle);
      if (answer != null) return;
      home.wait_cycles(1);
      waited++;
    end
  endtask

  task wait_evict(int dev, longint after, int limit, output chc_race_event evict);
    int waited = 0;
    evict = monitor.find_evict(dev, after);
    while (evict == null && waited < limit) begin
      home.wait_cycles(1);
      waited++;
      evict = monitor.find_evict(dev, after);
    end
  endtask

  task wait_tag(int dev, line_t line, longint after, int state, int limit,
                output chc_race_event entry);
    int waited = 0;
    entry = monitor.find_tag(dev, line, after, state);
    while (entry == null && waited < limit) begin
      home.wait_cycles(1);
      waited++;
      entry = monitor.find_tag(dev, line, after, state);
    end
  endtask

  task wait_req(int dev, line_t line, longint after, int limit, output chc_race_event entry);
    int waited = 0;
    entry = monitor.find_req(dev, line, after);
    while (entry == null && waited < limit) begin
      home.wait_cycles(1);
      waited++;
      entry = monitor.find_req(dev, line, after);
    end
  endtask

  // the home has taken the eviction and holds its WbAck
  task wait_wback(line_t line);
    int waited = 0;
    while (!home.wback_held(
        inst, line
    ) && waited < 500) begin
      home.wait_cycles(1);
      waited++;
    end
  endtask

  // lines read back through the host, every line that the test wrote when none are given
  task read_back(addr_t lines[$] = {});
    if (lines.size() == 0) foreach (latest[line]) lines.push_back({line, 6'b0});
    foreach (lines[i]) begin
      data_t data;
      bit refused;
      home.host_read_as(lines[i], 1'b0, data, refused);
      if (refused) fail($sformatf("host read of %h refused", lines[i]));
      else if (data !== value_of(lines[i]))
        fail($sformatf(
             "host read of %h returned %h, expected %h", lines[i], data, value_of(lines[i])));
    end
  endtask

endclass

// a snoop that arrives around the cycle in which its line moves into the table
class chc_test_race_snoop_evict extends chc_race_test;

  int victim;
  longint miss_to_evict;
  longint host_to_snoop;
  int hits[3];
  addr_t victims[$];

  bit in_burst;

  // the name comes from a function because Verilator loses a conditional argument of super.new
  static function string test_name(bit in_burst);
    return in_burst ? "race_snoop_burst" : "race_snoop_evict";
  endfunction

  function new(chc_bhome home, bit in_burst);
    super.new(home, test_name(in_burst));
    this.in_burst = in_burst;
  endfunction

  // which way the miss on tag 16 evicts, and how long the miss and a snoop take
  task calibrate(output bit ok);
    addr_t lines[$];
    chc_race_op miss;
    chc_race_op host;
    chc_race_event evict;
    chc_race_event snoop;
    chc_race_event answer;
    longint start_cycle;

    ok = 0;
    fill_set(inst, 0, 1, lines, 1);
    wait_quiet();
    start_cycle = monitor.now;
    start_read(inst, lines[Ways], miss);
    wait_done(miss, 2000, "calibration miss", ok);
    if (!ok) return;
    evict = monitor.find_tag(inst, line_of(lines[Ways]), start_cycle);
    if (evict == null || !evict.old_valid || index_of(lines, evict.old_line) < 0) begin
      fail("the calibration miss evicted none of the set's lines");
      ok = 0;
      return;
    end
    victim = index_of(lines, evict.old_line);
    miss_to_evict = evict.cycle - start_cycle;
    wait_quiet();

    start_cycle = monitor.now;
    start_host(0, lines[(victim+1)%Ways], host);
    wait_done(host, 2000, "calibration snoop", ok);
    if (!ok) return;
    wait_answer(inst, line_of(lines[(victim+1)%Ways]), start_cycle, 10, snoop, answer);
    if (snoop == null) begin
      fail("the calibration host read sent no snoop");
      ok = 0;
      return;
    end
    host_to_snoop = snoop.cycle - start_cycle;
    $display(
        "%s: way of tag %0d is the victim, eviction %0d cycles after the miss, snoop %0d cycles after the host access",
        name, victim, miss_to_evict, host_to_snoop);
    wait_quiet();
  endtask

  // the host access is started so that its snoop should arrive target cycles after the eviction
  task trial(int number, int kind, int target);
    addr_t lines[$];
    chc_race_op miss;
    chc_race_op host;
    chc_race_event evict;
    chc_race_event snoop;
    chc_race_event answer;
    int bank = number % Banks;
    int set = 2 + number;
    int offset = int'(miss_to_evict) - int'(host_to_snoop) + target;
    longint start_cycle;
    longint delta;
    data_t old_value;
    bit ok;
    string what;

    fill_set(inst, bank, set, lines, 1);
    wait_quiet();
    old_value   = value_of(lines[victim]);
    start_cycle = monitor.now;
    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        start_read(inst, lines[Ways], miss);
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        start_host(kind, lines[victim], host);
      end
    join
    wait_done(miss, 3000, "miss", ok);
    wait_done(host, 3000, kind_name(kind), ok);
    if (!ok) return;

    evict = monitor.find_tag(inst, line_of(lines[Ways]), start_cycle);
    wait_answer(inst, line_of(lines[victim]), start_cycle, 10, snoop, answer);
    what = $sformatf("trial %0d (%s, target %0d)", number, snoop_of(kind).name(), target);
    if (evict == null) begin
      fail($sformatf("%s: the miss wrote no tag", what));
      return;
    end
    if (snoop == null) begin
      fail($sformatf("%s: no snoop reached the instance", what));
      return;
    end
    delta = snoop.cycle - evict.cycle;

    // the victim's data, from its way or from the table
    case (kind)
      0: begin
        if (answer != null && answer.srsp.op == SrspRspS)
          check_answer(answer, what, SrspRspS, 1'b1, old_value);
        else check_answer(answer, what, SrspRspI, 1'b1, old_value);
        if (host.data !== old_value)
          fail($sformatf("%s: host read returned %h, expected %h", what, host.data, old_value));
      end
      1: begin
        check_answer(answer, what, SrspRspV, 1'b1, old_value);
        if (host.data !== old_value)
          fail($sformatf("%s: host probe returned %h, expected %h", what, host.data, old_value));
      end
      default: check_answer(answer, what, SrspRspI, 1'b1, old_value);
    endcase
    if (host.refused) fail($sformatf("%s: host access refused", what));

    $display("%s: %s, snoop %0d cycles after the eviction, answered %s in %0d cycles", name, what,
             delta, answer == null ? "never" : answer.srsp.op.name(),
             answer == null ? 0 : answer.cycle - snoop.cycle);
    if (delta == 0 && evict.old_valid && evict.old_line == line_of(lines[victim])) hits[kind]++;
    victims.push_back(lines[victim]);
    wait_quiet();
  endtask

  // four banks evict in consecutive cycles, so victim data reaches the table up to four cycles
  // late, and each victim is snooped as it leaves its way
  task burst(int number, int target);
    addr_t lines[Banks][$];
    chc_race_op misses[Banks];
    chc_race_op hosts[Banks];
    int offset = int'(miss_to_evict) - int'(host_to_snoop) + target;
    longint start_cycle;
    data_t old_values[Banks];
    bit ok;

    for (int bank = 0; bank < Banks; bank++) begin
      fill_set(inst, bank, 60 + number, lines[bank], 1);
      old_values[bank] = value_of(lines[bank][victim]);
    end
    wait_quiet();
    start_cycle = monitor.now;
    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        for (int bank = 0; bank < Banks; bank++) start_read(inst, lines[bank][Ways], misses[bank]);
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        for (int bank = 0; bank < Banks; bank++)
        start_host(bank % 3, lines[bank][victim], hosts[bank]);
      end
    join
    for (int bank = 0; bank < Banks; bank++) begin
      chc_race_event evict;
      chc_race_event snoop;
      chc_race_event answer;
      string what = $sformatf("burst %0d bank %0d (%s)", number, bank, snoop_of(bank % 3).name());
      wait_done(misses[bank], 3000, "miss", ok);
      wait_done(hosts[bank], 3000, kind_name(bank % 3), ok);
      if (!ok) return;
      evict = monitor.find_tag(inst, line_of(lines[bank][Ways]), start_cycle);
      wait_answer(inst, line_of(lines[bank][victim]), start_cycle, 10, snoop, answer);
      if (evict == null || snoop == null || answer == null) begin
        fail($sformatf("%s: eviction, snoop or answer not seen", what));
        continue;
      end
      if (answer.srsp.op == SrspRspS) check_answer(answer, what, SrspRspS, 1'b1, old_values[bank]);
      else if (bank % 3 == 1) check_answer(answer, what, SrspRspV, 1'b1, old_values[bank]);
      else check_answer(answer, what, SrspRspI, 1'b1, old_values[bank]);
      $display("%s: %s, snoop %0d cycles after the eviction, answered %s in %0d cycles", name,
               what, snoop.cycle - evict.cycle, answer.srsp.op.name(), answer.cycle - snoop.cycle);
      if (snoop.cycle - evict.cycle >= -3 && snoop.cycle <= evict.cycle && evict.old_valid &&
          evict.old_line == line_of(
              lines[bank][victim]
          ))
        burst_hits++;
      victims.push_back(lines[bank][victim]);
    end
    wait_quiet();
  endtask

  int burst_hits;

  task body();
    bit ok;
    start();
    calibrate(ok);
    if (!ok) return;
    if (in_burst) begin
      for (int target = -4; target <= 0; target++) burst(target + 4, target);
      $display(
          "%s: %0d snoops of a four-bank burst arrived up to three cycles before their eviction",
          name, burst_hits);
      if (burst_hits == 0) fail("no snoop of a four-bank burst arrived near its eviction");
      read_back(victims);
      home.print_stats();
      return;
    end
    for (int kind = 0; kind < 3; kind++) begin
      for (int target = -4; target <= 1; target++) trial(kind * 6 + target + 4, kind, target);
    end
    read_back(victims);
    for (int kind = 0; kind < 3; kind++) begin
      $display("%s: %0d snoops of %s arrived in the cycle of the eviction", name, hits[kind],
               snoop_of(kind).name());
      if (hits[kind] == 0)
        fail($sformatf(
             "no %s arrived in the cycle in which its line entered the table", snoop_of(kind).name()
             ));
    end
    home.print_stats();
  endtask

endclass

// a snoop and a miss to a line whose writeback is posted and not yet acknowledged, in both orders
class chc_test_race_pending_wb extends chc_race_test;

  int reached;

  function new(chc_bhome home);
    super.new(home, "race_pending_wb");
  endfunction

  // a clean victim takes a CleanEvict, a dirty one a DirtyEvict
  task trial(int number, bit miss_first, int kind, bit clean);
    addr_t lines[$];
    addr_t victim;
    chc_race_op miss;
    chc_race_op again;
    chc_race_op host;
    chc_race_event evict;
    chc_race_event allocate;
    chc_race_event snoop;
    chc_race_event answer;
    chc_race_event wback;
    chc_race_event request;
    chc_home_snoop again_snoop;
    longint unsigned stale = home.stat(clean ? "stale_clean" : "stale_dirty");
    longint start_cycle;
    data_t old_value;
    string what = $sformatf(
        "trial %0d (%s, %s first, %s)",
        number,
        snoop_of(
            kind
        ).name(),
        miss_first ? "miss" : "snoop",
        clean ? "clean" : "dirty"
    );
    int waited = 0;
    bit ok;

    if (clean) begin
      for (int tag = 0; tag <= Ways; tag++)
      lines.push_back(set_line(number % Banks, 40 + number, tag));
      for (int tag = 0; tag < Ways; tag++) begin
        data_t data;
        cluster_read(inst, lines[tag], data);
      end
    end else begin
      fill_set(inst, number % Banks, 40 + number, lines);
    end
    wait_quiet();
    home.hold_wbacks[inst] = 1;
    start_cycle = monitor.now;
    start_read(inst, lines[Ways], miss);
    wait_evict(inst, start_cycle, 200, evict);
    if (evict == null || evict.req.op != (clean ? ReqCleanEvict : ReqDirtyEvict)) begin
      fail($sformatf("%s: the miss sent no %s", what, clean ? "CleanEvict" : "DirtyEvict"));
      return;
    end
    victim = {evict.req.addr, 6'b0};
    old_value = value_of(victim);

    // the home still holds the instance as owner, so its snoop meets the table entry
    if (miss_first) begin
      start_read(inst, victim, again);
      wait_tag(inst, evict.req.addr, evict.cycle, int'(StP), 100, allocate);
      if (allocate == null) fail($sformatf("%s: the miss on the victim wrote no tag", what));
      start_host(kind, victim, host);
      wait_answer(inst, evict.req.addr, evict.cycle, 300, snoop, answer);
    end else begin
      start_host(kind, victim, host);
      wait_answer(inst, evict.req.addr, evict.cycle, 300, snoop, answer);
      start_read(inst, victim, again);
    end
    if (snoop == null) begin
      fail($sformatf("%s: no snoop reached the instance while its writeback was pending", what));
      return;
    end
    if (clean) check_answer(answer, what, SrspRspI, 1'b0, '0);
    else check_answer(answer, what, kind == 1 ? SrspRspV : SrspRspI, 1'b1, old_value);

    // a probe of the same entry finds it snooped, clean, or still dirty after a probe
    again_snoop = home.inject_snoop(inst, SnpProbe, evict.req.addr);
    while (!again_snoop.answered && waited < 200) begin
      home.wait_cycles(1);
      waited++;
    end
    if (!again_snoop.answered) fail($sformatf("%s: second snoop never answered", what));
    else if (clean || kind != 1) begin
      if (again_snoop.answer != SrspRspI || again_snoop.has_data)
        fail($sformatf(
             "%s: second snoop answered %s%s, expected RspI",
             what,
             again_snoop.answer.name(),
             again_snoop.has_data ? " with data" : ""
             ));
    end else if (again_snoop.answer != SrspRspV || !again_snoop.has_data ||
                 again_snoop.data !== old_value) begin
      fail($sformatf(
           "%s: second snoop answered %s, expected RspV with the line",
           what,
           again_snoop.answer.name()
           ));
    end
    if (miss_first && allocate != null && allocate.cycle >= snoop.cycle)
      fail($sformatf("%s: the miss reached its tag after the snoop arrived", what));
    wait_done(host, 2000, kind_name(kind), ok);
    if (!ok) return;
    if (kind != 2 && host.data !== old_value)
      fail($sformatf("%s: %s returned %h, expected %h", what, kind_name(kind), host.data, old_value
           ));

    // the line's request waits for the acknowledgment
    wait_wback(evict.req.addr);
    if (!home.wback_held(inst, evict.req.addr))
      fail($sformatf("%s: the home never acknowledged the eviction", what));
    home.wait_cycles(40);
    if (monitor.find_req(inst, evict.req.addr, evict.cycle) != null)
      fail($sformatf("%s: request for the victim sent while its writeback was pending", what));
    if (again.done) fail($sformatf("%s: read of the victim finished before its WbAck", what));
    home.release_wback(inst, evict.req.addr);
    wait_done(again, 2000, "read of the victim", ok);
    if (!ok) return;
    check_read(again, victim, value_of(victim), what);

    wback   = monitor.find_rsp(inst, RspWbAck, evict.req.tag, evict.cycle);
    request = monitor.find_req(inst, evict.req.addr, evict.cycle);
    if (wback == null || request == null) fail($sformatf("%s: no WbAck or no request seen", what));
    else begin
      if (request.cycle <= wback.cycle)
        fail($sformatf(
             "%s: request at %0d not after the WbAck at %0d", what, request.cycle, wback.cycle));
      if (snoop.cycle > evict.cycle && snoop.cycle < wback.cycle) reached++;
    end
    if ((clean || kind != 1) && home.stat(clean ? "stale_clean" : "stale_dirty") != stale + 1)
      fail($sformatf(
           "%s: %0d stale evictions, expected 1",
           what,
           home.stat(
               clean ? "stale_clean" : "stale_dirty"
           ) - stale
           ));
    $display(
        "%s: %s, eviction at %0d, snoop at %0d answered %s at %0d, WbAck at %0d, request at %0d",
        name, what, evict.cycle, snoop.cycle, answer == null ? "never" : answer.srsp.op.name(),
        answer == null ? 0 : answer.cycle, wback == null ? 0 : wback.cycle,
        request == null ? 0 : request.cycle);

    wait_done(miss, 2000, "miss", ok);
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    wait_quiet();
  endtask

  task body();
    start();
    // evictions reach the home late, so a snoop can still be sent after one is posted
    home.cfg.latency_to_home = 24;
    for (int number = 0; number < 12; number++)
      trial(number, number % 2, (number / 2) % 3, number >= 6);
    home.cfg.latency_to_home = -1;
    read_back();
    $display("%s: %0d of 12 snoops arrived between the eviction and its WbAck", name, reached);
    if (reached != 12) fail($sformatf("only %0d of 12 snoops met a pending writeback", reached));
    home.print_stats();
  endtask

endclass

// a miss that reaches its tag in the cycle in which its line's WbAck is applied
class chc_test_race_wback_miss extends chc_race_test;

  longint release_to_wback;
  longint read_to_tag;
  int hits;

  function new(chc_bhome home);
    super.new(home, "race_wback_miss");
  endfunction

  // the read of the victim is started offset cycles after the WbAck is released
  task trial(int number, int offset, output longint delta, output bit ok);
    addr_t lines[$];
    addr_t victim;
    chc_race_op miss;
    chc_race_op again;
    chc_race_event evict;
    chc_race_event allocate;
    chc_race_event wback;
    chc_race_event request;
    longint release_cycle;
    longint read_cycle;
    string what = $sformatf("trial %0d (offset %0d)", number, offset);

    ok = 0;
    fill_set(inst, number % Banks, 80 + number, lines);
    wait_quiet();
    home.hold_wbacks[inst] = 1;
    start_read(inst, lines[Ways], miss);
    wait_evict(inst, monitor.now, 200, evict);
    if (evict == null) begin
      fail($sformatf("%s: the miss evicted nothing", what));
      return;
    end
    victim = {evict.req.addr, 6'b0};
    wait_wback(evict.req.addr);
    if (!home.wback_held(inst, evict.req.addr)) begin
      fail($sformatf("%s: the home never acknowledged the eviction", what));
      return;
    end
    wait_done(miss, 2000, "miss", ok);
    if (!ok) return;

    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        release_cycle = monitor.now;
        home.release_wback(inst, evict.req.addr);
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        read_cycle = monitor.now;
        start_read(inst, victim, again);
      end
    join
    wait_done(again, 3000, "read of the victim", ok);
    if (!ok) return;
    check_read(again, victim, value_of(victim), what);

    wback = monitor.find_rsp(inst, RspWbAck, evict.req.tag, evict.cycle);
    allocate = monitor.find_tag(inst, evict.req.addr, evict.cycle, int'(StP));
    request = monitor.find_req(inst, evict.req.addr, evict.cycle);
    if (wback == null || allocate == null || request == null) begin
      fail($sformatf("%s: WbAck, tag write or request of the victim not seen", what));
      ok = 0;
      return;
    end
    if (request.cycle <= wback.cycle)
      fail($sformatf(
           "%s: request at %0d not after the WbAck at %0d", what, request.cycle, wback.cycle));
    if (number == 0) begin
      release_to_wback = wback.cycle - release_cycle;
      read_to_tag = allocate.cycle - read_cycle;
    end
    delta = allocate.cycle - wback.cycle;
    $display("%s: %s, WbAck at %0d, miss decided at %0d, request at %0d", name, what, wback.cycle,
             allocate.cycle, request.cycle);

    // the WbAck is applied in the cycle after it arrives
    if (delta == 1) hits++;
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    wait_quiet();
  endtask

  task body();
    longint delta;
    bit ok;
    start();
    trial(0, 0, delta, ok);
    if (!ok) return;
    for (int target = -3; target <= 4; target++) begin
      int offset = int'(release_to_wback) - int'(read_to_tag) + target;
      trial(target + 4, offset, delta, ok);
      if (!ok) return;
    end
    read_back();
    $display("%s: %0d misses decided in the cycle in which their line's WbAck was applied", name,
             hits);
    if (hits == 0) fail("no miss was decided in the cycle in which its line's WbAck was applied");
    home.print_stats();
  endtask

endclass

// partial writes merged into lines being filled, under RdShared, RdOwn and a shared grant
class chc_test_race_merge_fill extends chc_race_test;

  int reached;

  function new(chc_bhome home);
    super.new(home, "race_merge_fill");
  endfunction

  // every request of the list ends after the fill's GO, with the merged line
  function void check_list(string what, addr_t addr, chc_race_op ops[$], bit writes[$],
                           longint go_cycle);
    foreach (ops[i]) begin
      if (!ops[i].done) fail($sformatf("%s: request %0d never finished", what, i));
      else if (ops[i].t_end <= go_cycle)
        fail(
            $sformatf(
            "%s: request %0d finished at %0d, before the GO at %0d", what, i, ops[i].t_end, go_cycle
            ));
      else if (writes[i] && ops[i].err) fail($sformatf("%s: write %0d answered SLVERR", what, i));
      else if (!writes[i]) check_read(ops[i], addr, value_of(addr), what);
    end
  endfunction

  task wait_all(chc_race_op ops[$], string what, output bit ok);
    ok = 1;
    foreach (ops[i]) begin
      bit done;
      wait_done(ops[i], 3000, $sformatf("%s: request %0d", what, i), done);
      ok &= done;
    end
  endtask

  // a read miss or a partial write miss, joined by two partial writes and a read while the
  // home holds the grant
  task joined(int number, bit write_first);
    addr_t addr = set_line(number % Banks, 120 + number, 0);
    line_t line = line_of(addr);
    chc_race_op ops[$];
    bit writes[$];
    chc_race_op op;
    chc_race_event request;
    chc_race_event go;
    chc_race_event fill;
    string what = $sformatf("%s tracker", write_first ? "RdOwn" : "RdShared");
    longint start_cycle = monitor.now;
    bit ok;

    home.hold_grants[inst] = 1;
    if (write_first) start_write(inst, addr, 1, op);
    else start_read(inst, addr, op);
    ops.push_back(op);
    writes.push_back(write_first);
    wait_req(inst, line, start_cycle, 200, request);
    if (request == null) begin
      fail($sformatf("%s: no request", what));
      return;
    end
    if (request.req.op != (write_first ? ReqRdOwn : ReqRdShared))
      fail($sformatf("%s: sent %s", what, request.req.op.name()));
    for (int i = 0; i < 3; i++) begin
      if (i < 2) start_write(inst, addr, 1, op);
      else start_read(inst, addr, op);
      ops.push_back(op);
      writes.push_back(i < 2);
      home.wait_cycles(2);
    end
    home.wait_cycles(30);
    foreach (ops[i])
      if (ops[i].done) fail($sformatf("%s: request %0d ended before the fill", what, i));
    home.hold_grants[inst] = 0;
    home.release_grant(inst, line);
    wait_all(ops, what, ok);
    if (!ok) return;
    go   = monitor.find_rsp(inst, RspGo, request.req.tag, request.cycle);
    fill = monitor.find_tag(inst, line, request.cycle, int'(StM));
    if (go == null) fail($sformatf("%s: no GO", what));
    else check_list(what, addr, ops, writes, go.cycle);
    if (fill == null) fail($sformatf("%s: the fill did not leave the line in M", what));
    if (monitor.count_req(inst, line) != 1)
      fail($sformatf("%s: %0d requests for one line", what, monitor.count_req(inst, line)));
    if (go != null && fill != null) reached++;
    wait_quiet();
  endtask

  // a read waits on the line's writeback and a partial write joins it, so RdOwn is sent
  task unissued(int number);
    addr_t lines[$];
    addr_t victim;
    chc_race_op miss;
    chc_race_op ops[$];
    bit writes[$];
    chc_race_op op;
    chc_race_event evict;
    chc_race_event allocate;
    chc_race_event request;
    chc_race_event go;
    string what = "tracker waiting on the table";
    bit ok;

    fill_set(inst, number % Banks, 120 + number, lines);
    wait_quiet();
    home.hold_wbacks[inst] = 1;
    start_read(inst, lines[Ways], miss);
    wait_evict(inst, monitor.now, 200, evict);
    if (evict == null) begin
      fail($sformatf("%s: the miss evicted nothing", what));
      return;
    end
    victim = {evict.req.addr, 6'b0};
    start_read(inst, victim, op);
    ops.push_back(op);
    writes.push_back(0);
    wait_tag(inst, evict.req.addr, evict.cycle, int'(StP), 100, allocate);
    if (allocate == null) fail($sformatf("%s: the read wrote no tag", what));
    start_write(inst, victim, 1, op);
    ops.push_back(op);
    writes.push_back(1);
    wait_wback(evict.req.addr);
    home.wait_cycles(20);
    if (monitor.find_req(inst, evict.req.addr, evict.cycle) != null)
      fail($sformatf("%s: request sent before the WbAck", what));
    home.release_wback(inst, evict.req.addr);
    wait_all(ops, what, ok);
    if (!ok) return;
    request = monitor.find_req(inst, evict.req.addr, evict.cycle);
    if (request == null) begin
      fail($sformatf("%s: no request", what));
      return;
    end
    if (request.req.op != ReqRdOwn)
      fail($sformatf("%s: a write joined before issue, and %s was sent", what, request.req.op.name()
           ));
    go = monitor.find_rsp(inst, RspGo, request.req.tag, request.cycle);
    if (go == null) fail($sformatf("%s: no GO", what));
    else check_list(what, victim, ops, writes, go.cycle);
    if (request.req.op == ReqRdOwn && go != null) reached++;
    wait_done(miss, 2000, "miss", ok);
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    wait_quiet();
  endtask

  // the host shares the line, so the read gets GO-S after a write joined, and the tracker must
  // own the line before anything is answered
  task shared_grant(int number);
    addr_t addr = set_line(number % Banks, 120 + number, 0);
    line_t line = line_of(addr);
    chc_race_op ops[$];
    bit writes[$];
    chc_race_op op;
    chc_race_op host;
    chc_race_event first;
    chc_race_event go_shared;
    chc_race_event second;
    chc_race_event go_owned;
    string what = "shared grant after a merged write";
    longint start_cycle;
    bit ok;

    start_host(0, addr, host);
    wait_done(host, 1000, "host read", ok);
    if (home.host_state(line) == StI) fail($sformatf("%s: the host holds no copy", what));
    start_cycle = monitor.now;
    home.hold_grants[inst] = 1;
    start_read(inst, addr, op);
    ops.push_back(op);
    writes.push_back(0);
    wait_req(inst, line, start_cycle, 200, first);
    if (first == null) begin
      fail($sformatf("%s: no request", what));
      return;
    end
    start_write(inst, addr, 1, op);
    ops.push_back(op);
    writes.push_back(1);
    home.wait_cycles(2);
    start_read(inst, addr, op);
    ops.push_back(op);
    writes.push_back(0);
    home.wait_cycles(30);
    home.hold_grants[inst] = 0;
    home.release_grant(inst, line);
    wait_all(ops, what, ok);
    if (!ok) return;

    go_shared = monitor.find_rsp(inst, RspGo, first.req.tag, first.cycle);
    second = monitor.find_req(inst, line, first.cycle + 1);
    if (go_shared == null || go_shared.rsp.grant != GrantS) begin
      fail($sformatf("%s: the first GO was not GO-S", what));
      return;
    end
    if (second == null || second.req.op != ReqRdOwn) begin
      fail($sformatf("%s: no RdOwn after GO-S", what));
      return;
    end
    if (second.req.tag != first.req.tag)
      fail($sformatf(
           "%s: RdOwn from tracker %0d, the read used %0d", what, second.req.tag, first.req.tag));
    go_owned = monitor.find_rsp(inst, RspGo, second.req.tag, second.cycle);
    if (go_owned == null || go_owned.rsp.grant != GrantE) begin
      fail($sformatf("%s: no GO-E for the RdOwn", what));
      return;
    end
    check_list(what, addr, ops, writes, go_owned.cycle);
    if (monitor.find_tag(inst, line, first.cycle, int'(StS)) != null)
      fail($sformatf("%s: the line was published in S with merged bytes", what));
    if (monitor.find_tag(inst, line, go_owned.cycle, int'(StM)) == null)
      fail($sformatf("%s: the line did not end in M", what));
    if (home.host_state(line) != StI) fail($sformatf("%s: host copy not invalidated", what));
    else reached++;
    wait_quiet();
    host_check_read(addr, 1'b1, value_of(addr), "host probe of the merged line");
    wait_quiet();
  endtask

  task body();
    start();
    joined(0, 0);
    joined(1, 1);
    unissued(2);
    shared_grant(3);
    joined(4, 0);
    joined(5, 1);
    shared_grant(6);
    read_back();
    $display("%s: %0d of 7 merges met their fill as intended", name, reached);
    if (reached != 7) fail($sformatf("only %0d of 7 merges met their fill", reached));
    home.print_stats();
  endtask

endclass

// snoops answered while the instance has no request credit and its evictions wait for one
class chc_test_race_credit_drain extends chc_race_test;

  function new(chc_bhome home);
    super.new(home, "race_credit_drain");
  endfunction

  task body();
    addr_t set_lines[$];
    addr_t held[$];
    addr_t fresh[$];
    addr_t victims[$];
    int kinds[$];
    bit in_table[$];
    data_t old_values[$];
    chc_race_op reads[$];
    chc_race_op hosts[$];
    chc_race_op op;
    longint dry_cycle;
    longint last_answer = 0;
    longint unsigned stale;
    int credits;
    int waited = 0;
    int open_snoops = 0;
    int most_open = 0;
    int from_table = 0;
    bit ok;

    start();
    fill_set(inst, 2, 200, set_lines);
    for (int i = 0; i < 4; i++) begin
      held.push_back(set_line(i, 210, 0));
      write_full(inst, held[i]);
    end
    wait_quiet();

    // the instance spends its last request credits and four misses are left without one
    home.hold_req_credits(inst, 1);
    credits = home.req_credits_held_by(inst);
    for (int i = 0; i < credits + 4; i++) begin
      fresh.push_back(set_line(i % Banks, 220 + i / Banks, 0));
      start_read(inst, fresh[i], op);
      reads.push_back(op);
    end
    while (home.req_credits_held_by(
        inst
    ) != 0 && waited < 2000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (home.req_credits_held_by(inst) != 0) begin
      fail("the instance never ran out of request credits");
      return;
    end
    home.wait_cycles(40);
    dry_cycle = monitor.now;

    // four dirty victims enter the table and cannot be sent
    for (int i = 0; i < 4; i++) begin
      chc_race_event evict;
      start_read(inst, set_line(2, 200, Ways + i), op);
      reads.push_back(op);
      wait_tag(inst, line_of(set_line(2, 200, Ways + i)), dry_cycle, int'(StP), 100, evict);
      if (evict == null || !evict.old_valid || index_of(set_lines, evict.old_line) < 0) begin
        fail($sformatf("miss on tag %0d evicted none of the dirty lines", Ways + i));
        return;
      end
      victims.push_back({evict.old_line, 6'b0});
    end

    // eight snoops at once, to the table entries and to dirty ways
    foreach (victims[i]) begin
      held.push_back(victims[i]);
    end
    stale = home.stat("stale_dirty");
    for (int i = 0; i < held.size(); i++) begin
      int kind = i % 3;
      kinds.push_back(kind);
      in_table.push_back(i >= 4);
      old_values.push_back(value_of(held[i]));
      start_host(kind, held[i], op);
      hosts.push_back(op);
    end
    foreach (hosts[i]) begin
      wait_done(hosts[i], 3000, $sformatf("%s of %h", kind_name(kinds[i]), held[i]), ok);
      if (!ok) return;
    end

    foreach (held[i]) begin
      chc_race_event snoop;
      chc_race_event answer;
      string what = $sformatf(
          "%s of the %s line %h",
          snoop_of(
              kinds[i]
          ).name(),
          in_table[i] ? "evicted" : "dirty",
          held[i]
      );
      srsp_op_e op_expected;
      wait_answer(inst, line_of(held[i]), dry_cycle, 1, snoop, answer);
      case (kinds[i])
        0: op_expected = in_table[i] ? SrspRspI : SrspRspS;
        1: op_expected = SrspRspV;
        default: op_expected = SrspRspI;
      endcase
      check_answer(answer, what, op_expected, 1'b1, old_values[i]);
      if (kinds[i] != 2 && hosts[i].data !== old_values[i])
        fail($sformatf("%s: host got %h, expected %h", what, hosts[i].data, old_values[i]));
      if (answer != null && answer.cycle > last_answer) last_answer = answer.cycle;
      if (in_table[i] && answer != null && monitor.find_req(
              inst, line_of(held[i]), dry_cycle, 1'b0
          ) == null)
        from_table++;
    end

    // snoops open at once, and no request left while they drained
    for (int i = 0; i < monitor.events[inst].size(); i++) begin
      chc_race_event entry = monitor.events[inst][i];
      if (entry.cycle < dry_cycle) continue;
      if (entry.kind == RaceSnp) open_snoops++;
      if (entry.kind == RaceSrsp) open_snoops--;
      if (open_snoops > most_open) most_open = open_snoops;
      if (entry.kind == RaceReq)
        fail($sformatf("%s sent at %0d with no request credit", entry.req.op.name(), entry.cycle));
    end
    if (home.req_credits_held_by(inst) != 0) fail("the instance got request credits back early");
    $display("%s: %0d snoops open at most, %0d answered from table entries waiting for a credit",
             name, most_open, from_table);
    if (most_open < 4) fail($sformatf("only %0d snoops were open at once", most_open));
    if (from_table != 4)
      fail($sformatf("%0d of 4 evicted lines answered while their DirtyEvict waited", from_table));

    // the evictions and the misses go out once credits return
    home.hold_req_credits(inst, 0);
    foreach (reads[i]) begin
      wait_done(reads[i], 3000, "read", ok);
      if (!ok) return;
    end
    wait_quiet();
    foreach (victims[i]) begin
      chc_race_event evict = monitor.find_req(inst, line_of(victims[i]), dry_cycle, 1'b0);
      if (evict == null || evict.req.op != ReqDirtyEvict)
        fail($sformatf("no DirtyEvict of %h after the credits returned", victims[i]));
      else if (evict.cycle <= last_answer)
        fail($sformatf("DirtyEvict of %h sent before the snoops were answered", victims[i]));
    end
    // a probe leaves the entry unsnooped, so its DirtyEvict still counts
    foreach (held[i]) if (in_table[i] && kinds[i] != 1) stale++;
    if (home.stat("stale_dirty") != stale)
      fail($sformatf("%0d stale DirtyEvicts, expected %0d", home.stat("stale_dirty"), stale));
    foreach (reads[i]) begin
      addr_t addr = i < fresh.size() ? fresh[i] : set_line(2, 200, Ways + i - fresh.size());
      check_read(reads[i], addr, value_of(addr), "read without request credit");
    end
    read_back();
    home.print_stats();
  endtask

endclass

// every tracker busy, and snoops to trackers that have their GO but not their data
class chc_test_race_granted_snoop extends chc_race_test;

  function new(chc_bhome home);
    super.new(home, "race_granted_snoop");
  endfunction

  function int requests_since(longint cycle);
    int found = 0;
    for (int i = 0; i < monitor.events[inst].size(); i++) begin
      chc_race_event entry = monitor.events[inst][i];
      if (entry.kind == RaceReq && entry.cycle >= cycle && entry.req.op inside {ReqRdShared, ReqRdOwn})
        found++;
    end
    return found;
  endfunction

  function int fills_since(longint cycle);
    int found = 0;
    for (int i = 0; i < monitor.events[inst].size(); i++) begin
      if (monitor.events[inst][i].kind == RaceFdat && monitor.events[inst][i].cycle >= cycle)
        found++;
    end
    return found;
  endfunction

  task body();
    addr_t lines[$];
    data_t old_values[line_t];
    chc_race_op reads[$];
    chc_race_op hosts[$];
    chc_race_event requests[$];
    chc_race_op op;
    chc_home_snoop ungranted;
    chc_home_snoop probes[$];
    chc_race_event second;
    longint start_cycle;
    int kinds[3] = '{0, 2, 1};
    int count = 0;
    int steady = 0;
    int reached = 0;
    bit ok;

    start();
    home.hold_grants[inst] = 1;
    start_cycle = monitor.now;
    for (int i = 0; i < Trackers + 16; i++) begin
      lines.push_back(set_line(i % Banks, 8 + i / Banks, 3));
      old_values[line_of(lines[i])] = value_of(lines[i]);
      start_read(inst, lines[i], op);
      reads.push_back(op);
    end

    // all trackers wait for their GO
    while (steady < 100) begin
      home.wait_cycles(1);
      if (requests_since(start_cycle) == count) steady++;
      else steady = 0;
      count = requests_since(start_cycle);
    end
    $display("%s: %0d requests outstanding", name, count);
    if (count != Trackers)
      fail($sformatf("%0d requests outstanding, expected %0d", count, Trackers));
    for (int i = 0; i < monitor.events[inst].size() && requests.size() < 4; i++) begin
      chc_race_event entry = monitor.events[inst][i];
      if (entry.kind == RaceReq && entry.cycle >= start_cycle) requests.push_back(entry);
    end

    // before its GO a tracker's line is invalid to a snoop
    ungranted = home.inject_snoop(inst, SnpInv, requests[3].req.addr);
    requests.pop_back();
    home.wait_cycles(40);
    if (!ungranted.answered || ungranted.answer != SrspRspI || ungranted.has_data)
      fail("snoop of a line whose tracker has no GO not answered RspI at once");

    // GO without data, then a snoop of each line and a probe behind it
    foreach (requests[i]) home.release_go(inst, requests[i].req.addr);
    home.wait_cycles(20);
    foreach (requests[i]) begin
      start_host(kinds[i], {requests[i].req.addr, 6'b0}, op);
      hosts.push_back(op);
    end
    home.wait_cycles(10);
    foreach (requests[i]) probes.push_back(home.inject_snoop(inst, SnpProbe, requests[i].req.addr));
    home.wait_cycles(100);
    foreach (requests[i]) begin
      chc_race_event go = monitor.find_rsp(inst, RspGo, requests[i].req.tag, requests[i].cycle);
      chc_race_event snoop = monitor.find_snp(inst, requests[i].req.addr, start_cycle);
      string what = $sformatf("%s of a line with GO and no data", snoop_of(kinds[i]).name());
      if (go == null || snoop == null) begin
        fail($sformatf("%s: GO or snoop not seen", what));
        continue;
      end
      if (snoop.cycle <= go.cycle) fail($sformatf("%s: snoop ahead of the GO", what));
      if (monitor.find_srsp(inst, snoop.snp.tag, snoop.cycle) != null)
        fail($sformatf("%s: answered before the fill data arrived", what));
      if (hosts[i].done) fail($sformatf("%s: host access ended before the fill", what));
      if (fills_since(start_cycle) == 0 && requests_since(start_cycle) == Trackers) reached++;
    end

    // the data lets the fills finish, and the snoops are answered from the state they leave
    foreach (requests[i]) home.release_grant(inst, requests[i].req.addr);
    foreach (requests[i]) begin
      chc_race_event snoop;
      chc_race_event answer;
      chc_race_event fill;
      string what = $sformatf("%s of a line with GO and no data", snoop_of(kinds[i]).name());
      srsp_op_e op_expected = kinds[i] == 0 ? SrspRspS : kinds[i] == 1 ? SrspRspV : SrspRspI;
      wait_done(hosts[i], 2000, what, ok);
      if (!ok) return;
      wait_answer(inst, requests[i].req.addr, start_cycle, 1, snoop, answer);
      fill = monitor.find_fdat(inst, requests[i].req.tag, start_cycle);
      check_answer(answer, what, op_expected, 1'b0, '0);
      if (fill == null || answer == null || answer.cycle <= fill.cycle)
        fail($sformatf("%s: answered before its fill data", what));
      if (kinds[i] != 2 && hosts[i].data !== old_values[requests[i].req.addr])
        fail($sformatf(
             "%s: host got %h, expected %h", what, hosts[i].data, old_values[requests[i].req.addr]
             ));

      // the probe behind it is answered later, from the state that the first snoop left
      for (int waited = 0; waited < 200 && !probes[i].answered; waited++) home.wait_cycles(1);
      second = monitor.find_srsp(inst, probes[i].tag, start_cycle);
      if (!probes[i].answered || second == null)
        fail($sformatf("%s: probe behind it unanswered", what));
      else if (answer != null && second.cycle <= answer.cycle)
        fail($sformatf("%s: probe behind it answered first", what));
      else if (probes[i].has_data || probes[i].answer != (kinds[i] == 2 ? SrspRspI : SrspRspV))
        fail($sformatf("%s: probe behind it answered %s", what, probes[i].answer.name()));
    end

    home.hold_grants[inst] = 0;
    home.release_grants(inst);
    foreach (reads[i]) begin
      wait_done(reads[i], 3000, "read", ok);
      if (!ok) return;
      check_read(reads[i], lines[i], old_values[line_of(lines[i])], "read behind busy trackers");
    end
    $display("%s: %0d of 3 snoops met a granted tracker with every tracker busy", name, reached);
    if (reached != 3) fail($sformatf("only %0d of 3 snoops met the intended state", reached));
    wait_quiet();
    read_back();
    home.print_stats();
  endtask

endclass

// a fill answering five reads of one tracker while the other banks hit, under R backpressure
class chc_test_race_secondaries extends chc_race_test;

  function new(chc_bhome home);
    super.new(home, "race_secondaries");
  endfunction

  // The grant is released after release_at hits have been started. shift is how many hits
  // later the release should come to put the fill in the middle of the stream.
  task round(int number, int release_at, output bit reached, output int shift);
    addr_t missed = set_line(0, 160 + number, 0);
    addr_t hits[$];
    chc_race_op primary[$];
    chc_race_op others[$];
    addr_t other_lines[$];
    chc_race_op op;
    chc_race_event request;
    chc_race_event go;
    chc_race_event data;
    rtl_event_t pushes[$];
    rtl_event_t fill_push[$];
    rtl_event_t meets[$];
    longint start_cycle;
    longint pushed;
    longint ready;
    int tracker;
    int nearby;
    int met;
    int hits_before;
    int hits_after;
    bit ok;

    reached = 0;
    shift   = 0;

    // hit lines of banks 1 to 3, taken in turn so that every bank answers every third cycle
    for (int i = 0; i < 8; i++) begin
      for (int bank = 1; bank < Banks; bank++) begin
        data_t data;
        hits.push_back(set_line(bank, 160 + number, i));
        cluster_read(inst, hits[$], data);
        void'(value_of(hits[$]));
      end
    end
    wait_quiet();

    // the miss and four reads that join it
    cluster.set_r_ready(inst, 30);
    home.hold_grants[inst] = 1;
    start_cycle = monitor.now;
    for (int i = 0; i <= Secondaries; i++) begin
      start_read(inst, missed, op);
      primary.push_back(op);
      home.wait_cycles(1);
    end
    wait_req(inst, line_of(missed), start_cycle, 200, request);
    home.wait_cycles(20);
    if (request == null) begin
      fail("no request for the missed line");
      return;
    end
    tracker = int'(request.req.tag);
    if (monitor.count_req(inst, line_of(missed)) != 1)
      fail($sformatf("%0d requests for one line", monitor.count_req(inst, line_of(missed))));
    foreach (primary[i])
      if (primary[i].done) fail("a read of the missed line ended before its fill");

    // hits in the other banks, one a cycle, with the fill released in the middle
    chc_rtl_trace::clear(inst);
    for (int i = 0; i < 60; i++) begin
      start_read(inst, hits[i%hits.size()], op);
      others.push_back(op);
      other_lines.push_back(hits[i%hits.size()]);
      if (i == release_at) begin
        home.hold_grants[inst] = 0;
        home.release_grant(inst, line_of(missed));
      end
      home.wait_cycles(1);
    end
    foreach (primary[i]) begin
      wait_done(primary[i], 3000, "read of the missed line", ok);
      if (!ok) return;
      check_read(primary[i], missed, value_of(missed), "secondary read");
    end
    foreach (others[i]) begin
      wait_done(others[i], 3000, "hit", ok);
      if (!ok) return;
      check_read(others[i], other_lines[i], value_of(other_lines[i]), "hit beside the fill");
    end
    cluster.set_r_ready(inst, 100);

    // no read of the missed line ended before its GO and data were in
    go   = monitor.find_rsp(inst, RspGo, request.req.tag, request.cycle);
    data = monitor.find_fdat(inst, request.req.tag, request.cycle);
    if (go == null || data == null) begin
      fail("GO or data of the missed line not seen");
      return;
    end
    ready = go.cycle > data.cycle ? go.cycle : data.cycle;
    foreach (primary[i])
      if (primary[i].t_end <= ready) fail("a read of the missed line ended early");

    // the fill's five responses entered the queue of bank 0 in S4
    chc_rtl_trace::find(inst, RtlRspPush, 0, tracker, pushes);
    foreach (pushes[i]) if (pushes[i].fill) fill_push.push_back(pushes[i]);
    if (fill_push.size() != 1 || fill_push[0].count != Secondaries + 1) begin
      fail($sformatf(
           "round %0d: %0d fills of tracker %0d, %0d responses in the first",
           number,
           fill_push.size(),
           tracker,
           fill_push.size() != 0 ? fill_push[0].count : 0
           ));
      return;
    end
    pushed = fill_push[0].cycle;

    // banks 1 to 3 reached S4 in the three cycles after it, and their responses met the fill's
    // on the response bus
    nearby = 0;
    hits_before = 0;
    hits_after = 0;
    for (int bank = 1; bank < Banks; bank++) begin
      bit near;
      chc_rtl_trace::find(inst, RtlRspPush, bank, -1, pushes);
      foreach (pushes[i]) begin
        if (pushes[i].cycle > pushed && pushes[i].cycle <= pushed + 3) near = 1;
        if (pushes[i].cycle < pushed) hits_before++;
        if (pushes[i].cycle > pushed) hits_after++;
      end
      nearby |= int'(near) << bank;
    end
    chc_rtl_trace::find(inst, RtlRspMeet, 0, tracker, meets);
    met = 0;
    foreach (meets[i]) met |= meets[i].banks;
    $display(
        "%s: round %0d, release after hit %0d, fill of tracker %0d in S4 after %0d hits, before %0d",
        name, number, release_at, tracker, hits_before, hits_after);
    $display("%s: round %0d, banks %b in S4 within 3 cycles after it, banks %b met it on the bus",
             name, number, nearby[Banks-1:0], met[Banks-1:0]);
    reached = nearby == 'b1110 && met == 'b1110;
    if (!reached) shift = (hits_after - hits_before) / 2;
    if (!reached && shift == 0) shift = 1;
    wait_quiet();
  endtask

  task body();
    int count = 0;
    int number = 0;
    int release_at = 20;
    start();
    chc_rtl_trace::enabled = 1;
    for (int round_index = 0; round_index < 4; round_index++) begin
      bit reached = 0;
      for (int tries = 0; tries < 3 && !reached; tries++) begin
        int shift;
        round(number++, release_at, reached, shift);
        release_at = release_at + shift < 5 ? 5 : release_at + shift > 50 ? 50 : release_at + shift;
      end
      count += reached;
    end
    read_back();
    $display("%s: %0d of 4 fills met a stream of hits", name, count);
    if (count != 4) begin
      show_trace();
      fail($sformatf("only %0d of 4 fills met a stream of hits", count));
    end
    home.print_stats();
  endtask

endclass

// fills of two banks ready together while a snoop takes the slot of one of them
class chc_test_race_fill_snoop extends chc_race_test;

  int reached;

  function new(chc_bhome home);
    super.new(home, "race_fill_snoop");
  endfunction

  // The snoop is started offset cycles after both grants are released. shift is how many cycles
  // later the snoop must enter S0 of bank 0 to meet the first offer of the bank 0 fill, and 0
  // once it met it.
  task trial(int number, int offset, output int shift);
    addr_t snooped = set_line(0, 220 + number % 32, 1 + 2 * (number / 32));
    addr_t first = set_line(0, 180 + number % 32, 2 + 2 * (number / 32));
    addr_t second = set_line(1, 180 + number % 32, 2 + 2 * (number / 32));
    addr_t missed[2] = '{first, second};
    chc_race_op reads[2];
    chc_race_op host;
    chc_race_event requests[2];
    chc_race_event snoop;
    chc_race_event answer;
    rtl_event_t offers[$];
    rtl_event_t lost[$];
    rtl_event_t starts[2][$];
    rtl_event_t snoops[$];
    rtl_event_t found[$];
    longint start_cycle;
    longint late;
    longint other;
    data_t data;
    string what = $sformatf("trial %0d (offset %0d)", number, offset);
    bit ok;

    shift = 0;
    cluster_read(inst, snooped, data);
    void'(value_of(snooped));
    wait_quiet();
    home.hold_grants[inst] = 1;
    start_cycle = monitor.now;
    foreach (missed[i]) start_read(inst, missed[i], reads[i]);
    foreach (missed[i]) begin
      wait_req(inst, line_of(missed[i]), start_cycle, 200, requests[i]);
      if (requests[i] == null) begin
        fail($sformatf("%s: no request for %h", what, missed[i]));
        return;
      end
    end
    home.wait_cycles(10);
    chc_rtl_trace::clear(inst);

    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        home.hold_grants[inst] = 0;
        home.release_grant(inst, line_of(first));
        home.release_grant(inst, line_of(second));
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        start_host(2, snooped, host);
      end
    join
    foreach (reads[i]) begin
      wait_done(reads[i], 2000, "read", ok);
      if (!ok) return;
      check_read(reads[i], missed[i], value_of(missed[i]), what);
    end
    wait_done(host, 2000, "host write", ok);
    if (!ok) return;
    wait_answer(inst, line_of(snooped), start_cycle, 1, snoop, answer);
    check_answer(answer, what, SrspRspI, 1'b0, '0);

    // the snoop and both fills as S0 of their banks saw them
    chc_rtl_trace::find(inst, RtlFillOffer, 0, int'(requests[0].req.tag), offers);
    chc_rtl_trace::find(inst, RtlFillLost, 0, int'(requests[0].req.tag), lost);
    foreach (missed[i])
      chc_rtl_trace::find(inst, RtlFillStart, i, int'(requests[i].req.tag), starts[i]);
    chc_rtl_trace::find(inst, RtlSnoopStart, 0, -1, found);
    foreach (found[i]) if (found[i].line == line_of(snooped)) snoops.push_back(found[i]);
    if (offers.size() == 0 || starts[0].size() != 1 || starts[1].size() != 1 || snoops.size() == 0)
    begin
      fail($sformatf(
           "%s: bank 0 fill offered %0d and started %0d times, bank 1 fill started %0d",
           what,
           offers.size(),
           starts[0].size(),
           starts[1].size()
           ));
      if (snoops.size() == 0) fail($sformatf("%s: the snoop never entered S0", what));
      return;
    end

    // the bank 0 fill lost its slot to the snoop and then entered S0 next to the bank 1 fill
    late  = starts[0][0].cycle;
    other = starts[1][0].cycle;
    $display("%s: %s, snoop in S0 at %0d, bank 0 fill offered at %0d%s and in S0 at %0d", name,
             what, snoops[0].cycle, offers[0].cycle, lost.size() != 0 ? $sformatf
             (", lost S0 at %0d", lost[0].cycle) : "", late);
    $display("%s: %s, bank 1 fill in S0 at %0d", name, what, other);
    if (lost.size() != 0 && lost[0].cycle == snoops[0].cycle && late > lost[0].cycle &&
        (late - other == 1 || other - late == 1) &&
        (late == lost[0].cycle + 1 || other == lost[0].cycle + 1)) begin
      reached++;
    end else begin
      // a snoop that met the offer lost to a fill that had the turn, so it moves on a cycle
      shift = lost.size() == 0 ? int'(offers[0].cycle - snoops[0].cycle) : 1;
      if (shift == 0) shift = 1;
    end
    wait_quiet();
  endtask

  task body();
    int offset = 0;
    int shift;
    longint aimed = 0;
    start();
    chc_rtl_trace::enabled = 1;
    // The fill and the snoop both carry the home's latency jitter, which a trial can miss by, so
    // the offset follows the mean of the offsets that the trials asked for rather than the last.
    for (int number = 0; number < 48 && reached < 2; number++) begin
      trial(number, offset, shift);
      aimed += offset + shift;
      offset = int'($floor(real'(aimed) / real'(number + 1) + 0.5));
    end
    read_back();
    $display("%s: %0d snoops took the slot of a ready fill beside a fill of another bank", name,
             reached);
    if (reached < 2) begin
      show_trace();
      fail($sformatf(
           "%0d snoops took the slot of a ready fill beside a fill of another bank", reached));
    end
    home.print_stats();
  endtask

endclass

// GO_ERR for a tracker with four requests waiting behind its primary
class chc_test_race_go_err extends chc_race_test;

  int reached;

  function new(chc_bhome home);
    super.new(home, "race_go_err");
  endfunction

  task round(int number, bit write_first);
    addr_t addr = set_line(number % Banks, 240 + number, 5);
    line_t line = line_of(addr);
    data_t original = value_of(addr);
    chc_race_op ops[$];
    bit writes[$];
    chc_race_op op;
    chc_race_event request;
    chc_race_event refusal;
    chc_race_event freed;
    longint start_cycle = monitor.now;
    string what = $sformatf("GO_ERR on a %s tracker", write_first ? "RdOwn" : "RdShared");
    data_t data;
    bit ok;

    home.refuse_line[line] = 1;
    home.hold_grants[inst] = 1;
    if (write_first) start_write(inst, addr, 1, op);
    else start_read(inst, addr, op);
    ops.push_back(op);
    writes.push_back(write_first);
    wait_req(inst, line, start_cycle, 200, request);
    if (request == null) begin
      fail($sformatf("%s: no request", what));
      return;
    end
    for (int i = 0; i < Secondaries; i++) begin
      if (i % 2 == 0) start_write(inst, addr, 1, op);
      else start_read(inst, addr, op);
      ops.push_back(op);
      writes.push_back(i % 2 == 0);
      home.wait_cycles(2);
    end
    home.wait_cycles(30);
    foreach (ops[i]) if (ops[i].done) fail($sformatf("%s: request %0d ended early", what, i));
    home.hold_grants[inst] = 0;
    home.release_grant(inst, line);
    foreach (ops[i]) begin
      wait_done(ops[i], 2000, $sformatf("%s: request %0d", what, i), ok);
      if (!ok) return;
    end

    // every request of the list fails, and the way is free again
    refusal = monitor.find_rsp(inst, RspGoErr, request.req.tag, request.cycle);
    if (refusal == null) begin
      fail($sformatf("%s: no GO_ERR seen", what));
      return;
    end
    foreach (ops[i]) begin
      if (!ops[i].err) fail($sformatf("%s: request %0d not answered SLVERR", what, i));
      if (ops[i].t_end <= refusal.cycle)
        fail($sformatf("%s: request %0d ended before GO_ERR", what, i));
    end
    if (monitor.count_req(inst, line) != 1)
      fail($sformatf("%s: %0d requests for one line", what, monitor.count_req(inst, line)));
    freed = monitor.find_tag(inst, line, refusal.cycle, int'(StI));
    if (freed == null) fail($sformatf("%s: the way did not return to I", what));
    else reached++;
    home.refuse_line.delete(line);

    // the refused writes are gone, and the line works again
    latest[line] = original;
    cluster_read(inst, addr, data);
    if (data !== original)
      fail($sformatf("%s: later read returned %h, expected %h", what, data, original));
    start_write(inst, addr, 1, op);
    wait_done(op, 2000, "later write", ok);
    if (op.err) fail($sformatf("%s: later write answered SLVERR", what));
    cluster_read(inst, addr, data);
    if (data !== value_of(addr))
      fail($sformatf(
           "%s: read after the later write returned %h, expected %h", what, data, value_of(addr)));
    wait_quiet();
  endtask

  task body();
    start();
    for (int number = 0; number < 4; number++) round(number, number % 2);
    read_back();
    if (reached != 4) fail($sformatf("only %0d of 4 refusals freed their way", reached));
    home.print_stats();
  endtask

endclass

// messages that no state expects are dropped and recorded, and traffic goes on
class chc_test_race_stray_msgs extends chc_race_test;

  localparam logic [ApbAddrWidth-1:0] IrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] IrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] ErrStatus = 12'h030;
  localparam logic [ApbAddrWidth-1:0] ErrFirst = 12'h034;
  localparam logic [ApbAddrWidth-1:0] ErrAddrLow = 12'h038;
  localparam logic [ApbAddrWidth-1:0] ErrAddrHigh = 12'h03C;

  int seen;

  function new(chc_bhome home);
    super.new(home, "race_stray_msgs");
  endfunction

  task check_reg(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] expected, string what);
    logic [ApbDataWidth-1:0] data;
    bit slverr;
    home.apb_read(inst, addr, data, slverr);
    if (slverr) fail($sformatf("%s: read of %h answered PSLVERR", what, addr));
    else if (data !== expected)
      fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, expected));
  endtask

  task write_reg(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    bit slverr;
    home.apb_write(inst, addr, data, slverr);
    if (slverr) fail($sformatf("write of %h to %h answered PSLVERR", data, addr));
  endtask

  // partial writes then reads of twenty lines in one set of each bank, so evictions flow as well
  task traffic(int number);
    chc_race_op ops[$];
    addr_t lines[$];
    chc_race_op op;
    bit ok;
    for (int i = 0; i < 80; i++) begin
      lines.push_back(set_line(i % Banks, 100 + number, i / Banks));
      start_write(inst, lines[i], 1, op);
      ops.push_back(op);
    end
    foreach (ops[i]) begin
      wait_done(ops[i], 4000, "write", ok);
      if (!ok) return;
      if (ops[i].err) fail($sformatf("write of %h answered SLVERR", lines[i]));
    end
    ops.delete();
    foreach (lines[i]) begin
      start_read(inst, lines[i], op);
      ops.push_back(op);
    end
    foreach (ops[i]) begin
      wait_done(ops[i], 4000, "read", ok);
      if (!ok) return;
      check_read(ops[i], lines[i], value_of(lines[i]), "traffic after a dropped message");
    end
    wait_quiet();
  endtask

  // the message reached an idle instance
  task expect_wire(race_event_e kind, int code, int tag, longint after, string what);
    chc_race_event entry = null;
    home.wait_cycles(20);
    for (int i = 0; i < monitor.events[inst].size() && entry == null; i++) begin
      chc_race_event candidate = monitor.events[inst][i];
      if (candidate.cycle < after || candidate.kind != kind) continue;
      if (kind == RaceRsp && int'(candidate.rsp.op) == code && int'(candidate.rsp.tag) == tag)
        entry = candidate;
      if (kind == RaceFdat && int'(candidate.fdat.tag) == tag) entry = candidate;
      if (kind == RaceSnp && int'(candidate.snp.op) == code) entry = candidate;
    end
    if (entry == null) fail($sformatf("%s never reached the instance", what));
    else seen++;
  endtask

  // a GO for every tracker while the only busy one waits on the table to issue its request
  task waiting_go();
    addr_t lines[$];
    addr_t victim;
    chc_race_op miss;
    chc_race_op again;
    chc_race_event evict;
    chc_race_event allocate;
    int found = 0;
    bit ok;

    fill_set(inst, 1, 150, lines);
    wait_quiet();
    home.hold_wbacks[inst] = 1;
    start_read(inst, lines[Ways], miss);
    wait_evict(inst, monitor.now, 200, evict);
    if (evict == null) begin
      fail("the miss evicted nothing");
      return;
    end
    wait_done(miss, 2000, "miss", ok);
    victim = {evict.req.addr, 6'b0};
    start_read(inst, victim, again);
    wait_tag(inst, evict.req.addr, evict.cycle, int'(StP), 100, allocate);
    if (allocate == null) begin
      fail("the miss on the victim wrote no tag");
      return;
    end
    home.wait_cycles(10);
    for (int tag = 0; tag < Trackers; tag++) begin
      rsp_msg_t rsp = '{op: RspGo, grant: GrantE, err: 1'b0, tag: TrackerWidth'(tag)};
      home.inject_rsp(inst, rsp);
    end
    home.wait_cycles(200);
    for (int i = 0; i < monitor.events[inst].size(); i++) begin
      chc_race_event entry = monitor.events[inst][i];
      if (entry.kind == RaceRsp && entry.rsp.op == RspGo && entry.cycle > allocate.cycle) found++;
    end
    if (found != Trackers)
      fail($sformatf("%0d of %0d stray GOs reached the instance", found, Trackers));
    else seen++;
    if (monitor.find_req(inst, evict.req.addr, evict.cycle) != null)
      fail("request sent while its line's writeback was pending");
    if (again.done) fail("a read waiting to issue its request ended on a stray GO");
    wait_wback(evict.req.addr);
    home.release_wback(inst, evict.req.addr);
    wait_done(again, 2000, "read of the victim", ok);
    if (ok) check_read(again, victim, value_of(victim), "read after stray GOs");
    home.hold_wbacks[inst] = 0;
    home.release_wbacks(inst);
    wait_quiet();
  endtask

  // a second GO while the data is held, then a first and a second data beat
  task doubled();
    addr_t addr = set_line(2, 151, 0);
    chc_race_op read;
    chc_race_event request;
    chc_race_event go;
    rsp_msg_t rsp;
    dat_msg_t fdat;
    bit ok;

    home.hold_grants[inst] = 1;
    start_read(inst, addr, read);
    wait_req(inst, line_of(addr), read.t_start, 200, request);
    if (request == null) begin
      fail("no request for the doubled line");
      return;
    end
    home.wait_cycles(10);
    home.hold_grants[inst] = 0;
    home.release_go(inst, line_of(addr));
    home.wait_cycles(20);
    go  = monitor.find_rsp(inst, RspGo, request.req.tag, request.cycle);
    rsp = '{op: RspGo, grant: GrantE, err: 1'b0, tag: request.req.tag};
    home.inject_rsp(inst, rsp);
    home.wait_cycles(20);
    if (go == null || monitor.find_rsp(inst, RspGo, request.req.tag, go.cycle + 1) == null)
      fail("the GO or the second GO never reached the instance");
    else seen++;
    if (read.done) fail("read ended without its data");
    fdat.tag  = request.req.tag;
    fdat.data = value_of(addr);
    home.inject_fdat(inst, fdat);
    home.release_grant(inst, line_of(addr));
    wait_done(read, 2000, "read with two data beats", ok);
    if (ok) check_read(read, addr, value_of(addr), "read with two data beats");
    home.wait_cycles(20);
    wait_quiet();
  endtask

  task body();
    rsp_msg_t rsp;
    dat_msg_t fdat;
    chc_home_snoop reserved;
    longint start_cycle;

    start();
    check_reg(ErrStatus, 32'h0, "after reset");
    check_reg(IrqStatus, 32'h0, "after reset");
    traffic(0);

    // GO for a free tracker
    if (!home.idle()) fail("instance busy before the stray GO");
    start_cycle = monitor.now;
    rsp = '{op: RspGo, grant: GrantE, err: 1'b0, tag: 6'd7};
    home.inject_rsp(inst, rsp);
    expect_wire(RaceRsp, int'(RspGo), 7, start_cycle, "GO for a free tracker");
    check_reg(ErrStatus, 32'h0000_1001, "GO for a free tracker");
    check_reg(ErrFirst, 32'h1, "GO for a free tracker");
    check_reg(ErrAddrLow, 32'h0, "GO for a free tracker");
    check_reg(ErrAddrHigh, 32'h0, "GO for a free tracker");
    check_reg(IrqStatus, 32'h2, "GO for a free tracker");
    traffic(1);

    // WbAck for a free entry, recorded beside the first
    start_cycle = monitor.now;
    rsp = '{op: RspWbAck, grant: GrantS, err: 1'b0, tag: 6'd9};
    home.inject_rsp(inst, rsp);
    expect_wire(RaceRsp, int'(RspWbAck), 9, start_cycle, "WbAck for a free entry");
    check_reg(ErrStatus, 32'h0000_1401, "WbAck for a free entry");
    check_reg(ErrFirst, 32'h1, "WbAck for a free entry");

    // clearing the cause bits alone keeps the protocol bit
    write_reg(ErrStatus, 32'h0000_1f00);
    check_reg(ErrStatus, 32'h0000_0001, "cause bits cleared");

    // a data beat for a free tracker
    start_cycle = monitor.now;
    fdat.tag = 6'd11;
    fdat.data = random_data();
    home.inject_fdat(inst, fdat);
    expect_wire(RaceFdat, 0, 11, start_cycle, "data beat for a free tracker");
    check_reg(ErrStatus, 32'h0000_0801, "data beat for a free tracker");
    traffic(2);

    // reserved RSP opcode, with the interrupt enabled
    write_reg(ErrStatus, 32'h0000_1f0f);
    write_reg(IrqStatus, 32'h2);
    check_reg(ErrStatus, 32'h0, "all cleared");
    check_reg(IrqStatus, 32'h0, "all cleared");
    write_reg(IrqEnable, 32'h2);
    if (home.vif[inst].irq !== 1'b0) fail("irq_o high with no cause");
    start_cycle = monitor.now;
    rsp = '{op: rsp_op_e'(3'd5), grant: GrantS, err: 1'b0, tag: 6'd3};
    home.inject_rsp(inst, rsp);
    expect_wire(RaceRsp, 5, 3, start_cycle, "reserved RSP opcode");
    check_reg(ErrStatus, 32'h0000_0101, "reserved RSP opcode");
    check_reg(ErrFirst, 32'h1, "reserved RSP opcode");
    check_reg(IrqStatus, 32'h2, "reserved RSP opcode");
    if (home.vif[inst].irq !== 1'b1) fail("irq_o low with an enabled cause");

    // reserved SNP opcode, which gets no answer
    write_reg(ErrStatus, 32'h0000_0100);
    start_cycle = monitor.now;
    reserved = home.inject_snoop(inst, 2'd3, line_of(set_line(0, 100, 0)));
    expect_wire(RaceSnp, 3, 0, start_cycle, "reserved SNP opcode");
    home.wait_cycles(40);
    if (monitor.find_srsp(inst, reserved.tag, start_cycle) != null)
      fail("the reserved snoop was answered");
    check_reg(ErrStatus, 32'h0000_0101, "reserved SNP opcode");
    traffic(3);

    // GO for a tracker that has not issued its request
    write_reg(ErrStatus, 32'h0000_1f0f);
    waiting_go();
    check_reg(ErrStatus, 32'h0000_1001, "GO for a tracker waiting to issue");

    // RegionAck with no region message outstanding
    write_reg(ErrStatus, 32'h0000_1f0f);
    start_cycle = monitor.now;
    rsp = '{op: RspRegionAck, grant: GrantS, err: 1'b0, tag: 6'd0};
    home.inject_rsp(inst, rsp);
    expect_wire(RaceRsp, int'(RspRegionAck), 0, start_cycle, "RegionAck");
    check_reg(ErrStatus, 32'h0000_0201, "RegionAck with no region message");

    // second GO and second data beat of one request
    write_reg(ErrStatus, 32'h0000_1f0f);
    doubled();
    check_reg(ErrStatus, 32'h0000_1801, "second GO and second data beat");
    traffic(4);

    // every dropped message gave its credit back
    wait_quiet();
    home.wait_cycles(20);
    if (home.link[inst].rsp_credits != int'(home.cfg.rsp_credits) ||
        home.link[inst].fdat_credits != int'(home.cfg.fdat_credits) ||
        home.link[inst].snp_credits != int'(home.cfg.snp_credits))
      fail($sformatf(
           "home holds %0d RSP, %0d FDAT and %0d SNP credits after the drops",
           home.link[inst].rsp_credits,
           home.link[inst].fdat_credits,
           home.link[inst].snp_credits
           ));
    write_reg(IrqEnable, 32'h0);
    write_reg(ErrStatus, 32'h0000_1f0f);
    write_reg(IrqStatus, 32'h3);
    read_back();
    if (seen != 8) fail($sformatf("only %0d of 8 stray message kinds reached the instance", seen));
    home.print_stats();
  endtask

endclass

// snoops of a line in a region that the instance owns are answered RspI without a lookup
class chc_test_race_local_snoop extends chc_race_test;

  localparam logic [ApbAddrWidth-1:0] FlipCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] FlipStatus = 12'h014;

  function new(chc_bhome home);
    super.new(home, "race_local_snoop");
  endfunction

  task flip(region_t region, owner_t owner);
    bit slverr;
    logic [ApbDataWidth-1:0] status;
    int polls = 0;
    home.apb_write(inst, FlipCtrl, (32'h1 << 31) | (32'(owner) << 16) | 32'(region), slverr);
    if (slverr) fail("flip start refused");
    do begin
      home.wait_cycles(16);
      home.apb_read(inst, FlipStatus, status, slverr);
      polls++;
    end while (status[0] && polls < 4000);
    if (!(status[1] && !status[2]))
      fail($sformatf("flip of region %0d ended with status %h", region, status));
    else home.instance_owner_changed(inst, region, owner);
  endtask

  task body();
    region_t region;
    addr_t lines[3];
    data_t data;
    int answered = 0;

    start();
    region = region_t'(400 + inst);
    foreach (lines[i]) lines[i] = {home.cfg.hbm_base, region, 21'h0} + addr_t'(i) * 64 * 3;
    flip(region, owner_of_instance(inst_id_t'(inst)));
    write_full(inst, lines[0]);
    cluster_read(inst, lines[1], data);
    void'(value_of(lines[1]));

    for (int i = 0; i < 6; i++) begin
      addr_t addr = lines[i%3];
      snp_op_e op = snoop_of(i % 3);
      chc_home_snoop record;
      chc_race_event snoop;
      chc_race_event answer;
      longint start_cycle = monitor.now;
      string what = $sformatf("%s of local line %h", op.name(), addr);
      record = home.inject_snoop(inst, op, line_of(addr));
      wait_answer(inst, line_of(addr), start_cycle, 100, snoop, answer);
      check_answer(answer, what, SrspRspI, 1'b0, '0);
      if (snoop != null && answer != null) begin
        $display("%s: %s answered in %0d cycles", name, what, answer.cycle - snoop.cycle);
        if (answer.cycle - snoop.cycle > 3)
          fail($sformatf(
               "%s: answered after %0d cycles, a lookup takes longer than 3",
               what,
               answer.cycle - snoop.cycle
               ));
        if (monitor.find_tag(inst, line_of(addr), snoop.cycle) != null)
          fail($sformatf("%s: the snoop changed the line's tag", what));
        else answered++;
      end
      home.wait_cycles(10);
    end

    // the lines are still held, and go back to the home with their data
    foreach (lines[i]) begin
      cluster_read(inst, lines[i], data);
      if (data !== value_of(lines[i]))
        fail($sformatf(
             "read of local line %h returned %h, expected %h", lines[i], data, value_of(lines[i])));
    end
    flip(region, OwnerHome);
    read_back();
    if (answered != 6) fail($sformatf("only %0d of 6 snoops answered without a lookup", answered));
    home.print_stats();
  endtask

endclass

// a partial write that joins a miss in the last cycles before its fill reads the line
class chc_test_race_write_fill_edge extends chc_race_test;

  // writes that joined their tracker, by cycles from the write's decide to the fill's decide
  int merged_at[int];

  function new(chc_bhome home);
    super.new(home, "race_write_fill_edge");
  endfunction

  // The write is started offset cycles after the grant is released. distance is the fill's
  // decide cycle less that of the write that joined its tracker, or 0 when the write came after
  // the fill.
  task trial(int number, int offset, output int distance);
    int bank = number % Banks;
    addr_t addr = set_line(bank, 200 + number % 48, 7 + number / 48);
    line_t line = line_of(addr);
    data_t original = value_of(addr);
    chc_race_op read;
    chc_race_op write;
    chc_race_op later;
    chc_race_event request;
    chc_race_event fill;
    rtl_event_t merges[$];
    rtl_event_t decides[$];
    rtl_event_t write_merge[$];
    longint start_cycle = monitor.now;
    int tracker;
    string what = $sformatf("trial %0d (offset %0d)", number, offset);
    bit merged;
    bit ok;

    distance = 0;
    home.hold_grants[inst] = 1;
    start_read(inst, addr, read);
    wait_req(inst, line, start_cycle, 200, request);
    if (request == null) begin
      fail($sformatf("%s: no request", what));
      return;
    end
    tracker = int'(request.req.tag);
    home.wait_cycles(10);
    chc_rtl_trace::clear(inst);
    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        home.hold_grants[inst] = 0;
        home.release_grant(inst, line);
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        start_write(inst, addr, 1, write);
      end
    join
    wait_done(read, 2000, "read", ok);
    wait_done(write, 2000, "write", ok);
    if (!ok) return;
    if (write.err) fail($sformatf("%s: write answered SLVERR", what));

    // the write's decide and the fill's, seen inside the bank
    chc_rtl_trace::find(inst, RtlFillDecide, bank, tracker, decides);
    chc_rtl_trace::find(inst, RtlMerge, bank, tracker, merges);
    foreach (merges[i])
      if (merges[i].write && merges[i].line == line) write_merge.push_back(merges[i]);
    if (decides.size() != 1 || write_merge.size() > 1) begin
      fail($sformatf(
           "%s: %0d fills of tracker %0d and %0d writes joining it",
           what,
           decides.size(),
           tracker,
           write_merge.size()
           ));
      return;
    end
    if (write_merge.size() == 1) begin
      distance = int'(decides[0].cycle - write_merge[0].cycle);
      if (distance <= 0)
        fail($sformatf("%s: write joined tracker %0d after its fill", what, tracker));
    end

    // a fill that leaves M merged the write, and its read returns the merged line
    fill = monitor.find_tag(inst, line, request.cycle);
    while (fill != null && fill.tag.state == StP)
      fill = monitor.find_tag(inst, line, fill.cycle + 1);
    if (fill == null) begin
      fail($sformatf("%s: the fill wrote no tag", what));
      return;
    end
    merged = fill.tag.state == StM;
    if (!merged && fill.tag.state != StE)
      fail($sformatf("%s: fill left state %s", what, fill.tag.state.name()));
    if (merged != (write_merge.size() == 1))
      fail($sformatf(
           "%s: fill left %s, but the write %s its tracker",
           what,
           fill.tag.state.name(),
           merged ? "did not join" : "joined"
           ));
    check_read(read, addr, merged ? value_of(addr) : original, what);
    start_read(inst, addr, later);
    wait_done(later, 2000, "later read", ok);
    if (!ok) return;
    check_read(later, addr, value_of(addr), what);
    if (distance > 0) begin
      merged_at[distance]++;
      $display("%s: %s, write joined tracker %0d %0d cycles before the fill decided %s", name,
               what, tracker, distance, fill.tag.state.name());
    end else begin
      $display("%s: %s, write came after the fill of tracker %0d", name, what, tracker);
    end
    wait_quiet();
  endtask

  // A write that decides two cycles before the fill is written by S4 in the cycle in which the
  // fill reads the row, and three cycles before it is written one cycle ahead of that read. One
  // cycle cannot occur, because a fill does not enter S0 behind an operation of its set in S1.
  task body();
    int targets[2] = '{2, 3};
    int number = 0;
    int offset = -30;
    int distance;

    start();
    chc_rtl_trace::enabled = 1;
    trial(number++, 60, distance);
    if (distance != 0) fail("a write started 60 cycles after the grant joined the tracker");
    trial(number++, offset, distance);
    if (distance == 0) begin
      fail("a write started 30 cycles before the grant did not join the tracker");
      return;
    end

    // Each trial moves the write by its distance from the target, as seen in the last one. Home
    // latency jitter moves the fill from trial to trial, so a target can take many trials.
    foreach (targets[t]) begin
      for (int tries = 0; tries < 24 && !merged_at.exists(targets[t]); tries++) begin
        offset += distance > 0 ? distance - targets[t] : -2;
        trial(number++, offset, distance);
      end
      if (!merged_at.exists(targets[t])) begin
        show_trace();
        fail($sformatf("no write joined its tracker %0d cycles before the fill", targets[t]));
      end
    end
    read_back();
    foreach (merged_at[gap])
      $display(
          "%s: %0d writes joined their tracker %0d cycles before the fill",
          name,
          merged_at[gap],
          gap
      );
    home.print_stats();
  endtask

endclass

// a write turns a clean line dirty in the cycles before a miss evicts it. The other fifteen ways
// wait for fills, so the written line stays the only victim although the write makes it the
// most recently used.
class chc_test_race_write_evict extends chc_race_test;

  longint miss_to_evict;
  longint write_to_tag;
  int close[3];

  function new(chc_bhome home);
    super.new(home, "race_write_evict");
  endfunction

  // the line of tag 0 clean, the other ways reserved for held fills
  task prepare(int bank, int set, ref addr_t lines[$], ref chc_race_op pending[$]);
    data_t data;
    chc_race_op op;
    chc_race_event reserved;
    lines.delete();
    pending.delete();
    for (int tag = 0; tag <= Ways; tag++) lines.push_back(set_line(bank, set, tag));
    cluster_read(inst, lines[0], data);
    void'(value_of(lines[0]));
    wait_quiet();
    home.hold_grants[inst] = 1;
    for (int tag = 1; tag < Ways; tag++) begin
      start_read(inst, lines[tag], op);
      pending.push_back(op);
    end
    wait_tag(inst, line_of(lines[Ways-1]), pending[0].t_start, int'(StP), 200, reserved);
    home.wait_cycles(10);
  endtask

  task finish_trial(addr_t lines[$], chc_race_op pending[$]);
    bit ok;
    home.hold_grants[inst] = 0;
    home.release_grants(inst);
    foreach (pending[i]) begin
      wait_done(pending[i], 2000, "access behind the held fills", ok);
      if (pending[i].err) fail("access behind the held fills answered SLVERR");
    end
    wait_quiet();
    read_back('{lines[0]});
  endtask

  // the write is started offset cycles after the miss (before it when negative)
  task trial(int number, int offset, bit measure);
    addr_t lines[$];
    chc_race_op pending[$];
    chc_race_op miss;
    chc_race_op write;
    chc_race_event evict;
    chc_race_event upgrade;
    chc_race_event message;
    longint miss_cycle;
    longint write_cycle;
    string what = $sformatf("trial %0d (offset %0d)", number, offset);
    bit ok;

    prepare(number % Banks, 20 + number, lines, pending);
    fork
      begin
        if (offset < 0) home.wait_cycles(-offset);
        miss_cycle = monitor.now;
        start_read(inst, lines[Ways], miss);
      end
      begin
        if (offset > 0) home.wait_cycles(offset);
        write_cycle = monitor.now;
        start_write(inst, lines[0], 1, write);
      end
    join
    // a write that comes after the eviction finds every way reserved and waits for the fills
    pending.push_back(miss);
    pending.push_back(write);
    home.wait_cycles(40);

    evict   = monitor.find_tag(inst, line_of(lines[Ways]), miss_cycle);
    upgrade = monitor.find_tag(inst, line_of(lines[0]), write_cycle, int'(StM));
    message = monitor.find_req(inst, line_of(lines[0]), miss_cycle, 1'b0);
    if (evict == null || !evict.old_valid || evict.old_line != line_of(lines[0])) begin
      fail($sformatf("%s: the miss did not take the only clean way", what));
      finish_trial(lines, pending);
      return;
    end
    if (measure) begin
      miss_to_evict = evict.cycle - miss_cycle;
      if (upgrade != null) write_to_tag = upgrade.cycle - write_cycle;
    end
    if (message == null) begin
      fail($sformatf("%s: the line left the set without an eviction", what));
    end else if (upgrade != null && upgrade.cycle < evict.cycle) begin
      // written before it left, so the eviction carries the write
      if (message.req.op != ReqDirtyEvict)
        fail($sformatf(
             "%s: line made dirty at %0d left at %0d by %s",
             what,
             upgrade.cycle,
             evict.cycle,
             message.req.op.name()
             ));
      else if (message.edat.data !== value_of(lines[0]))
        fail($sformatf(
             "%s: DirtyEvict data %h, expected %h", what, message.edat.data, value_of(lines[0])));
      else if (evict.cycle - upgrade.cycle <= 3) close[evict.cycle-upgrade.cycle-1]++;
      $display("%s: %s, written at %0d, evicted at %0d by %s", name, what, upgrade.cycle,
               evict.cycle, message.req.op.name());
    end else begin
      // written after it left, so the clean line went and the write missed
      if (message.req.op != ReqCleanEvict)
        fail($sformatf("%s: clean line left by %s", what, message.req.op.name()));
      $display("%s: %s, evicted at %0d by %s, written after", name, what, evict.cycle,
               message.req.op.name());
    end
    finish_trial(lines, pending);
  endtask

  task body();
    start();
    trial(0, -40, 1);
    for (int target = -2; target <= 5; target++)
      trial(target + 3, int'(miss_to_evict) - int'(write_to_tag) - target, 0);
    $display("%s: lines written 1, 2 and 3 cycles before their eviction: %0d %0d %0d", name,
             close[0], close[1], close[2]);
    // the same-set hold keeps the miss at least two cycles behind the write
    if (close[1] == 0) fail("no line was written two cycles before its eviction");
    home.print_stats();
  endtask

endclass

task chc_bhome::run_race_test(string name, output bit handled);
  chc_home_test test;
  handled = 1;
  case (name)
    "race_snoop_evict": begin
      chc_test_race_snoop_evict t = new(this, 0);
      test = t;
    end
    "race_snoop_burst": begin
      chc_test_race_snoop_evict t = new(this, 1);
      test = t;
    end
    "race_pending_wb": begin
      chc_test_race_pending_wb t = new(this);
      test = t;
    end
    "race_wback_miss": begin
      chc_test_race_wback_miss t = new(this);
      test = t;
    end
    "race_merge_fill": begin
      chc_test_race_merge_fill t = new(this);
      test = t;
    end
    "race_credit_drain": begin
      chc_test_race_credit_drain t = new(this);
      test = t;
    end
    "race_granted_snoop": begin
      chc_test_race_granted_snoop t = new(this);
      test = t;
    end
    "race_secondaries": begin
      chc_test_race_secondaries t = new(this);
      test = t;
    end
    "race_fill_snoop": begin
      chc_test_race_fill_snoop t = new(this);
      test = t;
    end
    "race_go_err": begin
      chc_test_race_go_err t = new(this);
      test = t;
    end
    "race_stray_msgs": begin
      chc_test_race_stray_msgs t = new(this);
      test = t;
    end
    "race_local_snoop": begin
      chc_test_race_local_snoop t = new(this);
      test = t;
    end
    "race_write_fill_edge": begin
      chc_test_race_write_fill_edge t = new(this);
      test = t;
    end
    "race_write_evict": begin
      chc_test_race_write_evict t = new(this);
      test = t;
    end
    default: handled = 0;
  endcase
  if (!handled) return;
  if (cluster == null) begin
    report_error($sformatf("%s: no cluster traffic given to the home", name));
    return;
  end
  $display("home test %s: %s", name, cfg.describe());
  test.body();
endtask
