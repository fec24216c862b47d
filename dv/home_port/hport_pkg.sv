package hport_pkg;

  timeunit 1ns; timeprecision 1ps;

  import chc_pkg::*;
  import chc_home_pkg::*;

`ifdef CHC_HOME_SF_SETS
  localparam int unsigned TbSfSets = `CHC_HOME_SF_SETS;
`else
  localparam int unsigned TbSfSets = SfSetsDefault;
`endif

  typedef class hport_env;

  `include "hport_util.svh"
  `include "hport_cfg.svh"
  `include "hport_model.svh"
  `include "hport_mem.svh"
  `include "hport_host.svh"
  `include "hport_apb.svh"
  `include "hport_dev.svh"
  `include "hport_env.svh"
  `include "hport_flow.svh"
  `include "hport_test.svh"
  `include "hport_test_host.svh"
  `include "hport_test_regs.svh"
  `include "hport_test_link.svh"
  `include "hport_test_rules.svh"
  `include "hport_test_filter.svh"
  `include "hport_test_region.svh"
  `include "hport_test_reset.svh"
  `include "hport_test_lanes.svh"
  `include "hport_tests.svh"

endpackage
