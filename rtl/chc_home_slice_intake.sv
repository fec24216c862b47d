`include "chc_assert.svh"

module chc_home_slice_intake
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // heads of the intakes
    input logic      [Devices-1:0] req_valid_i,
    input req_msg_t  [Devices-1:0] req_msg_i,
    input logic                    host_valid_i,
    input logic                    host_write_i,
    input line_t                   host_line_i,
    input host_idx_t               host_idx_i,

    // woken waiters, filter fixes and walk steps
    input  logic       entry_valid_i,
    input  op_t        entry_op_i,
    output logic       entry_take_o,
    input  logic       walk_valid_i,
    input  walk_step_t walk_i,
    output logic       walk_ready_o,

    // S0
    input  logic advance_i,
    input  logic starve_i,
    output logic s0_fire_o,
    output op_t  s0_op_o,

    // S2 outcome
    input  logic s2_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the operation record also carries fields of the later stages
    input  op_t  s2_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic s2_retry_i,
    input  logic s2_park_i,
    input  logic any_end_i,
    output logic init_done_o
);

  localparam int unsigned SetWidth = $clog2(SfSets);

  typedef logic [SetWidth-1:0] set_t;

  // init walk
  logic init_active_q;
  set_t init_set_q;
  logic init_done_q;

  // arbitration
  logic [Intakes-1:0] intake_valid;
  logic [Intakes-1:0] intake_req;
  logic [Intakes-1:0] intake_grant;
  intake_t intake_pick;
  logic intake_any;
  logic [Intakes-1:0] inflight_q;
  logic [Intakes-1:0] blocked_q;
  logic [WalkWaitWidth-1:0] walk_wait_q;
  logic walk_req;
  logic walk_turn;
  logic pick_init;
  logic pick_walk;
  logic pick_entry;
  logic pick_intake;
  op_t intake_op;
  dev_t pick_dev;

  function automatic txn_kind_e kind_of_req(req_op_e op);
    unique case (op)
      ReqRdOwn: return TxnRdOwn;
      ReqCleanEvict: return TxnCleanEvict;
      ReqDirtyEvict: return TxnDirtyEvict;
      default: return TxnRdShared;
    endcase
  endfunction

  // the init walk writes one set per cycle and takes nothing else until the last row is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_set_q <= '0;
      init_done_q <= 1'b0;
    end else begin
      if (pick_init && s0_fire_o) begin
        init_set_q <= init_set_q + 1'b1;
        if (init_set_q == set_t'(SfSets - 1)) begin
          init_active_q <= 1'b0;
        end
      end
      if (s2_valid_i && (s2_op_i.src == OpInit) &&
          (s2_op_i.set[SetWidth-1:0] == set_t'(SfSets - 1))) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // intakes
  for (genvar d = 0; d < Devices; d++) begin : g_intake_valid
    assign intake_valid[d] = req_valid_i[d];
  end
  assign intake_valid[IntakeHost] = host_valid_i;

  // a buffer write that lost its bank stops new messages for a cycle, so that S3 has a gap
  assign intake_req = intake_valid & ~inflight_q & ~blocked_q & {Intakes{init_done_q && !starve_i}};
  assign walk_req = init_done_q && walk_valid_i;
  assign walk_turn = walk_req && (walk_wait_q == WalkWaitWidth'(WalkWaitMax));

  chc_rr_arb #(
      .N(Intakes)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (intake_req),
      .advance_i  (pick_intake && advance_i),
      .grant_o    (intake_grant),
      .grant_idx_o(intake_pick),
      .valid_o    (intake_any)
  );

  // woken waiters first, then a walk step whose share is due, then the intakes
  assign pick_init = init_active_q;
  assign pick_entry = !init_active_q && entry_valid_i;
  assign pick_walk = !init_active_q && !entry_valid_i && walk_req && (walk_turn || !intake_any);
  assign pick_intake = !init_active_q && !entry_valid_i && !pick_walk && intake_any;
  assign s0_fire_o = advance_i && (pick_init || pick_walk || pick_entry || pick_intake);
  assign entry_take_o = pick_entry && advance_i;
  assign walk_ready_o = pick_walk && advance_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (walk_ready_o || !walk_req) begin
      walk_wait_q <= '0;
    end else if (!walk_turn) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  // operation record
  assign pick_dev = intake_pick[DevWidth-1:0];

  always_comb begin
    intake_op = '0;
    intake_op.src = OpIntake;
    intake_op.intake = intake_pick;
    if (intake_pick == intake_t'(IntakeHost)) begin
      intake_op.kind = host_write_i ? TxnHostWrite : TxnHostRead;
      intake_op.line = host_line_i;
      intake_op.tag  = req_tag_t'(host_idx_i);
    end else begin
      intake_op.kind = kind_of_req(req_msg_i[pick_dev].op);
      intake_op.line = req_msg_i[pick_dev].addr;
      intake_op.tag  = req_msg_i[pick_dev].tag;
      intake_op.dev  = pick_dev;
    end
    intake_op.set = sf_set_of(intake_op.line, SetWidth);
  end

  always_comb begin
    s0_op_o = '0;
    if (pick_init) begin
      s0_op_o.src = OpInit;
      s0_op_o.set = sf_set_t'(init_set_q);
    end else if (pick_entry) begin
      s0_op_o = entry_op_i;
    end else if (pick_walk) begin
      s0_op_o.src = (walk_i.kind == WalkClaim) ? OpClaim : OpDevice;
      s0_op_o.set = walk_i.set;
      s0_op_o.region = walk_i.region;
      s0_op_o.devices = walk_i.devices;
    end else begin
      s0_op_o = intake_op;
    end
  end

  // one message of each intake in the pipeline. A message that could not be placed waits for a
  // transaction to end, unless one ended while it was in the pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      blocked_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < Intakes; i++) begin
        logic leaves;
        leaves = s2_valid_i && (s2_op_i.src == OpIntake) && (32'(s2_op_i.intake) == i);
        if (pick_intake && s0_fire_o && intake_grant[i]) begin
          inflight_q[i] <= 1'b1;
        end else if (leaves) begin
          inflight_q[i] <= 1'b0;
        end
        if (leaves && s2_retry_i) begin
          blocked_q[i] <= s2_park_i;
        end else if (any_end_i) begin
          blocked_q[i] <= 1'b0;
        end
      end
    end
  end

  `CHC_ASSERT(OnePick, $onehot0({pick_init, pick_walk, pick_entry, pick_intake}))
  `CHC_ASSERT(NothingBeforeInit, pick_intake || pick_walk || pick_entry |-> init_done_q)
  `CHC_ASSERT(InitDoneStays, init_done_q |=> init_done_q)
  `CHC_ASSERT(OneOfEachIntake, pick_intake && s0_fire_o |-> ((intake_grant & inflight_q) == '0))
  `CHC_ASSERT(WalkStepHeld, walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(walk_i))
  `CHC_ASSERT_KNOWN(PickKnown, {s0_fire_o, entry_take_o, walk_ready_o})
  `CHC_COVER(WalkTurn, walk_turn)

endmodule
