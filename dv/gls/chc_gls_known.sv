module chc_gls_known
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      s_aw_ready_o,
    input logic      s_w_ready_o,
    input logic      s_b_valid_o,
    input axi_b_t    s_b_o,
    input logic      s_ar_ready_o,
    input logic      s_r_valid_o,
    input axi_r_t    s_r_o,
    input logic      req_valid_o,
    input req_msg_t  req_msg_o,
    input logic      edat_valid_o,
    input dat_msg_t  edat_msg_o,
    input logic      srsp_valid_o,
    input srsp_msg_t srsp_msg_o,
    input logic      rsp_credit_o,
    input logic      fdat_credit_o,
    input logic      snp_credit_o,
    input logic      link_active_o,
    input logic      m_aw_valid_o,
    input axi_ax_t   m_aw_o,
    input logic      m_w_valid_o,
    input axi_w_t    m_w_o,
    input logic      m_b_ready_o,
    input logic      m_ar_valid_o,
    input axi_ax_t   m_ar_o,
    input logic      m_r_ready_o,
    input logic      apb_pready_o,
    input logic      apb_pslverr_o,
    input logic      irq_o
);

  localparam int unsigned Controls = 20;

  // control outputs in port order
  localparam string ControlNames[Controls] = '{
      "s_aw_ready_o",
      "s_w_ready_o",
      "s_b_valid_o",
      "s_ar_ready_o",
      "s_r_valid_o",
      "req_valid_o",
      "edat_valid_o",
      "srsp_valid_o",
      "rsp_credit_o",
      "fdat_credit_o",
      "snp_credit_o",
      "link_active_o",
      "m_aw_valid_o",
      "m_w_valid_o",
      "m_b_ready_o",
      "m_ar_valid_o",
      "m_r_ready_o",
      "apb_pready_o",
      "apb_pslverr_o",
      "irq_o"
  };

  logic [Controls-1:0] controls;
  assign controls = {
    s_aw_ready_o,
    s_w_ready_o,
    s_b_valid_o,
    s_ar_ready_o,
    s_r_valid_o,
    req_valid_o,
    edat_valid_o,
    srsp_valid_o,
    rsp_credit_o,
    fdat_credit_o,
    snp_credit_o,
    link_active_o,
    m_aw_valid_o,
    m_w_valid_o,
    m_b_ready_o,
    m_ar_valid_o,
    m_r_ready_o,
    apb_pready_o,
    apb_pslverr_o,
    irq_o
  };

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
  localparam int unsigned PayloadBits = $bits(
      axi_b_t
  ) + $bits(
      axi_r_t
  ) + $bits(
      req_msg_t
  ) + $bits(
      dat_msg_t
  ) + $bits(
      srsp_msg_t
  ) + 2 * $bits(
      axi_ax_t
  ) + $bits(
      axi_w_t
  );
  logic [PayloadBits-1:0] payloads;
  assign payloads = {s_b_o, s_r_o, req_msg_o, edat_msg_o, srsp_msg_o, m_aw_o, m_w_o, m_ar_o};

  function automatic int unsigned unknown_bits();
    int unsigned count = 0;
    for (int unsigned i = 0; i < PayloadBits; i++) count += int'($isunknown(payloads[i]));
    return count;
  endfunction

  always @(posedge clk_i) begin
    edges++;
    if (rst_ni === 1'b0) begin
      if (!started)
        $display(
            "GLS START %m: %0d unknown payload bits at the first edge in reset", unknown_bits()
        );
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
        if ($isunknown(control(i))) fail(ControlNames[i], $sformatf("is %b", control(i)));
        else if (rst_ni === 1'b0 && control(i) !== 1'b0) fail(ControlNames[i], "is high in reset");
      end
      if (rst_ni === 1'b0) reset_edges++;

      payload("s_b_o", s_b_valid_o, 128'(s_b_o));
      payload("s_r_o id, resp, last", s_r_valid_o, 128'({s_r_o.id, s_r_o.resp, s_r_o.last}));
      payload("req_msg_o", req_valid_o, 128'(req_msg_o));
      payload("edat_msg_o tag", edat_valid_o, 128'(edat_msg_o.tag));
      payload("srsp_msg_o op, has_data, tag", srsp_valid_o, 128'({
              srsp_msg_o.op, srsp_msg_o.has_data, srsp_msg_o.tag}));
      payload("m_aw_o", m_aw_valid_o, 128'(m_aw_o));
      payload("m_w_o strb, last", m_w_valid_o, 128'({m_w_o.strb, m_w_o.last}));
      payload("m_ar_o", m_ar_valid_o, 128'(m_ar_o));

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

// every netlist instance, whatever the testbench around it
bind chc_dcc_netlist chc_gls_known u_gls_known (.*);
