class tb_home_cfg;

  window_base_t hbm_base = 17'h1;
  int unsigned sf_sets = SfSetsDefault;

  // memory behind the home's ports and the devices' hbm masters
  int unsigned mem_latency = 30;
  int unsigned mem_jitter = 20;
  int unsigned mem_ready_pct = 85;
  int unsigned b_latency = 10;
  int unsigned b_jitter = 30;
  int unsigned b_late_pct = 10;
  int unsigned b_late_max = 300;
  int unsigned mem_rd_err_pct = 0;
  int unsigned mem_wr_err_pct = 0;

  // host port master
  int unsigned host_r_ready_pct = 80;
  int unsigned host_b_ready_pct = 80;
  int unsigned host_valid_pct = 90;

  // cycles before a snoop without an answer counts as lost
  int unsigned snoop_limit = 5000;

  function void from_plusargs();
    int unsigned value;
    if ($value$plusargs("MEM_LATENCY=%d", value)) mem_latency = value;
    if ($value$plusargs("MEM_JITTER=%d", value)) mem_jitter = value;
    if ($value$plusargs("MEM_READY_PCT=%d", value)) mem_ready_pct = value;
    if ($value$plusargs("B_LATENCY=%d", value)) b_latency = value;
    if ($value$plusargs("B_JITTER=%d", value)) b_jitter = value;
    if ($value$plusargs("B_LATE_PCT=%d", value)) b_late_pct = value;
    if ($value$plusargs("B_LATE_MAX=%d", value)) b_late_max = value;
    if ($value$plusargs("MEM_RD_ERR_PCT=%d", value)) mem_rd_err_pct = value;
    if ($value$plusargs("MEM_WR_ERR_PCT=%d", value)) mem_wr_err_pct = value;
    if ($value$plusargs("HOST_R_READY_PCT=%d", value)) host_r_ready_pct = value;
    if ($value$plusargs("HOST_B_READY_PCT=%d", value)) host_b_ready_pct = value;
    if ($value$plusargs("HOST_VALID_PCT=%d", value)) host_valid_pct = value;
    if ($value$plusargs("SNOOP_LIMIT=%d", value)) snoop_limit = value;
  endfunction

  function string describe();
    return $sformatf(
        "memory latency %0d jitter %0d ready %0d%%, B after %0d+%0d, %0d%% late up to %0d",
        mem_latency,
        mem_jitter,
        mem_ready_pct,
        b_latency,
        b_jitter,
        b_late_pct,
        b_late_max
    );
  endfunction

endclass
