package tb_slice_pkg;

  import chc_pkg::*;
  import chc_home_pkg::*;

`include "tb_slice_base.svh"
`include "tb_slice_model.svh"
`include "tb_slice_agents.svh"
`include "tb_slice_env.svh"
`include "tb_slice_tests.svh"

endpackage
