// host memory and hbm behind the home's memory ports (0 to 3) and the devices' masters (4 to 7).
// A write is applied once both its AW and its W are in, and a read takes the store as it is when
// its AR is accepted, so a read can pass a write whose W is late. R and B keep order per ID only.
class tb_home_memory;

  localparam int Ports = Slices + Devices;

  typedef struct {
    int id;
    line_t line;
    longint due;
    axi_resp_e resp;
    data_t data;
  } read_t;

  typedef struct {
    int id;
    line_t line;
    longint due;
    axi_resp_e resp;
    longint accepted;
  } write_t;

  typedef struct {
    int port;
    int id;
    longint accepted;
  } open_t;

  virtual tb_home_mem_if home_vif;
  virtual chc_hbm_if dev_vif;
  chc_bhome_pkg::chc_mem mem;
  chc_model model;
  tb_home_cfg cfg;
  tb_home_fallback fallback;
  longint now;
  bit tracing;
  line_t traced;

  write_t aw_q[Ports][$];
  axi_w_t w_q[Ports][$];
  write_t b_q[Ports][$];
  read_t r_q[Ports][$];
  bit b_busy[Ports];
  bit r_busy[Ports];
  write_t b_cur[Ports];
  read_t r_cur[Ports];
  bit port_down[Ports];

  // the home's ports are reset with the home, as AXI4 has no abort
  bit home_down;

  // writes of each line from AW until B is taken, and reads by port and id until R is taken
  open_t open_writes[line_t][$];
  line_t open_reads[Ports][int][$];

  // the next read or write of these lines is answered with the given response
  axi_resp_e read_faults[line_t];
  axi_resp_e write_faults[line_t];

  // responses held back by a test until the given cycle
  longint hold_b_until;
  longint hold_r_until;
  int unsigned latency_override = 0;
  bit fixed_latency;

  // counts
  longint unsigned reads[Ports];
  longint unsigned writes[Ports];
  longint unsigned read_errors;
  longint unsigned write_errors;
  longint unsigned late_b;
  longint unsigned reads_past_writes;
  int unsigned errors;
  string first_error;

  // writes that failed, for tests that account for the lost data
  line_t failed_writes[$];

  // when the home's last read of each line was accepted and answered, for latency figures
  longint ar_time[line_t];
  longint r_time[line_t];

  function new(tb_home_cfg cfg, chc_bhome_pkg::chc_mem mem, chc_model model,
               virtual tb_home_mem_if home_vif, virtual chc_hbm_if dev_vif);
    this.cfg = cfg;
    this.mem = mem;
    this.model = model;
    this.home_vif = home_vif;
    this.dev_vif = dev_vif;
    tracing = $value$plusargs("TRACE_LINE=%h", traced);
    for (int s = 0; s < Slices; s++) begin
      home_vif.aw_ready[s] = 1'b0;
      home_vif.w_ready[s]  = 1'b0;
      home_vif.ar_ready[s] = 1'b0;
      home_vif.b_valid[s]  = 1'b0;
      home_vif.r_valid[s]  = 1'b0;
      home_vif.b[s]        = '0;
      home_vif.r[s]        = '0;
    end
    for (int d = 0; d < Devices; d++) begin
      dev_vif.aw_ready[d] = 1'b0;
      dev_vif.w_ready[d]  = 1'b0;
      dev_vif.ar_ready[d] = 1'b0;
      dev_vif.b_valid[d]  = 1'b0;
      dev_vif.r_valid[d]  = 1'b0;
      dev_vif.b[d]        = '0;
      dev_vif.r[d]        = '0;
    end
  endfunction

  function string port_name(int port);
    return port < Slices ? $sformatf("home memory port %0d", port) :
        $sformatf("hbm master of device %0d", port - Slices);
  endfunction

  function void trace(line_t line, string msg);
    if (tracing && line == traced) $display("trace %h cycle %0d: %s", line, now, msg);
  endfunction

  function void error(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    model.error($sformatf("memory cycle %0d: %s", now, msg));
  endfunction

  function int unsigned outstanding(int port);
    return aw_q[port].size() + b_q[port].size() + r_q[port].size() + int'(b_busy[port]) +
        int'(r_busy[port]);
  endfunction

  function bit idle();
    for (int p = 0; p < Ports; p++) if (outstanding(p) != 0) return 0;
    return 1;
  endfunction

  function bit line_open(line_t line);
    return open_writes.exists(line) && open_writes[line].size() != 0;
  endfunction

  function longint read_due();
    int unsigned latency = latency_override != 0 ? latency_override : cfg.mem_latency;
    if (fixed_latency) return now + latency;
    return now + latency + $urandom_range(cfg.mem_jitter, 0);
  endfunction

  function longint write_due();
    longint due = now + cfg.b_latency;
    if (fixed_latency) return due;
    due += $urandom_range(cfg.b_jitter, 0);
    if ($urandom_range(99) < cfg.b_late_pct) begin
      due += $urandom_range(cfg.b_late_max, 0);
      late_b++;
    end
    return due;
  endfunction

  // drop what a device's master had in flight when the device was reset
  function void port_reset(int port);
    foreach (aw_q[port][k]) forget_write(aw_q[port][k].line, port, aw_q[port][k].id);
    foreach (b_q[port][k]) forget_write(b_q[port][k].line, port, b_q[port][k].id);
    if (b_busy[port]) forget_write(b_cur[port].line, port, b_cur[port].id);
    aw_q[port].delete();
    w_q[port].delete();
    b_q[port].delete();
    r_q[port].delete();
    open_reads[port].delete();
    b_busy[port] = 0;
    r_busy[port] = 0;
  endfunction

  function void forget_write(line_t line, int port, int id);
    if (!open_writes.exists(line)) return;
    foreach (open_writes[line][k])
    if (open_writes[line][k].port == port && open_writes[line][k].id == id) begin
      open_writes[line].delete(k);
      break;
    end
    if (open_writes[line].size() == 0) open_writes.delete(line);
  endfunction

  // requests

  function bit well_formed(int port, addr_t addr, logic [7:0] len, logic [2:0] size,
                           axi_burst_e burst, string kind);
    if (addr[LineOffsetWidth-1:0] != '0 || len != 8'd0 || size != 3'd6 || burst != BurstIncr) begin
      error($sformatf(
            "%s: %s at %h is not a single-beat line access (len %0d size %0d burst %0d)",
            port_name(port),
            kind,
            addr,
            len,
            size,
            burst
            ));
      return 0;
    end
    return 1;
  endfunction

  // a device reaches only the regions that the home records as its own
  function void check_owner(int port, line_t line, string kind);
    int dev = port - Slices;
    if (port < Slices) return;
    if (!line_in_window(line, cfg.hbm_base)) begin
      error($sformatf("%s: %s of line %h outside the window", port_name(port), kind, line));
    end else if (model.home_owner[line_region(line)] != owner_of_instance(inst_id_t'(dev))) begin
      error($sformatf(
            "%s: %s of line %h in region %0d, which the home records as owned by %0d",
            port_name(port),
            kind,
            line,
            line_region(
                line
            ),
            model.home_owner[line_region(
                line
            )]
            ));
    end
  endfunction

  function void take_ar(int port, int id, addr_t addr, logic [7:0] len, logic [2:0] size,
                        axi_burst_e burst);
    read_t r;
    line_t line = addr[AddrWidth-1:LineOffsetWidth];
    void'(well_formed(port, addr, len, size, burst, "read"));
    check_owner(port, line, "read");

    // a read of a line never passes an earlier write of that line, and a transaction keeps its
    // index, and so its id, until its read and write have their responses
    if (line_open(line)) begin
      open_t w = open_writes[line][0];
      reads_past_writes++;
      error($sformatf(
            "%s: read of line %h (id %0d) while the write of %s id %0d accepted in cycle %0d has no response",
            port_name(port),
            line,
            id,
            port_name(w.port),
            w.id,
            w.accepted
            ));
    end
    if (port < Slices) begin
      if (id == TxnReserved)
        error($sformatf("%s: read of line %h with id %0d, which carries only back-invalidation writes",
                        port_name(port), line, id));
      if (open_reads[port].exists(id) && open_reads[port][id].size() != 0)
        error($sformatf(
              "%s: read of line %h with id %0d, which still has a read of line %h open",
              port_name(port),
              line,
              id,
              open_reads[port][id][0]
              ));
      foreach (open_writes[other])
      if (other != line)
        foreach (open_writes[other][k])
        if (open_writes[other][k].port == port && open_writes[other][k].id == id)
          error($sformatf(
                "%s: read of line %h with id %0d, which still has a write of line %h without response",
                port_name(port),
                line,
                id,
                other
                ));
    end
    open_reads[port][id].push_back(line);

    r.id = id;
    r.line = line;
    r.due = read_due();
    r.resp = RespOkay;
    if (read_faults.exists(line)) begin
      r.resp = read_faults[line];
      read_faults.delete(line);
    end else if (cfg.mem_rd_err_pct != 0 && $urandom_range(99) < cfg.mem_rd_err_pct) begin
      r.resp = RespSlvErr;
    end
    if (r.resp != RespOkay) read_errors++;
    r.data = r.resp == RespOkay ? mem.read(line) : '0;
    if (tracing)
      trace(line, $sformatf("%s reads (id %0d) %s", port_name(port), id, line_head(r.data)));
    reads[port]++;
    if (port < Slices) ar_time[line] = now;
    r_q[port].push_back(r);
  endfunction

  function void take_aw(int port, int id, addr_t addr, logic [7:0] len, logic [2:0] size,
                        axi_burst_e burst);
    write_t w;
    open_t o;
    line_t line = addr[AddrWidth-1:LineOffsetWidth];
    void'(well_formed(port, addr, len, size, burst, "write"));
    check_owner(port, line, "write");

    // one write of a line at a time, and one write per transaction index
    if (line_open(line)) begin
      open_t w = open_writes[line][0];
      error($sformatf(
            "%s: write of line %h (id %0d) while the write of %s id %0d accepted in cycle %0d has no response",
            port_name(port),
            line,
            id,
            port_name(w.port),
            w.id,
            w.accepted
            ));
    end
    if (port < Slices) begin
      foreach (open_writes[other])
      if (other != line)
        foreach (open_writes[other][k])
        if (open_writes[other][k].port == port && open_writes[other][k].id == id)
          error($sformatf(
                "%s: write of line %h with id %0d, which still has a write of line %h without response",
                port_name(port),
                line,
                id,
                other
                ));
    end
    w.id = id;
    w.line = line;
    w.resp = RespOkay;
    w.accepted = now;
    aw_q[port].push_back(w);
    o.port = port;
    o.id = id;
    o.accepted = now;
    open_writes[line].push_back(o);
  endfunction

  // pairs addresses and data in order and applies each write
  function void apply_writes(int port);
    while (aw_q[port].size() != 0 && w_q[port].size() != 0) begin
      write_t w = aw_q[port].pop_front();
      axi_w_t beat = w_q[port].pop_front();
      if (beat.last !== 1'b1)
        error($sformatf("%s: W of line %h without WLAST", port_name(port), w.line));
      if (write_faults.exists(w.line)) begin
        w.resp = write_faults[w.line];
        write_faults.delete(w.line);
      end else if (cfg.mem_wr_err_pct != 0 && $urandom_range(99) < cfg.mem_wr_err_pct) begin
        w.resp = RespSlvErr;
      end
      if (tracing)
        trace(w.line, $sformatf("%s writes (id %0d) %s strobe %h, %s", port_name(port), w.id,
                                line_head(beat.data), beat.strb, w.resp.name()));
      if (w.resp == RespOkay) begin
        mem.write(w.line, beat.data, beat.strb);
        if (port >= Slices && fallback != null)
          fallback.sent_data(port - Slices, w.line, beat.data, beat.strb, now, "memory write");
      end else begin
        write_errors++;
        failed_writes.push_back(w.line);
      end
      writes[port]++;
      w.due = write_due();
      b_q[port].push_back(w);
    end
  endfunction

  // the oldest entry of its id that is due, picked at random among the ids
  function int pick_b(int port);
    int ready[$];
    foreach (b_q[port][k]) begin
      bit first = 1;
      for (int j = 0; j < k; j++) if (b_q[port][j].id == b_q[port][k].id) first = 0;
      if (first && b_q[port][k].due <= now && now >= hold_b_until) ready.push_back(k);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function int pick_r(int port);
    int ready[$];
    foreach (r_q[port][k]) begin
      bit first = 1;
      for (int j = 0; j < k; j++) if (r_q[port][j].id == r_q[port][k].id) first = 0;
      if (first && r_q[port][k].due <= now && now >= hold_r_until) ready.push_back(k);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function void b_taken(int port);
    write_t w = b_cur[port];
    if (tracing) trace(w.line, $sformatf("%s takes B (id %0d)", port_name(port), w.id));
    forget_write(w.line, port, w.id);
    b_busy[port] = 0;
  endfunction

  function void r_taken(int port);
    read_t r = r_cur[port];
    if (tracing) trace(r.line, $sformatf("%s takes R (id %0d)", port_name(port), r.id));
    if (port < Slices) r_time[r.line] = now;
    if (open_reads[port].exists(r.id)) begin
      foreach (open_reads[port][r.id][k])
      if (open_reads[port][r.id][k] == r.line) begin
        open_reads[port][r.id].delete(k);
        break;
      end
      if (open_reads[port][r.id].size() == 0) open_reads[port].delete(r.id);
    end
    r_busy[port] = 0;
  endfunction

  // sample at the rising edge, drive at the falling edge

  task run();
    forever begin
      @(posedge home_vif.clk_i);
      now++;
      for (int s = 0; s < Slices; s++) sample_home(s);
      for (int d = 0; d < Devices; d++) sample_device(d);
      @(negedge home_vif.clk_i);
      for (int s = 0; s < Slices; s++) drive_home(s);
      for (int d = 0; d < Devices; d++) drive_device(d);
    end
  endtask

  function void sample_home(int s);
    if (home_down) begin
      if (!port_down[s]) port_reset(s);
      port_down[s] = 1;
      return;
    end
    port_down[s] = 0;
    if (home_vif.aw_valid[s] === 1'b1 && home_vif.aw_ready[s])
      take_aw(s, int'(home_vif.aw[s].id), home_vif.aw[s].addr, home_vif.aw[s].len,
              home_vif.aw[s].size, home_vif.aw[s].burst);
    if (home_vif.w_valid[s] === 1'b1 && home_vif.w_ready[s]) w_q[s].push_back(home_vif.w[s]);
    apply_writes(s);
    if (home_vif.ar_valid[s] === 1'b1 && home_vif.ar_ready[s])
      take_ar(s, int'(home_vif.ar[s].id), home_vif.ar[s].addr, home_vif.ar[s].len,
              home_vif.ar[s].size, home_vif.ar[s].burst);
    if (home_vif.b_valid[s] && home_vif.b_ready[s] === 1'b1) b_taken(s);
    if (home_vif.r_valid[s] && home_vif.r_ready[s] === 1'b1) r_taken(s);
  endfunction

  function void sample_device(int d);
    int port = Slices + d;
    if (dev_vif.rst_n[d] !== 1'b1) begin
      if (!port_down[port]) port_reset(port);
      port_down[port] = 1;
      return;
    end
    port_down[port] = 0;
    if (dev_vif.aw_valid[d] === 1'b1 && dev_vif.aw_ready[d])
      take_aw(port, int'(dev_vif.aw[d].id), dev_vif.aw[d].addr, dev_vif.aw[d].len,
              dev_vif.aw[d].size, axi_burst_e'(dev_vif.aw[d].burst));
    if (dev_vif.w_valid[d] === 1'b1 && dev_vif.w_ready[d]) w_q[port].push_back(dev_vif.w[d]);
    apply_writes(port);
    if (dev_vif.ar_valid[d] === 1'b1 && dev_vif.ar_ready[d])
      take_ar(port, int'(dev_vif.ar[d].id), dev_vif.ar[d].addr, dev_vif.ar[d].len,
              dev_vif.ar[d].size, axi_burst_e'(dev_vif.ar[d].burst));
    if (dev_vif.b_valid[d] && dev_vif.b_ready[d] === 1'b1) b_taken(port);
    if (dev_vif.r_valid[d] && dev_vif.r_ready[d] === 1'b1) r_taken(port);
  endfunction

  function bit ready_draw();
    if (fixed_latency) return 1;
    return $urandom_range(99) < cfg.mem_ready_pct;
  endfunction

  function void next_b(int port);
    int k;
    if (b_busy[port]) return;
    k = pick_b(port);
    if (k < 0) return;
    b_cur[port] = b_q[port][k];
    b_q[port].delete(k);
    b_busy[port] = 1;
  endfunction

  function void next_r(int port);
    int k;
    if (r_busy[port]) return;
    k = pick_r(port);
    if (k < 0) return;
    r_cur[port] = r_q[port][k];
    r_q[port].delete(k);
    r_busy[port] = 1;
  endfunction

  function void drive_home(int s);
    mem_b_t b;
    mem_r_t r;
    if (port_down[s]) begin
      home_vif.aw_ready[s] = 1'b0;
      home_vif.w_ready[s]  = 1'b0;
      home_vif.ar_ready[s] = 1'b0;
      home_vif.b_valid[s]  = 1'b0;
      home_vif.r_valid[s]  = 1'b0;
      return;
    end
    home_vif.aw_ready[s] = ready_draw();
    home_vif.w_ready[s]  = ready_draw();
    home_vif.ar_ready[s] = ready_draw();
    next_b(s);
    next_r(s);
    b.id = mem_id_t'(b_cur[s].id);
    b.resp = b_cur[s].resp;
    home_vif.b_valid[s] = b_busy[s];
    home_vif.b[s] = b_busy[s] ? b : '0;
    r.id = mem_id_t'(r_cur[s].id);
    r.data = r_cur[s].data;
    r.resp = r_cur[s].resp;
    r.last = 1'b1;
    home_vif.r_valid[s] = r_busy[s];
    home_vif.r[s] = r_busy[s] ? r : '0;
  endfunction

  function void drive_device(int d);
    int port = Slices + d;
    axi_b_t b;
    axi_r_t r;
    if (port_down[port]) begin
      dev_vif.aw_ready[d] = 1'b0;
      dev_vif.w_ready[d]  = 1'b0;
      dev_vif.ar_ready[d] = 1'b0;
      dev_vif.b_valid[d]  = 1'b0;
      dev_vif.r_valid[d]  = 1'b0;
      return;
    end
    dev_vif.aw_ready[d] = ready_draw();
    dev_vif.w_ready[d]  = ready_draw();
    dev_vif.ar_ready[d] = ready_draw();
    next_b(port);
    next_r(port);
    b.id = axi_id_t'(b_cur[port].id);
    b.resp = b_cur[port].resp;
    dev_vif.b_valid[d] = b_busy[port];
    dev_vif.b[d] = b_busy[port] ? b : '0;
    r.id = axi_id_t'(r_cur[port].id);
    r.data = r_cur[port].data;
    r.resp = r_cur[port].resp;
    r.last = 1'b1;
    dev_vif.r_valid[d] = r_busy[port];
    dev_vif.r[d] = r_busy[port] ? r : '0;
  endfunction

  function void report();
    longint unsigned home_reads = 0, home_writes = 0, dev_reads = 0, dev_writes = 0;
    for (int s = 0; s < Slices; s++) begin
      home_reads += reads[s];
      home_writes += writes[s];
    end
    for (int d = 0; d < Devices; d++) begin
      dev_reads += reads[Slices+d];
      dev_writes += writes[Slices+d];
    end
    $display(
        "memory: home %0d reads %0d writes, hbm masters %0d reads %0d writes, %0d read and %0d write errors, %0d late B",
        home_reads, home_writes, dev_reads, dev_writes, read_errors, write_errors, late_b);
  endfunction

endclass
