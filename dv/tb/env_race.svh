// races seen at the cluster ports and the link, counted without looking inside the instances
class chc_race_monitor;
  virtual chc_axi_if axi[Devices];
  virtual chc_link_if link[Devices];
  chc_model model;

  // evictions sent and not yet acknowledged, by line and by table entry
  bit pending[Devices][line_t];
  line_t entry_line[Devices][int];

  // line of each tracker request, and lines granted S since their last eviction
  line_t tracker_line[Devices][int];
  bit granted_s[Devices][line_t];

  // write beats are matched with their address in AW order
  line_t aw_beat_line[Devices][$];
  bit aw_beat_access[Devices][$];
  bit w_beat_access[Devices][$];

  // last eviction seen on REQ, for traffic that chases it
  line_t last_line;
  longint evictions;
  line_t last_evicted[Devices];
  longint evicted_count[Devices];

  // counts
  longint miss_meets[Devices];
  longint snoop_meets[Devices][3];
  longint stale_dirty;
  longint stale_clean;
  longint reowned;
  longint evict_dirty;
  longint evict_clean;

  // traffic phase
  longint cycle;
  longint phase_start = -1;
  longint phase_end = -1;
  longint meets_at_start;
  longint meets_at_end;

  function new(virtual chc_axi_if axi[Devices], virtual chc_link_if link[Devices], chc_model model);
    this.axi   = axi;
    this.link  = link;
    this.model = model;
  endfunction

  function longint meets(int dev);
    return miss_meets[dev] + snoop_meets[dev][0] + snoop_meets[dev][1] + snoop_meets[dev][2];
  endfunction

  function longint all_meets();
    longint total = 0;
    for (int dev = 0; dev < Devices; dev++) total += meets(dev);
    return total;
  endfunction

  task run();
    forever begin
      @(posedge axi[0].clk_i);
      cycle++;
      for (int dev = 0; dev < Devices; dev++) observe(dev);
    end
  endtask

  function void forget(int dev);
    pending[dev].delete();
    entry_line[dev].delete();
    tracker_line[dev].delete();
    granted_s[dev].delete();
  endfunction

  // the device applies an RSP before a SNP of the same cycle, so a WbAck ends the window first
  function void observe(int dev);
    if (axi[dev].rst_ni !== 1'b1) begin
      aw_beat_line[dev].delete();
      aw_beat_access[dev].delete();
      w_beat_access[dev].delete();
    end
    if (link[dev].link_active !== 1'b1) begin
      forget(dev);
    end else begin
      if (link[dev].req_valid === 1'b1) take_req(dev, link[dev].req_msg);
      if (link[dev].rsp_valid === 1'b1) take_rsp(dev, link[dev].rsp_msg);
      if (link[dev].snp_valid === 1'b1) take_snp(dev, link[dev].snp_msg);
    end
    if (axi[dev].rst_ni === 1'b1) take_axi(dev);
  endfunction

  function void take_req(int dev, req_msg_t req);
    line_t line = req.addr;
    int tag = int'(req.tag);
    case (req.op)
      ReqCleanEvict, ReqDirtyEvict: begin
        if (req.op == ReqDirtyEvict) evict_dirty++;
        else evict_clean++;
        pending[dev][line]   = 1;
        entry_line[dev][tag] = line;
        granted_s[dev].delete(line);
        last_line = line;
        evictions++;
        last_evicted[dev] = line;
        evicted_count[dev]++;
      end
      ReqRdShared, ReqRdOwn: begin
        if (req.op == ReqRdOwn && granted_s[dev].exists(line)) begin
          reowned++;
          granted_s[dev].delete(line);
        end
        tracker_line[dev][tag] = line;
      end
      default: ;
    endcase
  endfunction

  function void take_rsp(int dev, rsp_msg_t rsp);
    int tag = int'(rsp.tag);
    case (rsp.op)
      RspWbAck: begin
        if (entry_line[dev].exists(tag)) begin
          pending[dev].delete(entry_line[dev][tag]);
          entry_line[dev].delete(tag);
        end
      end
      RspGo: begin
        if (tracker_line[dev].exists(tag)) begin
          if (rsp.grant == GrantS) granted_s[dev][tracker_line[dev][tag]] = 1;
          else granted_s[dev].delete(tracker_line[dev][tag]);
          tracker_line[dev].delete(tag);
        end
      end
      RspGoErr: tracker_line[dev].delete(tag);
      default:  ;
    endcase
  endfunction

  // a line invalidated by a snoop is requested again as a plain miss, not as an upgrade
  function void take_snp(int dev, snp_msg_t snp);
    line_t line = snp.addr;
    if (snp.op > SnpProbe) return;
    if (pending[dev].exists(line)) snoop_meets[dev][int'(snp.op)]++;
    if (snp.op == SnpInv) granted_s[dev].delete(line);
  endfunction

  function void take_axi(int dev);
    virtual chc_axi_if vif = axi[dev];
    if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1) begin
      line_t lines[$];
      bit access[$];
      burst_lines(dev, vif.ar, lines, access);
      foreach (lines[n]) if (access[n]) check_access(dev, lines[n]);
    end
    if (vif.aw_valid === 1'b1 && vif.aw_ready === 1'b1) begin
      line_t lines[$];
      bit access[$];
      burst_lines(dev, vif.aw, lines, access);
      foreach (lines[n]) begin
        aw_beat_line[dev].push_back(lines[n]);
        aw_beat_access[dev].push_back(access[n]);
      end
    end
    if (vif.w_valid === 1'b1 && vif.w_ready === 1'b1)
      w_beat_access[dev].push_back(vif.w.strb != '0);

    // a write beat is accepted once both its address and its data are in
    while (aw_beat_line[dev].size() != 0 && w_beat_access[dev].size() != 0) begin
      line_t line = aw_beat_line[dev].pop_front();
      bit access = aw_beat_access[dev].pop_front();
      bit strobed = w_beat_access[dev].pop_front();
      if (access && strobed) check_access(dev, line);
    end
  endfunction

  function void check_access(int dev, line_t line);
    if (pending[dev].exists(line)) miss_meets[dev]++;
  endfunction

  // beat lines of one burst, by the axi4 address rules; illegal bursts and foreign lines make
  // no cache access
  function void burst_lines(int dev, axi_ax_t ax, ref line_t lines[$], ref bit access[$]);
    chc_axi_txn t = new;
    bit illegal = ax.burst == 2'b11 || ax.size == 3'd7;
    if (ax.burst == BurstWrap && !(ax.len inside {1, 3, 7, 15})) illegal = 1;
    if (ax.burst == BurstWrap && (ax.addr & ((48'd1 << ax.size) - 1)) != 0) illegal = 1;
    t.burst = axi_burst_e'(ax.burst);
    t.len = ax.len;
    t.size = ax.size;
    t.block = ax.addr;
    t.offset = 0;
    t.illegal = illegal;
    t.build();
    for (int unsigned n = 0; n < t.beats(); n++) begin
      lines.push_back(t.beat_line(n));
      access.push_back(!illegal && !model.slverr_for(dev, t.beat_line(n)));
    end
  endfunction

  function void stale(bit dirty);
    if (dirty) stale_dirty++;
    else stale_clean++;
  endfunction

  // traffic phase, for the rate of races

  function void begin_traffic();
    phase_start = cycle;
    meets_at_start = all_meets();
  endfunction

  function void end_traffic();
    phase_end = cycle;
    meets_at_end = all_meets();
  endfunction

  function longint traffic_cycles();
    return phase_start < 0 || phase_end < phase_start ? 0 : phase_end - phase_start;
  endfunction

  // misses and snoops that met a pending writeback, at least one per period per instance
  function void expect_rate(string test, int unsigned period);
    longint cycles = traffic_cycles();
    longint seen = meets_at_end - meets_at_start;
    if (cycles == 0) model.error($sformatf("%s: no traffic phase was recorded", test));
    else if (seen * period < cycles * Devices)
      model.error($sformatf(
                  "%s: %0d misses and snoops met a pending writeback in %0d cycles, expected at least %0d",
                  test,
                  seen,
                  cycles,
                  (cycles * Devices + period - 1) / period
                  ));
  endfunction

  function void report();
    longint inv = 0, data = 0, probe = 0, miss = 0;
    for (int dev = 0; dev < Devices; dev++) begin
      miss += miss_meets[dev];
      inv += snoop_meets[dev][int'(SnpInv)];
      data += snoop_meets[dev][int'(SnpData)];
      probe += snoop_meets[dev][int'(SnpProbe)];
    end
    $display("COUNT miss_meets_writeback %0d", miss);
    $display("COUNT snp_inv_meets_writeback %0d", inv);
    $display("COUNT snp_data_meets_writeback %0d", data);
    $display("COUNT snp_probe_meets_writeback %0d", probe);
    $display("COUNT stale_writeback %0d", stale_dirty + stale_clean);
    $display("COUNT stale_dirty_evict %0d", stale_dirty);
    $display("COUNT stale_clean_evict %0d", stale_clean);
    $display("COUNT s_grant_reowned %0d", reowned);
    $display("COUNT evictions %0d", evict_dirty + evict_clean);
    $display("COUNT dirty_evictions %0d", evict_dirty);
    $display("COUNT clean_evictions %0d", evict_clean);
    $display("COUNT traffic_cycles %0d", traffic_cycles());
    $display("COUNT traffic_meets %0d", meets_at_end - meets_at_start);
  endfunction

endclass
