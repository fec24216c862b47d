class hport_victim;
  line_t line;
  bit recall;
  bit [Devices-1:0] expect_devs;
  bit [Devices-1:0] seen_devs;
  bit [Devices-1:0] optional_devs;
  int owner = -1;
  bit dirty;
  data_t data;
  longint t_start;
  longint t_end = -1;
  hport_snoop snoops[$];
endclass

class hport_new_line;
  line_t line;
  longint t_start;
  bit matched;
  bit optional;
endclass

class hport_env;

  hport_cfg cfg;
  hport_model model;
  hport_dev devs[Devices];
  hport_host host;
  hport_mem mem;
  hport_apb apb;
  virtual hport_ctl_if ctl;

  longint cycle;
  bit rst_drive;
  bit in_reset;
  longint t_reset_end = -1;
  longint resets;

  int errors;
  string first_error = "";

  hport_snoop snoop_log[$];
  int snoop_owner[line_t];
  hport_victim victims[line_t];
  hport_victim victims_done[$];
  hport_new_line new_lines[$];
  bit host_written[line_t];
  int evicting_now[line_t];
  hport_table_entry snoop_evictions[$];

  bit claim_busy;
  region_addr_t claim_region;
  int claim_dev;

  // LINK_STATE reads for timing checks
  longint last_init_zero = -1;
  longint last_walk_one[Devices];
  longint first_credit[Devices];

  function new(hport_cfg cfg, virtual hport_ctl_if ctl, virtual hport_link_if links[Devices],
               virtual hport_host_if host_vif, virtual hport_mem_if mem_vif);
    this.cfg = cfg;
    this.ctl = ctl;
    model = new(cfg.set_bits(), cfg.hbm_base);
    foreach (devs[d]) devs[d] = new(d, this, cfg, links[d]);
    host = new(this, cfg, host_vif);
    mem  = new(this, cfg, mem_vif);
    apb  = new(this, ctl);
    foreach (last_walk_one[d]) last_walk_one[d] = -1;
    foreach (first_credit[d]) first_credit[d] = -1;
    rst_drive = 1'b0;
    in_reset  = 1'b1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= 50) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function void trace(string msg);
    if (cfg.trace) $display("%0d: %s", cycle, msg);
  endfunction

  function void note(string msg);
    $display("%0d: %s", cycle, msg);
  endfunction

  // clock loop

  task run();
    forever begin
      @(negedge ctl.clk_i);
      cycle++;
      if (ctl.rst_n !== rst_drive) ctl.rst_n = rst_drive;
      in_reset = !rst_drive;
      foreach (devs[d]) devs[d].drive(cycle);
      host.drive(cycle, in_reset);
      mem.drive(cycle, in_reset);
      apb.drive(cycle, in_reset);
      @(posedge ctl.strobe);
      foreach (devs[d]) devs[d].sample(cycle, in_reset);
      host.sample(cycle, in_reset);
      mem.sample(cycle, in_reset);
      apb.sample(cycle, in_reset);
      end_of_cycle();
    end
  endtask

  task cycles(int n);
    repeat (n) @(posedge ctl.clk_i);
  endtask

  // pool accesses are performed in acceptance order, and a write goes ahead of a read taken in
  // the same cycle
  function void end_of_cycle();
    foreach (host.accepted[i]) begin
      hport_host_op op = host.accepted[i];
      if (op.write && op.pool && op.legal()) begin
        model.write(op.line(), hport_merge(model.value(op.line()), op.wdata, op.wstrb));
        host_written[op.line()] = 1;
      end
    end
    foreach (host.accepted[i]) begin
      hport_host_op op = host.accepted[i];
      if (!op.write && op.pool && op.legal()) begin
        op.expect_set  = 1;
        op.expect_resp = RespOkay;
        op.expect_data = model.value(op.line());
      end
    end
    host.accepted.delete();
  endfunction

  // resets

  // reset is asserted at a falling edge, between rising edges, and left asserted on return
  task reset_home(int hold);
    foreach (devs[d]) devs[d].fall();
    rst_drive = 1'b0;
    @(negedge ctl.clk_i);
    #0.1;

    // a write without its response may or may not have landed
    foreach (mem.write_busy[line]) model.write_either(line, model.value(line), mem.peek(line));
    host.reset();
    mem.reset();
    model.reset();
    snoop_owner.delete();
    victims.delete();
    new_lines.delete();
    claim_busy = 0;
    last_init_zero = -1;
    foreach (first_credit[d]) first_credit[d] = -1;
    cycles(hold);
    resets++;
  endtask

  // driver hooks

  function void on_first_credit(int dev, longint when);
    first_credit[dev] = when;
    if (last_init_zero >= when)
      error($sformatf("device %0d got a credit in cycle %0d, before the init walk ended", dev, when
            ));
  endfunction

  function void on_apb(hport_apb_xfer xfer);
    if (xfer.write || xfer.slverr || xfer.addr[ApbAddrWidth-1:2] != RegLinkState >> 2) return;
    if (!xfer.rdata[HdrLinkInitDoneShift]) begin
      last_init_zero = xfer.t_setup;
      if (host.first_ready >= 0 && host.first_ready <= xfer.t_setup)
        error($sformatf("host port ready in cycle %0d, before the init walk ended", host.first_ready
              ));
      foreach (devs[d])
      if (first_credit[d] >= 0 && first_credit[d] <= xfer.t_setup)
        error($sformatf(
              "device %0d got a credit in cycle %0d, before the init walk ended", d, first_credit[d]
              ));
    end
    foreach (devs[d]) begin
      if (!xfer.rdata[HdrLinkWalkShift+d]) continue;
      last_walk_one[d] = xfer.t_setup;
      if (devs[d].active && devs[d].t_first_credit >= 0 && devs[d].t_first_credit <= xfer.t_setup &&
          devs[d].t_first_credit > devs[d].t_rise)
        error($sformatf(
              "device %0d got credits in cycle %0d while its directory walk ran",
              d,
              devs[d].t_first_credit
              ));
    end
  endfunction

  function void on_evict_on_snoop(int dev, hport_table_entry w);
    snoop_evictions.push_back(w);
    trace($sformatf("dev %0d evicts line %h as its snoop arrives", dev, w.line));
  endfunction

  function bit host_write_line(line_t line);
    return host_written.exists(line);
  endfunction

  function bit back_inval_line(line_t line);
    return victims.exists(line) && !victims[line].recall;
  endfunction

  // back-invalidation and recall snoops
  function void on_snoop(hport_snoop s);
    line_t line = s.msg.addr;
    hport_victim v;
    snoop_log.push_back(s);
    if (snoop_owner.exists(line) && snoop_owner[line] > 0) return;
    if (!victims.exists(line)) begin
      v = new();
      v.line = line;
      v.t_start = cycle;
      if (!model.filter.exists(line)) begin
        error($sformatf(
              "snoop op %0d of line %h to device %0d: no request explains it and the filter does not hold the line",
              s.msg.op,
              line,
              s.dev
              ));
        return;
      end
      v.expect_devs = model.filter[line].present;
      // a holder whose eviction of the line is in flight may be served before the walk or
      // back-invalidation gets there, and is then not snooped
      foreach (devs[d])
      foreach (devs[d].wbt[i])
      if (devs[d].wbt[i] != null && devs[d].wbt[i].line == line) v.optional_devs[d] = 1'b1;
      if (model.filter[line].exclusive)
        for (int d = 0; d < Devices; d++) if (v.expect_devs[d]) v.owner = d;
      if (claim_busy && model.in_window(line) && line_region_addr(line) == claim_region) begin
        v.recall = 1;
        model.cnt_recall++;
      end else begin
        bit found = 0;
        foreach (new_lines[i]) begin
          if (!new_lines[i].matched && model.same_set(new_lines[i].line, line)) begin
            new_lines[i].matched = 1;
            found = 1;
            break;
          end
        end
        if (!found)
          error($sformatf(
                "snoop of line %h to device %0d looks like a back-invalidation, but no request needs a way of its full set",
                line,
                s.dev
                ));
        model.cnt_back_inval++;
      end
      model.filter.delete(line);
      victims[line] = v;
      fork
        watch_victim(v);
      join_none
    end
    v = victims[line];
    if (s.msg.op != SnpInv)
      error($sformatf(
            "%s of line %h is op %0d, expected SnpInv",
            v.recall ? "recall" : "back-invalidation",
            line,
            s.msg.op
            ));
    if (!v.expect_devs[s.dev])
      error($sformatf(
            "%s of line %h snoops device %0d, which does not hold it",
            v.recall ? "recall" : "back-invalidation",
            line,
            s.dev
            ));
    else if (v.seen_devs[s.dev])
      error($sformatf(
            "%s of line %h snoops device %0d twice",
            v.recall ? "recall" : "back-invalidation",
            line,
            s.dev
            ));
    v.seen_devs[s.dev] = 1'b1;
    v.snoops.push_back(s);
    if (s.rsp.has_data && s.dev == v.owner) begin
      v.dirty = 1;
      v.data  = s.rsp.data;
    end
  endfunction

  function bit evicting(int dev, line_t line);
    foreach (devs[dev].wbt[i])
    if (devs[dev].wbt[i] != null && devs[dev].wbt[i].line == line) return 1;
    return 0;
  endfunction

  function bit snoop_settled(hport_snoop s);
    return s.answered || devs[s.dev].t_fall > s.t_recv;
  endfunction

  task watch_victim(hport_victim v);
    int waited = 0;
    hport_mem_op found[$];
    forever begin
      bit settled = 1;
      foreach (devs[d]) begin
        if (!devs[d].active && !v.seen_devs[d]) v.expect_devs[d] = 1'b0;
        if (v.optional_devs[d] && !v.seen_devs[d] && !evicting(d, v.line)) v.expect_devs[d] = 1'b0;
      end
      if (v.seen_devs != v.expect_devs) settled = 0;
      foreach (v.snoops[i]) if (!snoop_settled(v.snoops[i])) settled = 0;
      if (settled && v.dirty) begin
        mem.writes_of(v.line, v.t_start, found, 1);
        if (found.size() == 0 || found[0].t_rsp < 0) settled = 0;
      end
      if (settled) break;
      if (++waited == 20000) begin
        error($sformatf(
              "%s of line %h did not end: snooped %b of %b",
              v.recall ? "recall" : "back-invalidation",
              v.line,
              v.seen_devs,
              v.expect_devs
              ));
        break;
      end
      cycles(1);
    end
    mem.writes_of(v.line, v.t_start, found, 1);
    if (v.dirty) begin
      if (found.size() != 1) begin
        error($sformatf(
              "%s of dirty line %h wrote memory %0d times",
              v.recall ? "recall" : "back-invalidation",
              v.line,
              found.size()
              ));
      end else begin
        if (found[0].data != v.data || found[0].strb != AllBytes)
          error($sformatf(
                "%s of line %h wrote %s, expected the owner's %s",
                v.recall ? "recall" : "back-invalidation",
                v.line,
                hport_hex(
                    found[0].data
                ),
                hport_hex(
                    v.data
                )
                ));
        if (!v.recall && found[0].id != mem_id_t'(TxnReserved))
          trace($sformatf("back-invalidation write of line %h used id %0d", v.line, found[0].id));
      end
      model.write(v.line, v.data);
    end else if (found.size() != 0) begin
      error($sformatf(
            "%s of clean line %h wrote memory", v.recall ? "recall" : "back-invalidation", v.line));
    end
    v.t_end = cycle;
    victims.delete(v.line);
    victims_done.push_back(v);
  endtask

  function void on_region_ack(int dev, longint when);
    int busy;
    if (!claim_busy || claim_dev != dev) return;
    busy = mem.region_writes_busy(claim_region);
    if (busy != 0)
      error($sformatf(
            "RegionAck to device %0d while %0d memory writes of the region have no response",
            dev,
            busy
            ));
    foreach (victims[line])
    if (victims[line].recall)
      error($sformatf("RegionAck to device %0d before the recall of line %h ended", dev, line));
  endfunction

  // registers

  task reg_read(int unsigned addr, output logic [31:0] data, output bit slverr);
    hport_apb_xfer xfer = apb.post(0, addr);
    int waited = 0;
    while (!xfer.done) begin
      cycles(1);
      if (++waited == 1000) begin
        error($sformatf("APB read of %h did not complete", addr));
        break;
      end
    end
    data   = xfer.rdata;
    slverr = xfer.slverr;
  endtask

  task reg_write(int unsigned addr, logic [31:0] data, output bit slverr,
                 input logic [3:0] strb = 4'hf);
    hport_apb_xfer xfer = apb.post(1, addr, data, strb);
    int waited = 0;
    while (!xfer.done) begin
      cycles(1);
      if (++waited == 1000) begin
        error($sformatf("APB write of %h did not complete", addr));
        break;
      end
    end
    slverr = xfer.slverr;
  endtask

  task expect_reg(int unsigned addr, logic [31:0] value, string name);
    logic [31:0] data;
    bit slverr;
    reg_read(addr, data, slverr);
    if (slverr) error($sformatf("%s read answered PSLVERR", name));
    else if (data !== value) error($sformatf("%s reads %h, expected %h", name, data, value));
  endtask

  function logic [31:0] link_state_expected();
    logic [31:0] value = '0;
    foreach (devs[d]) value[d] = devs[d].active;
    value[HdrLinkInitDoneShift] = 1'b1;
    return value;
  endfunction

  // registers against the model
  task check_registers(bit owners = 1);
    logic [31:0] config_value;
    drain();
    config_value = (32'(cfg.hbm_base) & HdrConfigBaseMask) | (32'(cfg.sf_sets) << HdrConfigSetsShift);
    expect_reg(RegId, HdrIdReset, "ID");
    expect_reg(RegVersion, HdrVersionReset, "VERSION");
    expect_reg(RegConfig, config_value, "CONFIG");
    expect_reg(RegLinkState, link_state_expected(), "LINK_STATE");
    if (model.back_inval_slack == 0) begin
      expect_reg(RegCntBackInval, 32'(model.cnt_back_inval), "CNT_BACK_INVAL");
    end else begin
      logic [31:0] value;
      bit slverr;
      reg_read(RegCntBackInval, value, slverr);
      if (slverr || value < 32'(model.cnt_back_inval) || value > 32'(model.cnt_back_inval + model.back_inval_slack))
        error($sformatf(
              "CNT_BACK_INVAL reads %h, expected %0d to %0d",
              value,
              model.cnt_back_inval,
              model.cnt_back_inval + model.back_inval_slack
              ));
    end
    expect_reg(RegCntRecall, 32'(model.cnt_recall), "CNT_RECALL");
    expect_reg(RegCntStale, 32'(model.cnt_stale), "CNT_STALE");
    expect_reg(RegCntGoErr, 32'(model.cnt_go_err), "CNT_GO_ERR");
    expect_reg(RegErrStatus, model.err_status, "ERR_STATUS");
    expect_reg(RegErrFirst, model.err_first, "ERR_FIRST");
    expect_reg(RegErrAddrLo, model.err_addr[31:0], "ERR_ADDR_LO");
    expect_reg(RegErrAddrHi, {16'b0, model.err_addr[47:32]}, "ERR_ADDR_HI");
    expect_reg(RegIrqStatus, model.irq_status, "IRQ_STATUS");
    expect_reg(RegIrqEnable, model.irq_enable, "IRQ_ENABLE");
    if (ctl.irq !== model.irq()) error($sformatf("irq_o is %b, expected %b", ctl.irq, model.irq()));
    if (!owners) return;
    for (int unsigned n = 0; n < OwnerWords; n++)
      expect_reg(RegOwnerBase + 4 * n, model.owner_word(n), $sformatf("OWNER%0d", n));
  endtask

  // end of test

  function bit idle();
    foreach (devs[d]) if (devs[d].active && !devs[d].quiet()) return 0;
    return host.idle() && mem.outstanding() == 0 && victims.num() == 0;
  endfunction

  task drain(int limit = 30000);
    int waited = 0;
    while (!idle()) begin
      cycles(1);
      if (++waited == limit) begin
        error("testbench did not drain");
        dump();
        return;
      end
    end
    cycles(20);
  endtask

  function void dump();
    foreach (devs[d]) begin
      $display("device %0d: active %0d out %0d srsp %0d credits %0d/%0d/%0d home %0d/%0d/%0d", d,
               devs[d].active, devs[d].out_q.size(), devs[d].srsp_q.size(), devs[d].req_credits,
               devs[d].edat_credits, devs[d].srsp_credits, devs[d].home_rsp, devs[d].home_fdat,
               devs[d].home_snp);
      foreach (devs[d].trk[i])
      if (devs[d].trk[i] != null)
        $display(
            "  tracker %0d op %0d line %h sent %0d",
            i,
            devs[d].trk[i].op,
            devs[d].trk[i].line,
            devs[d].trk[i].t_sent
        );
      foreach (devs[d].wbt[i])
      if (devs[d].wbt[i] != null)
        $display("  table %0d line %h sent %0d", i, devs[d].wbt[i].line, devs[d].wbt[i].t_sent);
    end
    $display("host: reads %0d writes %0d queued %0d/%0d", host.reads_open, host.writes_open,
             host.ar_q.size(), host.aw_q.size());
    $display("memory: %0d outstanding, victims %0d", mem.outstanding(), victims.num());
  endfunction

  // final checks
  task finish_checks(bit owners = 1);
    drain();
    foreach (devs[d]) begin
      if (!devs[d].active) continue;
      if (!devs[d].credits_home())
        error($sformatf(
              "device %0d holds %0d/%0d/%0d REQ/EDAT/SRSP credits when idle, expected %0d/%0d/%0d",
              d,
              devs[d].req_credits,
              devs[d].edat_credits,
              devs[d].srsp_credits,
              ReqCredits,
              EdatCredits,
              SrspCredits
              ));
    end
    foreach (model.mem[line]) begin
      data_t seen = mem.peek(line);
      bit ok = seen == model.mem[line];
      if (model.mem_also.exists(line))
        for (int i = 0; i < model.mem_also[line].size(); i++)
        if (seen == model.mem_also[line][i]) ok = 1;
      if (!ok)
        error($sformatf(
              "memory of line %h holds %s, expected %s",
              line,
              hport_hex(
                  seen
              ),
              hport_hex(
                  model.mem[line]
              )
              ));
    end
    foreach (new_lines[i])
      if (!new_lines[i].matched && !new_lines[i].optional)
        error($sformatf(
              "request for line %h into a full filter set was not followed by a back-invalidation",
              new_lines[i].line
              ));
    new_lines.delete();
    check_registers(owners);
  endtask

endclass
