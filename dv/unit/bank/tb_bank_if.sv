interface tb_bank_if
  import chc_pkg::*;
(
    input logic clk
);

  logic                rst_n;
  logic                init_done;

  logic                op_valid;
  cl_op_t              op;
  logic                op_rd_ready;
  logic                op_wr_ready;

  logic                rsp_valid;
  cl_rsp_t             rsp;
  logic                rsp_ready;

  snp_op_t             snp;
  logic                snp_take;
  snp_result_t         snp_result;

  flush_op_t           flush;
  logic                flush_take;
  flush_result_t       flush_result;

  tag_obs_t            tag_obs;

  // seen between the bank and the stand-ins
  fill_offer_t         fill;
  logic                fill_take;
  fbuf_rd_t            fbuf_rd;
  search_t             trk_search;
  trk_match_t          trk_match;
  trk_update_t         trk_update;
  search_t             wbt_search;
  wbt_match_t          wbt_match;
  wbt_update_t         wbt_update;
  victim_t             victim;

  // inside the bank, so that a test can show that it built its window
  logic                fill_behind_s1;
  logic                join_at_fill;
  logic          [3:0] rsp_reserved;
  logic          [7:0] wpark_count;
  logic          [7:0] park_count;
  logic                s2_taken;
  line_t               s2_line;
  list_req_t           s2_req;

  // S0 requests, turns and picks
  logic                snp_req;
  logic                fill_req;
  logic                wpark_req;
  logic                park_req;
  logic                park_head_spare;
  logic                prefer_park;
  logic                prefer_new;
  logic                new_can;
  logic                pick_wpark;
  logic                pick_park;
  logic                pick_new;
  logic                advance;

  // same-line order of the write park
  logic                leave_meets_rotation;
  logic                leave_meets_kept_head;
  logic                leave_meets_probe;
  logic                push_meets_probe;
  logic                write_behind;

endinterface
