class hport_copy;
  line_state_e state;
  data_t data;
endclass

class hport_tracker;
  int dev;
  int tag;
  req_op_e op;
  line_t line;
  bit forced;
  bit write_after;
  data_t write_data;
  longint t_queued;
  longint t_sent = -1;
  longint t_done = -1;
  bit done;
  bit go_err;
  grant_e grant;
  data_t data;
  bit must_drop;
endclass

class hport_table_entry;
  int dev;
  int tag;
  line_t line;
  bit dirty;
  data_t data;
  bit snooped;
  longint t_sent = -1;
  longint t_done = -1;
  bit done;
endclass

class hport_snoop;
  int dev;
  snp_msg_t msg;
  longint t_recv;
  srsp_msg_t rsp;
  bit raw;
  longint due;
  longint t_answer = -1;
  bit answered;
  bit overdraw;
endclass

class hport_message;
  bit req_valid;
  req_msg_t req;
  bit edat_valid;
  dat_msg_t edat;
  hport_tracker trk;
  hport_table_entry wbt;
  longint not_before;
  bit overdraw;
endclass

// one device at the message level, with its own lines, trackers and table entries
class hport_dev;

  // the home may still drive a message or credit in the first cycle that link_active is low
  localparam int FallSlack = 0;

  int dev;
  hport_env env;
  hport_cfg cfg;
  virtual hport_link_if vif;

  bit active;
  longint t_rise = -1;
  longint t_fall = -1;
  longint falls;

  // credits this device holds toward the home
  int req_credits;
  int edat_credits;
  int srsp_credits;
  longint req_pulses;
  longint edat_pulses;
  longint srsp_pulses;
  longint req_sent;
  longint edat_sent;
  longint srsp_sent;
  longint t_first_credit = -1;
  longint t_first_req = -1;

  // messages sent with no credit of their channel left
  longint req_overdrawn;
  longint srsp_overdrawn;
  longint t_overdraw = -1;
  bit overdraw_srsp;
  bit overdraw_raced;
  int overdraw_sends;

  // credits the home holds toward this device
  int home_rsp;
  int home_fdat;
  int home_snp;
  longint rsp_owed[$];
  longint fdat_owed[$];
  longint snp_owed[$];
  bit withhold_rsp;
  bit withhold_fdat;
  bit withhold_snp;
  int give_rsp;
  int give_fdat;
  int give_snp;
  int initial_delay = 1;
  int credit_delay;

  hport_copy lines[line_t];
  hport_tracker trk[Trackers];
  hport_table_entry wbt[TableEntries];
  hport_message out_q[$];
  hport_snoop srsp_q[$];
  hport_snoop snoops[$];
  hport_tracker finished[$];

  // scripting
  bit hold_line[line_t];
  bit hold_all;
  bit evict_on_snoop[line_t];
  bit junk_line[line_t];
  int snp_delay;

  int region_open;
  bit region_err;
  longint t_region_ack = -1;
  int region_acks;
  longint dropped_after_fall;

  function new(int dev, hport_env env, hport_cfg cfg, virtual hport_link_if vif);
    this.dev = dev;
    this.env = env;
    this.cfg = cfg;
    this.vif = vif;
    snp_delay = cfg.snp_delay;
    credit_delay = cfg.credit_delay;
    give_rsp = cfg.rsp_credits;
    give_fdat = cfg.fdat_credits;
    give_snp = cfg.snp_credits;
    clear();
  endfunction

  function void clear();
    req_credits = 0;
    edat_credits = 0;
    srsp_credits = 0;
    req_pulses = 0;
    edat_pulses = 0;
    srsp_pulses = 0;
    req_sent = 0;
    edat_sent = 0;
    srsp_sent = 0;
    t_first_credit = -1;
    t_first_req = -1;
    req_overdrawn = 0;
    srsp_overdrawn = 0;
    t_overdraw = -1;
    overdraw_srsp = 0;
    overdraw_raced = 0;
    overdraw_sends = 0;
    home_rsp = 0;
    home_fdat = 0;
    home_snp = 0;
    rsp_owed.delete();
    fdat_owed.delete();
    snp_owed.delete();
    lines.delete();
    foreach (trk[i]) trk[i] = null;
    foreach (wbt[i]) wbt[i] = null;
    out_q.delete();
    srsp_q.delete();
    hold_line.delete();
    evict_on_snoop.delete();
    junk_line.delete();
    hold_all = 0;
    region_open = 0;
  endfunction

  function void error(string msg);
    env.error($sformatf("device %0d: %s", dev, msg));
  endfunction

  // link state

  function void fall();
    if (!active) return;
    active = 0;
    t_fall = env.cycle + 1;
    falls++;
    clear();
  endfunction

  function void rise();
    if (active) return;
    active = 1;
    t_rise = env.cycle + 1;
    clear();
    repeat (give_rsp) rsp_owed.push_back(t_rise + initial_delay);
    repeat (give_fdat) fdat_owed.push_back(t_rise + initial_delay);
    repeat (give_snp) snp_owed.push_back(t_rise + initial_delay);
  endfunction

  // messages from the tests

  function int free_trk();
    for (int i = 0; i < Trackers; i++) begin
      int tag = (i + 7 * dev) % Trackers;
      if (trk[tag] == null) return tag;
    end
    return -1;
  endfunction

  function int free_wbt();
    for (int i = 0; i < TableEntries; i++) begin
      int tag = (i + 11 * dev) % TableEntries;
      if (wbt[tag] == null) return tag;
    end
    return -1;
  endfunction

  // a forced request leaves the device's copy of the line as it is
  function hport_tracker request(req_op_e op, line_t line, bit forced = 0, bit write_after = 1,
                                 int delay = 0, bit stray_edat = 0);
    hport_tracker t = new();
    hport_message m = new();
    int tag = free_trk();
    t.dev = dev;
    t.op = op;
    t.line = line;
    t.forced = forced;
    t.write_after = write_after;
    t.write_data = hport_random_data();
    t.t_queued = env.cycle;
    if (tag < 0) begin
      error("no free tracker");
      return t;
    end
    t.tag = tag;
    trk[tag] = t;
    if (!forced) lines.delete(line);
    m.req_valid = 1;
    m.req = '{op: op, addr: line, tag: TrackerWidth'(tag)};
    m.edat_valid = stray_edat;
    m.edat = '{tag: TrackerWidth'(tag), data: hport_random_data()};
    m.trk = t;
    m.not_before = env.cycle + delay;
    out_q.push_back(m);
    return t;
  endfunction

  // eviction by line state
  function hport_table_entry evict(line_t line, bit stray_edat = 0, int delay = 0);
    hport_table_entry w = new();
    hport_message m = new();
    int tag = free_wbt();
    w.dev  = dev;
    w.line = line;
    if (!lines.exists(line)) begin
      error($sformatf("eviction of line %h, which the device does not hold", line));
      return w;
    end
    if (tag < 0) begin
      error("no free table entry");
      return w;
    end
    w.tag   = tag;
    w.dirty = lines[line].state == StM;
    w.data  = lines[line].data;
    lines.delete(line);
    wbt[tag] = w;
    m.req_valid = 1;
    m.req = '{op: w.dirty ? ReqDirtyEvict : ReqCleanEvict, addr: line, tag: TrackerWidth'(tag)};
    m.edat_valid = w.dirty || stray_edat;
    m.edat = '{tag: TrackerWidth'(tag), data: w.dirty ? w.data : hport_random_data()};
    m.wbt = w;
    m.not_before = env.cycle + delay;
    out_q.push_back(m);
    return w;
  endfunction

  // eviction regardless of line state
  function hport_table_entry force_evict(line_t line, bit dirty, data_t data);
    hport_table_entry w = new();
    hport_message m = new();
    int tag = free_wbt();
    w.dev   = dev;
    w.line  = line;
    w.dirty = dirty;
    w.data  = data;
    if (tag < 0) begin
      error("no free table entry");
      return w;
    end
    w.tag = tag;
    lines.delete(line);
    wbt[tag] = w;
    m.req_valid = 1;
    m.req = '{op: dirty ? ReqDirtyEvict : ReqCleanEvict, addr: line, tag: TrackerWidth'(tag)};
    m.edat_valid = dirty;
    m.edat = '{tag: TrackerWidth'(tag), data: data};
    m.wbt = w;
    m.not_before = env.cycle;
    out_q.push_back(m);
    return w;
  endfunction

  // an overdrawn message waits until its channel has no credit left and then goes without one
  function void raw(bit req_valid, req_msg_t req, bit edat_valid, dat_msg_t edat, int delay = 0,
                    bit overdraw = 0, bit front = 0);
    hport_message m = new();
    m.req_valid = req_valid;
    m.req = req;
    m.edat_valid = edat_valid;
    m.edat = edat;
    m.not_before = env.cycle + delay;
    m.overdraw = overdraw;
    if (front) out_q.push_front(m);
    else out_q.push_back(m);
  endfunction

  function void raw_srsp(srsp_msg_t msg, bit overdraw = 0);
    hport_snoop s = new();
    s.dev = dev;
    s.raw = 1;
    s.rsp = msg;
    s.due = env.cycle;
    s.overdraw = overdraw;
    srsp_q.push_back(s);
  endfunction

  function void region(req_op_e op, region_t region);
    hport_message m = new();
    m.req_valid = 1;
    m.req = '{op: op, addr: line_t'(region), tag: '0};
    m.not_before = env.cycle;
    region_open++;
    region_err   = 0;
    t_region_ack = -1;
    out_q.push_back(m);
  endfunction

  // dirty data in a way or the table
  function bit dirty_data(line_t line, output data_t data);
    foreach (wbt[i])
    if (wbt[i] != null && wbt[i].line == line && wbt[i].dirty && !wbt[i].snooped) begin
      data = wbt[i].data;
      return 1;
    end
    if (lines.exists(line) && lines[line].state == StM) begin
      data = lines[line].data;
      return 1;
    end
    return 0;
  endfunction

  function line_state_e state_of(line_t line);
    if (!lines.exists(line)) return StI;
    return lines[line].state;
  endfunction

  function void hold(line_t line);
    hold_line[line] = 1;
  endfunction

  function void release_line(line_t line);
    hold_line.delete(line);
  endfunction

  function bit quiet();
    if (out_q.size() != 0 || srsp_q.size() != 0 || region_open != 0) return 0;
    foreach (trk[i]) if (trk[i] != null && !trk[i].must_drop) return 0;
    foreach (wbt[i]) if (wbt[i] != null) return 0;
    return 1;
  endfunction

  function bit credits_home();
    return req_credits == int'(ReqCredits) && edat_credits == int'(EdatCredits) &&
        srsp_credits == int'(SrspCredits);
  endfunction

  // falling edge

  function void drive(longint cycle);
    vif.req_valid   = 1'b0;
    vif.edat_valid  = 1'b0;
    vif.srsp_valid  = 1'b0;
    vif.rsp_credit  = 1'b0;
    vif.fdat_credit = 1'b0;
    vif.snp_credit  = 1'b0;
    vif.link_active = active;
    if (!active) return;

    // messages behind a waiting overdrawn message go on, to spend the credits it waits for
    if (out_q.size() != 0 && out_q[0].not_before <= cycle) begin
      int pick = 0;
      hport_message m = out_q[0];
      bit go;
      if (m.overdraw) begin
        go = (!m.req_valid || req_credits == 0) && (!m.edat_valid || edat_credits == 0);
        if (!go && out_q.size() > 1 && !out_q[1].overdraw && out_q[1].not_before <= cycle) begin
          pick = 1;
          m = out_q[1];
        end
      end
      if (!m.overdraw)
        go = (!m.req_valid || req_credits > 0) && (!m.edat_valid || edat_credits > 0);
      if (go) begin
        out_q.delete(pick);
        if (m.overdraw) begin
          t_overdraw = cycle;
          overdraw_srsp = 0;
          overdraw_sends++;
        end
        if (m.req_valid) begin
          vif.req_valid = 1'b1;
          vif.req_msg   = m.req;
          if (m.overdraw) req_overdrawn++;
          else begin
            req_credits--;
            req_sent++;
          end
        end
        if (m.edat_valid) begin
          vif.edat_valid = 1'b1;
          vif.edat_msg   = m.edat;
          if (!m.overdraw) begin
            edat_credits--;
            edat_sent++;
          end
        end
        if (m.trk != null) m.trk.t_sent = cycle;
        if (m.wbt != null) m.wbt.t_sent = cycle;
        env.trace($sformatf(
                  "dev %0d REQ %0d op %0d line %h tag %0d%s",
                  dev,
                  m.req_valid,
                  m.req.op,
                  m.req.addr,
                  m.req.tag,
                  m.edat_valid ? " with EDAT" : ""
                  ));
      end
    end

    foreach (srsp_q[i]) begin
      hport_snoop s = srsp_q[i];
      if (s.due > cycle || (!s.raw && (hold_all || hold_line.exists(s.msg.addr)))) continue;
      if (s.overdraw ? srsp_credits != 0 : srsp_credits == 0) continue;
      vif.srsp_valid = 1'b1;
      vif.srsp_msg   = s.rsp;
      if (s.overdraw) begin
        srsp_overdrawn++;
        t_overdraw = cycle;
        overdraw_srsp = 1;
        overdraw_sends++;
      end else begin
        srsp_credits--;
        srsp_sent++;
      end
      s.answered = 1;
      s.t_answer = cycle;
      if (!s.raw) snp_owed.push_back(cycle);
      srsp_q.delete(i);
      env.trace($sformatf(
                "dev %0d SRSP op %0d data %0d tag %h%s",
                dev,
                s.rsp.op,
                s.rsp.has_data,
                s.rsp.tag,
                s.overdraw ? " without a credit" : ""
                ));
      break;
    end

    if (!withhold_rsp && rsp_owed.size() != 0 && rsp_owed[0] <= cycle) begin
      void'(rsp_owed.pop_front());
      vif.rsp_credit = 1'b1;
      home_rsp++;
    end
    if (!withhold_fdat && fdat_owed.size() != 0 && fdat_owed[0] <= cycle) begin
      void'(fdat_owed.pop_front());
      vif.fdat_credit = 1'b1;
      home_fdat++;
    end
    if (!withhold_snp && snp_owed.size() != 0 && snp_owed[0] <= cycle) begin
      void'(snp_owed.pop_front());
      vif.snp_credit = 1'b1;
      home_snp++;
    end
  endfunction

  // late in the cycle

  function void sample (longint cycle, bit in_reset);
    bit go_took_fdat;
    if (in_reset || !active) begin
      if (vif.rsp_valid !== 1'b0 || vif.fdat_valid !== 1'b0 || vif.snp_valid !== 1'b0 ||
          vif.req_credit !== 1'b0 || vif.edat_credit !== 1'b0 || vif.srsp_credit !== 1'b0) begin
        if (in_reset) error("message or credit from the home in reset");
        else if (cycle <= t_fall + FallSlack) dropped_after_fall++;
        else
          error($sformatf(
                "message or credit from the home %0d cycles after the link fell", cycle - t_fall));
      end
      return;
    end
    if ($isunknown(
            {
              vif.rsp_valid,
              vif.fdat_valid,
              vif.snp_valid,
              vif.req_credit,
              vif.edat_credit,
              vif.srsp_credit
            }
        )) begin
      error("unknown valid or credit from the home");
      return;
    end

    if (vif.req_credit || vif.edat_credit || vif.srsp_credit) begin
      if (t_first_credit < 0) begin
        t_first_credit = cycle;
        env.on_first_credit(dev, cycle);
      end
    end
    // a credit pulse in the cycle of an overdrawn message or the next one may count as given before
    // it, so the message may be legal for the home; a REQ is then counted as sent with that credit
    if (t_overdraw >= 0 && (cycle == t_overdraw || cycle == t_overdraw + 1) && !overdraw_raced) begin
      if (!overdraw_srsp && vif.req_credit) begin
        overdraw_raced = 1;
        req_overdrawn--;
        req_sent++;
        req_credits--;
      end
      if (overdraw_srsp && vif.srsp_credit) overdraw_raced = 1;
    end
    if (vif.req_credit) begin
      if (t_first_req < 0) t_first_req = cycle;
      req_credits++;
      req_pulses++;
      if (req_credits > int'(ReqCredits)) error($sformatf("holds %0d REQ credits", req_credits));
    end
    if (vif.edat_credit) begin
      edat_credits++;
      edat_pulses++;
      if (edat_credits > int'(EdatCredits))
        error($sformatf("holds %0d EDAT credits", edat_credits));
    end
    if (vif.srsp_credit) begin
      srsp_credits++;
      srsp_pulses++;
      if (srsp_credits > int'(SrspCredits))
        error($sformatf("holds %0d SRSP credits", srsp_credits));
    end

    go_took_fdat = 0;
    if (vif.rsp_valid) begin
      if (home_rsp <= 0)
        error($sformatf(
              "RSP op %0d tag %0d sent without an RSP credit", vif.rsp_msg.op, vif.rsp_msg.tag));
      else home_rsp--;
      rsp_owed.push_back(cycle + credit_delay);
      go_took_fdat = take_rsp(cycle, vif.rsp_msg, vif.fdat_valid, vif.fdat_msg);
    end
    if (vif.fdat_valid) begin
      if (home_fdat <= 0)
        error($sformatf("FDAT tag %0d sent without an FDAT credit", vif.fdat_msg.tag));
      else home_fdat--;
      fdat_owed.push_back(cycle + credit_delay);
      if (!go_took_fdat)
        error($sformatf("FDAT tag %0d without its GO in the same cycle", vif.fdat_msg.tag));
    end
    if (vif.snp_valid) begin
      if (home_snp <= 0)
        error($sformatf("SNP for line %h sent without an SNP credit", vif.snp_msg.addr));
      else home_snp--;
      take_snp(cycle, vif.snp_msg);
    end
  endfunction

  function bit take_rsp(longint cycle, rsp_msg_t msg, bit fdat_valid, dat_msg_t fdat);
    hport_tracker t;
    hport_table_entry w;
    env.trace($sformatf(
              "dev %0d RSP op %0d grant %0d err %0d tag %0d%s",
              dev,
              msg.op,
              msg.grant,
              msg.err,
              msg.tag,
              fdat_valid ? " with FDAT" : ""
              ));
    case (msg.op)
      RspGo, RspGoErr: begin
        t = trk[msg.tag];
        if (t == null || t.t_sent < 0 || t.t_sent >= cycle) begin
          error($sformatf("%s for tag %0d, which has no request outstanding", msg.op.name(), msg.tag
                ));
          return fdat_valid && fdat.tag == msg.tag;
        end
        if (t.must_drop)
          error($sformatf(
                "%s for tag %0d, whose request the home had to drop", msg.op.name(), msg.tag));
        trk[msg.tag] = null;
        t.done = 1;
        t.t_done = cycle;
        finished.push_back(t);
        if (msg.op == RspGoErr) begin
          t.go_err = 1;
          if (fdat_valid && fdat.tag == msg.tag) begin
            error($sformatf("GO_ERR for tag %0d with a data beat", msg.tag));
            return 1;
          end
          if (!t.forced) lines.delete(t.line);
          return 0;
        end
        t.grant = msg.grant;
        if (!fdat_valid || fdat.tag != msg.tag) begin
          error($sformatf("GO for tag %0d without its FDAT in the same cycle", msg.tag));
          return 0;
        end
        t.data = fdat.data;
        begin
          hport_copy l = new();
          if (t.op == ReqRdOwn) begin
            if (msg.grant != GrantE) error($sformatf("RdOwn of line %h granted S", t.line));
            l.state = t.write_after ? StM : StE;
            l.data  = t.write_after ? t.write_data : fdat.data;
          end else begin
            l.state = msg.grant == GrantE ? StE : StS;
            l.data  = fdat.data;
          end
          lines[t.line] = l;
        end
        return 1;
      end
      RspWbAck: begin
        w = wbt[msg.tag];
        if (w == null || w.t_sent < 0 || w.t_sent >= cycle) begin
          error($sformatf("WbAck for tag %0d, which has no eviction outstanding", msg.tag));
        end else begin
          wbt[msg.tag] = null;
          w.done = 1;
          w.t_done = cycle;
        end
      end
      RspRegionAck: begin
        if (region_open == 0) begin
          error("RegionAck with no region message outstanding");
        end else begin
          region_open--;
          region_acks++;
          region_err   = msg.err;
          t_region_ack = cycle;
          env.on_region_ack(dev, cycle);
        end
      end
      default: error($sformatf("RSP with the reserved opcode %0d", msg.op));
    endcase
    return 0;
  endfunction

  function void take_snp(longint cycle, snp_msg_t msg);
    hport_snoop s = new();
    line_t line = msg.addr;
    s.dev = dev;
    s.msg = msg;
    s.t_recv = cycle;
    env.trace($sformatf("dev %0d SNP op %0d line %h tag %h", dev, msg.op, msg.addr, msg.tag));
    if (msg.op == 2'd3) begin
      error($sformatf("SNP with the reserved opcode for line %h", line));
      snp_owed.push_back(cycle + 1);
      return;
    end
    if (snp_tag_slice(msg.tag) != line_slice(line))
      error($sformatf(
            "snoop of line %h (slice %0d) carries tag %h of slice %0d",
            line,
            line_slice(
                line
            ),
            msg.tag,
            snp_tag_slice(
                msg.tag
            )
            ));
    if (evict_on_snoop.exists(line) && lines.exists(line)) begin
      evict_on_snoop.delete(line);
      env.on_evict_on_snoop(dev, evict(line));
    end
    s.rsp = answer(msg.op, line, msg.tag);
    if (junk_line.exists(line) && !s.rsp.has_data) begin
      s.rsp.has_data = 1'b1;
      s.rsp.data = hport_random_data();
    end
    s.due = cycle + snp_delay;
    snoops.push_back(s);
    srsp_q.push_back(s);
    env.on_snoop(s);
  endfunction

  // snoop answer, table before way
  function srsp_msg_t answer(snp_op_e op, line_t line, snp_tag_t tag);
    srsp_msg_t rsp = '{op: SrspRspI, has_data: 1'b0, tag: tag, data: '0};
    foreach (wbt[i]) begin
      if (wbt[i] == null || wbt[i].line != line) continue;
      if (wbt[i].dirty && !wbt[i].snooped) begin
        rsp.has_data = 1'b1;
        rsp.data = wbt[i].data;
        if (op == SnpProbe) rsp.op = SrspRspV;
        else wbt[i].snooped = 1;
      end
      return rsp;
    end
    if (!lines.exists(line)) return rsp;
    if (lines[line].state == StM) begin
      rsp.has_data = 1'b1;
      rsp.data = lines[line].data;
    end
    case (op)
      SnpInv:  lines.delete(line);
      SnpData: begin
        rsp.op = SrspRspS;
        lines[line].state = StS;
      end
      default: rsp.op = SrspRspV;
    endcase
    return rsp;
  endfunction

endclass
