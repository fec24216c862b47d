`include "chc_assert.svh"

module chc_home_slice_txn
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault,
    parameter int unsigned SliceIndex = 0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input dev_mask_t masked_i,

    // S1 search
    input  line_t     s1_line_i,
    input  sf_set_t   s1_set_i,
    output pred_t     s1_pred_o,
    output way_mask_t s1_locked_o,

    // S2 decisions
    input  logic      s2_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the operation record also carries fields of the filter and the intakes
    input  op_t       s2_op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  txn_idx_t  s2_pred_idx_i,
    // verilator lint_off UNUSEDSIGNAL
    // the decision also carries the filter write and the events
    input  decision_t decision_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      s2_park_i,
    output logic      s2_pred_ending_o,
    output logic      first_valid_o,
    output txn_idx_t  first_idx_o,
    output logic      second_valid_o,
    output txn_idx_t  second_idx_o,
    output logic      reserve_free_o,

    // re-entry of woken waiters and filter fixes
    output logic entry_valid_o,
    output op_t  entry_op_o,
    input  logic entry_take_i,
    output logic any_end_o,

    // data arrivals
    input logic       s3_written_i,
    input txn_idx_t   s3_idx_i,
    input logic       rd_done_i,
    input txn_idx_t   rd_done_idx_i,
    input logic       rd_done_err_i,
    input srsp_done_t srsp_done_i,

    // snoop lanes
    output txn_vec_t  [Devices-1:0] snp_ready_o,
    output snp_op_e   [   Txns-1:0] snp_op_o,
    input  txn_vec_t  [Devices-1:0] snp_pick_i,
    input  txn_vec_t  [Devices-1:0] snp_sent_i,
    input  txn_vec_t                snp_held_i,
    output dev_mask_t [   Txns-1:0] snp_wait_o,
    output txn_vec_t                owner_valid_o,
    output dev_t      [   Txns-1:0] owner_o,
    output txn_vec_t                host_write_o,

    // memory master
    output line_hi_t [Txns-1:0] line_o,
    output txn_vec_t            rd_ready_o,
    input  logic                rd_pick_i,
    input  txn_idx_t            rd_pick_idx_i,
    output txn_vec_t            wr_ready_o,
    input  logic                wr_pick_i,
    input  txn_idx_t            wr_pick_idx_i,
    input  logic                aw_done_i,
    input  txn_idx_t            aw_done_idx_i,
    input  logic                w_done_i,
    input  txn_idx_t            w_done_idx_i,
    input  logic                b_done_i,
    input  txn_idx_t            b_done_idx_i,

    // answer lanes, to the devices and to the host port
    output txn_vec_t              rsp_ready_o,
    output txn_vec_t              rsp_go_o,
    output home_rsp_t  [Txns-1:0] rsp_head_o,
    output txn_vec_t              rsp_data_o,
    output txn_vec_t              rsp_on_read_o,
    output txn_vec_t              host_ready_o,
    output host_head_t [Txns-1:0] host_head_o,
    output txn_vec_t              host_data_o,
    input  txn_vec_t              rsp_pick_i,
    input  txn_vec_t              rsp_held_i,

    // claims
    input  logic         claim_valid_i,
    input  region_addr_t claim_region_i,
    output logic         claim_live_o
);

  localparam int unsigned SetWidth = $clog2(SfSets);

  // entry state
  txn_vec_t valid_q, valid_d;
  txn_vec_t waiting_q, waiting_d;
  txn_vec_t wake_q, wake_d;
  txn_vec_t park_q, park_d;
  txn_vec_t fix_q, fix_d;
  txn_vec_t entry_busy_q, entry_busy_d;
  txn_vec_t refuse_q, refuse_d;
  txn_vec_t discard_q, discard_d;
  txn_vec_t succ_valid_q, succ_valid_d;
  txn_vec_t way_lock_q, way_lock_d;
  txn_vec_t owner_valid_q, owner_valid_d;
  txn_vec_t fix_on_rspi_q, fix_on_rspi_d;
  txn_vec_t rd_need_q, rd_need_d;
  txn_vec_t rd_late_q, rd_late_d;
  txn_vec_t rd_busy_q, rd_busy_d;
  txn_vec_t rd_err_q, rd_err_d;
  txn_vec_t data_in_q, data_in_d;
  txn_vec_t wr_need_q, wr_need_d;
  txn_vec_t aw_busy_q, aw_busy_d;
  txn_vec_t w_busy_q, w_busy_d;
  txn_vec_t b_wait_q, b_wait_d;
  txn_vec_t rsp_need_q, rsp_need_d;
  txn_vec_t rsp_err_q, rsp_err_d;
  txn_kind_e [Txns-1:0] kind_q, kind_d;
  rsp_when_e [Txns-1:0] rsp_when_q, rsp_when_d;
  rsp_op_e [Txns-1:0] rsp_op_q, rsp_op_d;
  grant_e [Txns-1:0] grant_q, grant_d;
  snp_op_e [Txns-1:0] snp_op_q, snp_op_d;
  dev_mask_t [Txns-1:0] snp_send_q, snp_send_d;
  dev_mask_t [Txns-1:0] snp_wait_q, snp_wait_d;
  dev_mask_t [Txns-1:0] fix_mask_q, fix_mask_d;
  dev_t [Txns-1:0] owner_q, owner_d;
  sf_way_t [Txns-1:0] way_q, way_d;
  txn_idx_t [Txns-1:0] succ_q, succ_d;

  // request fields, written only on allocation
  dev_t [Txns-1:0] dev_q;
  req_tag_t [Txns-1:0] tag_q;
  line_hi_t [Txns-1:0] line_q;

  // derived per entry
  txn_vec_t snoops_done;
  txn_vec_t device_kind;
  txn_vec_t answer_ready;
  txn_vec_t done;
  txn_vec_t ending;
  txn_vec_t load;
  txn_vec_t victim_load;
  txn_vec_t entry_cand;

  // spare and ends
  logic first_valid;
  txn_idx_t first_idx;
  logic [Ends-1:0] fin_valid_q;
  txn_idx_t [Ends-1:0] fin_idx_q;
  txn_vec_t done_low;
  txn_vec_t done_high;

  // re-entry candidate
  logic entry_valid_q;
  op_t entry_op_q;
  logic entry_load;
  logic entry_pick_valid;
  txn_vec_t entry_grant;
  txn_idx_t entry_pick_idx;
  logic entry_pick_wake;
  txn_kind_e entry_pick_kind;
  line_hi_t entry_pick_line;
  dev_t entry_pick_dev;
  req_tag_t entry_pick_tag;
  logic entry_pick_discard;
  dev_mask_t entry_pick_fix_mask;

  // claims
  txn_vec_t claim_match_q;
  logic claim_live_q;

  function automatic txn_vec_t lowest(txn_vec_t vector);
    txn_vec_t seen;
    seen = vector;
    for (int unsigned step = 1; step < Txns; step *= 2) begin
      seen |= seen << step;
    end
    return vector & ~(seen << 1);
  endfunction

  function automatic txn_vec_t highest(txn_vec_t vector);
    txn_vec_t reversed;
    reversed = {<<{vector}};
    return {<<{lowest(reversed)}};
  endfunction

  function automatic txn_idx_t encode(txn_vec_t onehot);
    txn_idx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      if (onehot[i]) begin
        idx |= txn_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic is_idx(txn_idx_t idx, int unsigned entry);
    return 32'(idx) == entry;
  endfunction

  function automatic sf_set_t set_of(line_hi_t line_hi);
    return sf_set_of(line_of(line_hi, slice_t'(SliceIndex)), SetWidth);
  endfunction

  // per entry conditions. A snoop or answer in a lane counts as not yet sent.
  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      snoops_done[i] = (snp_send_q[i] == '0) && (snp_wait_q[i] == '0) && !snp_held_i[i];
      device_kind[i] = kind_q[i] inside {TxnRdShared, TxnRdOwn, TxnCleanEvict, TxnDirtyEvict};
      unique case (rsp_when_q[i])
        RspAtOnce: answer_ready[i] = 1'b1;
        RspOnData:
        answer_ready[i] = snoops_done[i] && !rd_need_q[i] && !rd_late_q[i] && !rd_busy_q[i] &&
            (data_in_q[i] || rd_err_q[i]);
        RspOnWrite:
        answer_ready[i] = snoops_done[i] && data_in_q[i] && !wr_need_q[i] && !aw_busy_q[i] &&
            !w_busy_q[i];
        default: answer_ready[i] = 1'b0;
      endcase
    end
  end

  // ends
  // a transaction ends one cycle after its last event, from flops only, and at most two end
  // in a cycle so that the successor wake-up stays a small decode
  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      ending[i] = 1'b0;
      for (int unsigned e = 0; e < Ends; e++) begin
        ending[i] |= fin_valid_q[e] && is_idx(fin_idx_q[e], i);
      end
      done[i] = valid_q[i] && !waiting_q[i] && !ending[i] && snoops_done[i] && !rd_need_q[i] &&
          !rd_late_q[i] && !rd_busy_q[i] && !wr_need_q[i] && !aw_busy_q[i] && !w_busy_q[i] &&
          !b_wait_q[i] && !rsp_need_q[i] && !rsp_held_i[i] && !fix_q[i] && !entry_busy_q[i];
    end
  end

  assign done_low  = lowest(done);
  assign done_high = highest(done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= '0;
      fin_idx_q   <= '0;
    end else begin
      fin_valid_q[0] <= done != '0;
      fin_idx_q[0]   <= encode(done_low);
      fin_valid_q[1] <= (done & ~done_low) != '0;
      fin_idx_q[1]   <= encode(done_high);
    end
  end

  assign any_end_o = fin_valid_q[0];

  // spare entries
  chc_home_slice_spare u_spare (
      .clk_i,
      .rst_ni,
      .valid_i      (valid_q),
      .use_first_i  (s2_valid_i && decision_i.use_first),
      .use_second_i (s2_valid_i && decision_i.use_second),
      .first_valid_o(first_valid),
      .first_idx_o  (first_idx),
      .second_valid_o,
      .second_idx_o
  );

  assign first_valid_o = first_valid;
  assign first_idx_o = first_idx;
  assign reserve_free_o = !valid_q[TxnReserved];

  // S1 search by line and locked ways of the set
  txn_vec_t s1_match;

  always_comb begin
    txn_vec_t back_inval;
    s1_locked_o = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      s1_match[i] = valid_q[i] && !refuse_q[i] && !succ_valid_q[i] && !ending[i] &&
          (line_q[i] == line_hi_of(s1_line_i));
      back_inval[i] = kind_q[i] == TxnBackInval;
      if (valid_q[i] && way_lock_q[i] && (set_of(line_q[i]) == s1_set_i)) begin
        s1_locked_o[way_q[i]] = 1'b1;
      end
    end
    s1_pred_o.valid = s1_match != '0;
    s1_pred_o.idx = encode(s1_match);
    s1_pred_o.back_inval = (s1_match & back_inval) != '0;
  end

  // a predecessor that ends in this cycle counts as absent
  always_comb begin
    s2_pred_ending_o = 1'b0;
    for (int unsigned e = 0; e < Ends; e++) begin
      s2_pred_ending_o |= fin_valid_q[e] && (fin_idx_q[e] == s2_pred_idx_i);
    end
  end

  // re-entry candidate
  assign entry_cand = valid_q & ~entry_busy_q & ((wake_q & ~park_q) | fix_q);
  assign entry_load = !entry_valid_q || entry_take_i;

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_entry_pick (
      .clk_i,
      .rst_ni,
      .req_i      (entry_cand),
      .advance_i  (entry_load),
      .grant_o    (entry_grant),
      .grant_idx_o(entry_pick_idx),
      .valid_o    (entry_pick_valid)
  );

  // fields of the picked entry, selected by the one-hot grant
  always_comb begin
    logic [$bits(txn_kind_e)-1:0] kind_bits;
    entry_pick_wake = (entry_grant & wake_q) != '0;
    entry_pick_discard = (entry_grant & discard_q) != '0;
    kind_bits = '0;
    entry_pick_line = '0;
    entry_pick_dev = '0;
    entry_pick_tag = '0;
    entry_pick_fix_mask = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      kind_bits |= entry_grant[i] ? kind_q[i] : '0;
      entry_pick_line |= entry_grant[i] ? line_q[i] : '0;
      entry_pick_dev |= entry_grant[i] ? dev_q[i] : '0;
      entry_pick_tag |= entry_grant[i] ? tag_q[i] : '0;
      entry_pick_fix_mask |= entry_grant[i] ? fix_mask_q[i] : '0;
    end
    entry_pick_kind = txn_kind_e'(kind_bits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else if (entry_load) begin
      entry_valid_q <= entry_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_load) begin
      entry_op_q.src <= entry_pick_wake ? OpWake : OpFix;
      entry_op_q.intake <= '0;
      entry_op_q.kind <= entry_pick_kind;
      entry_op_q.line <= line_of(entry_pick_line, slice_t'(SliceIndex));
      entry_op_q.set <= set_of(entry_pick_line);
      entry_op_q.dev <= entry_pick_dev;
      entry_op_q.tag <= entry_pick_tag;
      entry_op_q.txn <= entry_pick_idx;
      entry_op_q.discard <= entry_pick_discard;
      entry_op_q.devices <= entry_pick_fix_mask;
      entry_op_q.region <= '0;
    end
  end

  assign entry_valid_o = entry_valid_q;
  assign entry_op_o = entry_op_q;

  // allocation targets of this cycle's decision
  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      victim_load[i] = s2_valid_i && decision_i.victim_alloc && is_idx(decision_i.victim_idx, i);
      load[i] = victim_load[i] || (s2_valid_i && ((decision_i.alloc && is_idx(first_idx, i)) ||
                                                  (decision_i.update && is_idx(s2_op_i.txn, i))));
    end
  end

  // next state
  always_comb begin
    valid_d = valid_q;
    waiting_d = waiting_q;
    wake_d = wake_q;
    park_d = park_q;
    fix_d = fix_q;
    entry_busy_d = entry_busy_q;
    refuse_d = refuse_q;
    discard_d = discard_q;
    succ_valid_d = succ_valid_q;
    way_lock_d = way_lock_q;
    owner_valid_d = owner_valid_q;
    fix_on_rspi_d = fix_on_rspi_q;
    rd_need_d = rd_need_q;
    rd_late_d = rd_late_q;
    rd_busy_d = rd_busy_q;
    rd_err_d = rd_err_q;
    data_in_d = data_in_q;
    wr_need_d = wr_need_q;
    aw_busy_d = aw_busy_q;
    w_busy_d = w_busy_q;
    b_wait_d = b_wait_q;
    rsp_need_d = rsp_need_q;
    rsp_err_d = rsp_err_q;
    kind_d = kind_q;
    rsp_when_d = rsp_when_q;
    rsp_op_d = rsp_op_q;
    grant_d = grant_q;
    snp_op_d = snp_op_q;
    snp_send_d = snp_send_q;
    snp_wait_d = snp_wait_q;
    fix_mask_d = fix_mask_q;
    owner_d = owner_q;
    way_d = way_q;
    succ_d = succ_q;

    for (int unsigned i = 0; i < Txns; i++) begin
      // verilator lint_off UNUSEDSIGNAL
      // the request fields of the record are written with the other request fields
      txn_init_t init;
      // verilator lint_on UNUSEDSIGNAL
      init = victim_load[i] ? decision_i.victim : decision_i.init;

      // parked waiters try again after any end
      if (fin_valid_q[0]) begin
        park_d[i] = 1'b0;
      end

      // senders and arrivals
      if (entry_load && entry_pick_valid && entry_grant[i]) begin
        entry_busy_d[i] = 1'b1;
        if (!wake_q[i]) begin
          fix_d[i] = 1'b0;
        end
      end
      // a snoop moves into its device's lane, and is outstanding from the grant that sends it
      for (int unsigned d = 0; d < Devices; d++) begin
        if (snp_pick_i[d][i]) begin
          snp_send_d[i][d] = 1'b0;
        end
        if (snp_sent_i[d][i]) begin
          snp_wait_d[i][d] = 1'b1;
        end
      end
      if (srsp_done_i.valid && is_idx(srsp_done_i.idx, i)) begin
        snp_wait_d[i][srsp_done_i.dev] = 1'b0;
        if (srsp_done_i.data) begin
          data_in_d[i] = 1'b1;
          wr_need_d[i] = 1'b1;
        end
        if (srsp_done_i.rspi && fix_on_rspi_q[i] && owner_valid_q[i] &&
            (owner_q[i] == srsp_done_i.dev)) begin
          fix_d[i] = 1'b1;
          fix_mask_d[i][srsp_done_i.dev] = 1'b1;
        end
      end
      if (rd_pick_i && is_idx(rd_pick_idx_i, i)) begin
        rd_need_d[i] = 1'b0;
        rd_busy_d[i] = 1'b1;
      end
      if (rd_done_i && is_idx(rd_done_idx_i, i)) begin
        rd_busy_d[i] = 1'b0;
        if (rd_done_err_i) begin
          rd_err_d[i] = 1'b1;
          if (device_kind[i]) begin
            fix_d[i] = 1'b1;
            fix_mask_d[i][dev_q[i]] = 1'b1;
          end
        end else begin
          data_in_d[i] = 1'b1;
        end
      end
      if (s3_written_i && is_idx(s3_idx_i, i)) begin
        data_in_d[i] = 1'b1;
      end
      if (wr_pick_i && is_idx(wr_pick_idx_i, i)) begin
        wr_need_d[i] = 1'b0;
        aw_busy_d[i] = 1'b1;
        w_busy_d[i]  = 1'b1;
        b_wait_d[i]  = 1'b1;
      end
      if (aw_done_i && is_idx(aw_done_idx_i, i)) begin
        aw_busy_d[i] = 1'b0;
      end
      if (w_done_i && is_idx(w_done_idx_i, i)) begin
        w_busy_d[i] = 1'b0;
      end
      if (b_done_i && is_idx(b_done_idx_i, i)) begin
        b_wait_d[i] = 1'b0;
      end
      if (rsp_pick_i[i]) begin
        rsp_need_d[i] = 1'b0;
      end

      // a late memory read starts once every snoop is answered without data
      if (rd_late_q[i] && snoops_done[i]) begin
        rd_late_d[i] = 1'b0;
        rd_need_d[i] = !data_in_q[i];
      end

      // the decide stage of this cycle
      // a woken waiter stays woken until its own S2 places it
      if (s2_valid_i && (s2_op_i.src inside {OpWake, OpFix}) && is_idx(s2_op_i.txn, i)) begin
        entry_busy_d[i] = 1'b0;
      end
      if (s2_valid_i && decision_i.retry && (s2_op_i.src == OpWake) && is_idx(s2_op_i.txn, i)) begin
        park_d[i] = s2_park_i;
      end
      if (s2_valid_i && decision_i.chain && is_idx(s2_pred_idx_i, i)) begin
        succ_valid_d[i] = 1'b1;
        succ_d[i] = first_idx;
      end
      if (load[i]) begin
        valid_d[i] = 1'b1;
        waiting_d[i] = init.waiting;
        wake_d[i] = 1'b0;
        park_d[i] = 1'b0;
        fix_d[i] = 1'b0;
        refuse_d[i] = init.refuse;
        kind_d[i] = init.kind;
        snp_op_d[i] = init.snp_op;
        snp_send_d[i] = init.snp_send;
        snp_wait_d[i] = '0;
        owner_valid_d[i] = init.owner_valid;
        owner_d[i] = init.owner;
        fix_on_rspi_d[i] = init.fix_on_rspi;
        fix_mask_d[i] = '0;
        rd_need_d[i] = init.rd_now;
        rd_late_d[i] = init.rd_late;
        rd_busy_d[i] = 1'b0;
        rd_err_d[i] = 1'b0;
        wr_need_d[i] = init.wr_need;
        aw_busy_d[i] = 1'b0;
        w_busy_d[i] = 1'b0;
        b_wait_d[i] = 1'b0;
        rsp_when_d[i] = init.rsp_when;
        rsp_need_d[i] = init.rsp_when != RspNone;
        rsp_op_d[i] = init.rsp_op;
        grant_d[i] = init.grant;
        rsp_err_d[i] = init.rsp_err;
        // a woken waiter keeps its data, its successor and the way it inherited
        if (!valid_q[i]) begin
          data_in_d[i] = 1'b0;
          discard_d[i] = 1'b0;
          succ_valid_d[i] = 1'b0;
        end
        if (!valid_q[i] || init.way_set) begin
          way_d[i] = init.way;
          way_lock_d[i] = init.way_lock;
        end
      end

      // once the requester's link is down nothing more is sent to it, and a dirty eviction not
      // yet written is lost
      if (valid_q[i] && device_kind[i] && masked_i[dev_q[i]]) begin
        discard_d[i] = 1'b1;
      end
      // its filter fixes still go through, since an owner that answered RspI must leave
      if (discard_d[i] && !load[i]) begin
        rsp_need_d[i] = 1'b0;
        rd_late_d[i]  = 1'b0;
        rd_need_d[i]  = 1'b0;
        if (kind_q[i] == TxnDirtyEvict) begin
          wr_need_d[i] = 1'b0;
        end
      end
      snp_send_d[i] = snp_send_d[i] & ~masked_i;
      snp_wait_d[i] = snp_wait_d[i] & ~masked_i;
    end

    // end and wake-up of the successor, which inherits the way lock
    for (int unsigned e = 0; e < Ends; e++) begin
      if (fin_valid_q[e]) begin
        valid_d[fin_idx_q[e]] = 1'b0;
        waiting_d[fin_idx_q[e]] = 1'b0;
        succ_valid_d[fin_idx_q[e]] = 1'b0;
        way_lock_d[fin_idx_q[e]] = 1'b0;
        refuse_d[fin_idx_q[e]] = 1'b0;
        discard_d[fin_idx_q[e]] = 1'b0;
        data_in_d[fin_idx_q[e]] = 1'b0;
        rd_err_d[fin_idx_q[e]] = 1'b0;
        if (succ_valid_q[fin_idx_q[e]]) begin
          wake_d[succ_q[fin_idx_q[e]]] = 1'b1;
          way_d[succ_q[fin_idx_q[e]]] = way_q[fin_idx_q[e]];
          way_lock_d[succ_q[fin_idx_q[e]]] = way_lock_q[fin_idx_q[e]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      waiting_q <= '0;
      wake_q <= '0;
      park_q <= '0;
      fix_q <= '0;
      entry_busy_q <= '0;
      refuse_q <= '0;
      discard_q <= '0;
      succ_valid_q <= '0;
      way_lock_q <= '0;
      owner_valid_q <= '0;
      fix_on_rspi_q <= '0;
      rd_need_q <= '0;
      rd_late_q <= '0;
      rd_busy_q <= '0;
      rd_err_q <= '0;
      data_in_q <= '0;
      wr_need_q <= '0;
      aw_busy_q <= '0;
      w_busy_q <= '0;
      b_wait_q <= '0;
      rsp_need_q <= '0;
      rsp_err_q <= '0;
      kind_q <= {Txns{TxnRdShared}};
      rsp_when_q <= {Txns{RspNone}};
      rsp_op_q <= {Txns{RspGo}};
      grant_q <= {Txns{GrantS}};
      snp_op_q <= {Txns{SnpInv}};
      snp_send_q <= '0;
      snp_wait_q <= '0;
      fix_mask_q <= '0;
      owner_q <= '0;
      way_q <= '0;
      succ_q <= '0;
    end else begin
      valid_q <= valid_d;
      waiting_q <= waiting_d;
      wake_q <= wake_d;
      park_q <= park_d;
      fix_q <= fix_d;
      entry_busy_q <= entry_busy_d;
      refuse_q <= refuse_d;
      discard_q <= discard_d;
      succ_valid_q <= succ_valid_d;
      way_lock_q <= way_lock_d;
      owner_valid_q <= owner_valid_d;
      fix_on_rspi_q <= fix_on_rspi_d;
      rd_need_q <= rd_need_d;
      rd_late_q <= rd_late_d;
      rd_busy_q <= rd_busy_d;
      rd_err_q <= rd_err_d;
      data_in_q <= data_in_d;
      wr_need_q <= wr_need_d;
      aw_busy_q <= aw_busy_d;
      w_busy_q <= w_busy_d;
      b_wait_q <= b_wait_d;
      rsp_need_q <= rsp_need_d;
      rsp_err_q <= rsp_err_d;
      kind_q <= kind_d;
      rsp_when_q <= rsp_when_d;
      rsp_op_q <= rsp_op_d;
      grant_q <= grant_d;
      snp_op_q <= snp_op_d;
      snp_send_q <= snp_send_d;
      snp_wait_q <= snp_wait_d;
      fix_mask_q <= fix_mask_d;
      owner_q <= owner_d;
      way_q <= way_d;
      succ_q <= succ_d;
    end
  end

  // request fields
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Txns; i++) begin
      if (load[i] && !valid_q[i]) begin
        dev_q[i]  <= victim_load[i] ? decision_i.victim.dev : decision_i.init.dev;
        tag_q[i]  <= victim_load[i] ? decision_i.victim.tag : decision_i.init.tag;
        line_q[i] <= victim_load[i] ? decision_i.victim.line : decision_i.init.line;
      end
    end
  end

  // sender views
  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      logic reads;
      reads = kind_q[i] inside {TxnRdShared, TxnRdOwn};
      for (int unsigned d = 0; d < Devices; d++) begin
        snp_ready_o[d][i] = valid_q[i] && !waiting_q[i] && snp_send_q[i][d] && !masked_i[d];
      end
      snp_op_o[i] = snp_op_q[i];
      rd_ready_o[i] = valid_q[i] && rd_need_q[i];
      wr_ready_o[i] = valid_q[i] && !waiting_q[i] && wr_need_q[i] && data_in_q[i] && snoops_done[i];
      rsp_ready_o[i] = valid_q[i] && !waiting_q[i] && rsp_need_q[i] && device_kind[i] &&
          answer_ready[i];
      rsp_head_o[i] = '{
          dev: dev_q[i],
          msg: '{
              op: rd_err_q[i] ? RspGoErr : rsp_op_q[i],
              grant: grant_q[i],
              err: 1'b0,
              tag: tag_q[i]
          },
          with_data: reads && (rsp_op_q[i] == RspGo) && !rd_err_q[i]
      };
      rsp_data_o[i] = rsp_head_o[i].with_data;
      rsp_go_o[i] = rsp_head_o[i].msg.op != RspWbAck;
      // a GO that only waits for its memory read data, which may go straight into a lane
      rsp_on_read_o[i] = valid_q[i] && !waiting_q[i] && !discard_q[i] && rsp_need_q[i] &&
          reads && (rsp_when_q[i] == RspOnData) && (rsp_op_q[i] == RspGo) && snoops_done[i] &&
          !rd_need_q[i] && !rd_late_q[i] && rd_busy_q[i] && !data_in_q[i] && !rd_err_q[i];
      host_ready_o[i] = valid_q[i] && !waiting_q[i] && rsp_need_q[i] && !device_kind[i] &&
          answer_ready[i];
      host_head_o[i] = '{
          write: kind_q[i] == TxnHostWrite,
          idx: host_idx_t'(tag_q[i]),
          err: rsp_err_q[i] || rd_err_q[i]
      };
      host_data_o[i] = (kind_q[i] == TxnHostRead) && !rsp_err_q[i] && !rd_err_q[i];
      host_write_o[i] = kind_q[i] == TxnHostWrite;
    end
  end

  assign snp_wait_o = snp_wait_q;
  assign owner_valid_o = owner_valid_q;
  assign owner_o = owner_q;
  assign line_o = line_q;

  // claims, a registered compare and then its or
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_match_q <= '0;
      claim_live_q  <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < Txns; i++) begin
        claim_match_q[i] <= claim_valid_i && valid_q[i] && !refuse_q[i] &&
            (line_region_addr(line_of(line_q[i], slice_t'(SliceIndex))) == claim_region_i);
      end
      claim_live_q <= claim_match_q != '0;
    end
  end

  assign claim_live_o = claim_live_q;

  // checks
  txn_vec_t active_same_line;
  txn_vec_t load_same_line;
  logic load_active;
  line_hi_t load_line;

  assign load_active = s2_valid_i && (decision_i.alloc || decision_i.update) &&
      !decision_i.init.waiting && !decision_i.init.refuse;
  assign load_line = decision_i.init.line;

  always_comb begin
    for (int unsigned i = 0; i < Txns; i++) begin
      active_same_line[i] = valid_q[i] && !waiting_q[i] && !refuse_q[i] && !ending[i] &&
          (line_q[i] == load_line) &&
          !(decision_i.update && is_idx(s2_op_i.txn, i));
      load_same_line[i] = valid_q[i] && !refuse_q[i] && (line_q[i] == decision_i.victim.line);
    end
  end

  logic [Ends-1:0] wake_ok;

  always_comb begin
    for (int unsigned e = 0; e < Ends; e++) begin
      wake_ok[e] = !fin_valid_q[e] || !succ_valid_q[fin_idx_q[e]] ||
          (valid_q[succ_q[fin_idx_q[e]]] && waiting_q[succ_q[fin_idx_q[e]]] &&
           !wake_q[succ_q[fin_idx_q[e]]] &&
           (line_q[succ_q[fin_idx_q[e]]] == line_q[fin_idx_q[e]]));
    end
  end

  `CHC_ASSERT(OneActivePerLine, load_active |-> (active_same_line == '0))
  `CHC_ASSERT(BackInvalLineFree, s2_valid_i && decision_i.victim_alloc |-> (load_same_line == '0))
  `CHC_ASSERT(NoDoubleAlloc,
              s2_valid_i && decision_i.alloc |-> (first_valid && !valid_q[first_idx]))
  `CHC_ASSERT(VictimEntryFree,
              s2_valid_i && decision_i.victim_alloc |-> !valid_q[decision_i.victim_idx])
  `CHC_ASSERT(
      TwoDistinctLoads,
      s2_valid_i && decision_i.victim_alloc && decision_i.alloc |-> (decision_i.victim_idx != first_idx))
  `CHC_ASSERT(UpdateOwnWaiter,
              s2_valid_i && decision_i.update |-> (valid_q[s2_op_i.txn] && waiting_q[s2_op_i.txn]))
  `CHC_ASSERT(
      ChainOnTail,
      s2_valid_i && decision_i.chain |-> (valid_q[s2_pred_idx_i] && !succ_valid_q[s2_pred_idx_i] && !s2_pred_ending_o && (line_q[s2_pred_idx_i] == decision_i.init.line)))
  `CHC_ASSERT(WaitersHavePredecessors, $countones(valid_q & waiting_q & ~wake_q) == $countones
              (valid_q & succ_valid_q))
  `CHC_ASSERT(WakeOnce0, wake_ok[0])
  `CHC_ASSERT(WakeOnce1, wake_ok[1])
  `CHC_ASSERT(EndsDistinct, fin_valid_q[1] |-> (fin_valid_q[0] && (fin_idx_q[0] != fin_idx_q[1])))
  `CHC_ASSERT(WaiterNotEnded, s2_valid_i && (s2_op_i.src == OpWake) |-> !ending[s2_op_i.txn])
  `CHC_ASSERT(OneTail, $onehot0(s1_match))
  `CHC_ASSERT(ReadDoneExpected, rd_done_i |-> rd_busy_q[rd_done_idx_i])
  `CHC_ASSERT(BDoneExpected, b_done_i |-> b_wait_q[b_done_idx_i])
  `CHC_ASSERT(AwDoneExpected, aw_done_i |-> aw_busy_q[aw_done_idx_i])
  `CHC_ASSERT(WDoneExpected, w_done_i |-> w_busy_q[w_done_idx_i])
  `CHC_ASSERT(SrspDoneExpected, srsp_done_i.valid |-> snp_wait_q[srsp_done_i.idx][srsp_done_i.dev])
  `CHC_ASSERT(RspPickReady, (rsp_pick_i & ~(rsp_ready_o | host_ready_o | rsp_on_read_o)) == '0)
  `CHC_ASSERT(AnswerHeldNeedsNone, (rsp_held_i & rsp_need_q) == '0)
  `CHC_ASSERT(EntryPickOneHot, $onehot0(entry_grant))
  `CHC_ASSERT(ReadPickReady, rd_pick_i |-> rd_ready_o[rd_pick_idx_i])
  `CHC_ASSERT(WritePickReady, wr_pick_i |-> wr_ready_o[wr_pick_idx_i])
  for (genvar d = 0; d < Devices; d++) begin : g_check_snoop
    txn_vec_t wait_of;

    always_comb begin
      for (int unsigned i = 0; i < Txns; i++) begin
        wait_of[i] = snp_wait_q[i][d];
      end
    end

    `CHC_ASSERT(SnoopPickReady, (snp_pick_i[d] & ~snp_ready_o[d]) == '0)
    `CHC_ASSERT(SnoopPickOneHot, $onehot0(snp_pick_i[d]))
    `CHC_ASSERT(SnoopSentHeld, (snp_sent_i[d] & ~snp_held_i) == '0)
    `CHC_ASSERT(SnoopSentNotWaiting, (snp_sent_i[d] & wait_of) == '0)
  end

  // a transaction ends with nothing in a lane and no memory response due
  for (genvar e = 0; e < Ends; e++) begin : g_check_end
    `CHC_ASSERT(EndNothingOwed,
                fin_valid_q[e] |-> !rsp_held_i[fin_idx_q[e]] && !snp_held_i[fin_idx_q[e]] &&
                    !rd_busy_q[fin_idx_q[e]] && !aw_busy_q[fin_idx_q[e]] &&
                    !w_busy_q[fin_idx_q[e]] && !b_wait_q[fin_idx_q[e]] &&
                    (snp_wait_q[fin_idx_q[e]] == '0) && !rsp_need_q[fin_idx_q[e]])
  end
  `CHC_ASSERT(WrittenOnce, s3_written_i |-> valid_q[s3_idx_i] && !data_in_q[s3_idx_i])
  `CHC_ASSERT(ReservedOnlyBackInval, valid_q[TxnReserved] |-> (kind_q[TxnReserved] == TxnBackInval))
  `CHC_ASSERT_KNOWN(ValidKnown, valid_q)
  `CHC_ASSERT_KNOWN(EndKnown, fin_valid_q)
  `CHC_ASSERT_KNOWN(EntryKnown, entry_valid_q)

endmodule
