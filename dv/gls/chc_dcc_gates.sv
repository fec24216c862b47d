// The layout netlist under the name of the RTL top, so that the testbench instantiates it
// unchanged. Its parameters are fixed by the synthesis run and are not passed on.
module chc_dcc
  import chc_pkg::*;
#(
    parameter int unsigned Sets        = SetsDefault,
    parameter int unsigned RspCredits  = RspCreditsDefault,
    parameter int unsigned FillCredits = FillCreditsDefault,
    parameter int unsigned SnpCredits  = SnpCreditsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input inst_id_t     instance_id_i,
    input window_base_t hbm_base_i,

    // cluster axi4 slave
    input  logic    s_aw_valid_i,
    output logic    s_aw_ready_o,
    input  axi_ax_t s_aw_i,
    input  logic    s_w_valid_i,
    output logic    s_w_ready_o,
    input  axi_w_t  s_w_i,
    output logic    s_b_valid_o,
    input  logic    s_b_ready_i,
    output axi_b_t  s_b_o,
    input  logic    s_ar_valid_i,
    output logic    s_ar_ready_o,
    input  axi_ax_t s_ar_i,
    output logic    s_r_valid_o,
    input  logic    s_r_ready_i,
    output axi_r_t  s_r_o,

    // host link, device to home
    output logic      req_valid_o,
    output req_msg_t  req_msg_o,
    input  logic      req_credit_i,
    output logic      edat_valid_o,
    output dat_msg_t  edat_msg_o,
    input  logic      edat_credit_i,
    output logic      srsp_valid_o,
    output srsp_msg_t srsp_msg_o,
    input  logic      srsp_credit_i,

    // host link, home to device
    input  logic     rsp_valid_i,
    input  rsp_msg_t rsp_msg_i,
    output logic     rsp_credit_o,
    input  logic     fdat_valid_i,
    input  dat_msg_t fdat_msg_i,
    output logic     fdat_credit_o,
    input  logic     snp_valid_i,
    input  snp_msg_t snp_msg_i,
    output logic     snp_credit_o,
    output logic     link_active_o,

    // hbm axi4 master
    output logic    m_aw_valid_o,
    input  logic    m_aw_ready_i,
    output axi_ax_t m_aw_o,
    output logic    m_w_valid_o,
    input  logic    m_w_ready_i,
    output axi_w_t  m_w_o,
    input  logic    m_b_valid_i,
    output logic    m_b_ready_o,
    input  axi_b_t  m_b_i,
    output logic    m_ar_valid_o,
    input  logic    m_ar_ready_i,
    output axi_ax_t m_ar_o,
    input  logic    m_r_valid_i,
    output logic    m_r_ready_o,
    input  axi_r_t  m_r_i,

    // apb4 registers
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

  chc_dcc_netlist u_netlist (.*);

endmodule
