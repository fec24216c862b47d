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

  // pointer marks the first requester with priority. The first requester is
  // found by a log-depth prefix or, because a subtract or a priority loop over
  // 64 requesters is synthesized as a ripple chain that misses the clock.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_below;
  logic [N-1:0] plain_below;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic masked_valid;

  // bit i is set when any bit below i is set
  function automatic logic [N-1:0] any_below(logic [N-1:0] vector);
    logic [N-1:0] seen;
    seen = vector;
    for (int unsigned step = 1; step < N; step *= 2) begin
      seen |= seen << step;
    end
    return seen << 1;
  endfunction

  assign masked_req = req_i & mask_q;
  assign masked_below = any_below(masked_req);
  assign plain_below = any_below(req_i);
  assign masked_valid = (masked_req != '0);
  assign masked_grant = masked_req & ~masked_below;
  assign plain_grant = req_i & ~plain_below;
  assign grant_o = masked_valid ? masked_grant : plain_grant;
  assign valid_o = (req_i != '0);

  // the grant is one-hot, so its index is an or of the granted positions
  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_idx_o |= grant_o[i] ? IdxWidth'(i) : '0;
    end
  end

  // next priority starts just above the granted requester, which is the
  // lowest request, so the positions above it are already known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= masked_valid ? masked_below : plain_below;
    end
  end

  `CHC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `CHC_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)
  `CHC_ASSERT(GrantWhenRequested, (req_i != '0) |-> (grant_o != '0))

endmodule
