class hport_expect;
  bit refused;
  bit mem_fail;
  grant_e grant;
  int snoop_op[int];
  int owner = -1;
  bit owner_dirty;
  data_t data;
  bit mem_read;
  bit mem_write;
  data_t write_data;
  strb_t write_strb;
  bit err_held;
  bit back_inval;
  bit back_inval_optional;
endclass

// runners for requests, evictions, host accesses and region messages, one at a time per line
class hport_flow extends hport_env;

  int unsigned limit = 6000;

  function new(hport_cfg cfg, virtual hport_ctl_if ctl, virtual hport_link_if links[Devices],
               virtual hport_host_if host_vif, virtual hport_mem_if mem_vif);
    super.new(cfg, ctl, links, host_vif, mem_vif);
  endfunction

  function void own_snoops(line_t line);
    if (!snoop_owner.exists(line)) snoop_owner[line] = 0;
    snoop_owner[line]++;
  endfunction

  function void free_snoops(line_t line);
    if (--snoop_owner[line] == 0) snoop_owner.delete(line);
  endfunction

  function int holder(bit [Devices-1:0] mask);
    for (int d = 0; d < Devices; d++) if (mask[d]) return d;
    return -1;
  endfunction

  // predictions

  function hport_expect predict_req(int d, req_op_e op, line_t line);
    hport_expect want = new();
    bit [Devices-1:0] present = model.present(line);
    bit exclusive = model.exclusive(line);
    bit [Devices-1:0] others;
    if (!model.home_line(line)) begin
      want.refused = 1;
      return want;
    end
    if ((op == ReqRdShared && present[d]) || (op == ReqRdOwn && present[d] && exclusive))
      want.err_held = 1;
    others = present & ~(Devices'(1) << d);
    if ((!model.filter.exists(
            line
        ) || model.is_ghost(
            line
        )) && model.set_fill(
            line
        ) >= int'(SfWays)) begin
      want.back_inval = 1;
      want.back_inval_optional = model.set_has_ghost(line);
    end
    if (op == ReqRdShared) begin
      if (exclusive && others != '0) begin
        want.owner = holder(others);
        want.snoop_op[want.owner] = SnpData;
        want.grant = GrantS;
      end else begin
        want.grant = others != '0 ? GrantS : GrantE;
      end
    end else begin
      for (int o = 0; o < Devices; o++) if (others[o]) want.snoop_op[o] = SnpInv;
      if (exclusive && others != '0) want.owner = holder(others);
      want.grant = GrantE;
    end
    if (want.owner >= 0 && devs[want.owner].dirty_data(line, want.data)) begin
      want.owner_dirty = 1;
      want.mem_write   = 1;
      want.write_data  = want.data;
      want.write_strb  = AllBytes;
    end else begin
      want.mem_read = 1;
      want.data = model.value(line);
      want.mem_fail = mem.read_fail.exists(line);
    end
    return want;
  endfunction

  function hport_expect predict_host(bit write, line_t line, data_t data, strb_t strb);
    hport_expect want = new();
    bit [Devices-1:0] present = model.present(line);
    bit exclusive = model.exclusive(line);
    if (!model.home_line(line)) begin
      want.refused = 1;
      return want;
    end
    if (exclusive) want.owner = holder(present);
    if (write) begin
      for (int o = 0; o < Devices; o++) if (present[o]) want.snoop_op[o] = SnpInv;
      want.mem_write = 1;
      if (want.owner >= 0 && devs[want.owner].dirty_data(line, want.data)) begin
        want.owner_dirty = 1;
        want.write_data = hport_merge(want.data, data, strb);
        want.write_strb = AllBytes;
        want.data = want.write_data;
      end else begin
        want.write_data = data;
        want.write_strb = strb;
        want.data = hport_merge(model.value(line), data, strb);
      end
      return want;
    end
    if (want.owner >= 0) want.snoop_op[want.owner] = SnpProbe;
    if (want.owner >= 0 && devs[want.owner].dirty_data(line, want.data)) begin
      want.owner_dirty = 1;
      want.mem_write   = 1;
      want.write_data  = want.data;
      want.write_strb  = AllBytes;
    end else begin
      want.mem_read = 1;
      want.data = model.value(line);
      want.mem_fail = mem.read_fail.exists(line);
    end
    return want;
  endfunction

  // waits

  task wait_trk(string what, hport_tracker t);
    int waited = 0;
    longint falls = devs[t.dev].falls;
    while (!t.done && devs[t.dev].falls == falls) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: no answer after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task wait_wbt(string what, hport_table_entry w);
    int waited = 0;
    longint falls = devs[w.dev].falls;
    while (!w.done && devs[w.dev].falls == falls) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: no WbAck after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task wait_host(string what, hport_host_op op);
    int waited = 0;
    while (!op.done) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: no response after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  function bit snoops_in(line_t line, int first, hport_expect want);
    bit seen[int];
    for (int i = first; i < snoop_log.size(); i++) begin
      hport_snoop s = snoop_log[i];
      if (s.msg.addr != line) continue;
      if (!snoop_settled(s)) return 0;
      seen[s.dev] = 1;
    end
    foreach (want.snoop_op[d]) if (!seen.exists(d) && devs[d].active) return 0;
    return 1;
  endfunction

  task wait_snoops(string what, line_t line, int first, hport_expect want);
    int waited = 0;
    while (!snoops_in(
        line, first, want
    )) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: expected snoops not all sent and answered", what));
        return;
      end
    end
  endtask

  task wait_write(string what, line_t line, longint since);
    hport_mem_op found[$];
    int waited = 0;
    forever begin
      mem.writes_of(line, since, found);
      if (found.size() != 0) return;
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%s: memory write of line %h never came", what, line));
        return;
      end
    end
  endtask

  // checks

  function srsp_op_e answer_of(line_t line, int first, int dev);
    for (int i = first; i < snoop_log.size(); i++)
    if (snoop_log[i].msg.addr == line && snoop_log[i].dev == dev) return snoop_log[i].rsp.op;
    return SrspRspI;
  endfunction

  function void check_snoops(string what, line_t line, int first, hport_expect want,
                             longint t_done);
    int seen[int];
    for (int i = first; i < snoop_log.size(); i++) begin
      hport_snoop s = snoop_log[i];
      if (s.msg.addr != line) continue;
      if (seen.exists(s.dev)) error($sformatf("%s: device %0d snooped twice", what, s.dev));
      seen[s.dev] = s.msg.op;
      if (!want.snoop_op.exists(s.dev))
        error($sformatf(
              "%s: snoop op %0d to device %0d, which must not be snooped", what, s.msg.op, s.dev));
      else if (want.snoop_op[s.dev] != int'(s.msg.op))
        error($sformatf(
              "%s: snoop op %0d to device %0d, expected op %0d",
              what,
              s.msg.op,
              s.dev,
              want.snoop_op[s.dev]
              ));
      if (t_done >= 0 && s.answered && t_done <= s.t_answer)
        error($sformatf(
              "%s: answered in cycle %0d, before device %0d answered its snoop in cycle %0d",
              what,
              t_done,
              s.dev,
              s.t_answer
              ));
    end
    foreach (want.snoop_op[d])
    if (!seen.exists(d) && devs[d].active) error($sformatf("%s: no snoop to device %0d", what, d));
  endfunction

  function void check_memory(string what, line_t line, longint since, hport_expect want);
    hport_mem_op found[$];
    int reads = mem.count(line, 0, since);
    int want_reads = want.mem_read && !want.refused;
    if (reads != want_reads)
      error($sformatf("%s: %0d memory reads of the line, expected %0d", what, reads, want_reads));
    mem.writes_of(line, since, found);
    if (!want.mem_write || want.refused) begin
      if (found.size() != 0)
        error($sformatf("%s: %0d memory writes of the line, expected none", what, found.size()));
      return;
    end
    if (found.size() != 1) begin
      error($sformatf("%s: %0d memory writes of the line, expected one", what, found.size()));
      return;
    end
    if (found[0].strb != want.write_strb)
      error($sformatf(
            "%s: memory write strobes %h, expected %h", what, found[0].strb, want.write_strb));
    if (hport_merge(
            '0, found[0].data, want.write_strb
        ) != hport_merge(
            '0, want.write_data, want.write_strb
        ))
      error($sformatf(
            "%s: memory write data %s, expected %s",
            what,
            hport_hex(
                found[0].data
            ),
            hport_hex(
                want.write_data
            )
            ));
  endfunction

  // device requests

  task automatic dev_req(int d, req_op_e op, line_t line, output hport_tracker t,
                         input bit write_after = 1, input bit stray_edat = 0);
    hport_expect want = predict_req(d, op, line);
    longint start = cycle + 1;
    int first = snoop_log.size();
    string what = $sformatf("device %0d %s of line %h", d, op.name(), line);
    own_snoops(line);
    // with entries of a fallen device still in the set, the victim may be one of them, which has
    // no holder to snoop, or the walk may free a way first
    if (want.back_inval) begin
      hport_new_line wanted = new();
      wanted.line = line;
      wanted.t_start = cycle;
      wanted.optional = want.back_inval_optional;
      if (want.back_inval_optional) model.back_inval_slack++;
      new_lines.push_back(wanted);
    end
    if (!want.refused) model.reserve(line);
    t = devs[d].request(op, line, want.err_held, write_after, 0, stray_edat);
    wait_trk(what, t);
    if (!t.done) begin
      free_snoops(line);
      return;
    end
    wait_snoops(what, line, first, want);
    if (want.mem_write && !want.refused) wait_write(what, line, start);

    if (want.refused || want.mem_fail) begin
      if (!t.go_err) error($sformatf("%s: GO, expected GO_ERR", what));
    end else if (t.go_err) begin
      error($sformatf("%s: GO_ERR, expected GO", what));
    end else begin
      if (t.grant != want.grant)
        error($sformatf("%s: %s, expected %s", what, t.grant.name(), want.grant.name()));
      if (t.data != want.data)
        error($sformatf(
              "%s: fill data %s, expected %s", what, hport_hex(t.data), hport_hex(want.data)));
    end
    check_snoops(what, line, first, want, t.t_done);
    check_memory(what, line, start, want);

    // filter update
    if (want.err_held) model.record_error(CauseReqHeld, d, hport_addr(line));
    if (want.refused) begin
      model.cnt_go_err++;
    end else begin
      bit [Devices-1:0] keep = '0;
      if (want.owner >= 0 && op == ReqRdShared && answer_of(line, first, want.owner) == SrspRspS)
        keep[want.owner] = 1'b1;
      if (want.mem_write) model.write(line, want.write_data);
      if (want.mem_fail) begin
        model.cnt_go_err++;
        model.record_error(CauseMemRead, 0, hport_addr(line));
        if (op == ReqRdOwn) model.set_entry(line, '0, 0);
        else if (want.owner >= 0) model.set_entry(line, keep, 0);
        else if (want.err_held) model.clear_device(line, d);
      end else if (op == ReqRdOwn || want.grant == GrantE) begin
        model.set_entry(line, Devices'(1) << d, 1);
      end else if (want.owner >= 0) begin
        model.set_entry(line, keep | (Devices'(1) << d), 0);
      end else begin
        model.set_entry(line, model.present(line) | (Devices'(1) << d), 0);
      end
    end
    free_snoops(line);
  endtask

  // evictions, where either allows a walk or back-invalidation to get there first

  task automatic dev_evict(int d, line_t line, output hport_table_entry w, input bit either = 0,
                           input bit stray_edat = 0);
    bit dirty = devs[d].state_of(line) == StM;
    bit served = model.present(line) [d] && (!dirty || model.exclusive(line));
    longint start = cycle + 1;
    w = devs[d].evict(line, stray_edat);
    end_evict(d, line, w, served, either, start);
  endtask

  // forced eviction for the stale rows
  task automatic dev_force_evict(int d, line_t line, bit dirty, data_t data,
                                 output hport_table_entry w);
    bit served = model.present(line) [d] && (!dirty || model.exclusive(line));
    longint start = cycle + 1;
    w = devs[d].force_evict(line, dirty, data);
    end_evict(d, line, w, served, 0, start);
  endtask

  task automatic end_evict(int d, line_t line, hport_table_entry w, bit served, bit either,
                           longint start);
    bit met = 0;
    hport_mem_op found[$];
    string what = $sformatf(
        "device %0d %s of line %h", d, w.dirty ? "DirtyEvict" : "CleanEvict", line
    );
    if (!evicting_now.exists(line)) evicting_now[line] = 0;
    evicting_now[line]++;
    wait_wbt(what, w);
    if (!w.done) begin
      if (--evicting_now[line] == 0) evicting_now.delete(line);
      return;
    end
    foreach (victims_done[i])
      if (victims_done[i].line == line && victims_done[i].t_start >= start && victims_done[i].seen_devs[d])
        met = 1;
    foreach (victims[l]) if (l == line && victims[l].seen_devs[d]) met = 1;
    if (met && !either) error($sformatf("%s: met a snoop of its line", what));
    if (met) served = 0;
    if (w.dirty && served) begin
      wait_write(what, line, start);
      mem.writes_of(line, start, found);
      if (found.size() != 1) begin
        error($sformatf("%s: %0d memory writes, expected one", what, found.size()));
      end else begin
        if (found[0].data != w.data || found[0].strb != AllBytes)
          error(
              $sformatf(
              "%s: memory write %s, expected %s", what, hport_hex(found[0].data), hport_hex(w.data)
              ));
        if (w.t_done <= found[0].t_addr || w.t_done <= found[0].t_data)
          error($sformatf(
                "%s: WbAck in cycle %0d before memory accepted the write (AW %0d, W %0d)",
                what,
                w.t_done,
                found[0].t_addr,
                found[0].t_data
                ));
      end
      if (mem.write_fail.exists(line)) model.record_error(CauseMemWrite, 0, hport_addr(line));
      else model.write(line, w.data);
    end else if (!met) begin
      if (mem.count(line, 1, start) != 0)
        error($sformatf("%s: %s eviction wrote memory", what, served ? "clean" : "stale"));
    end
    if (mem.count(line, 0, start) != 0) error($sformatf("%s: eviction read memory", what));
    if (!served) model.cnt_stale++;
    model.clear_device(line, d);
    if (--evicting_now[line] == 0) evicting_now.delete(line);
  endtask

  // host accesses

  task automatic host_read(line_t line, output hport_host_op op, input int id = -1,
                           input bit lock = 0);
    hport_expect want = predict_host(0, line, '0, '0);
    longint start = cycle + 1;
    int first = snoop_log.size();
    string what = $sformatf("host read of line %h", line);
    own_snoops(line);
    op = host.read(
        hport_addr(
            line
        ) | addr_t'($urandom_range(
            63, 0
        )),
        axi_id_t'(id < 0 ? $urandom_range(
            AxiIds - 1, 0
        ) : id),
        0,
        6,
        axi_burst_e'($urandom_range(
            2, 0
        )),
        lock
    );
    op.expect_set = 1;
    op.expect_resp = (want.refused || want.mem_fail) ? RespSlvErr : RespOkay;
    op.expect_data = want.data;
    wait_host(what, op);
    wait_snoops(what, line, first, want);
    if (want.mem_write && !want.refused) wait_write(what, line, start);
    check_snoops(what, line, first, want, op.t_done);
    check_memory(what, line, start, want);
    if (want.mem_write && !want.refused) model.write(line, want.write_data);
    if (want.mem_fail && !want.refused) model.record_error(CauseMemRead, 0, hport_addr(line));
    free_snoops(line);
  endtask

  // either accepts OKAY or SLVERR while the region may change owner
  task automatic host_write(line_t line, data_t data, strb_t strb, output hport_host_op op,
                            input int id = -1, input bit lock = 0, input bit either = 0);
    hport_expect want = predict_host(1, line, data, strb);
    longint start = cycle + 1;
    int first = snoop_log.size();
    string what = $sformatf("host write of line %h", line);
    own_snoops(line);
    host_written[line] = 1;
    op = host.write(
        hport_addr(
            line
        ) | addr_t'($urandom_range(
            63, 0
        )),
        axi_id_t'(id < 0 ? $urandom_range(
            AxiIds - 1, 0
        ) : id),
        data,
        strb,
        0,
        6,
        axi_burst_e'($urandom_range(
            2, 0
        )),
        lock
    );
    op.expect_set = !either;
    op.expect_resp = want.refused ? RespSlvErr : RespOkay;
    wait_host(what, op);
    if (either && op.done && op.resp[0] == RespSlvErr) begin
      want.refused = 1;
      want.snoop_op.delete();
    end
    if (either && op.done && op.resp[0] != RespSlvErr && op.resp[0] != RespOkay)
      error($sformatf("%s: answered %s", what, op.resp[0].name()));
    wait_snoops(what, line, first, want);
    if (!want.refused) wait_write(what, line, start);
    check_snoops(what, line, first, want, -1);
    check_memory(what, line, start, want);
    if (!want.refused) begin
      if (mem.write_fail.exists(line)) model.record_error(CauseMemWrite, 0, hport_addr(line));
      else model.write(line, want.data);
      model.set_entry(line, '0, 0);
    end
    free_snoops(line);
  endtask

  // region messages

  task automatic region_msg(int d, req_op_e op, region_t region, output bit err);
    owner_t mine = owner_of_instance(inst_id_t'(d));
    owner_t now = model.owner[region];
    region_addr_t where = {cfg.hbm_base, region};
    bit refuse;
    bit takes;
    int waited = 0;
    longint start = cycle + 1;
    string what = $sformatf("device %0d %s of region %0d", d, op.name(), region);
    if (op == ReqRegionClaim) refuse = now != OwnerHome && now != mine;
    else refuse = now != mine;
    takes = op == ReqRegionClaim && now == OwnerHome;
    if (takes) begin
      model.owner[region] = mine;
      claim_busy = 1;
      claim_region = where;
      claim_dev = d;
    end
    devs[d].region(op, region);
    while (devs[d].region_open != 0) begin
      cycles(1);
      if (++waited == 4 * limit) begin
        error($sformatf("%s: no RegionAck", what));
        break;
      end
    end
    err = devs[d].region_err;
    if (devs[d].region_open == 0 && err != refuse)
      error($sformatf("%s: RegionAck err %0d, expected %0d", what, err, refuse));
    if (refuse) model.record_error(CauseRegionRefused, d, hport_region_base(cfg.hbm_base, region));
    if (takes) begin
      claim_busy = 0;
      foreach (model.filter[line])
      if (model.in_window(line) && line_region_addr(line) == where && !evicting_now.exists(line))
        error($sformatf("%s: line %h of the region is still held after RegionAck", what, line));
    end
    if (op == ReqRegionRelease && !refuse) model.owner[region] = OwnerHome;
  endtask

endclass
