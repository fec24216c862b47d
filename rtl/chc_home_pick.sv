`include "chc_assert.svh"

module chc_home_pick #(
    parameter int unsigned N = 128,
    parameter int unsigned Groups = 8,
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

  localparam int unsigned Size = N / Groups;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned SizeWidth = (Size > 1) ? $clog2(Size) : 1;

  typedef logic [Groups-1:0] group_vec_t;
  typedef logic [Size-1:0] member_vec_t;

  // each group and the groups themselves keep a round-robin pointer, as a mask of the
  // positions above their last grant
  group_vec_t group_mask_q;
  member_vec_t [Groups-1:0] member_mask_q;

  group_vec_t group_req;
  group_vec_t group_grant;
  group_vec_t group_above;
  member_vec_t [Groups-1:0] member_grant;
  member_vec_t [Groups-1:0] member_above;
  logic [Groups-1:0][SizeWidth-1:0] member_idx;
  logic [GroupWidth-1:0] group_idx;
  logic [SizeWidth-1:0] granted_member_idx;

  // bit i is set when any bit below i is set, as a log-depth prefix or
  function automatic group_vec_t group_below(group_vec_t vector);
    group_vec_t seen;
    seen = vector;
    for (int unsigned step = 1; step < Groups; step *= 2) begin
      seen |= seen << step;
    end
    return seen << 1;
  endfunction

  function automatic member_vec_t member_below(member_vec_t vector);
    member_vec_t seen;
    seen = vector;
    for (int unsigned step = 1; step < Size; step *= 2) begin
      seen |= seen << step;
    end
    return seen << 1;
  endfunction

  // in-group picks, all groups in parallel
  for (genvar g = 0; g < Groups; g++) begin : g_group
    member_vec_t req;
    member_vec_t masked;
    member_vec_t masked_below;
    member_vec_t plain_below;
    logic masked_valid;

    assign req = req_i[g*Size+:Size];
    assign group_req[g] = req != '0;
    assign masked = req & member_mask_q[g];
    assign masked_valid = masked != '0;
    assign masked_below = member_below(masked);
    assign plain_below = member_below(req);
    assign member_grant[g] = masked_valid ? (masked & ~masked_below) : (req & ~plain_below);
    assign member_above[g] = masked_valid ? masked_below : plain_below;

    always_comb begin
      member_idx[g] = '0;
      for (int unsigned m = 0; m < Size; m++) begin
        member_idx[g] |= member_grant[g][m] ? SizeWidth'(m) : '0;
      end
    end

    assign grant_o[g*Size+:Size] = group_grant[g] ? member_grant[g] : '0;
  end

  // group pick
  always_comb begin
    group_vec_t masked;
    group_vec_t masked_below;
    group_vec_t plain_below;
    masked = group_req & group_mask_q;
    masked_below = group_below(masked);
    plain_below = group_below(group_req);
    if (masked != '0) begin
      group_grant = masked & ~masked_below;
      group_above = masked_below;
    end else begin
      group_grant = group_req & ~plain_below;
      group_above = plain_below;
    end
  end

  assign valid_o = group_req != '0;

  // the grants are one-hot, so the index is an or of the granted positions
  always_comb begin
    group_idx = '0;
    granted_member_idx = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      group_idx |= group_grant[g] ? GroupWidth'(g) : '0;
      granted_member_idx |= group_grant[g] ? member_idx[g] : '0;
    end
  end

  if (Groups > 1) begin : g_idx_groups
    assign grant_idx_o = IdxWidth'({group_idx, granted_member_idx});
  end else begin : g_idx_single
    assign grant_idx_o = IdxWidth'(granted_member_idx);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_mask_q  <= '1;
      member_mask_q <= '1;
    end else if (advance_i && valid_o) begin
      group_mask_q <= group_above;
      for (int unsigned g = 0; g < Groups; g++) begin
        if (group_grant[g]) begin
          member_mask_q[g] <= member_above[g];
        end
      end
    end
  end

  `CHC_ASSERT(GroupsDivide, (Size * Groups == N) && ((1 << SizeWidth) == Size))
  `CHC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `CHC_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)
  `CHC_ASSERT(GrantWhenRequested, (req_i != '0) |-> (grant_o != '0))
  `CHC_ASSERT(IndexOfGrant, valid_o |-> grant_o[grant_idx_o])
  `CHC_ASSERT_KNOWN(ValidKnown, valid_o)

endmodule
