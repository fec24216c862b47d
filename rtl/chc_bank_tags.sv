`include "chc_assert.svh"

module chc_bank_tags
  import chc_pkg::*;
  import chc_bank_pkg::*;
#(
    parameter  int unsigned Sets      = SetsDefault,
    parameter  int unsigned BankIndex = 0,
    localparam int unsigned SetWidth  = $clog2(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    // S0 read
    input logic                rd_en_i,
    input logic [SetWidth-1:0] rd_set_i,

    // S1 lookup
    input  logic    s1_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the stage record also carries fields for later stages
    input  op_ctl_t s1_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    s1_hold_i,
    input  logic    s1_advance_i,
    output lookup_t s1_lookup_o,

    // S2 update
    input logic       [SetWidth-1:0] s2_set_i,
    input tag_write_t                s2_write_i,
    input logic                      s2_plru_touch_i
);

  localparam int unsigned TagWidth = LineAddrWidth - BankWidth - SetWidth;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    line_state_e state;
    logic local_line;
  } way_entry_t;

  typedef way_entry_t [Ways-1:0] tag_row_t;

  localparam int unsigned RowWidth = $bits(tag_row_t);

  // wr0 is written to the rams in this cycle, wr1 was written in the last one
  typedef struct packed {
    logic [SetWidth-1:0] set;
    tag_row_t row;
    plru_t plru;
  } recent_write_t;

  recent_write_t wr0_q;
  recent_write_t wr0_d;
  recent_write_t wr1_q;
  logic wr0_row_valid_q;
  logic wr0_plru_valid_q;
  logic wr1_row_valid_q;
  logic wr1_plru_valid_q;

  logic [RowWidth-1:0] ram_bits;
  tag_row_t ram_row;
  tag_row_t base_row;
  tag_row_t s1_row;
  tag_row_t held_row_q;
  tag_row_t s2_row_q;
  tag_row_t new_row;
  plru_t ram_plru;
  plru_t base_plru;
  plru_t s1_plru;
  plru_t held_plru_q;
  plru_t touched_plru;
  plru_t s2_plru_q;
  logic held_q;

  // early bypass selects
  logic [SetWidth-1:0] next_s1_set;
  logic wr0_match_q;
  logic wr1_match_q;
  logic wr0_row_sel;
  logic wr0_plru_sel;
  logic wr1_row_sel;
  logic wr1_plru_sel;

  logic [SetWidth-1:0] s1_set;
  logic [TagWidth-1:0] s1_tag;
  logic [Ways-1:0] hit_ways;
  logic [Ways-1:0] eligible_ways;
  logic [Ways-1:0] invalid_ways;
  logic [Ways-1:0] region_ways;
  way_t hit_way;
  way_t first_invalid;
  way_t first_region;
  logic plru_valid;
  way_t plru_way;
  way_t replace_way;
  way_t touch_way;
  way_t victim_way;
  logic region_many;

  assign s1_set = s1_op_i.line[BankWidth+:SetWidth];
  assign s1_tag = s1_op_i.line[LineAddrWidth-1-:TagWidth];

  chc_ram_1r1w #(
      .Depth(Sets),
      .Width(RowWidth)
  ) u_tag_ram (
      .clk_i,
      .rst_ni,
      .rd_en_i,
      .rd_addr_i(rd_set_i),
      .rd_data_o(ram_bits),
      .wr_en_i  (wr0_row_valid_q),
      .wr_addr_i(wr0_q.set),
      .wr_data_i(RowWidth'(wr0_q.row))
  );

  assign ram_row = tag_row_t'(ram_bits);

  chc_ram_1r1w #(
      .Depth(Sets),
      .Width(PlruWidth)
  ) u_plru_ram (
      .clk_i,
      .rst_ni,
      .rd_en_i,
      .rd_addr_i(rd_set_i),
      .rd_data_o(ram_plru),
      .wr_en_i  (wr0_plru_valid_q),
      .wr_addr_i(wr0_q.set),
      .wr_data_i(wr0_q.plru)
  );

  // row bypass
  // the set compares are made a cycle early, against the set that S1 will hold, so that only
  // flops drive the select of the wide row mux
  assign next_s1_set = s1_hold_i ? s1_set : rd_set_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr0_match_q <= 1'b0;
      wr1_match_q <= 1'b0;
    end else begin
      wr0_match_q <= (s2_set_i == next_s1_set);
      wr1_match_q <= (wr0_q.set == next_s1_set);
    end
  end

  assign wr0_row_sel = wr0_row_valid_q && wr0_match_q;
  assign wr0_plru_sel = wr0_plru_valid_q && wr0_match_q;
  assign wr1_row_sel = wr1_row_valid_q && wr1_match_q;
  assign wr1_plru_sel = wr1_plru_valid_q && wr1_match_q;

  assign base_row = held_q ? held_row_q : ram_row;
  assign base_plru = held_q ? held_plru_q : ram_plru;

  always_comb begin
    s1_row  = base_row;
    s1_plru = base_plru;
    if (wr1_row_sel) begin
      s1_row = wr1_q.row;
    end
    if (wr1_plru_sel) begin
      s1_plru = wr1_q.plru;
    end
    if (wr0_row_sel) begin
      s1_row = wr0_q.row;
    end
    if (wr0_plru_sel) begin
      s1_plru = wr0_q.plru;
    end
  end

  // way compare
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      line_t way_line;
      way_line = {s1_row[way].tag, s1_set, bank_t'(BankIndex)};
      hit_ways[way] = (s1_row[way].state != StI) && (s1_row[way].tag == s1_tag);
      eligible_ways[way] = (s1_row[way].state != StP);
      invalid_ways[way] = (s1_row[way].state == StI);
      region_ways[way] = (s1_row[way].state inside {StS, StE, StM}) &&
          (line_region_addr(way_line) == s1_op_i.region);
    end
  end

  always_comb begin
    hit_way = '0;
    first_invalid = '0;
    first_region = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit_ways[way]) begin
        hit_way = way_t'(way);
      end
      if (invalid_ways[way]) begin
        first_invalid = way_t'(way);
      end
      if (region_ways[way]) begin
        first_region = way_t'(way);
      end
    end
  end

  assign region_many = (region_ways & (region_ways - 1'b1)) != '0;

  // replacement
  chc_plru u_plru (
      .clk_i,
      .rst_ni,
      .state_i       (s1_plru),
      .eligible_i    (eligible_ways),
      .victim_valid_o(plru_valid),
      .victim_way_o  (plru_way),
      .touch_way_i   (touch_way),
      .state_o       (touched_plru)
  );

  assign replace_way = (invalid_ways != '0) ? first_invalid : plru_way;
  assign victim_way  = (s1_op_i.kind == OpFlush) ? first_region : replace_way;

  always_comb begin
    if (s1_op_i.kind == OpFill) begin
      touch_way = s1_op_i.fill_way;
    end else if (hit_ways != '0) begin
      touch_way = hit_way;
    end else begin
      touch_way = replace_way;
    end
  end

  always_comb begin
    s1_lookup_o.hit = (hit_ways != '0);
    s1_lookup_o.hit_way = hit_way;
    s1_lookup_o.hit_state = s1_row[hit_way].state;
    s1_lookup_o.hit_local = s1_row[hit_way].local_line;
    s1_lookup_o.victim_valid = (s1_op_i.kind == OpFlush) ? (region_ways != '0) : plru_valid;
    s1_lookup_o.victim_way = victim_way;
    s1_lookup_o.victim_state = s1_row[victim_way].state;
    s1_lookup_o.victim_local = s1_row[victim_way].local_line;
    s1_lookup_o.victim_line = {s1_row[victim_way].tag, s1_set, bank_t'(BankIndex)};
    s1_lookup_o.flush_more = region_many;
  end

  // S2 row update
  always_comb begin
    new_row = s2_row_q;
    if (s2_write_i.init) begin
      new_row = '0;
    end else begin
      new_row[s2_write_i.way] = '{
          tag: s2_write_i.line[LineAddrWidth-1-:TagWidth],
          state: s2_write_i.state,
          local_line: s2_write_i.local_line
      };
    end
  end

  always_comb begin
    wr0_d.set  = s2_set_i;
    wr0_d.row  = new_row;
    wr0_d.plru = s2_write_i.init ? '0 : s2_plru_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr0_row_valid_q <= 1'b0;
      wr0_plru_valid_q <= 1'b0;
      wr1_row_valid_q <= 1'b0;
      wr1_plru_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      wr0_row_valid_q <= s2_write_i.valid;
      wr0_plru_valid_q <= s2_plru_touch_i || (s2_write_i.valid && s2_write_i.init);
      wr1_row_valid_q <= wr0_row_valid_q;
      wr1_plru_valid_q <= wr0_plru_valid_q;
      held_q <= s1_hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr0_q <= wr0_d;
    wr1_q <= wr0_q;
    if (s1_hold_i) begin
      held_row_q  <= s1_row;
      held_plru_q <= s1_plru;
    end
    if (s1_advance_i) begin
      s2_row_q  <= s1_row;
      s2_plru_q <= touched_plru;
    end
  end

  // a read that met a write in its own cycle must be covered by wr1
  logic read_collision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_collision_q <= 1'b0;
    end else begin
      read_collision_q <= rd_en_i && (wr0_row_valid_q || wr0_plru_valid_q) &&
          (wr0_q.set == rd_set_i);
    end
  end

  logic lookup_used;
  logic wr1_covers;

  assign lookup_used = s1_valid_i && (s1_op_i.kind inside {OpCluster, OpFill, OpSnoop});
  assign wr1_covers  = (wr1_row_valid_q || wr1_plru_valid_q) && (wr1_q.set == s1_set);

  `CHC_ASSERT(CollisionBypassed, read_collision_q |-> wr1_covers && !held_q)
  `CHC_ASSERT(
      EarlySelectWr0,
      s1_valid_i |-> ({wr0_row_sel, wr0_plru_sel} == ({wr0_row_valid_q, wr0_plru_valid_q} & {2{wr0_q.set == s1_set}})))
  `CHC_ASSERT(
      EarlySelectWr1,
      s1_valid_i |-> ({wr1_row_sel, wr1_plru_sel} == ({wr1_row_valid_q, wr1_plru_valid_q} & {2{wr1_q.set == s1_set}})))
  `CHC_ASSERT(OneWayPerLine, lookup_used |-> $onehot0(hit_ways))
  `CHC_ASSERT(NoReadWhileHeld, s1_hold_i |-> !rd_en_i)
  `CHC_ASSERT(HoldNotAdvance, !(s1_hold_i && s1_advance_i))
  `CHC_ASSERT_KNOWN(WriteValidKnown, {wr0_row_valid_q, wr0_plru_valid_q})
  `CHC_ASSERT_KNOWN(LookupKnown, lookup_used ? {s1_lookup_o.hit, s1_lookup_o.victim_valid} : 2'b0)

endmodule
