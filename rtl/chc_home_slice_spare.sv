`include "chc_assert.svh"

module chc_home_slice_spare
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  txn_vec_t valid_i,
    input  logic     use_first_i,
    input  logic     use_second_i,
    output logic     first_valid_o,
    output txn_idx_t first_idx_o,
    output logic     second_valid_o,
    output txn_idx_t second_idx_o
);

  localparam int unsigned HalfWidth = TxnWidth - 1;

  typedef logic [BufDepth-1:0] half_vec_t;
  typedef logic [HalfWidth-1:0] half_idx_t;

  // two spares per half of the data buffer, kept distinct
  logic [BufBanks-1:0] low_valid_q;
  half_idx_t [BufBanks-1:0] low_q;
  logic [BufBanks-1:0] high_valid_q;
  half_idx_t [BufBanks-1:0] high_q;
  logic prefer_q;

  logic [BufBanks-1:0] any_spare;
  half_idx_t [BufBanks-1:0] first_of;
  logic [BufBanks-1:0] first_is_low;
  logic first_half;
  logic second_half;
  logic second_is_low;
  logic [BufBanks-1:0] low_used;
  logic [BufBanks-1:0] high_used;

  function automatic half_vec_t lowest(half_vec_t vector);
    half_vec_t seen;
    seen = vector;
    for (int unsigned step = 1; step < BufDepth; step *= 2) begin
      seen |= seen << step;
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic half_vec_t highest(half_vec_t vector);
    half_vec_t reversed;
    reversed = {<<{vector}};
    return {<<{lowest(reversed)}};
  endfunction

  function automatic half_idx_t encode(half_vec_t onehot);
    half_idx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < BufDepth; i++) begin
      if (onehot[i]) begin
        idx |= half_idx_t'(i);
      end
    end
    return idx;
  endfunction

  // the first spare alternates between the halves, the second comes from the other half when
  // it has one
  for (genvar h = 0; h < BufBanks; h++) begin : g_offer
    assign any_spare[h] = low_valid_q[h] || high_valid_q[h];
    assign first_is_low[h] = low_valid_q[h];
    assign first_of[h] = low_valid_q[h] ? low_q[h] : high_q[h];
  end

  assign first_half = any_spare[prefer_q] ? prefer_q : !prefer_q;
  assign first_valid_o = any_spare != '0;
  assign first_idx_o = {first_of[first_half], first_half};

  always_comb begin
    second_half = !first_half;
    second_is_low = first_is_low[second_half];
    second_valid_o = any_spare[second_half];
    second_idx_o = {first_of[second_half], second_half};
    if (!any_spare[!first_half]) begin
      second_half = first_half;
      second_is_low = 1'b0;
      second_valid_o = low_valid_q[first_half] && high_valid_q[first_half];
      second_idx_o = {high_q[first_half], first_half};
    end
  end

  always_comb begin
    low_used  = '0;
    high_used = '0;
    if (use_first_i) begin
      low_used[first_half]  = first_is_low[first_half];
      high_used[first_half] = !first_is_low[first_half];
    end
    if (use_second_i) begin
      if (second_is_low) begin
        low_used[second_half] = 1'b1;
      end else begin
        high_used[second_half] = 1'b1;
      end
    end
  end

  // refill from the free entries of each half, the reserved entry left out
  for (genvar h = 0; h < BufBanks; h++) begin : g_half
    half_vec_t free;
    half_vec_t low_cand;
    half_vec_t high_cand;
    logic two_free;
    logic low_empty;
    logic high_empty;

    always_comb begin
      for (int unsigned i = 0; i < BufDepth; i++) begin
        free[i] = !valid_i[BufBanks*i+h];
      end
      if (h == TxnReserved % BufBanks) begin
        free[TxnReserved/BufBanks] = 1'b0;
      end
      if (low_valid_q[h]) begin
        free[low_q[h]] = 1'b0;
      end
      if (high_valid_q[h]) begin
        free[high_q[h]] = 1'b0;
      end
    end

    assign low_cand   = lowest(free);
    assign high_cand  = highest(free);
    assign two_free   = (free & ~low_cand) != '0;
    assign low_empty  = !low_valid_q[h] || low_used[h];
    assign high_empty = !high_valid_q[h] || high_used[h];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_valid_q[h] <= 1'b0;
        low_q[h] <= '0;
        high_valid_q[h] <= 1'b0;
        high_q[h] <= '0;
      end else begin
        if (low_empty) begin
          low_valid_q[h] <= low_cand != '0;
          low_q[h] <= encode(low_cand);
        end
        if (high_empty) begin
          high_valid_q[h] <= low_empty ? two_free : (high_cand != '0);
          high_q[h] <= encode(high_cand);
        end
      end
    end

    `CHC_ASSERT(SparesDistinct, low_valid_q[h] && high_valid_q[h] |-> (low_q[h] != high_q[h]))
    `CHC_ASSERT(LowFree, low_valid_q[h] |-> !valid_i[{low_q[h], 1'(h)}])
    `CHC_ASSERT(HighFree, high_valid_q[h] |-> !valid_i[{high_q[h], 1'(h)}])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_q <= 1'b0;
    end else if (use_first_i) begin
      prefer_q <= !first_half;
    end
  end

  `CHC_ASSERT(FirstUsedValid, use_first_i |-> first_valid_o)
  `CHC_ASSERT(SecondUsedValid, use_second_i |-> second_valid_o)
  `CHC_ASSERT(SecondDistinct, second_valid_o |-> (second_idx_o != first_idx_o))
  `CHC_ASSERT(NotReserved, first_valid_o |-> (first_idx_o != txn_idx_t'(TxnReserved)))
  `CHC_ASSERT(SecondNotReserved, second_valid_o |-> (second_idx_o != txn_idx_t'(TxnReserved)))

endmodule
