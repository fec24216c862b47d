  // observation of one line

  line_t model_line;
  int unsigned model_reads;
  int unsigned model_writes;
  bit model_read_open;
  bit model_read_done;
  int unsigned model_read_id;
  int unsigned model_data_during_read;
  int unsigned model_data_after_read;
  int unsigned model_data_without_read;
  data_t model_go_data[Devices];
  bit model_go_seen[Devices];
  data_t model_host_data;
  bit model_host_seen;

  task model_watch(line_t line);
    model_line = line;
    model_reads = 0;
    model_writes = 0;
    model_read_open = 1'b0;
    model_read_done = 1'b0;
    model_host_seen = 1'b0;
    for (int d = 0; d < Devices; d++) begin
      model_go_seen[d] = 1'b0;
    end
  endtask

  // a cycle, with the GO and host read data, the memory traffic of the watched line and the
  // snoop data that reaches its transaction before, during or after its memory read
  task model_step();
    step();
    for (int d = 0; d < Devices; d++) begin
      if (vif.rsp_valid[d] === 1'b1 && vif.rsp_grant[d] === 1'b1 && vif.rsp[d].op == RspGo) begin
        model_go_data[d] = vif.rsp_data[d];
        model_go_seen[d] = 1'b1;
      end
    end
    if (vif.host_rsp_valid === 1'b1 && vif.host_rsp_ready === 1'b1 && !vif.host_rsp.write) begin
      model_host_data = vif.host_rsp.data;
      model_host_seen = 1'b1;
    end
    if (vif.mem_ar_valid === 1'b1 && vif.mem_ar_ready === 1'b1 &&
        vif.mem_ar.addr[AddrWidth-1:6] == model_line) begin
      model_reads++;
      model_read_open = 1'b1;
      model_read_id = vif.mem_ar.id;
    end
    if (vif.mem_r_valid === 1'b1 && vif.mem_r_ready === 1'b1 && model_read_open &&
        vif.mem_r.id == model_read_id) begin
      model_read_open = 1'b0;
      model_read_done = 1'b1;
    end
    if (vif.mem_aw_valid === 1'b1 && vif.mem_aw_ready === 1'b1 &&
        vif.mem_aw.addr[AddrWidth-1:6] == model_line) begin
      model_writes++;
    end
    for (int d = 0; d < Devices; d++) begin
      if (vif.srsp_valid[d] && vif.srsp_ready[d] === 1'b1 && vif.srsp[d].has_data &&
          model_snooped(vif.srsp[d].tag) == model_line) begin
        if (model_read_open) begin
          model_data_during_read++;
        end else if (model_read_done) begin
          model_data_after_read++;
        end else begin
          model_data_without_read++;
        end
      end
    end
  endtask

  // the line of the latest snoop with a tag
  function line_t model_snooped(snp_tag_t tag);
    for (int i = snoop_log.size() - 1; i >= 0; i--) begin
      if (snoop_log[i].msg.tag == tag) begin
        return snoop_log[i].msg.addr;
      end
    end
    return ~model_line;
  endfunction

  task model_settle(int unsigned limit = 4000);
    int unsigned cycles = 0;
    while (!idle() && cycles < limit) begin
      model_step();
      cycles++;
    end
    if (!idle()) begin
      fail($sformatf("not quiet after %0d cycles, %0d operations open", limit, open_ops()));
    end
    repeat (4) begin
      model_step();
    end
  endtask

  // a dirty line in one device, with a value that memory does not hold
  function data_t model_dirty(int d, line_t line);
    data_t value;
    value = rng.data();
    while (value === memory.read(line)) begin
      value = rng.data();
    end
    devices[d].state[line] = StM;
    devices[d].data[line] = value;
    return value;
  endfunction

  // the filter of a line in the reference model, then in the slice through a host write, which
  // sends SnpInv to every device present
  task model_expect_presence(line_t line, logic [Devices-1:0] expected, string what);
    int mark;
    if (line_of(line).presence !== expected) begin
      fail($sformatf("%s: the reference filter holds %h with presence %b, expected %b", what,
                     line, line_of(line).presence, expected));
    end
    mark = snoop_log.size();
    host_write(line, '1, rng.data());
    model_settle();
    if (expected == '0) begin
      expect_no_snoop(mark);
    end else begin
      expect_snoop(mark, SnpInv, expected, line);
    end
  endtask

  // the exclusive bit, through a host read, which probes only an exclusive holder
  task model_expect_exclusive(line_t line, int holder, string what);
    int mark;
    if (line_of(line).excl !== (holder >= 0)) begin
      fail($sformatf("%s: the reference filter has the exclusive bit of %h at %0b", what, line,
                     line_of(line).excl));
    end
    mark = snoop_log.size();
    host_read(line);
    model_settle();
    if (holder < 0) begin
      expect_no_snoop(mark);
    end else begin
      expect_snoop(mark, SnpProbe, Devices'(1) << holder, line);
    end
  endtask

  function void model_expect_go(int d, data_t value, string what);
    if (!model_go_seen[d]) begin
      fail($sformatf("%s: no GO with data reached device %0d", what, d));
    end else if (model_go_data[d] !== value) begin
      fail($sformatf("%s: the GO to device %0d carries another value than expected", what, d));
    end
  endfunction

  function void model_expect_memory(line_t line, data_t value, int unsigned reads,
                                    int unsigned writes, string what);
    if (memory.read(line) !== value) begin
      fail($sformatf("%s: memory holds another value of %h than expected", what, line));
    end
    if (model_reads != reads || model_writes != writes) begin
      fail($sformatf("%s: %0d memory reads and %0d writes of %h, expected %0d and %0d", what,
                     model_reads, model_writes, line, reads, writes));
    end
  endfunction

  // A refusal for a device-owned line leaves the filter alone, so a sharer that asks for
  // ownership stays present although it now holds nothing. After a memory read error the
  // requester is not recorded, and the snoops of the request keep their effect.
  task test_model_go_err_presence();
    int region = 13;
    int unsigned owned_refusals = 0;
    int unsigned read_refusals = 0;
    int unsigned go_errs_before;
    line_t line;
    int mark;

    // device-owned, the requester a sharer or absent
    line = make_line(3, 2400, region);
    request(0, line, 1'b0);
    settle();
    request(1, line, 1'b0);
    settle();
    set_owner(region, owner_of_instance(2'd2));
    run_cycles(4);
    go_errs_before = go_errs;
    mark = snoop_log.size();
    request(1, line, 1'b1);
    request(2, line, 1'b0);
    request(3, line, 1'b1);
    model_settle();
    expect_no_snoop(mark);
    expect_answer(1, RspGoErr, GrantS);
    expect_answer(2, RspGoErr, GrantS);
    expect_answer(3, RspGoErr, GrantS);
    owned_refusals += go_errs - go_errs_before;
    set_owner(region, OwnerHome);
    run_cycles(4);
    model_expect_presence(line, 4'b0011, "device-owned line, sharer and absent requesters");

    // device-owned, an exclusive holder beside the requester keeps its bit
    line = make_line(4, 2401, region);
    request(3, line, 1'b1);
    settle();
    set_owner(region, owner_of_instance(2'd1));
    run_cycles(4);
    go_errs_before = go_errs;
    mark = snoop_log.size();
    request(0, line, 1'b0);
    model_settle();
    expect_no_snoop(mark);
    expect_answer(0, RspGoErr, GrantS);
    owned_refusals += go_errs - go_errs_before;
    set_owner(region, OwnerHome);
    run_cycles(4);
    model_expect_exclusive(line, 3, "device-owned line, exclusive holder");
    model_expect_presence(line, 4'b1000, "device-owned line, exclusive holder");

    // memory read error, the requester absent beside two sharers
    line = make_line(5, 2402);
    request(0, line, 1'b0);
    settle();
    request(1, line, 1'b0);
    settle();
    cfg.r_err_pct = 100;
    go_errs_before = go_errs;
    request(2, line, 1'b0);
    model_settle();
    cfg.r_err_pct = 0;
    expect_answer(2, RspGoErr, GrantS);
    read_refusals += go_errs - go_errs_before;
    model_expect_presence(line, 4'b0011, "read error, absent requester");

    // memory read error on an upgrade: the other sharers are invalidated and the requester is
    // not recorded, so the entry is freed
    line = make_line(6, 2403);
    for (int d = 0; d < 3; d++) begin
      request(d, line, 1'b0);
      settle();
    end
    cfg.r_err_pct = 100;
    go_errs_before = go_errs;
    mark = snoop_log.size();
    request(1, line, 1'b1);
    model_settle();
    cfg.r_err_pct = 0;
    expect_snoop(mark, SnpInv, 4'b0101, line);
    expect_answer(1, RspGoErr, GrantS);
    read_refusals += go_errs - go_errs_before;
    model_expect_presence(line, 4'b0000, "read error, sharer asking for ownership");

    // memory read error after a clean exclusive holder answered SnpData: it stays as a sharer
    line = make_line(7, 2404);
    request(3, line, 1'b0);
    settle();
    cfg.r_err_pct = 100;
    go_errs_before = go_errs;
    mark = snoop_log.size();
    request(0, line, 1'b0);
    model_settle();
    cfg.r_err_pct = 0;
    expect_snoop(mark, SnpData, 4'b1000, line);
    expect_answer(0, RspGoErr, GrantS);
    expect_state(3, line, StS);
    read_refusals += go_errs - go_errs_before;
    model_expect_exclusive(line, -1, "read error after SnpData");
    model_expect_presence(line, 4'b1000, "read error after SnpData");

    $display("model_go_err_presence: %0d GO_ERR for device-owned lines, %0d after read errors",
             owned_refusals, read_refusals);
    if (owned_refusals != 4 || read_refusals != 3) begin
      fail($sformatf("%0d and %0d GO_ERR answers, expected 4 and 3", owned_refusals,
                     read_refusals));
    end
  endtask

  // A DirtyEvict from a device present without the exclusive bit is stale. It is acknowledged,
  // its data is dropped and its sender leaves the filter, while the other holders stay.
  task test_model_stale_sharer_evict();
    int unsigned stale_before;
    int unsigned stale_seen = 0;
    data_t value;
    data_t stored;
    line_t line;
    int mark;

    // a sharer among three
    line = make_line(8, 2500);
    for (int d = 0; d < 3; d++) begin
      request(d, line, 1'b0);
      settle();
    end
    stored = memory.read(line);
    value = rng.data();
    while (value === stored) begin
      value = rng.data();
    end
    model_watch(line);
    stale_before = evt_count[EvStale];
    devices[1].state.delete(line);
    devices[1].data.delete(line);
    evict_forced(1, line, 1'b1, value);
    model_settle();
    expect_answer(1, RspWbAck, GrantS);
    stale_seen += evt_count[EvStale] - stale_before;
    model_expect_memory(line, stored, 0, 0, "sharer's DirtyEvict");
    model_expect_presence(line, 4'b0101, "sharer's DirtyEvict");

    // the owner's DirtyEvict crosses a SnpData, which it answers from its table with RspI, and
    // arrives after two readers share the line
    line = make_line(9, 2501);
    request(0, line, 1'b1);
    settle();
    value = model_dirty(0, line);
    evict_held(0, line);
    model_watch(line);
    mark = snoop_log.size();
    request(1, line, 1'b0);
    model_settle();
    expect_snoop(mark, SnpData, 4'b0001, line);
    request(2, line, 1'b0);
    model_settle();
    expect_answer(1, RspGo, GrantS);
    expect_answer(2, RspGo, GrantS);
    model_expect_go(2, value, "reader after the owner left");
    stale_before = evt_count[EvStale];
    release_evict(0);
    model_settle();
    expect_answer(0, RspWbAck, GrantS);
    stale_seen += evt_count[EvStale] - stale_before;
    model_expect_go(1, value, "owner's DirtyEvict after SnpData");
    model_expect_memory(line, value, 1, 1, "owner's DirtyEvict after SnpData");
    model_expect_presence(line, 4'b0110, "owner's DirtyEvict after SnpData");

    $display("model_stale_sharer_evict: %0d stale DirtyEvicts from non-exclusive devices",
             stale_seen);
    if (stale_seen != 2) begin
      fail($sformatf("%0d stale evictions, expected 2", stale_seen));
    end
  endtask

  // RdOwn against an exclusive holder: its dirty data goes to the requester with GrantE and is
  // written to memory, and no memory read is made
  task test_model_rdown_owner_data();
    int unsigned handovers = 0;
    data_t value;
    line_t line;
    int mark;

    // the owner holds the line in M
    line = make_line(10, 2600);
    request(0, line, 1'b1);
    settle();
    value = model_dirty(0, line);
    model_watch(line);
    mark = snoop_log.size();
    request(1, line, 1'b1);
    model_settle();
    expect_snoop(mark, SnpInv, 4'b0001, line);
    expect_answer(1, RspGo, GrantE);
    expect_state(0, line, StI);
    model_expect_go(1, value, "owner in M");
    model_expect_memory(line, value, 0, 1, "owner in M");
    handovers += model_go_seen[1] && model_go_data[1] === value;
    model_expect_exclusive(line, 1, "owner in M");

    // the owner's DirtyEvict is on its way, so it answers from its table, and the eviction is
    // stale when it arrives
    line = make_line(11, 2601);
    request(2, line, 1'b1);
    settle();
    value = model_dirty(2, line);
    evict_held(2, line);
    model_watch(line);
    mark = snoop_log.size();
    request(3, line, 1'b1);
    model_settle();
    expect_snoop(mark, SnpInv, 4'b0100, line);
    expect_answer(3, RspGo, GrantE);
    release_evict(2);
    model_settle();
    expect_answer(2, RspWbAck, GrantS);
    model_expect_go(3, value, "owner evicting");
    model_expect_memory(line, value, 0, 1, "owner evicting");
    handovers += model_go_seen[3] && model_go_data[3] === value;
    model_expect_exclusive(line, 3, "owner evicting");

    // a clean owner returns nothing, and memory serves
    line = make_line(12, 2602);
    request(1, line, 1'b0);
    settle();
    value = memory.read(line);
    model_watch(line);
    mark = snoop_log.size();
    request(0, line, 1'b1);
    model_settle();
    expect_snoop(mark, SnpInv, 4'b0010, line);
    expect_answer(0, RspGo, GrantE);
    model_expect_go(0, value, "clean owner");
    model_expect_memory(line, value, 1, 0, "clean owner");

    $display("model_rdown_owner_data: %0d owner lines handed over and written to memory",
             handovers);
    if (handovers != 2) begin
      fail($sformatf("%0d owner lines handed over, expected 2", handovers));
    end
  endtask

  // Data of the exclusive holder replaces the memory read, which then never starts. Data in the
  // answer of a sharer is ignored, whether it comes while the read of the request is out or
  // after its data.
  task test_model_snoop_data_wins();
    int unsigned owner_cases = 0;
    int unsigned sharer_during = 0;
    int unsigned sharer_after = 0;
    data_t value;
    line_t line;
    int number = 2700;
    int mark;

    cfg.snp_stall_pct = 0;
    cfg.ar_ready_pct = 100;
    for (int slow_memory = 0; slow_memory < 2; slow_memory++) begin
      if (slow_memory) begin
        cfg.snoop_delay_min = 1;
        cfg.snoop_delay_max = 2;
        cfg.r_delay_min = 40;
        cfg.r_delay_max = 60;
      end else begin
        cfg.snoop_delay_min = 60;
        cfg.snoop_delay_max = 80;
        cfg.r_delay_min = 2;
        cfg.r_delay_max = 4;
      end

      // an owner in M answers SnpData, SnpInv and SnpProbe with its data
      for (int kind = 0; kind < 3; kind++) begin
        int owner;
        int requester;
        owner = (kind + slow_memory) % Devices;
        requester = (owner + 1) % Devices;
        line = make_line(number % sf_sets, number);
        number++;
        request(owner, line, 1'b1);
        settle();
        value = model_dirty(owner, line);
        model_watch(line);
        mark = snoop_log.size();
        case (kind)
          0: request(requester, line, 1'b0);
          1: request(requester, line, 1'b1);
          default: host_read(line);
        endcase
        model_settle();
        case (kind)
          0: begin
            expect_snoop(mark, SnpData, Devices'(1) << owner, line);
            model_expect_go(requester, value, "owner data for RdShared");
            expect_state(requester, line, StS);
          end
          1: begin
            expect_snoop(mark, SnpInv, Devices'(1) << owner, line);
            model_expect_go(requester, value, "owner data for RdOwn");
          end
          default: begin
            expect_snoop(mark, SnpProbe, Devices'(1) << owner, line);
            if (!model_host_seen || model_host_data !== value) begin
              fail("host read data is not the owner's data");
            end
          end
        endcase
        model_expect_memory(line, value, 0, 1, "owner data");
        if (model_data_without_read == 0) begin
          fail("the owner's data did not reach its transaction");
        end
        owner_cases += model_data_without_read;
        model_data_without_read = 0;
      end

      // sharers that send data with their RspI while the memory read of a RdOwn is out
      cfg.sharer_data_pct = 100;
      line = make_line(number % sf_sets, number);
      number++;
      request(0, line, 1'b0);
      settle();
      request(1, line, 1'b0);
      settle();
      value = memory.read(line);
      model_watch(line);
      model_data_during_read = 0;
      model_data_after_read = 0;
      mark = snoop_log.size();
      request(2, line, 1'b1);
      model_settle();
      cfg.sharer_data_pct = 0;
      expect_snoop(mark, SnpInv, 4'b0011, line);
      expect_answer(2, RspGo, GrantE);
      model_expect_go(2, value, "sharer data");
      model_expect_memory(line, value, 1, 0, "sharer data");
      if (slow_memory && model_data_during_read == 0) begin
        fail("no sharer data arrived while the memory read was out");
      end
      if (!slow_memory && model_data_after_read == 0) begin
        fail("no sharer data arrived after the memory data");
      end
      sharer_during += model_data_during_read;
      sharer_after += model_data_after_read;
    end
    cfg.snoop_delay_min = 1;
    cfg.snoop_delay_max = 12;
    cfg.r_delay_min = 2;
    cfg.r_delay_max = 30;

    $display("model_snoop_data_wins: owner data %0d times without a memory read", owner_cases);
    $display("model_snoop_data_wins: sharer data %0d times during a read, %0d after its data",
             sharer_during, sharer_after);
  endtask
