// traffic of every device and the host on a shared set of lines, for the reset tests
virtual class tb_home_traffic_test extends tb_home_test;
  line_t lines[$];
  bit running;
  int live;
  longint unsigned issued;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  function void make_lines(int unsigned count);
    for (int k = 0; k < count; k++) lines.push_back(k % 5 == 4 ? fresh_window_line() : fresh_line());
  endfunction

  // one thread per device and two host threads until running drops; a device being reset
  // skips its turn
  task start_traffic();
    running = 1;
    live += Devices + 2;
    for (int d = 0; d < Devices; d++) begin
      automatic int dev = d;
      fork
        begin
          device_traffic(dev);
          live--;
        end
      join_none
    end
    for (int h = 0; h < 2; h++)
    fork
      begin
        host_traffic();
        live--;
      end
    join_none
  endtask

  task device_traffic(int dev);
    while (running) begin
      chc_axi_txn t;
      if (env.link[dev].rst_n !== 1'b1 || env.link[dev].link_active !== 1'b1) begin
        env.wait_cycles(8);
        continue;
      end
      t = env.line_txn($urandom_range(99) < 40, lines[$urandom_range(lines.size()-1)]);
      env.random_data(t, $urandom_range(3) == 0);
      env.agent[dev].wait_room();
      env.agent[dev].submit(t);
      issued++;
      env.wait_cycles($urandom_range(0, 4));
    end
  endtask

  task host_traffic();
    while (running) begin
      chc_axi_txn t;
      if (env.ctl.rst_n !== 1'b1) begin
        env.wait_cycles(8);
        continue;
      end
      t = env.line_txn($urandom_range(1), lines[$urandom_range(lines.size()-1)]);
      env.random_data(t, 1);
      env.host_submit(t);
      env.host.wait_done(t);
      env.wait_cycles($urandom_range(0, 20));
    end
  endtask

  task stop_traffic();
    running = 0;
    while (live != 0) env.wait_cycles(1);
    foreach (env.agent[d]) env.agent[d].wait_idle();
    env.host.wait_idle();
  endtask

  virtual task finish();
    read_back(lines);
  endtask
endclass

// a device reset in mid-traffic with requests and snoops open, and each clause of home rule 9
class tb_home_test_reset_device extends tb_home_traffic_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  // waits until the device has a request and a snoop open at the home
  task wait_busy(int d);
    int unsigned waited = 0;
    while (!(env.links.requests[d].size() != 0 && env.links.snoops[d].size() != 0) && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited == 20000) fail($sformatf("device %0d never had a request and a snoop open", d));
  endtask

  task check_rule9(int d, region_t region);
    owner_t owner;
    logic [31:0] state, irq;
    bit slverr;
    // the region that the device owned is the home's again
    read_home_owner(env, region, owner);
    if (owner != OwnerHome) fail($sformatf("region %0d still owned by %0d after the reset of device %0d", region, owner, d));
    env.apb.read(tb_home_apb::HomeTarget, RegLinkState, state, slverr);
    if (state[d]) fail($sformatf("LINK_STATE %h shows device %0d active during its reset", state, d));
    if (env.links.rsp_credits[d] != 0 || env.links.snp_credits[d] != 0)
      fail("credits toward a device in reset");
  endtask

  virtual task body();
    make_lines(48);
    start_traffic();
    for (int unsigned n = 0; n < scaled(4); n++) begin
      int d = n % Devices;
      region_t region = region_t'(line_region(window) + 80 + n);
      line_t local_line = {env.cfg.hbm_base, region, 15'h0} + line_t'(n);
      bit refused;
      logic [31:0] irq;
      bit slverr;

      // the device owns a region and holds a local line of it
      env.flip(d, region, owner_of_instance(inst_id_t'(d)), 0, refused);
      env.dirty_line(d, local_line);

      wait_busy(d);
      fork
        env.reset_device(d, $urandom_range(20, 400));
        begin
          env.wait_cycles(10);
          check_rule9(d, region);
        end
      join
      while (env.link[d].link_active !== 1'b1) env.wait_cycles(1);
      env.wait_ready();
      env.apb.read(tb_home_apb::HomeTarget, RegIrqStatus, irq, slverr);
      if (!irq[1]) fail($sformatf("IRQ_STATUS %h without WALK_DONE after the reset of device %0d", irq, d));
      env.apb.write(tb_home_apb::HomeTarget, RegIrqStatus, 32'h2, slverr);

      // the region serves the host again
      host_check(local_line);
      env.wait_cycles($urandom_range(200, 800));
    end

    // a claim abandoned by the reset of its device
    begin
      int d = 1;
      region_t region = region_t'(line_region(window) + 90);
      owner_t owner;
      logic [31:0] status;
      bit slverr;
      env.apb.write(d, 12'h010, (32'h1 << 31) | (32'(owner_of_instance(inst_id_t'(d))) << 16) |
                    32'(region), slverr);
      while (env.links.region_msgs[d].size() == 0) env.wait_cycles(1);
      env.reset_device(d, 50);
      env.wait_ready();
      read_home_owner(env, region, owner);
      if (owner != OwnerHome) fail($sformatf("abandoned claim left region %0d with owner %0d", region, owner));
    end
    stop_traffic();
  endtask
endclass

// a reset of the home, and with it of every device, in mid-traffic, then traffic again
class tb_home_test_reset_home extends tb_home_traffic_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual task body();
    make_lines(48);
    for (int unsigned n = 0; n < scaled(3); n++) begin
      start_traffic();
      env.wait_cycles($urandom_range(500, 2000));
      env.reset_all($urandom_range(5, 50));
      env.links.evt_reset();
      env.wait_ready();
      env.wait_cycles(100);
      stop_traffic();
    end
    start_traffic();
    env.wait_cycles(2000);
    stop_traffic();
  endtask
endclass

// an access on every port in the first cycle after each reset
class tb_home_test_first_cycle extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  // host AR, AW and W valid from the first cycle after the release, APB setup in that cycle
  task after_home_reset();
    line_t rline = fresh_line();
    line_t wline = fresh_line();
    chc_axi_txn r = env.line_txn(0, rline);
    chc_axi_txn w = env.line_txn(1, wline);
    logic [31:0] id;
    bit slverr;
    longint released;
    env.random_data(w, 1);
    @(negedge env.ctl.clk_i);
    env.device_resets++;
    env.ctl.rst_n = 1'b0;
    foreach (env.link[d]) env.link[d].rst_n = 1'b0;
    foreach (env.model.lines[line]) env.mark_line_lost(line, env.model.now + 3000, 1);
    env.links.evt_reset();
    env.wait_cycles(10);
    env.host_submit(r);
    env.host_submit(w);
    @(negedge env.ctl.clk_i);
    env.ctl.rst_n = 1'b1;
    foreach (env.link[d]) env.link[d].rst_n = 1'b1;
    released = env.model.now;
    // no host handshake and no credit before every filter set has been cleared
    fork
      env.apb.read(tb_home_apb::HomeTarget, 12'h000, id, slverr);
      repeat (env.cfg.sf_sets) begin
        @(posedge env.ctl.clk_i);
        if (env.host_vif.ar_ready === 1'b1 || env.host_vif.aw_ready === 1'b1 ||
            env.host_vif.w_ready === 1'b1)
          fail($sformatf("host port ready %0d cycles after the release, before the init walk ended",
                         env.model.now - released));
        foreach (env.port[d])
        if (env.port[d].req_credit === 1'b1)
          fail($sformatf("REQ credit to device %0d %0d cycles after the release", d,
                         env.model.now - released));
      end
    join
    if (id != HomeIdValue || slverr) fail($sformatf("ID read in the first cycle after reset: %h", id));
    env.host.wait_done(r);
    env.host.wait_done(w);
    host_check(wline);
  endtask

  // the device's cluster port and registers in the first cycle after its own reset
  task after_device_reset(int d);
    line_t line = fresh_line();
    chc_axi_txn r = env.line_txn(0, line);
    logic [31:0] id;
    bit slverr;
    env.dirty_line(d, line);
    @(negedge env.ctl.clk_i);
    env.lose_device(d);
    env.device_resets++;
    env.link[d].rst_n = 1'b0;
    env.wait_cycles(20);
    env.agent[d].submit(r);
    @(negedge env.ctl.clk_i);
    env.link[d].rst_n = 1'b1;
    env.apb.read(d, 12'h000, id, slverr);
    env.agent[d].wait_done(r);
    env.wait_ready();
    env.fetch_line((d + 1) % Devices, line);
  endtask

  virtual task body();
    line_t lines[$];
    for (int k = 0; k < 16; k++) lines.push_back(fresh_line());
    foreach (lines[k]) env.dirty_line(k % Devices, lines[k]);
    after_home_reset();
    env.wait_ready();
    for (int d = 0; d < Devices; d++) after_device_reset(d);
    read_back(lines);
  endtask
endclass
