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

  // a waiting walk step is offered a cycle before its share is due, because a same-set hold
  // can take that cycle and a hold never lasts two
  localparam int unsigned WalkDue = WalkWaitMax - 1;

  // a waiting eviction goes ahead of reads once after this many reads went ahead of it
  localparam int unsigned ReadsAheadMax = 4;
  localparam int unsigned ReadsAheadWidth = $clog2(ReadsAheadMax + 1);

  // intakes
  logic [Intakes-1:0] intake_valid;
  logic [Intakes-1:0] intake_evict;
  logic [Intakes-1:0] intake_req;
  logic [Intakes-1:0] inflight_q;
  logic [Intakes-1:0] blocked_q;
  op_t [Intakes-1:0] intake_ops;

  // reads and host accesses ahead of evictions
  logic [Intakes-1:0] read_req;
  logic [Intakes-1:0] read_grant;
  intake_t read_idx;
  logic read_any;
  logic [Intakes-1:0] evict_req;
  logic [Intakes-1:0] evict_grant;
  intake_t evict_idx;
  logic evict_any;
  logic use_evict;
  logic evict_waiting;
  logic evict_taken;
  logic evict_passed;
  logic [ReadsAheadWidth-1:0] reads_ahead_q;
  logic evict_turn_q;
  logic [Intakes-1:0] intake_grant;
  logic intake_any;
  op_t intake_op;

  // S0 pick
  logic [WalkWaitWidth-1:0] walk_wait_q;
  logic walk_req;
  logic walk_due;
  logic pick_init;
  logic pick_walk;
  logic pick_entry;
  logic pick_intake;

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

  // intake heads as operation records
  for (genvar d = 0; d < Devices; d++) begin : g_intake_dev
    assign intake_valid[d] = req_valid_i[d];
    assign intake_evict[d] = req_msg_i[d].op inside {ReqCleanEvict, ReqDirtyEvict};

    always_comb begin
      intake_ops[d] = '0;
      intake_ops[d].src = OpIntake;
      intake_ops[d].kind = kind_of_req(req_msg_i[d].op);
      intake_ops[d].line = req_msg_i[d].addr;
      intake_ops[d].set = sf_set_of(req_msg_i[d].addr, SetWidth);
      intake_ops[d].tag = req_msg_i[d].tag;
      intake_ops[d].dev = dev_t'(d);
    end
  end

  assign intake_valid[IntakeHost] = host_valid_i;
  assign intake_evict[IntakeHost] = 1'b0;

  always_comb begin
    intake_ops[IntakeHost] = '0;
    intake_ops[IntakeHost].src = OpIntake;
    intake_ops[IntakeHost].kind = host_write_i ? TxnHostWrite : TxnHostRead;
    intake_ops[IntakeHost].line = host_line_i;
    intake_ops[IntakeHost].set = sf_set_of(host_line_i, SetWidth);
    intake_ops[IntakeHost].tag = req_tag_t'(host_idx_i);
  end

  // a buffer write that lost its bank stops new messages for a cycle, so that S3 has a gap
  assign intake_req = intake_valid & ~inflight_q & ~blocked_q & {Intakes{init_done_q && !starve_i}};
  assign read_req = intake_req & ~intake_evict;
  assign evict_req = intake_req & intake_evict;

  chc_rr_arb #(
      .N(Intakes)
  ) u_read_arb (
      .clk_i,
      .rst_ni,
      .req_i      (read_req),
      .advance_i  (pick_intake && advance_i && !use_evict),
      .grant_o    (read_grant),
      .grant_idx_o(read_idx),
      .valid_o    (read_any)
  );

  chc_rr_arb #(
      .N(Intakes)
  ) u_evict_arb (
      .clk_i,
      .rst_ni,
      .req_i      (evict_req),
      .advance_i  (pick_intake && advance_i && use_evict),
      .grant_o    (evict_grant),
      .grant_idx_o(evict_idx),
      .valid_o    (evict_any)
  );

  assign use_evict = evict_any && (evict_turn_q || !read_any);
  assign intake_grant = use_evict ? evict_grant : read_grant;
  assign intake_any = read_any || evict_any;

  // reads taken while an eviction could have gone, counted until an eviction goes or none is
  // left outside the pipeline
  assign evict_waiting = (intake_valid & intake_evict & ~inflight_q) != '0;
  assign evict_taken = pick_intake && advance_i && use_evict;
  assign evict_passed = pick_intake && advance_i && !use_evict && evict_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_ahead_q <= '0;
      evict_turn_q  <= 1'b0;
    end else if (evict_taken || !evict_waiting) begin
      reads_ahead_q <= '0;
      evict_turn_q  <= 1'b0;
    end else if (evict_passed && !evict_turn_q) begin
      reads_ahead_q <= reads_ahead_q + 1'b1;
      evict_turn_q  <= reads_ahead_q == ReadsAheadWidth'(ReadsAheadMax - 1);
    end
  end

  // one-hot select of the granted head
  always_comb begin
    logic [$bits(op_t)-1:0] picked;
    picked = '0;
    for (int unsigned i = 0; i < Intakes; i++) begin
      picked |= {$bits(op_t) {intake_grant[i]}} & intake_ops[i];
    end
    intake_op = op_t'(picked);
    intake_op.intake = use_evict ? evict_idx : read_idx;
  end

  // a walk step whose share is due goes first, then woken waiters and fixes, then the intakes
  assign walk_req = init_done_q && walk_valid_i;
  assign walk_due = walk_req && (walk_wait_q >= WalkWaitWidth'(WalkDue));
  assign pick_init = init_active_q;
  assign pick_walk = !init_active_q && walk_req && (walk_due || (!entry_valid_i && !intake_any));
  assign pick_entry = !init_active_q && entry_valid_i && !walk_due;
  assign pick_intake = !init_active_q && !entry_valid_i && !pick_walk && intake_any;
  assign s0_fire_o = advance_i && (pick_init || pick_walk || pick_entry || pick_intake);
  assign entry_take_o = pick_entry && advance_i;
  assign walk_ready_o = pick_walk && advance_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (walk_ready_o || !walk_req) begin
      walk_wait_q <= '0;
    end else if (walk_wait_q != WalkWaitWidth'(WalkWaitMax)) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  always_comb begin
    s0_op_o = '0;
    if (pick_init) begin
      s0_op_o.src = OpInit;
      s0_op_o.set = sf_set_t'(init_set_q);
    end else if (pick_walk) begin
      s0_op_o.src = (walk_i.kind == WalkClaim) ? OpClaim : OpDevice;
      s0_op_o.set = walk_i.set;
      s0_op_o.region = walk_i.region;
      s0_op_o.devices = walk_i.devices;
    end else if (pick_entry) begin
      s0_op_o = entry_op_i;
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
  `CHC_ASSERT(GrantOneHot, $onehot0(intake_grant) && ((intake_grant & ~intake_req) == '0))
  `CHC_ASSERT(ReadsFirst, pick_intake && read_any && !evict_turn_q |-> !use_evict)
  `CHC_ASSERT(EvictionAtBound, pick_intake && evict_any && evict_turn_q |-> use_evict)
  `CHC_ASSERT(ReadsAheadBounded, reads_ahead_q <= ReadsAheadWidth'(ReadsAheadMax))
  `CHC_ASSERT(WalkShare, walk_req && (walk_wait_q == WalkWaitWidth'(WalkWaitMax)) |-> walk_ready_o)
  `CHC_ASSERT_KNOWN(PickKnown, {s0_fire_o, entry_take_o, walk_ready_o})
  `CHC_COVER(EvictionBoundReached, evict_turn_q && evict_waiting)
  `CHC_COVER(EvictionWinsAtBound, evict_taken && evict_turn_q && read_any)
  `CHC_COVER(ReadPassesEviction, evict_passed)
  `CHC_COVER(WalkShareDue, walk_due)
  `CHC_COVER(WalkDueHeld, walk_due && !advance_i)
  `CHC_COVER(WalkBeforeWaiter, walk_ready_o && entry_valid_i)

endmodule
