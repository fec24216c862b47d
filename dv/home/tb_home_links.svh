typedef class tb_home_raw;
typedef class tb_home_memory;
typedef class tb_home_fallback;

class tb_home_host_write;
  line_t line;
  bit legal;
  longint accepted;
endclass

// home side of the four links, with the devices' lines as their tag writes show them
class tb_home_links;

  typedef struct {
    line_t line;
    req_op_e op;
    longint sent;
  } req_rec_t;

  typedef struct {
    line_t line;
    snp_op_e op;
    longint sent;
  } snp_rec_t;

  typedef struct {
    line_t line;
    line_state_e state;
  } way_rec_t;

  typedef struct {
    int dev;
    snp_op_e op;
    longint sent;
  } snp_seen_t;

  typedef struct {
    bit claim;
    region_t region;
    longint sent;
    bit expect_err;
  } region_rec_t;

  virtual chc_link_if port[Devices];
  virtual tb_home_ctl_if ctl;
  virtual chc_axi_if host;
  chc_model model;
  tb_home_cfg cfg;
  tb_home_raw raw;
  tb_home_memory memory;
  tb_home_fallback fallback;
  longint now;

  // +TRACE_LINE=<hex> prints every message, tag write and memory access of one line
  bit tracing;
  line_t traced;

  // what each position has open with the home
  bit active[Devices];
  int unsigned down_cycles[Devices];
  req_rec_t requests[Devices][int];
  req_rec_t evictions[Devices][int];
  int eviction_of[Devices][line_t];
  snp_rec_t snoops[Devices][int];
  int snoop_of[Devices][line_t];
  region_rec_t region_msgs[Devices][$];
  longint last_go[Devices][line_t];
  grant_e last_grant[Devices][line_t];
  longint last_go_err[Devices][line_t];

  // snoops of each line, kept while a test watches the line
  bit watched[line_t];
  snp_seen_t snoop_history[line_t][$];

  // lines of each device from its tag writes
  way_rec_t ways[Devices][longint];
  line_state_e held[Devices][line_t];
  longint where[Devices][line_t];

  // lines whose dirty data has left the device's tags but not yet its link, in a snoop answer
  // or an eviction, from the cycle they left
  longint dirty_left[Devices][line_t];

  // A snoop answer stays in the home's buffer until the home returns its credit, and a fall of
  // the link discards it. The lines of data answers are kept until the home holds no answer of
  // the device.
  int unsigned srsp_sent[Devices];
  int unsigned srsp_credits_back[Devices];
  bit srsp_data_held[Devices][line_t];

  // owner of each region by the region messages, and the cycle of the RegionAck that last
  // changed it (the model's home_owner follows the acknowledgments)
  owner_t owner_seen[Regions];
  bit claim_open[Regions];
  longint owner_changed[Regions];

  // host writes in AW order per id, with W beats matched in AW order
  tb_home_host_write host_aw[AxiIds][$];
  tb_home_host_write host_w_wait[$];
  int unsigned host_w_done;

  // REQ credits handed to each device since its link came up
  int unsigned req_credits_given[Devices];

  // credits that the home holds toward each device
  int rsp_credits[Devices];
  int fdat_credits[Devices];
  int snp_credits[Devices];

  // lines whose read failed in memory, so GO_ERR may answer them
  bit read_failed[line_t];

  // counters
  longint unsigned snp_count[Devices][4];
  longint unsigned srsp_data[Devices];
  longint unsigned go_count[Devices];
  longint unsigned go_err_count[Devices];
  longint unsigned wback_count[Devices];
  longint unsigned req_count[Devices][8];
  longint unsigned region_acks[Devices];
  longint unsigned region_refusals[Devices];
  longint unsigned snoop_meets_eviction;
  longint unsigned snoop_before_go;
  longint unsigned host_writes_checked;
  longint unsigned snp_credit_zero_cycles;
  longint unsigned evt_count[Slices][10];
  longint unsigned evt_since_reset[10];
  longint unsigned stale_since_reset;
  longint unsigned probes_since_reset;
  int unsigned max_snoop_age;
  longint unsigned go_latency_sum;
  longint unsigned go_latency_count;
  longint unsigned go_latency_max;
  longint unsigned go_latency_slow;
  longint unsigned to_ar_sum;
  longint unsigned ar_to_r_sum;
  longint unsigned r_to_go_sum;
  longint unsigned split_count;

  function new(tb_home_cfg cfg, chc_model model, virtual chc_link_if port[Devices],
               virtual tb_home_ctl_if ctl, virtual chc_axi_if host);
    this.cfg = cfg;
    this.model = model;
    this.port = port;
    this.ctl = ctl;
    this.host = host;
    foreach (owner_seen[r]) owner_seen[r] = OwnerHome;
    tracing = $value$plusargs("TRACE_LINE=%h", traced);
  endfunction

  function void trace(line_t line, string msg);
    if (tracing && line == traced) $display("trace %h cycle %0d: %s", line, now, msg);
  endfunction

  function void error(int d, string msg);
    model.error($sformatf("link %0d cycle %0d: %s", d, now, msg));
  endfunction

  static function string evt_name(int e);
    case (e)
      0: return "back_inval";
      1: return "recall";
      2: return "stale";
      3: return "go_err";
      4: return "back_inval_evict";
      5: return "chained";
      6: return "host_probe";
      7: return "host_inval";
      8: return "set_locked";
      default: return "table_full";
    endcase
  endfunction

  // the home's counters start again at its reset
  function void evt_reset();
    foreach (evt_since_reset[k]) evt_since_reset[k] = 0;
    stale_since_reset = 0;
    probes_since_reset = 0;
  endfunction

  function longint unsigned evt_total(int e);
    longint unsigned total = 0;
    for (int s = 0; s < Slices; s++) total += evt_count[s][e];
    return total;
  endfunction

  function bit holds(int d, line_t line);
    if (d == RawDevice && raw != null && ctl.raw_sel === 1'b1) return raw.holds(line);
    return held[d].exists(line) && held[d][line] inside {StS, StE, StM};
  endfunction

  function bit quiet(int d);
    return requests[d].size() == 0 && evictions[d].size() == 0 && snoops[d].size() == 0 &&
        region_msgs[d].size() == 0;
  endfunction

  function bit all_quiet();
    for (int d = 0; d < Devices; d++) if (!quiet(d)) return 0;
    return 1;
  endfunction

  function void forget(int d);
    requests[d].delete();
    evictions[d].delete();
    eviction_of[d].delete();
    snoops[d].delete();
    snoop_of[d].delete();
    region_msgs[d].delete();
    rsp_credits[d]  = 0;
    fdat_credits[d] = 0;
    snp_credits[d]  = 0;
    req_credits_given[d] = 0;
    srsp_sent[d] = 0;
    srsp_credits_back[d] = 0;
    srsp_data_held[d].delete();
  endfunction

  function bit all_up_with_credits();
    for (int d = 0; d < Devices; d++) if (!active[d] || req_credits_given[d] < ReqCredits) return 0;
    return 1;
  endfunction

  // a device reset returns its regions to the home and aborts its region message
  function void link_fell(int d);
    forget(d);
    foreach (owner_seen[r])
    if (owner_seen[r] == owner_of_instance(inst_id_t'(d)) ||
        model.home_owner[r] == owner_of_instance(inst_id_t'(d))) begin
      owner_seen[r] = OwnerHome;
      model.home_owner[r] = OwnerHome;
      claim_open[r] = 0;
      owner_changed[r] = now;
    end
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk_i);
      now++;
      sample_host();
      for (int d = 0; d < Devices; d++) sample_tags(d);
      for (int d = 0; d < Devices; d++) sample_link(d);
      sample_events();
      check_ages();
    end
  endtask

  // device lines

  function longint way_key(int bank, line_t line, way_t way);
    return (longint'(bank) << 40) | (longint'(line[BankWidth+:16] % TbSets) << 8) | longint'(way);
  endfunction

  function void sample_tags(int d);
    if (port[d].rst_n !== 1'b1) begin
      ways[d].delete();
      held[d].delete();
      where[d].delete();
      dirty_left[d].delete();
      return;
    end
    for (int b = 0; b < Banks; b++) begin
      tag_obs_t obs = port[d].tag_obs[b];
      longint key;
      line_state_e was;
      if (obs.valid !== 1'b1) continue;
      key = way_key(b, obs.line, obs.way);
      was = held[d].exists(obs.line) ? held[d][obs.line] : StI;
      if (tracing)
        trace(obs.line, $sformatf("device %0d tag %s to %s", d, was.name(), obs.state.name()));
      if (fallback != null && obs.state inside {StE, StM} && !(was inside {StE, StM}))
        fallback.took(d, obs.line, now);
      if (obs.state == StP) dirty_left[d].delete(obs.line);
      if (ways[d].exists(key)) begin
        line_t old = ways[d][key].line;
        if (ways[d][key].state == StM && (old != obs.line || obs.state != StM))
          dirty_left[d][old] = now;
        if (where[d].exists(old) && where[d][old] == key) begin
          held[d].delete(old);
          where[d].delete(old);
        end
        ways[d].delete(key);
      end
      if (obs.state != StI) begin
        ways[d][key] = '{line: obs.line, state: obs.state};
        held[d][obs.line] = obs.state;
        where[d][obs.line] = key;
      end
    end
  endfunction

  // no device keeps a copy granted before a host write once the write has its B

  function void sample_host();
    if (host.rst_ni !== 1'b1) begin
      foreach (host_aw[id]) host_aw[id].delete();
      host_w_wait.delete();
      host_w_done = 0;
      return;
    end
    if (host.aw_valid === 1'b1 && host.aw_ready === 1'b1) begin
      tb_home_host_write w = new;
      w.line = host.aw.addr[AddrWidth-1:LineOffsetWidth];
      w.legal = host.aw.len == 0 && host.aw.size == 3'd6 && host.aw.burst == BurstIncr;
      w.accepted = -1;
      host_aw[host.aw.id].push_back(w);
      host_w_wait.push_back(w);
      for (int n = 1; n <= int'(host.aw.len); n++) host_w_wait.push_back(w);
    end
    if (host.w_valid === 1'b1 && host.w_ready === 1'b1) host_w_done++;
    while (host_w_wait.size() != 0 && host_w_done != 0) begin
      tb_home_host_write w = host_w_wait.pop_front();
      host_w_done--;
      w.accepted = now;
    end
    if (host.b_valid === 1'b1 && host.b_ready === 1'b1 && host_aw[host.b.id].size() != 0) begin
      tb_home_host_write w = host_aw[host.b.id].pop_front();
      if (w.legal && host.b.resp == RespOkay && w.accepted >= 0) begin
        host_writes_checked++;
        for (int d = 0; d < Devices; d++)
        if (holds(d, w.line) && last_go[d].exists(w.line) && last_go[d][w.line] < w.accepted)
          error(d, $sformatf(
                "host write of line %h, accepted in cycle %0d, has its B while the device still holds the line granted in cycle %0d",
                w.line,
                w.accepted,
                last_go[d][w.line]
                ));
      end
    end
  endfunction

  // link messages of one position, the RSP before the SNP of the same cycle

  function void sample_link(int d);
    virtual chc_link_if l = port[d];
    bit up = l.link_active === 1'b1;
    if (!up) begin
      if (active[d]) link_fell(d);
      active[d] = 0;
      down_cycles[d]++;

      // the home sees the fall through one flop, so it may still send in the first cycle
      if (down_cycles[d] > 1 && (l.rsp_valid === 1'b1 || l.fdat_valid === 1'b1 ||
                                 l.snp_valid === 1'b1 || l.req_credit === 1'b1 ||
                                 l.edat_credit === 1'b1 || l.srsp_credit === 1'b1))
        error(d, $sformatf("home sends a message or credit %0d cycles after link_active fell",
                           down_cycles[d]));
      return;
    end
    active[d] = 1;
    down_cycles[d] = 0;

    if (l.req_credit === 1'b1) req_credits_given[d]++;
    if (l.srsp_credit === 1'b1) srsp_credits_back[d]++;
    if (srsp_credits_back[d] >= srsp_sent[d] + SrspCredits) srsp_data_held[d].delete();
    if (l.rsp_credit === 1'b1) rsp_credits[d]++;
    if (l.fdat_credit === 1'b1) fdat_credits[d]++;
    if (l.snp_credit === 1'b1) snp_credits[d]++;

    if (l.req_valid === 1'b1) take_req(d, l.req_msg, l.edat_valid === 1'b1, l.edat_msg);
    if (l.srsp_valid === 1'b1) take_srsp(d, l.srsp_msg);
    if (tracing && l.fdat_valid === 1'b1 && requests[d].exists(int'(l.fdat_msg.tag)))
      trace(requests[d][int'(l.fdat_msg.tag)].line,
            $sformatf("home sends fill data %s to device %0d", line_head(l.fdat_msg.data), d));
    if (l.rsp_valid === 1'b1) take_rsp(d, l.rsp_msg);
    if (l.fdat_valid === 1'b1) begin
      if (fdat_credits[d] <= 0) error(d, "FDAT sent without a credit from the device");
      fdat_credits[d]--;
    end
    if (l.snp_valid === 1'b1) take_snp(d, l.snp_msg);
    if (snp_credits[d] == 0 && snoops[d].size() != 0) snp_credit_zero_cycles++;
  endfunction

  // a DirtyEvict without its data beat is dropped by the home and never answered
  function void take_req(int d, req_msg_t req, bit with_edat, dat_msg_t edat);
    int tag = int'(req.tag);
    req_count[d][int'(req.op)]++;
    if (tracing && req.op <= ReqDirtyEvict)
      trace(req.addr, $sformatf("device %0d sends %s (tag %0d)%s", d, req.op.name(), tag,
                                with_edat ? {" with ", line_head(edat.data)} : ""));
    if (req.op == ReqDirtyEvict && !with_edat) return;
    if (req.op == ReqDirtyEvict) begin
      dirty_left[d].delete(req.addr);
      if (fallback != null) fallback.sent_data(d, req.addr, edat.data, '1, now, "DirtyEvict");
    end
    case (req.op)
      ReqRdShared, ReqRdOwn: begin
        req_rec_t r;
        r.line = req.addr;
        r.op = req.op;
        r.sent = now;
        requests[d][tag] = r;
      end
      ReqCleanEvict, ReqDirtyEvict: begin
        req_rec_t r;
        r.line = req.addr;
        r.op = req.op;
        r.sent = now;
        evictions[d][tag] = r;
        eviction_of[d][req.addr] = tag;
      end
      ReqRegionClaim, ReqRegionRelease: take_region_msg(d, req);
      default: ;
    endcase
  endfunction

  // the outcome that the home's record gives, worked out in arrival order
  function void take_region_msg(int d, req_msg_t req);
    region_rec_t m;
    owner_t me = owner_of_instance(inst_id_t'(d));
    m.claim = req.op == ReqRegionClaim;
    m.region = region_t'(req.addr);
    m.sent = now;
    if (m.claim) begin
      m.expect_err = owner_seen[m.region] != OwnerHome && owner_seen[m.region] != me;
      if (!m.expect_err) begin
        owner_seen[m.region] = me;
        claim_open[m.region] = 1;
      end
    end else begin
      m.expect_err = owner_seen[m.region] != me;
      if (!m.expect_err) owner_seen[m.region] = OwnerHome;
    end
    region_msgs[d].push_back(m);
  endfunction

  function void take_srsp(int d, srsp_msg_t srsp);
    int tag = int'(srsp.tag);
    if (srsp.has_data) srsp_data[d]++;
    srsp_sent[d]++;
    if (!snoops[d].exists(tag)) return;
    if (tracing)
      trace(snoops[d][tag].line, $sformatf("device %0d answers %s %s%s", d,
                                           snoops[d][tag].op.name(), srsp.op.name(),
                                           srsp.has_data ? {" with ", line_head(srsp.data)} : ""));
    if (srsp.has_data) begin
      dirty_left[d].delete(snoops[d][tag].line);
      srsp_data_held[d][snoops[d][tag].line] = 1;
      if (fallback != null)
        fallback.sent_data(d, snoops[d][tag].line, srsp.data, '1, now,
                           $sformatf("%s answer to %s", srsp.op.name(), snoops[d][tag].op.name()));
    end
    if (snoop_of[d].exists(snoops[d][tag].line) && snoop_of[d][snoops[d][tag].line] == tag)
      snoop_of[d].delete(snoops[d][tag].line);
    snoops[d].delete(tag);
  endfunction

  function void take_rsp(int d, rsp_msg_t rsp);
    int tag = int'(rsp.tag);
    if (rsp_credits[d] <= 0) error(d, $sformatf("%s sent without a credit from the device", rsp.op.name()));
    rsp_credits[d]--;
    case (rsp.op)
      RspGo, RspGoErr: begin
        req_rec_t r;
        if (!requests[d].exists(tag)) begin
          error(d, $sformatf("%s for tracker %0d, which has no request open", rsp.op.name(), tag));
          return;
        end
        r = requests[d][tag];
        requests[d].delete(tag);
        if (tracing)
          trace(r.line, $sformatf("home sends %s %s to device %0d for %s (tag %0d)",
                                  rsp.op.name(), rsp.grant.name(), d, r.op.name(), tag));
        if (rsp.op == RspGoErr) begin
          go_err_count[d]++;
          last_go_err[d][r.line] = now;
          check_go_err(d, r);
          return;
        end
        go_count[d]++;
        go_latency_sum += longint'(now - r.sent);
        go_latency_count++;
        if (now - r.sent > go_latency_max) go_latency_max = now - r.sent;
        if (now - r.sent > 200) go_latency_slow++;
        if (memory != null && memory.ar_time.exists(r.line) && memory.r_time.exists(r.line) &&
            memory.ar_time[r.line] >= r.sent && memory.r_time[r.line] <= now) begin
          to_ar_sum += longint'(memory.ar_time[r.line] - r.sent);
          ar_to_r_sum += longint'(memory.r_time[r.line] - memory.ar_time[r.line]);
          r_to_go_sum += longint'(now - memory.r_time[r.line]);
          split_count++;
        end
        check_go(d, r, rsp);
        last_go[d][r.line] = now;
        last_grant[d][r.line] = rsp.grant;
      end
      RspWbAck: begin
        req_rec_t r;
        wback_count[d]++;
        if (!evictions[d].exists(tag)) begin
          error(d, $sformatf("WbAck for entry %0d, which has no eviction open", tag));
          return;
        end
        r = evictions[d][tag];
        evictions[d].delete(tag);
        if (tracing)
          trace(r.line, $sformatf("home sends WbAck to device %0d for %s (tag %0d)", d,
                                  r.op.name(), tag));
        if (eviction_of[d].exists(r.line) && eviction_of[d][r.line] == tag)
          eviction_of[d].delete(r.line);
      end
      RspRegionAck: take_region_ack(d, rsp);
      default: error(d, $sformatf("reserved RSP opcode %0d", rsp.op));
    endcase
  endfunction

  // a request sent after the RegionAck that made its region a device's is refused, one sent
  // after the RegionAck that gave it back is served, and one sent earlier may get either
  function bit must_refuse(req_rec_t r);
    region_t region = line_region(r.line);
    return line_in_window(r.line, cfg.hbm_base) && model.home_owner[region] != OwnerHome &&
        r.sent > owner_changed[region];
  endfunction

  function bit may_refuse(req_rec_t r);
    region_t region = line_region(r.line);
    if (!line_in_window(r.line, cfg.hbm_base)) return 0;
    return model.home_owner[region] != OwnerHome || claim_open[region] ||
        r.sent <= owner_changed[region];
  endfunction

  function void check_go_err(int d, req_rec_t r);
    if (may_refuse(r) || read_failed.exists(r.line)) return;
    error(d, $sformatf(
          "GO_ERR for %s of line %h, whose region the home owns and whose memory read did not fail",
          r.op.name(),
          r.line
          ));
  endfunction

  function void check_go(int d, req_rec_t r, rsp_msg_t rsp);
    if (must_refuse(r))
      error(d, $sformatf(
            "GO for %s of line %h in region %0d, sent in cycle %0d after device %0d's RegionAck of cycle %0d",
            r.op.name(),
            r.line,
            line_region(
                r.line
            ),
            r.sent,
            model.home_owner[line_region(
                r.line
            )] & 3,
            owner_changed[line_region(
                r.line
            )]
            ));
    if (r.op == ReqRdOwn && rsp.grant != GrantE)
      error(d, $sformatf("RdOwn of line %h granted S", r.line));
    if (snoop_of[d].exists(r.line))
      error(d, $sformatf(
            "GO for line %h while the snoop with tag %h of that line to the same device is unanswered",
            r.line,
            snoop_of[d][r.line]
            ));
    if (eviction_of[d].exists(r.line))
      error(d, $sformatf("GO for line %h while its writeback from the device is pending", r.line));
  endfunction

  function void take_region_ack(int d, rsp_msg_t rsp);
    region_rec_t m;
    region_acks[d]++;
    if (region_msgs[d].size() == 0) begin
      error(d, "RegionAck with no region message open");
      return;
    end
    m = region_msgs[d].pop_front();
    if (rsp.err) region_refusals[d]++;
    if (rsp.err != m.expect_err)
      error(d, $sformatf(
            "RegionAck err %0d for the %s of region %0d, expected %0d",
            rsp.err,
            m.claim ? "claim" : "release",
            m.region,
            m.expect_err
            ));
    if (rsp.err) return;
    claim_open[m.region] = 0;
    owner_changed[m.region] = now;
    model.home_owner[m.region] = m.claim ? owner_of_instance(inst_id_t'(d)) : OwnerHome;
  endfunction

  function void take_snp(int d, snp_msg_t snp);
    int tag = int'(snp.tag);
    snp_rec_t s;
    if (snp_credits[d] <= 0) error(d, "SNP sent without a credit from the device");
    snp_credits[d]--;
    if (snp.op == 2'd3) begin
      error(d, "SNP with the reserved opcode");
      return;
    end
    snp_count[d][int'(snp.op)]++;
    if (snp.op == SnpProbe) probes_since_reset++;
    if (snoops[d].exists(tag))
      error(d, $sformatf(
            "snoop tag %h sent again while its snoop of line %h is unanswered",
            tag,
            snoops[d][tag].line
            ));
    if (snoop_of[d].exists(snp.addr))
      error(d, $sformatf(
            "second snoop of line %h to the device while the one with tag %h is unanswered",
            snp.addr,
            snoop_of[d][snp.addr]
            ));
    if (eviction_of[d].exists(snp.addr) && snp.op != SnpProbe) begin
      snoop_meets_eviction++;
      stale_since_reset++;
    end
    foreach (requests[d][t]) if (requests[d][t].line == snp.addr) snoop_before_go++;
    s.line = snp.addr;
    s.op = snp_op_e'(snp.op);
    s.sent = now;
    if (tracing)
      trace(snp.addr, $sformatf("home sends %s to device %0d (tag %h)", s.op.name(), d, tag));
    snoops[d][tag] = s;
    if (watched.exists(snp.addr)) snoop_history[snp.addr].push_back('{dev: d, op: s.op, sent: now});
    snoop_of[d][snp.addr] = tag;
  endfunction

  // every snoop is answered in bounded time
  function void check_ages();
    for (int d = 0; d < Devices; d++) begin
      if (d == RawDevice && raw != null && raw.holding_snoops) continue;
      foreach (snoops[d][tag]) begin
        int unsigned age = int'(now - snoops[d][tag].sent);
        if (age > max_snoop_age) max_snoop_age = age;
        if (age == cfg.snoop_limit)
          error(d, $sformatf(
                "snoop %s of line %h (tag %h) unanswered after %0d cycles",
                snoops[d][tag].op.name(),
                snoops[d][tag].line,
                tag,
                age
                ));
      end
    end
  endfunction

  function void sample_events();
    if (ctl.rst_n !== 1'b1) return;
    for (int s = 0; s < Slices; s++) begin
      slice_evt_t e = ctl.evt[s];
      bit pulses[10];
      if ($isunknown(e)) continue;
      pulses = '{e.back_inval, e.recall, e.stale, e.go_err, e.back_inval_evict, e.chained,
                 e.host_probe, e.host_inval, e.set_locked, e.table_full};
      foreach (pulses[k])
      if (pulses[k]) begin
        evt_count[s][k]++;
        evt_since_reset[k]++;
      end
    end
  endfunction

  function void clear_latency();
    go_latency_sum = 0;
    go_latency_count = 0;
    go_latency_max = 0;
    go_latency_slow = 0;
    to_ar_sum = 0;
    ar_to_r_sum = 0;
    r_to_go_sum = 0;
    split_count = 0;
  endfunction

  function void watch(line_t line);
    watched[line] = 1;
    snoop_history[line].delete();
  endfunction

  // snoops of a watched line so far, such as "0:SnpData 2:SnpInv"
  function string snoops_of(line_t line);
    string text = "";
    if (!snoop_history.exists(line)) return text;
    foreach (snoop_history[line][k])
    text = {text, text == "" ? "" : " ", $sformatf("%0d:%s", snoop_history[line][k].dev,
                                                     snoop_history[line][k].op.name())};
    return text;
  endfunction

  function longint unsigned snp_total(snp_op_e op);
    longint unsigned total = 0;
    for (int d = 0; d < Devices; d++) total += snp_count[d][int'(op)];
    return total;
  endfunction

  function void dump();
    for (int d = 0; d < Devices; d++) begin
      foreach (requests[d][t])
      $display("link %0d: %s of line %h (tracker %0d) open since %0d", d,
               requests[d][t].op.name(), requests[d][t].line, t, requests[d][t].sent);
      foreach (evictions[d][t])
      $display("link %0d: %s of line %h (entry %0d) open since %0d", d,
               evictions[d][t].op.name(), evictions[d][t].line, t, evictions[d][t].sent);
      foreach (snoops[d][t])
      $display("link %0d: %s of line %h (tag %h) open since %0d", d, snoops[d][t].op.name(),
               snoops[d][t].line, t, snoops[d][t].sent);
      foreach (region_msgs[d][k])
      $display("link %0d: %s of region %0d open since %0d", d,
               region_msgs[d][k].claim ? "claim" : "release", region_msgs[d][k].region,
               region_msgs[d][k].sent);
    end
  endfunction

  function void report();
    for (int d = 0; d < Devices; d++)
    $display(
        "link %0d: RdShared %0d RdOwn %0d CleanEvict %0d DirtyEvict %0d, GO %0d GO_ERR %0d WbAck %0d, SnpInv %0d SnpData %0d SnpProbe %0d, data answers %0d, region acks %0d (%0d refused)",
        d, req_count[d][0], req_count[d][1], req_count[d][2], req_count[d][3], go_count[d],
        go_err_count[d], wback_count[d], snp_count[d][0], snp_count[d][1], snp_count[d][2],
        srsp_data[d], region_acks[d], region_refusals[d]);
    for (int s = 0; s < Slices; s++) begin
      string line = "";
      for (int e = 0; e < 10; e++) line = {line, $sformatf(" %s %0d", evt_name(e), evt_count[s][e])};
      $display("slice %0d events:%s", s, line);
    end
    $display(
        "links: %0d snoops met a pending eviction, %0d snoops reached a device ahead of its GO, %0d host writes checked, longest snoop %0d cycles",
        snoop_meets_eviction, snoop_before_go, host_writes_checked, max_snoop_age);
    if (go_latency_count != 0)
      $display("links: REQ to GO %0d cycles on average, %0d at most, %0d over 200, of %0d requests",
               go_latency_sum / go_latency_count, go_latency_max, go_latency_slow, go_latency_count);
    if (split_count != 0)
      $display("links: of which REQ to AR %0d, AR to R %0d, R to GO %0d on average over %0d memory reads",
               to_ar_sum / split_count, ar_to_r_sum / split_count, r_to_go_sum / split_count,
               split_count);
  endfunction

endclass
