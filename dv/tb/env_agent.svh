// axi4 master and protocol checker of one cluster port
class chc_axi_agent;
  virtual chc_axi_if vif;
  chc_model model;
  int inst;
  string name;

  // knobs, in percent or counts
  int unsigned r_ready_pct = 100;
  int unsigned b_ready_pct = 100;
  int unsigned addr_valid_pct = 100;
  int unsigned w_valid_pct = 100;
  int unsigned w_early_pct = 0;
  int unsigned max_reads = 128;
  int unsigned max_writes = 128;
  int unsigned max_pending = 256;
  bit record_times;

  // queues
  chc_axi_txn ar_q[$];
  chc_axi_txn aw_q[$];
  chc_axi_txn w_q[$];
  chc_axi_txn rd_out[AxiIds][$];
  chc_axi_txn wr_out[AxiIds][$];
  chc_axi_txn ar_cur;
  chc_axi_txn aw_cur;
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned pending;
  bit in_reset = 1;
  bit error_lines[line_t];

  // results
  longint done_times[$];
  longint read_bursts;
  longint write_bursts;
  longint read_beats;
  longint write_beats;
  longint slverr_beats;
  longint lock_bursts;
  longint zero_strobe_beats;
  int unsigned next_uid;

  covergroup cg_burst with function sample (
      bit write, axi_burst_e burst, logic [2:0] size, logic [7:0] len, bit lock
  );
    cp_write: coverpoint write;
    cp_burst: coverpoint burst {
      bins fixed = {BurstFixed}; bins incr = {BurstIncr}; bins wrap = {BurstWrap};
    }
    cp_size: coverpoint size {bins size[] = {[0 : 6]};}
    cp_len: coverpoint len {
      bins one = {0}; bins few = {[1 : 3]}; bins some = {[4 : 15]}; bins many = {[16 : 255]};
    }
    cp_lock: coverpoint lock;
    x_write_burst: cross cp_write, cp_burst;
    x_burst_size: cross cp_burst, cp_size;
  endgroup

  covergroup cg_response with function sample (bit write, bit slverr, bit backpressure);
    cp_write: coverpoint write;
    cp_slverr: coverpoint slverr;
    cp_backpressure: coverpoint backpressure;
    x_all: cross cp_write, cp_slverr, cp_backpressure;
  endgroup

  function new(int inst, virtual chc_axi_if vif, chc_model model);
    this.inst = inst;
    this.vif = vif;
    this.model = model;
    name = $sformatf("axi%0d", inst);
    cg_burst = new;
    cg_response = new;
  endfunction

  function void error(string msg);
    model.error($sformatf("%s cycle %0d: %s", name, model.now, msg));
  endfunction

  function bit idle();
    return pending == 0;
  endfunction

  function longint oldest_read();
    longint oldest = Never;
    foreach (rd_out[id])
    if (rd_out[id].size() != 0 && rd_out[id][0].t_addr < oldest) oldest = rd_out[id][0].t_addr;
    return oldest;
  endfunction

  function string outstanding();
    string s = "";
    foreach (rd_out[id, k]) s = {s, " ", rd_out[id][k].describe()};
    foreach (wr_out[id, k]) s = {s, " ", wr_out[id][k].describe()};
    if (ar_q.size() + aw_q.size() + w_q.size() != 0)
      s = {s, $sformatf(" queued ar %0d aw %0d w %0d", ar_q.size(), aw_q.size(), w_q.size())};
    return s;
  endfunction

  // submit

  // a read submitted first goes ahead of the queued reads
  function void submit(chc_axi_txn t, bit first = 0);
    t.uid = next_uid++;
    t.slverr.delete();
    if (t.expected_slverr.size() == t.beats()) t.slverr = t.expected_slverr;
    else
      for (int unsigned n = 0; n < t.beats(); n++)
      t.slverr.push_back(t.illegal || model.slverr_for(inst, t.beat_line(n)));
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
      t.w_early = $urandom_range(99) < w_early_pct;
    end else if (first) begin
      ar_q.push_front(t);
    end else begin
      ar_q.push_back(t);
    end
    pending++;
  endfunction

  task wait_room();
    while (pending >= max_pending) @(posedge vif.clk_i);
  endtask

  task wait_done(chc_axi_txn t);
    while (!t.complete) @(posedge vif.clk_i);
  endtask

  task wait_idle();
    while (pending != 0) @(posedge vif.clk_i);
  endtask

  // drive and sample, one pass per clock edge

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_ni !== 1'b1) begin
        if (!in_reset) lose_all();
        in_reset = 1;
        drive_idle();
        continue;
      end
      in_reset = 0;
      sample ();
      drive();
    end
  endtask

  function void drive_idle();
    vif.aw_valid <= 1'b0;
    vif.w_valid <= 1'b0;
    vif.ar_valid <= 1'b0;
    vif.r_ready <= 1'b0;
    vif.b_ready <= 1'b0;
    vif.aw <= '0;
    vif.w <= '0;
    vif.ar <= '0;
  endfunction

  // an instance reset abandons every burst in flight, as axi has no abort
  function void lose_all();
    if (ar_cur != null) ar_q.push_front(ar_cur);
    if (aw_cur != null) aw_q.push_front(aw_cur);
    ar_cur = null;
    aw_cur = null;
    foreach (rd_out[id, k]) lose(rd_out[id][k]);
    foreach (wr_out[id, k]) lose(wr_out[id][k]);
    foreach (ar_q[k]) lose(ar_q[k]);
    foreach (aw_q[k]) lose(aw_q[k]);
    foreach (w_q[k]) lose(w_q[k]);
    foreach (rd_out[id]) rd_out[id].delete();
    foreach (wr_out[id]) wr_out[id].delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    reads_open = 0;
    writes_open = 0;
    pending = 0;
  endfunction

  function void lose(chc_axi_txn t);
    t.lost = 1;
    t.complete = 1;
  endfunction

  function void sample ();
    if (vif.aw_valid && vif.aw_ready === 1'b1) accept_aw();
    if (vif.w_valid && vif.w_ready === 1'b1) accept_w();
    if (vif.ar_valid && vif.ar_ready === 1'b1) accept_ar();
    if (vif.r_valid === 1'b1 && vif.r_ready) take_r(vif.r);
    if (vif.b_valid === 1'b1 && vif.b_ready) take_b(vif.b);
  endfunction

  function void register_beat(chc_axi_txn t, int unsigned n, longint t_acc);
    chc_write_rec rec = null;
    if (!t.slverr[n] && t.strb[n] != '0)
      rec = model.add_write(inst, t.id, t.beat_line(n), t.data[n], t.strb[n], t_acc);
    t.record.push_back(rec);
  endfunction

  function void accept_aw();
    chc_axi_txn t = aw_cur;
    aw_cur = null;
    t.t_addr = model.now;
    t.accept_time = $realtime;
    wr_out[t.id].push_back(t);
    for (int unsigned n = 0; n < t.beats_sent; n++) register_beat(t, n, model.now);
    cg_burst.sample(1, t.burst, t.size, t.len, t.lock);
  endfunction

  function void accept_w();
    chc_axi_txn  t = w_q[0];
    int unsigned n = t.beats_sent;
    if (t.strb[n] == '0) zero_strobe_beats++;
    if (t.t_addr >= 0) register_beat(t, n, model.now);
    t.beats_sent++;
    if (t.beats_sent == t.beats()) void'(w_q.pop_front());
  endfunction

  function void accept_ar();
    chc_axi_txn t = ar_cur;
    ar_cur = null;
    t.t_addr = model.now;
    t.accept_time = $realtime;
    rd_out[t.id].push_back(t);
    for (int unsigned n = 0; n < t.beats(); n++) if (!t.slverr[n]) model.touch(t.beat_line(n));
    cg_burst.sample(0, t.burst, t.size, t.len, t.lock);
  endfunction

  function void take_r(axi_r_t r);
    chc_axi_txn  t;
    int unsigned n;
    axi_resp_e   expected;
    if ($isunknown(r.id)) begin
      error("R with an unknown id");
      return;
    end
    if (rd_out[r.id].size() == 0) begin
      error($sformatf("R for id %0d with no read outstanding", r.id));
      return;
    end
    t = rd_out[r.id][0];
    n = t.beats_back;
    if (r.last !== (n == t.len))
      error($sformatf("RLAST %b on beat %0d of %s", r.last, n, t.describe()));
    expected = t.slverr[n] ? RespSlvErr : RespOkay;
    if (r.resp === RespSlvErr && !t.slverr[n] && may_fail(t, n)) expected = RespSlvErr;
    if (r.resp !== expected)
      error($sformatf(
            "R resp %s on beat %0d of %s, expected %s",
            r.resp.name(),
            n,
            t.describe(),
            expected.name()
            ));
    t.rdata.push_back(r.data);
    if (r.resp === RespSlvErr) begin
      slverr_beats++;
      if (r.data !== '0)
        error($sformatf("data not zero on SLVERR beat %0d of %s", n, t.describe()));
    end else if (!t.slverr[n]) begin
      model.read_seen($sformatf("%s %s beat %0d", name, t.describe(), n), t.beat_line(n), r.data,
                      t.t_addr, model.now);
    end
    t.resp_seen.push_back(r.resp);
    t.resp_time.push_back($realtime);
    t.beats_back++;
    read_beats++;
    if (record_times) done_times.push_back(model.now);
    if (t.beats_back == t.beats()) begin
      void'(rd_out[r.id].pop_front());
      read_bursts++;
      finish(t);
      reads_open--;
    end
  endfunction

  function void take_b(axi_b_t b);
    chc_axi_txn t;
    bit any_slverr = 0;
    axi_resp_e expected;
    if ($isunknown(b.id)) begin
      error("B with an unknown id");
      return;
    end
    if (wr_out[b.id].size() == 0) begin
      error($sformatf("B for id %0d with no write outstanding", b.id));
      return;
    end
    t = wr_out[b.id][0];
    if (t.beats_sent != t.beats())
      error($sformatf("B after %0d of %0d W beats of %s", t.beats_sent, t.beats(), t.describe()));
    foreach (t.slverr[n]) any_slverr |= t.slverr[n];
    expected = any_slverr ? RespSlvErr : RespOkay;
    if (b.resp === RespSlvErr && !any_slverr)
      foreach (t.slverr[n]) if (may_fail(t, n)) expected = RespSlvErr;
    if (b.resp !== expected)
      error($sformatf("B resp %s for %s, expected %s", b.resp.name(), t.describe(), expected.name()
            ));
    t.resp_seen.push_back(b.resp);
    t.resp_time.push_back($realtime);

    // a write refused by the home or by hbm may or may not have been merged
    if (b.resp === RespOkay || any_slverr)
      foreach (t.record[n]) if (t.record[n] != null) model.write_done(t.record[n], model.now);
    void'(wr_out[b.id].pop_front());
    write_bursts++;
    write_beats += t.beats();
    if (any_slverr) slverr_beats += t.beats();
    if (record_times) for (int unsigned n = 0; n < t.beats(); n++) done_times.push_back(model.now);
    finish(t);
    writes_open--;
  endfunction

  // SLVERR that the model cannot predict: a request that the environment
  // leaves open to the caller, or a line whose hbm access failed
  function bit may_fail(chc_axi_txn t, int unsigned n);
    return t.lenient || error_lines.exists(t.beat_line(n));
  endfunction

  function void allow_error(line_t line);
    error_lines[line] = 1;
  endfunction

  function void finish(chc_axi_txn t);
    t.complete = 1;
    if (t.lock) lock_bursts++;
    cg_response.sample(t.write, t.slverr.size() != 0 && t.slverr[0],
                       t.write ? b_ready_pct < 100 : r_ready_pct < 100);
    pending--;
  endfunction

  function void drive();
    bit ar_free = !vif.ar_valid || vif.ar_ready === 1'b1;
    bit aw_free = !vif.aw_valid || vif.aw_ready === 1'b1;
    bit w_free = !vif.w_valid || vif.w_ready === 1'b1;

    if (ar_free) begin
      if (ar_q.size() != 0 && reads_open < max_reads && $urandom_range(99) < addr_valid_pct) begin
        ar_cur = ar_q.pop_front();
        reads_open++;
        vif.ar_valid <= 1'b1;
        vif.ar <= ar_cur.ax();
      end else begin
        vif.ar_valid <= 1'b0;
      end
    end

    if (aw_free) begin
      if (aw_q.size() != 0 && writes_open < max_writes && $urandom_range(99) < addr_valid_pct) begin
        aw_cur = aw_q.pop_front();
        aw_cur.addr_driven = 1;
        writes_open++;
        vif.aw_valid <= 1'b1;
        vif.aw <= aw_cur.ax();
      end else begin
        vif.aw_valid <= 1'b0;
      end
    end

    if (w_free) begin
      chc_axi_txn t = w_q.size() != 0 ? w_q[0] : null;
      if (t != null && (t.addr_driven || t.w_early) && $urandom_range(99) < w_valid_pct) begin
        axi_w_t w;
        w.data = t.data[t.beats_sent];
        w.strb = t.strb[t.beats_sent];
        w.last = t.beats_sent == t.len;
        vif.w_valid <= 1'b1;
        vif.w <= w;
      end else begin
        vif.w_valid <= 1'b0;
      end
    end

    vif.r_ready <= $urandom_range(99) < r_ready_pct;
    vif.b_ready <= $urandom_range(99) < b_ready_pct;
  endfunction

endclass
