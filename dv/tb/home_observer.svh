virtual class chc_home_observer;

  // every host read or write, as it is handed to the home
  virtual function void host_started(line_t line, bit write, data_t data, strb_t strb);
  endfunction

  virtual function void host_write_done(line_t line, data_t data, strb_t strb, longint t_start,
                                        longint t_end);
  endfunction

  virtual function void host_read_done(line_t line, data_t data, longint t_start, longint t_end);
  endfunction

  virtual function void protocol_error(string msg);
  endfunction

  virtual function void host_refused(line_t line, bit write);
  endfunction

  virtual function void instance_reset(int inst);
  endfunction

  virtual function void data_lost(int inst, line_t line, data_t memory_value);
  endfunction

  virtual function void region_reclaimed(int inst, region_t region);
  endfunction

  virtual function void hbm_error(int inst, bit write, line_t line);
  endfunction

  // an eviction from a device that the directory no longer holds, acknowledged and dropped
  virtual function void stale_writeback(int inst, line_t line, bit dirty);
  endfunction

  // the home's own view of a region: NoOwner (-1) for the home, else the instance
  virtual function void region_owner_changed(region_t region, int owner);
  endfunction

  // a flip finished in an instance and wrote its owner table
  virtual function void instance_owner_changed(int inst, region_t region, owner_t owner);
  endfunction

endclass

// cluster traffic for the home's own tests, given by the environment
virtual class chc_cluster_api;

  pure virtual task read_line(int inst, addr_t addr, output data_t data, output bit err);

  pure virtual task write_line(int inst, addr_t addr, data_t data, strb_t strb, output bit err);

  pure virtual task start_traffic(int inst, addr_t lines[$], int unsigned ops);

  pure virtual task wait_traffic(int inst);

  // one INCR burst of full lines, followed through a handle
  pure virtual function int start_burst(int inst, bit write, addr_t addr, int unsigned beats);

  pure virtual function void burst_state(int handle, output int unsigned w_beats,
                                         output int unsigned r_beats, output bit done,
                                         output bit err);

  // share of cycles in which the cluster offers a W beat, in percent
  pure virtual function void set_w_pace(int inst, int unsigned percent);

  // percent of cycles with RREADY high
  pure virtual function void set_r_ready(int inst, int unsigned pct);

  // full-line INCR read, with every response checked by the scoreboard
  pure virtual task read_burst(int inst, addr_t addr, int unsigned beats, axi_id_t id,
                               output bit err);

  pure virtual function void set_ready(int inst, int unsigned r_ready_pct, int unsigned b_ready_pct);

  // any burst, legal or not, with the response of each beat given by the caller
  pure virtual function int start_axi(int inst, bit write, axi_ax_t ax, bit illegal, data_t data[$],
                                      strb_t strb[$], bit slverr[$]);

  // responses so far (one per R beat, or the one B), with the times at which the port gave them
  pure virtual function void axi_result(int handle, output bit done, output realtime accepted,
                                        output axi_resp_e resp[$], output data_t rdata[$],
                                        output realtime times[$]);

endclass
