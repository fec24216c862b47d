`include "chc_assert.svh"

module chc_home_slice_filter
  import chc_pkg::*;
  import chc_bank_pkg::plru_t;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault,
    parameter int unsigned SliceIndex = 0,
    localparam int unsigned SetWidth = $clog2(SfSets)
) (
    input logic clk_i,
    input logic rst_ni,

    // S0 read
    input logic                rd_en_i,
    input logic [SetWidth-1:0] rd_set_i,

    // S1 lookup
    input logic      s1_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the operation record also carries fields of the transaction table
    input op_t       s1_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      s1_hold_i,
    input logic      s1_advance_i,
    input way_mask_t s1_locked_i,

    // S2 decide and row write
    input  logic       [SetWidth-1:0] s2_set_i,
    input  dev_mask_t                 masked_i,
    output sf_lookup_t                s2_lookup_o,
    input  row_write_t                s2_write_i
);

  localparam int unsigned TagWidth = LineAddrWidth - SliceWidth - SetWidth;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t tag;
    dev_mask_t pres;
    logic excl;
  } entry_t;

  typedef struct packed {
    entry_t [SfWays-1:0] ways;
    plru_t plru;
  } row_t;

  localparam int unsigned RowWidth = $bits(row_t);

  // wr0 is written to the ram in this cycle, wr1 was written in the last one
  typedef struct packed {
    set_t set;
    row_t row;
  } recent_write_t;

  recent_write_t wr0_q;
  recent_write_t wr0_d;
  recent_write_t wr1_q;
  logic wr0_valid_q;
  logic wr1_valid_q;
  logic wr0_match_q;
  logic wr1_match_q;
  logic held_q;
  row_t held_row_q;

  logic [RowWidth-1:0] ram_bits;
  row_t ram_row;
  row_t base_row;
  row_t s1_row;
  set_t next_s1_set;
  set_t s1_set;
  set_t s2_set;
  tag_t s1_tag;

  // S1 results
  way_mask_t s1_valid_ways;
  way_mask_t s1_hit_ways;
  way_mask_t s1_region_ways;
  logic s1_hit;
  sf_way_t s1_hit_way;
  dev_mask_t s1_hit_pres;
  logic s1_hit_excl;

  // S2 registers
  row_t s2_row_q;
  way_mask_t s2_locked_q;
  way_mask_t s2_region_ways_q;
  logic s2_hit_q;
  sf_way_t s2_hit_way_q;
  dev_mask_t s2_hit_pres_q;
  logic s2_hit_excl_q;

  // S2 choices
  way_mask_t live_ways;
  way_mask_t free_ways;
  way_mask_t eligible_ways;
  way_mask_t claim_ways;
  logic victim_valid;
  way_t victim_way;
  plru_t touched_plru;
  row_t new_row;
  logic write_row;

  function automatic line_t way_line(tag_t tag, set_t set);
    line_t line;
    line = '0;
    line[LineAddrWidth-1-:TagWidth] = tag;
    line[SliceWidth+:SetWidth] = set ^ tag[SetWidth-1:0];
    line[SliceWidth-1:0] = slice_t'(SliceIndex);
    return line;
  endfunction

  function automatic sf_way_t first_way(way_mask_t ways);
    sf_way_t way;
    way = '0;
    for (int w = SfWays - 1; w >= 0; w--) begin
      if (ways[w]) begin
        way = sf_way_t'(w);
      end
    end
    return way;
  endfunction

  assign s1_set = s1_op_i.set[SetWidth-1:0];
  assign s2_set = s2_set_i;
  assign s1_tag = s1_op_i.line[LineAddrWidth-1-:TagWidth];

  chc_ram_1r1w #(
      .Depth(SfSets),
      .Width(RowWidth)
  ) u_rows (
      .clk_i,
      .rst_ni,
      .rd_en_i,
      .rd_addr_i(rd_set_i),
      .rd_data_o(ram_bits),
      .wr_en_i  (wr0_valid_q),
      .wr_addr_i(wr0_q.set),
      .wr_data_i(RowWidth'(wr0_q.row))
  );

  assign ram_row = row_t'(ram_bits);

  // row bypass
  // the set compares are made a cycle early, against the set that S1 will hold, so that only
  // flops drive the select of the wide row mux
  assign next_s1_set = s1_hold_i ? s1_set : rd_set_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr0_match_q <= 1'b0;
      wr1_match_q <= 1'b0;
    end else begin
      wr0_match_q <= (s2_set == next_s1_set);
      wr1_match_q <= (wr0_q.set == next_s1_set);
    end
  end

  assign base_row = held_q ? held_row_q : ram_row;

  always_comb begin
    s1_row = base_row;
    if (wr1_valid_q && wr1_match_q) begin
      s1_row = wr1_q.row;
    end
    if (wr0_valid_q && wr0_match_q) begin
      s1_row = wr0_q.row;
    end
  end

  // way compare
  always_comb begin
    for (int unsigned w = 0; w < SfWays; w++) begin
      s1_valid_ways[w] = s1_row.ways[w].pres != '0;
      s1_hit_ways[w] = s1_valid_ways[w] && (s1_row.ways[w].tag == s1_tag);
      s1_region_ways[w] = s1_valid_ways[w] &&
          (line_region_addr(way_line(s1_row.ways[w].tag, s1_set)) == s1_op_i.region);
    end
  end

  always_comb begin
    s1_hit = s1_hit_ways != '0;
    s1_hit_way = '0;
    s1_hit_pres = '0;
    s1_hit_excl = 1'b0;
    for (int unsigned w = 0; w < SfWays; w++) begin
      if (s1_hit_ways[w]) begin
        s1_hit_way |= sf_way_t'(w);
        s1_hit_pres |= s1_row.ways[w].pres;
        s1_hit_excl |= s1_row.ways[w].excl;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_hold_i) begin
      held_row_q <= s1_row;
    end
    if (s1_advance_i) begin
      s2_row_q <= s1_row;
      s2_locked_q <= s1_locked_i;
      s2_region_ways_q <= (s1_op_i.src == OpClaim) ? s1_region_ways : '0;
      s2_hit_q <= s1_hit;
      s2_hit_way_q <= s1_hit_way;
      s2_hit_pres_q <= s1_hit_pres;
      s2_hit_excl_q <= s1_hit_excl;
    end
  end

  // S2 choice of a way
  // a way is free when no unmasked device is present and no transaction holds it. A way
  // whose only holders are masked is taken without a back-invalidation.
  always_comb begin
    for (int unsigned w = 0; w < SfWays; w++) begin
      live_ways[w] = (s2_row_q.ways[w].pres & ~masked_i) != '0;
    end
  end

  assign free_ways = ~live_ways & ~s2_locked_q;
  assign eligible_ways = live_ways & ~s2_locked_q;
  assign claim_ways = s2_region_ways_q & ~s2_locked_q;

  chc_plru u_plru (
      .clk_i,
      .rst_ni,
      .state_i       (s2_row_q.plru),
      .eligible_i    (eligible_ways),
      .victim_valid_o(victim_valid),
      .victim_way_o  (victim_way),
      .touch_way_i   (way_t'(s2_write_i.way)),
      .state_o       (touched_plru)
  );

  always_comb begin
    sf_way_t claim_way;
    claim_way = first_way(claim_ways);

    s2_lookup_o.hit = s2_hit_q;
    s2_lookup_o.hit_way = s2_hit_way_q;
    s2_lookup_o.hit_pres = s2_hit_pres_q & ~masked_i;
    s2_lookup_o.hit_excl = s2_hit_excl_q;
    s2_lookup_o.free_valid = free_ways != '0;
    s2_lookup_o.free_way = first_way(free_ways);
    s2_lookup_o.victim_valid = victim_valid;
    s2_lookup_o.victim_way = sf_way_t'(victim_way);
    s2_lookup_o.victim_line = way_line(s2_row_q.ways[victim_way].tag, s2_set);
    s2_lookup_o.victim_pres = s2_row_q.ways[victim_way].pres & ~masked_i;
    s2_lookup_o.victim_excl = s2_row_q.ways[victim_way].excl;
    s2_lookup_o.claim_valid = claim_ways != '0;
    s2_lookup_o.claim_way = claim_way;
    s2_lookup_o.claim_line = way_line(s2_row_q.ways[claim_way].tag, s2_set);
    s2_lookup_o.claim_pres = s2_row_q.ways[claim_way].pres & ~masked_i;
    s2_lookup_o.claim_excl = s2_row_q.ways[claim_way].excl;
    s2_lookup_o.claim_more = ((s2_region_ways_q & s2_locked_q) != '0) ||
        ((claim_ways & (claim_ways - 1'b1)) != '0);
  end

  // S2 row update
  always_comb begin
    new_row = s2_row_q;
    unique case (s2_write_i.cmd)
      RowWay: begin
        new_row.ways[s2_write_i.way] = '{
            tag: s2_write_i.line[LineAddrWidth-1-:TagWidth],
            pres: s2_write_i.pres,
            excl: s2_write_i.excl
        };
      end
      RowClear: begin
        for (int unsigned w = 0; w < SfWays; w++) begin
          new_row.ways[w].pres = s2_row_q.ways[w].pres & ~s2_write_i.devices;
          if (new_row.ways[w].pres == '0) begin
            new_row.ways[w].excl = 1'b0;
          end
        end
      end
      RowInit: begin
        new_row = '0;
      end
      default: begin
      end
    endcase
    if (s2_write_i.touch) begin
      new_row.plru = touched_plru;
    end
  end

  assign write_row = (s2_write_i.cmd != RowKeep) || s2_write_i.touch;

  assign wr0_d = '{set: s2_set, row: new_row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr0_valid_q <= 1'b0;
      wr1_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      wr0_valid_q <= write_row;
      wr1_valid_q <= wr0_valid_q;
      held_q <= s1_hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr0_q <= wr0_d;
    wr1_q <= wr0_q;
  end

  // a read that met a write in its own cycle must be covered by wr1
  logic read_collision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_collision_q <= 1'b0;
    end else begin
      read_collision_q <= rd_en_i && wr0_valid_q && (wr0_q.set == rd_set_i);
    end
  end

  logic line_op;
  logic one_holder_ok;

  assign line_op = s1_valid_i && (s1_op_i.src inside {OpIntake, OpWake, OpFix});

  always_comb begin
    one_holder_ok = 1'b1;
    for (int unsigned w = 0; w < SfWays; w++) begin
      if (s1_row.ways[w].excl && !$onehot(s1_row.ways[w].pres)) begin
        one_holder_ok = 1'b0;
      end
    end
  end

  `CHC_ASSERT(CollisionBypassed, read_collision_q |-> (wr1_valid_q && wr1_match_q && !held_q))
  `CHC_ASSERT(
      EarlySelectWr0,
      s1_valid_i |-> ((wr0_valid_q && wr0_match_q) == (wr0_valid_q && (wr0_q.set == s1_set))))
  `CHC_ASSERT(
      EarlySelectWr1,
      s1_valid_i |-> ((wr1_valid_q && wr1_match_q) == (wr1_valid_q && (wr1_q.set == s1_set))))
  `CHC_ASSERT(OneWayPerLine, line_op |-> $onehot0(s1_hit_ways))
  `CHC_ASSERT(ExclusiveOneHolder, s1_valid_i && (s1_op_i.src != OpInit) |-> one_holder_ok)
  `CHC_ASSERT(WriteExclusiveOneHolder, (s2_write_i.cmd == RowWay) && s2_write_i.excl |-> $onehot
                                       (s2_write_i.pres))
  `CHC_ASSERT(NoReadWhileHeld, s1_hold_i |-> !rd_en_i)
  `CHC_ASSERT(HoldNotAdvance, !(s1_hold_i && s1_advance_i))
  `CHC_ASSERT_KNOWN(WriteValidKnown, wr0_valid_q)
  `CHC_ASSERT_KNOWN(LookupKnown, line_op ? {s1_hit, s1_hit_way} : '0)

endmodule
