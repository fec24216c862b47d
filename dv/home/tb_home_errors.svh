// register offsets and fields of the home
localparam logic [ApbAddrWidth-1:0] RegLinkState = 12'h010;
localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h030;
localparam logic [ApbAddrWidth-1:0] RegErrFirst = 12'h034;
localparam logic [ApbAddrWidth-1:0] RegErrAddrLo = 12'h038;
localparam logic [ApbAddrWidth-1:0] RegErrAddrHi = 12'h03c;
localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h040;
localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h044;

// helpers for the tests that provoke an error and read it back
virtual class tb_home_err_test extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  task reg_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] value);
    bit slverr;
    env.apb.read(tb_home_apb::HomeTarget, addr, value, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of home register %h", addr));
  endtask

  task reg_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] value);
    bit slverr;
    env.apb.write(tb_home_apb::HomeTarget, addr, value, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of home register %h", addr));
  endtask

  task clear_errors();
    reg_write(RegErrStatus, '1);
    reg_write(RegIrqStatus, '1);
  endtask

  // the error of a step, captured as first after ERR_STATUS was cleared
  task expect_error(string step, logic [31:0] status, int cause, int dev, addr_t addr);
    logic [31:0] seen_status, first, lo, hi, irq;
    env.wait_cycles(20);
    reg_read(RegErrStatus, seen_status);
    reg_read(RegErrFirst, first);
    reg_read(RegErrAddrLo, lo);
    reg_read(RegErrAddrHi, hi);
    reg_read(RegIrqStatus, irq);
    if (seen_status != status)
      fail($sformatf("%s: ERR_STATUS %h, expected %h", step, seen_status, status));
    if (first[3:0] != cause[3:0] || !first[31] || (cause != 5 && cause != 6 && first[9:8] != dev[1:0]))
      fail($sformatf("%s: ERR_FIRST %h, expected cause %0d device %0d", step, first, cause, dev));
    if ({hi[15:0], lo} != addr)
      fail($sformatf("%s: error address %h, expected %h", step, {hi[15:0], lo}, addr));
    if (!irq[0]) fail($sformatf("%s: IRQ_STATUS %h without ERROR", step, irq));
    clear_errors();
  endtask

  task expect_no_error(string step);
    logic [31:0] seen_status;
    reg_read(RegErrStatus, seen_status);
    if (seen_status != 0) fail($sformatf("%s: ERR_STATUS %h, expected none", step, seen_status));
  endtask
endclass

// memory read and write errors on device requests, evictions and host accesses
class tb_home_test_mem_errors extends tb_home_err_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.allowed_err_status = 32'h30;
  endfunction

  // the failed write has its response, which records the error
  task wait_write(line_t line);
    while (env.memory.write_faults.exists(line) || env.memory.line_open(line)) env.wait_cycles(1);
  endtask

  virtual task body();
    data_t data;
    bit err;
    reg_write(RegIrqEnable, 32'h1);
    for (int unsigned n = 0; n < scaled(4); n++) begin
      int a, b, c;
      line_t line;
      pick_devices(a, b, c);

      // a device read that memory fails gets GO_ERR, and the next read is served
      line = fresh_line(n % Slices);
      env.memory.read_faults[line] = n % 2 ? RespDecErr : RespSlvErr;
      env.links.read_failed[line] = 1;
      env.agent[a].allow_error(line);
      env.read_line(a, line, data, err);
      if (!err) fail($sformatf("device %0d read of line %h with a memory error succeeded", a, line));
      if (env.ctl.irq !== 1'b1) fail("irq_o low after a memory read error with ERROR enabled");
      expect_error("memory read error on RdShared", 32'h10, 5, 0, {line, 6'b0});
      env.fetch_line(a, line);

      // a RdOwn whose snoops took the sharers' copies and whose memory read then fails
      line = fresh_line(n % Slices);
      env.fetch_line(b, line);
      env.fetch_line(c, line);
      env.memory.read_faults[line] = RespSlvErr;
      env.links.read_failed[line] = 1;
      env.agent[a].allow_error(line);
      env.write_line(a, line, random_data(), '1, err);
      if (!err) fail($sformatf("device %0d write of line %h with a memory error succeeded", a, line));
      expect_error("memory read error on RdOwn", 32'h10, 5, 0, {line, 6'b0});
      expect_state(b, line, StI);
      expect_state(c, line, StI);
      env.fetch_line(b, line);

      // a host read that memory fails answers SLVERR with zero data
      line = fresh_line(n % Slices);
      env.memory.read_faults[line] = RespSlvErr;
      env.host.allow_error(line);
      env.host_read(line, data, err);
      if (!err) fail($sformatf("host read of line %h with a memory error succeeded", line));
      expect_error("memory read error on a host read", 32'h10, 5, 0, {line, 6'b0});
      host_check(line);

      // a DirtyEvict whose write fails loses its data, and still gets its WbAck
      line = fresh_line(n % Slices);
      env.dirty_line(a, line);
      env.memory.write_faults[line] = RespSlvErr;
      evict_line(a, line);
      wait_write(line);
      expect_error("memory write error on a DirtyEvict", 32'h20, 6, 0, {line, 6'b0});
      host_check(line);

      // a host write whose memory write fails is answered OKAY all the same
      line = fresh_line(n % Slices);
      env.memory.write_faults[line] = RespSlvErr;
      env.host_write(line, random_data(), random_strb(), err);
      if (err) fail($sformatf("host write of line %h answered SLVERR for a memory write error", line));
      wait_write(line);
      expect_error("memory write error on a host write", 32'h20, 6, 0, {line, 6'b0});
      host_check(line);
    end
    reg_write(RegIrqEnable, 32'h0);
  endtask
endclass

// each message that no state expects, from the scripted link in place of device 3
class tb_home_test_unexpected extends tb_home_err_test;
  localparam int Dev = RawDevice;

  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.raw_mode = 1;
    env.allowed_err_status = 32'h1 << Dev;
  endfunction

  // the home gives back every credit that the dropped messages used
  task expect_credits(string step);
    int unsigned waited = 0;
    while ((env.raw.req_credits != ReqCredits || env.raw.edat_credits != EdatCredits ||
            env.raw.srsp_credits != SrspCredits) && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited == 200)
      fail($sformatf("%s: credits REQ %0d EDAT %0d SRSP %0d after the drop", step,
                     env.raw.req_credits, env.raw.edat_credits, env.raw.srsp_credits));
  endtask

  task settle();
    while (!env.raw.idle_now()) env.wait_cycles(1);
    env.wait_cycles(10);
  endtask

  virtual task body();
    line_t line;
    snp_tag_t tag;
    logic [31:0] status = 32'h1 << Dev;
    env.raw.wait_credits(ReqCredits, SrspCredits);
    clear_errors();

    for (int unsigned n = 0; n < scaled(2); n++) begin
      // reserved opcodes
      env.raw.send_raw(3'd6, fresh_line(), 1);
      settle();
      expect_error("REQ opcode 6", status, 0, Dev, '0);
      expect_credits("REQ opcode 6");
      env.raw.send_raw(3'd7, fresh_line(), 2);
      settle();
      expect_error("REQ opcode 7", status, 0, Dev, '0);
      expect_credits("REQ opcode 7");

      // an EDAT beat alone, and one beside a CleanEvict and a RdShared, which are served
      env.raw.send_edat_only(3, random_data());
      settle();
      expect_error("EDAT without DirtyEvict", status, 1, Dev, '0);
      expect_credits("EDAT without DirtyEvict");
      line = fresh_line();
      env.raw.send_with_orphan(ReqRdShared, line, 4, random_data());
      settle();
      expect_error("EDAT beside a RdShared", status, 1, Dev, '0);
      if (!env.raw.holds(line)) fail("the RdShared beside an orphan EDAT beat was not served");
      env.raw.send_with_orphan(ReqCleanEvict, line, 5, random_data());
      settle();
      expect_error("EDAT beside a CleanEvict", status, 1, Dev, '0);
      env.raw.lines.delete(line);
      expect_credits("EDAT beside requests");

      // a DirtyEvict without its beat gets no WbAck
      line = fresh_line();
      env.raw.send_raw(3'(ReqDirtyEvict), line, 6);
      settle();
      env.wait_cycles(50);
      expect_error("DirtyEvict without EDAT", status, 2, Dev, {line, 6'b0});
      expect_credits("DirtyEvict without EDAT");
      foreach (env.raw.rsp_log[k])
      if (env.raw.rsp_log[k].op == RspWbAck && env.raw.rsp_log[k].tag == 6)
        fail("WbAck for a DirtyEvict without its data beat");
      env.raw.rsp_log.delete();

      // SRSP for a free transaction, and a second answer to one snoop
      tag = snp_tag_t'($urandom_range((1 << SnoopTagWidth) - 1));
      env.raw.send_srsp(SrspRspI, 1'b0, tag, '0);
      settle();
      expect_error("SRSP with no snoop", status, 3, Dev, '0);
      expect_credits("SRSP with no snoop");
      line = fresh_line();
      env.raw.send(ReqRdShared, line, 7);
      settle();
      env.raw.snp_log.delete();
      env.fetch_line(0, line);
      env.dirty_line(1, line);
      if (env.raw.snp_log.size() == 0) fail("no snoop reached the scripted link");
      else begin
        env.raw.send_srsp(SrspRspI, 1'b0, env.raw.snp_log[0].tag, '0);
        settle();
        expect_error("second SRSP to one snoop", status, 3, Dev, '0);
      end
      expect_credits("second SRSP");

      // requests from a holder, recorded and served
      line = fresh_line();
      env.raw.send(ReqRdShared, line, 8);
      settle();
      env.raw.send(ReqRdShared, line, 9);
      settle();
      expect_error("RdShared from a holder", status, 4, Dev, {line, 6'b0});
      env.raw.send(ReqRdOwn, line, 10);
      settle();
      expect_error("RdOwn from the exclusive holder", status, 4, Dev, {line, 6'b0});
      expect_credits("requests from a holder");
      env.fetch_line(0, line);
      host_check(line);
    end
  endtask
endclass

// the home's credits toward a device at zero while snoops to it wait, and later its RSP and FDAT
// credits at zero while its own requests wait; other traffic goes on meanwhile
class tb_home_test_credits_zero extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.raw_mode = 1;
  endfunction

  task others(int unsigned count, output longint done);
    fork
      begin
        for (int d = 0; d < 3; d++) begin
          automatic int dev = d;
          fork
            for (int k = 0; k < count; k++) begin
              line_t line = fresh_line();
              env.dirty_line(dev, line, $urandom_range(32, AxiIds - 1));
              host_check(line);
            end
          join_none
        end
        wait fork;
      end
    join
    done = env.model.now;
  endtask

  // the scripted link keeps its answers or credits for a long, bounded time, while the other
  // devices and the host work on lines that never need it; they must finish before the release
  task hold_and_run(string what, int unsigned hold);
    longint done;
    longint released;
    fork
      others(scaled(12), done);
      begin
        env.wait_cycles(hold);
        released = env.model.now;
        $display("credits_zero: %s, open at the release:", what);
        env.dump_state();
        env.raw.holding_snoops = 0;
        env.raw.hold_snp_credits = 0;
        env.raw.hold_rsp_credits = 0;
        env.raw.hold_fdat_credits = 0;
      end
    join
    $display("credits_zero: %s, other traffic done in cycle %0d, released in cycle %0d", what, done,
             released);
    if (done >= released)
      fail($sformatf("%s: traffic that needs nothing from device %0d ended only after its release",
                     what, RawDevice));
  endtask

  virtual task body();
    line_t held[$];
    int unsigned hold = scaled(6000);
    env.raw.wait_credits(ReqCredits);

    // the scripted link takes lines, then keeps its snoop answers and credits while the other
    // devices write those lines
    for (int k = 0; k < 16; k++) begin
      held.push_back(fresh_line());
      env.raw.send(ReqRdShared, held[k], k);
    end
    while (!env.raw.idle_now()) env.wait_cycles(1);
    env.raw.holding_snoops = 1;
    env.raw.hold_snp_credits = 1;
    fork
      begin
        foreach (held[k]) begin
          automatic int j = k;
          fork
            env.dirty_line(j % 3, held[j], j);
          join_none
        end
        wait fork;
      end
    join_none
    env.wait_cycles(200);
    if (env.raw.snp_given != 0)
      fail($sformatf("the home holds %0d SNP credits toward the scripted link with snoops waiting",
                     env.raw.snp_given));
    hold_and_run("SNP credits at zero", hold);
    wait fork;

    // RSP and FDAT credits held while the scripted link's own requests wait for their GO
    env.raw.hold_rsp_credits = 1;
    env.raw.hold_fdat_credits = 1;
    for (int k = 0; k < 16; k++) env.raw.send(ReqRdShared, fresh_line(), k);
    env.wait_cycles(200);
    if (env.raw.rsp_given != 0 || env.raw.fdat_given != 0)
      fail($sformatf("the home holds %0d RSP and %0d FDAT credits toward the scripted link with GOs waiting",
                     env.raw.rsp_given, env.raw.fdat_given));
    hold_and_run("RSP and FDAT credits at zero", hold);
    while (!env.raw.idle_now()) env.wait_cycles(1);
  endtask
endclass
