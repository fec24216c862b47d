class hport_cfg;

  int unsigned sf_sets = TbSfSets;
  window_base_t hbm_base = 17'h1;
  bit trace;
  longint unsigned timeout = 400000;

  // memory model
  int unsigned mem_latency = 12;
  int unsigned hbm_latency = 8;
  int unsigned mem_jitter = 10;
  int unsigned mem_ready_pct = 85;
  int unsigned b_late_pct = 0;
  int unsigned b_late = 150;

  // host master
  int unsigned r_ready_pct = 100;
  int unsigned b_ready_pct = 100;

  // device drivers
  int unsigned rsp_credits = RspCreditsDefault;
  int unsigned fdat_credits = FillCreditsDefault;
  int unsigned snp_credits = SnpCreditsDefault;
  int unsigned snp_delay = 3;
  int unsigned credit_delay = 2;

  function int set_bits();
    return $clog2(sf_sets);
  endfunction

  function void from_plusargs();
    int value;
    if ($value$plusargs("TRACE=%d", value)) trace = value != 0;
    if ($value$plusargs("TIMEOUT=%d", value)) timeout = value;
    if ($value$plusargs("MEM_LATENCY=%d", value)) mem_latency = value;
    if ($value$plusargs("HBM_LATENCY=%d", value)) hbm_latency = value;
    if ($value$plusargs("MEM_JITTER=%d", value)) mem_jitter = value;
    if ($value$plusargs("MEM_READY_PCT=%d", value)) mem_ready_pct = value;
    if ($value$plusargs("B_LATE_PCT=%d", value)) b_late_pct = value;
    if ($value$plusargs("B_LATE=%d", value)) b_late = value;
    if ($value$plusargs("R_READY_PCT=%d", value)) r_ready_pct = value;
    if ($value$plusargs("B_READY_PCT=%d", value)) b_ready_pct = value;
    if ($value$plusargs("RSP_CREDITS=%d", value)) rsp_credits = value;
    if ($value$plusargs("FDAT_CREDITS=%d", value)) fdat_credits = value;
    if ($value$plusargs("SNP_CREDITS=%d", value)) snp_credits = value;
    if ($value$plusargs("SNP_DELAY=%d", value)) snp_delay = value;
    if ($value$plusargs("CREDIT_DELAY=%d", value)) credit_delay = value;
  endfunction

endclass
