class hport_apb_xfer;
  bit write;
  logic [ApbAddrWidth-1:0] addr;
  logic [31:0] wdata;
  logic [3:0] strb;
  logic [2:0] prot;
  logic [31:0] rdata;
  bit slverr;
  bit done;
  bit lost;
  longint t_setup = -1;
  longint t_done = -1;
endclass

class hport_apb;

  hport_env env;
  virtual hport_ctl_if vif;

  hport_apb_xfer queue[$];
  hport_apb_xfer cur;
  bit access;

  function new(hport_env env, virtual hport_ctl_if vif);
    this.env = env;
    this.vif = vif;
  endfunction

  function hport_apb_xfer post(bit write, int unsigned addr, logic [31:0] wdata = '0,
                               logic [3:0] strb = 4'hf);
    hport_apb_xfer xfer = new();
    xfer.write = write;
    xfer.addr  = ApbAddrWidth'(addr);
    xfer.wdata = wdata;
    xfer.strb  = write ? strb : 4'h0;
    xfer.prot  = 3'($urandom_range(7, 0));
    queue.push_back(xfer);
    return xfer;
  endfunction

  function void drive(longint cycle, bit in_reset);
    if (in_reset) begin
      if (cur != null) begin
        cur.lost = 1;
        cur.done = 1;
        cur = null;
      end
      access = 0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      return;
    end
    if (cur != null && !access) begin
      access = 1;
      vif.penable = 1'b1;
      return;
    end
    if (cur != null) return;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    if (queue.size() == 0) return;
    cur = queue.pop_front();
    cur.t_setup = cycle;
    access = 0;
    vif.psel = 1'b1;
    vif.pwrite = cur.write;
    vif.paddr = cur.addr;
    vif.pwdata = cur.wdata;
    vif.pstrb = cur.strb;
    vif.pprot = cur.prot;
  endfunction

  function void sample (longint cycle, bit in_reset);
    if (in_reset) begin
      if (vif.pready !== 1'b0) env.error("APB: pready high in reset");
      if (vif.irq !== 1'b0) env.error("irq_o high in reset");
      return;
    end
    if ($isunknown(vif.irq)) env.error("irq_o unknown");
    if (cur == null || !access) return;
    if (vif.pready !== 1'b1) begin
      env.error(
          $sformatf(
          "APB: wait state in the access phase of %s %h", cur.write ? "write" : "read", cur.addr));
      return;
    end
    if ($isunknown({vif.pslverr, vif.prdata}))
      env.error($sformatf("APB: unknown response at %h", cur.addr));
    cur.rdata  = vif.prdata;
    cur.slverr = vif.pslverr;
    cur.t_done = cycle;
    cur.done   = 1;
    env.on_apb(cur);
    cur = null;
    access = 0;
  endfunction

endclass
