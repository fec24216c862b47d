`ifndef CHC_SETS
`define CHC_SETS 256
`endif

package chc_bhome_pkg;

  import chc_pkg::*;

  `include "home_cfg.svh"
  `include "home_mem.svh"
  `include "home_observer.svh"
  `include "home_txn.svh"
  `include "home_link.svh"
  `include "home_core.svh"
  `include "home_hbm.svh"
  `include "home_tests.svh"
  `include "home_race_tests.svh"
  `include "home_own_tests.svh"
  `include "home_err_tests.svh"
  `include "home_reset_tests.svh"
  `include "home_table_tests.svh"
  `include "home_table_wait_tests.svh"
  `include "home_table_spread_tests.svh"
  `include "home_order_tests.svh"
  `include "home_write_wait_tests.svh"

  // checkers report through the home when there is one
  function automatic void tb_error(string msg);
    if (chc_bhome::current != null) chc_bhome::current.report_error(msg);
    else $error("%s", msg);
  endfunction

endpackage
