`include "chc_assert.svh"

module chc_port_alloc #(
    parameter  int unsigned Entries  = 128,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                valid_o,
    output logic [IdxWidth-1:0] idx_o,
    input  logic                take_i,
    input  logic                free_i,
    input  logic [IdxWidth-1:0] free_idx_i
);

  // the next index is picked a cycle ahead and held, so a take only chooses
  // between the held index and a new pick. Frees are registered first because
  // they arrive late from the response ordering.
  logic [Entries-1:0] free_q, free_d;
  logic freed_q;
  logic [IdxWidth-1:0] freed_idx_q;
  logic [Entries-1:0] candidates;
  logic pick_valid_q;
  logic [IdxWidth-1:0] pick_q;
  logic found;
  logic [IdxWidth-1:0] found_idx;

  assign valid_o = pick_valid_q;
  assign idx_o   = pick_q;

  always_comb begin
    free_d = free_q;
    if (take_i) begin
      free_d[pick_q] = 1'b0;
    end
    if (freed_q) begin
      free_d[freed_idx_q] = 1'b1;
    end
  end

  // free entries other than the one already held
  always_comb begin
    candidates = free_q;
    if (pick_valid_q) begin
      candidates[pick_q] = 1'b0;
    end
    if (freed_q) begin
      candidates[freed_idx_q] = 1'b1;
    end
  end

  // lowest candidate by a log-depth prefix or, because a priority loop over
  // 128 entries is synthesized as one long chain
  always_comb begin
    logic [Entries-1:0] seen;
    logic [Entries-1:0] lowest;
    seen = candidates;
    for (int unsigned step = 1; step < Entries; step *= 2) begin
      seen |= seen << step;
    end
    lowest = candidates & ~(seen << 1);
    found = (candidates != '0);
    found_idx = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      found_idx |= lowest[i] ? IdxWidth'(i) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      freed_q <= 1'b0;
      freed_idx_q <= '0;
    end else begin
      free_q <= free_d;
      freed_q <= free_i;
      freed_idx_q <= free_idx_i;
      if (!pick_valid_q || take_i) begin
        pick_valid_q <= found;
        pick_q <= found_idx;
      end
    end
  end

  `CHC_ASSERT(TakeAvailable, take_i |-> valid_o)
  `CHC_ASSERT(HeldIsFree, pick_valid_q |-> free_q[pick_q])
  `CHC_ASSERT(FreeOnlyTaken, free_i |-> !free_q[free_idx_i])
  `CHC_ASSERT(FreedOnlyTaken, freed_q |-> !free_q[freed_idx_q])
  `CHC_ASSERT(NoDoubleFree, (free_i && freed_q) |-> (free_idx_i != freed_idx_q))
  `CHC_COVER(Exhausted, !valid_o)

endmodule
