`include "chc_assert.svh"

module chc_plru
  import chc_pkg::*;
  import chc_bank_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  plru_t            state_i,
    input  logic  [Ways-1:0] eligible_i,
    output logic             victim_valid_o,
    output way_t             victim_way_o,
    input  way_t             touch_way_i,
    output plru_t            state_o
);

  localparam int unsigned Levels = WayWidth;
  localparam int unsigned Nodes = 2 * Ways - 1;

  // nodes in heap order, with the ways as leaves
  logic [Nodes-1:0] available;

  always_comb begin
    available = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      available[PlruWidth+way] = eligible_i[way];
    end
    for (int node = PlruWidth - 1; node >= 0; node--) begin
      available[node] = available[2*node+1] | available[2*node+2];
    end
  end

  assign victim_valid_o = available[0];

  // a set bit points right; a side with no eligible way is never taken
  always_comb begin
    int unsigned node;
    logic go_right;
    node = 0;
    for (int unsigned level = 0; level < Levels; level++) begin
      go_right = state_i[node] ? available[2*node+2] : !available[2*node+1];
      node = 2 * node + 1 + 32'(go_right);
    end
    victim_way_o = way_t'(node - PlruWidth);
  end

  // point every node on the path away from the touched way
  always_comb begin
    int unsigned node;
    logic went_right;
    state_o = state_i;
    node = 0;
    for (int unsigned level = 0; level < Levels; level++) begin
      went_right = touch_way_i[Levels-1-level];
      state_o[node] = !went_right;
      node = 2 * node + 1 + 32'(went_right);
    end
  end

  `CHC_ASSERT(VictimEligible,
              !$isunknown({state_i, eligible_i}) && victim_valid_o |-> eligible_i[victim_way_o])
  `CHC_ASSERT(VictimWhenAnyEligible,
              !$isunknown({state_i, eligible_i}) |-> ((eligible_i != '0) == victim_valid_o))

endmodule
