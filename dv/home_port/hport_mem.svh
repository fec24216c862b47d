class hport_mem_op;
  bit write;
  int slice;
  mem_id_t id;
  line_t line;
  bit hbm;
  data_t data;
  strb_t strb;
  axi_resp_e resp;
  longint t_addr;
  longint t_data = -1;
  longint t_rsp = -1;
  longint due;
  bit victim;
endclass

// a write takes effect only when its B is taken, and B can come very late, so a read that the
// home lets pass a write of its line returns the old data
class hport_mem;

  hport_env env;
  hport_cfg cfg;
  virtual hport_mem_if vif;

  data_t host_store[line_t];
  data_t hbm_store[line_t];
  hport_mem_op log[$];

  hport_mem_op aw_wait[Slices][$];
  axi_w_t w_early[Slices][$];
  longint w_early_t[Slices][$];
  hport_mem_op reads[Slices][$];
  hport_mem_op writes[Slices][$];
  hport_mem_op r_cur[Slices];
  hport_mem_op b_cur[Slices];
  int r_stall[Slices];
  int b_stall[Slices];

  int write_busy[line_t];
  bit rd_busy[Slices][Txns];
  bit wr_busy[Slices][Txns];

  // error injection and held responses
  axi_resp_e read_fail[line_t];
  axi_resp_e write_fail[line_t];
  bit hold_line[line_t];
  bit hold_region[region_addr_t];
  bit hold_all;

  // per-port AR handshake: blocked, or ready in every cycle
  bit ar_block[Slices];
  bit ar_always[Slices];

  // handshake stability
  bit ar_held[Slices];
  bit aw_held[Slices];
  bit w_held[Slices];
  mem_ax_t ar_last[Slices];
  mem_ax_t aw_last[Slices];
  axi_w_t w_last[Slices];

  longint unsigned host_reads;
  longint unsigned host_writes;
  longint unsigned hbm_reads;
  longint unsigned hbm_writes;

  function new(hport_env env, hport_cfg cfg, virtual hport_mem_if vif);
    this.env = env;
    this.cfg = cfg;
    this.vif = vif;
    reset();
  endfunction

  // home reset drops transfers, contents stay
  function void reset();
    for (int s = 0; s < Slices; s++) begin
      aw_wait[s].delete();
      w_early[s].delete();
      w_early_t[s].delete();
      reads[s].delete();
      writes[s].delete();
      r_cur[s]   = null;
      b_cur[s]   = null;
      r_stall[s] = 0;
      b_stall[s] = 0;
      ar_held[s] = 0;
      aw_held[s] = 0;
      w_held[s]  = 0;
      for (int i = 0; i < Txns; i++) begin
        rd_busy[s][i] = 0;
        wr_busy[s][i] = 0;
      end
    end
    write_busy.delete();
  endfunction

  function bit in_hbm(line_t line);
    return line_in_window(line, cfg.hbm_base);
  endfunction

  function data_t peek(line_t line);
    if (in_hbm(line)) begin
      if (hbm_store.exists(line)) return hbm_store[line];
    end else if (host_store.exists(line)) begin
      return host_store[line];
    end
    return hport_init_data(line);
  endfunction

  function void poke(line_t line, data_t data, strb_t strb);
    data_t merged = hport_merge(peek(line), data, strb);
    if (in_hbm(line)) hbm_store[line] = merged;
    else host_store[line] = merged;
  endfunction

  function int latency(line_t line);
    int value = in_hbm(line) ? cfg.hbm_latency : cfg.mem_latency;
    if (cfg.mem_jitter != 0) value += $urandom_range(cfg.mem_jitter, 0);
    return value;
  endfunction

  function bit pct(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function bit held(hport_mem_op op);
    return hold_all || hold_line.exists(op.line) || hold_region.exists(line_region_addr(op.line));
  endfunction

  // queries

  // victim writes are counted only on request
  function int count(line_t line, bit write, longint since, bit victims = 0);
    int n = 0;
    foreach (log[i])
    if (log[i].line == line && log[i].write == write && log[i].t_addr >= since && log[i].victim == victims)
      n++;
    return n;
  endfunction

  function hport_mem_op first_read(line_t line, longint since);
    foreach (log[i])
    if (!log[i].write && log[i].line == line && log[i].t_addr >= since) return log[i];
    return null;
  endfunction

  function int count_all(longint since);
    int n = 0;
    foreach (log[i]) if (log[i].t_addr >= since) n++;
    return n;
  endfunction

  // writes with address and data in
  function void writes_of(line_t line, longint since, ref hport_mem_op found[$],
                          input bit victims = 0);
    found.delete();
    foreach (log[i])
    if (log[i].write && log[i].line == line && log[i].t_addr >= since && log[i].t_data >= 0 &&
          log[i].victim == victims)
      found.push_back(log[i]);
  endfunction

  function bit line_write_busy(line_t line);
    return write_busy.exists(line) && write_busy[line] > 0;
  endfunction

  function int region_writes_busy(region_addr_t region);
    int n = 0;
    foreach (write_busy[line]) if (write_busy[line] > 0 && line_region_addr(line) == region) n++;
    return n;
  endfunction

  function int outstanding();
    int n = 0;
    for (int s = 0; s < Slices; s++) begin
      n += aw_wait[s].size() + w_early[s].size() + reads[s].size() + writes[s].size();
      if (r_cur[s] != null) n++;
      if (b_cur[s] != null) n++;
    end
    return n;
  endfunction

  // falling edge

  function void drive(longint cycle, bit in_reset);
    for (int s = 0; s < Slices; s++) begin
      vif.aw_ready[s] = 1'b0;
      vif.w_ready[s] = 1'b0;
      vif.ar_ready[s] = 1'b0;
      vif.r_valid[s] = 1'b0;
      vif.b_valid[s] = 1'b0;
      vif.r[s] = '0;
      vif.b[s] = '0;
      if (in_reset) continue;

      vif.aw_ready[s] = pct(cfg.mem_ready_pct);
      vif.w_ready[s]  = pct(cfg.mem_ready_pct);
      vif.ar_ready[s] = !ar_block[s] && (ar_always[s] || pct(cfg.mem_ready_pct));

      // any due read, so reads pass writes
      if (r_cur[s] == null) begin
        int due[$];
        for (int i = 0; i < reads[s].size(); i++) if (reads[s][i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          int pick = due[$urandom_range(due.size()-1, 0)];
          hport_mem_op op = reads[s][pick];
          reads[s].delete(pick);
          if (op.resp == RespOkay || op.resp == RespExOkay) op.data = peek(op.line);
          else op.data = hport_random_data();
          r_cur[s] = op;
        end
      end
      if (r_cur[s] != null) begin
        vif.r_valid[s] = 1'b1;
        vif.r[s] = '{id: r_cur[s].id, data: r_cur[s].data, resp: r_cur[s].resp, last: 1'b1};
      end

      if (b_cur[s] == null) begin
        int due[$];
        for (int i = 0; i < writes[s].size(); i++)
        if (writes[s][i].due <= cycle && !held(writes[s][i])) due.push_back(i);
        if (due.size() != 0) begin
          int pick = due[$urandom_range(due.size()-1, 0)];
          hport_mem_op op = writes[s][pick];
          writes[s].delete(pick);
          b_cur[s] = op;
        end
      end
      if (b_cur[s] != null) begin
        vif.b_valid[s] = 1'b1;
        vif.b[s] = '{id: b_cur[s].id, resp: b_cur[s].resp};
      end
    end
  endfunction

  // sample point

  function void check_ax(int s, mem_ax_t ax, bit write);
    line_t line = ax.addr[AddrWidth-1:LineOffsetWidth];
    string kind = write ? "AW" : "AR";
    if (ax.addr[LineOffsetWidth-1:0] != '0 || ax.len != 0 || ax.size != 3'd6 ||
        ax.burst != BurstIncr || ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'd0)
      env.error($sformatf(
                "memory port %0d: %s fields addr %h len %0d size %0d burst %0d lock %0d cache %b prot %0d",
                s,
                kind,
                ax.addr,
                ax.len,
                ax.size,
                ax.burst,
                ax.lock,
                ax.cache,
                ax.prot
                ));
    if (int'(line_slice(line)) != s)
      env.error($sformatf(
                "memory port %0d: %s for line %h of slice %0d", s, kind, line, line_slice(line)));
    if (line_write_busy(line))
      env.error($sformatf(
                "memory port %0d: %s id %0d for line %h while an earlier write of the line has no response",
                s,
                kind,
                ax.id,
                line
                ));
  endfunction

  function void pair(int s, hport_mem_op op, axi_w_t w, longint t_data);
    op.data   = w.data;
    op.strb   = w.strb;
    op.t_data = t_data;
    if (!w.last) env.error($sformatf("memory port %0d: W of line %h without last", s, op.line));
    if (w.strb != AllBytes && !env.host_write_line(op.line))
      env.error($sformatf(
                "memory port %0d: write of line %h with strobes %h but no host write of it",
                s,
                op.line,
                w.strb
                ));
    op.due = (op.t_addr > t_data ? op.t_addr : t_data) + latency(op.line);
    if (cfg.b_late_pct != 0 && pct(cfg.b_late_pct))
      op.due += cfg.b_late + $urandom_range(cfg.b_late, 0);
    writes[s].push_back(op);
  endfunction

  function void sample (longint cycle, bit in_reset);
    for (int s = 0; s < Slices; s++) begin
      if (in_reset) begin
        if (vif.aw_valid[s] !== 1'b0 || vif.w_valid[s] !== 1'b0 || vif.ar_valid[s] !== 1'b0)
          env.error($sformatf("memory port %0d: valid high in reset", s));
        if (vif.b_ready[s] !== 1'b0 || vif.r_ready[s] !== 1'b0)
          env.error($sformatf("memory port %0d: B or R ready high in reset", s));
        continue;
      end
      if ($isunknown(
              {vif.aw_valid[s], vif.w_valid[s], vif.ar_valid[s], vif.b_ready[s], vif.r_ready[s]}
          )) begin
        env.error($sformatf("memory port %0d: unknown valid or ready", s));
        continue;
      end

      if (ar_held[s] && (!vif.ar_valid[s] || vif.ar[s] != ar_last[s]))
        env.error($sformatf("memory port %0d: AR dropped or changed before ready", s));
      if (aw_held[s] && (!vif.aw_valid[s] || vif.aw[s] != aw_last[s]))
        env.error($sformatf("memory port %0d: AW dropped or changed before ready", s));
      if (w_held[s] && (!vif.w_valid[s] || vif.w[s] != w_last[s]))
        env.error($sformatf("memory port %0d: W dropped or changed before ready", s));
      ar_held[s] = vif.ar_valid[s] && !vif.ar_ready[s];
      aw_held[s] = vif.aw_valid[s] && !vif.aw_ready[s];
      w_held[s]  = vif.w_valid[s] && !vif.w_ready[s];
      ar_last[s] = vif.ar[s];
      aw_last[s] = vif.aw[s];
      w_last[s]  = vif.w[s];

      if (vif.ar_valid[s] && vif.ar_ready[s]) begin
        hport_mem_op op = new();
        op.write = 0;
        op.slice = s;
        op.id = vif.ar[s].id;
        op.line = vif.ar[s].addr[AddrWidth-1:LineOffsetWidth];
        op.hbm = in_hbm(op.line);
        op.t_addr = cycle;
        op.due = cycle + latency(op.line);
        if (read_fail.exists(op.line)) op.resp = read_fail[op.line];
        else op.resp = pct(10) ? RespExOkay : RespOkay;
        check_ax(s, vif.ar[s], 0);
        if (op.id == mem_id_t'(TxnReserved))
          env.error($sformatf(
                    "memory port %0d: read of line %h with id %0d, which carries back-invalidation writes only",
                    s,
                    op.line,
                    op.id
                    ));
        if (rd_busy[s][op.id])
          env.error($sformatf("memory port %0d: second read with id %0d outstanding", s, op.id));
        rd_busy[s][op.id] = 1;
        if (op.hbm) hbm_reads++;
        else host_reads++;
        reads[s].push_back(op);
        log.push_back(op);
        env.trace($sformatf("mem %0d AR id %0d line %h", s, op.id, op.line));
      end

      if (vif.aw_valid[s] && vif.aw_ready[s]) begin
        hport_mem_op op = new();
        op.write = 1;
        op.slice = s;
        op.id = vif.aw[s].id;
        op.line = vif.aw[s].addr[AddrWidth-1:LineOffsetWidth];
        op.hbm = in_hbm(op.line);
        op.t_addr = cycle;
        op.victim = env.victims.exists(op.line);
        if (write_fail.exists(op.line)) op.resp = write_fail[op.line];
        else op.resp = pct(10) ? RespExOkay : RespOkay;
        check_ax(s, vif.aw[s], 1);
        if (op.id == mem_id_t'(TxnReserved) && !env.back_inval_line(op.line))
          env.error($sformatf(
                    "memory port %0d: write of line %h with id %0d, which is not a back-invalidation",
                    s,
                    op.line,
                    op.id
                    ));
        if (wr_busy[s][op.id])
          env.error($sformatf("memory port %0d: second write with id %0d outstanding", s, op.id));
        wr_busy[s][op.id] = 1;
        if (!write_busy.exists(op.line)) write_busy[op.line] = 0;
        write_busy[op.line]++;
        if (op.hbm) hbm_writes++;
        else host_writes++;
        log.push_back(op);
        env.trace($sformatf("mem %0d AW id %0d line %h", s, op.id, op.line));
        if (w_early[s].size() != 0) begin
          pair(s, op, w_early[s].pop_front(), w_early_t[s].pop_front());
        end else begin
          aw_wait[s].push_back(op);
        end
      end

      if (vif.w_valid[s] && vif.w_ready[s]) begin
        if (aw_wait[s].size() != 0) begin
          pair(s, aw_wait[s].pop_front(), vif.w[s], cycle);
        end else begin
          w_early[s].push_back(vif.w[s]);
          w_early_t[s].push_back(cycle);
        end
      end

      if (r_cur[s] != null) begin
        if (vif.r_ready[s]) begin
          r_cur[s].t_rsp = cycle;
          rd_busy[s][r_cur[s].id] = 0;
          r_cur[s] = null;
          r_stall[s] = 0;
        end else if (++r_stall[s] == 1000) begin
          env.error($sformatf("memory port %0d: R not taken for 1000 cycles", s));
        end
      end
      if (b_cur[s] != null) begin
        if (vif.b_ready[s]) begin
          hport_mem_op op = b_cur[s];
          op.t_rsp = cycle;
          if (op.resp == RespOkay || op.resp == RespExOkay) poke(op.line, op.data, op.strb);
          wr_busy[s][op.id] = 0;
          write_busy[op.line]--;
          if (write_busy[op.line] == 0) write_busy.delete(op.line);
          b_cur[s]   = null;
          b_stall[s] = 0;
          env.trace($sformatf("mem %0d B id %0d line %h", s, op.id, op.line));
        end else if (++b_stall[s] == 1000) begin
          env.error($sformatf("memory port %0d: B not taken for 1000 cycles", s));
        end
      end
    end
  endfunction

endclass
