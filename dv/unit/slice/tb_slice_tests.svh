class slice_test extends slice_env;

  int hr4_hits[int];
  home_req_t held_evicts[Devices][$];

  function new(virtual tb_slice_if vif, string name, int unsigned seed, int unsigned sf_sets,
               int unsigned slice_index);
    super.new(vif, name, seed, sf_sets, slice_index);
  endfunction

  // lines and messages

  // a line of this slice in a filter set, outside the window or in a region of it
  function line_t make_line(int unsigned set, int unsigned number, int region = -1);
    longint unsigned value;
    line_t line;
    if (region < 0) begin
      value = (longint'(base + 1) << 25) | (longint'(number) << (set_bits + 2));
    end else begin
      value = (longint'(base) << 25) | (longint'(region) << 15) |
          (longint'(number % (1 << (13 - set_bits))) << (set_bits + 2));
    end
    value |= slice_index;
    line = tb_aim(line_t'(value), set, set_bits);
    if (tb_set_of(line, set_bits) != set || int'(sf_set_of(line, set_bits)) != set ||
        int'(line_slice(line)) != slice_index) begin
      fail($sformatf("line %h aimed at set %0d: testbench index %0d, published index %0d", line,
                     set, tb_set_of(line, set_bits), sf_set_of(line, set_bits)));
    end
    return line;
  endfunction

  function void request(int d, line_t line, bit rd_own);
    int tag;
    tag = devices[d].free_tag(1'b0);
    if (tag < 0 || devices[d].busy(line)) begin
      fail($sformatf("test cannot send a request of device %0d for %h", d, line));
      return;
    end
    void'(devices[d].request(line, rd_own, tag));
  endfunction

  function void evict(int d, line_t line);
    int tag;
    tag = devices[d].free_tag(1'b1);
    if (tag < 0 || devices[d].busy(line) || !devices[d].holds(line)) begin
      fail($sformatf("test cannot evict %h from device %0d", line, d));
      return;
    end
    void'(devices[d].evict(line, tag));
  endfunction

  // an eviction that the device's own state does not explain
  function void evict_forced(int d, line_t line, bit dirty, data_t data);
    int tag;
    home_req_t message;
    tag = devices[d].free_tag(1'b1);
    message = '0;
    message.msg.op = dirty ? ReqDirtyEvict : ReqCleanEvict;
    message.msg.addr = line;
    message.msg.tag = 6'(tag);
    message.data = dirty ? data : '0;
    devices[d].evictions[tag] = '{line: line, dirty: dirty, data: data, snooped: 1'b0};
    devices[d].evict_of[line] = tag;
    devices[d].intake.push_back(message);
  endfunction

  function void host_read(line_t line);
    push_host(1'b0, line, '0, '0);
  endfunction

  function void host_write(line_t line, strb_t strb, data_t data);
    push_host(1'b1, line, strb, data);
  endfunction

  task settle(int unsigned limit = 4000);
    int unsigned cycles = 0;
    while (!idle() && cycles < limit) begin
      step();
      cycles++;
    end
    if (!idle()) begin
      fail($sformatf("not quiet after %0d cycles, %0d operations open", limit, open_ops()));
    end
    run_cycles(4);
  endtask

  function void expect_state(int d, line_t line, line_state_e state);
    if (devices[d].state_of(line) != state) begin
      fail($sformatf("device %0d holds %h in %s, expected %s", d, line,
                     devices[d].state_of(line).name(), state.name()));
    end
  endfunction

  function void expect_snoop(int from, snp_op_e op, logic [Devices-1:0] mask, line_t line);
    if (snoop_log.size() <= from) begin
      fail($sformatf("no snoop for %h, expected %s to %b", line, op.name(), mask));
      return;
    end
    if (snoop_log[from].msg.op != op || snoop_log[from].mask != mask ||
        snoop_log[from].msg.addr != line) begin
      fail($sformatf("snoop %s to %b for %h, expected %s to %b for %h",
                     snoop_log[from].msg.op.name(), snoop_log[from].mask,
                     snoop_log[from].msg.addr, op.name(), mask, line));
    end
  endfunction

  function void expect_no_snoop(int from);
    if (snoop_log.size() > from) begin
      fail($sformatf("unexpected snoop %s to %b for %h", snoop_log[from].msg.op.name(),
                     snoop_log[from].mask, snoop_log[from].msg.addr));
    end
  endfunction

  function void expect_answer(int d, rsp_op_e op, grant_e grant);
    home_rsp_t last;
    int found = 0;
    for (int i = answer_log.size() - 1; i >= 0; i--) begin
      if (answer_log[i].dev == d) begin
        last = answer_log[i];
        found = 1;
        break;
      end
    end
    if (!found || last.msg.op != op || (op == RspGo && last.msg.grant != grant)) begin
      fail($sformatf("device %0d's last answer is %s, expected %s%s", d,
                     found ? last.msg.op.name() : "none", op.name(),
                     (op == RspGo) ? ((grant == GrantE) ? " E" : " S") : ""));
    end
  endfunction

  // fills a set with one line per way, each held by the devices of its mask
  task fill_set(int unsigned set, int unsigned first, logic [Devices-1:0] mask, bit dirty,
                ref line_t filled[$]);
    filled.delete();
    for (int w = 0; w < SfWays; w++) begin
      line_t line;
      line = make_line(set, first + w);
      filled.push_back(line);
      for (int d = 0; d < Devices; d++) begin
        if (mask[d]) begin
          request(d, line, dirty && $countones(mask) == 1);
        end
      end
    end
    settle();
  endtask

  // runs

  task run();
    vif.hbm_base = base;
    vif.rst_n = 1'b0;
    for (int r = 0; r < Regions; r++) begin
      vif.owner_table[r] = OwnerHome;
    end
    drive_idle();
    do_reset(5);
    wait_init();
    case (name)
      "smoke": test_smoke();
      "rule_rdshared_owner": test_rule_rdshared_owner();
      "rule_rdshared_shared": test_rule_rdshared_shared();
      "rule_rdshared_none": test_rule_rdshared_none();
      "rule_rdown_held": test_rule_rdown_held();
      "rule_rdown_none": test_rule_rdown_none();
      "rule_dirty_evict": test_rule_dirty_evict();
      "rule_clean_evict": test_rule_clean_evict();
      "rule_evict_stale": test_rule_evict_stale();
      "rule_host_read_owner": test_rule_host_read_owner();
      "rule_host_read": test_rule_host_read();
      "rule_host_write_held": test_rule_host_write_held();
      "rule_host_write_none": test_rule_host_write_none();
      "rule_device_owned": test_rule_device_owned();
      "rule_req_held": test_rule_req_held();
      "back_inval": test_back_inval();
      "back_inval_shared": test_back_inval_shared();
      "back_inval_evict": test_back_inval_evict();
      "set_locked": test_set_locked();
      "hr2_reserved_entry": test_hr2_reserved_entry();
      "hr4_end_meets_chain": test_hr4_end_meets_chain();
      "hr1_late_b": test_hr1_late_b();
      "mem_errors": test_mem_errors();
      "unexpected_srsp": test_unexpected_srsp();
      "srsp_before_snoop": test_srsp_before_snoop();
      "claim_walk": test_claim_walk();
      "device_walk": test_device_walk();
      "masked_requester": test_masked_requester();
      "init_reset": test_init_reset();
      "hot_set": test_hot_set();
      // intake share and stale evictions
      "walk_share": test_walk_share();
      "stale_link_fall": test_stale_link_fall();
      // model counterexamples
      "model_go_err_presence": test_model_go_err_presence();
      "model_stale_sharer_evict": test_model_stale_sharer_evict();
      "model_rdown_owner_data": test_model_rdown_owner_data();
      "model_snoop_data_wins": test_model_snoop_data_wins();
      default: fail($sformatf("unknown test %s", name));
    endcase
    finish_test();
    verdict();
  endtask

  task test_smoke();
    line_t line;
    for (int d = 0; d < Devices; d++) begin
      line = make_line(d, 1);
      request(d, line, d[0]);
    end
    settle();
    for (int d = 0; d < Devices; d++) begin
      expect_state(d, make_line(d, 1), d[0] ? StM : StE);
    end
    request(1, make_line(0, 1), 1'b0);
    host_read(make_line(3, 1));
    host_write(make_line(2, 2), rng.strb(), rng.data());
    settle();
    expect_state(0, make_line(0, 1), StS);
    expect_state(1, make_line(0, 1), StS);
    for (int d = 0; d < Devices; d++) begin
      evict(d, make_line(d, 1));
    end
    settle();
  endtask

  // rules of the decide stage

  task test_rule_rdshared_owner();
    line_t line;
    int mark;
    // dirty owner answers RspS with its data
    line = make_line(1, 10);
    request(0, line, 1'b1);
    settle();
    mark = snoop_log.size();
    request(1, line, 1'b0);
    settle();
    expect_snoop(mark, SnpData, 4'b0001, line);
    expect_answer(1, RspGo, GrantS);
    expect_state(0, line, StS);
    expect_state(1, line, StS);
    // the owner stayed present: a third reader needs no snoop
    mark = snoop_log.size();
    request(2, line, 1'b0);
    settle();
    expect_no_snoop(mark);
    expect_answer(2, RspGo, GrantS);

    // clean owner answers RspS without data, memory serves
    line = make_line(2, 11);
    request(3, line, 1'b0);
    settle();
    expect_answer(3, RspGo, GrantE);
    mark = snoop_log.size();
    request(0, line, 1'b0);
    settle();
    expect_snoop(mark, SnpData, 4'b1000, line);
    expect_answer(0, RspGo, GrantS);

    // an owner evicting its dirty line answers from its table, and its eviction goes stale
    line = make_line(3, 12);
    request(2, line, 1'b1);
    settle();
    evict(2, line);
    request(1, line, 1'b0);
    settle();
    expect_answer(1, RspGo, GrantS);
    // the owner that gave the line up is gone, so the next reader shares with device 1 only
    mark = snoop_log.size();
    request(3, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0010, line);

    // the same with the owner's DirtyEvict still on its way, so that only the RspI tells the
    // slice that the owner left
    line = make_line(4, 13);
    request(2, line, 1'b1);
    settle();
    evict_held(2, line);
    request(1, line, 1'b0);
    settle();
    expect_answer(1, RspGo, GrantS);
    mark = snoop_log.size();
    request(3, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0010, line);
    release_evict(2);
    settle();
  endtask

  // an eviction that has left the device but not yet reached the slice's intake
  function void evict_held(int d, line_t line);
    int tag;
    home_req_t message;
    tag = devices[d].free_tag(1'b1);
    message = '0;
    message.msg.op = ReqDirtyEvict;
    message.msg.addr = line;
    message.msg.tag = 6'(tag);
    message.data = devices[d].data[line];
    devices[d].evictions[tag] = '{line: line, dirty: 1'b1, data: message.data, snooped: 1'b0};
    devices[d].evict_of[line] = tag;
    devices[d].state.delete(line);
    devices[d].data.delete(line);
    held_evicts[d].push_back(message);
  endfunction

  function void release_evict(int d);
    while (held_evicts[d].size() != 0) begin
      devices[d].intake.push_back(held_evicts[d].pop_front());
    end
  endfunction

  task test_rule_rdshared_shared();
    line_t line;
    int mark;
    line = make_line(4, 20);
    request(0, line, 1'b0);
    settle();
    request(1, line, 1'b0);
    settle();
    mark = snoop_log.size();
    request(2, line, 1'b0);
    request(3, line, 1'b0);
    settle();
    expect_no_snoop(mark);
    expect_answer(2, RspGo, GrantS);
    expect_answer(3, RspGo, GrantS);
    for (int d = 0; d < Devices; d++) begin
      expect_state(d, line, StS);
    end
  endtask

  task test_rule_rdshared_none();
    int mark;
    mark = snoop_log.size();
    for (int i = 0; i < 12; i++) begin
      request(i % Devices, make_line(i % sf_sets, 30 + i, (i % 3 == 0) ? 7 : -1), 1'b0);
    end
    settle();
    expect_no_snoop(mark);
    for (int i = 0; i < 12; i++) begin
      expect_state(i % Devices, make_line(i % sf_sets, 30 + i, (i % 3 == 0) ? 7 : -1), StE);
    end
  endtask

  task test_rule_rdown_held();
    line_t line;
    int mark;
    // sharers are invalidated and memory serves
    line = make_line(5, 40);
    request(0, line, 1'b0);
    request(1, line, 1'b0);
    settle();
    mark = snoop_log.size();
    request(2, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0011, line);
    expect_answer(2, RspGo, GrantE);
    expect_state(0, line, StI);
    expect_state(1, line, StI);
    // a dirty owner hands its data over, and memory takes it too
    mark = snoop_log.size();
    request(3, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0100, line);
    expect_answer(3, RspGo, GrantE);
    // an upgrade from S snoops only the other sharers
    line = make_line(6, 41);
    request(0, line, 1'b0);
    request(1, line, 1'b0);
    request(2, line, 1'b0);
    settle();
    mark = snoop_log.size();
    request(1, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0101, line);
    expect_answer(1, RspGo, GrantE);
  endtask

  task test_rule_rdown_none();
    int mark;
    mark = snoop_log.size();
    for (int i = 0; i < 12; i++) begin
      request(i % Devices, make_line(i % sf_sets, 50 + i, (i % 2 == 0) ? 9 : -1), 1'b1);
    end
    settle();
    expect_no_snoop(mark);
    for (int i = 0; i < 12; i++) begin
      expect_answer(i % Devices, RspGo, GrantE);
    end
  endtask

  task test_rule_dirty_evict();
    line_t line;
    for (int i = 0; i < 8; i++) begin
      line = make_line(i, 60 + i, (i % 2 == 0) ? 4 : -1);
      request(i % Devices, line, 1'b1);
    end
    settle();
    cfg.b_late_pct = 40;
    for (int i = 0; i < 8; i++) begin
      evict(i % Devices, make_line(i, 60 + i, (i % 2 == 0) ? 4 : -1));
    end
    settle();
    for (int i = 0; i < 8; i++) begin
      line = make_line(i, 60 + i, (i % 2 == 0) ? 4 : -1);
      request((i + 1) % Devices, line, 1'b0);
    end
    settle();
    for (int i = 0; i < 8; i++) begin
      expect_answer((i + 1) % Devices, RspGo, GrantE);
    end
  endtask

  task test_rule_clean_evict();
    line_t line;
    int mark;
    line = make_line(7, 70);
    request(0, line, 1'b0);
    settle();
    evict(0, line);
    settle();
    expect_answer(0, RspWbAck, GrantS);
    // a sharer leaves, the other stays
    request(1, line, 1'b0);
    request(2, line, 1'b0);
    settle();
    evict(1, line);
    settle();
    mark = snoop_log.size();
    request(3, line, 1'b1);
    settle();
    expect_snoop(mark, SnpInv, 4'b0100, line);
    expect_answer(3, RspGo, GrantE);
  endtask

  task test_rule_evict_stale();
    line_t line;
    // a CleanEvict that crosses the SnpInv of a RdOwn
    line = make_line(8, 80);
    request(0, line, 1'b0);
    settle();
    evict(0, line);
    request(1, line, 1'b1);
    settle();
    // a DirtyEvict that crosses the SnpInv
    line = make_line(9, 81);
    request(2, line, 1'b1);
    settle();
    evict(2, line);
    request(3, line, 1'b1);
    settle();
    // evictions of lines the device never held
    evict_forced(0, make_line(10, 82), 1'b0, '0);
    evict_forced(1, make_line(10, 83), 1'b1, rng.data());
    settle();
    // a DirtyEvict from a device present without the exclusive bit
    line = make_line(11, 84);
    request(0, line, 1'b0);
    request(1, line, 1'b0);
    settle();
    devices[0].state.delete(line);
    evict_forced(0, line, 1'b1, rng.data());
    settle();
    if (evt_count[EvStale] < 5) begin
      fail($sformatf("%0d stale evictions, expected 5", evt_count[EvStale]));
    end
  endtask

  task test_rule_host_read_owner();
    line_t line;
    int mark;
    line = make_line(12, 90);
    request(0, line, 1'b1);
    settle();
    mark = snoop_log.size();
    host_read(line);
    settle();
    expect_snoop(mark, SnpProbe, 4'b0001, line);
    expect_state(0, line, StM);
    // the filter is unchanged: a reader still finds the owner
    mark = snoop_log.size();
    request(1, line, 1'b0);
    settle();
    expect_snoop(mark, SnpData, 4'b0001, line);
    // a clean owner returns no data, memory serves
    line = make_line(13, 91);
    request(2, line, 1'b0);
    settle();
    mark = snoop_log.size();
    host_read(line);
    settle();
    expect_snoop(mark, SnpProbe, 4'b0100, line);
  endtask

  task test_rule_host_read();
    line_t line;
    int mark;
    line = make_line(14, 100);
    request(0, line, 1'b0);
    request(3, line, 1'b0);
    settle();
    mark = snoop_log.size();
    host_read(line);
    host_read(make_line(14, 101));
    host_read(make_line(15, 102, 3));
    settle();
    expect_no_snoop(mark);
  endtask

  task test_rule_host_write_held();
    line_t line;
    int mark;
    line = make_line(15, 110);
    request(0, line, 1'b0);
    request(2, line, 1'b0);
    settle();
    mark = snoop_log.size();
    host_write(line, rng.strb(), rng.data());
    settle();
    expect_snoop(mark, SnpInv, 4'b0101, line);
    // a dirty owner's line is merged under the host bytes
    line = make_line(0, 111);
    request(1, line, 1'b1);
    settle();
    mark = snoop_log.size();
    host_write(line, rng.strb(), rng.data());
    settle();
    expect_snoop(mark, SnpInv, 4'b0010, line);
    // the entry is gone, so a reader gets E
    request(3, line, 1'b0);
    settle();
    expect_answer(3, RspGo, GrantE);
  endtask

  task test_rule_host_write_none();
    int mark;
    mark = snoop_log.size();
    for (int i = 0; i < 10; i++) begin
      host_write(make_line(i, 120 + i, (i % 2 == 0) ? 2 : -1), rng.strb(), rng.data());
      host_write(make_line(i, 120 + i, (i % 2 == 0) ? 2 : -1), rng.strb(), rng.data());
      host_read(make_line(i, 120 + i, (i % 2 == 0) ? 2 : -1));
    end
    settle();
    expect_no_snoop(mark);
  endtask

  task test_rule_device_owned();
    line_t line;
    line_t held;
    int mark;
    held = make_line(1, 130, 12);
    line = make_line(2, 131, 12);
    request(0, held, 1'b1);
    settle();
    set_owner(12, owner_of_instance(2'd1));
    run_cycles(4);
    mark = snoop_log.size();
    request(1, line, 1'b0);
    request(2, line, 1'b1);
    request(3, make_line(3, 132, 12), 1'b0);
    host_read(line);
    host_write(line, rng.strb(), rng.data());
    settle();
    expect_no_snoop(mark);
    expect_answer(1, RspGoErr, GrantS);
    expect_answer(2, RspGoErr, GrantS);
    expect_answer(3, RspGoErr, GrantS);
    // evictions follow the filter whoever owns the region
    evict(0, held);
    settle();
    expect_answer(0, RspWbAck, GrantS);
    set_owner(12, OwnerHome);
    run_cycles(4);
    request(1, line, 1'b0);
    settle();
    expect_answer(1, RspGo, GrantE);
  endtask

  task test_rule_req_held();
    line_t line;
    line = make_line(3, 140);
    request(0, line, 1'b0);
    request(1, line, 1'b0);
    settle();
    // a sharer asks again for S, as if it held nothing
    devices[0].state.delete(line);
    request(0, line, 1'b0);
    settle();
    expect_answer(0, RspGo, GrantS);
    // the exclusive holder asks for ownership
    line = make_line(4, 141);
    request(2, line, 1'b0);
    settle();
    devices[2].state.delete(line);
    request(2, line, 1'b1);
    settle();
    expect_answer(2, RspGo, GrantE);
  endtask

  // back-invalidation

  task test_back_inval();
    line_t filled[$];
    int mark;
    fill_set(5, 200, 4'b0001, 1'b0, filled);
    for (int w = 0; w < SfWays; w += 2) begin
      devices[0].state[filled[w]] = StM;
      devices[0].data[filled[w]] = rng.data();
    end
    mark = snoop_log.size();
    for (int i = 0; i < 6; i++) begin
      request(1 + i % 3, make_line(5, 300 + i), i[0]);
    end
    settle();
    if (evt_count[EvBackInval] != 6) begin
      fail($sformatf("%0d back-invalidations for 6 new lines in a full set",
                     evt_count[EvBackInval]));
    end
    for (int i = mark; i < snoop_log.size(); i++) begin
      if (snoop_log[i].msg.op != SnpInv || snoop_log[i].mask != 4'b0001) begin
        fail("back-invalidation snoop is not SnpInv to the one holder");
      end
    end
    // a request for a victim line waits and then finds it gone
    foreach (filled[w]) begin
      if (!devices[0].holds(filled[w])) begin
        request(2, filled[w], 1'b0);
      end
    end
    settle();
  endtask

  task test_back_inval_shared();
    line_t filled[$];
    int mark;
    fill_set(6, 400, 4'b0111, 1'b0, filled);
    mark = snoop_log.size();
    for (int i = 0; i < 4; i++) begin
      request(3, make_line(6, 500 + i), 1'b0);
    end
    settle();
    if (evt_count[EvBackInval] != 4) begin
      fail($sformatf("%0d back-invalidations for 4 new lines in a full set",
                     evt_count[EvBackInval]));
    end
    for (int i = mark; i < snoop_log.size(); i++) begin
      if (snoop_log[i].msg.op != SnpInv || snoop_log[i].mask != 4'b0111) begin
        fail($sformatf("back-invalidation snoop %s to %b, expected SnpInv to the three holders",
                       snoop_log[i].msg.op.name(), snoop_log[i].mask));
      end
    end
  endtask

  // the victim's holder evicts it while its back-invalidation runs
  task test_back_inval_evict();
    line_t filled[$];
    for (int round = 0; round < 6; round++) begin
      int unsigned taken_before;
      fill_set(7, 600 + 40 * round, 4'b0001 << (round % 3), round[0], filled);
      cfg.snoop_delay_min = 20;
      cfg.snoop_delay_max = 40;
      taken_before = ops_taken;
      request(3, make_line(7, 900 + round), 1'b0);
      while (ops_taken == taken_before) begin
        step();
      end
      foreach (filled[w]) begin
        evict(round % 3, filled[w]);
      end
      settle();
      cfg.snoop_delay_min = 1;
      cfg.snoop_delay_max = 12;
      evict(3, make_line(7, 900 + round));
      settle();
    end
    if (evt_count[EvBackInvalEvict] == 0) begin
      fail("no eviction met its line's back-invalidation");
    end
  endtask

  // every way of the set is locked, so a new line waits at the head of its intake
  task test_set_locked();
    line_t filled[$];
    line_t line;
    longint released_at;
    int unsigned taken_before;
    fill_set(8, 700, 4'b0001, 1'b1, filled);
    foreach (filled[w]) begin
      memory.hold_b_lines.push_back(filled[w]);
      request(1, filled[w], 1'b0);
    end
    run_cycles(300);
    line = make_line(8, 800);
    taken_before = ops_taken;
    request(2, line, 1'b0);
    run_cycles(400);
    if (ops_taken != taken_before) begin
      fail("a request for a full set with every way locked was taken");
    end
    if (evt_count[EvSetLocked] == 0) begin
      fail("no set_locked event while every way of the set was locked");
    end
    released_at = now;
    memory.hold_b_lines.delete(0);
    while (ops_taken == taken_before && now < released_at + 2000) begin
      step();
    end
    if (ops_taken == taken_before) begin
      fail("the request stays at its head after a transaction of its set ended");
    end
    release_holds();
    settle();
    expect_answer(2, RspGo, GrantE);
    if (evt_count[EvBackInval] != 1) begin
      fail($sformatf("%0d back-invalidations, expected one", evt_count[EvBackInval]));
    end
  endtask

  // The table fills with waiters on lines of one set whose ways are all locked. Woken waiters
  // cannot be placed, so the entries of their predecessors go to new requests, and once a way
  // unlocks only the reserved entry is left for the back-invalidation.
  task test_hr2_reserved_entry();
    line_t filled[$];
    line_t waits[$];
    int unsigned lines_held = 25;
    int unsigned locked_events;
    fill_set(9, 1000, 4'b0001, 1'b1, filled);
    cfg.dev_outstanding = 64;
    cfg.host_ready_pct = 100;
    foreach (filled[w]) begin
      memory.hold_b_lines.push_back(filled[w]);
      request(1, filled[w], 1'b0);
    end
    run_cycles(200);
    for (int i = 0; i < lines_held; i++) begin
      line_t line;
      line = make_line(9, 1100 + i);
      waits.push_back(line);
      memory.hold_b_lines.push_back(line);
      host_write(line, rng.strb(), rng.data());
    end
    run_cycles(200);
    // waiters on every held line, then a backlog of requests for those same lines
    for (int i = 0; i < lines_held; i++) begin
      request(2, waits[i], 1'b0);
      request(3, waits[i], 1'b1);
    end
    for (int i = 0; i < HostReads; i++) begin
      host_read(waits[i % lines_held]);
    end
    run_cycles(600);
    for (int i = 0; i < lines_held; i++) begin
      request(0, waits[i], 1'b0);
      request(1, waits[i], 1'b1);
    end
    run_cycles(1000);
    if (open_ops() < Txns - 1) begin
      fail($sformatf("only %0d operations hold entries", open_ops()));
    end

    // the waiters wake into a set with every way locked
    locked_events = evt_count[EvSetLocked];
    for (int i = 0; i < lines_held; i++) begin
      memory.hold_b_lines.delete(SfWays);
    end
    run_cycles(1500);
    if (evt_count[EvSetLocked] == locked_events) begin
      fail("no woken waiter met a set with every way locked");
    end
    if (open_ops() < Txns - 1) begin
      fail($sformatf("the entries of the ended writes were not taken again, %0d in use",
                     open_ops()));
      for (int d = 0; d < Devices; d++) begin
        if (devices[d].intake.size() != 0) begin
          $display("  device %0d waits with %s for %h, %0d queued", d,
                   devices[d].intake[0].msg.op.name(), devices[d].intake[0].msg.addr,
                   devices[d].intake.size());
          show_line(line_of(devices[d].intake[0].msg.addr));
        end
      end
      if (host_q.size() != 0) begin
        $display("  host waits with %0d for %h, %0d queued", host_q[0].write, host_q[0].line,
                 host_q.size());
        show_line(line_of(host_q[0].line));
      end
    end

    // one way unlocks, and only the reserved entry is free
    memory.hold_b_lines.delete(0);
    run_cycles(600);
    if (txn_127 == 0) begin
      fail("no back-invalidation used the reserved entry");
    end
    release_holds();
    settle(40000);
    $display("hr2: %0d back-invalidations, %0d with the reserved entry", evt_count[EvBackInval],
             txn_127);
    $display("hr2: %0d table_full, %0d set_locked", evt_count[EvTableFull],
             evt_count[EvSetLocked]);
  endtask

  // a request reaches its decide stage around the cycle in which the transaction ahead of it
  // on its line ends, through the B of a host write or the grant of a WbAck
  task test_hr4_end_meets_chain();
    int unsigned number = 0;
    cfg.host_ready_pct = 100;
    cfg.rsp_stall_pct = 0;
    cfg.fdat_stall_pct = 0;
    cfg.intake_gap_max = 0;
    cfg.b_late_pct = 0;
    for (int trial = 0; trial < 2; trial++) begin
      for (int k = -8; k <= 6; k++) begin
        for (int variant = 0; variant < 2; variant++) begin
          line_t line;
          slice_op op;
          longint released;
          longint presented;
          number++;
          line = make_line(number % sf_sets, 1500 + number);
          if (variant == 0) begin
            memory.hold_b_lines.push_back(line);
            host_write(line, '1, rng.data());
            run_cycles(80);
          end else begin
            request(1, line, 1'b0);
            settle();
            rsp_block[1] = 1'b1;
            evict(1, line);
            while (!rsp_offer) begin
              step();
            end
          end
          released = now + 10;
          presented = released + k;
          while (now < released || now < presented) begin
            if (now == presented - 1) begin
              request(0, line, 1'b0);
            end
            if (now == released - 1) begin
              memory.hold_b_lines.delete();
              rsp_block[1] = 1'b0;
            end
            step();
          end
          settle();
          op = null;
          for (int i = all_ops.size() - 1; i >= 0 && op == null; i--) begin
            if (all_ops[i].line == line && all_ops[i].kind == OpRdShared) begin
              op = all_ops[i];
            end
          end
          if (op == null) begin
            fail("the request around the end of its predecessor was not seen");
          end else begin
            hr4_hits[int'(op.pop_cycle - op.ahead_end)]++;
          end
          expect_answer(0, RspGo, GrantE);
          evict(0, line);
          settle();
        end
      end
    end
    for (int offset = -3; offset <= 3; offset++) begin
      $display("hr4: decide %0d cycles after the end, %0d runs", offset,
               hr4_hits.exists(offset) ? hr4_hits[offset] : 0);
      if (!hr4_hits.exists(offset)) begin
        fail($sformatf("no request reached its decide stage %0d cycles from the end", offset));
      end
    end
  endtask

  // memory writes answered late, with the line read again at once
  task test_hr1_late_b();
    cfg.b_late_pct = 60;
    cfg.b_late_max = 400;
    cfg.r_delay_min = 1;
    cfg.r_delay_max = 6;
    for (int round = 0; round < 8; round++) begin
      line_t line;
      line = make_line(round, 1700 + round, round[0] ? 5 : -1);
      request(0, line, 1'b1);
      settle();
      memory.hold_b_lines.push_back(line);
      request(1, line, 1'b0);
      run_cycles(40);
      request(2, line, 1'b0);
      host_read(line);
      run_cycles(300);
      memory.hold_b_lines.delete();
      settle();
      // a DirtyEvict acknowledged before its write response, then a reader
      request(3, line, 1'b1);
      settle();
      memory.hold_b_lines.push_back(line);
      evict(3, line);
      for (int wait_cycles = 0; wait_cycles < 300 && devices[3].evictions.num() != 0;
           wait_cycles++) begin
        step();
      end
      request(0, line, 1'b0);
      run_cycles(200);
      memory.hold_b_lines.delete();
      settle();
    end
    hot_lines(3, 12);
    traffic = 1'b1;
    host_traffic = 1'b1;
    run_cycles(6000);
  endtask

  task test_mem_errors();
    line_t line;
    // a read error refuses the request and leaves the requester out of the filter
    cfg.r_err_pct = 100;
    line = make_line(2, 1800);
    request(0, line, 1'b0);
    settle();
    expect_answer(0, RspGoErr, GrantS);
    host_read(line);
    settle();
    cfg.r_err_pct = 0;
    request(1, line, 1'b0);
    settle();
    expect_answer(1, RspGo, GrantE);
    // a write error loses the eviction's data, WbAck is unchanged
    evict(1, line);
    request(2, make_line(2, 1801), 1'b1);
    settle();
    cfg.b_err_pct = 100;
    evict(2, make_line(2, 1801));
    host_write(make_line(3, 1802), rng.strb(), rng.data());
    settle();
    expect_answer(2, RspWbAck, GrantS);
    cfg.b_err_pct = 0;
    request(3, make_line(2, 1801), 1'b0);
    settle();
    // then random traffic with both
    cfg.r_err_pct = 6;
    cfg.b_err_pct = 6;
    hot_lines(4, 10);
    traffic = 1'b1;
    host_traffic = 1'b1;
    run_cycles(8000);
  endtask

  // stray snoop responses, second answers and data from sharers
  task test_unexpected_srsp();
    int unsigned injected = 0;
    cfg.duplicate_srsp_pct = 3;
    cfg.sharer_data_pct = 30;
    hot_lines(3, 12);
    traffic = 1'b1;
    host_traffic = 1'b1;
    for (int cycle = 0; cycle < 8000; cycle++) begin
      step();
      if (rng.chance(2)) begin
        int d;
        int txn;
        srsp_msg_t msg;
        d = rng.below(Devices);
        txn = rng.below(Txns);
        // a stray response goes out at once, with the index of no live transaction and no
        // snoop to the device on offer, so that the slice cannot take it for a real answer
        if (by_txn.exists(txn) || devices[d].srsp_q.size() != 0 ||
            (vif.snp_valid && vif.snp.mask[d])) begin
          continue;
        end
        msg = '0;
        msg.op = srsp_op_e'(rng.below(3));
        msg.has_data = rng.chance(50);
        msg.data = rng.data();
        msg.tag = snp_tag_of(slice_t'(slice_index), txn_idx_t'(txn));
        devices[d].srsp_q.push_back('{msg: msg, due: now, injected: 1'b1});
        injected++;
        if (trace) begin
          $display("%0d: stray snoop response of device %0d with transaction %0d", now, d, txn);
        end
      end
    end
    cfg.duplicate_srsp_pct = 0;
    $display("stray snoop responses: %0d, of them %0d injected with free tags; sharer data %0d",
             stray_srsps, injected, sharer_data);
    if (injected == 0 || stray_srsps <= injected || sharer_data == 0) begin
      fail("a kind of stray snoop response was never sent");
    end
  endtask

  // a stray response that names a snoop the slice has decided but not yet sent to the device
  task test_srsp_before_snoop();
    for (int round = 0; round < 4; round++) begin
      line_t line;
      srsp_msg_t stray;
      int wait_cycles;
      line = make_line(round, 2100 + round);
      request(1, line, round[0]);
      settle();
      snp_block[1] = 1'b1;
      request(0, line, 1'b1);
      wait_cycles = 0;
      while (!(vif.snp_valid && vif.snp.mask[1] && vif.snp.msg.addr == line) &&
             wait_cycles < 200) begin
        step();
        wait_cycles++;
      end
      stray = '0;
      stray.op = SrspRspI;
      stray.has_data = 1'b1;
      stray.data = rng.data();
      stray.tag = vif.snp.msg.tag;
      devices[1].srsp_q.push_back('{msg: stray, due: now, injected: 1'b1});
      run_cycles(20);
      snp_block[1] = 1'b0;
      settle();
      expect_answer(0, RspGo, GrantE);
      evict(0, line);
      settle();
    end
  endtask

  // a claim recalls the region's lines, waits on locked ones and keeps claim_live up while a
  // transaction of the region lives
  task test_claim_walk();
    int region = 21;
    line_t lines_r[$];
    for (int i = 0; i < 12; i++) begin
      line_t line;
      line = make_line(i % 4, 1900 + i, region);
      lines_r.push_back(line);
      request(i % Devices, line, i % 3 == 0);
      if (i % 4 == 1) begin
        request((i + 1) % Devices, line, 1'b0);
      end
    end
    settle();
    // two lines locked by transactions whose writes are held
    memory.hold_b_lines.push_back(lines_r[0]);
    memory.hold_b_lines.push_back(lines_r[3]);
    request(1, lines_r[0], 1'b0);
    request(2, lines_r[3], 1'b0);
    run_cycles(60);
    set_owner(region, owner_of_instance(2'd3));
    claim_open = 1'b1;
    claim_region = {base, region_t'(region)};
    claim_cycle = now;
    run_cycles(4);
    for (int s = 0; s < sf_sets; s++) begin
      walk_q.push_back('{kind: WalkClaim, set: sf_set_t'(s), region: claim_region, devices: '0});
    end
    // requests of the region are now refused, evictions served
    request(3, make_line(5, 1990, region), 1'b0);
    host_read(make_line(6, 1991, region));
    run_cycles(400);
    if (walk_mores == 0) begin
      fail("no claim step answered more while lines of the region were locked");
    end
    memory.hold_b_lines.delete();
    while (walk_busy || walk_q.size() != 0) begin
      step();
    end
    run_cycles(6);
    while (vif.claim_live === 1'b1) begin
      step();
    end
    foreach (lines[key]) begin
      if (lines[key].held() && line_in_window(key, base) &&
          line_region_addr(key) == claim_region) begin
        fail($sformatf("line %h of the claimed region is still in the filter", key));
      end
      if (memory.open_writes.exists(key) && memory.open_writes[key] != 0 &&
          line_region_addr(key) == claim_region) begin
        fail($sformatf("a write of %h is open when the claim could be acknowledged", key));
      end
    end
    for (int d = 0; d < Devices; d++) begin
      foreach (lines_r[i]) begin
        if (devices[d].holds(lines_r[i])) begin
          fail($sformatf("device %0d still holds %h after the claim", d, lines_r[i]));
        end
      end
    end
    if (evt_count[EvRecall] == 0) begin
      fail("no recall");
    end
    claim_open = 1'b0;
    set_owner(region, OwnerHome);
    $display("claim: %0d steps, %0d more, %0d recalls", walk_steps, walk_mores, walk_recalls);

    // a claim in the middle of traffic on the region's lines
    hot_lines(3, 16);
    traffic = 1'b1;
    host_traffic = 1'b1;
    run_cycles(1500);
    claim(30, 2'd1);
    run_cycles(500);
    claim_open = 1'b0;
    set_owner(30, OwnerHome);
    run_cycles(1500);
    $display("claim in traffic: %0d steps, %0d more, %0d recalls", walk_steps, walk_mores,
             walk_recalls);
  endtask

  // the region unit's side of a claim, up to the point where it could send RegionAck
  task claim(int region, inst_id_t owner);
    set_owner(region, owner_of_instance(owner));
    claim_open = 1'b1;
    claim_region = {base, region_t'(region)};
    claim_cycle = now;
    run_cycles(4);
    for (int s = 0; s < sf_sets; s++) begin
      walk_q.push_back('{kind: WalkClaim, set: sf_set_t'(s), region: claim_region, devices: '0});
    end
    while (walk_busy || walk_q.size() != 0) begin
      step();
    end
    run_cycles(3);
    while (vif.claim_live === 1'b1) begin
      step();
    end
    foreach (lines[key]) begin
      if (lines[key].held() && line_in_window(key, base) &&
          line_region_addr(key) == claim_region) begin
        fail($sformatf("line %h of the claimed region is still in the filter", key));
      end
      if (line_in_window(key, base) && line_region_addr(key) == claim_region &&
          lines[key].writes_open != 0) begin
        fail($sformatf("a write of %h is open when the claim could be acknowledged", key));
      end
    end
  endtask

  function void device_down(int d);
    devices[d].down = 1'b1;
    devices[d].reset(0);
    for (int tag = 0; tag < 64; tag++) begin
      if (dev_reads[d].exists(tag)) begin
        dev_reads[d][tag].discard = 1'b1;
      end
      if (dev_evicts[d].exists(tag)) begin
        dev_evicts[d][tag].discard = 1'b1;
      end
    end
    recheck_all();
  endfunction

  // the requester's link falls while its snoop is out: the snoop is still collected and its data
  // written, no GO is sent, and the answer of the owner keeps its effect on the filter
  task test_masked_requester();
    line_t line;
    int mark;
    line = make_line(6, 2200);
    request(1, line, 1'b1);
    settle();
    evict_held(1, line);
    snp_block[1] = 1'b1;
    request(2, line, 1'b0);
    while (!(vif.snp_valid && vif.snp.msg.addr == line)) begin
      step();
    end
    device_down(2);
    step();
    set_masked(4'b0100);
    run_cycles(10);
    snp_block[1] = 1'b0;
    settle();
    // the owner answered RspI and the requester is masked, so nobody holds the line
    mark = snoop_log.size();
    request(3, line, 1'b1);
    settle();
    expect_no_snoop(mark);
    expect_answer(3, RspGo, GrantE);
    release_evict(1);
    settle();
    for (int s = 0; s < sf_sets; s++) begin
      walk_q.push_back('{kind: WalkDevice, set: sf_set_t'(s), region: '0, devices: 4'b0100});
    end
    while (walk_busy || walk_q.size() != 0) begin
      step();
    end
    set_masked('0);
    devices[2].down = 1'b0;
    devices[2].snp_credits = cfg.snp_credits;
    request(2, line, 1'b1);
    settle();
    expect_answer(2, RspGo, GrantE);
  endtask

  // a device's link falls: its presence is ignored at once, the directory walk comes later
  task test_device_walk();
    hot_lines(4, 12);
    traffic = 1'b1;
    host_traffic = 1'b1;
    run_cycles(2000);
    device_down(2);
    step();
    set_masked(4'b0100);
    foreach (by_txn[txn]) begin
      by_txn[txn].srsp_wait[2] = 1'b0;
    end
    run_cycles(2500);
    for (int s = 0; s < sf_sets; s++) begin
      walk_q.push_back('{kind: WalkDevice, set: sf_set_t'(s), region: '0, devices: 4'b0100});
    end
    while (walk_busy || walk_q.size() != 0) begin
      step();
    end
    set_masked('0);
    devices[2].down = 1'b0;
    devices[2].snp_credits = cfg.snp_credits;
    run_cycles(3000);
    $display("device walk: %0d requests of other devices met presence of the masked device",
             masked_serves);
    if (masked_serves == 0) begin
      fail("no request met the presence of the masked device");
    end
  endtask

  // an operation offered in the first cycle after reset, and resets in mid-traffic
  task test_init_reset();
    for (int round = 0; round < 4; round++) begin
      hot_lines(3, 10);
      traffic = 1'b1;
      host_traffic = 1'b1;
      run_cycles(rng.between(300, 1500));
      traffic = 1'b0;
      host_traffic = 1'b0;
      do_reset(rng.between(1, 6));
      for (int d = 0; d < Devices; d++) begin
        request(d, make_line(d, 2000 + round), d[0]);
      end
      host_write(make_line(5, 2000 + round), rng.strb(), rng.data());
      walk_cur = '{kind: WalkDevice, set: '0, region: '0, devices: '0};
      walk_busy = 1'b1;
      walk_sent = 1'b0;
      wait_init();
      settle();
    end
  endtask

  function void hot_lines(int unsigned sets, int unsigned per_set);
    hot.delete();
    host_hot.delete();
    for (int s = 0; s < sets; s++) begin
      for (int i = 0; i < per_set; i++) begin
        line_t line;
        int set;
        set = (s * 5 + 3) % sf_sets;
        line = make_line(set, 3000 + 97 * s + i, (i % 3 == 0) ? 30 + s : -1);
        hot.push_back(line);
        if (i % 4 == 0) begin
          host_hot.push_back(line);
        end
      end
    end
  endfunction

  task test_hot_set();
    longint unsigned cycles;
    longint start;
    int unsigned back_inval;
    int unsigned chained;
    int unsigned sets;
    int unsigned per_set;
    int unsigned delay;
    if (!$value$plusargs("CYCLES=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("HOT_SETS=%d", sets)) begin
      sets = 3;
    end
    if (!$value$plusargs("HOT_LINES=%d", per_set)) begin
      per_set = 22;
    end
    // long memory round trips keep transactions and their waiters in the table
    if ($value$plusargs("MEM_DELAY=%d", delay)) begin
      cfg.r_delay_min = delay / 2;
      cfg.r_delay_max = delay;
      cfg.b_delay_min = delay / 2;
      cfg.b_delay_max = delay;
      cfg.dev_outstanding = 48;
    end
    hot_lines(sets, per_set);
    cfg.req_pct = 35;
    cfg.host_pct = 10;
    traffic = 1'b1;
    host_traffic = 1'b1;
    start = now;
    back_inval = evt_count[EvBackInval];
    chained = evt_count[EvChained];
    for (longint unsigned c = 0; c < cycles; c++) begin
      step();
      if (c % 5000 == 4999) begin
        cfg.b_late_pct = rng.between(0, 40);
        cfg.snp_stall_pct = rng.between(0, 40);
        cfg.rsp_stall_pct = rng.between(0, 40);
        cfg.ar_ready_pct = rng.between(40, 100);
        cfg.host_ready_pct = rng.between(30, 100);
      end
    end
    back_inval = evt_count[EvBackInval] - back_inval;
    chained = evt_count[EvChained] - chained;
    $display("hot set: %0d cycles, %0d back-invalidations, %0d chained, %0d stale", cycles,
             back_inval, chained, evt_count[EvStale]);
    $display("hot set: %0d set_locked, %0d table_full, %0d back-invalidations in entry %0d",
             evt_count[EvSetLocked], evt_count[EvTableFull], txn_127, TxnReserved);
    if (back_inval < cycles / 500) begin
      fail($sformatf("%0d back-invalidations in %0d cycles, fewer than one per 500", back_inval,
                     cycles));
    end
    if (chained < cycles / 500) begin
      fail($sformatf("%0d chained waiters in %0d cycles, fewer than one per 500", chained, cycles));
    end
  endtask

  `include "tb_slice_tests_intake.svh"
  `include "tb_slice_tests_model.svh"

endclass
