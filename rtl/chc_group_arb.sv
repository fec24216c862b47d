`include "chc_assert.svh"

module chc_group_arb #(
    parameter int unsigned N = 64,
    parameter int unsigned Group = 8,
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

  // round robin among the groups that request and, inside each group, among
  // its requesters. A flat round robin over 64 requesters is one long prefix
  // chain once synthesis trades its spare time for area, and its wrap select
  // drives every grant bit.
  if (N <= Group) begin : g_flat
    chc_rr_arb #(
        .N(N)
    ) u_flat (
        .clk_i,
        .rst_ni,
        .req_i,
        .advance_i,
        .grant_o,
        .grant_idx_o,
        .valid_o
    );
  end else begin : g_groups
    localparam int unsigned Groups = N / Group;
    localparam int unsigned LocalWidth = $clog2(Group);
    localparam int unsigned GroupWidth = $clog2(Groups);

    if ((N != Groups * Group) || (Group != (1 << LocalWidth)) ||
        (Groups != (1 << GroupWidth))) begin : g_size_check
      $error("chc_group_arb needs a power-of-two number of power-of-two groups");
    end

    logic [Groups-1:0][Group-1:0] local_req;
    logic [Groups-1:0][Group-1:0] local_grant;
    logic [Groups-1:0][LocalWidth-1:0] local_idx;
    logic [Groups-1:0] group_req;
    logic [Groups-1:0] group_grant;
    logic [GroupWidth-1:0] group_idx;

    assign local_req = req_i;

    for (genvar g = 0; g < Groups; g++) begin : g_group
      chc_rr_arb #(
          .N(Group)
      ) u_local (
          .clk_i,
          .rst_ni,
          .req_i      (local_req[g]),
          .advance_i  (advance_i && group_grant[g]),
          .grant_o    (local_grant[g]),
          .grant_idx_o(local_idx[g]),
          .valid_o    (group_req[g])
      );
    end

    chc_rr_arb #(
        .N(Groups)
    ) u_groups (
        .clk_i,
        .rst_ni,
        .req_i      (group_req),
        .advance_i  (advance_i),
        .grant_o    (group_grant),
        .grant_idx_o(group_idx),
        .valid_o    (valid_o)
    );

    always_comb begin
      logic [LocalWidth-1:0] granted_local;
      granted_local = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        grant_o[g*Group+:Group] = group_grant[g] ? local_grant[g] : '0;
        granted_local |= group_grant[g] ? local_idx[g] : '0;
      end
      grant_idx_o = {group_idx, granted_local};
    end
  end

  `CHC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `CHC_ASSERT(GrantOnlyRequested, (grant_o & ~req_i) == '0)
  `CHC_ASSERT(GrantWhenRequested, (req_i != '0) |-> (grant_o != '0))
  `CHC_ASSERT(IndexMatchesGrant, valid_o |-> grant_o[grant_idx_o])

endmodule
