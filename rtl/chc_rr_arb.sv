`include "chc_assert.svh"

module chc_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic [       N-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o,
    output logic                valid_o
);

  // pointer marks the first requester with priority; the double-width
  // request vector finds the first one at or above it without a loop
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req_i & mask_q;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req_i & ~(req_i - 1'b1);
  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;
  assign valid_o = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = IdxWidth'(i);
      end
    end
  end

  // next priority starts just above the granted requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~(((grant_o - 1'b1) | grant_o));
    end
  end

  `CHC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `CHC_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)
  `CHC_ASSERT(GrantWhenRequested, (req_i != '0) |-> (grant_o != '0))

endmodule
