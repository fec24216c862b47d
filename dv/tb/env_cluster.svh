// cluster traffic on request of the home's own tests
class chc_env_cluster extends chc_cluster_api;
  chc_env env;
  int unsigned streams[Devices];
  chc_axi_txn bursts[$];
  bit open_reads[string];

  function new(chc_env env);
    this.env = env;
  endfunction

  // reads of one ID to one line are performed one after another, so reads of a line that are
  // open together get distinct IDs, which lets them meet in one miss
  virtual task read_line(int inst, addr_t addr, output data_t data, output bit err);
    chc_axi_txn t;
    axi_id_t id = axi_id_t'($urandom_range(AxiIds - 1));
    string key = $sformatf("%0d %h %0d", inst, addr[AddrWidth-1:LineOffsetWidth], id);
    for (int tries = 0; tries < AxiIds && open_reads.exists(key); tries++) begin
      id  = axi_id_t'($urandom_range(AxiIds - 1));
      key = $sformatf("%0d %h %0d", inst, addr[AddrWidth-1:LineOffsetWidth], id);
    end
    open_reads[key] = 1;
    t = env.line_txn(0, addr, id);
    t.lenient = 1;
    env.agent[inst].submit(t);
    env.agent[inst].wait_done(t);
    open_reads.delete(key);
    data = t.lost ? '0 : t.rdata[0];
    err  = t.lost || t.resp_seen[0] != RespOkay;
  endtask

  virtual task write_line(int inst, addr_t addr, data_t data, strb_t strb, output bit err);
    chc_axi_txn t = env.line_txn(1, addr, axi_id_t'($urandom_range(AxiIds - 1)));
    t.data[0] = data;
    t.strb[0] = strb;
    t.lenient = 1;
    env.agent[inst].submit(t);
    env.agent[inst].wait_done(t);
    err = t.lost || t.resp_seen[0] != RespOkay;
  endtask

  virtual task read_burst(int inst, addr_t addr, int unsigned beats, axi_id_t id, output bit err);
    chc_axi_txn t = env.burst_txn(
        0, {addr[AddrWidth-1:LineOffsetWidth], 6'b0}, beats - 1, 6, BurstIncr, id
    );
    env.agent[inst].submit(t);
    env.agent[inst].wait_done(t);
    err = t.lost;
    foreach (t.resp_seen[n]) if (t.resp_seen[n] != RespOkay) err = 1;
  endtask

  virtual function void set_ready(int inst, int unsigned r_ready_pct, int unsigned b_ready_pct);
    env.agent[inst].r_ready_pct = r_ready_pct;
    env.agent[inst].b_ready_pct = b_ready_pct;
  endfunction

  virtual task start_traffic(int inst, addr_t lines[$], int unsigned ops);
    chc_stream_cfg cfg = new;
    foreach (lines[i]) cfg.blocks.push_back({lines[i][AddrWidth-1:LineOffsetWidth], 6'b0});
    cfg.block_bytes = 64;
    cfg.txns = ops;
    streams[inst]++;
    fork
      begin
        env.run_stream(inst, cfg);
        streams[inst]--;
      end
    join_none
  endtask

  virtual task wait_traffic(int inst);
    while (streams[inst] != 0 || !env.agent[inst].idle()) @(posedge env.axi[0].clk_i);
  endtask

  virtual function int start_burst(int inst, bit write, addr_t addr, int unsigned beats);
    chc_axi_txn t = env.burst_txn(
        write,
        {
          addr[AddrWidth-1:LineOffsetWidth], 6'b0
        },
        beats - 1,
        6,
        BurstIncr,
        axi_id_t'($urandom_range(
            AxiIds - 1))
    );
    t.lenient = 1;
    env.agent[inst].submit(t);
    bursts.push_back(t);
    return bursts.size() - 1;
  endfunction

  virtual function void burst_state(int handle, output int unsigned w_beats,
                                    output int unsigned r_beats, output bit done, output bit err);
    chc_axi_txn t = bursts[handle];
    w_beats = t.beats_sent;
    r_beats = t.beats_back;
    done = t.complete;
    err = t.lost;
    foreach (t.resp_seen[i]) err |= t.resp_seen[i] != RespOkay;
  endfunction

  virtual function void set_w_pace(int inst, int unsigned percent);
    env.agent[inst].w_valid_pct = percent;
  endfunction

  virtual function void set_r_ready(int inst, int unsigned pct);
    env.agent[inst].r_ready_pct = pct;
  endfunction

  virtual function int start_axi(int inst, bit write, axi_ax_t ax, bit illegal, data_t data[$],
                                 strb_t strb[$], bit slverr[$]);
    chc_axi_txn t = new;
    t.write = write;
    t.id = ax.id;
    t.burst = axi_burst_e'(ax.burst);
    t.len = ax.len;
    t.size = ax.size;
    t.lock = ax.lock;
    t.block = ax.addr;
    t.offset = 0;
    t.partial_pct = 0;
    t.zero_strobe_pct = 0;
    t.illegal = illegal;
    t.build();
    if (write) begin
      t.data = data;
      t.strb = strb;
    end
    t.expected_slverr = slverr;
    env.agent[inst].submit(t);
    bursts.push_back(t);
    return bursts.size() - 1;
  endfunction

  virtual function void axi_result(int handle, output bit done, output realtime accepted,
                                   output axi_resp_e resp[$], output data_t rdata[$],
                                   output realtime times[$]);
    chc_axi_txn t = bursts[handle];
    done = t.complete && !t.lost;
    accepted = t.accept_time;
    resp = t.resp_seen;
    rdata = t.rdata;
    times = t.resp_time;
  endfunction

endclass
