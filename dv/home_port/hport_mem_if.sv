interface hport_mem_if
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i
);

  logic    [Slices-1:0] aw_valid;
  logic    [Slices-1:0] aw_ready;
  mem_ax_t [Slices-1:0] aw;
  logic    [Slices-1:0] w_valid;
  logic    [Slices-1:0] w_ready;
  axi_w_t  [Slices-1:0] w;
  logic    [Slices-1:0] b_valid;
  logic    [Slices-1:0] b_ready;
  mem_b_t  [Slices-1:0] b;
  logic    [Slices-1:0] ar_valid;
  logic    [Slices-1:0] ar_ready;
  mem_ax_t [Slices-1:0] ar;
  logic    [Slices-1:0] r_valid;
  logic    [Slices-1:0] r_ready;
  mem_r_t  [Slices-1:0] r;

endinterface
