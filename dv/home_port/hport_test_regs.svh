class hport_test_regs extends hport_test;

  function new(hport_flow env);
    super.new(env);
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "port_regs": regs();
      default: found = 0;
    endcase
  endtask

  task regs();
    cycles(8);
    release_reset();
    reset_values();
    foreach (devs[d]) devs[d].rise();
    wait_init();
    foreach (devs[d]) wait_credits(d);
    env.check_registers();
    access_types();
    irq_enable();
    error_capture();
    counters();
    owners();
    walk_done();
    env.finish_checks();
  endtask

  task reset_values();
    logic [31:0] value;
    bit slverr;
    expect_value(RegId, HdrIdReset, "ID");
    expect_value(RegVersion, HdrVersionReset, "VERSION");
    expect_value(RegConfig,
                 (32'(cfg.hbm_base) & HdrConfigBaseMask) | (32'(cfg.sf_sets) << HdrConfigSetsShift),
                 "CONFIG");
    env.reg_read(RegLinkState, value, slverr);
    if (slverr || (value & ~(32'd1 << HdrLinkInitDoneShift)) != '0)
      error($sformatf("LINK_STATE after reset reads %h", value));
    for (int unsigned a = RegCntBackInval; a <= RegIrqEnable; a += 4)
      expect_value(a, '0, $sformatf("register %h", a));
    for (int unsigned n = 0; n < OwnerWords; n++)
      expect_value(RegOwnerBase + 4 * n, '0, $sformatf("OWNER%0d", n));
  endtask

  // access types
  task access_types();
    int unsigned read_only[$] = '{
        RegId,
        RegVersion,
        RegConfig,
        RegLinkState,
        RegCntBackInval,
        RegCntRecall,
        RegCntStale,
        RegCntGoErr,
        RegErrFirst,
        RegErrAddrLo,
        RegErrAddrHi
    };
    int unsigned unmapped[$] = '{
        'h00c,
        'h014,
        'h018,
        'h01c,
        'h048,
        'h04c,
        'h050,
        'h080,
        'h100,
        'h1fc,
        'h400,
        'h404,
        'h800,
        'hffc
    };
    logic [31:0] value;
    bit slverr;
    for (int unsigned n = 0; n < OwnerWords; n += 9) read_only.push_back(RegOwnerBase + 4 * n);
    read_only.push_back(RegOwnerBase + 4 * (OwnerWords - 1));
    foreach (read_only[i])
      write_reg(read_only[i], 32'hffff_ffff, 1, $sformatf("read-only %h", read_only[i]));
    foreach (unmapped[i]) begin
      env.reg_read(unmapped[i], value, slverr);
      if (!slverr || value != '0)
        error($sformatf(
              "read of unmapped %h answered PSLVERR %0d with data %h", unmapped[i], slverr, value));
      write_reg(unmapped[i], 32'h5a5a_5a5a, 1, $sformatf("unmapped %h", unmapped[i]));
    end
    for (int unsigned low = 1; low < 4; low++)
      expect_value(RegId + low, HdrIdReset, $sformatf("ID at +%0d", low));
    env.check_registers(0);
  endtask

  task irq_enable();
    write_reg(RegIrqEnable, 32'hffff_ffff, 0, "IRQ_ENABLE");
    model.irq_enable = 32'h3;
    expect_value(RegIrqEnable, 32'h3, "IRQ_ENABLE");
    write_reg(RegIrqEnable, 32'h0, 0, "IRQ_ENABLE", 4'h0);
    expect_value(RegIrqEnable, 32'h3, "IRQ_ENABLE after a write with no strobe");
    write_reg(RegIrqEnable, 32'h0000_0001, 0, "IRQ_ENABLE", 4'h2);
    expect_value(RegIrqEnable, 32'h3, "IRQ_ENABLE after a write to byte 1");
    write_reg(RegIrqEnable + 1, 32'h0000_0002, 0, "IRQ_ENABLE", 4'h1);
    model.irq_enable = 32'h2;
    expect_value(RegIrqEnable, 32'h2, "IRQ_ENABLE");
    write_reg(RegIrqEnable, 32'h0, 0, "IRQ_ENABLE");
    model.irq_enable = 32'h0;
    expect_value(RegIrqEnable, 32'h0, "IRQ_ENABLE");
  endtask

  function req_msg_t reserved(line_t line);
    req_msg_t msg;
    msg.op   = req_op_e'(3'd6);
    msg.addr = line;
    msg.tag  = TrackerWidth'($urandom());
    return msg;
  endfunction

  task check_irq(bit value, string when);
    cycles(3);
    if (env.ctl.irq !== value)
      error($sformatf("irq_o is %b %s, expected %b", env.ctl.irq, when, value));
  endtask

  // error capture
  task error_capture();
    hport_tracker t;
    hport_host_op op;
    line_t line;
    logic [31:0] status;
    bit slverr;
    bit err;

    // first error
    devs[2].raw(1, reserved(host_line()), 0, '0);
    expect_dropped(2, "reserved opcode");
    model.record_error(CauseReservedOp, 2, '0);
    env.check_registers(0);
    check_irq(0, "with the interrupt disabled");
    write_reg(RegIrqEnable, 32'h1, 0, "IRQ_ENABLE");
    model.irq_enable = 32'h1;
    check_irq(1, "with ERROR enabled");

    // second error
    line = host_line();
    devs[1].raw(1, '{op: ReqDirtyEvict, addr: line, tag: 6'd9}, 0, '0);
    expect_dropped(1, "DirtyEvict without data");
    model.record_error(CauseEvictNoData, 1, hport_addr(line));
    env.check_registers(0);

    // W1C and byte strobes
    env.reg_read(RegErrStatus, status, slverr);
    env.check_registers(0);
    write_reg(RegErrStatus, 32'h0000_0004, 0, "ERR_STATUS", 4'h0);
    write_reg(RegErrStatus, 32'h0000_0000, 0, "ERR_STATUS");
    env.check_registers(0);
    write_reg(RegErrStatus, 32'h0000_0004, 0, "ERR_STATUS");
    model.clear_errors(32'h4);
    env.check_registers(0);

    // IRQ_STATUS set again by a repeated cause
    write_reg(RegIrqStatus, 32'h1, 0, "IRQ_STATUS");
    model.irq_status = '0;
    check_irq(0, "after IRQ_STATUS was cleared");
    devs[1].raw(1, reserved(host_line()), 0, '0);
    expect_dropped(1, "second reserved opcode");
    model.record_error(CauseReservedOp, 1, '0);
    env.check_registers(0);
    check_irq(1, "after an error of a bit already set");

    // each cause as first error
    clear_errors();
    line = host_line();
    env.mem.read_fail[line] = RespSlvErr;
    env.dev_req(3, ReqRdShared, line, t);
    env.mem.read_fail.delete();
    env.check_registers(0);

    clear_errors();
    line = region_line(region_t'($urandom_range(Regions - 1, 0)));
    env.mem.write_fail[line] = RespDecErr;
    env.host_write(line, hport_random_data(), hport_random_strb(), op);
    env.mem.write_fail.delete();
    env.check_registers(0);

    clear_errors();
    env.region_msg(0, ReqRegionRelease, region_t'($urandom_range(Regions - 1, 0)), err);
    env.check_registers(0);

    clear_errors();
    line = host_line();
    take(2, line, StE);
    env.dev_req(2, ReqRdShared, line, t);
    env.check_registers(0);

    clear_errors();
    devs[0].raw(0, '0, 1, '{tag: 6'd3, data: hport_random_data()});
    expect_dropped(0, "EDAT alone");
    model.record_error(CauseEdatOrphan, 0, '0);
    env.check_registers(0);

    clear_errors();
    devs[3].raw_srsp('{op: SrspRspI, has_data: 1'b0, tag: snp_tag_of(2'd1, 7'd17), data: '0});
    expect_dropped(3, "SRSP with no snoop");
    model.record_error(CauseSrspUnexpected, 3, '0);
    env.check_registers(0);

    // tie between links
    clear_errors();
    devs[3].raw(1, reserved(host_line()), 0, '0);
    devs[1].raw(1, reserved(host_line()), 0, '0);
    expect_dropped(3, "reserved opcode beside another device's");
    expect_dropped(1, "reserved opcode beside another device's");
    model.record_error(CauseReservedOp, 1, '0);
    model.record_error(CauseReservedOp, 3, '0);
    env.check_registers(0);

    clear_errors();
    write_reg(RegIrqEnable, 32'h0, 0, "IRQ_ENABLE");
    model.irq_enable = '0;
    check_irq(0, "with the interrupt disabled again");
    env.note("error capture done");
  endtask

  // counters
  task counters();
    hport_tracker t;
    hport_table_entry w;
    hport_host_op op;
    region_t region = region_t'($urandom_range(Regions - 1, 0));
    line_t held[$];
    line_t lines[$];
    bit err;
    int unsigned set = $urandom_range(cfg.sf_sets - 1, 0);

    // recalls
    for (int i = 0; i < 3; i++) begin
      held.push_back(region_line(region));
      take(i, held[i], i == 0 ? StM : StE);
    end
    env.region_msg(3, ReqRegionClaim, region, err);
    env.check_registers(0);

    // GO_ERR answers
    env.dev_req(0, ReqRdShared, region_line(region), t);
    env.dev_req(1, ReqRdOwn, region_line(region), t);
    env.dev_req(3, ReqRdShared, region_line(region), t);
    env.region_msg(3, ReqRegionRelease, region, err);
    env.check_registers(0);

    // stale evictions
    env.dev_force_evict(1, host_line(), 0, '0, w);
    env.dev_force_evict(2, host_line(), 1, hport_random_data(), w);
    env.check_registers(0);

    // one back-invalidation
    for (int i = 0; i <= int'(SfWays); i++) lines.push_back(aimed_line(1, set));
    foreach (lines[i]) take(i % Devices, lines[i], StE);
    env.drain();
    env.check_registers(0);
    env.note("counters done");
  endtask

  // owner words
  task owners();
    region_t regions[] = '{10'd0, 10'd5, 10'd7, 10'd8, 10'd77, 10'd512, 10'd1022, 10'd1023};
    bit err;
    foreach (regions[i]) env.region_msg(i % Devices, ReqRegionClaim, regions[i], err);
    env.check_registers();
    for (int i = 0; i < regions.size(); i += 2)
      env.region_msg(i % Devices, ReqRegionRelease, regions[i], err);
    env.check_registers();
    for (int i = 1; i < regions.size(); i += 2)
      env.region_msg(i % Devices, ReqRegionRelease, regions[i], err);
    env.note("owners done");
  endtask

  // walk state and WALK_DONE
  task walk_done();
    logic [31:0] value;
    bit slverr;
    bit seen_walk = 0;
    int reads = 0;
    write_reg(RegIrqEnable, 32'h2, 0, "IRQ_ENABLE");
    model.irq_enable = 32'h2;
    devs[3].fall();
    model.drop_device(3);
    cycles(4);
    do begin
      env.reg_read(RegLinkState, value, slverr);
      if (value[HdrLinkWalkShift+3]) seen_walk = 1;
      if (value[3]) error("LINK_STATE.ACTIVE of device 3 still set after its link fell");
      reads++;
    end while ((value[HdrLinkWalkShift+3] || !seen_walk) && reads < 20000);
    if (!seen_walk) error("LINK_STATE.WALK of device 3 never seen set");
    model.free_ghosts(3);
    model.irq_status[HdrIrqWalkDone] = 1'b1;
    check_irq(1, "after the walk ended with WALK_DONE enabled");
    env.check_registers(0);
    write_reg(RegIrqStatus, 32'h2, 0, "IRQ_STATUS");
    model.irq_status[HdrIrqWalkDone] = 1'b0;
    check_irq(0, "after WALK_DONE was cleared");
    write_reg(RegIrqEnable, 32'h0, 0, "IRQ_ENABLE");
    model.irq_enable = '0;
    devs[3].rise();
    wait_credits(3);
    env.note("walk done");
  endtask

endclass
