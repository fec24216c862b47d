localparam logic [ApbAddrWidth-1:0] RegOwner = 12'h200;

// the home's owner table as software reads it
task automatic read_home_owner(tb_home_env env, region_t region, output owner_t owner);
  logic [31:0] word;
  bit slverr;
  env.apb.read(tb_home_apb::HomeTarget, RegOwner + 12'(4 * (region / 8)), word, slverr);
  owner = owner_t'(word >> (4 * (region % 8)));
endtask

// a claim in mid-traffic, with lines of the region in every device, in chains and on their way
// to memory, then the release
class tb_home_test_claim extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.b_latency = 60;
    env.cfg.b_jitter = 120;
  endfunction

  task expect_owner(string step, region_t region, owner_t owner);
    owner_t seen;
    read_home_owner(env, region, seen);
    if (seen != owner) fail($sformatf("%s: OWNER of region %0d reads %0d, expected %0d", step, region,
                                      seen, owner));
  endtask

  virtual task body();
    for (int unsigned n = 0; n < scaled(2); n++) begin
      int owner = (n + $urandom_range(Devices - 1)) % Devices;
      region_t region = region_t'(line_region(window) + 40 + n);
      line_t base = {env.cfg.hbm_base, region, 15'h0};
      line_t lines[$];
      bit refused;
      bit stop = 0;
      longint unsigned recalls_before = env.links.evt_total(1);
      for (int k = 0; k < 64; k++) lines.push_back(base + line_t'(k * 4 * 9 + k % 4));

      // every device holds some lines of the region, some of them dirty
      foreach (lines[k]) begin
        if (k % 4 == 1) env.dirty_line(k % Devices, lines[k]);
        else env.fetch_line(k % Devices, lines[k]);
      end
      foreach (lines[k]) if (k % 8 == 0) env.fetch_line((k + 1) % Devices, lines[k]);

      // traffic from all but the owner, chained on a few lines, while the owner claims
      fork
        begin
          env.wait_cycles($urandom_range(10, 80));
          env.flip(owner, region, owner_of_instance(inst_id_t'(owner)), 0, refused);
          stop = 1;
        end
        begin
          for (int d = 0; d < Devices; d++) begin
            automatic int dev = d;
            if (dev != owner)
              fork
                while (!stop) begin
                  chc_axi_txn t = env.line_txn($urandom_range(2) == 0, lines[$urandom_range(7)]);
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
        while (!stop) begin
          chc_axi_txn t = env.line_txn($urandom_range(1), lines[$urandom_range(lines.size()-1)]);
          env.random_data(t, 1);
          t.lenient = 1;
          t.expected_slverr.delete();
          t.expected_slverr.push_back(env.host_refused(t.beat_line(0)));
          env.host.submit(t);
          env.host.wait_done(t);
          env.drop_if_refused(t);
        end
      join
      foreach (env.agent[d]) env.agent[d].wait_idle();
      expect_owner("after the claim", region, owner_of_instance(inst_id_t'(owner)));
      expect_at_least("recalls", env.links.evt_total(1) - recalls_before, 1);
      for (int d = 0; d < Devices; d++)
      if (d != owner) foreach (lines[k]) expect_state(d, lines[k], StI);

      // the owner works on the region alone, the others and the host are refused
      foreach (lines[k]) if (k % 2) env.dirty_line(owner, lines[k]);
      else env.fetch_line(owner, lines[k]);
      begin
        data_t data;
        bit err;
        env.read_line((owner + 1) % Devices, lines[0], data, err);
        if (!err) fail("a line of a claimed region was served to another device");
        env.host_read(lines[1], data, err);
        if (!err) fail("a line of a claimed region was served to the host");
      end

      env.flip(owner, region, OwnerHome, 0, refused);
      expect_owner("after the release", region, OwnerHome);
      read_back(lines);
      foreach (lines[k]) if (k % 5 == 0) env.fetch_line((owner + 2) % Devices, lines[k]);
    end
  endtask
endclass

// a claim of the region another device owns, a release by a device that does not own it and a
// claim by the owner, through the scripted link and through the devices' own flips
class tb_home_test_region_refusals extends tb_home_err_test;
  localparam int Dev = RawDevice;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.raw_mode = 1;
    env.allowed_err_status = 32'h40;
  endfunction

  task ack(string step, bit err);
    int unsigned waited = 0;
    int first_new = env.raw.rsp_log.size();
    while (!env.raw.idle_now()) env.wait_cycles(1);
    while (waited < 20000) begin
      foreach (env.raw.rsp_log[k])
      if (k >= first_new && env.raw.rsp_log[k].op == RspRegionAck) begin
        if (env.raw.rsp_log[k].err != err)
          fail($sformatf("%s: RegionAck err %0d, expected %0d", step, env.raw.rsp_log[k].err, err));
        env.raw.rsp_log.delete();
        return;
      end
      env.wait_cycles(1);
      waited++;
    end
    fail($sformatf("%s: no RegionAck", step));
  endtask

  task expect_owner(string step, region_t region, owner_t owner);
    owner_t seen;
    read_home_owner(env, region, seen);
    if (seen != owner) fail($sformatf("%s: OWNER of region %0d reads %0d, expected %0d", step, region,
                                      seen, owner));
  endtask

  virtual task body();
    region_t mine = region_t'(line_region(window) + 60);
    region_t theirs = region_t'(line_region(window) + 61);
    region_t free_region = region_t'(line_region(window) + 62);
    addr_t base_mine = {env.cfg.hbm_base, mine, 21'h0};
    addr_t base_theirs = {env.cfg.hbm_base, theirs, 21'h0};
    owner_t raw_owner = owner_of_instance(inst_id_t'(Dev));
    bit refused;
    env.raw.wait_credits(ReqCredits);
    clear_errors();
    env.raw.rsp_log.delete();

    // the scripted link claims a region twice, the second time as its owner
    env.raw.send_region(1, mine);
    ack("claim of a home region", 0);
    expect_owner("claim of a home region", mine, raw_owner);
    env.raw.send_region(1, mine);
    ack("claim by the owner", 0);
    expect_owner("claim by the owner", mine, raw_owner);
    expect_no_error("claim by the owner");

    // device 0 claims the same region through its flip and is refused
    env.flip(0, mine, owner_of_instance(2'd0), 1, refused);
    expect_error("claim of another device's region", 32'h40, 7, 0, base_mine);
    expect_owner("refused claim", mine, raw_owner);

    // releases by a device that does not own the region
    env.raw.send_region(0, free_region);
    ack("release of a home region", 1);
    expect_error("release of a home region", 32'h40, 7, Dev, {env.cfg.hbm_base, free_region, 21'h0});
    env.flip(1, theirs, owner_of_instance(2'd1), 0, refused);
    env.raw.send_region(0, theirs);
    ack("release of another device's region", 1);
    expect_error("release of another device's region", 32'h40, 7, Dev, base_theirs);
    expect_owner("refused release", theirs, owner_of_instance(2'd1));

    // the owners release, and the region serves everyone again
    env.raw.send_region(0, mine);
    ack("release by the owner", 0);
    expect_owner("release by the owner", mine, OwnerHome);
    env.flip(1, theirs, OwnerHome, 0, refused);
    expect_owner("release through a flip", theirs, OwnerHome);
    env.flip(0, mine, owner_of_instance(2'd0), 0, refused);
    expect_owner("claim after the release", mine, owner_of_instance(2'd0));
    env.flip(0, mine, OwnerHome, 0, refused);
    expect_no_error("end");
  endtask
endclass
