// scripted link driver in the place of device 3, which also sends what no state expects. Its
// lines stay clean, and it answers snoops as a device does.
class tb_home_raw;

  typedef struct {
    req_msg_t req;
    bit with_edat;
    dat_msg_t edat;
    bit edat_only;
    longint due;
  } out_t;

  typedef struct {
    line_t line;
    req_op_e op;
    longint sent;
    bit go;
    bit data_in;
    grant_e grant;
    data_t data;
  } request_t;

  typedef struct {
    snp_msg_t snp;
    longint due;
  } snoop_t;

  virtual chc_link_if vif;
  chc_model model;
  longint now;
  bit enabled;
  string name = "raw link";

  // credits that the driver holds toward the home, and credits owed back to it
  int req_credits;
  int edat_credits;
  int srsp_credits;
  int rsp_owed;
  int fdat_owed;
  int snp_owed;
  int rsp_given;
  int fdat_given;
  int snp_given;
  int initial_left;
  bit hold_rsp_credits;
  bit hold_fdat_credits;
  bit hold_snp_credits;
  int unsigned credits_to_give = 8;

  // snoop answers, held while a test asks
  int unsigned snoop_delay = 2;
  bit holding_snoops;
  snoop_t snoop_q[$];
  srsp_msg_t srsp_q[$];

  out_t out_q[$];
  request_t requests[int];
  line_state_e lines[line_t];
  int evictions[int];

  // what arrived, for the tests
  rsp_msg_t rsp_log[$];
  longint rsp_time[$];
  snp_msg_t snp_log[$];
  longint snp_time[$];
  longint unsigned req_credits_seen;
  longint unsigned edat_credits_seen;
  longint unsigned srsp_credits_seen;
  int unsigned errors;

  bit trace;

  function new(virtual chc_link_if vif, chc_model model);
    this.vif = vif;
    this.model = model;
    trace = $test$plusargs("RAW_TRACE");
    idle();
    vif.link_active = 1'b0;
  endfunction

  function void error(string msg);
    errors++;
    model.error($sformatf("%s cycle %0d: %s", name, now, msg));
  endfunction

  function void idle();
    vif.req_valid <= 1'b0;
    vif.req_msg <= '0;
    vif.edat_valid <= 1'b0;
    vif.edat_msg <= '0;
    vif.srsp_valid <= 1'b0;
    vif.srsp_msg <= '0;
    vif.rsp_credit <= 1'b0;
    vif.fdat_credit <= 1'b0;
    vif.snp_credit <= 1'b0;
  endfunction

  function bit holds(line_t line);
    return lines.exists(line) && lines[line] inside {StS, StE};
  endfunction

  function void clear();
    req_credits = 0;
    edat_credits = 0;
    srsp_credits = 0;
    rsp_owed = 0;
    fdat_owed = 0;
    snp_owed = 0;
    rsp_given = 0;
    fdat_given = 0;
    snp_given = 0;
    snoop_q.delete();
    srsp_q.delete();
    out_q.delete();
    requests.delete();
    lines.delete();
    evictions.delete();
  endfunction

  // the link comes up as a device's does after its init walk
  task start();
    clear();
    enabled = 1;
    vif.rst_n = 1'b1;
    @(posedge vif.clk_i);
    vif.link_active <= 1'b1;
    initial_left = credits_to_give;
  endtask

  task stop();
    vif.link_active <= 1'b0;
    vif.rst_n = 1'b0;
    enabled = 0;
    @(posedge vif.clk_i);
    clear();
  endtask

  // messages

  function void send(req_op_e op, line_t line, int tag, longint due = 0);
    out_t o;
    o.due = due;
    o.req.op = op;
    o.req.addr = line;
    o.req.tag = TrackerWidth'(tag);
    if (op inside {ReqRdShared, ReqRdOwn}) begin
      request_t r;
      r.line = line;
      r.op = op;
      r.sent = -1;
      requests[tag] = r;
    end
    if (op inside {ReqCleanEvict, ReqDirtyEvict}) evictions[tag] = 1;
    out_q.push_back(o);
  endfunction

  function void send_raw(logic [2:0] op, line_t line, int tag);
    out_t o;
    o.req.op = req_op_e'(op);
    o.req.addr = line;
    o.req.tag = TrackerWidth'(tag);
    out_q.push_back(o);
  endfunction

  // a request or CleanEvict with an EDAT beat beside it, which no DirtyEvict claims
  function void send_with_orphan(req_op_e op, line_t line, int tag, data_t data);
    send(op, line, tag);
    out_q[$].with_edat = 1;
    out_q[$].edat.tag = TrackerWidth'(tag);
    out_q[$].edat.data = data;
  endfunction

  function void send_dirty(line_t line, int tag, data_t data);
    out_t o;
    o.req.op = ReqDirtyEvict;
    o.req.addr = line;
    o.req.tag = TrackerWidth'(tag);
    o.with_edat = 1;
    o.edat.tag = TrackerWidth'(tag);
    o.edat.data = data;
    evictions[tag] = 1;
    out_q.push_back(o);
  endfunction

  function void send_edat_only(int tag, data_t data);
    out_t o;
    o.edat_only = 1;
    o.edat.tag = TrackerWidth'(tag);
    o.edat.data = data;
    out_q.push_back(o);
  endfunction

  function void send_region(bit claim, region_t region);
    out_t o;
    o.req.op = claim ? ReqRegionClaim : ReqRegionRelease;
    o.req.addr = line_t'(region);
    o.req.tag = '0;
    out_q.push_back(o);
  endfunction

  function void send_srsp(srsp_op_e op, bit has_data, snp_tag_t tag, data_t data);
    srsp_msg_t s;
    s.op = op;
    s.has_data = has_data;
    s.tag = tag;
    s.data = data;
    srsp_q.push_back(s);
  endfunction

  function bit request_done(int tag);
    return !requests.exists(tag);
  endfunction

  function bit idle_now();
    return out_q.size() == 0 && requests.size() == 0 && evictions.size() == 0 &&
        snoop_q.size() == 0 && srsp_q.size() == 0;
  endfunction

  task wait_credits(int unsigned req, int unsigned srsp = 0);
    while (req_credits < req || srsp_credits < srsp) @(posedge vif.clk_i);
  endtask

  // clocking

  task run();
    forever begin
      @(posedge vif.clk_i);
      now++;
      if (!enabled) continue;
      sample();
      drive();
    end
  endtask

  function void sample();
    if (trace && (vif.req_credit === 1'b1 || vif.edat_credit === 1'b1 || vif.srsp_credit === 1'b1))
      $display("%s cycle %0d: credits REQ %b EDAT %b SRSP %b", name, now, vif.req_credit,
               vif.edat_credit, vif.srsp_credit);
    if (vif.req_credit === 1'b1) begin
      req_credits++;
      req_credits_seen++;
    end
    if (vif.edat_credit === 1'b1) begin
      edat_credits++;
      edat_credits_seen++;
    end
    if (vif.srsp_credit === 1'b1) begin
      srsp_credits++;
      srsp_credits_seen++;
    end
    if (req_credits > 63 || edat_credits > 63 || srsp_credits > 63)
      error($sformatf("home gave more than 63 credits (REQ %0d EDAT %0d SRSP %0d)", req_credits,
                      edat_credits, srsp_credits));

    // an RSP is applied before a SNP of the same cycle
    if (vif.rsp_valid === 1'b1) take_rsp(vif.rsp_msg);
    if (vif.fdat_valid === 1'b1) take_fdat(vif.fdat_msg);
    if (vif.snp_valid === 1'b1) take_snp(vif.snp_msg);
  endfunction

  function void take_rsp(rsp_msg_t rsp);
    int tag = int'(rsp.tag);
    if (trace) $display("%s cycle %0d: %s tag %0d", name, now, rsp.op.name(), tag);
    rsp_log.push_back(rsp);
    rsp_time.push_back(now);
    if (rsp_given <= 0) error($sformatf("RSP %s without a credit", rsp.op.name()));
    rsp_given--;
    rsp_owed++;
    case (rsp.op)
      RspGo: begin
        if (!requests.exists(tag) || requests[tag].go) begin
          error($sformatf("GO for tracker %0d with no request open", tag));
          return;
        end
        requests[tag].go = 1;
        requests[tag].grant = rsp.grant;
        finish_request(tag);
      end
      RspGoErr: begin
        if (!requests.exists(tag)) error($sformatf("GO_ERR for tracker %0d with no request open", tag));
        requests.delete(tag);
      end
      RspWbAck: begin
        if (!evictions.exists(tag)) error($sformatf("WbAck for entry %0d with no eviction open", tag));
        evictions.delete(tag);
      end
      default: ;
    endcase
  endfunction

  function void take_fdat(dat_msg_t fdat);
    int tag = int'(fdat.tag);
    if (fdat_given <= 0) error("FDAT without a credit");
    fdat_given--;
    fdat_owed++;
    if (!requests.exists(tag) || requests[tag].data_in) begin
      error($sformatf("FDAT for tracker %0d with no request waiting for data", tag));
      return;
    end
    requests[tag].data_in = 1;
    requests[tag].data = fdat.data;
    finish_request(tag);
  endfunction

  // the fill, checked by the scoreboard like any read
  function void finish_request(int tag);
    request_t r = requests[tag];
    if (!(r.go && r.data_in)) return;
    lines[r.line] = r.op == ReqRdOwn || r.grant == GrantE ? StE : StS;
    model.read_seen($sformatf("%s fill of tracker %0d", name, tag), r.line, r.data, r.sent, now);
    requests.delete(tag);
  endfunction

  function void take_snp(snp_msg_t snp);
    snoop_t s;
    if (trace) $display("%s cycle %0d: %s line %h tag %h", name, now, snp.op.name(), snp.addr, snp.tag);
    snp_log.push_back(snp);
    snp_time.push_back(now);
    if (snp_given <= 0) error("SNP without a credit");
    snp_given--;
    s.snp = snp;
    s.due = now + snoop_delay;
    snoop_q.push_back(s);
  endfunction

  // answers follow the device's rules for a clean line, and the snoop credit comes back with it
  function void answer(snp_msg_t snp);
    srsp_op_e op = SrspRspI;
    if (holds(snp.addr)) begin
      case (snp.op)
        SnpInv: lines.delete(snp.addr);
        SnpData: begin
          lines[snp.addr] = StS;
          op = SrspRspS;
        end
        default: op = SrspRspV;
      endcase
    end
    send_srsp(op, 1'b0, snp.tag, '0);
    snp_owed++;
  endfunction

  function void drive();
    out_t o;
    bit req_v = 0, edat_v = 0;

    // requests, each with the credits it needs
    if (out_q.size() != 0 && out_q[0].due <= now) begin
      o = out_q[0];
      if (o.edat_only) begin
        if (edat_credits > 0) begin
          edat_v = 1;
          edat_credits--;
          void'(out_q.pop_front());
        end
      end else if (req_credits > 0 && (!o.with_edat || edat_credits > 0)) begin
        req_v = 1;
        req_credits--;
        if (o.with_edat) begin
          edat_v = 1;
          edat_credits--;
        end
        if (o.req.op inside {ReqRdShared, ReqRdOwn} && requests.exists(int'(o.req.tag)))
          requests[int'(o.req.tag)].sent = now;
        void'(out_q.pop_front());
      end
    end
    vif.req_valid <= req_v;
    vif.req_msg <= req_v ? o.req : '0;
    vif.edat_valid <= edat_v;
    vif.edat_msg <= edat_v ? o.edat : '0;

    // snoop answers need no REQ credit
    if (!holding_snoops)
      while (snoop_q.size() != 0 && snoop_q[0].due <= now) answer(snoop_q.pop_front().snp);
    if (srsp_q.size() != 0 && srsp_credits > 0) begin
      vif.srsp_valid <= 1'b1;
      vif.srsp_msg <= srsp_q.pop_front();
      srsp_credits--;
    end else begin
      vif.srsp_valid <= 1'b0;
    end

    // initial credits first, then one per message taken
    if (initial_left > 0) begin
      vif.rsp_credit <= 1'b1;
      vif.fdat_credit <= 1'b1;
      vif.snp_credit <= 1'b1;
      rsp_given++;
      fdat_given++;
      snp_given++;
      initial_left--;
    end else begin
      bit r = rsp_owed > 0 && !hold_rsp_credits;
      bit f = fdat_owed > 0 && !hold_fdat_credits;
      bit s = snp_owed > 0 && !hold_snp_credits;
      vif.rsp_credit <= r;
      vif.fdat_credit <= f;
      vif.snp_credit <= s;
      if (r) begin
        rsp_owed--;
        rsp_given++;
      end
      if (f) begin
        fdat_owed--;
        fdat_given++;
      end
      if (s) begin
        snp_owed--;
        snp_given++;
      end
    end
  endfunction

endclass
