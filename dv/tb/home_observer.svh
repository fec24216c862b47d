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

  // full-line INCR read, with every response checked by the scoreboard
  pure virtual task read_burst(int inst, addr_t addr, int unsigned beats, axi_id_t id,
                               output bit err);

  pure virtual function void set_ready(int inst, int unsigned r_ready_pct, int unsigned b_ready_pct);

endclass
