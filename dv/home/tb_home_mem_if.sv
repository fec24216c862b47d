interface tb_home_mem_if
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i
);

  logic    aw_valid[Slices];
  logic    aw_ready[Slices];
  mem_ax_t aw      [Slices];
  logic    w_valid [Slices];
  logic    w_ready [Slices];
  axi_w_t  w       [Slices];
  logic    b_valid [Slices];
  logic    b_ready [Slices];
  mem_b_t  b       [Slices];
  logic    ar_valid[Slices];
  logic    ar_ready[Slices];
  mem_ax_t ar      [Slices];
  logic    r_valid [Slices];
  logic    r_ready [Slices];
  mem_r_t  r       [Slices];

endinterface
