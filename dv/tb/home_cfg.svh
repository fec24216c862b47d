class chc_home_cfg;

  // latency of the home, cycles each way unless a direction is set alone
  int unsigned latency = 4;
  int latency_to_home = -1;
  int latency_to_device = -1;
  int unsigned round_trip = 0;
  int unsigned jitter = 0;
  int unsigned fdat_skew = 3;
  int unsigned credit_delay = 2;

  // credits the home advertises
  int unsigned req_credits = 16;
  int unsigned edat_credits = 8;
  int unsigned srsp_credits = 8;

  // credits the devices advertise
  int unsigned rsp_credits = RspCreditsDefault;
  int unsigned fdat_credits = FillCreditsDefault;
  int unsigned snp_credits = SnpCreditsDefault;

  window_base_t hbm_base = 17'h1;

  // hbm model
  int unsigned hbm_latency = 20;
  int unsigned hbm_jitter = 10;
  int unsigned hbm_ready_pct = 80;
  int unsigned hbm_rd_err_pct = 0;
  int unsigned hbm_wr_err_pct = 0;

  // host agent reads that probe without caching
  int unsigned host_probe_pct = 30;

  bit trace;

  function int unsigned latency_in();
    if (round_trip != 0) return round_trip / 2;
    return latency_to_home >= 0 ? latency_to_home : latency;
  endfunction

  function int unsigned latency_out();
    if (round_trip != 0) return round_trip - round_trip / 2;
    return latency_to_device >= 0 ? latency_to_device : latency;
  endfunction

  function bit jitter_on();
    return round_trip == 0 && jitter != 0;
  endfunction

  function void from_plusargs();
    int unsigned value;
    if ($value$plusargs("LATENCY=%d", value)) latency = value;
    if ($value$plusargs("LATENCY_TO_HOME=%d", value)) latency_to_home = value;
    if ($value$plusargs("LATENCY_TO_DEVICE=%d", value)) latency_to_device = value;
    if ($value$plusargs("ROUND_TRIP=%d", value)) round_trip = value;
    if ($value$plusargs("JITTER=%d", value)) jitter = value;
    if ($value$plusargs("FDAT_SKEW=%d", value)) fdat_skew = value;
    if ($value$plusargs("CREDIT_DELAY=%d", value)) credit_delay = value;
    if ($value$plusargs("REQ_CREDITS=%d", value)) req_credits = value;
    if ($value$plusargs("EDAT_CREDITS=%d", value)) edat_credits = value;
    if ($value$plusargs("SRSP_CREDITS=%d", value)) srsp_credits = value;
    if ($value$plusargs("HBM_LATENCY=%d", value)) hbm_latency = value;
    if ($value$plusargs("HBM_JITTER=%d", value)) hbm_jitter = value;
    if ($value$plusargs("HBM_READY_PCT=%d", value)) hbm_ready_pct = value;
    if ($value$plusargs("HBM_RD_ERR_PCT=%d", value)) hbm_rd_err_pct = value;
    if ($value$plusargs("HBM_WR_ERR_PCT=%d", value)) hbm_wr_err_pct = value;
    if ($value$plusargs("HOST_PROBE_PCT=%d", value)) host_probe_pct = value;
    if ($test$plusargs("HOME_TRACE")) trace = 1;
  endfunction

  function string describe();
    return $sformatf(
        "latency %0d/%0d jitter %0d credits req %0d edat %0d srsp %0d hbm latency %0d",
        latency_in(),
        latency_out(),
        jitter_on() ? jitter : 0,
        req_credits,
        edat_credits,
        srsp_credits,
        hbm_latency
    );
  endfunction

endclass
