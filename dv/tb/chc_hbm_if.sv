interface chc_hbm_if
  import chc_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned Ports = 4;

  logic rst_n[Ports];

  logic aw_valid[Ports];
  logic aw_ready[Ports];
  axi_ax_t aw[Ports];
  logic w_valid[Ports];
  logic w_ready[Ports];
  axi_w_t w[Ports];
  logic b_valid[Ports];
  logic b_ready[Ports];
  axi_b_t b[Ports];
  logic ar_valid[Ports];
  logic ar_ready[Ports];
  axi_ax_t ar[Ports];
  logic r_valid[Ports];
  logic r_ready[Ports];
  axi_r_t r[Ports];

endinterface
