interface tb_home_ctl_if
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i
);

  // home reset, and device 3 replaced by the scripted link driver
  logic rst_n;
  logic raw_sel;

  // register port and interrupt of the home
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

  // slice events, read from inside the home
  slice_evt_t evt[Slices];

  // RSP and SNP credit returns of each device held back, with the pulses owed and held so far
  logic hold_rsp[Devices];
  logic hold_snp[Devices];
  int unsigned rsp_owed[Devices];
  int unsigned rsp_held[Devices];
  int unsigned snp_owed[Devices];
  int unsigned snp_held[Devices];

endinterface
