// hbm behind the four instances' axi4 masters
class chc_hbm_model;

  localparam int Ports = Devices;

  typedef struct {
    axi_id_t id;
    longint due;
    axi_resp_e resp;
    line_t line;
  } write_rsp_t;

  typedef struct {
    axi_id_t id;
    longint due;
    axi_resp_e resp;
    data_t data;
    logic last;
    line_t line;
  } read_rsp_t;

  virtual chc_hbm_if vif;
  chc_bhome home;
  chc_home_cfg cfg;
  chc_mem mem;
  longint cycle_count;

  axi_ax_t aw_q[Ports][$];
  axi_w_t w_q[Ports][$];
  int aw_beat[Ports];
  write_rsp_t b_pending[Ports][$];
  read_rsp_t r_pending[Ports][$];
  bit b_busy[Ports];
  bit r_busy[Ports];

  longint unsigned reads;
  longint unsigned writes;

  // lines whose next read or write is answered with the given error
  axi_resp_e read_faults[line_t];
  axi_resp_e write_faults[line_t];

  // responses of these lines are held until the given cycle, so that a test can time them
  longint read_release[line_t];
  longint write_release[line_t];

  // master requests left waiting at the last edge, which must hold
  bit aw_held[Ports];
  bit w_held[Ports];
  bit ar_held[Ports];
  axi_ax_t aw_last[Ports];
  axi_w_t w_last[Ports];
  axi_ax_t ar_last[Ports];

  function new(virtual chc_hbm_if vif, chc_bhome home);
    this.vif  = vif;
    this.home = home;
    this.cfg  = home.cfg;
    this.mem  = home.mem;
    for (int port = 0; port < Ports; port++) begin
      vif.aw_ready[port] = 1'b0;
      vif.w_ready[port]  = 1'b0;
      vif.ar_ready[port] = 1'b0;
      vif.b_valid[port]  = 1'b0;
      vif.r_valid[port]  = 1'b0;
    end
  endfunction

  function int outstanding(int port);
    return aw_q[port].size() + b_pending[port].size() + r_pending[port].size() + int'(b_busy[port]) +
        int'(r_busy[port]);
  endfunction

  function void fail_next_read(line_t line, axi_resp_e resp);
    read_faults[line] = resp;
  endfunction

  function void fail_next_write(line_t line, axi_resp_e resp);
    write_faults[line] = resp;
  endfunction

  function void port_reset(int port);
    aw_q[port].delete();
    w_q[port].delete();
    aw_beat[port] = 0;
    b_pending[port].delete();
    r_pending[port].delete();
    b_busy[port] = 0;
    r_busy[port] = 0;
  endfunction

  function void error(int port, string msg);
    home.report_error($sformatf("hbm port %0d: %s", port, msg));
  endfunction

  function longint due();
    return cycle_count + cfg.hbm_latency + $urandom_range(cfg.hbm_jitter, 0);
  endfunction

  // only the owning instance reaches a region, with single-beat line accesses
  function void check_request(int port, axi_ax_t ax, string kind);
    line_t line = ax.addr[AddrWidth-1:LineOffsetWidth];
    if (ax.addr[LineOffsetWidth-1:0] != '0 || ax.size != 3'd6 || ax.len != 8'd0 ||
        ax.burst != BurstIncr)
      error(port, $sformatf(
            "%s at %h is not a single-beat line access (len %0d size %0d)",
            kind,
            ax.addr,
            ax.len,
            ax.size
            ));
    if (!mem.in_window(line)) begin
      error(port, $sformatf("%s at %h outside the window", kind, ax.addr));
    end else if (home.owner_of_region(line_region(line)) != port) begin
      error(port, $sformatf(
            "%s at %h in region %0d, owned by agent %0d",
            kind,
            ax.addr,
            line_region(
                line
            ),
            home.owner_of_region(
                line_region(line)
            )
            ));
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk_i);
      cycle_count++;
      for (int port = 0; port < Ports; port++) sample (port);
      @(negedge vif.clk_i);
      for (int port = 0; port < Ports; port++) drive(port);
    end
  endtask

  function void sample (int port);
    if (vif.rst_n[port] !== 1'b1) begin
      if (vif.aw_valid[port] === 1'b1 || vif.w_valid[port] === 1'b1 ||
          vif.ar_valid[port] === 1'b1 || vif.b_ready[port] === 1'b1 || vif.r_ready[port] === 1'b1)
        error(port, "valid or ready high while the instance is in reset");
      port_reset(port);
      aw_held[port] = 0;
      w_held[port]  = 0;
      ar_held[port] = 0;
      return;
    end
    if ($isunknown(
            {
              vif.aw_valid[port],
              vif.w_valid[port],
              vif.ar_valid[port],
              vif.b_ready[port],
              vif.r_ready[port]
            }
        ))
      error(port, "unknown valid or ready");
    check_held(port);
    if (vif.aw_valid[port] && vif.aw_ready[port]) begin
      check_request(port, vif.aw[port], "write");
      if (write_open(port, vif.aw[port].id))
        error(port, $sformatf("second write outstanding on id %0d", vif.aw[port].id));
      aw_q[port].push_back(vif.aw[port]);
    end
    if (vif.w_valid[port] && vif.w_ready[port]) w_q[port].push_back(vif.w[port]);
    if (vif.ar_valid[port] && vif.ar_ready[port]) begin
      axi_ax_t ar = vif.ar[port];
      check_request(port, ar, "read");
      if (read_open(port, ar.id))
        error(port, $sformatf("second read outstanding on id %0d", ar.id));
      for (int beat = 0; beat <= int'(ar.len); beat++) begin
        read_rsp_t rsp;
        line_t line = ar.addr[AddrWidth-1:LineOffsetWidth] + line_t'(beat);
        rsp.id   = ar.id;
        rsp.due  = due();
        rsp.last = beat == int'(ar.len);
        rsp.data = mem.read(line);
        rsp.line = line;
        rsp.resp = RespOkay;
        if (read_faults.exists(line)) begin
          rsp.resp = read_faults[line];
          read_faults.delete(line);
        end else if ($urandom_range(99) < cfg.hbm_rd_err_pct) begin
          rsp.resp = RespSlvErr;
        end
        if (rsp.resp != RespOkay) begin
          rsp.data = '0;
          foreach (home.observers[i]) home.observers[i].hbm_error(port, 1'b0, line);
        end
        r_pending[port].push_back(rsp);
        reads++;
      end
    end
    if (vif.b_valid[port] && vif.b_ready[port]) b_busy[port] = 0;
    if (vif.r_valid[port] && vif.r_ready[port]) r_busy[port] = 0;
  endfunction

  // a request stays valid and stable until it is taken
  function void check_held(int port);
    if (aw_held[port] && (vif.aw_valid[port] !== 1'b1 || vif.aw[port] !== aw_last[port]))
      error(port, "AW dropped or changed before it was taken");
    if (w_held[port] && (vif.w_valid[port] !== 1'b1 || vif.w[port] !== w_last[port]))
      error(port, "W dropped or changed before it was taken");
    if (ar_held[port] && (vif.ar_valid[port] !== 1'b1 || vif.ar[port] !== ar_last[port]))
      error(port, "AR dropped or changed before it was taken");
    aw_held[port] = vif.aw_valid[port] && !vif.aw_ready[port];
    w_held[port]  = vif.w_valid[port] && !vif.w_ready[port];
    ar_held[port] = vif.ar_valid[port] && !vif.ar_ready[port];
    aw_last[port] = vif.aw[port];
    w_last[port]  = vif.w[port];
    ar_last[port] = vif.ar[port];
  endfunction

  function void drive(int port);
    int pick;

    if (vif.rst_n[port] !== 1'b1) begin
      vif.aw_ready[port] = 1'b0;
      vif.w_ready[port]  = 1'b0;
      vif.ar_ready[port] = 1'b0;
      vif.b_valid[port]  = 1'b0;
      vif.r_valid[port]  = 1'b0;
      return;
    end

    // write beats meet their address in order
    while (aw_q[port].size() != 0 && w_q[port].size() != 0) begin
      axi_ax_t aw = aw_q[port][0];
      axi_w_t w = w_q[port].pop_front();
      line_t line = aw.addr[AddrWidth-1:LineOffsetWidth] + line_t'(aw_beat[port]);
      bit last = aw_beat[port] == int'(aw.len);
      axi_resp_e resp = $urandom_range(99) < cfg.hbm_wr_err_pct ? RespSlvErr : RespOkay;
      bit fail;
      if (write_faults.exists(line)) begin
        resp = write_faults[line];
        write_faults.delete(line);
      end
      fail = resp != RespOkay;
      if (w.last !== last)
        error(port, $sformatf("write beat %0d of %h with last %b", aw_beat[port], aw.addr, w.last));
      if (fail) foreach (home.observers[i]) home.observers[i].hbm_error(port, 1'b1, line);
      else mem.write(line, w.data, w.strb);
      writes++;
      if (last) begin
        write_rsp_t rsp;
        rsp.id   = aw.id;
        rsp.due  = due();
        rsp.resp = resp;
        rsp.line = line;
        b_pending[port].push_back(rsp);
        void'(aw_q[port].pop_front());
        aw_beat[port] = 0;
      end else begin
        aw_beat[port]++;
      end
    end

    // responses in any order across ids, in order within one id
    if (!b_busy[port]) begin
      pick = pick_write(port);
      vif.b_valid[port] = 1'b0;
      if (pick >= 0) begin
        vif.b_valid[port] = 1'b1;
        vif.b[port].id = b_pending[port][pick].id;
        vif.b[port].resp = b_pending[port][pick].resp;
        b_pending[port].delete(pick);
        b_busy[port] = 1;
      end
    end
    if (!r_busy[port]) begin
      pick = pick_read(port);
      vif.r_valid[port] = 1'b0;
      if (pick >= 0) begin
        vif.r_valid[port] = 1'b1;
        vif.r[port].id = r_pending[port][pick].id;
        vif.r[port].data = r_pending[port][pick].data;
        vif.r[port].resp = r_pending[port][pick].resp;
        vif.r[port].last = r_pending[port][pick].last;
        r_pending[port].delete(pick);
        r_busy[port] = 1;
      end
    end

    vif.aw_ready[port] = $urandom_range(99) < cfg.hbm_ready_pct;
    vif.w_ready[port]  = $urandom_range(99) < cfg.hbm_ready_pct;
    vif.ar_ready[port] = $urandom_range(99) < cfg.hbm_ready_pct;
  endfunction

  function bit held(bit write, line_t line);
    if (write) return write_release.exists(line) && write_release[line] > cycle_count;
    return read_release.exists(line) && read_release[line] > cycle_count;
  endfunction

  // one read and one write at most per id
  function bit read_open(int port, axi_id_t id);
    for (int i = 0; i < r_pending[port].size(); i++) if (r_pending[port][i].id == id) return 1;
    return r_busy[port] && vif.r[port].id == id;
  endfunction

  function bit write_open(int port, axi_id_t id);
    for (int i = 0; i < aw_q[port].size(); i++) if (aw_q[port][i].id == id) return 1;
    for (int i = 0; i < b_pending[port].size(); i++) if (b_pending[port][i].id == id) return 1;
    return b_busy[port] && vif.b[port].id == id;
  endfunction

  function int pick_write(int port);
    int ready[$];
    for (int i = 0; i < b_pending[port].size(); i++) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (b_pending[port][j].id == b_pending[port][i].id) older = 1;
      if (!older && b_pending[port][i].due <= cycle_count && !held(1'b1, b_pending[port][i].line))
        ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function int pick_read(int port);
    int ready[$];
    for (int i = 0; i < r_pending[port].size(); i++) begin
      bit older = 0;
      for (int j = 0; j < i; j++) if (r_pending[port][j].id == r_pending[port][i].id) older = 1;
      if (!older && r_pending[port][i].due <= cycle_count && !held(1'b0, r_pending[port][i].line))
        ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

endclass
