module chc_gls_home_known
  import chc_pkg::*;
  import chc_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [     Devices-1:0] dev_req_credit_o,
    input logic     [     Devices-1:0] dev_edat_credit_o,
    input logic     [     Devices-1:0] dev_srsp_credit_o,
    input logic     [     Devices-1:0] dev_rsp_valid_o,
    input rsp_msg_t [     Devices-1:0] dev_rsp_msg_o,
    input logic     [     Devices-1:0] dev_fdat_valid_o,
    input dat_msg_t [     Devices-1:0] dev_fdat_msg_o,
    input logic     [     Devices-1:0] dev_snp_valid_o,
    input snp_msg_t [     Devices-1:0] dev_snp_msg_o,
    input logic                        host_aw_ready_o,
    input logic                        host_w_ready_o,
    input logic                        host_b_valid_o,
    input axi_b_t                      host_b_o,
    input logic                        host_ar_ready_o,
    input logic                        host_r_valid_o,
    input axi_r_t                      host_r_o,
    input logic     [      Slices-1:0] mem_aw_valid_o,
    input mem_ax_t  [      Slices-1:0] mem_aw_o,
    input logic     [      Slices-1:0] mem_w_valid_o,
    input axi_w_t   [      Slices-1:0] mem_w_o,
    input logic     [      Slices-1:0] mem_b_ready_o,
    input logic     [      Slices-1:0] mem_ar_valid_o,
    input mem_ax_t  [      Slices-1:0] mem_ar_o,
    input logic     [      Slices-1:0] mem_r_ready_o,
    input logic                        apb_psel_i,
    input logic                        apb_penable_i,
    input logic                        apb_pwrite_i,
    input logic     [ApbDataWidth-1:0] apb_prdata_o,
    input logic                        apb_pready_o,
    input logic                        apb_pslverr_o,
    input logic                        irq_o
);

  // control outputs in port order, one name per bit
  localparam int unsigned Groups = 19;
  localparam string GroupNames[Groups] = '{
      "dev_req_credit_o",
      "dev_edat_credit_o",
      "dev_srsp_credit_o",
      "dev_rsp_valid_o",
      "dev_fdat_valid_o",
      "dev_snp_valid_o",
      "host_aw_ready_o",
      "host_w_ready_o",
      "host_b_valid_o",
      "host_ar_ready_o",
      "host_r_valid_o",
      "mem_aw_valid_o",
      "mem_w_valid_o",
      "mem_b_ready_o",
      "mem_ar_valid_o",
      "mem_r_ready_o",
      "apb_pready_o",
      "apb_pslverr_o",
      "irq_o"
  };
  localparam int unsigned GroupWidths[Groups] = '{
      Devices,
      Devices,
      Devices,
      Devices,
      Devices,
      Devices,
      1,
      1,
      1,
      1,
      1,
      Slices,
      Slices,
      Slices,
      Slices,
      Slices,
      1,
      1,
      1
  };
  localparam int unsigned Controls = 6 * Devices + 5 * Slices + 8;

  logic [Controls-1:0] controls;
  assign controls = {
    dev_req_credit_o,
    dev_edat_credit_o,
    dev_srsp_credit_o,
    dev_rsp_valid_o,
    dev_fdat_valid_o,
    dev_snp_valid_o,
    host_aw_ready_o,
    host_w_ready_o,
    host_b_valid_o,
    host_ar_ready_o,
    host_r_valid_o,
    mem_aw_valid_o,
    mem_w_valid_o,
    mem_b_ready_o,
    mem_ar_valid_o,
    mem_r_ready_o,
    apb_pready_o,
    apb_pslverr_o,
    irq_o
  };

  string control_names[Controls];

  initial begin
    int unsigned index;
    index = 0;
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned b = GroupWidths[g]; b > 0; b--) begin
        if (GroupWidths[g] == 1) control_names[index] = GroupNames[g];
        else control_names[index] = $sformatf("%s[%0d]", GroupNames[g], b - 1);
        index++;
      end
    end
    if (index != Controls) $fatal(1, "GLS UNKNOWN %m: %0d control names for %0d", index, Controls);
  end

  function automatic logic control(int unsigned index);
    return controls[Controls-1-index];
  endfunction

  longint unsigned edges;
  longint unsigned since_release;
  longint unsigned checked_edges;
  longint unsigned reset_edges;
  int unsigned failures;
  bit started;
  bit reported[string];

  function automatic string when();
    if (rst_ni === 1'b0) return $sformatf("cycle %0d, in reset", edges);
    return $sformatf("cycle %0d, %0d after reset release", edges, since_release);
  endfunction

  function automatic void fail(string name, string what);
    failures++;
    if (reported.exists(name)) return;
    reported[name] = 1;
    $error("GLS UNKNOWN %m: %s %s at %s", name, what, when());
  endfunction

  function automatic void payload(string name, logic valid, logic [127:0] fields);
    if (valid === 1'b1 && $isunknown(fields))
      fail(name, $sformatf("is %h while its valid is high", fields));
  endfunction

  // unknown payload bits at the first edge, which a run from X must have
  localparam int unsigned LinkBits = $bits(rsp_msg_t) + $bits(dat_msg_t) + $bits(snp_msg_t);
  localparam int unsigned HostBits = $bits(axi_b_t) + $bits(axi_r_t);
  localparam int unsigned MemBits = 2 * $bits(mem_ax_t) + $bits(axi_w_t);
  localparam int unsigned PayloadBits = Devices * LinkBits + HostBits + Slices * MemBits +
      ApbDataWidth;
  logic [PayloadBits-1:0] payloads;
  assign payloads = {
    dev_rsp_msg_o,
    dev_fdat_msg_o,
    dev_snp_msg_o,
    host_b_o,
    host_r_o,
    mem_aw_o,
    mem_w_o,
    mem_ar_o,
    apb_prdata_o
  };

  function automatic int unsigned unknown_bits();
    int unsigned count = 0;
    for (int unsigned i = 0; i < PayloadBits; i++) count += int'($isunknown(payloads[i]));
    return count;
  endfunction

  always @(posedge clk_i) begin
    edges++;
    if (rst_ni === 1'b0) begin
      if (!started) begin
        $display("GLS START %m: %0d unknown payload bits at the first edge in reset",
                 unknown_bits());
        if (edges != 1) fail("rst_ni", "is not asserted at the first clock edge");
      end
      started = 1;
      since_release = 0;
    end else if (started) begin
      since_release++;
    end

    // every control output known from the first edge in reset, and low in reset
    if (started) begin
      checked_edges++;
      if (rst_ni !== 1'b0 && rst_ni !== 1'b1) fail("rst_ni", $sformatf("is %b", rst_ni));
      for (int unsigned i = 0; i < Controls; i++) begin
        if ($isunknown(control(i))) fail(control_names[i], $sformatf("is %b", control(i)));
        else if (rst_ni === 1'b0 && control(i) !== 1'b0) fail(control_names[i], "is high in reset");
      end
      if (rst_ni === 1'b0) reset_edges++;

      for (int unsigned d = 0; d < Devices; d++) begin
        payload($sformatf("dev_rsp_msg_o[%0d]", d), dev_rsp_valid_o[d], 128'(dev_rsp_msg_o[d]));
        payload($sformatf("dev_fdat_msg_o[%0d] tag", d), dev_fdat_valid_o[d],
                128'(dev_fdat_msg_o[d].tag));
        payload($sformatf("dev_snp_msg_o[%0d]", d), dev_snp_valid_o[d], 128'(dev_snp_msg_o[d]));
      end
      payload("host_b_o", host_b_valid_o, 128'(host_b_o));
      payload("host_r_o id, resp, last", host_r_valid_o, 128'({
              host_r_o.id, host_r_o.resp, host_r_o.last}));
      for (int unsigned s = 0; s < Slices; s++) begin
        payload($sformatf("mem_aw_o[%0d]", s), mem_aw_valid_o[s], 128'(mem_aw_o[s]));
        payload($sformatf("mem_w_o[%0d] strb, last", s), mem_w_valid_o[s], 128'({
                mem_w_o[s].strb, mem_w_o[s].last}));
        payload($sformatf("mem_ar_o[%0d]", s), mem_ar_valid_o[s], 128'(mem_ar_o[s]));
      end
      payload("apb_prdata_o",
              apb_psel_i === 1'b1 && apb_penable_i === 1'b1 &&
                  apb_pready_o === 1'b1 && apb_pwrite_i === 1'b0,
              128'(apb_prdata_o));

      // a hang behind an unknown handshake would only end at the watchdog
      if (failures != 0) $fatal(1, "GLS UNKNOWN %m: run stopped at cycle %0d", edges);
    end
  end

  final begin
    $display(
        "GLS KNOWN %m: %0d control outputs over %0d cycles (%0d in reset), %0d unknown or wrong",
        Controls, checked_edges, reset_edges, failures);
  end

endmodule

bind chc_home_netlist chc_gls_home_known u_gls_known (.*);
