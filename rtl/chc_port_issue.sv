`include "chc_assert.svh"

module chc_port_issue
  import chc_pkg::*;
  import chc_bank_pkg::cl_read_t;
#(
    parameter int unsigned QueueDepth = 3,
    parameter int unsigned LocalDepth = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input inst_id_t instance_id_i,

    // read beats
    input  logic  rd_valid_i,
    input  line_t rd_line_i,
    input  logic  rd_illegal_i,
    input  slot_t rd_slot_i,
    output logic  rd_take_o,

    // write beats
    input  logic   wr_valid_i,
    input  line_t  wr_line_i,
    input  logic   wr_illegal_i,
    input  burst_t wr_burst_i,
    input  strb_t  wr_strb_i,
    input  data_t  wr_data_i,
    output logic   wr_take_o,

    // owner lookup
    output line_t  own_line_o,
    input  owner_t own_owner_i,

    // bank input queues
    output logic   [Banks-1:0] op_valid_o,
    output cl_op_t             op_o,
    input  logic   [Banks-1:0] op_rd_ready_i,
    input  logic   [Banks-1:0] op_wr_ready_i,

    // beats completed without a bank access
    output logic  local_valid_o,
    output logic  local_write_o,
    output slot_t local_idx_o,
    output logic  local_err_o,
    input  logic  local_take_i
);

  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned LocalCountWidth = $clog2(LocalDepth + 1);
  localparam int unsigned LocalWidth = 2 + SlotWidth;
  localparam int unsigned Queues = 2 * Banks;
  localparam int unsigned QueueIdxWidth = $clog2(Queues);

  // lookup stage
  logic lookup_valid_q;
  logic lookup_write_q;
  line_t lookup_line_q;
  logic lookup_illegal_q;
  bank_t lookup_bank;
  slot_t lookup_idx_q;
  strb_t lookup_strb_q;
  data_t lookup_data_q;

  // per bank a read queue and a write queue
  cl_read_t lookup_read;
  logic [Banks-1:0][QueueCountWidth-1:0] rd_count;
  logic [Banks-1:0] rd_queue_valid;
  cl_read_t [Banks-1:0] rd_head;
  logic [Banks-1:0] rd_push;
  logic [Banks-1:0] rd_pop;
  logic [Banks-1:0] rd_room;
  logic [Banks-1:0][QueueCountWidth-1:0] wr_count;
  logic [Banks-1:0] wr_queue_valid;
  cl_op_t [Banks-1:0] wr_head;
  logic [Banks-1:0] wr_push;
  logic [Banks-1:0] wr_pop;
  logic [Banks-1:0] wr_room;
  logic [LocalCountWidth-1:0] local_count;
  logic local_room;
  logic [LocalWidth-1:0] local_head;

  logic rd_eligible;
  logic wr_eligible;
  logic prefer_write_q;
  logic pick_write;
  logic take;

  logic owner_self;
  logic owner_home;
  logic foreign;
  logic refused;
  logic to_local;
  cl_op_t lookup_op;

  logic [Queues-1:0] issue_req;
  logic [Queues-1:0] issue_grant;
  logic [QueueIdxWidth-1:0] issue_idx;
  logic issue_valid;
  logic issue_write;
  bank_t issue_bank;
  logic [Banks-1:0] rd_stalled;
  logic [Banks-1:0] wr_stalled;

  // room counts the queue and a beat of its kind already in the lookup stage
  assign lookup_bank = line_bank(lookup_line_q);

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      rd_room[bank] = ((QueueCountWidth + 1)'(rd_count[bank]) +
                       (QueueCountWidth + 1)'(lookup_valid_q && !lookup_write_q &&
                                              lookup_bank == BankWidth'(bank)))
          < (QueueCountWidth + 1)'(QueueDepth);
      wr_room[bank] = ((QueueCountWidth + 1)'(wr_count[bank]) +
                       (QueueCountWidth + 1)'(lookup_valid_q && lookup_write_q &&
                                              lookup_bank == BankWidth'(bank)))
          < (QueueCountWidth + 1)'(QueueDepth);
    end
  end

  // any beat can turn out local, so every beat needs room there too
  assign local_room = ((LocalCountWidth + 1)'(local_count) +
                       (LocalCountWidth + 1)'(lookup_valid_q)) < (LocalCountWidth + 1)'(LocalDepth);

  // merge, reads and writes alternate when both can go
  assign rd_eligible = rd_valid_i && rd_room[line_bank(rd_line_i)] && local_room;
  assign wr_eligible = wr_valid_i && wr_room[line_bank(wr_line_i)] && local_room;
  assign pick_write = wr_eligible && (!rd_eligible || prefer_write_q);
  assign take = rd_eligible || wr_eligible;
  assign rd_take_o = take && !pick_write;
  assign wr_take_o = take && pick_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
      lookup_valid_q <= 1'b0;
      lookup_write_q <= 1'b0;
      lookup_line_q <= '0;
      lookup_illegal_q <= 1'b0;
      lookup_idx_q <= '0;
      lookup_strb_q <= '0;
    end else begin
      lookup_valid_q <= take;
      if (take) begin
        prefer_write_q <= !pick_write;
        lookup_write_q <= pick_write;
        lookup_line_q <= pick_write ? wr_line_i : rd_line_i;
        lookup_illegal_q <= pick_write ? wr_illegal_i : rd_illegal_i;
        lookup_idx_q <= pick_write ? wr_burst_i : rd_slot_i;
        lookup_strb_q <= pick_write ? wr_strb_i : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      lookup_data_q <= pick_write ? wr_data_i : '0;
    end
  end

  // owner lookup and classification
  assign own_line_o = lookup_line_q;
  assign owner_self = (own_owner_i == owner_of_instance(instance_id_i));
  assign owner_home = (own_owner_i == OwnerHome);
  assign foreign = !owner_self && !owner_home;
  assign refused = foreign || lookup_illegal_q;
  assign to_local = refused || (lookup_write_q && (lookup_strb_q == '0));

  assign lookup_op = '{
          write: lookup_write_q,
          line: lookup_line_q,
          local_line: owner_self,
          idx: lookup_idx_q,
          strb: lookup_strb_q,
          data: lookup_data_q
      };

  assign lookup_read = '{line: lookup_line_q, local_line: owner_self, idx: lookup_idx_q};

  // bank queues
  for (genvar bank = 0; bank < Banks; bank++) begin : g_queue
    assign rd_push[bank] = lookup_valid_q && !to_local && !lookup_write_q &&
        (lookup_bank == BankWidth'(bank));
    assign wr_push[bank] = lookup_valid_q && !to_local && lookup_write_q &&
        (lookup_bank == BankWidth'(bank));

    chc_port_buf #(
        .Width($bits(cl_read_t)),
        .Depth(QueueDepth)
    ) u_rd_queue (
        .clk_i,
        .rst_ni,
        .push_i (rd_push[bank]),
        .data_i (lookup_read),
        .pop_i  (rd_pop[bank]),
        .valid_o(rd_queue_valid[bank]),
        .data_o (rd_head[bank]),
        .count_o(rd_count[bank])
    );

    chc_port_buf #(
        .Width($bits(cl_op_t)),
        .Depth(QueueDepth)
    ) u_wr_queue (
        .clk_i,
        .rst_ni,
        .push_i (wr_push[bank]),
        .data_i (lookup_op),
        .pop_i  (wr_pop[bank]),
        .valid_o(wr_queue_valid[bank]),
        .data_o (wr_head[bank]),
        .count_o(wr_count[bank])
    );
  end

  // issue, one operation per cycle from the eight queues, reads in the lower half
  assign issue_req = {wr_queue_valid & op_wr_ready_i, rd_queue_valid & op_rd_ready_i};

  chc_rr_arb #(
      .N(Queues)
  ) u_issue_arb (
      .clk_i,
      .rst_ni,
      .req_i      (issue_req),
      .advance_i  (1'b1),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_idx),
      .valid_o    (issue_valid)
  );

  assign {wr_pop, rd_pop} = issue_grant;
  assign op_valid_o = rd_pop | wr_pop;
  assign issue_write = issue_idx[BankWidth];
  assign issue_bank = issue_idx[BankWidth-1:0];

  always_comb begin
    if (issue_write) begin
      op_o = wr_head[issue_bank];
    end else begin
      op_o = '{
          write: 1'b0,
          line: rd_head[issue_bank].line,
          local_line: rd_head[issue_bank].local_line,
          idx: rd_head[issue_bank].idx,
          strb: '0,
          data: '0
      };
    end
  end

  // local completions
  chc_port_buf #(
      .Width(LocalWidth),
      .Depth(LocalDepth)
  ) u_local (
      .clk_i,
      .rst_ni,
      .push_i (lookup_valid_q && to_local),
      .data_i ({lookup_write_q, lookup_idx_q, refused}),
      .pop_i  (local_take_i),
      .valid_o(local_valid_o),
      .data_o (local_head),
      .count_o(local_count)
  );

  assign {local_write_o, local_idx_o, local_err_o} = local_head;

  assign rd_stalled = rd_queue_valid & ~op_rd_ready_i;
  assign wr_stalled = wr_queue_valid & ~op_wr_ready_i;

  `CHC_ASSERT(OneOpPerCycle, $onehot0(op_valid_o))
  `CHC_ASSERT(ReadOnlyWhenReady, (rd_pop & ~op_rd_ready_i) == '0)
  `CHC_ASSERT(WriteOnlyWhenReady, (wr_pop & ~op_wr_ready_i) == '0)
  `CHC_ASSERT(IssueKindAgrees, issue_valid |-> (op_o.write == issue_write))
  `CHC_ASSERT(IssueBankAgrees, issue_valid |-> (line_bank(op_o.line) == issue_bank))
  `CHC_ASSERT(OpKnown, issue_valid |-> !$isunknown(op_o))
  `CHC_ASSERT(OneTakePerCycle, !(rd_take_o && wr_take_o))
  `CHC_ASSERT(ReadTakeValid, rd_take_o |-> rd_valid_i)
  `CHC_ASSERT(WriteTakeValid, wr_take_o |-> wr_valid_i)
  `CHC_ASSERT_KNOWN(OwnerKnown, lookup_valid_q ? own_owner_i : OwnerHome)
  `CHC_COVER(ReadWriteAlternate, rd_eligible && wr_eligible)
  `CHC_COVER(BlockedBankPassed, issue_valid && ((rd_stalled | wr_stalled) != '0))
  `CHC_COVER(ReadPassesStalledWrite, issue_valid && !issue_write && wr_stalled[issue_bank])
  `CHC_COVER(WritePassesStalledRead, issue_valid && issue_write && rd_stalled[issue_bank])
  `CHC_COVER(ReadTakenBesideFullWrite, rd_take_o && wr_valid_i && !wr_room[line_bank(wr_line_i)])
  `CHC_COVER(ForeignBeat, lookup_valid_q && foreign)
  `CHC_COVER(NoStrobeBeat, lookup_valid_q && lookup_write_q && lookup_strb_q == '0)
  `CHC_COVER(LocalLine, lookup_valid_q && owner_self)

endmodule
