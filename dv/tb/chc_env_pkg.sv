package chc_env_pkg;
  import chc_pkg::*;
  import chc_bhome_pkg::*;

`ifdef CHC_SETS
  localparam int unsigned TbSets = `CHC_SETS;
`else
  localparam int unsigned TbSets = SetsDefault;
`endif

  `include "env_model.svh"
  `include "env_txn.svh"
  `include "env_agent.svh"
  `include "env_race.svh"
  `include "env_env.svh"
  `include "env_cluster.svh"
  `include "env_tests.svh"

endpackage
