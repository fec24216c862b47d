interface chc_link_if
  import chc_pkg::*;
(
    input logic clk_i
);

  // instance reset, driven by the testbench
  logic rst_n;

  // device to home
  logic req_valid;
  req_msg_t req_msg;
  logic req_credit;
  logic edat_valid;
  dat_msg_t edat_msg;
  logic edat_credit;
  logic srsp_valid;
  srsp_msg_t srsp_msg;
  logic srsp_credit;

  // home to device
  logic rsp_valid;
  rsp_msg_t rsp_msg;
  logic rsp_credit;
  logic fdat_valid;
  dat_msg_t fdat_msg;
  logic fdat_credit;
  logic snp_valid;
  snp_msg_t snp_msg;
  logic snp_credit;

  logic link_active;

  // tag writes of the banks, for tests that time a race
  tag_obs_t [Banks-1:0] tag_obs;

  // register port and interrupt
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ApbAddrWidth-1:0] apb_paddr;
  logic [ApbDataWidth-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

endinterface
