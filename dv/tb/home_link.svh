typedef class chc_bhome;

// the home's end of one device link
class chc_bhome_link;

  int dev;
  virtual chc_link_if vif;
  chc_bhome home;
  chc_home_cfg cfg;

  bit active;
  bit fell;
  bit rose;

  // credits the home holds toward the device
  int rsp_credits;
  int fdat_credits;
  int snp_credits;

  // credits the device holds toward the home
  int req_granted;
  int edat_granted;
  int srsp_granted;

  // credit pulses owed to the device, by due cycle
  longint req_pulses[$];
  longint edat_pulses[$];
  longint srsp_pulses[$];
  bit hold_req;

  // device outputs as the falling edge saw them
  logic [5:0] settled_valid;
  req_msg_t settled_req;
  srsp_msg_t settled_srsp;

  // inbound messages waiting out the latency
  home_in_t in_q[$];
  longint last_in_due;

  // outbound messages
  home_out_rsp_t rsp_q[$];
  home_out_dat_t fdat_q[$];
  home_out_snp_t snp_q[$];
  longint last_rsp_due;
  longint last_fdat_due;
  longint last_snp_due;
  longint rsp_seq_queued;
  longint rsp_seq_sent;
  longint last_go_seq[line_t];
  bit stray_rsp;

  // snoops in flight, by home snoop tag
  localparam int unsigned SnoopTags = 1 << SnoopTagWidth;
  chc_home_snoop snoops[int];
  int unsigned next_tag;

  // message counts
  longint unsigned got_req;
  longint unsigned got_edat;
  longint unsigned got_srsp;
  longint unsigned sent_rsp;
  longint unsigned sent_fdat;
  longint unsigned sent_snp;

  function new(int dev, virtual chc_link_if vif, chc_bhome home, chc_home_cfg cfg);
    this.dev  = dev;
    this.vif  = vif;
    this.home = home;
    this.cfg  = cfg;
    clear();
    vif.rsp_valid = 1'b0;
    vif.fdat_valid = 1'b0;
    vif.snp_valid = 1'b0;
    vif.req_credit = 1'b0;
    vif.edat_credit = 1'b0;
    vif.srsp_credit = 1'b0;
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b0;
    vif.apb_paddr = '0;
    vif.apb_pwdata = '0;
    vif.apb_pstrb = '0;
    vif.apb_pprot = '0;
  endfunction

  function void clear();
    rsp_credits  = 0;
    fdat_credits = 0;
    snp_credits  = 0;
    req_granted  = 0;
    edat_granted = 0;
    srsp_granted = 0;
    req_pulses.delete();
    edat_pulses.delete();
    srsp_pulses.delete();
    hold_req = 0;
    in_q.delete();
    last_in_due = 0;
    rsp_q.delete();
    fdat_q.delete();
    snp_q.delete();
    last_rsp_due   = 0;
    last_fdat_due  = 0;
    last_snp_due   = 0;
    rsp_seq_queued = 0;
    rsp_seq_sent   = 0;
    last_go_seq.delete();
    snoops.delete();
  endfunction

  function void clear_counts();
    got_req   = 0;
    got_edat  = 0;
    got_srsp  = 0;
    sent_rsp  = 0;
    sent_fdat = 0;
    sent_snp  = 0;
  endfunction

  function void trace(longint cycle, string msg);
    if (cfg.trace) $display("home %0d: link %0d %s", cycle, dev, msg);
  endfunction

  function void error(string msg);
    home.report_error($sformatf("link %0d: %s", dev, msg));
  endfunction

  function longint jitter();
    if (!cfg.jitter_on()) return 0;
    return $urandom_range(cfg.jitter, 0);
  endfunction

  function void grant_initial(longint cycle);
    repeat (cfg.req_credits) req_pulses.push_back(cycle);
    repeat (cfg.edat_credits) edat_pulses.push_back(cycle);
    repeat (cfg.srsp_credits) srsp_pulses.push_back(cycle);
  endfunction

  // rising edge: what the device drove in the cycle that ends here
  function void sample (longint cycle);
    home_in_t entry;

    if (vif.link_active !== 1'b1) begin
      if (active) fell = 1;
      active = 0;
      return;
    end
    if (!active) begin
      rose   = 1;
      active = 1;
    end

    if ($isunknown(
            {
              vif.req_valid,
              vif.edat_valid,
              vif.srsp_valid,
              vif.rsp_credit,
              vif.fdat_credit,
              vif.snp_credit
            }
        )) begin
      error("unknown valid or credit while the link is active");
      return;
    end

    // the link outputs are flops, so a sample taken after they updated at this edge differs from
    // what the falling edge saw, which is a race between this sample and the design
    if ({vif.req_valid, vif.edat_valid, vif.srsp_valid, vif.rsp_credit, vif.fdat_credit,
         vif.snp_credit} !== settled_valid || (vif.req_valid && vif.req_msg !== settled_req) ||
        (vif.srsp_valid && vif.srsp_msg !== settled_srsp)) begin
      error("link outputs sampled after they changed at the rising edge");
    end

    // credits returned by the device
    if (vif.rsp_credit) begin
      rsp_credits++;
      if (rsp_credits > int'(cfg.rsp_credits)) error("RSP credits above what the device holds");
    end
    if (vif.fdat_credit) begin
      fdat_credits++;
      if (fdat_credits > int'(cfg.fdat_credits)) error("FDAT credits above what the device holds");
    end
    if (vif.snp_credit) begin
      snp_credits++;
      if (snp_credits > int'(cfg.snp_credits)) error("SNP credits above what the device holds");
    end

    // requests and eviction data
    if (vif.req_valid) begin
      got_req++;
      if (req_granted <= 0) error($sformatf("REQ %s without a credit", vif.req_msg.op.name()));
      else req_granted--;
      trace(cycle, $sformatf(
            "REQ %s line %h tag %0d%s",
            vif.req_msg.op.name(),
            vif.req_msg.addr,
            vif.req_msg.tag,
            vif.edat_valid ? " with data" : ""
            ));
      entry = '{default: '0};
      entry.is_req = 1;
      entry.req = vif.req_msg;
      if (vif.req_msg.op == ReqDirtyEvict) begin
        if (!vif.edat_valid)
          error($sformatf("DirtyEvict of line %h without its data beat", vif.req_msg.addr));
        else if (vif.edat_msg.tag != vif.req_msg.tag)
          error($sformatf("DirtyEvict tag %0d with data tag %0d", vif.req_msg.tag, vif.edat_msg.tag
                ));
      end
      if (vif.edat_valid) begin
        entry.has_edat = 1;
        entry.edat = vif.edat_msg;
      end
      push_in(entry, cycle);
      req_pulses.push_back(cycle + cfg.credit_delay);
    end
    if (vif.edat_valid) begin
      got_edat++;
      if (edat_granted <= 0) error("EDAT without a credit");
      else edat_granted--;
      if (!(vif.req_valid && vif.req_msg.op == ReqDirtyEvict))
        error("eviction data without a DirtyEvict in the same cycle");
      edat_pulses.push_back(cycle + cfg.credit_delay);
    end

    // snoop responses
    if (vif.srsp_valid) begin
      got_srsp++;
      if (srsp_granted <= 0) error("SRSP without a credit");
      else srsp_granted--;
      if (snoops.exists(int'(vif.srsp_msg.tag)) && snoops[int'(vif.srsp_msg.tag)].t_sent > 0) begin
        home.record_snoop_latency(dev, cycle - snoops[int'(vif.srsp_msg.tag)].t_sent);
      end
      if (snoops.exists(int'(vif.srsp_msg.tag)))
        home.snoop_event(dev, snoops[int'(vif.srsp_msg.tag)].line, 1'b1, cycle);
      trace(cycle, $sformatf(
            "SRSP %s tag %0d%s",
            vif.srsp_msg.op.name(),
            vif.srsp_msg.tag,
            vif.srsp_msg.has_data ? " with data" : ""
            ));
      entry = '{default: '0};
      entry.srsp = vif.srsp_msg;
      push_in(entry, cycle);
      srsp_pulses.push_back(cycle + cfg.credit_delay);
    end
  endfunction

  function void push_in(home_in_t entry, longint cycle);
    entry.due = cycle + cfg.latency_in() + jitter();
    if (entry.due < last_in_due) entry.due = last_in_due;
    last_in_due = entry.due;
    in_q.push_back(entry);
  endfunction

  // falling edge: drive the next cycle
  function void drive(longint cycle);
    line_t sent_line;
    vif.rsp_valid = 1'b0;
    vif.fdat_valid = 1'b0;
    vif.snp_valid = 1'b0;
    vif.req_credit = 1'b0;
    vif.edat_credit = 1'b0;
    vif.srsp_credit = 1'b0;

    // outputs before the next rising edge, for the check in sample()
    settled_valid = {
      vif.req_valid, vif.edat_valid, vif.srsp_valid, vif.rsp_credit, vif.fdat_credit, vif.snp_credit
    };
    settled_req = vif.req_msg;
    settled_srsp = vif.srsp_msg;
    if (!active || vif.link_active !== 1'b1) return;
    stray_rsp = 1'b0;

    // an RSP goes out ahead of a SNP of the same cycle, which the device applies first
    if (rsp_q.size() != 0 && rsp_q[0].due <= cycle && rsp_credits > 0) begin
      vif.rsp_valid = 1'b1;
      vif.rsp_msg   = rsp_q[0].msg;
      trace(cycle + 1, $sformatf(
            "RSP %s %s err %0d tag %0d",
            rsp_q[0].msg.op.name(),
            rsp_q[0].msg.grant.name(),
            rsp_q[0].msg.err,
            rsp_q[0].msg.tag
            ));
      rsp_seq_sent = rsp_q[0].seq;
      stray_rsp = rsp_q[0].stray;
      rsp_credits--;
      sent_rsp++;
      void'(rsp_q.pop_front());
    end
    if (fdat_q.size() != 0 && fdat_q[0].due <= cycle && fdat_credits > 0) begin
      vif.fdat_valid = 1'b1;
      vif.fdat_msg   = fdat_q[0].msg;
      trace(cycle + 1, $sformatf("FDAT tag %0d data %h", fdat_q[0].msg.tag, fdat_q[0].msg.data[63:0]
            ));
      fdat_credits--;
      sent_fdat++;
      void'(fdat_q.pop_front());
    end
    if (snp_q.size() != 0 && snp_q[0].due <= cycle && snp_credits > 0 &&
        rsp_seq_sent >= snp_q[0].after_seq) begin
      vif.snp_valid = 1'b1;
      vif.snp_msg   = snp_q[0].msg;
      trace(cycle + 1, $sformatf(
            "SNP %s line %h tag %0d", snp_q[0].msg.op.name(), snp_q[0].msg.addr, snp_q[0].msg.tag));
      snp_credits--;
      sent_snp++;
      if (snoops.exists(int'(snp_q[0].msg.tag))) snoops[int'(snp_q[0].msg.tag)].t_sent = cycle + 1;
      sent_line = snp_q[0].msg.addr;
      home.snoop_event(dev, sent_line, 1'b0, cycle);
      void'(snp_q.pop_front());
    end

    // credit pulses
    if (!hold_req && req_pulses.size() != 0 && req_pulses[0] <= cycle) begin
      vif.req_credit = 1'b1;
      req_granted++;
      void'(req_pulses.pop_front());
    end
    if (edat_pulses.size() != 0 && edat_pulses[0] <= cycle) begin
      vif.edat_credit = 1'b1;
      edat_granted++;
      void'(edat_pulses.pop_front());
    end
    if (srsp_pulses.size() != 0 && srsp_pulses[0] <= cycle) begin
      vif.srsp_credit = 1'b1;
      srsp_granted++;
      void'(srsp_pulses.pop_front());
    end
  endfunction

  function longint queue_rsp(rsp_msg_t msg, line_t line, bit is_go, longint cycle, bit stray = 0);
    home_out_rsp_t entry;
    entry.msg = msg;
    entry.due = cycle + cfg.latency_out() + jitter();
    if (entry.due < last_rsp_due) entry.due = last_rsp_due;
    last_rsp_due = entry.due;
    entry.seq = ++rsp_seq_queued;
    if (is_go) last_go_seq[line] = entry.seq;
    entry.stray = stray;
    rsp_q.push_back(entry);
    return entry.due;
  endfunction

  // fill data may lead or trail its GO
  function void queue_fdat(dat_msg_t msg, longint go_due, longint cycle);
    home_out_dat_t entry;
    int skew = int'(cfg.fdat_skew);
    int offset = 0;
    if (skew > 0 && cfg.round_trip != 0) offset = -int'($urandom_range(skew, 0));
    else if (skew > 0) offset = int'($urandom_range(2 * skew, 0)) - skew;
    entry.msg = msg;
    entry.due = go_due + offset;
    if (entry.due < cycle) entry.due = cycle;
    if (entry.due < last_fdat_due) entry.due = last_fdat_due;
    last_fdat_due = entry.due;
    fdat_q.push_back(entry);
  endfunction

  // a snoop never leaves ahead of a GO for its line queued before it
  function void queue_snp(snp_msg_t msg, longint cycle);
    home_out_snp_t entry;
    entry.msg = msg;
    entry.after_seq = last_go_seq.exists(msg.addr) ? last_go_seq[msg.addr] : 0;
    entry.due = cycle + cfg.latency_out() + jitter();
    if (entry.due < last_snp_due) entry.due = last_snp_due;
    last_snp_due = entry.due;
    snp_q.push_back(entry);
  endfunction

  function snp_tag_t alloc_tag();
    for (int i = 0; i < SnoopTags; i++) begin
      int tag = (next_tag + i) % SnoopTags;
      if (!snoops.exists(tag)) begin
        next_tag = (tag + 1) % SnoopTags;
        return snp_tag_t'(tag);
      end
    end
    error("no free home snoop tag");
    return '0;
  endfunction

  function int outstanding_snoops();
    return snoops.num();
  endfunction

  function bit quiet();
    return in_q.size() == 0 && rsp_q.size() == 0 && fdat_q.size() == 0 && snp_q.size() == 0 &&
        snoops.num() == 0;
  endfunction

endclass
