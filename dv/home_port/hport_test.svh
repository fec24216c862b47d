class hport_test;

  hport_flow env;
  hport_cfg cfg;
  hport_model model;
  hport_dev devs[Devices];
  int unsigned next_page;
  int unsigned next_aim;
  int open_forks;

  function new(hport_flow env);
    this.env = env;
    cfg = env.cfg;
    model = env.model;
    devs = env.devs;
    next_page = $urandom_range(1 << 12, 1);
    next_aim = $urandom_range(1 << 10, 1);
  endfunction

  function void error(string msg);
    env.error(msg);
  endfunction

  task cycles(int n);
    env.cycles(n);
  endtask

  // addresses

  // fresh host memory line
  function line_t host_line(int slice = -1);
    window_base_t base = cfg.hbm_base + 17'd3;
    int unsigned  page = next_page++;
    return {
      base,
      23'((page << 4) | $urandom_range(15, 0)),
      slice_t'(slice < 0 ? $urandom_range(Slices - 1, 0) : slice)
    };
  endfunction

  // fresh line in a given slice and set, kept apart by bits [24:13]
  function line_t aimed_line(int unsigned slice, int unsigned set);
    line_t seed = '0;
    seed[LineAddrWidth-1-:WindowBaseWidth] = cfg.hbm_base + 17'd5;
    seed[24:13] = 12'(next_aim++);
    return model.aim(seed, slice, set);
  endfunction

  // fresh line of a region
  function line_t region_line(region_t region, int slice = -1);
    line_t line = hport_region_line(cfg.hbm_base, region, next_page++ << SliceWidth);
    line[SliceWidth-1:0] = slice_t'(slice < 0 ? $urandom_range(Slices - 1, 0) : slice);
    return line;
  endfunction

  // bring-up

  task release_reset();
    env.rst_drive   = 1'b1;
    env.t_reset_end = env.cycle + 1;
  endtask

  task wait_init(int limit = 20000);
    logic [31:0] value;
    bit slverr;
    int reads = 0;
    do begin
      env.reg_read(RegLinkState, value, slverr);
      if (++reads == limit / 2) begin
        error("LINK_STATE.INIT_DONE never set");
        return;
      end
    end while (!value[HdrLinkInitDoneShift]);
  endtask

  task wait_credits(int dev, int limit = 400);
    int waited = 0;
    while (!devs[dev].credits_home()) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf(
              "device %0d holds %0d/%0d/%0d credits %0d cycles after its link rose",
              dev,
              devs[dev].req_credits,
              devs[dev].edat_credits,
              devs[dev].srsp_credits,
              limit
              ));
        return;
      end
    end
  endtask

  task bring_up(bit links = 1);
    cycles(8);
    release_reset();
    cycles(3);
    if (links) foreach (devs[d]) devs[d].rise();
    wait_init();
    if (links) foreach (devs[d]) wait_credits(d);
  endtask

  // parallel steps

  task join_forks(int limit = 60000);
    int waited = 0;
    while (open_forks != 0) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf("%0d parallel steps still open after %0d cycles", open_forks, limit));
        env.dump();
        return;
      end
    end
  endtask

  function bit answered(int d, line_t line, longint since);
    foreach (devs[d].finished[i])
    if (devs[d].finished[i].line == line && devs[d].finished[i].t_done >= since) return 1;
    return 0;
  endfunction

  // compound steps

  // device takes a line in a state
  task take(int d, line_t line, line_state_e state);
    hport_tracker t;
    case (state)
      StM: env.dev_req(d, ReqRdOwn, line, t, 1);
      StE: env.dev_req(d, ReqRdOwn, line, t, 0);
      default: env.dev_req(d, ReqRdShared, line, t);
    endcase
    if (devs[d].state_of(line) != state)
      error($sformatf(
            "device %0d holds line %h in %s after its request, wanted %s",
            d,
            line,
            devs[d].state_of(
                line
            ).name(),
            state.name()
            ));
  endtask

  // devices share a line
  task share(bit [Devices-1:0] mask, line_t line);
    hport_tracker t;
    for (int d = 0; d < Devices; d++) if (mask[d]) env.dev_req(d, ReqRdShared, line, t);
  endtask

  task expect_value(int unsigned addr, logic [31:0] value, string name);
    env.expect_reg(addr, value, name);
  endtask

  task write_reg(int unsigned addr, logic [31:0] value, bit expect_err, string name,
                 logic [3:0] strb = 4'hf);
    bit slverr;
    env.reg_write(addr, value, slverr, strb);
    if (slverr != expect_err)
      error($sformatf("write of %s answered PSLVERR %0d, expected %0d", name, slverr, expect_err));
  endtask

  task clear_errors();
    write_reg(RegErrStatus, '1, 0, "ERR_STATUS");
    model.clear_errors('1);
    write_reg(RegIrqStatus, '1, 0, "IRQ_STATUS");
    model.irq_status = '0;
  endtask

  // dropped message returns its credits
  task expect_dropped(int d, string what, int limit = 200);
    int waited = 0;
    while (!devs[d].credits_home()) begin
      cycles(1);
      if (++waited == limit) begin
        error($sformatf(
              "%s: device %0d holds %0d/%0d/%0d credits, the dropped message's credit did not return",
              what,
              d,
              devs[d].req_credits,
              devs[d].edat_credits,
              devs[d].srsp_credits
              ));
        return;
      end
    end
    cycles(40);
    if (!devs[d].credits_home())
      error($sformatf("%s: credits of device %0d changed after the return", what, d));
  endtask

endclass
