interface hport_link_if
  import chc_pkg::*;
(
    input logic clk_i
);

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

endinterface
