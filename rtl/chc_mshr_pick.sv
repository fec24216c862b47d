`include "chc_assert.svh"

module chc_mshr_pick #(
    parameter int unsigned Entries = 64,
    parameter int unsigned Width = 1,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [ Entries-1:0]            ready_i,
    input  logic [ Entries-1:0][Width-1:0] payload_i,
    output logic                           valid_o,
    output logic [IdxWidth-1:0]            idx_o,
    output logic [   Width-1:0]            payload_o,
    input  logic                           take_i,
    output logic [ Entries-1:0]            load_o
);

  logic valid_q;
  logic [IdxWidth-1:0] idx_q;
  logic [Width-1:0] payload_q;
  logic [Entries-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic grant_valid;
  logic load;
  logic [Width-1:0] grant_payload;

  chc_group_arb #(
      .N(Entries)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (ready_i),
      .advance_i  (load),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  always_comb begin
    grant_payload = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (grant[i]) begin
        grant_payload |= payload_i[i];
      end
    end
  end

  assign load   = grant_valid && (!valid_q || take_i);
  assign load_o = load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      idx_q   <= '0;
    end else if (load) begin
      valid_q <= 1'b1;
      idx_q   <= grant_idx;
    end else if (take_i) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      payload_q <= grant_payload;
    end
  end

  assign valid_o = valid_q;
  assign idx_o = idx_q;
  assign payload_o = payload_q;

  `CHC_ASSERT_KNOWN(TakeKnown, take_i)
  `CHC_ASSERT(TakeWhenValid, take_i |-> valid_q)
  `CHC_ASSERT(HeldUntilTaken, valid_q && !take_i |=> valid_q && $stable(idx_q) && $stable(payload_q
                                                                                             ))

endmodule
