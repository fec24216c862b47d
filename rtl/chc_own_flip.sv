`include "chc_assert.svh"

module chc_own_flip
  import chc_pkg::*;
#(
    parameter int unsigned Sets = SetsDefault,
    parameter int unsigned CountWidth = 16
) (
    input logic         clk_i,
    input logic         rst_ni,
    input inst_id_t     instance_id_i,
    input window_base_t hbm_base_i,
    input logic         init_done_i,

    // control and status
    input  logic                     start_i,
    input  region_t                  region_i,
    input  owner_t                   owner_i,
    input  owner_t                   cur_owner_i,
    output logic                     busy_o,
    output logic    [           2:0] step_o,
    output logic                     done_o,
    output logic                     error_o,
    output logic    [CountWidth-1:0] written_back_o,
    output logic    [CountWidth-1:0] invalidated_o,
    output logic                     unexpected_rack_o,

    // owner table write
    output logic    table_wr_o,
    output region_t region_o,
    output owner_t  owner_o,

    // port block and drain
    output logic         blk_valid_o,
    output region_addr_t blk_region_o,
    input  logic         port_drained_i,
    input  logic         trk_busy_i,
    input  logic         wbt_busy_i,

    // flush steps
    output flush_op_t     [Banks-1:0] flush_o,
    input  logic          [Banks-1:0] flush_take_i,
    input  flush_result_t [Banks-1:0] flush_result_i,

    // region messages
    output logic     req_valid_o,
    output req_msg_t req_o,
    input  logic     req_ready_i,
    input  logic     rack_valid_i,
    input  logic     rack_err_i
);

  localparam int unsigned SetWidth = $bits(flush_o[0].set);

  // the drain and retire conditions come from registered busy flags in other
  // units, so they are sampled only after this many cycles in the step
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SettleWidth-1:0] settle_t;

  localparam set_t LastSet = set_t'(Sets - 1);

  typedef enum logic [2:0] {
    FlipIdle    = 3'd0,
    FlipInit    = 3'd1,
    FlipDrain   = 3'd2,
    FlipWalk    = 3'd3,
    FlipRetire  = 3'd4,
    FlipRequest = 3'd5,
    FlipAck     = 3'd6
  } flip_state_e;

  typedef enum logic [1:0] {
    WalkIssue = 2'd0,
    WalkWait  = 2'd1,
    WalkDone  = 2'd2
  } walk_state_e;

  flip_state_e state_q, state_d;
  region_t region_q;
  window_base_t base_q;
  owner_t owner_q;
  settle_t settle_q, settle_d;
  walk_state_e walk_q[Banks];
  walk_state_e walk_d[Banks];
  set_t set_q[Banks];
  set_t set_d[Banks];
  count_t written_back_q, written_back_d;
  count_t invalidated_q, invalidated_d;
  logic claim_q, claim_d;

  owner_t self;
  logic   leaving;
  logic   coming;
  logic   walk_finished;
  logic   finish;
  logic   finish_err;

  assign self = owner_of_instance(instance_id_i);
  assign leaving = (cur_owner_i == self) && (owner_q != self);
  assign coming = (cur_owner_i != self) && (owner_q == self);

  always_comb begin
    walk_finished = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if (walk_d[b] != WalkDone) begin
        walk_finished = 1'b0;
      end
    end
  end

  // bank walks, one flush step in flight per bank
  always_comb begin
    written_back_d = written_back_q;
    invalidated_d  = invalidated_q;
    for (int b = 0; b < Banks; b++) begin
      walk_d[b] = walk_q[b];
      set_d[b]  = set_q[b];
      if (state_q == FlipWalk) begin
        if (walk_q[b] == WalkIssue && flush_take_i[b]) begin
          walk_d[b] = WalkWait;
        end
        if (walk_q[b] == WalkWait && flush_result_i[b].valid) begin
          if (flush_result_i[b].evicted && flush_result_i[b].dirty) begin
            written_back_d = written_back_d + 1'b1;
          end
          if (flush_result_i[b].evicted && !flush_result_i[b].dirty) begin
            invalidated_d = invalidated_d + 1'b1;
          end
          if (flush_result_i[b].more) begin
            walk_d[b] = WalkIssue;
          end else if (set_q[b] == LastSet) begin
            walk_d[b] = WalkDone;
          end else begin
            walk_d[b] = WalkIssue;
            set_d[b]  = set_q[b] + 1'b1;
          end
        end
      end
    end
  end

  // flip steps
  always_comb begin
    state_d = state_q;
    settle_d = (settle_q != '0) ? settle_q - 1'b1 : '0;
    claim_d = claim_q;
    finish = 1'b0;
    finish_err = 1'b0;
    req_valid_o = 1'b0;

    unique case (state_q)
      FlipIdle: begin
        if (start_i) begin
          state_d  = init_done_i ? FlipDrain : FlipInit;
          settle_d = settle_t'(SettleCycles);
        end
      end
      FlipInit: begin
        if (init_done_i) begin
          state_d  = FlipDrain;
          settle_d = settle_t'(SettleCycles);
        end
      end
      FlipDrain: begin
        if (settle_q == '0 && port_drained_i && !trk_busy_i) begin
          state_d = FlipWalk;
        end
      end
      FlipWalk: begin
        if (walk_finished) begin
          state_d  = FlipRetire;
          settle_d = settle_t'(SettleCycles);
        end
      end
      FlipRetire: begin
        if (settle_q == '0 && !wbt_busy_i) begin
          if (leaving || coming) begin
            state_d = FlipRequest;
            claim_d = coming;
          end else begin
            state_d = FlipIdle;
            finish  = 1'b1;
          end
        end
      end
      FlipRequest: begin
        req_valid_o = 1'b1;
        if (req_ready_i) begin
          state_d = FlipAck;
        end
      end
      FlipAck: begin
        if (rack_valid_i) begin
          state_d = FlipIdle;
          finish = 1'b1;
          finish_err = rack_err_i;
        end
      end
      default: state_d = FlipIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FlipIdle;
      region_q <= '0;
      base_q <= '0;
      owner_q <= OwnerHome;
      settle_q <= '0;
      written_back_q <= '0;
      invalidated_q <= '0;
      claim_q <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        walk_q[b] <= WalkIssue;
        set_q[b]  <= '0;
      end
    end else begin
      state_q  <= state_d;
      settle_q <= settle_d;
      claim_q  <= claim_d;
      if (start_i && state_q == FlipIdle) begin
        region_q <= region_i;
        base_q <= hbm_base_i;
        owner_q <= owner_i;
        written_back_q <= '0;
        invalidated_q <= '0;
      end else begin
        written_back_q <= written_back_d;
        invalidated_q  <= invalidated_d;
      end
      for (int b = 0; b < Banks; b++) begin
        if (state_q != FlipWalk) begin
          walk_q[b] <= WalkIssue;
          set_q[b]  <= '0;
        end else begin
          walk_q[b] <= walk_d[b];
          set_q[b]  <= set_d[b];
        end
      end
    end
  end

  // outputs
  assign busy_o = (state_q != FlipIdle);
  assign done_o = finish;
  assign error_o = finish_err;
  assign written_back_o = written_back_q;
  assign invalidated_o = invalidated_q;
  assign unexpected_rack_o = rack_valid_i && (state_q != FlipAck);

  always_comb begin
    unique case (state_q)
      FlipInit: step_o = 3'd1;
      FlipDrain: step_o = 3'd2;
      FlipWalk: step_o = 3'd3;
      FlipRetire: step_o = 3'd4;
      FlipRequest, FlipAck: step_o = 3'd5;
      default: step_o = 3'd0;
    endcase
  end

  // a refused region message leaves the owner table as it was
  assign table_wr_o = finish && !finish_err;
  assign region_o = region_q;
  assign owner_o = owner_q;

  assign blk_valid_o = (state_q != FlipIdle) && (state_q != FlipInit);
  assign blk_region_o = {base_q, region_q};

  for (genvar b = 0; b < Banks; b++) begin : g_flush
    assign flush_o[b] = '{
            valid: (state_q == FlipWalk) && (walk_q[b] == WalkIssue),
            set: set_q[b],
            region: {base_q, region_q}
        };
  end

  assign req_o = '{
          op: claim_q ? ReqRegionClaim : ReqRegionRelease,
          addr: line_t'(region_q),
          tag: '0
      };

  if (Sets < 1 || Sets > (1 << SetWidth)) begin : g_bad_sets
    $error("Sets %0d does not fit the flush set field", Sets);
  end

  `CHC_ASSERT(StartOnlyWhenIdle, start_i |-> state_q == FlipIdle)
  `CHC_ASSERT(NoFlushOutsideWalk, state_q != FlipWalk |-> flush_take_i == '0)
  `CHC_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `CHC_ASSERT(MessageOnlyOnChange, req_valid_o |-> owner_q != cur_owner_i)
  `CHC_ASSERT(BlockedWhileFlushing, flush_o[0].valid |-> blk_valid_o)
  `CHC_ASSERT(OwnerCodeLegal, busy_o |-> owner_q == OwnerHome || owner_q[2])
  `CHC_ASSERT(CurrentOwnerStable, busy_o && !$rose(busy_o) |-> $stable(cur_owner_i))
  `CHC_ASSERT_KNOWN(BlockKnown, blk_valid_o)
  `CHC_ASSERT_KNOWN(RequestKnown, req_valid_o)
  `CHC_ASSERT_KNOWN(AckKnown, rack_valid_i)

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    `CHC_ASSERT(TakeOnlyOffered, flush_take_i[b] |-> flush_o[b].valid)
    `CHC_ASSERT(ResultOnlyAwaited,
                flush_result_i[b].valid |-> state_q == FlipWalk && walk_q[b] == WalkWait)
    `CHC_ASSERT_KNOWN(TakeKnown, flush_take_i[b])
    `CHC_ASSERT_KNOWN(ResultKnown, flush_result_i[b].valid)
  end

  `CHC_COVER(FlipWaitedForInit, state_q == FlipInit && init_done_i)
  `CHC_COVER(FlipRefused, finish && finish_err)
  `CHC_COVER(FlipWithoutMessage, state_q == FlipRetire && finish)
  `CHC_COVER(FlipClaim, req_valid_o && req_ready_i && claim_q)
  `CHC_COVER(FlipRelease, req_valid_o && req_ready_i && !claim_q)

endmodule
