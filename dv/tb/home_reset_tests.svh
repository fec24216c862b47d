// an instance is reset while a snoop sent for its own request is open at another instance
class chc_test_reset_snoop extends chc_home_test;

  snp_op_e op;
  int unsigned cases;

  function new(chc_bhome home, string name, snp_op_e op);
    super.new(home, name);
    this.op = op;
  endfunction

  function string point_name(chc_bhome::reset_point_e point);
    case (point)
      chc_bhome::AtSnoopSent: return "snoop sent";
      chc_bhome::AtResponseDriven: return "response on the link";
      chc_bhome::AtResponseSampled: return "response sampled";
      default: return "response taken";
    endcase
  endfunction

  function void expect_count(string what, string counter, longint unsigned expected);
    if (home.stat(counter) != expected)
      fail($sformatf("%s: %s counted %0d, expected %0d", what, counter, home.stat(counter), expected
           ));
  endfunction

  task wait_reset_end(int dev);
    while (home.reset_request[dev] != 0 || home.reset_hold[dev] != 0) home.wait_cycles(1);
  endtask

  task run_case(int index, bit dirty, chc_bhome::reset_point_e point, int delay);
    int target = $urandom_range(Devices - 1);
    int holder = (target + 1 + $urandom_range(Devices - 2)) % Devices;
    addr_t addr = host_line(1024 + index * 37);
    line_t line = line_of(addr);
    string what = $sformatf(
        "%s, %s, reset at %s", op.name(), dirty ? "dirty" : "clean", point_name(point)
    );
    data_t value;
    data_t data;
    data_t request_data;
    dir_entry_t entry;
    bit request_done = 0;
    bit request_err;
    int waited = 0;
    longint unsigned grants;
    int unsigned open;

    $display("%s: case %0d, line %h, instance %0d holds it, instance %0d asks and is reset, %s",
             name, index, line, holder, target, what);

    // the holder takes the line, M after a write or E after a read
    if (dirty) begin
      value = random_data();
      cluster_write(holder, addr, value, '1);
    end else begin
      value = home.mem_peek(line);
      cluster_read(holder, addr, data);
      if (data !== value)
        fail($sformatf("%s: first read returned %h, expected %h", what, data, value));
    end
    wait_quiet();
    entry = home.dir_of(line);
    if (entry.owner != holder) begin
      fail($sformatf("%s: line %h not owned by instance %0d before the request", what, line, holder
           ));
      return;
    end

    // the request of the target, lost with the reset
    home.reset_stats();
    home.arm_reset(target, line, point, delay, 12);
    fork
      begin
        if (op == SnpInv) cluster.write_line(target, addr, random_data(), '1, request_err);
        else cluster.read_line(target, addr, request_data, request_err);
        request_done = 1;
      end
    join_none
    while (!home.reset_fired() && waited < 4000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (!home.reset_fired()) begin
      fail($sformatf("%s: the reset never fired", what));
      home.reset_armed = 0;
      return;
    end
    wait_reset_end(target);

    // an access in the first cycle after the reset
    cluster_read(target, addr, data);
    if (data !== value)
      fail($sformatf(
           "%s: instance %0d read after its reset returned %h, expected %h",
           what,
           target,
           data,
           value
           ));
    while (!request_done) home.wait_cycles(1);
    if (!request_err) fail($sformatf("%s: the request before the reset completed", what));
    wait_quiet();

    // the snoop was open when the link fell, and was still collected
    open = home.open_at_abort.exists(line) ? home.open_at_abort[line] : 0;
    if (open != 1)
      fail($sformatf("%s: %0d snoops open when the link fell, expected 1", what, open));
    expect_count(what, {"snoop_", op.name()}, 1);
    expect_count(what, "aborted_srsp", 1);
    expect_count(what, "aborted_snoop_data", dirty);
    expect_count(what, "aborted_done", 1);
    expect_count(what, "rsp_dropped", 0);
    if (home.mem_peek(line) !== value)
      fail($sformatf("%s: memory holds %h, expected %h", what, home.mem_peek(line), value));
    $display("%s: case %0d reset at cycle %0d with %0d snoop open, %0d data beats collected", name,
             index, home.reset_fired_at, open, home.stat("aborted_snoop_data"));

    // the read after the reset is the only grant the target got
    grants = home.stat("go_e") + home.stat("go_s");
    if (grants != 1) fail($sformatf("%s: %0d grants after the reset, expected 1", what, grants));

    // every agent sees the value of the holder
    for (int inst = 0; inst < Devices; inst++) begin
      cluster_read(inst, addr, data);
      if (data !== value)
        fail($sformatf("%s: instance %0d read returned %h, expected %h", what, inst, data, value));
    end
    host_check_read(addr, 1'b1, value, what);
    host_check_read(addr, 1'b0, value, what);
    wait_quiet();
    cases++;
  endtask

  task body();
    int index = 0;
    int waited = 0;

    // the links rise one cycle after the init walk
    for (int dev = 0; dev < Devices; dev++) begin
      bit up = home.link_up(dev);
      while (!up && waited < 1000) begin
        home.wait_cycles(1);
        waited++;
        up = home.link_up(dev);
      end
      if (!up) fail($sformatf("link %0d still down after the init walk", dev));
    end

    for (int dirty = 0; dirty < 2; dirty++) begin
      run_case(index++, dirty, chc_bhome::AtSnoopSent, 1);
      run_case(index++, dirty, chc_bhome::AtSnoopSent, 3);
      run_case(index++, dirty, chc_bhome::AtResponseDriven, 0);
      run_case(index++, dirty, chc_bhome::AtResponseSampled, 0);
      run_case(index++, dirty, chc_bhome::AtResponseTaken, 0);
    end
    $display("%s: %0d of %0d cases done", name, cases, index);
    home.print_stats();
  endtask

endclass

function automatic chc_home_test chc_reset_test_create(string name, chc_bhome home);
  case (name)
    "reset_snoop_inv": begin
      chc_test_reset_snoop t = new(home, name, SnpInv);
      return t;
    end
    "reset_snoop_data": begin
      chc_test_reset_snoop t = new(home, name, SnpData);
      return t;
    end
    default: return null;
  endcase
endfunction
