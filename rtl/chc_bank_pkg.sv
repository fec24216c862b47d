package chc_bank_pkg;

  import chc_pkg::*;

  localparam int unsigned InputDepth = 4;
  localparam int unsigned RspQueueDepth = 8;
  localparam int unsigned PlruWidth = Ways - 1;

  // every read in a bank holds one of the port's read slots and every write one of its write
  // burst entries, so neither park overflows
  localparam int unsigned ParkDepth = ReadSlots;
  localparam int unsigned ParkPlaceWidth = $clog2(ParkDepth);
  localparam int unsigned ParkCountWidth = $clog2(ParkDepth + 1);
  localparam int unsigned ParkLineWidth = LineAddrWidth - BankWidth;

  // parked operations of one kind that wait for trackers before new ones of that kind wait at
  // the bank's input
  localparam int unsigned TrackerWaitLimit = 4;

  typedef logic [PlruWidth-1:0] plru_t;
  typedef logic [ParkPlaceWidth-1:0] park_place_t;
  typedef logic [ParkCountWidth-1:0] park_count_t;
  typedef logic [ParkLineWidth-1:0] park_line_t;

  typedef enum logic [2:0] {
    OpCluster = 3'd0,
    OpFill    = 3'd1,
    OpSnoop   = 3'd2,
    OpFlush   = 3'd3,
    OpInit    = 3'd4
  } op_kind_e;

  // cluster operation without its payload
  typedef struct packed {
    logic  write;
    line_t line;
    logic  local_line;
    slot_t idx;
  } cl_ctl_t;

  // read operation, which carries no payload
  typedef struct packed {
    line_t line;
    logic  local_line;
    slot_t idx;
  } cl_read_t;

  // write operation with its payload
  typedef struct packed {
    line_t line;
    logic  local_line;
    slot_t idx;
    strb_t strb;
    data_t data;
  } park_write_t;

  // the reason an operation rejected in S2 waits (a tracker, a table entry or a fill), one bit
  // at most
  typedef struct packed {
    logic tracker;
    logic table_entry;
    logic fill;
  } park_wait_t;

  // flush and init steps carry their set in the set bits of line
  typedef struct packed {
    op_kind_e kind;
    logic from_write_park;
    logic write;
    line_t line;
    logic local_line;
    slot_t idx;
    trk_idx_t fill_idx;
    way_t fill_way;
    snp_op_e snp_op;
    snp_qidx_t snp_qidx;
    region_addr_t region;
  } op_ctl_t;

  // on a flush step the victim fields name the way to flush
  typedef struct packed {
    logic hit;
    way_t hit_way;
    line_state_e hit_state;
    logic hit_local;
    logic victim_valid;
    way_t victim_way;
    line_state_e victim_state;
    logic victim_local;
    line_t victim_line;
    logic flush_more;
  } lookup_t;

  typedef struct packed {
    logic valid;
    logic init;
    way_t way;
    line_t line;
    line_state_e state;
    logic local_line;
  } tag_write_t;

  // work left for S3 and S4
  typedef struct packed {
    line_t line;
    way_t way;
    logic data_write;
    strb_t merge_strb;
    logic fill;
    trk_idx_t fill_idx;
    logic rsp;
    logic rsp_err;
    logic [ListCountWidth-1:0] rsp_count;
    list_req_t [ListDepth-1:0] rsp_list;
    logic victim;
    wbt_idx_t victim_idx;
    logic snoop;
    snp_qidx_t snp_qidx;
    logic snp_reject;
    srsp_op_e snp_op;
    logic snp_has_data;
    logic snp_from_table;
    wbt_idx_t snp_table_idx;
    logic flush;
    logic flush_evicted;
    logic flush_dirty;
    logic flush_more;
  } late_t;

  typedef struct packed {
    logic reject;
    logic wait_tracker;
    logic wait_table;
    logic wait_fill;
    logic release_rsp;
    logic plru_touch;
    logic data_read;
    tag_write_t tag_write;
    logic late_valid;
    late_t late;
  } decision_t;

endpackage
