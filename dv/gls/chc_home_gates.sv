// The synthesized netlist under the name of the RTL top, so that the testbench instantiates it
// unchanged. Its filter sets are fixed by the synthesis run and SfSets is not passed on.
module chc_home
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

    // device links, from the device
    input  logic      [Devices-1:0] dev_req_valid_i,
    input  req_msg_t  [Devices-1:0] dev_req_msg_i,
    output logic      [Devices-1:0] dev_req_credit_o,
    input  logic      [Devices-1:0] dev_edat_valid_i,
    input  dat_msg_t  [Devices-1:0] dev_edat_msg_i,
    output logic      [Devices-1:0] dev_edat_credit_o,
    input  logic      [Devices-1:0] dev_srsp_valid_i,
    input  srsp_msg_t [Devices-1:0] dev_srsp_msg_i,
    output logic      [Devices-1:0] dev_srsp_credit_o,

    // device links, to the device
    output logic     [Devices-1:0] dev_rsp_valid_o,
    output rsp_msg_t [Devices-1:0] dev_rsp_msg_o,
    input  logic     [Devices-1:0] dev_rsp_credit_i,
    output logic     [Devices-1:0] dev_fdat_valid_o,
    output dat_msg_t [Devices-1:0] dev_fdat_msg_o,
    input  logic     [Devices-1:0] dev_fdat_credit_i,
    output logic     [Devices-1:0] dev_snp_valid_o,
    output snp_msg_t [Devices-1:0] dev_snp_msg_o,
    input  logic     [Devices-1:0] dev_snp_credit_i,
    input  logic     [Devices-1:0] dev_link_active_i,

    // host port, AXI4 slave
    input  logic    host_aw_valid_i,
    output logic    host_aw_ready_o,
    input  axi_ax_t host_aw_i,
    input  logic    host_w_valid_i,
    output logic    host_w_ready_o,
    input  axi_w_t  host_w_i,
    output logic    host_b_valid_o,
    input  logic    host_b_ready_i,
    output axi_b_t  host_b_o,
    input  logic    host_ar_valid_i,
    output logic    host_ar_ready_o,
    input  axi_ax_t host_ar_i,
    output logic    host_r_valid_o,
    input  logic    host_r_ready_i,
    output axi_r_t  host_r_o,

    // memory ports, one AXI4 master per slice
    output logic    [Slices-1:0] mem_aw_valid_o,
    input  logic    [Slices-1:0] mem_aw_ready_i,
    output mem_ax_t [Slices-1:0] mem_aw_o,
    output logic    [Slices-1:0] mem_w_valid_o,
    input  logic    [Slices-1:0] mem_w_ready_i,
    output axi_w_t  [Slices-1:0] mem_w_o,
    input  logic    [Slices-1:0] mem_b_valid_i,
    output logic    [Slices-1:0] mem_b_ready_o,
    input  mem_b_t  [Slices-1:0] mem_b_i,
    output logic    [Slices-1:0] mem_ar_valid_o,
    input  logic    [Slices-1:0] mem_ar_ready_i,
    output mem_ax_t [Slices-1:0] mem_ar_o,
    input  logic    [Slices-1:0] mem_r_valid_i,
    output logic    [Slices-1:0] mem_r_ready_o,
    input  mem_r_t  [Slices-1:0] mem_r_i,

    // registers
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o
);

  chc_home_netlist u_netlist (.*);

endmodule
