interface hport_ctl_if
  import chc_pkg::*;
(
    input logic clk_i
);

  timeunit 1ns; timeprecision 1ps;

  logic rst_n;

  // registers and interrupt
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // the testbench drives on the falling edge and samples on this strobe, late in the same
  // cycle, so that it sees exactly what the next rising edge takes
  logic strobe = 1'b0;
  always @(negedge clk_i) begin
    #1.2 strobe = 1'b1;
    #0.2 strobe = 1'b0;
  end

endinterface
