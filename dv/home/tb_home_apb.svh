// APB4 master of the home's registers (target 4) and of each device's (targets 0 to 3)
class tb_home_apb;
  localparam int HomeTarget = Devices;

  virtual chc_link_if dev_vif[Devices];
  virtual tb_home_ctl_if home_vif;
  bit busy[Devices+1];

  function new(virtual chc_link_if dev_vif[Devices], virtual tb_home_ctl_if home_vif);
    this.dev_vif = dev_vif;
    this.home_vif = home_vif;
    foreach (dev_vif[d]) idle_device(d);
    idle_home();
  endfunction

  function void idle_device(int d);
    dev_vif[d].apb_psel = 1'b0;
    dev_vif[d].apb_penable = 1'b0;
    dev_vif[d].apb_pwrite = 1'b0;
    dev_vif[d].apb_paddr = '0;
    dev_vif[d].apb_pwdata = '0;
    dev_vif[d].apb_pstrb = '0;
    dev_vif[d].apb_pprot = '0;
  endfunction

  function void idle_home();
    home_vif.apb_psel = 1'b0;
    home_vif.apb_penable = 1'b0;
    home_vif.apb_pwrite = 1'b0;
    home_vif.apb_paddr = '0;
    home_vif.apb_pwdata = '0;
    home_vif.apb_pstrb = '0;
    home_vif.apb_pprot = '0;
  endfunction

  // setup phase from the next falling edge, access phase until PREADY
  task access(int target, bit write, logic [ApbAddrWidth-1:0] addr,
              logic [ApbDataWidth-1:0] wdata, output logic [ApbDataWidth-1:0] rdata,
              output bit slverr, input logic [3:0] strb = 4'hf);
    while (busy[target]) @(posedge home_vif.clk_i);
    busy[target] = 1;
    @(negedge home_vif.clk_i);
    if (target == HomeTarget) begin
      home_vif.apb_psel = 1'b1;
      home_vif.apb_penable = 1'b0;
      home_vif.apb_pwrite = write;
      home_vif.apb_paddr = addr;
      home_vif.apb_pwdata = wdata;
      home_vif.apb_pstrb = write ? strb : 4'h0;
      @(negedge home_vif.clk_i);
      home_vif.apb_penable = 1'b1;
      do @(posedge home_vif.clk_i); while (home_vif.apb_pready !== 1'b1);
      rdata  = home_vif.apb_prdata;
      slverr = home_vif.apb_pslverr;
      @(negedge home_vif.clk_i);
      idle_home();
    end else begin
      dev_vif[target].apb_psel = 1'b1;
      dev_vif[target].apb_penable = 1'b0;
      dev_vif[target].apb_pwrite = write;
      dev_vif[target].apb_paddr = addr;
      dev_vif[target].apb_pwdata = wdata;
      dev_vif[target].apb_pstrb = write ? strb : 4'h0;
      @(negedge home_vif.clk_i);
      dev_vif[target].apb_penable = 1'b1;
      do @(posedge home_vif.clk_i); while (dev_vif[target].apb_pready !== 1'b1);
      rdata  = dev_vif[target].apb_prdata;
      slverr = dev_vif[target].apb_pslverr;
      @(negedge home_vif.clk_i);
      idle_device(target);
    end
    busy[target] = 0;
  endtask

  task write(int target, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data,
             output bit slverr);
    logic [ApbDataWidth-1:0] unused;
    access(target, 1'b1, addr, data, unused, slverr);
  endtask

  task read(int target, logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
            output bit slverr);
    access(target, 1'b0, addr, '0, data, slverr);
  endtask

endclass
