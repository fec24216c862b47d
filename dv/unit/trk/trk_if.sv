interface trk_if
  import chc_pkg::*;
(
    input logic clk_i
);

  logic rst_ni;

  // bank side
  search_t [Banks-1:0] trk_search;
  trk_match_t [Banks-1:0] trk_match;
  spare_t [Banks-1:0] trk_spare;
  trk_update_t [Banks-1:0] trk_update;
  fill_offer_t [Banks-1:0] fill_offer;
  logic [Banks-1:0] fill_take;
  fbuf_rd_t [Banks-1:0] fbuf_rd;
  data_t fbuf_rdata;
  search_t [Banks-1:0] wbt_search;
  wbt_match_t [Banks-1:0] wbt_match;
  spare_t [Banks-1:0] wbt_spare;
  wbt_update_t [Banks-1:0] wbt_update;
  victim_t [Banks-1:0] victim;
  logic [Banks-1:0] victim_busy;
  logic [TableEntries-1:0] wbt_retire;

  // snoop engine side
  logic snp_rd_valid;
  wbt_idx_t snp_rd_idx;
  data_t snp_rd_data;

  // link side
  logic trk_req_valid;
  req_msg_t trk_req;
  logic trk_req_ready;
  logic rsp_valid;
  rsp_msg_t rsp;
  logic fdat_valid;
  dat_msg_t fdat;
  logic wbt_req_valid;
  req_msg_t wbt_req;
  dat_msg_t wbt_edat;
  logic wbt_req_ready;
  logic wback_valid;
  wbt_idx_t wback_idx;

  // hbm side
  logic hbm_rd_valid;
  hbm_rd_req_t hbm_rd;
  logic hbm_rd_ready;
  logic hbm_rdata_valid;
  hbm_rd_rsp_t hbm_rdata;
  logic hbm_rdata_ready;
  logic hbm_wr_valid;
  hbm_wr_req_t hbm_wr;
  logic hbm_wr_ready;
  logic hbm_wr_done_valid;
  hbm_wr_rsp_t hbm_wr_done;

  // flip drain and status
  region_addr_t blk_region;
  logic trk_blk_busy;
  logic wbt_blk_busy;
  logic err_go;
  logic err_data;
  logic err_wback;
  logic [TrackerWidth:0] trk_busy_count;
  logic [TableWidth:0] wbt_busy_count;

endinterface
