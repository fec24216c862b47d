`include "chc_assert.svh"

module chc_mshr_pool #(
    parameter int unsigned Entries = 64,
    parameter int unsigned Banks = 4,
    localparam int unsigned IdxWidth = $clog2(Entries),
    localparam int unsigned BankIdxWidth = (Banks > 1) ? $clog2(Banks) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [  Banks-1:0]               alloc_i,
    input  logic [Entries-1:0]               release_i,
    output logic [  Banks-1:0]               spare_valid_o,
    output logic [  Banks-1:0][IdxWidth-1:0] spare_idx_o,
    output logic [Entries-1:0]               spare_mask_o,
    output logic [Entries-1:0]               free_o
);

  // candidates are taken alternately from the bottom and the top of the free
  // vector, so no candidate waits on more than half of the others
  localparam int unsigned LowDepth = Banks / 2;
  localparam int unsigned HighDepth = (Banks - 1) / 2;

  if (Banks != (1 << BankIdxWidth)) begin : g_banks_check
    $error("chc_mshr_pool needs a power-of-two bank count");
  end

  logic [Entries-1:0] free_q, free_d;
  logic [Banks-1:0] spare_valid_q, spare_valid_d;
  logic [Banks-1:0][IdxWidth-1:0] spare_idx_q, spare_idx_d;
  logic [BankIdxWidth-1:0] rotate_q, rotate_d;

  logic [LowDepth:0][Entries-1:0] rest_low;
  logic [HighDepth:0][Entries-1:0] rest_high;
  logic [Banks-1:0][Entries-1:0] cand_onehot;
  logic [Banks-1:0][IdxWidth-1:0] cand_idx;
  logic [Banks-1:0] cand_valid;
  logic [Banks-1:0] need;
  logic [Banks-1:0] cand_used;
  logic [BankIdxWidth:0] need_count;
  logic [Entries-1:0] taken;

  // a prefix or rather than an increment, which is synthesized as a ripple
  // chain across all entries
  function automatic logic [Entries-1:0] lowest(logic [Entries-1:0] vector);
    logic [Entries-1:0] seen;
    seen = vector;
    for (int unsigned step = 1; step < Entries; step *= 2) begin
      seen |= seen << step;
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic logic [Entries-1:0] highest(logic [Entries-1:0] vector);
    logic [Entries-1:0] reversed;
    logic [Entries-1:0] pick;
    logic [Entries-1:0] result;
    reversed = {<<{vector}};
    pick = lowest(reversed);
    result = {<<{pick}};
    return result;
  endfunction

  function automatic logic [IdxWidth-1:0] encode(logic [Entries-1:0] onehot);
    logic [IdxWidth-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      if (onehot[i]) begin
        idx |= IdxWidth'(i);
      end
    end
    return idx;
  endfunction

  // candidate spares
  assign rest_low[0]  = free_q;
  assign rest_high[0] = free_q;

  for (genvar m = 0; m < LowDepth; m++) begin : g_rest_low
    assign rest_low[m+1] = rest_low[m] & ~lowest(rest_low[m]);
  end

  for (genvar m = 0; m < HighDepth; m++) begin : g_rest_high
    assign rest_high[m+1] = rest_high[m] & ~highest(rest_high[m]);
  end

  for (genvar k = 0; k < Banks; k++) begin : g_cand
    if (k % 2 == 0) begin : g_low
      assign cand_onehot[k] = lowest(rest_low[k/2]);
    end else begin : g_high
      assign cand_onehot[k] = highest(rest_high[k/2]);
    end
    // at least k+1 free entries
    assign cand_valid[k] = |(rest_low[(k+1)/2] & rest_high[k/2]);
    assign cand_idx[k]   = encode(cand_onehot[k]);
  end

  // refill in round-robin order. The order moves on only past a bank that was
  // served, to keep a bank from starving behind a periodic release pattern.
  always_comb begin
    int unsigned rank;
    logic [BankIdxWidth-1:0] bank;
    logic first_found;
    need = ~spare_valid_q | alloc_i;
    spare_valid_d = spare_valid_q & ~alloc_i;
    spare_idx_d = spare_idx_q;
    rotate_d = rotate_q;
    taken = '0;
    rank = 0;
    first_found = 1'b0;
    for (int unsigned p = 0; p < Banks; p++) begin
      bank = rotate_q + BankIdxWidth'(p);
      if (need[bank]) begin
        if (cand_valid[rank]) begin
          spare_valid_d[bank] = 1'b1;
          spare_idx_d[bank]   = cand_idx[rank];
          if (!first_found) begin
            rotate_d = bank + 1'b1;
          end
        end
        first_found = 1'b1;
        rank++;
      end
    end

    // the k-th candidate goes to a bank whenever more than k banks need one,
    // whichever banks they are. The taken vector is built from that count
    // alone, because the allocations arrive late in the cycle.
    need_count = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      need_count += (BankIdxWidth + 1)'(need[b]);
    end
    for (int unsigned k = 0; k < Banks; k++) begin
      cand_used[k] = cand_valid[k] && (32'(need_count) > k);
      taken |= cand_used[k] ? cand_onehot[k] : '0;
    end
    free_d = (free_q & ~taken) | release_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      spare_valid_q <= '0;
      spare_idx_q <= '0;
      rotate_q <= '0;
    end else begin
      free_q <= free_d;
      spare_valid_q <= spare_valid_d;
      spare_idx_q <= spare_idx_d;
      rotate_q <= rotate_d;
    end
  end

  always_comb begin
    spare_mask_o = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      if (spare_valid_q[b]) begin
        spare_mask_o[spare_idx_q[b]] = 1'b1;
      end
    end
  end

  assign spare_valid_o = spare_valid_q;
  assign spare_idx_o = spare_idx_q;
  assign free_o = free_q;

  // checks
  function automatic logic spares_distinct(logic [Banks-1:0] valid,
                                           logic [Banks-1:0][IdxWidth-1:0] idx);
    for (int unsigned a = 0; a < Banks; a++) begin
      for (int unsigned b = a + 1; b < Banks; b++) begin
        if (valid[a] && valid[b] && (idx[a] == idx[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `CHC_ASSERT_KNOWN(AllocKnown, alloc_i)
  `CHC_ASSERT_KNOWN(ReleaseKnown, release_i)
  `CHC_ASSERT(AllocHasSpare, (alloc_i & ~spare_valid_q) == '0)
  `CHC_ASSERT(ReleaseNotFree, (release_i & free_q) == '0)
  `CHC_ASSERT(ReleaseNotSpare, (release_i & spare_mask_o) == '0)
  `CHC_ASSERT(SparesDistinct, spares_distinct(spare_valid_q, spare_idx_q))
  `CHC_ASSERT(SpareNotFree, (spare_mask_o & free_q) == '0)
  `CHC_COVER(PoolEmpty, free_q == '0)
  `CHC_COVER(FourRefills, &(alloc_i & spare_valid_q))

  `CHC_PROVE(ProveSparesDistinct, spares_distinct(spare_valid_q, spare_idx_q))
  `CHC_PROVE(ProveSpareNotFree, (spare_mask_o & free_q) == '0)

endmodule
