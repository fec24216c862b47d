`include "chc_assert.svh"

module chc_home_slice
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault,
    parameter int unsigned SliceIndex = 0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

    // device requests, one intake per device
    input  logic      [Devices-1:0] req_valid_i,
    input  home_req_t [Devices-1:0] req_i,
    output logic      [Devices-1:0] req_pop_o,

    // snoop responses
    input  logic      [Devices-1:0] srsp_valid_i,
    input  srsp_msg_t [Devices-1:0] srsp_i,
    output logic      [Devices-1:0] srsp_ready_o,

    // answers to the devices, one lane per device
    output logic     [Devices-1:0] rsp_valid_o,
    output rsp_msg_t [Devices-1:0] rsp_o,
    output logic     [Devices-1:0] rsp_with_data_o,
    output data_t    [Devices-1:0] rsp_data_o,
    input  logic     [Devices-1:0] rsp_grant_i,

    // snoops, one lane per device
    output logic     [Devices-1:0] snp_valid_o,
    output snp_msg_t [Devices-1:0] snp_o,
    input  logic     [Devices-1:0] snp_grant_i,

    // host port
    input  logic      host_valid_i,
    input  host_op_t  host_i,
    output logic      host_pop_o,
    output logic      host_rsp_valid_o,
    output host_rsp_t host_rsp_o,
    input  logic      host_rsp_ready_i,

    // region unit
    output line_t        owner_line_o,
    input  owner_t       owner_i,
    input  logic         walk_valid_i,
    input  walk_step_t   walk_i,
    output logic         walk_ready_o,
    output logic         walk_done_o,
    output logic         walk_more_o,
    input  logic         claim_valid_i,
    input  region_addr_t claim_region_i,
    output logic         claim_live_o,
    input  dev_mask_t    dev_masked_i,
    output logic         init_done_o,

    // memory master
    output logic    mem_aw_valid_o,
    input  logic    mem_aw_ready_i,
    output mem_ax_t mem_aw_o,
    output logic    mem_w_valid_o,
    input  logic    mem_w_ready_i,
    output axi_w_t  mem_w_o,
    input  logic    mem_b_valid_i,
    output logic    mem_b_ready_o,
    input  mem_b_t  mem_b_i,
    output logic    mem_ar_valid_o,
    input  logic    mem_ar_ready_i,
    output mem_ax_t mem_ar_o,
    input  logic    mem_r_valid_i,
    output logic    mem_r_ready_o,
    input  mem_r_t  mem_r_i,

    // events and errors
    output slice_evt_t evt_o,
    output home_err_t  err_o
);

  localparam int unsigned SetWidth = $clog2(SfSets);

  // S0
  req_msg_t [Devices-1:0] req_msg;
  logic entry_valid;
  op_t entry_op;
  logic entry_take;
  logic s0_fire;
  op_t s0_op;
  logic init_done;
  logic hold;
  logic advance;

  // S1 and S2
  logic s1_valid_q;
  op_t s1_q;
  logic s1_ended_q;
  pred_t s1_pred;
  way_mask_t s1_locked;
  logic s2_valid_q;
  op_t s2_q;
  logic s2_ended_q;
  pred_t s2_pred_q;
  owner_t s2_owner_q;
  sf_lookup_t s2_lookup;
  logic s2_intake_valid;
  logic s2_pred_ending;
  logic s2_park;
  decision_t decision;
  logic any_end;

  // transaction table views
  logic first_valid;
  txn_idx_t first_idx;
  logic second_valid;
  txn_idx_t second_idx;
  logic reserve_free;
  txn_vec_t [Devices-1:0] snp_ready;
  snp_op_e [Txns-1:0] snp_op;
  dev_mask_t [Txns-1:0] snp_wait;
  txn_vec_t owner_valid;
  dev_t [Txns-1:0] owner;
  txn_vec_t host_write;
  line_hi_t [Txns-1:0] txn_line;
  txn_vec_t rd_ready;
  txn_vec_t wr_ready;
  txn_vec_t rsp_ready;
  txn_vec_t rsp_go;
  home_rsp_t [Txns-1:0] rsp_head;
  txn_vec_t rsp_with_data;
  txn_vec_t rsp_on_read;
  txn_vec_t host_ready;
  host_head_t [Txns-1:0] host_head;
  txn_vec_t host_with_data;

  // S3 data write
  logic s3_valid_q;
  txn_idx_t s3_idx_q;
  buf_word_t s3_word_q;

  // data buffer
  logic [Readers-1:0] buf_rd_req;
  txn_idx_t [Readers-1:0] buf_rd_idx;
  logic [Readers-1:0] buf_rd_grant;
  buf_word_t [BufBanks-1:0] buf_rd_data;
  logic srsp_wr;
  txn_idx_t srsp_wr_idx;
  buf_word_t srsp_wr_word;
  logic srsp_wr_grant;
  logic mem_wr;
  txn_idx_t mem_wr_idx;
  buf_word_t mem_wr_word;
  logic mem_wr_grant;
  logic starve;

  // lanes
  txn_vec_t [Devices-1:0] snp_pick;
  txn_vec_t [Devices-1:0] snp_sent;
  txn_vec_t snp_held;
  txn_vec_t rsp_pick;
  txn_vec_t rsp_held;
  logic [GoErrWidth-1:0] go_err_sent;

  // memory and snoop responses
  logic rd_pick;
  txn_idx_t rd_pick_idx;
  logic rd_done;
  txn_idx_t rd_done_idx;
  logic rd_done_err;
  logic wr_pick;
  txn_idx_t wr_pick_idx;
  logic aw_done;
  txn_idx_t aw_done_idx;
  logic w_done;
  txn_idx_t w_done_idx;
  logic b_done;
  txn_idx_t b_done_idx;
  srsp_done_t srsp_done;

  // errors and events
  logic held_err_valid_q;
  home_err_t held_err_q;
  logic srsp_err_valid;
  home_err_t srsp_err;
  logic rd_err_valid;
  home_err_t rd_err;
  logic wr_err_valid;
  home_err_t wr_err;
  logic srsp_err_take;
  logic rd_err_take;
  logic wr_err_take;
  home_err_t err_q;
  slice_evt_t evt_q;
  slice_evt_t evt_d;

  // S0
  always_comb begin
    for (int unsigned d = 0; d < Devices; d++) begin
      req_msg[d] = req_i[d].msg;
    end
  end

  chc_home_slice_intake #(
      .SfSets(SfSets)
  ) u_intake (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_msg_i    (req_msg),
      .host_valid_i,
      .host_write_i (host_i.write),
      .host_line_i  (host_i.line),
      .host_idx_i   (host_i.idx),
      .entry_valid_i(entry_valid),
      .entry_op_i   (entry_op),
      .entry_take_o (entry_take),
      .walk_valid_i,
      .walk_i,
      .walk_ready_o,
      .advance_i    (advance),
      .starve_i     (starve),
      .s0_fire_o    (s0_fire),
      .s0_op_o      (s0_op),
      .s2_valid_i   (s2_valid_q),
      .s2_op_i      (s2_q),
      .s2_retry_i   (decision.retry),
      .s2_park_i    (s2_park),
      .any_end_i    (any_end),
      .init_done_o  (init_done)
  );

  assign init_done_o = init_done;

  // S0 to S2
  // an operation in S1 that meets the set in S2 waits a cycle and takes the row from the
  // write register, since a bypass from the decide logic would not close timing
  assign hold = s1_valid_q && s2_valid_q && (s1_q.set == s2_q.set);
  assign advance = !hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_ended_q <= 1'b0;
      s2_ended_q <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid_q <= s0_fire;
        s1_ended_q <= any_end;
        s2_ended_q <= s1_ended_q || any_end;
      end else begin
        s1_ended_q <= s1_ended_q || any_end;
      end
      s2_valid_q <= s1_valid_q && advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_q <= s0_op;
      s2_q <= s1_q;
      s2_pred_q <= s1_pred;
      s2_owner_q <= owner_i;
    end
  end

  // S1 owner lookup, registered into S2
  assign owner_line_o = s1_q.line;

  chc_home_slice_filter #(
      .SfSets    (SfSets),
      .SliceIndex(SliceIndex)
  ) u_filter (
      .clk_i,
      .rst_ni,
      .rd_en_i     (s0_fire),
      .rd_set_i    (s0_op.set[SetWidth-1:0]),
      .s1_valid_i  (s1_valid_q),
      .s1_op_i     (s1_q),
      .s1_hold_i   (hold),
      .s1_advance_i(advance && s1_valid_q),
      .s1_locked_i (s1_locked),
      .s2_set_i    (s2_q.set[SetWidth-1:0]),
      .masked_i    (dev_masked_i),
      .s2_lookup_o (s2_lookup),
      .s2_write_i  (decision.row)
  );

  // S2 decide
  assign s2_intake_valid = (s2_q.intake == intake_t'(IntakeHost)) ? host_valid_i :
      req_valid_i[s2_q.intake[DevWidth-1:0]];

  // an operation that could not be placed waits for a transaction to end, unless one ended
  // while it was in the pipeline
  assign s2_park = !(s2_ended_q || any_end);

  chc_home_slice_decide u_decide (
      .clk_i,
      .rst_ni,
      .op_valid_i       (s2_valid_q),
      .op_i             (s2_q),
      .intake_valid_i   (s2_intake_valid),
      .masked_i         (dev_masked_i),
      .lookup_i         (s2_lookup),
      .pred_valid_i     (s2_pred_q.valid),
      .pred_back_inval_i(s2_pred_q.back_inval),
      .pred_ending_i    (s2_pred_ending),
      .owner_i          (s2_owner_q),
      .first_valid_i    (first_valid),
      .first_idx_i      (first_idx),
      .second_valid_i   (second_valid),
      .second_idx_i     (second_idx),
      .reserve_free_i   (reserve_free),
      .decision_o       (decision)
  );

  for (genvar d = 0; d < Devices; d++) begin : g_pop
    assign req_pop_o[d] = s2_valid_q && decision.pop && (s2_q.intake == intake_t'(d));
  end
  assign host_pop_o = s2_valid_q && decision.pop && (s2_q.intake == intake_t'(IntakeHost));

  chc_home_slice_txn #(
      .SfSets    (SfSets),
      .SliceIndex(SliceIndex)
  ) u_txn (
      .clk_i,
      .rst_ni,
      .masked_i        (dev_masked_i),
      .s1_line_i       (s1_q.line),
      .s1_set_i        (s1_q.set),
      .s1_pred_o       (s1_pred),
      .s1_locked_o     (s1_locked),
      .s2_valid_i      (s2_valid_q),
      .s2_op_i         (s2_q),
      .s2_pred_idx_i   (s2_pred_q.idx),
      .decision_i      (decision),
      .s2_park_i       (s2_park),
      .s2_pred_ending_o(s2_pred_ending),
      .first_valid_o   (first_valid),
      .first_idx_o     (first_idx),
      .second_valid_o  (second_valid),
      .second_idx_o    (second_idx),
      .reserve_free_o  (reserve_free),
      .entry_valid_o   (entry_valid),
      .entry_op_o      (entry_op),
      .entry_take_i    (entry_take),
      .any_end_o       (any_end),
      .s3_written_i    (s3_valid_q),
      .s3_idx_i        (s3_idx_q),
      .rd_done_i       (rd_done),
      .rd_done_idx_i   (rd_done_idx),
      .rd_done_err_i   (rd_done_err),
      .srsp_done_i     (srsp_done),
      .snp_ready_o     (snp_ready),
      .snp_op_o        (snp_op),
      .snp_pick_i      (snp_pick),
      .snp_sent_i      (snp_sent),
      .snp_held_i      (snp_held),
      .snp_wait_o      (snp_wait),
      .owner_valid_o   (owner_valid),
      .owner_o         (owner),
      .host_write_o    (host_write),
      .line_o          (txn_line),
      .rd_ready_o      (rd_ready),
      .rd_pick_i       (rd_pick),
      .rd_pick_idx_i   (rd_pick_idx),
      .wr_ready_o      (wr_ready),
      .wr_pick_i       (wr_pick),
      .wr_pick_idx_i   (wr_pick_idx),
      .aw_done_i       (aw_done),
      .aw_done_idx_i   (aw_done_idx),
      .w_done_i        (w_done),
      .w_done_idx_i    (w_done_idx),
      .b_done_i        (b_done),
      .b_done_idx_i    (b_done_idx),
      .rsp_ready_o     (rsp_ready),
      .rsp_go_o        (rsp_go),
      .rsp_head_o      (rsp_head),
      .rsp_data_o      (rsp_with_data),
      .rsp_on_read_o   (rsp_on_read),
      .host_ready_o    (host_ready),
      .host_head_o     (host_head),
      .host_data_o     (host_with_data),
      .rsp_pick_i      (rsp_pick),
      .rsp_held_i      (rsp_held),
      .claim_valid_i,
      .claim_region_i,
      .claim_live_o
  );

  // eviction and host data, written in S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && decision.buf_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && decision.buf_write) begin
      s3_idx_q <= first_idx;
      if (s2_q.intake == intake_t'(IntakeHost)) begin
        s3_word_q <= '{strb: host_i.strb, data: host_i.data};
      end else begin
        s3_word_q <= '{strb: '1, data: req_i[s2_q.intake[DevWidth-1:0]].data};
      end
    end
  end

  chc_home_slice_data u_data (
      .clk_i,
      .rst_ni,
      .s3_wr_i     (s3_valid_q),
      .s3_idx_i    (s3_idx_q),
      .s3_word_i   (s3_word_q),
      .srsp_wr_i   (srsp_wr),
      .srsp_idx_i  (srsp_wr_idx),
      .srsp_word_i (srsp_wr_word),
      .srsp_grant_o(srsp_wr_grant),
      .mem_wr_i    (mem_wr),
      .mem_idx_i   (mem_wr_idx),
      .mem_word_i  (mem_wr_word),
      .mem_grant_o (mem_wr_grant),
      .starve_o    (starve),
      .rd_req_i    (buf_rd_req),
      .rd_idx_i    (buf_rd_idx),
      .rd_grant_o  (buf_rd_grant),
      .rd_data_o   (buf_rd_data)
  );

  // snoop and answer lanes
  chc_home_slice_send #(
      .SliceIndex(SliceIndex)
  ) u_send (
      .clk_i,
      .rst_ni,
      .masked_i        (dev_masked_i),
      .line_i          (txn_line),
      .snp_ready_i     (snp_ready),
      .snp_op_i        (snp_op),
      .snp_pick_o      (snp_pick),
      .snp_sent_o      (snp_sent),
      .snp_held_o      (snp_held),
      .snp_valid_o,
      .snp_o,
      .snp_grant_i,
      .rsp_ready_i     (rsp_ready),
      .rsp_go_i        (rsp_go),
      .rsp_head_i      (rsp_head),
      .rsp_with_data_i (rsp_with_data),
      .rsp_on_read_i   (rsp_on_read),
      .rsp_valid_o,
      .rsp_o,
      .rsp_with_data_o,
      .rsp_data_o,
      .rsp_grant_i,
      .go_err_sent_o   (go_err_sent),
      .rd_done_i       (rd_done),
      .rd_done_idx_i   (rd_done_idx),
      .rd_done_err_i   (rd_done_err),
      .rd_word_i       (mem_wr_word),
      .host_ready_i    (host_ready),
      .host_head_i     (host_head),
      .host_with_data_i(host_with_data),
      .host_rsp_valid_o,
      .host_rsp_o,
      .host_rsp_ready_i,
      .rsp_pick_o      (rsp_pick),
      .rsp_held_o      (rsp_held),
      .buf_rd_req_o    (buf_rd_req[AnswerReaders-1:0]),
      .buf_rd_idx_o    (buf_rd_idx[AnswerReaders-1:0]),
      .buf_rd_grant_i  (buf_rd_grant[AnswerReaders-1:0]),
      .buf_rd_data_i   (buf_rd_data)
  );

  // memory master
  chc_home_slice_mem #(
      .SliceIndex(SliceIndex)
  ) u_mem (
      .clk_i,
      .rst_ni,
      .enable_i      (init_done),
      .line_i        (txn_line),
      .rd_ready_i    (rd_ready),
      .rd_pick_o     (rd_pick),
      .rd_pick_idx_o (rd_pick_idx),
      .rd_done_o     (rd_done),
      .rd_done_idx_o (rd_done_idx),
      .rd_done_err_o (rd_done_err),
      .wr_ready_i    (wr_ready),
      .wr_pick_o     (wr_pick),
      .wr_pick_idx_o (wr_pick_idx),
      .aw_done_o     (aw_done),
      .aw_done_idx_o (aw_done_idx),
      .w_done_o      (w_done),
      .w_done_idx_o  (w_done_idx),
      .b_done_o      (b_done),
      .b_done_idx_o  (b_done_idx),
      .buf_rd_req_o  (buf_rd_req[ReaderWrite]),
      .buf_rd_idx_o  (buf_rd_idx[ReaderWrite]),
      .buf_rd_grant_i(buf_rd_grant[ReaderWrite]),
      .buf_rd_data_i (buf_rd_data),
      .buf_wr_o      (mem_wr),
      .buf_wr_idx_o  (mem_wr_idx),
      .buf_wr_word_o (mem_wr_word),
      .buf_wr_grant_i(mem_wr_grant),
      .rd_err_valid_o(rd_err_valid),
      .rd_err_o      (rd_err),
      .rd_err_take_i (rd_err_take),
      .wr_err_valid_o(wr_err_valid),
      .wr_err_o      (wr_err),
      .wr_err_take_i (wr_err_take),
      .mem_aw_valid_o,
      .mem_aw_ready_i,
      .mem_aw_o,
      .mem_w_valid_o,
      .mem_w_ready_i,
      .mem_w_o,
      .mem_b_valid_i,
      .mem_b_ready_o,
      .mem_b_i,
      .mem_ar_valid_o,
      .mem_ar_ready_i,
      .mem_ar_o,
      .mem_r_valid_i,
      .mem_r_ready_o,
      .mem_r_i
  );

  // snoop responses
  chc_home_slice_srsp #(
      .SliceIndex(SliceIndex)
  ) u_srsp (
      .clk_i,
      .rst_ni,
      .enable_i     (init_done),
      .masked_i     (dev_masked_i),
      .srsp_valid_i,
      .srsp_i,
      .srsp_ready_o,
      .snp_wait_i   (snp_wait),
      .owner_valid_i(owner_valid),
      .owner_i      (owner),
      .host_write_i (host_write),
      .done_o       (srsp_done),
      .rd_req_o     (buf_rd_req[ReaderMerge]),
      .rd_idx_o     (buf_rd_idx[ReaderMerge]),
      .rd_grant_i   (buf_rd_grant[ReaderMerge]),
      .rd_data_i    (buf_rd_data),
      .wr_o         (srsp_wr),
      .wr_idx_o     (srsp_wr_idx),
      .wr_word_o    (srsp_wr_word),
      .wr_grant_i   (srsp_wr_grant),
      .err_valid_o  (srsp_err_valid),
      .err_o        (srsp_err),
      .err_take_i   (srsp_err_take)
  );

  // one error per cycle, the decide stage's first because it cannot wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_err_valid_q <= 1'b0;
    end else begin
      held_err_valid_q <= s2_valid_q && decision.err_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && decision.err_held) begin
      held_err_q <= '{
          valid: 1'b1,
          cause: ErrReqHeld,
          dev: s2_q.dev,
          addr: {s2_q.line, LineOffsetWidth'(0)}
      };
    end
  end

  assign srsp_err_take = !held_err_valid_q && srsp_err_valid;
  assign rd_err_take   = !held_err_valid_q && !srsp_err_valid && rd_err_valid;
  assign wr_err_take   = !held_err_valid_q && !srsp_err_valid && !rd_err_valid && wr_err_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else if (held_err_valid_q) begin
      err_q <= held_err_q;
    end else if (srsp_err_take) begin
      err_q <= srsp_err;
    end else if (rd_err_take) begin
      err_q <= rd_err;
    end else if (wr_err_take) begin
      err_q <= wr_err;
    end else begin
      err_q <= '0;
    end
  end

  assign err_o = err_q;

  // events
  always_comb begin
    evt_d = s2_valid_q ? decision.evt : '0;
    evt_d.go_err = go_err_sent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
      walk_done_o <= 1'b0;
      walk_more_o <= 1'b0;
    end else begin
      evt_q <= evt_d;
      walk_done_o <= s2_valid_q && decision.walk_done;
      walk_more_o <= s2_valid_q && decision.walk_more;
    end
  end

  assign evt_o = evt_q;

  // checks
  logic s1_line_op;

  assign s1_line_op = s1_valid_q && (s1_q.src inside {OpIntake, OpWake, OpFix});

  for (genvar d = 0; d < Devices; d++) begin : g_check_dev
    `CHC_ASSERT(ReqStableUntilPop,
                req_valid_i[d] && !req_pop_o[d] |=> !req_valid_i[d] || $stable(req_i[d]))
    `CHC_ASSERT(ReqNoRegionMessage,
                req_valid_i[d] |->
                                    (req_i[d].msg.op inside {ReqRdShared, ReqRdOwn,
                                                             ReqCleanEvict, ReqDirtyEvict}))
    `CHC_ASSERT(ReqOfThisSlice,
                req_valid_i[d] |-> (32'(line_slice(req_i[d].msg.addr)) == SliceIndex))
    `CHC_ASSERT(PopOnValid, req_pop_o[d] |-> req_valid_i[d])
  end

  `CHC_ASSERT(HostStableUntilPop, host_valid_i && !host_pop_o |=> host_valid_i && $stable(host_i))
  `CHC_ASSERT(HostOfThisSlice, host_valid_i |-> (32'(line_slice(host_i.line)) == SliceIndex))
  `CHC_ASSERT(HostPopOnValid, host_pop_o |-> host_valid_i)
  `CHC_ASSERT(
      NothingBeforeInit,
      (req_pop_o != '0) || host_pop_o || walk_ready_o || (srsp_ready_o != '0) || mem_r_ready_o || mem_b_ready_o |-> init_done)
  `CHC_ASSERT(HoldOneCycle, hold |=> !hold)
  `CHC_ASSERT(OwnerInWindow, s1_line_op && (owner_i != OwnerHome) |-> line_in_window(owner_line_o,
                                                                                     hbm_base_i))
  `CHC_ASSERT(
      SameLineHeld,
      s1_line_op && s2_valid_q && (s2_q.line == s1_q.line) && (s2_q.src inside {OpIntake, OpWake}) |-> hold)
  `CHC_ASSERT(OneErrorSource, $onehot0({held_err_valid_q, srsp_err_take, rd_err_take, wr_err_take}))
  `CHC_ASSERT_KNOWN(PopKnown, {req_pop_o, host_pop_o})
  `CHC_ASSERT_KNOWN(OutputValidKnown, {rsp_valid_o, snp_valid_o, host_rsp_valid_o, walk_ready_o,
                                       walk_done_o, init_done_o, claim_live_o})
  `CHC_ASSERT_KNOWN(EventsKnown, {evt_o, err_o.valid})
  `CHC_COVER(SameSetHold, hold)

endmodule
