package tb_home_pkg;

  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_env_pkg::*;

  // the link position that the scripted driver can take over
  localparam int RawDevice = 3;

  `include "tb_home_cfg.svh"
  `include "tb_home_index.svh"
  `include "tb_home_fallback.svh"
  `include "tb_home_memory.svh"
  `include "tb_home_apb.svh"
  `include "tb_home_links.svh"
  `include "tb_home_raw.svh"
  `include "tb_home_env.svh"
  `include "tb_home_test.svh"
  `include "tb_home_smoke.svh"
  `include "tb_home_rules.svh"
  `include "tb_home_review.svh"
  `include "tb_home_errors.svh"
  `include "tb_home_regions.svh"
  `include "tb_home_resets.svh"
  `include "tb_home_random.svh"
  `include "tb_home_stream.svh"
  `include "tb_home_factory.svh"

endpackage
