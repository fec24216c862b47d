virtual class chc_home_test;

  chc_bhome home;
  chc_cluster_api cluster;
  string name;

  function new(chc_bhome home, string name);
    this.home = home;
    this.cluster = home.cluster;
    this.name = name;
  endfunction

  pure virtual task body();

  function void fail(string msg);
    home.report_error($sformatf("%s: %s", name, msg));
  endfunction

  // home lines outside the window and in home-owned regions of it
  function addr_t host_line(int index);
    return addr_t'(48'h0000_4000_0000) + addr_t'(index) * 64;
  endfunction

  function addr_t window_line(int index);
    addr_t base = {home.cfg.hbm_base, 31'h0};
    return base + addr_t'(48'h0000_00a0_0000) + addr_t'(index) * 64;
  endfunction

  // the same bank and set as addr, another tag
  function addr_t alias_of(addr_t addr, int count);
    return addr + addr_t'(count) * Banks * `CHC_SETS * 64;
  endfunction

  // a few dozen shared lines, part of them on one set
  function void hot_set(ref addr_t hot[$], input int base);
    for (int i = 0; i < 16; i++)
    hot.push_back(i % 2 == 0 ? host_line(base + i) : window_line(base + i));
    for (int i = 0; i < 8; i++) hot.push_back(alias_of(host_line(base + 16), i));
  endfunction

  // private lines of one instance on the same set evict the shared ones, so evictions meet snoops
  task start_hot_traffic(int inst, addr_t hot[$], int base, int unsigned ops);
    addr_t lines[$] = hot;
    for (int i = 0; i < Ways; i++)
      lines.push_back(alias_of(host_line(base + 16), 16 + inst * Ways + i));
    cluster.start_traffic(inst, lines, ops);
  endtask

  function data_t random_data();
    data_t value;
    for (int i = 0; i < DataWidth / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function strb_t random_strb();
    strb_t value;
    for (int i = 0; i < StrbWidth / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  static function line_t line_of(addr_t addr);
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  task wait_quiet(int settle = 20);
    int quiet = 0;
    while (quiet < settle) begin
      home.wait_cycles(1);
      quiet = home.idle() ? quiet + 1 : 0;
    end
  endtask

  task cluster_read(int inst, addr_t addr, output data_t data);
    bit err;
    cluster.read_line(inst, addr, data, err);
    if (err) fail($sformatf("instance %0d read of %h answered SLVERR", inst, addr));
  endtask

  task cluster_write(int inst, addr_t addr, data_t data, strb_t strb);
    bit err;
    cluster.write_line(inst, addr, data, strb, err);
    if (err) fail($sformatf("instance %0d write of %h answered SLVERR", inst, addr));
  endtask

  task host_check_read(addr_t addr, bit probe, data_t expected, string what);
    data_t data;
    bit refused;
    home.host_read_as(addr, probe, data, refused);
    if (refused) fail($sformatf("host read of %h refused", addr));
    else if (data !== expected)
      fail($sformatf("%s: host read of %h returned %h, expected %h", what, addr, data, expected));
  endtask

endclass

// a snoop that meets no conflict is answered within 12 cycles
class chc_test_snoop_latency extends chc_home_test;

  function new(chc_bhome home);
    super.new(home, "snoop_latency");
  endfunction

  task measure_one(int inst, int mode, addr_t addr);
    line_t line = line_of(addr);
    data_t old_value = home.mem_peek(line);
    data_t data;
    data_t written = random_data();
    strb_t strb = mode == 1 ? random_strb() : '1;
    data_t expected = chc_merge(old_value, written, strb);

    // place the line in the instance, E by a read or M by a write
    if (mode == 0 || mode == 3) begin
      cluster_read(inst, addr, data);
      if (data !== old_value) fail($sformatf("instance %0d read %h returned %h", inst, addr, data));
      expected = old_value;
    end else begin
      cluster_write(inst, addr, written, strb);
    end
    wait_quiet();

    home.snoop_latencies.delete();
    case (mode)
      0: host_check_read(addr, 1'b0, expected, "shared read of an E line");
      1: host_check_read(addr, 1'b0, expected, "shared read of an M line");
      2: host_check_read(addr, 1'b1, expected, "probe of an M line");
      default: begin
        data_t host_value = random_data();
        home.host_write(addr, host_value, '1);
        expected = host_value;
      end
    endcase
    check_count(inst, addr);
    wait_quiet();

    // the host copy, if any, must hold the value
    if (mode != 2) host_check_read(addr, 1'b0, expected, "host copy after the snoop");

    // mode 0 and 1 leave a shared copy in the instance, invalidated by a host write
    if (mode == 0 || mode == 1) begin
      home.snoop_latencies.delete();
      home.host_write(addr, random_data(), random_strb());
      check_count(inst, addr);
      wait_quiet();
    end
  endtask

  int unsigned latencies[$];

  function void check_count(int inst, addr_t addr);
    if (home.snoop_latencies.size() != 1)
      fail($sformatf(
           "host access to %h held by instance %0d made %0d snoops, expected 1",
           addr,
           inst,
           home.snoop_latencies.size()
           ));
    foreach (home.snoop_latencies[i]) latencies.push_back(home.snoop_latencies[i]);
  endfunction

  task body();
    int unsigned worst = 0;
    for (int inst = 0; inst < Devices; inst++) begin
      for (int k = 0; k < 16; k++) begin
        addr_t addr = k % 2 == 0 ? host_line(inst * 64 + k) : window_line(inst * 64 + k);
        measure_one(inst, k % 4, addr);
      end
    end
    foreach (latencies[i]) if (latencies[i] > worst) worst = latencies[i];
    if (latencies.size() == 0) fail("no snoop was measured");
    $display("snoop latencies of %0d snoops: max %0d cycles", latencies.size(), worst);
    $display("MEASURE snoop_latency %0d TARGET 12 %s", worst, worst <= 12 ? "PASS" : "FAIL");
    if (worst > 12) fail($sformatf("snoop latency %0d cycles above 12", worst));
  endtask

endclass

// one instance is reset with snoops outstanding while the others run
class chc_test_reset_one_instance extends chc_home_test;

  bit host_running;

  function new(chc_bhome home);
    super.new(home, "reset_one_instance");
  endfunction

  // host accesses aimed at the lines that the victim instance holds
  task host_traffic(int victim, addr_t hot[$], int thread);
    while (host_running) begin
      addr_t addr = hot[$urandom_range(hot.size()-1)];
      dir_entry_t entry;
      for (int tries = 0; tries < 8; tries++) begin
        entry = home.dir_of(line_of(addr));
        if (chc_bhome::holds(entry, victim)) break;
        addr = hot[$urandom_range(hot.size()-1)];
      end
      case ($urandom_range(
          3
      ))
        0: home.host_write(addr, random_data(), random_strb());
        1: home.host_evict(addr);
        default: begin
          data_t data;
          home.host_read(addr, data);
        end
      endcase
      home.wait_cycles($urandom_range(3));
    end
  endtask

  task body();
    int victim = $urandom_range(Devices - 1);
    int other = (victim + 1 + $urandom_range(Devices - 2)) % Devices;
    addr_t hot[$];
    addr_t lost[$];
    data_t lost_before[$];
    data_t data;
    int outstanding = 0;
    int waited = 0;
    longint reset_end;

    $display("%s: instance %0d is reset, instance %0d reads after", name, victim, other);
    hot_set(hot, 0);

    // dirty lines that only the victim holds, lost at its reset
    for (int i = 0; i < 4; i++) begin
      addr_t addr = host_line(512 + i * 7);
      lost.push_back(addr);
      lost_before.push_back(home.mem_peek(line_of(addr)));
      cluster_write(victim, addr, random_data(), '1);
      if (home.dir_of(line_of(addr)).owner != victim)
        fail($sformatf("line %h not owned by instance %0d after its write", addr, victim));
    end

    for (int inst = 0; inst < Devices; inst++) start_hot_traffic(inst, hot, 0, 600);
    host_running = 1;
    for (int thread = 0; thread < 4; thread++) begin
      automatic int t = thread;
      fork
        host_traffic(victim, hot, t);
      join_none
    end

    while (outstanding < 2 && waited < 40000) begin
      home.wait_cycles(1);
      waited++;
      outstanding = home.snoops_outstanding(victim);
    end
    if (outstanding < 2) fail("never had two snoops outstanding to the instance");

    home.reset_stats();
    home.reset_instance(victim, 16);
    reset_end = home.cycle();

    // an access in the first cycle after the reset, to a line whose data was lost
    cluster_read(victim, lost[0], data);
    if (data !== lost_before[0])
      fail($sformatf(
           "read of %h after reset returned %h, expected the memory value %h",
           lost[0],
           data,
           lost_before[0]
           ));
    $display(
        "%s: %0d snoops outstanding at reset, %0d answered by the home, read done %0d cycles after reset",
        name, outstanding, home.stat("snoop_dropped"), home.cycle() - reset_end);
    if (home.stat("snoop_dropped") < outstanding)
      fail($sformatf(
           "%0d snoops outstanding but %0d answered at the reset",
           outstanding,
           home.stat(
               "snoop_dropped"
           )
           ));
    if (home.stat("line_lost") < lost.size())
      fail($sformatf(
           "%0d lines lost at reset, expected at least %0d", home.stat("line_lost"), lost.size()));
    cluster_read(other, lost[1], data);
    if (data !== lost_before[1])
      fail($sformatf(
           "instance %0d read of %h returned %h, expected %h", other, lost[1], data, lost_before[1]
           ));

    // the reset instance joins the traffic again
    start_hot_traffic(victim, hot, 0, 300);
    for (int inst = 0; inst < Devices; inst++) cluster.wait_traffic(inst);
    host_running = 0;
    wait_quiet();
    if (!home.link_up(victim)) fail("link of the reset instance is down at the end");
    home.print_stats();
  endtask

endclass

// snoop responses drain while the instance has no request credit
class chc_test_credit_exhaustion extends chc_home_test;

  function new(chc_bhome home);
    super.new(home, "credit_exhaustion");
  endfunction

  task body();
    int dev = $urandom_range(Devices - 1);
    addr_t held[$];
    data_t value[$];
    addr_t fill[$];
    int waited = 0;
    longint unsigned answered;
    int expected = 0;

    for (int i = 0; i < 8; i++) begin
      addr_t addr = i % 2 == 0 ? host_line(1024 + i) : window_line(1024 + i);
      data_t written = random_data();
      held.push_back(addr);
      value.push_back(chc_merge(home.mem_peek(line_of(addr)), written, '1));
      cluster_write(dev, addr, written, '1);
    end
    wait_quiet();

    // misses to the same sets push half of the held lines toward the table
    for (int i = 0; i < 24; i++) begin
      for (int j = 0; j < held.size() / 2; j++) fill.push_back(alias_of(held[j], i + 1));
    end
    home.hold_req_credits(dev, 1);
    cluster.start_traffic(dev, fill, 400);
    while (home.req_credits_held_by(
        dev
    ) != 0 && waited < 20000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (home.req_credits_held_by(dev) != 0) fail("request credits of the instance never ran out");
    home.wait_cycles(200);
    if (home.req_credits_held_by(dev) != 0) fail("instance has request credits again");

    // every line that the directory still gives the instance costs one snoop
    answered = home.link[dev].got_srsp;
    foreach (held[i]) begin
      if (chc_bhome::holds(home.dir_of(line_of(held[i])), dev)) expected++;
      case (i % 3)
        0: host_check_read(held[i], 1'b0, value[i], "shared read with no request credit");
        1: host_check_read(held[i], 1'b1, value[i], "probe with no request credit");
        default: begin
          data_t written = random_data();
          home.host_write(held[i], written, '1);
          host_check_read(held[i], 1'b0, written, "host write with no request credit");
        end
      endcase
      if (home.req_credits_held_by(dev) != 0) fail("instance got request credits during snoops");
    end
    answered = home.link[dev].got_srsp - answered;
    $display("%s: instance %0d answered %0d of %0d snoops with no request credit", name, dev,
             answered, expected);
    if (answered != expected)
      fail($sformatf("%0d snoop responses for %0d snoops", answered, expected));
    if (expected < 3) fail($sformatf("only %0d held lines were snooped", expected));

    home.hold_req_credits(dev, 0);
    cluster.wait_traffic(dev);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// host agent traffic on the clusters' hot set
class chc_test_host_hotset extends chc_home_test;

  function new(chc_bhome home);
    super.new(home, "host_hotset");
  endfunction

  task host_traffic(addr_t hot[$], int ops);
    repeat (ops) begin
      addr_t addr = hot[$urandom_range(hot.size()-1)];
      case ($urandom_range(
          9
      ))
        0, 1, 2: home.host_write(addr, random_data(), random_strb());
        3: home.host_evict(addr);
        default: begin
          data_t data;
          home.host_read(addr, data);
        end
      endcase
      home.wait_cycles($urandom_range(12));
    end
  endtask

  task body();
    addr_t hot[$];
    hot_set(hot, 64);
    home.reset_stats();
    for (int inst = 0; inst < Devices; inst++) start_hot_traffic(inst, hot, 64, 500);
    fork
      host_traffic(hot, 200);
      host_traffic(hot, 200);
    join
    for (int inst = 0; inst < Devices; inst++) cluster.wait_traffic(inst);
    wait_quiet();

    // every line read back through the host after the traffic
    foreach (hot[i]) begin
      data_t data;
      bit refused;
      home.host_read_as(hot[i], 1'b0, data, refused);
      if (refused) fail($sformatf("host read of %h refused", hot[i]));
    end
    home.print_stats();
    if (home.stat("srsp_SrspRspI") + home.stat("srsp_SrspRspS") + home.stat("srsp_SrspRspV") < 100)
      fail("fewer than 100 snoops in the hot set");
    if (home.stat("stale_dirty") + home.stat("stale_clean") == 0)
      $display("%s: no stale eviction seen", name);
  endtask

endclass


// a region moves to an instance and back, with copies held elsewhere
class chc_test_region_flip extends chc_home_test;

  localparam logic [ApbAddrWidth-1:0] FlipCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] FlipStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] FlipCount = 12'h018;
  localparam logic [ApbAddrWidth-1:0] Owner0 = 12'h200;

  function new(chc_bhome home);
    super.new(home, "region_flip");
  endfunction

  function addr_t region_line(region_t region, int index);
    return {home.cfg.hbm_base, region, 21'h0} + addr_t'(index) * 64 * 5;
  endfunction

  task flip(int inst, region_t region, owner_t owner, bit refusal_expected);
    bit slverr;
    logic [ApbDataWidth-1:0] status;
    int polls = 0;
    home.apb_write(inst, FlipCtrl, (32'h1 << 31) | (32'(owner) << 16) | 32'(region), slverr);
    if (slverr) fail($sformatf("flip start refused by instance %0d", inst));
    do begin
      home.wait_cycles(16);
      home.apb_read(inst, FlipStatus, status, slverr);
      polls++;
    end while (status[0] && polls < 4000);
    if (status[0]) fail($sformatf("flip of region %0d in instance %0d never ended", region, inst));
    else if (refusal_expected && !(status[2] && !status[1]))
      fail($sformatf(
           "flip of region %0d in instance %0d ended with status %h, expected a refusal",
           region,
           inst,
           status
           ));
    else if (!refusal_expected && !(status[1] && !status[2]))
      fail($sformatf("flip of region %0d in instance %0d ended with status %h", region, inst, status
           ));
    if (status[1] && !status[2]) home.instance_owner_changed(inst, region, owner);
  endtask

  // OWNERn holds regions 8n to 8n+7, four bits each
  task read_owner_table(int inst, output owner_t view[Regions]);
    for (int n = 0; n < Regions / 8; n++) begin
      logic [ApbDataWidth-1:0] word;
      bit slverr;
      home.apb_read(inst, Owner0 + ApbAddrWidth'(4 * n), word, slverr);
      if (slverr) fail($sformatf("instance %0d read of OWNER%0d refused", inst, n));
      for (int j = 0; j < 8; j++) view[8*n+j] = owner_t'(word[4*j+:3]);
    end
  endtask

  task start_flip(int inst, region_t region, owner_t owner);
    bit slverr;
    home.apb_write(inst, FlipCtrl, (32'h1 << 31) | (32'(owner) << 16) | 32'(region), slverr);
    if (slverr) fail($sformatf("flip start refused by instance %0d", inst));
  endtask

  task wait_flip(int inst, output logic [ApbDataWidth-1:0] status, input int unsigned limit);
    bit slverr;
    int unsigned waited = 0;
    do begin
      home.wait_cycles(8);
      waited += 8;
      home.apb_read(inst, FlipStatus, status, slverr);
    end while (status[0] && waited < limit);
    if (status[0])
      fail($sformatf("flip in instance %0d still running after %0d cycles", inst, limit));
  endtask

  task body();
    int owner = $urandom_range(Devices - 1);
    int other = (owner + 1 + $urandom_range(Devices - 2)) % Devices;
    region_t region = region_t'(24 + $urandom_range(100));
    owner_t code = owner_of_instance(inst_id_t'(owner));
    addr_t directed[$];
    addr_t random_lines[$];
    data_t expected[$];
    data_t data;
    bit err;
    bit refused;
    longint unsigned hbm_reads;
    owner_t view_before[Regions];
    owner_t view_after[Regions];

    $display("%s: region %0d moves to instance %0d, instance %0d is refused", name, region, owner,
             other);
    for (int i = 0; i < 8; i++) directed.push_back(region_line(region, i));
    for (int i = 8; i < 16; i++) random_lines.push_back(region_line(region, i));

    // copies in the host (M), in another instance (M) and in the new owner (E)
    foreach (directed[i]) begin
      data_t written = random_data();
      expected.push_back(home.mem_peek(line_of(directed[i])));
      case (i % 3)
        0: begin
          home.host_write(directed[i], written, '1);
          expected[i] = written;
        end
        1: begin
          cluster_write(other, directed[i], written, '1);
          expected[i] = written;
        end
        default: cluster_read(owner, directed[i], data);
      endcase
    end
    wait_quiet();

    // the claim recalls every copy
    home.reset_stats();
    flip(owner, region, code, 1'b0);
    if (home.owner_of_region(region) != owner)
      fail($sformatf("home holds region %0d as owned by %0d", region, home.owner_of_region(region)
           ));
    foreach (directed[i]) begin
      dir_entry_t entry = home.dir_of(line_of(directed[i]));
      if (entry.owner != NoOwner || entry.sharers != '0)
        fail($sformatf("line %h still held after the claim", directed[i]));
    end
    if (home.stat("recall") == 0) fail("the claim recalled nothing");

    // an instance whose owner table is old gets GO_ERR, the host is refused
    cluster.read_line(other, directed[0], data, err);
    if (!err) fail($sformatf("instance %0d read of a claimed region was not refused", other));
    if (home.stat("go_err") == 0) fail("no GO_ERR for a request to a claimed region");
    home.host_try_read(directed[1], data, refused);
    if (!refused) fail("host read of a claimed region was not refused");

    // the owner reaches the region through hbm
    hbm_reads = home.hbm.reads;
    foreach (directed[i]) begin
      data_t written = random_data();
      strb_t strb = random_strb();
      cluster_read(owner, directed[i], data);
      if (data !== expected[i])
        fail($sformatf("owner read of %h returned %h, expected %h", directed[i], data, expected[i]
             ));
      cluster_write(owner, directed[i], written, strb);
      expected[i] = chc_merge(expected[i], written, strb);
    end
    if (home.hbm.reads == hbm_reads) fail("the owner read nothing from hbm");
    cluster.start_traffic(owner, random_lines, 200);
    cluster.wait_traffic(owner);

    // the other instances learn the owner, and a wrong claim is refused
    for (int inst = 0; inst < Devices; inst++) begin
      if (inst != owner) flip(inst, region, code, 1'b0);
    end
    cluster.read_line(other, directed[2], data, err);
    if (!err) fail($sformatf("instance %0d read of a foreign region was not refused", other));
    read_owner_table(other, view_before);
    flip(other, region, owner_of_instance(inst_id_t'(other)), 1'b1);
    if (home.owner_of_region(region) != owner) fail("a refused claim changed the home's owner");

    // the refused instance keeps its whole owner table
    read_owner_table(other, view_after);
    foreach (view_after[r]) begin
      owner_t want = r == region ? code : OwnerHome;
      if (view_after[r] !== want || view_before[r] !== want)
        fail($sformatf(
             "instance %0d owner of region %0d reads %0d before and %0d after a refused claim, expected %0d",
             other,
             r,
             view_before[r],
             view_after[r],
             want
             ));
    end

    // the region goes back to the home with its data
    flip(owner, region, OwnerHome, 1'b0);
    if (home.owner_of_region(region) != NoOwner) fail("home did not take the region back");
    for (int inst = 0; inst < Devices; inst++) begin
      if (inst != owner) flip(inst, region, OwnerHome, 1'b0);
    end
    foreach (directed[i])
      host_check_read(directed[i], 1'b0, expected[i], "host read after release");
    cluster_read(other, directed[3], data);
    if (data !== expected[3])
      fail($sformatf("instance %0d read of %h after release returned %h", other, directed[3], data
           ));
    wait_quiet();
    home.print_stats();
  endtask

endclass

// the owner of a region is reset in mid-traffic, and a flip starts as its reset ends
class chc_test_reset_region_owner extends chc_test_region_flip;

  function new(chc_bhome home);
    super.new(home);
    name = "reset_region_owner";
  endfunction

  task body();
    int owner = $urandom_range(Devices - 1);
    region_t region = region_t'(200 + $urandom_range(100));
    region_t next_region = region + 1;
    owner_t code = owner_of_instance(inst_id_t'(owner));
    addr_t lines[$];
    line_t lost[$];
    addr_t home_addr = host_line(4096);
    data_t data;
    bit slverr;
    bit phase_seen = 0;
    bit read_done = 0;
    logic [ApbDataWidth-1:0] status;
    int waited = 0;

    $display("%s: instance %0d owns region %0d and is reset", name, owner, region);
    // more lines on one set than it has ways, so the owner misses and writes back to hbm
    for (int i = 0; i < 2 * Ways; i++) begin
      lines.push_back(i < Ways + 8 ? alias_of(region_line(region, 0), i) : region_line(region, i));
      lost.push_back(line_of(lines[i]));
    end
    flip(owner, region, code, 1'b0);
    cluster.start_traffic(owner, lines, 800);

    // reset with hbm transfers in flight
    while ((home.hbm.outstanding(
        owner
    ) < 2 || waited < 300) && waited < 40000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (home.hbm.outstanding(owner) < 2) fail("no hbm transfers in flight at the reset");
    home.reset_stats();
    home.reset_instance(owner, 12);
    home.lines_lost(owner, lost);
    if (home.owner_of_region(region) != NoOwner) fail("home kept the region of a reset instance");
    if (home.stat("region_reclaimed") != 1)
      fail($sformatf("%0d regions taken back, expected 1", home.stat("region_reclaimed")));

    // a flip and an access in the first cycle after the reset
    fork
      begin
        cluster_read(owner, home_addr, data);
        read_done = 1;
      end
    join_none
    home.apb_write(owner, FlipCtrl, (32'h1 << 31) | (32'(code) << 16) | 32'(next_region), slverr);
    if (slverr) fail("flip start after reset refused");
    do begin
      home.apb_read(owner, FlipStatus, status, slverr);
      if (status[6:4] == 3'd1) phase_seen = 1;
    end while (status[0]);
    while (!read_done) home.wait_cycles(1);
    if (!phase_seen) fail("the flip never waited for the init walk");
    if (!(status[1] && !status[2]))
      fail($sformatf("flip after reset ended with status %h", status));
    else home.instance_owner_changed(owner, next_region, code);
    if (home.owner_of_region(next_region) != owner) fail("claim after reset not recorded");
    if (data !== home.mem_peek(line_of(home_addr))) fail("read after reset returned wrong data");

    // the old region is the home's again, served from hbm, with values checked by the scoreboard
    cluster.wait_traffic(owner);
    foreach (lines[i]) begin
      if (i % 2 == 0) begin
        bit refused;
        home.host_try_read(lines[i], data, refused);
        if (refused) fail($sformatf("host read of %h refused after the owner's reset", lines[i]));
      end else begin
        cluster_read(owner, lines[i], data);
      end
    end
    flip(owner, next_region, OwnerHome, 1'b0);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// a flip of region R meets traffic to lines that only look like R: the same
// region bits outside the window, and the last line of the region below
class chc_test_flip_window extends chc_test_region_flip;

  bit flip_over;

  function new(chc_bhome home);
    super.new(home);
    name = "flip_window";
  endfunction

  task body();
    int inst = $urandom_range(Devices - 1);
    region_t region = region_t'(24 + $urandom_range(100));
    window_base_t outside = home.cfg.hbm_base ^ window_base_t'(1);
    addr_t alias_addr = {outside, region, 21'h0_8000};
    addr_t below_addr = {home.cfg.hbm_base, region - 1'b1, 21'h1f_ffc0};
    addr_t region_lines[$];
    addr_t misses[$];
    int unsigned alias_evictions;
    int unsigned below_evictions;
    int unsigned alias_done = 0;
    int unsigned below_done = 0;
    int unsigned miss_done = 0;
    longint start;
    logic [ApbDataWidth-1:0] status;
    logic [ApbDataWidth-1:0] count;
    bit slverr;
    data_t data;

    $display("%s: instance %0d flips region %0d, window line %h and outside line %h stay", name,
             inst, region, below_addr, alias_addr);

    // dirty lines of the region, which the walk writes back
    for (int i = 0; i < 8; i++) region_lines.push_back(region_line(region, i));
    foreach (region_lines[i]) cluster_write(inst, region_lines[i], random_data(), '1);
    cluster_write(inst, alias_addr, random_data(), '1);
    cluster_write(inst, below_addr, random_data(), '1);
    wait_quiet();
    alias_evictions = home.evictions_of(line_of(alias_addr));
    below_evictions = home.evictions_of(line_of(below_addr));

    // misses on one set outside the window keep trackers and table entries busy with
    // lines whose region bits equal the flipped region, one access at a time per thread so
    // that the accesses below do not queue behind them in the cluster
    for (int k = 0; k < 24; k++) misses.push_back(alias_of({outside, region, 21'h0_4040}, k));
    flip_over = 0;
    for (int thread = 0; thread < 3; thread++) begin
      automatic int first = thread * 8;
      fork
        for (int k = first; !flip_over; k++) begin
          cluster_write(inst, misses[k%misses.size()], random_data(), '1);
          miss_done++;
        end
      join_none
    end
    home.wait_cycles(200);

    start = home.cycle();
    start_flip(inst, region, OwnerHome);
    fork
      begin
        wait_flip(inst, status, 40000);
        flip_over = 1;
      end
      while (!flip_over) begin
        cluster_write(inst, alias_addr, random_data(), random_strb());
        if (!flip_over) alias_done++;
        cluster_read(inst, below_addr, data);
        if (!flip_over) below_done++;
      end
    join

    $display(
        "%s: flip took %0d cycles, with %0d misses and %0d writes outside the window and %0d reads below the region",
        name, home.cycle() - start, miss_done, alias_done, below_done);
    if (!(status[1] && !status[2])) fail($sformatf("flip ended with status %h", status));
    if (alias_done < 3 || below_done < 3)
      fail($sformatf(
           "accesses held by the flip: %0d outside the window and %0d below the region completed",
           alias_done,
           below_done
           ));
    if (home.evictions_of(line_of(alias_addr)) != alias_evictions)
      fail($sformatf("line %h outside the window was evicted by the flip", alias_addr));
    if (home.evictions_of(line_of(below_addr)) != below_evictions)
      fail($sformatf("line %h below the region was evicted by the flip", below_addr));
    home.apb_read(inst, FlipCount, count, slverr);
    if (count[15:0] != region_lines.size() || count[31:16] != 0)
      fail($sformatf(
           "flip wrote back %0d and invalidated %0d lines, expected %0d and 0",
           count[15:0],
           count[31:16],
           region_lines.size()
           ));
    wait_quiet();
    home.print_stats();
  endtask

endclass

// a flip starts while long bursts to the region and to another region are
// partly issued, and new bursts to the region arrive during the flip
class chc_test_flip_bursts extends chc_test_region_flip;

  function new(chc_bhome home);
    super.new(home);
    name = "flip_bursts";
  endfunction

  task body();
    int inst = $urandom_range(Devices - 1);
    region_t region = region_t'(24 + $urandom_range(100));
    region_t next = region + 2'd2;
    owner_t code = owner_of_instance(inst_id_t'(inst));
    addr_t base = {home.cfg.hbm_base, region, 21'h0};
    addr_t next_base = {home.cfg.hbm_base, next, 21'h0};
    int handles[$];
    string names[$];
    int short_write;
    int long_read;
    int unsigned w_beats;
    int unsigned r_beats;
    int unsigned waited = 0;
    bit done;
    bit err;
    logic [ApbDataWidth-1:0] status;

    $display("%s: instance %0d claims region %0d with bursts in flight", name, inst, region);
    cluster.set_w_pace(inst, 8);
    short_write = cluster.start_burst(inst, 1, base + 21'h2000, 4);
    handles.push_back(short_write);
    names.push_back("4-beat write to the region");
    handles.push_back(cluster.start_burst(inst, 1, base + 21'h6000, 16));
    names.push_back("16-beat write to the region");
    handles.push_back(cluster.start_burst(inst, 1, next_base + 21'h3000, 16));
    names.push_back("16-beat write to another region");
    long_read = cluster.start_burst(inst, 0, base + 21'h4000, 64);
    handles.push_back(long_read);
    names.push_back("64-beat read of the region");
    handles.push_back(cluster.start_burst(inst, 0, next_base + 21'h5000, 64));
    names.push_back("64-beat read of another region");

    // the flip starts after the first two beats of the short write
    do begin
      home.wait_cycles(1);
      waited++;
      cluster.burst_state(short_write, w_beats, r_beats, done, err);
    end while (w_beats < 2 && waited < 5000);
    if (w_beats < 2) fail("the 4-beat write never sent two beats");
    start_flip(inst, region, code);
    cluster.burst_state(short_write, w_beats, r_beats, done, err);
    if (w_beats >= 4) fail("the 4-beat write was complete before the flip started");
    cluster.burst_state(long_read, w_beats, r_beats, done, err);
    if (done) fail("the 64-beat read was complete before the flip started");
    $display("%s: flip started with %0d of 64 read beats returned", name, r_beats);

    // bursts to the region now wait at their channel, and one to the other region waits behind
    handles.push_back(cluster.start_burst(inst, 0, base + 21'h1000, 4));
    names.push_back("read of the region during the flip");
    handles.push_back(cluster.start_burst(inst, 1, base + 21'h1400, 2));
    names.push_back("write to the region during the flip");
    handles.push_back(cluster.start_burst(inst, 0, next_base + 21'h1000, 8));
    names.push_back("read of another region during the flip");
    home.wait_cycles(300);
    cluster.set_w_pace(inst, 100);

    wait_flip(inst, status, 40000);
    if (!(status[1] && !status[2])) fail($sformatf("flip ended with status %h", status));
    else home.instance_owner_changed(inst, region, code);
    if (home.owner_of_region(region) != inst)
      fail($sformatf("home holds region %0d as owned by %0d", region, home.owner_of_region(region)
           ));

    waited = 0;
    foreach (handles[i]) begin
      do begin
        cluster.burst_state(handles[i], w_beats, r_beats, done, err);
        if (!done) home.wait_cycles(1);
        waited++;
      end while (!done && waited < 20000);
      if (!done) fail($sformatf("%s never completed", names[i]));
      else if (err) fail($sformatf("%s answered with an error", names[i]));
    end

    // the region goes back to the home
    flip(inst, region, OwnerHome, 1'b0);
    wait_quiet();
    home.print_stats();
  endtask

endclass

task chc_bhome::run_home_test(string name, output bit handled);
  chc_home_test test;
  run_race_test(name, handled);
  if (handled) return;
  handled = 1;
  case (name)
    "snoop_latency": begin
      chc_test_snoop_latency t = new(this);
      test = t;
    end
    "reset_one_instance": begin
      chc_test_reset_one_instance t = new(this);
      test = t;
    end
    "credit_exhaustion": begin
      chc_test_credit_exhaustion t = new(this);
      test = t;
    end
    "host_hotset": begin
      chc_test_host_hotset t = new(this);
      test = t;
    end
    "region_flip": begin
      chc_test_region_flip t = new(this);
      test = t;
    end
    "reset_region_owner": begin
      chc_test_reset_region_owner t = new(this);
      test = t;
    end
    "flip_window": begin
      chc_test_flip_window t = new(this);
      test = t;
    end
    "flip_bursts": begin
      chc_test_flip_bursts t = new(this);
      test = t;
    end
    default: handled = 0;
  endcase
  if (!handled) begin
    test = chc_own_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_err_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_reset_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_table_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_table_wait_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_table_spread_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_order_test_create(name, this);
    handled = test != null;
  end
  if (!handled) begin
    test = chc_write_wait_test_create(name, this);
    handled = test != null;
  end
  if (!handled) return;
  if (cluster == null) begin
    report_error($sformatf("%s: no cluster traffic given to the home", name));
    return;
  end
  $display("home test %s: %s", name, cfg.describe());
  test.body();
endtask
