typedef struct {
  realtime when;
  line_t   line;
} own_line_seen_t;

typedef struct {
  realtime  when;
  snp_msg_t msg;
} own_snp_seen_t;

typedef struct {
  realtime when;
  srsp_msg_t msg;
  bit known;
  snp_op_e op;
  line_t line;
} own_srsp_seen_t;

// what a snoop injected by a test must be answered with
typedef struct {
  line_t line;
  srsp_op_e op;
  bit has_data;
  data_t data;
} own_snoop_expect_t;

typedef struct {
  logic [ApbDataWidth-1:0] status;
  logic [ApbDataWidth-1:0] count;
  realtime walk_seen;
  bit step_one_seen;
} own_flip_result_t;

virtual class chc_own_test extends chc_home_test;

  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegWindow = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegFlipCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegFlipStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegFlipCount = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegErrFirst = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrLo = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrHi = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegOwner = 12'h200;

  localparam logic [ApbDataWidth-1:0] FlipStart = 32'h8000_0000;
  localparam logic [ApbDataWidth-1:0] IrqFlipDone = 32'h1;
  localparam logic [ApbDataWidth-1:0] IrqError = 32'h2;
  localparam logic [ApbDataWidth-1:0] ErrProtocol = 32'h1;
  localparam logic [ApbDataWidth-1:0] ErrHbmRead = 32'h2;
  localparam logic [ApbDataWidth-1:0] ErrHbmWrite = 32'h4;
  localparam logic [ApbDataWidth-1:0] ErrRegionAck = 32'h8;
  localparam logic [ApbDataWidth-1:0] ErrReservedOp = 32'h100;
  localparam logic [ApbDataWidth-1:0] ErrUnexpRack = 32'h200;
  localparam logic [ApbDataWidth-1:0] ErrUnexpWback = 32'h400;
  localparam logic [ApbDataWidth-1:0] ErrUnexpData = 32'h800;
  localparam logic [ApbDataWidth-1:0] ErrUnexpGo = 32'h1000;
  localparam int CauseProtocol = 1;
  localparam int CauseHbmRead = 2;
  localparam int CauseHbmWrite = 3;
  localparam int CauseRegionAck = 4;

  // traffic at the ports of every instance, kept for the checks
  own_line_seen_t line_requests[Devices][$];
  own_line_seen_t hbm_reads[Devices][$];
  own_line_seen_t dirty_evictions[Devices][$];
  req_msg_t region_requests[Devices][$];
  own_snp_seen_t snoops_seen[Devices][$];
  own_srsp_seen_t responses[Devices][$];
  realtime irq_rise[Devices][$];
  own_snoop_expect_t expected_srsp[Devices][int];
  int unsigned srsp_checked;
  bit irq_last[Devices];
  realtime access_time[Devices];
  bit watching;

  function new(chc_bhome home, string name);
    super.new(home, name);
  endfunction

  // port monitor

  task watch();
    forever begin
      @(posedge home.vif[0].clk_i);
      for (int dev = 0; dev < Devices; dev++) sample_ports(dev);
    end
  endtask

  function void sample_ports(int dev);
    virtual chc_link_if vif = home.vif[dev];
    realtime now = $realtime;

    if (vif.apb_pslverr === 1'b1 && vif.apb_pready !== 1'b1)
      fail($sformatf("instance %0d drives PSLVERR without PREADY", dev));
    if (vif.rst_n !== 1'b1) begin
      if (vif.irq !== 1'b0) fail($sformatf("instance %0d irq_o not low in reset", dev));
      if (vif.apb_pready !== 1'b0) fail($sformatf("instance %0d PREADY high in reset", dev));
      irq_last[dev] = 0;
      return;
    end
    if (vif.irq === 1'b1 && !irq_last[dev]) irq_rise[dev].push_back(now);
    irq_last[dev] = vif.irq === 1'b1;

    if (home.hbm_vif.ar_valid[dev] === 1'b1 && home.hbm_vif.ar_ready[dev] === 1'b1)
      hbm_reads[dev].push_back('{now, home.hbm_vif.ar[dev].addr[AddrWidth-1:LineOffsetWidth]});
    if (vif.link_active !== 1'b1) return;

    if (vif.req_valid === 1'b1) begin
      case (vif.req_msg.op)
        ReqRdShared, ReqRdOwn: line_requests[dev].push_back('{now, vif.req_msg.addr});
        ReqDirtyEvict: dirty_evictions[dev].push_back('{now, vif.req_msg.addr});
        ReqRegionClaim, ReqRegionRelease: region_requests[dev].push_back(vif.req_msg);
        default: ;
      endcase
    end
    if (vif.snp_valid === 1'b1) snoops_seen[dev].push_back('{now, vif.snp_msg});
    if (vif.srsp_valid === 1'b1) take_response(dev, vif.srsp_msg, now);
  endfunction

  function void take_response(int dev, srsp_msg_t msg, realtime now);
    own_srsp_seen_t seen;
    int tag = int'(msg.tag);
    seen.when  = now;
    seen.msg   = msg;
    seen.known = home.link[dev].snoops.exists(tag);
    if (!seen.known) begin
      fail($sformatf("instance %0d answers home snoop tag %0d, which no snoop carries", dev, tag));
    end else begin
      seen.op   = home.link[dev].snoops[tag].op;
      seen.line = home.link[dev].snoops[tag].line;
    end
    responses[dev].push_back(seen);
    if (!expected_srsp[dev].exists(tag)) return;
    srsp_checked++;
    if (msg.op != expected_srsp[dev][tag].op || msg.has_data != expected_srsp[dev][tag].has_data)
      fail($sformatf(
           "instance %0d answers tag %0d (line %h) with %s, data flag %0d, expected %s, %0d",
           dev,
           tag,
           expected_srsp[dev][tag].line,
           msg.op.name(),
           msg.has_data,
           expected_srsp[dev][tag].op.name(),
           expected_srsp[dev][tag].has_data
           ));
    else if (msg.has_data && msg.data !== expected_srsp[dev][tag].data)
      fail($sformatf(
           "instance %0d answers tag %0d (line %h) with data %h, expected %h",
           dev,
           tag,
           expected_srsp[dev][tag].line,
           msg.data[63:0],
           expected_srsp[dev][tag].data[63:0]
           ));
    expected_srsp[dev].delete(tag);
  endfunction

  // register port, with byte strobes and one transfer at a time per instance

  task apb(int dev, bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] wdata,
           logic [3:0] strb, output logic [ApbDataWidth-1:0] rdata, output bit slverr,
           input bit from_reset = 0);
    virtual chc_link_if vif = home.vif[dev];
    int waits = 0;
    while (home.apb_busy[dev]) @(posedge vif.clk_i);
    home.apb_busy[dev] = 1;
    @(negedge vif.clk_i);
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = write;
    vif.apb_paddr = addr;
    vif.apb_pwdata = wdata;
    vif.apb_pstrb = strb;
    vif.apb_pprot = 3'($urandom);

    // a transfer from reset keeps its setup phase until the first cycle after the release
    if (from_reset) begin
      do @(posedge vif.clk_i); while (vif.rst_n !== 1'b1);
    end else begin
      @(posedge vif.clk_i);
    end
    if (vif.apb_pready === 1'b1) fail($sformatf("instance %0d PREADY high in a setup phase", dev));
    @(negedge vif.clk_i);
    vif.apb_penable = 1'b1;
    @(posedge vif.clk_i);
    while (vif.apb_pready !== 1'b1) begin
      if (waits++ == 0)
        fail($sformatf("instance %0d inserts a wait state at offset %h", dev, addr));
      @(posedge vif.clk_i);
    end
    rdata = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    access_time[dev] = $realtime;
    if (slverr && rdata !== '0)
      fail($sformatf("instance %0d refused offset %h with read data %h", dev, addr, rdata));
    @(negedge vif.clk_i);
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    home.apb_busy[dev] = 0;
  endtask

  task reg_read(int dev, logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    bit slverr;
    apb(dev, 1'b0, addr, $urandom, 4'h0, data, slverr);
    if (slverr) fail($sformatf("instance %0d read of offset %h answered PSLVERR", dev, addr));
  endtask

  task reg_write(int dev, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
                 logic [3:0] strb = 4'hf);
    logic [ApbDataWidth-1:0] unused;
    bit slverr;
    apb(dev, 1'b1, addr, data, strb, unused, slverr);
    if (slverr)
      fail($sformatf("instance %0d write of %h to offset %h answered PSLVERR", dev, data, addr));
  endtask

  task expect_reg(int dev, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] expected,
                  string what);
    logic [ApbDataWidth-1:0] data;
    reg_read(dev, addr, data);
    if (data !== expected)
      fail($sformatf(
           "instance %0d %s: offset %h reads %h, expected %h", dev, what, addr, data, expected));
  endtask

  task expect_refused(int dev, bit write, logic [ApbAddrWidth-1:0] addr,
                      logic [ApbDataWidth-1:0] wdata, logic [3:0] strb, string what);
    logic [ApbDataWidth-1:0] data;
    bit slverr;
    apb(dev, write, addr, wdata, strb, data, slverr);
    if (!slverr)
      fail($sformatf(
           "instance %0d %s: %s of offset %h not refused", dev, what, write ? "write" : "read", addr
           ));
  endtask

  task read_owner(int dev, region_t region, output owner_t owner);
    logic [ApbDataWidth-1:0] data;
    reg_read(dev, RegOwner + 12'(4 * (region >> 3)), data);
    owner = data[4*(region%8)+:3];
    for (int j = 0; j < 8; j++)
      if (data[4*j+3])
        fail($sformatf("instance %0d owner word %0d has bit %0d set", dev, region >> 3, 4 * j + 3));
  endtask

  task expect_owner(int dev, region_t region, owner_t expected, string what);
    owner_t owner;
    read_owner(dev, region, owner);
    if (owner !== expected)
      fail($sformatf(
           "instance %0d %s: region %0d reads owner %0d, expected %0d",
           dev,
           what,
           region,
           owner,
           expected
           ));
  endtask

  // a slower home for a while, then the configured one again

  int unsigned saved_latency;
  int unsigned saved_round_trip;

  function void slow_home(int unsigned cycles);
    saved_latency = home.cfg.latency;
    saved_round_trip = home.cfg.round_trip;
    home.set_latency(cycles);
  endfunction

  function void restore_home();
    home.cfg.latency = saved_latency;
    home.cfg.round_trip = saved_round_trip;
  endfunction

  // flips

  function addr_t region_base(region_t region);
    return {home.cfg.hbm_base, region, 21'h0};
  endfunction

  function addr_t region_addr(region_t region, int index);
    return region_base(region) + addr_t'(index) * 64;
  endfunction

  task start_flip(int dev, region_t region, owner_t owner);
    reg_write(dev, RegFlipCtrl, FlipStart | (32'(owner) << 16) | 32'(region));
  endtask

  // polls a started flip to its end and updates the model when the owner changes
  task finish_flip(int dev, region_t region, owner_t old_owner, owner_t owner, bit refusal_expected,
                   output own_flip_result_t result);
    logic [ApbDataWidth-1:0] status;
    int last_step = 0;
    int polls = 0;
    int requests_before = region_requests[dev].size();
    owner_t self = owner_of_instance(inst_id_t'(dev));
    int messages;
    result = '{default: 0};
    result.walk_seen = -1;

    // the start cleared the result of the last flip
    reg_read(dev, RegFlipCount, result.count);
    if (result.count !== '0)
      fail($sformatf("instance %0d FLIP_COUNT %h right after a start", dev, result.count));
    do begin
      bit slverr;
      realtime seen;
      apb(dev, 1'b0, RegFlipStatus, '0, 4'h0, status, slverr);
      seen = $realtime;
      if (slverr) fail($sformatf("instance %0d FLIP_STATUS read refused", dev));
      polls++;
      if (status[0]) begin
        int step = int'(status[6:4]);
        if (status[2:1] != 2'b00)
          fail($sformatf("instance %0d flip running with DONE or ERROR set (status %h)", dev, status
               ));
        if (step < 1 || step > 5 || step < last_step)
          fail($sformatf("instance %0d flip step %0d after step %0d", dev, step, last_step));
        if (step == 1) result.step_one_seen = 1;
        if (step >= 3 && result.walk_seen < 0) result.walk_seen = seen;
        last_step = step;
      end
    end while (status[0] && polls < 20000);
    result.status = status;
    if (status[0]) begin
      fail($sformatf("instance %0d flip of region %0d never ended", dev, region));
      return;
    end
    if (status[6:4] != 3'd0) fail($sformatf("instance %0d idle with step %0d", dev, status[6:4]));
    reg_read(dev, RegFlipCount, result.count);

    if (refusal_expected && status[2:1] != 2'b10)
      fail($sformatf(
           "instance %0d flip of region %0d ended with status %h, expected a refusal",
           dev,
           region,
           status
           ));
    else if (!refusal_expected && status[2:1] != 2'b01)
      fail($sformatf("instance %0d flip of region %0d ended with status %h", dev, region, status));
    if (status[2:1] == 2'b01) home.instance_owner_changed(dev, region, owner);
    expect_owner(dev, region, status[2:1] == 2'b01 ? owner : old_owner, "after a flip");

    // one region message when the region enters or leaves the instance
    messages = region_requests[dev].size() - requests_before;
    if ((old_owner == self) != (owner == self)) begin
      req_op_e op = owner == self ? ReqRegionClaim : ReqRegionRelease;
      if (messages != 1 || region_requests[dev][$].op != op ||
          region_requests[dev][$].addr != line_t'(region) || region_requests[dev][$].tag != '0)
        fail($sformatf(
             "instance %0d flip of region %0d sent %0d region messages, expected one %s",
             dev,
             region,
             messages,
             op.name()
             ));
    end else if (messages != 0) begin
      fail($sformatf(
           "instance %0d flip of region %0d from %0d to %0d sent %0d region messages",
           dev,
           region,
           old_owner,
           owner,
           messages
           ));
    end
  endtask

  task flip(int dev, region_t region, owner_t owner, bit refusal_expected,
            output own_flip_result_t result);
    owner_t old_owner;
    read_owner(dev, region, old_owner);
    start_flip(dev, region, owner);
    finish_flip(dev, region, old_owner, owner, refusal_expected, result);
  endtask

  // no line request of the region between the end of the drain and the end of the flip
  function void check_quiet_region(int dev, region_t region, realtime from, realtime to,
                                   string what);
    if (from < 0) begin
      fail($sformatf("%s: the walk step was never seen", what));
      return;
    end
    for (int i = 0; i < line_requests[dev].size(); i++) begin
      own_line_seen_t seen = line_requests[dev][i];
      if (seen.when > from && seen.when < to && mem_line_region(seen.line) == region)
        fail($sformatf(
             "%s: instance %0d requests line %h after the drain of its flip", what, dev, seen.line
             ));
    end
    for (int i = 0; i < hbm_reads[dev].size(); i++) begin
      own_line_seen_t seen = hbm_reads[dev][i];
      if (seen.when > from && seen.when < to && mem_line_region(seen.line) == region)
        fail($sformatf(
             "%s: instance %0d reads line %h from hbm after the drain of its flip",
             what,
             dev,
             seen.line
             ));
    end
  endfunction

  function int mem_line_region(line_t line);
    return line_in_window(line, home.cfg.hbm_base) ? int'(line_region(line)) : -1;
  endfunction

  // the first irq_o rise after a time
  function realtime irq_rise_after(int dev, realtime from);
    for (int i = 0; i < irq_rise[dev].size(); i++)
    if (irq_rise[dev][i] > from) return irq_rise[dev][i];
    return -1;
  endfunction

  // snoops sent by the test itself, answered to a placeholder transaction of the home

  task inject_snoop(int dev, snp_op_e op, line_t line, srsp_op_e rsp, bit has_data, data_t data);
    chc_home_txn txn = new(TxHostEvict, HostAgent, line);
    int tag = -1;
    home.snoop(dev, op, txn);
    foreach (home.link[dev].snoops[t]) if (home.link[dev].snoops[t].txn == txn) tag = t;
    if (tag < 0) begin
      fail("injected snoop has no tag");
      return;
    end
    expected_srsp[dev][tag] = '{line, rsp, has_data, data};
  endtask

  task wait_snoops(int dev, int limit = 5000);
    int waited = 0;
    while ((expected_srsp[dev].num() != 0 || home.link[dev].snoops.num() != 0) &&
           waited < limit) begin
      home.wait_cycles(1);
      waited++;
    end
    if (expected_srsp[dev].num() != 0)
      fail($sformatf("instance %0d left %0d snoops unanswered", dev, expected_srsp[dev].num()));
  endtask

  // snoops to one line are answered in the order in which they arrived
  function void check_snoop_order(int dev);
    int arrived [line_t][$];
    int answered[line_t][$];
    for (int i = 0; i < snoops_seen[dev].size(); i++)
    if (snoops_seen[dev][i].msg.op != 2'd3)
      arrived[snoops_seen[dev][i].msg.addr].push_back(int'(snoops_seen[dev][i].msg.tag));
    for (int i = 0; i < responses[dev].size(); i++)
    if (responses[dev][i].known)
      answered[responses[dev][i].line].push_back(int'(responses[dev][i].msg.tag));
    foreach (arrived[line]) begin
      if (!answered.exists(line) || answered[line].size() != arrived[line].size()) begin
        fail($sformatf(
             "instance %0d: %0d snoops to line %h but %0d responses",
             dev,
             arrived[line].size(),
             line,
             answered.exists(
                 line
             ) ? answered[line].size() : 0
             ));
        continue;
      end
      for (int k = 0; k < arrived[line].size(); k++)
      if (arrived[line][k] != answered[line][k])
        fail($sformatf(
             "instance %0d: snoops to line %h answered out of order (tag %0d before %0d)",
             dev,
             line,
             answered[line][k],
             arrived[line][k]
             ));
    end
  endfunction

  task start_watch();
    if (watching) return;
    watching = 1;
    fork
      watch();
    join_none
  endtask

  task cluster_read_expect(int inst, addr_t addr, data_t expected, string what);
    data_t data;
    cluster_read(inst, addr, data);
    if (data !== expected)
      fail($sformatf(
           "%s: instance %0d read of %h returned %h, expected %h",
           what,
           inst,
           addr,
           data[63:0],
           expected[63:0]
           ));
  endtask

endclass

// every register of the map: reset values, access types, refusals, errors and the interrupt
class chc_test_own_regs extends chc_own_test;

  function new(chc_bhome home);
    super.new(home, "own_regs");
  endfunction

  task check_reset_values(int dev, string what);
    expect_reg(dev, RegId, 32'h4348_4344, what);
    expect_reg(dev, RegVersion, 32'h0001_0000, what);
    expect_reg(dev, RegConfig, (32'(`CHC_SETS) << 16) | 32'(dev), what);
    expect_reg(dev, RegWindow, 32'(home.cfg.hbm_base), what);
    foreach (zero_regs[i]) expect_reg(dev, zero_regs[i], '0, what);
    for (int n = 0; n < Regions / 8; n++) expect_reg(dev, RegOwner + 12'(4 * n), '0, what);
    if (home.vif[dev].irq !== 1'b0) fail($sformatf("instance %0d %s: irq_o high", dev, what));
  endtask

  logic [ApbAddrWidth-1:0] zero_regs[$] = '{
      RegFlipCtrl,
      RegFlipStatus,
      RegFlipCount,
      RegIrqStatus,
      RegIrqEnable,
      RegErrStatus,
      RegErrFirst,
      RegErrAddrLo,
      RegErrAddrHi
  };

  // irq_o at the falling edge after a transfer, and one cycle later
  task expect_irq(int dev, bit now, bit next, string what);
    if (home.vif[dev].irq !== now)
      fail($sformatf(
           "instance %0d %s: irq_o is %b right after the write", dev, what, home.vif[dev].irq));
    home.wait_cycles(1);
    @(negedge home.vif[dev].clk_i);
    if (home.vif[dev].irq !== next)
      fail($sformatf(
           "instance %0d %s: irq_o is %b a cycle after the write", dev, what, home.vif[dev].irq));
  endtask

  task settle();
    home.wait_cycles(int'(home.cfg.latency_out()) + 24);
  endtask

  task inject_rsp(int dev, rsp_op_e op);
    rsp_msg_t msg;
    msg.op = op;
    msg.grant = GrantS;
    msg.err = 1'b0;
    msg.tag = 6'($urandom);
    void'(home.link[dev].queue_rsp(msg, '0, 1'b0, home.cycle()));
  endtask

  task check_errors(int dev, logic [ApbDataWidth-1:0] status, int cause, addr_t addr, string what);
    expect_reg(dev, RegErrStatus, status, what);
    expect_reg(dev, RegErrFirst, 32'(cause), what);
    expect_reg(dev, RegErrAddrLo, addr[31:0], what);
    expect_reg(dev, RegErrAddrHi, 32'(addr[47:32]), what);
  endtask

  // an error recorded in the cycle of the write that clears it stays set. The error is moved
  // across the write one cycle at a time, and irq_o tells in which cycle it was recorded. The
  // monitor sees a registered output one edge after it changes, hence the period taken off.
  task clear_meets_error(int dev);
    int hits = 0;
    realtime period;
    @(posedge home.vif[dev].clk_i);
    period = $realtime;
    @(posedge home.vif[dev].clk_i);
    period = $realtime - period;
    reg_write(dev, RegIrqEnable, IrqError);
    for (int delay = 0; delay < int'(home.cfg.latency_out()) + 8; delay++) begin
      realtime started;
      realtime recorded;
      realtime cleared;
      logic [ApbDataWidth-1:0] status;
      inject_rsp(dev, rsp_op_e'(3'd4));
      settle();
      reg_write(dev, RegIrqStatus, IrqError);
      started = $realtime;
      inject_rsp(dev, rsp_op_e'(3'd5));
      home.wait_cycles(delay);
      reg_write(dev, RegErrStatus, 32'h0000_1F0F);
      cleared = access_time[dev];
      settle();
      recorded = irq_rise_after(dev, started) - period;
      reg_read(dev, RegErrStatus, status);
      $display("%s: error %0d cycles after the clear, ERR_STATUS %h", name,
               int'((recorded - cleared) / period), status);
      if (recorded < 0) begin
        fail("a reserved RSP opcode raised no interrupt");
      end else if (recorded >= cleared && status !== (ErrProtocol | ErrReservedOp)) begin
        fail($sformatf(
             "error recorded %0s the clearing write, ERR_STATUS %h",
             recorded == cleared ? "in the cycle of" : "after",
             status
             ));
      end else if (recorded < cleared && status !== '0) begin
        fail($sformatf("error recorded before the clearing write, ERR_STATUS %h", status));
      end
      if (recorded == cleared) begin
        hits++;
        expect_reg(dev, RegErrFirst, CauseProtocol, "error in the cycle of a clear");
      end
      reg_write(dev, RegErrStatus, '1);
    end
    if (hits == 0) fail("no error was recorded in the cycle of a clearing write");
    reg_write(dev, RegIrqStatus, '1);
    reg_write(dev, RegIrqEnable, '0);
  endtask

  task body();
    int dev = $urandom_range(Devices - 1);
    int other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    owner_t code = owner_of_instance(inst_id_t'(dev));
    owner_t other_code = owner_of_instance(inst_id_t'(other));
    region_t claimed = region_t'(300 + $urandom_range(200));
    region_t counted = claimed + 10'd1;
    region_t spare = claimed + 10'd2;
    region_t after_reset = claimed + 10'd3;
    region_t idle_region = region_t'($urandom_range(100, 250));
    logic [ApbAddrWidth-1:0] holes[$] = '{
        12'h01C,
        12'h028,
        12'h02C,
        12'h040,
        12'h0FC,
        12'h100,
        12'h1FC,
        12'h400,
        12'h410,
        12'h424,
        12'h430,
        12'h810,
        12'hFFC
    };
    logic [ApbAddrWidth-1:0] read_only[$] = '{
        RegId,
        RegVersion,
        RegConfig,
        RegWindow,
        RegFlipStatus,
        RegFlipCount,
        RegErrFirst,
        RegErrAddrLo,
        RegErrAddrHi,
        RegOwner,
        RegOwner + 12'h1FC
    };
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] ctrl;
    int responses_before;
    data_t data;
    bit slverr;

    $display("%s: instance %0d, other instance %0d, regions %0d to %0d", name, dev, other, claimed,
             after_reset);
    start_watch();
    for (int inst = 0; inst < Devices; inst++) check_reset_values(inst, "reset value");

    // address decoding
    expect_reg(dev, 12'h003, 32'h4348_4344, "low address bits");
    expect_reg(dev, 12'h00E, 32'(home.cfg.hbm_base), "low address bits");
    for (int i = 0; i < 4; i++) begin
      holes.push_back(12'($urandom_range(12'h040, 12'h1FC)) & 12'hFFC);
      holes.push_back(12'($urandom_range(12'h400, 12'hFFC)) & 12'hFFC);
    end
    foreach (holes[i]) begin
      expect_refused(dev, 1'b0, holes[i], '0, 4'h0, "unmapped offset");
      expect_refused(dev, 1'b1, holes[i], '1, 4'hf, "unmapped offset");
    end
    foreach (zero_regs[i]) expect_reg(dev, zero_regs[i], '0, "after refused writes");

    // read-only registers ignore writes
    foreach (read_only[i]) reg_write(dev, read_only[i], '1);
    check_reset_values(dev, "after writes to read-only registers");

    // FLIP_CTRL fields and byte strobes
    reg_write(dev, RegFlipCtrl, 32'h7FFF_FFFF);
    expect_reg(dev, RegFlipCtrl, 32'h0007_03FF, "FLIP_CTRL fields");
    reg_write(dev, RegFlipCtrl, 32'h0);
    expect_reg(dev, RegFlipCtrl, 32'h0, "FLIP_CTRL cleared");
    reg_write(dev, RegFlipCtrl, 32'hFFFF_FFAB, 4'b0001);
    expect_reg(dev, RegFlipCtrl, 32'h0000_00AB, "FLIP_CTRL byte 0");
    reg_write(dev, RegFlipCtrl, 32'h8005_0302, 4'b0110);
    expect_reg(dev, RegFlipCtrl, 32'h0005_03AB, "FLIP_CTRL bytes 1 and 2");
    expect_reg(dev, RegFlipStatus, 32'h0, "START without byte 3");
    reg_write(dev, RegFlipCtrl, 32'h0002_0000, 4'b0100);
    expect_reg(dev, RegFlipCtrl, 32'h0002_03AB, "FLIP_CTRL owner 2 without START");

    // refused starts change nothing
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart, 4'b1000, "start with owner 2 held");
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart | 32'h0001_0000 | 32'(idle_region), 4'hf,
                   "start with owner 1");
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart | 32'h0003_0000 | 32'(idle_region), 4'hf,
                   "start with owner 3");
    expect_reg(dev, RegFlipCtrl, 32'h0002_03AB, "FLIP_CTRL after refused starts");
    expect_reg(dev, RegFlipStatus, 32'h0, "no flip after refused starts");
    expect_reg(dev, RegIrqStatus, 32'h0, "no flip after refused starts");

    // a start by byte 3 alone takes the fields already held
    reg_write(dev, RegFlipCtrl, 32'(idle_region), 4'b0111);
    reg_write(dev, RegFlipCtrl, 32'h80FF_FFFF, 4'b1000);
    expect_reg(dev, RegFlipCtrl, 32'(idle_region), "FLIP_CTRL during a flip");
    expect_refused(dev, 1'b1, RegFlipCtrl, FlipStart | (32'(code) << 16) | 32'(claimed), 4'hf,
                   "start while busy");
    expect_reg(dev, RegFlipCtrl, 32'(idle_region), "FLIP_CTRL after a start while busy");
    reg_write(dev, RegFlipCtrl, (32'(code) << 16) | 32'(spare));
    expect_reg(dev, RegFlipCtrl, (32'(code) << 16) | 32'(spare), "FLIP_CTRL written while busy");
    finish_flip(dev, idle_region, OwnerHome, OwnerHome, 1'b0, result);
    if (result.count !== '0) fail($sformatf("flip of an idle region counted %h", result.count));
    expect_owner(dev, spare, OwnerHome, "region written to FLIP_CTRL during a flip");
    expect_reg(dev, RegIrqStatus, IrqFlipDone, "IRQ_STATUS after a flip");
    if (home.vif[dev].irq !== 1'b0) fail("irq_o high with IRQ_ENABLE clear");

    // IRQ_ENABLE and the write-one-to-clear status
    reg_write(dev, RegIrqEnable, 32'hFFFF_FFFF, 4'b1110);
    expect_reg(dev, RegIrqEnable, 32'h0, "IRQ_ENABLE without byte 0");
    reg_write(dev, RegIrqEnable, 32'hFFFF_FFFE);
    expect_reg(dev, RegIrqEnable, IrqError, "IRQ_ENABLE reserved bits");
    expect_irq(dev, 1'b0, 1'b0, "ERROR enabled, FLIP_DONE pending");
    reg_write(dev, RegIrqEnable, IrqFlipDone);
    expect_irq(dev, 1'b0, 1'b1, "FLIP_DONE enabled");
    reg_write(dev, RegIrqStatus, 32'h0);
    reg_write(dev, RegIrqStatus, 32'hFFFF_FFFF, 4'b1110);
    reg_write(dev, RegIrqStatus, IrqError);
    expect_reg(dev, RegIrqStatus, IrqFlipDone, "IRQ_STATUS after writes that clear nothing");
    if (home.vif[dev].irq !== 1'b1) fail("irq_o fell without a clear");
    reg_write(dev, RegIrqStatus, IrqFlipDone);
    expect_irq(dev, 1'b0, 1'b0, "FLIP_DONE cleared");
    expect_reg(dev, RegIrqStatus, 32'h0, "IRQ_STATUS cleared");
    reg_write(dev, RegIrqEnable, IrqError);
    expect_irq(dev, 1'b0, 1'b0, "ERROR enabled, nothing pending");

    // protocol errors, the first error and the detail bits
    inject_rsp(dev, rsp_op_e'(3'd5));
    settle();
    check_errors(dev, ErrProtocol | ErrReservedOp, CauseProtocol, '0, "reserved RSP opcode");
    expect_reg(dev, RegIrqStatus, IrqError, "reserved RSP opcode");
    if (home.vif[dev].irq !== 1'b1) fail("irq_o low with ERROR pending and enabled");
    reg_write(dev, RegIrqStatus, IrqError);
    expect_irq(dev, 1'b0, 1'b0, "ERROR cleared");

    begin
      snp_msg_t msg;
      responses_before = responses[dev].size();
      msg.op = snp_op_e'(2'd3);
      msg.addr = line_of(host_line(8192));
      msg.tag = home.link[dev].alloc_tag();
      home.link[dev].queue_snp(msg, home.cycle());
    end
    settle();
    if (responses[dev].size() != responses_before) fail("reserved SNP opcode was answered");
    if (home.link[dev].snp_credits != int'(home.cfg.snp_credits))
      fail($sformatf(
           "home holds %0d SNP credits after a reserved snoop, expected %0d",
           home.link[dev].snp_credits,
           home.cfg.snp_credits
           ));
    expect_reg(dev, RegIrqStatus, IrqError, "error whose status bit is already set");
    check_errors(dev, ErrProtocol | ErrReservedOp, CauseProtocol, '0, "reserved SNP opcode");
    reg_write(dev, RegIrqStatus, IrqError);

    reg_write(dev, RegErrStatus, 32'h0000_1F00);
    expect_reg(dev, RegErrStatus, ErrProtocol, "detail bits cleared");
    inject_rsp(dev, RspRegionAck);
    settle();
    check_errors(dev, ErrProtocol | ErrUnexpRack, CauseProtocol, '0, "RegionAck without a flip");
    begin
      dat_msg_t beat;
      beat.tag  = 6'($urandom);
      beat.data = random_data();
      home.link[dev].queue_fdat(beat, home.cycle(), home.cycle());
    end
    settle();
    check_errors(dev, ErrProtocol | ErrUnexpRack | ErrUnexpData, CauseProtocol, '0,
                 "fill data for a free tracker");
    home.stray_rsp[dev] = 1;
    inject_rsp(dev, RspGo);
    settle();
    check_errors(dev, ErrProtocol | ErrUnexpRack | ErrUnexpData | ErrUnexpGo, CauseProtocol, '0,
                 "GO for a free tracker");
    inject_rsp(dev, RspWbAck);
    settle();
    home.stray_rsp[dev] = 0;
    check_errors(dev, ErrProtocol | ErrUnexpRack | ErrUnexpData | ErrUnexpGo | ErrUnexpWback,
                 CauseProtocol, '0, "WbAck for a free entry");
    reg_write(dev, RegErrStatus, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(dev, RegErrStatus, ErrUnexpRack | ErrUnexpData | ErrUnexpGo | ErrUnexpWback,
               "ERR_STATUS byte 0 cleared");
    reg_write(dev, RegErrStatus, 32'hFFFF_FFFF, 4'b0010);
    check_errors(dev, '0, CauseProtocol, '0, "ERR_STATUS cleared");
    reg_write(dev, RegIrqStatus, IrqError);
    reg_write(dev, RegIrqEnable, '0);

    // the instance still works after the dropped messages
    for (int i = 0; i < 8; i++)
      cluster_read_expect(dev, host_line(8200 + i), home.mem_peek(line_of(host_line(8200 + i))),
                          "read after dropped messages");

    // lines written back and invalidated by a flip that keeps the owner
    for (int i = 0; i < 5; i++) begin
      addr_t addr = region_addr(counted, i * 3);
      if (i < 2) cluster_write(dev, addr, random_data(), random_strb());
      else cluster_read(dev, addr, data);
    end
    flip(dev, counted, OwnerHome, 1'b0, result);
    if (result.count !== 32'h0003_0002)
      fail($sformatf("FLIP_COUNT %h after a flip of 2 dirty and 3 clean lines", result.count));
    reg_write(dev, RegIrqStatus, IrqFlipDone);

    // a claim, a view update elsewhere and a refused claim
    flip(dev, claimed, code, 1'b0, result);
    if (home.owner_of_region(claimed) != dev) fail("home did not record the claim");
    expect_owner(other, claimed, OwnerHome, "other instance before its flip");
    flip(other, claimed, code, 1'b0, result);
    reg_write(other, RegIrqStatus, '1);
    flip(other, claimed, other_code, 1'b1, result);
    if (home.owner_of_region(claimed) != dev) fail("a refused claim changed the home's owner");
    check_errors(other, ErrRegionAck, CauseRegionAck, region_base(claimed), "refused claim");
    expect_reg(other, RegIrqStatus, IrqFlipDone | IrqError, "refused claim");
    for (int n = 0; n < Regions / 8; n++) begin
      logic [ApbDataWidth-1:0] word = '0;
      if (n == claimed / 8) word[4*(claimed%8)+:3] = code;
      expect_reg(other, RegOwner + 12'(4 * n), word, "owner table after a refused claim");
    end
    if (home.vif[other].irq !== 1'b0) fail("irq_o high with IRQ_ENABLE clear");
    reg_write(other, RegIrqEnable, IrqFlipDone | IrqError);
    expect_irq(other, 1'b0, 1'b1, "both causes enabled");
    reg_write(other, RegIrqStatus, IrqFlipDone);
    expect_irq(other, 1'b1, 1'b1, "ERROR still pending");
    reg_write(other, RegIrqStatus, IrqError);
    expect_irq(other, 1'b0, 1'b0, "both causes cleared");

    // a later error is not first until ERR_STATUS[3:0] is clear
    inject_rsp(other, rsp_op_e'(3'd6));
    settle();
    check_errors(other, ErrRegionAck | ErrProtocol | ErrReservedOp, CauseRegionAck, region_base(
                 claimed), "protocol error after a refused claim");
    reg_write(other, RegErrStatus, 32'h0000_000F);
    inject_rsp(other, rsp_op_e'(3'd7));
    settle();
    check_errors(other, ErrProtocol | ErrReservedOp, CauseProtocol, '0,
                 "protocol error after a clear");
    reg_write(other, RegErrStatus, '1);
    reg_write(other, RegIrqStatus, '1);
    expect_irq(other, 1'b0, 1'b0, "all cleared");
    reg_write(other, RegIrqEnable, '0);

    // a start after a refused flip shows neither DONE nor ERROR while it runs
    flip(other, claimed, OwnerHome, 1'b0, result);

    clear_meets_error(dev);

    // an instance reset returns every register to its reset value
    reg_write(dev, RegIrqEnable, '1);
    reg_write(dev, RegFlipCtrl, (32'(code) << 16) | 32'(spare));
    inject_rsp(dev, rsp_op_e'(3'd4));
    settle();
    if (home.vif[dev].irq !== 1'b1) fail("irq_o low before the reset");
    home.reset_instance(dev, 8);
    check_reset_values(dev, "after an instance reset");
    if (home.owner_of_region(claimed) != NoOwner) fail("home kept the region of a reset instance");

    // a flip started in the first cycle after a reset waits for the init walk
    fork
      home.reset_instance(dev, 8);
      begin
        logic [ApbDataWidth-1:0] unused;
        while (home.vif[dev].rst_n !== 1'b0) @(posedge home.vif[dev].clk_i);
        apb(dev, 1'b1, RegFlipCtrl, FlipStart | (32'(code) << 16) | 32'(after_reset), 4'hf, unused,
            slverr, 1'b1);
        if (slverr) fail("flip start in the first cycle after reset refused");
      end
    join
    finish_flip(dev, after_reset, OwnerHome, code, 1'b0, result);
    if (!result.step_one_seen) fail("the flip after reset never waited for the init walk");
    if (home.owner_of_region(after_reset) != dev) fail("claim after reset not recorded");
    cluster_read_expect(dev, region_addr(after_reset, 7), home.mem_peek(
                        line_of(region_addr(after_reset, 7))), "owner read after the claim");
    wait_quiet();
    home.print_stats();
  endtask

endclass

// snoop responses that meet at the link, and snoops answered without a lookup
class chc_test_own_snoops extends chc_own_test;

  function new(chc_bhome home);
    super.new(home, "own_snoops");
  endfunction

  // responses from responses[dev][first] on answer snoops of one kind to lines held as given
  function void check_host_round(int dev, int first, snp_op_e op, bit dirty[line_t],
                                 data_t values[line_t]);
    int count = 0;
    for (int i = first; i < responses[dev].size(); i++) begin
      own_srsp_seen_t seen = responses[dev][i];
      srsp_op_e expected;
      bit with_data;
      if (!seen.known || !dirty.exists(seen.line)) continue;
      count++;
      with_data = dirty[seen.line] && op != SnpInv;
      case (op)
        SnpData:  expected = SrspRspS;
        SnpProbe: expected = SrspRspV;
        default:  expected = SrspRspI;
      endcase
      if (seen.op != op || seen.msg.op != expected || seen.msg.has_data != with_data)
        fail($sformatf(
             "%s of line %h answered %s with data flag %0d, expected %s and %0d",
             seen.op.name(),
             seen.line,
             seen.msg.op.name(),
             seen.msg.has_data,
             expected.name(),
             with_data
             ));
      else if (with_data && seen.msg.data !== values[seen.line])
        fail($sformatf(
             "%s of line %h answered with %h, expected %h",
             seen.op.name(),
             seen.line,
             seen.msg.data[63:0],
             values[seen.line][63:0]
             ));
    end
    if (count != dirty.num())
      fail($sformatf("%0d responses to %s of %0d lines", count, op.name(), dirty.num()));
  endfunction

  task body();
    int dev = $urandom_range(Devices - 1);
    int other = (dev + 1 + $urandom_range(Devices - 2)) % Devices;
    owner_t code = owner_of_instance(inst_id_t'(dev));
    region_t local_region = region_t'(600 + $urandom_range(100));
    region_t foreign_region = local_region + 10'd1;
    addr_t lines[$];
    bit dirty[line_t];
    data_t values[line_t];
    addr_t local_lines[$];
    data_t local_values[$];
    own_flip_result_t result;
    int first;
    data_t data;

    $display("%s: instance %0d, local region %0d, region %0d owned by instance %0d", name, dev,
             local_region, foreign_region, other);
    start_watch();

    // lines in every bank, two of three dirty
    for (int k = 0; k < 16; k++) begin
      addr_t addr = host_line(12000 + k * 9);
      line_t line = line_of(addr);
      lines.push_back(addr);
      dirty[line] = k % 3 != 2;
      if (dirty[line]) begin
        values[line] = random_data();
        cluster_write(dev, addr, values[line], '1);
      end else begin
        values[line] = home.mem_peek(line);
        cluster_read_expect(dev, addr, values[line], "clean line");
      end
    end
    wait_quiet();

    // probes of every line at once, two of them twice
    for (int round = 0; round < 3; round++) begin
      foreach (lines[k]) begin
        line_t line = line_of(lines[k]);
        inject_snoop(dev, SnpProbe, line, SrspRspV, dirty[line], values[line]);
        if (k == round || k == round + 7)
          inject_snoop(dev, SnpProbe, line, SrspRspV, dirty[line], values[line]);
      end
      wait_snoops(dev);
    end

    // host reads and then host writes of every line at once
    first = responses[dev].size();
    fork
      begin
        foreach (lines[k]) begin
          automatic addr_t addr = lines[k];
          automatic data_t expected = values[line_of(addr)];
          fork
            host_check_read(addr, 1'b0, expected, "host read of a line held by an instance");
          join_none
        end
        wait fork;
      end
    join
    wait_quiet();
    check_host_round(dev, first, SnpData, dirty, values);
    first = responses[dev].size();
    fork
      begin
        foreach (lines[k]) begin
          automatic addr_t addr = lines[k];
          automatic data_t value = random_data();
          values[line_of(addr)] = value;
          fork
            home.host_write(addr, value, '1);
          join_none
        end
        wait fork;
      end
    join
    wait_quiet();
    check_host_round(dev, first, SnpInv, dirty, values);
    foreach (lines[k])
      cluster_read_expect(dev, lines[k], values[line_of(lines[k])], "read after host writes");

    // a local region and one that the instance sees as another's
    flip(dev, local_region, code, 1'b0, result);
    flip(dev, foreign_region, owner_of_instance(inst_id_t'(other)), 1'b0, result);
    for (int k = 0; k < 4; k++) begin
      local_lines.push_back(region_addr(local_region, 64 + k * 5));
      local_values.push_back(random_data());
      cluster_write(dev, local_lines[k], local_values[k], '1);
    end
    foreach (lines[k]) begin
      values[line_of(lines[k])] = random_data();
      cluster_write(dev, lines[k], values[line_of(lines[k])], '1);
    end
    wait_quiet();

    // snoops without a lookup meet snoops with one
    home.reset_stats();
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 4; k++) begin
        line_t local_line = line_of(local_lines[k]);
        line_t foreign_line = line_of(region_addr(foreign_region, k * 3));
        line_t held = line_of(lines[round*4+k]);
        inject_snoop(dev, snp_op_e'((k + round) % 3), local_line, SrspRspI, 1'b0, '0);
        inject_snoop(dev, SnpProbe, held, SrspRspV, 1'b1, values[held]);
        inject_snoop(dev, snp_op_e'((k + round + 1) % 3), foreign_line, SrspRspI, 1'b0, '0);
        inject_snoop(dev, SnpProbe, local_line, SrspRspI, 1'b0, '0);
      end
      wait_snoops(dev);
    end

    // a lone snoop without a lookup, with an SRSP credit at hand
    home.wait_cycles(int'(home.cfg.credit_delay) + 40);
    home.reset_stats();
    for (int k = 0; k < 4; k++) begin
      line_t line = line_of(k % 2 == 0 ? local_lines[k] : region_addr(foreign_region, k));
      inject_snoop(dev, snp_op_e'(k % 3), line, SrspRspI, 1'b0, '0);
      wait_snoops(dev);
      home.wait_cycles(int'(home.cfg.credit_delay) + 20);
    end
    if (home.snoop_latencies.size() != 4 || home.max_snoop_latency() > 12)
      fail($sformatf(
           "%0d lone snoops answered within %0d cycles",
           home.snoop_latencies.size(),
           home.max_snoop_latency()
           ));
    foreach (local_lines[k])
      cluster_read_expect(dev, local_lines[k], local_values[k], "local line after snoops");
    check_snoop_order(dev);
    $display("%s: %0d responses checked, %0d snoops to instance %0d, worst latency %0d", name,
             srsp_checked, snoops_seen[dev].size(), dev, home.max_snoop_latency());

    table_responses(dev, local_lines);
    flip(dev, local_region, OwnerHome, 1'b0, result);
    flip(dev, foreign_region, OwnerHome, 1'b0, result);
    wait_quiet();
    home.print_stats();
  endtask

  // probes of lines waiting in the table for a REQ credit, answered from the table's data, meet
  // probes answered from the data arrays and snoops answered without a lookup
  task table_responses(int dev, addr_t local_lines[$]);
    data_t values[line_t];
    line_t held[$];
    int waited = 0;
    int evictions_before;

    for (int bank = 0; bank < Banks; bank++) begin
      for (int k = 0; k < Ways; k++) begin
        addr_t addr = alias_of(host_line(40000 + bank), k);
        held.push_back(line_of(addr));
        values[line_of(addr)] = random_data();
        cluster_write(dev, addr, values[line_of(addr)], '1);
      end
    end
    wait_quiet();

    // the instance spends its REQ credits, so the victims of the next misses stay in the table
    home.hold_req_credits(dev, 1);
    for (int k = 0; k < 24; k++) begin
      automatic addr_t addr = host_line(44000 + k * 4);
      fork
        cluster_read_expect(dev, addr, home.mem_peek(line_of(addr)), "read without credits");
      join_none
    end
    while (home.req_credits_held_by(
        dev
    ) != 0 && waited < 2000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (home.req_credits_held_by(dev) != 0) fail("instance kept its REQ credits");
    for (int bank = 0; bank < Banks; bank++) begin
      for (int k = 0; k < 3; k++) begin
        automatic addr_t addr = alias_of(host_line(40000 + bank), Ways + k);
        fork
          cluster_read_expect(dev, addr, home.mem_peek(line_of(addr)), "miss that evicts");
        join_none
      end
    end
    home.wait_cycles(100);

    for (int round = 0; round < 2; round++) begin
      foreach (held[k]) begin
        inject_snoop(dev, SnpProbe, held[k], SrspRspV, 1'b1, values[held[k]]);
        if (k % 4 == round)
          inject_snoop(dev, snp_op_e'(k % 3), line_of(local_lines[k%local_lines.size()]), SrspRspI,
                       1'b0, '0);
      end
      wait_snoops(dev);
    end
    if (home.req_credits_held_by(dev) != 0) fail("instance got REQ credits during the probes");
    evictions_before = dirty_evictions[dev].size();
    home.hold_req_credits(dev, 0);
    wait_quiet();
    if (dirty_evictions[dev].size() - evictions_before != 3 * Banks)
      fail($sformatf(
           "%0d dirty evictions left the table after the probes, expected %0d",
           dirty_evictions[dev].size() - evictions_before,
           3 * Banks
           ));
    check_snoop_order(dev);
    $display("%s: %0d responses checked after the table probes", name, srsp_checked);
  endtask

endclass

// hbm read errors answer every request of the tracker, write errors set the sticky status
class chc_test_own_hbm_errors extends chc_own_test;

  function new(chc_bhome home);
    super.new(home, "own_hbm_errors");
  endfunction

  task expect_irq_level(int dev, bit level, string what);
    home.wait_cycles(2);
    if (home.vif[dev].irq !== level)
      fail($sformatf("instance %0d %s: irq_o is %b", dev, what, home.vif[dev].irq));
  endtask

  task check_first(int dev, logic [ApbDataWidth-1:0] status, int cause, addr_t addr, string what);
    expect_reg(dev, RegErrStatus, status, what);
    expect_reg(dev, RegErrFirst, 32'(cause), what);
    expect_reg(dev, RegErrAddrLo, addr[31:0], what);
    expect_reg(dev, RegErrAddrHi, 32'(addr[47:32]), what);
  endtask

  // a read, a write and a read of one missing line, all answered by the failing fill
  task failing_miss(int dev, addr_t addr, axi_resp_e resp, int requests);
    int refused = 0;
    home.hbm.fail_next_read(line_of(addr), resp);
    fork
      begin
        for (int k = 0; k < requests; k++) begin
          automatic int index = k;
          fork
            begin
              data_t data;
              bit err;
              home.wait_cycles(index);
              if (index % 2 == 1) cluster.write_line(dev, addr, random_data(), random_strb(), err);
              else cluster.read_line(dev, addr, data, err);
              if (err) refused++;
            end
          join_none
        end
        wait fork;
      end
    join
    if (refused != requests)
      fail($sformatf(
           "%0d of %0d requests to %h answered SLVERR after an hbm %s",
           refused,
           requests,
           addr,
           resp.name()
           ));
  endtask

  task body();
    int dev = $urandom_range(Devices - 1);
    owner_t code = owner_of_instance(inst_id_t'(dev));
    region_t region = region_t'(700 + $urandom_range(100));
    addr_t failing[$];
    data_t old_values[$];
    addr_t dirty[$];
    data_t dirty_old[$];
    data_t dirty_new[$];
    line_t lost[$];
    own_flip_result_t result;
    logic [ApbDataWidth-1:0] first_addr;
    int unsigned hbm_latency;

    $display("%s: instance %0d, region %0d", name, dev, region);
    start_watch();
    flip(dev, region, code, 1'b0, result);
    reg_write(dev, RegIrqStatus, '1);
    reg_write(dev, RegIrqEnable, IrqError);
    hbm_latency = home.cfg.hbm_latency;
    home.cfg.hbm_latency = 60;
    for (int k = 0; k < 3; k++) begin
      failing.push_back(region_addr(region, 40 + k * 41));
      old_values.push_back(home.mem_peek(line_of(failing[k])));
    end

    // SLVERR, then DECERR while the first error is held
    failing_miss(dev, failing[0], RespSlvErr, 3);
    expect_irq_level(dev, 1'b1, "after an hbm read error");
    check_first(dev, ErrHbmRead, CauseHbmRead, failing[0], "hbm read SLVERR");
    reg_write(dev, RegIrqStatus, IrqError);
    expect_irq_level(dev, 1'b0, "after the clear");
    failing_miss(dev, failing[1], RespDecErr, 2);
    expect_irq_level(dev, 1'b1, "after a second hbm read error");
    check_first(dev, ErrHbmRead, CauseHbmRead, failing[0], "second hbm read error");
    reg_write(dev, RegErrStatus, ErrHbmRead);
    failing_miss(dev, failing[2], RespDecErr, 1);
    check_first(dev, ErrHbmRead, CauseHbmRead, failing[2], "hbm read DECERR after a clear");

    // the lines are read again, with no trace of the refused writes
    foreach (failing[k]) cluster_read_expect(dev, failing[k], old_values[k], "read after an error");
    home.cfg.hbm_latency = hbm_latency;

    // dirty lines written back by a release, two of them refused by hbm
    for (int k = 0; k < 4; k++) begin
      dirty.push_back(region_addr(region, 300 + k * 13));
      dirty_old.push_back(home.mem_peek(line_of(dirty[k])));
      dirty_new.push_back(random_data());
      cluster_write(dev, dirty[k], dirty_new[k], '1);
    end
    reg_write(dev, RegErrStatus, '1);
    reg_write(dev, RegIrqStatus, '1);
    expect_irq_level(dev, 1'b0, "before the release");
    home.hbm.fail_next_write(line_of(dirty[0]), RespSlvErr);
    home.hbm.fail_next_write(line_of(dirty[1]), RespDecErr);
    flip(dev, region, OwnerHome, 1'b0, result);
    if (result.count !== 32'h0003_0004)
      fail($sformatf("FLIP_COUNT %h after a release of 4 dirty and 3 clean lines", result.count));
    expect_reg(dev, RegIrqStatus, IrqFlipDone | IrqError, "release with write errors");
    expect_irq_level(dev, 1'b1, "after hbm write errors");
    expect_reg(dev, RegErrStatus, ErrHbmWrite, "hbm write errors");
    expect_reg(dev, RegErrFirst, CauseHbmWrite, "hbm write errors");
    expect_reg(dev, RegErrAddrHi, 32'(dirty[0][47:32]), "hbm write errors");
    reg_read(dev, RegErrAddrLo, first_addr);
    if (first_addr !== dirty[0][31:0] && first_addr !== dirty[1][31:0])
      fail($sformatf("ERR_ADDR_LO %h names neither failed write", first_addr));

    // the refused lines hold their old data
    lost.push_back(line_of(dirty[0]));
    lost.push_back(line_of(dirty[1]));
    home.lines_lost(dev, lost);
    foreach (dirty[k])
      host_check_read(dirty[k], 1'b0, k < 2 ? dirty_old[k] : dirty_new[k], "after the release");

    // the status stays until software clears it
    reg_write(dev, RegErrStatus, 32'h0);
    reg_write(dev, RegErrStatus, ErrHbmWrite, 4'b1110);
    reg_write(dev, RegIrqStatus, IrqError);
    expect_irq_level(dev, 1'b0, "after the clear");
    cluster_read_expect(dev, dirty[2], dirty_new[2], "read after the release");
    expect_reg(dev, RegErrStatus, ErrHbmWrite, "sticky hbm write error");
    reg_write(dev, RegErrStatus, ErrHbmWrite);
    expect_reg(dev, RegErrStatus, 32'h0, "cleared hbm write error");
    expect_reg(dev, RegErrFirst, CauseHbmWrite, "first error held after the clear");
    reg_write(dev, RegIrqEnable, '0);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// a flip while every tracker is busy and reads and writes of the region wait to be replayed
class chc_test_own_replay_flip extends chc_own_test;

  function new(chc_bhome home);
    super.new(home, "own_replay_flip");
  endfunction

  task body();
    int dev = $urandom_range(Devices - 1);
    owner_t code = owner_of_instance(inst_id_t'(dev));
    region_t region = region_t'(800 + $urandom_range(100));
    addr_t held[$];
    data_t held_values[$];
    realtime held_done[$];
    int requests_before;
    int host_done = 0;
    own_flip_result_t result;
    realtime started;
    realtime ended;
    int waited = 0;

    $display("%s: instance %0d, region %0d", name, dev, region);
    start_watch();
    reg_write(dev, RegIrqEnable, IrqFlipDone);
    slow_home(150);

    // every tracker waits on the home
    requests_before = line_requests[dev].size();
    for (int k = 0; k < Trackers; k++) begin
      automatic addr_t addr = host_line(16384 + k);
      fork
        begin
          cluster_read_expect(dev, addr, home.mem_peek(line_of(addr)), "home miss");
          host_done++;
        end
      join_none
    end
    while (line_requests[dev].size() - requests_before < Trackers && waited < 2000) begin
      home.wait_cycles(1);
      waited++;
    end
    if (line_requests[dev].size() - requests_before < Trackers)
      fail($sformatf("only %0d trackers issued", line_requests[dev].size() - requests_before));

    // two reads and two writes of the region per bank, held for want of a tracker
    for (int k = 0; k < 16; k++) begin
      held.push_back(region_addr(region, k * 5));
      held_values.push_back(k % 2 == 0 ? home.mem_peek(line_of(held[k])) : random_data());
      held_done.push_back(-1);
    end
    foreach (held[k]) begin
      automatic int index = k;
      fork
        begin
          if (index % 2 == 0)
            cluster_read_expect(dev, held[index], held_values[index], "held read");
          else cluster_write(dev, held[index], held_values[index], '1);
          held_done[index] = $realtime;
        end
      join_none
    end
    home.wait_cycles(40);
    for (int i = 0; i < line_requests[dev].size(); i++)
      if (mem_line_region(line_requests[dev][i].line) == int'(region))
        fail($sformatf(
             "line %h of the region requested while every tracker was busy",
             line_requests[dev][i].line
             ));

    // the flip waits for them, then writes back and invalidates their lines
    started = $realtime;
    reg_write(dev, RegIrqStatus, '1);
    start_flip(dev, region, code);
    finish_flip(dev, region, OwnerHome, code, 1'b0, result);
    ended = irq_rise_after(dev, started);
    if (ended < 0) fail("irq_o did not rise at the end of the flip");
    else check_quiet_region(dev, region, result.walk_seen, ended, name);
    foreach (held_done[k])
      if (held_done[k] < 0 || held_done[k] > ended)
        fail($sformatf("request %0d to %h not answered when the flip ended", k, held[k]));
    if (result.count !== 32'h0008_0008)
      fail($sformatf("FLIP_COUNT %h after 8 clean and 8 dirty lines", result.count));
    restore_home();
    while (host_done < Trackers) home.wait_cycles(1);

    // the region is now read from hbm
    waited = hbm_reads[dev].size();
    foreach (held[k]) cluster_read_expect(dev, held[k], held_values[k], "read after the claim");
    if (hbm_reads[dev].size() - waited != held.size())
      fail($sformatf(
           "%0d hbm reads for %0d lines of the claimed region",
           hbm_reads[dev].size() - waited,
           held.size()
           ));
    flip(dev, region, OwnerHome, 1'b0, result);
    wait_quiet();
    home.print_stats();
  endtask

endclass

// a release while long read bursts to the region are in flight and dirty lines remain
class chc_test_own_inflight_flip extends chc_own_test;

  function new(chc_bhome home);
    super.new(home, "own_inflight_flip");
  endfunction

  task body();
    int dev = $urandom_range(Devices - 1);
    owner_t code = owner_of_instance(inst_id_t'(dev));
    region_t region = region_t'(900 + $urandom_range(100));
    int burst_beats[4] = '{100, 32, 256, 64};
    addr_t burst_addr[4];
    bit burst_err[4];
    int bursts_done = 0;
    addr_t dirty[$];
    data_t dirty_values[$];
    bit dirty_line[line_t];
    bit clean_cached[line_t];
    own_flip_result_t result;
    realtime claimed;
    realtime started;
    realtime ended;

    $display("%s: instance %0d, region %0d", name, dev, region);
    start_watch();
    flip(dev, region, code, 1'b0, result);
    claimed = $realtime;
    for (int k = 0; k < 12; k++) begin
      dirty.push_back(region_addr(region, 512 + k * 5));
      dirty_values.push_back(random_data());
      dirty_line[line_of(dirty[k])] = 1;
      cluster_write(dev, dirty[k], dirty_values[k], '1);
    end

    // bursts queued behind one that the port is splitting when the block begins. R is held
    // until then, so that a burst to another region fills most read slots and the first burst of
    // the region stops a few beats short of its end.
    burst_addr[0] = host_line(20000);
    burst_addr[1] = region_addr(region, 64);
    burst_addr[2] = region_addr(region, 96);
    burst_addr[3] = region_addr(region, 964);
    cluster.set_ready(dev, 0, 100);
    for (int b = 0; b < 4; b++) begin
      automatic int index = b;
      fork
        begin
          home.wait_cycles(index == 0 ? 0 : 20);
          cluster.read_burst(dev, burst_addr[index], burst_beats[index], axi_id_t'(index),
                             burst_err[index]);
          bursts_done++;
        end
      join_none
    end
    home.wait_cycles(120);
    fork
      begin
        home.wait_cycles(40);
        cluster.set_ready(dev, 100, 100);
      end
    join_none

    reg_write(dev, RegIrqStatus, '1);
    reg_write(dev, RegIrqEnable, IrqFlipDone);
    started = $realtime;
    flip(dev, region, OwnerHome, 1'b0, result);
    ended = irq_rise_after(dev, started);
    if (ended < 0) fail("irq_o did not rise at the end of the flip");
    else check_quiet_region(dev, region, result.walk_seen, ended, name);

    // every clean line read from hbm before the walk is invalidated by it
    for (int i = 0; i < hbm_reads[dev].size(); i++) begin
      own_line_seen_t seen = hbm_reads[dev][i];
      if (seen.when > claimed && seen.when < result.walk_seen && mem_line_region(
              seen.line
          ) == int'(region) && !dirty_line.exists(
              seen.line
          ))
        clean_cached[seen.line] = 1;
    end
    $display("%s: flip from %0t, walk seen at %0t, end at %0t, last hbm read at %0t", name,
             started, result.walk_seen, ended, hbm_reads[dev][$].when);
    $display("%s: %0d clean lines read before the walk, %0d bursts done at the end", name,
             clean_cached.num(), bursts_done);
    if (result.count !== {16'(clean_cached.num()), 16'd12})
      fail($sformatf(
           "FLIP_COUNT %h, expected %0d invalidated and 12 written back",
           result.count,
           clean_cached.num()
           ));
    while (bursts_done < 4) home.wait_cycles(1);
    foreach (burst_err[b]) if (burst_err[b]) fail($sformatf("burst %0d answered SLVERR", b));

    // the home serves the region again, and no stale copy is left in the instance
    foreach (dirty[k]) host_check_read(dirty[k], 1'b0, dirty_values[k], "after the release");
    for (int k = 0; k < 24; k++) begin
      addr_t addr = k < 12 ? dirty[k] : region_addr(region, (k - 12) * 37);
      data_t value = random_data();
      home.host_write(addr, value, '1);
      cluster_read_expect(dev, addr, value, "read after a host write");
    end
    wait_quiet();
    other_region_read(dev, code, region + 10'd1, region);
    home.print_stats();
  endtask

  // a read of another region accepted after the block is not waited for, even while its data
  // is held up in hbm
  task other_region_read(int dev, owner_t code, region_t local_region, region_t region);
    own_flip_result_t result;
    realtime started;
    realtime ended;
    realtime read_done = -1;
    realtime first_read = -1;
    int reads_before;
    int unsigned hbm_latency;
    bit err;

    flip(dev, local_region, code, 1'b0, result);
    slow_home(60);
    fork
      cluster_read_expect(dev, host_line(24000), home.mem_peek(line_of(host_line(24000))),
                          "read at the block");
    join_none
    home.wait_cycles(10);
    reg_write(dev, RegIrqStatus, '1);
    started = $realtime;
    start_flip(dev, region, OwnerHome);
    home.wait_cycles(4);
    hbm_latency = home.cfg.hbm_latency;
    home.cfg.hbm_latency = 3000;
    reads_before = hbm_reads[dev].size();
    fork
      begin
        cluster.read_burst(dev, region_addr(local_region, 0), 16, axi_id_t'(9), err);
        read_done = $realtime;
      end
    join_none
    while (hbm_reads[dev].size() - reads_before < 16) home.wait_cycles(1);
    first_read = hbm_reads[dev][reads_before].when;
    home.cfg.hbm_latency = hbm_latency;
    finish_flip(dev, region, OwnerHome, OwnerHome, 1'b0, result);
    ended = irq_rise_after(dev, started);
    if (ended < 0) fail("irq_o did not rise at the end of the flip");
    else if (read_done >= 0 && read_done < ended)
      fail("the flip waited for a read of another region accepted after the block");
    if (first_read <= started) fail("the read of another region left before the flip started");
    restore_home();
    while (read_done < 0) home.wait_cycles(1);
    if (err) fail("read of the local region answered SLVERR");
    flip(dev, local_region, OwnerHome, 1'b0, result);
    wait_quiet();
  endtask

endclass

function automatic chc_home_test chc_own_test_create(string name, chc_bhome home);
  case (name)
    "own_regs": begin
      chc_test_own_regs t = new(home);
      return t;
    end
    "own_snoops": begin
      chc_test_own_snoops t = new(home);
      return t;
    end
    "own_hbm_errors": begin
      chc_test_own_hbm_errors t = new(home);
      return t;
    end
    "own_replay_flip": begin
      chc_test_own_replay_flip t = new(home);
      return t;
    end
    "own_inflight_flip": begin
      chc_test_own_inflight_flip t = new(home);
      return t;
    end
    default: return null;
  endcase
endfunction
