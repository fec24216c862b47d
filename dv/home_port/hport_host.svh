class hport_host_op;
  bit write;
  axi_ax_t ax;
  data_t wdata;
  strb_t wstrb;
  int last_mode;
  longint addr_not_before;
  longint w_not_before;
  longint t_queued;
  longint t_addr = -1;
  longint t_wlast = -1;
  longint t_accept = -1;
  longint t_done = -1;
  int w_beats;
  axi_resp_e resp[$];
  data_t rdata[$];
  bit last[$];
  bit done;

  // expected response
  bit expect_set;
  bit pool;
  axi_resp_e expect_resp;
  data_t expect_data;
  bit any_data;

  function line_t line();
    return ax.addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  function bit legal();
    return ax.len == 0 && ax.size == 3'd6;
  endfunction
endclass

class hport_w_beat;
  hport_host_op op;
  axi_w_t w;
endclass

class hport_host;

  hport_env env;
  hport_cfg cfg;
  virtual hport_host_if vif;

  hport_host_op ar_q[$];
  hport_host_op aw_q[$];
  hport_w_beat w_q[$];
  hport_host_op ar_cur;
  hport_host_op aw_cur;
  hport_w_beat w_cur;

  hport_host_op rd_out[AxiIds][$];
  hport_host_op wr_out[AxiIds][$];
  hport_host_op accepted[$];
  hport_host_op finished[$];

  int reads_open;
  int writes_open;
  longint first_ready = -1;
  int max_reads_open;
  int max_writes_open;
  bit hold_r;
  bit hold_b;
  int r_ready_pct;
  int b_ready_pct;

  bit r_held;
  bit b_held;
  axi_r_t r_last;
  axi_b_t b_last;

  function new(hport_env env, hport_cfg cfg, virtual hport_host_if vif);
    this.env = env;
    this.cfg = cfg;
    this.vif = vif;
    r_ready_pct = cfg.r_ready_pct;
    b_ready_pct = cfg.b_ready_pct;
    reset();
  endfunction

  // the host masters are reset with the home
  function void reset();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_cur = null;
    aw_cur = null;
    w_cur  = null;
    for (int i = 0; i < AxiIds; i++) begin
      rd_out[i].delete();
      wr_out[i].delete();
    end
    accepted.delete();
    reads_open = 0;
    writes_open = 0;
    first_ready = -1;
    r_held = 0;
    b_held = 0;
  endfunction

  function bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && ar_cur == null &&
        aw_cur == null && w_cur == null && reads_open == 0 && writes_open == 0;
  endfunction

  function axi_ax_t make_ax(addr_t addr, axi_id_t id, int len, int size, axi_burst_e burst,
                            bit lock);
    axi_ax_t ax;
    ax.id = id;
    ax.addr = addr;
    ax.len = 8'(len);
    ax.size = 3'(size);
    ax.burst = burst;
    ax.lock = lock;
    ax.cache = 4'($urandom_range(15, 0));
    ax.prot = 3'($urandom_range(7, 0));
    return ax;
  endfunction

  function hport_host_op read(addr_t addr, axi_id_t id, int len = 0, int size = 6,
                              axi_burst_e burst = BurstIncr, bit lock = 0);
    hport_host_op op = new();
    op.write = 0;
    op.ax = make_ax(addr, id, len, size, burst, lock);
    op.t_queued = env.cycle;
    ar_q.push_back(op);
    return op;
  endfunction

  // last_mode 0 sets last on the final beat, 1 on no beat and 2 on every beat
  function hport_host_op write(addr_t addr, axi_id_t id, data_t data, strb_t strb, int len = 0,
                               int size = 6, axi_burst_e burst = BurstIncr, bit lock = 0,
                               int last_mode = 0, int w_delay = 0);
    hport_host_op op = new();
    op.write = 1;
    op.ax = make_ax(addr, id, len, size, burst, lock);
    op.wdata = data;
    op.wstrb = strb;
    op.last_mode = last_mode;
    op.t_queued = env.cycle;
    op.w_not_before = env.cycle + w_delay;
    aw_q.push_back(op);
    for (int i = 0; i <= len; i++) begin
      hport_w_beat beat = new();
      beat.op = op;
      beat.w.data = i == 0 ? data : hport_random_data();
      beat.w.strb = i == 0 ? strb : hport_random_strb();
      beat.w.last = last_mode == 2 || (last_mode == 0 && i == len);
      w_q.push_back(beat);
    end
    return op;
  endfunction

  function bit pct(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function void drive(longint cycle, bit in_reset);
    vif.ar_valid = 1'b0;
    vif.aw_valid = 1'b0;
    vif.w_valid  = 1'b0;
    vif.r_ready  = 1'b0;
    vif.b_ready  = 1'b0;
    if (in_reset) return;
    if (ar_cur == null && ar_q.size() != 0 && ar_q[0].addr_not_before <= cycle)
      ar_cur = ar_q.pop_front();
    if (aw_cur == null && aw_q.size() != 0 && aw_q[0].addr_not_before <= cycle)
      aw_cur = aw_q.pop_front();
    if (w_cur == null && w_q.size() != 0 && w_q[0].op.w_not_before <= cycle)
      w_cur = w_q.pop_front();
    if (ar_cur != null) begin
      vif.ar_valid = 1'b1;
      vif.ar = ar_cur.ax;
    end
    if (aw_cur != null) begin
      vif.aw_valid = 1'b1;
      vif.aw = aw_cur.ax;
    end
    if (w_cur != null) begin
      vif.w_valid = 1'b1;
      vif.w = w_cur.w;
    end
    vif.r_ready = !hold_r && pct(r_ready_pct);
    vif.b_ready = !hold_b && pct(b_ready_pct);
  endfunction

  function void accept(hport_host_op op, longint cycle);
    op.t_accept = cycle;
    accepted.push_back(op);
  endfunction

  function void sample (longint cycle, bit in_reset);
    if (in_reset) begin
      if (vif.aw_ready !== 1'b0 || vif.w_ready !== 1'b0 || vif.ar_ready !== 1'b0)
        env.error("host port: ready high in reset");
      if (vif.b_valid !== 1'b0 || vif.r_valid !== 1'b0)
        env.error("host port: B or R valid in reset");
      return;
    end
    if ($isunknown({vif.aw_ready, vif.w_ready, vif.ar_ready, vif.b_valid, vif.r_valid})) begin
      env.error("host port: unknown ready or valid");
      return;
    end
    if (r_held && (!vif.r_valid || vif.r != r_last))
      env.error("host port: R dropped or changed before ready");
    if (b_held && (!vif.b_valid || vif.b != b_last))
      env.error("host port: B dropped or changed before ready");
    r_held = vif.r_valid && !vif.r_ready;
    b_held = vif.b_valid && !vif.b_ready;
    r_last = vif.r;
    b_last = vif.b;
    if (first_ready < 0 && (vif.aw_ready || vif.w_ready || vif.ar_ready)) first_ready = cycle;

    if (vif.ar_valid && vif.ar_ready) begin
      ar_cur.t_addr = cycle;
      rd_out[ar_cur.ax.id].push_back(ar_cur);
      reads_open++;
      if (reads_open > max_reads_open) max_reads_open = reads_open;
      if (reads_open > HostReads)
        env.error($sformatf("host port: %0d reads accepted at once", reads_open));
      accept(ar_cur, cycle);
      env.trace($sformatf(
                "host AR id %0d addr %h len %0d size %0d",
                ar_cur.ax.id,
                ar_cur.ax.addr,
                ar_cur.ax.len,
                ar_cur.ax.size
                ));
      ar_cur = null;
    end
    if (vif.aw_valid && vif.aw_ready) begin
      aw_cur.t_addr = cycle;
      wr_out[aw_cur.ax.id].push_back(aw_cur);
      writes_open++;
      if (writes_open > max_writes_open) max_writes_open = writes_open;
      if (writes_open > HostWrites)
        env.error($sformatf("host port: %0d writes accepted at once", writes_open));
      if (aw_cur.t_wlast >= 0) accept(aw_cur, cycle);
      env.trace($sformatf(
                "host AW id %0d addr %h len %0d size %0d",
                aw_cur.ax.id,
                aw_cur.ax.addr,
                aw_cur.ax.len,
                aw_cur.ax.size
                ));
      aw_cur = null;
    end
    if (vif.w_valid && vif.w_ready) begin
      hport_host_op op = w_cur.op;
      if (op.t_addr < 0 || op.t_addr >= cycle)
        env.error($sformatf("host port: W of id %0d taken before the cycle after its AW", op.ax.id
                  ));
      op.w_beats++;
      if (op.w_beats == int'(op.ax.len) + 1) begin
        op.t_wlast = cycle;
        if (op.t_addr >= 0) accept(op, cycle);
      end
      w_cur = null;
    end

    if (vif.r_valid && vif.r_ready) take_r(vif.r, cycle);
    if (vif.b_valid && vif.b_ready) take_b(vif.b, cycle);
  endfunction

  function void take_r(axi_r_t r, longint cycle);
    hport_host_op op;
    if (rd_out[r.id].size() == 0) begin
      env.error($sformatf("host port: R with id %0d and no read outstanding", r.id));
      return;
    end
    op = rd_out[r.id][0];
    op.resp.push_back(r.resp);
    op.rdata.push_back(r.data);
    op.last.push_back(r.last);
    if (op.resp.size() == int'(op.ax.len) + 1) begin
      void'(rd_out[r.id].pop_front());
      reads_open--;
      finish(op, cycle);
    end
  endfunction

  function void take_b(axi_b_t b, longint cycle);
    hport_host_op op;
    if (wr_out[b.id].size() == 0) begin
      env.error($sformatf("host port: B with id %0d and no write outstanding", b.id));
      return;
    end
    op = wr_out[b.id][0];
    if (op.t_accept < 0 || op.t_accept >= cycle) begin
      env.error($sformatf("host port: B for id %0d before its write was accepted", b.id));
    end
    op.resp.push_back(b.resp);
    void'(wr_out[b.id].pop_front());
    writes_open--;
    finish(op, cycle);
  endfunction

  function void finish(hport_host_op op, longint cycle);
    string what = $sformatf(
        "host %s id %0d addr %h len %0d size %0d",
        op.write ? "write" : "read",
        op.ax.id,
        op.ax.addr,
        op.ax.len,
        op.ax.size
    );
    op.done   = 1;
    op.t_done = cycle;
    finished.push_back(op);
    env.trace($sformatf("%s done, resp %s", what, op.resp[0].name()));
    if (!op.write) begin
      foreach (op.last[i])
      if (op.last[i] != (i == int'(op.ax.len)))
        env.error($sformatf("%s: beat %0d has last %0d", what, i, op.last[i]));
    end
    if (!op.expect_set) return;
    foreach (op.resp[i])
    if (op.resp[i] != op.expect_resp)
      env.error(
          $sformatf(
          "%s: beat %0d answered %s, expected %s", what, i, op.resp[i].name(), op.expect_resp.name()
          ));
    if (op.write || op.any_data) return;
    if (op.expect_resp != RespOkay) begin
      foreach (op.rdata[i])
      if (op.rdata[i] != '0)
        env.error($sformatf("%s: beat %0d of an error has data %s", what, i, hport_hex(op.rdata[i])
                  ));
    end else if (op.rdata[0] != op.expect_data) begin
      env.error($sformatf(
                "%s: data %s, expected %s", what, hport_hex(op.rdata[0]), hport_hex(op.expect_data)
                ));
    end
  endfunction

endclass
