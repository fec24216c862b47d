package chc_pkg;

  // geometry
  localparam int unsigned AddrWidth = 48;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankWidth = 2;
  localparam int unsigned Ways = 16;
  localparam int unsigned WayWidth = 4;
  localparam int unsigned SetsDefault = 256;

  // miss trackers and ordering table
  localparam int unsigned Trackers = 64;
  localparam int unsigned TrackerWidth = 6;
  localparam int unsigned Secondaries = 4;
  localparam int unsigned ListDepth = Secondaries + 1;
  localparam int unsigned ListCountWidth = 3;
  localparam int unsigned TableEntries = 64;
  localparam int unsigned TableWidth = 6;

  // cluster port
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiIds = 64;
  localparam int unsigned ReadSlots = 128;
  localparam int unsigned SlotWidth = 7;
  localparam int unsigned WriteBursts = 128;
  localparam int unsigned BurstWidth = 7;

  // hbm window and regions
  localparam int unsigned WindowBaseWidth = AddrWidth - 31;
  localparam int unsigned Regions = 1024;
  localparam int unsigned RegionWidth = 10;
  localparam int unsigned RegionLsb = 21;
  localparam int unsigned RegionAddrWidth = WindowBaseWidth + RegionWidth;

  // link
  localparam int unsigned SnoopTagWidth = 9;
  localparam int unsigned CreditWidth = 6;
  localparam int unsigned RspCreditsDefault = 8;
  localparam int unsigned FillCreditsDefault = 8;
  localparam int unsigned SnpCreditsDefault = 8;

  // apb
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [TrackerWidth-1:0] trk_idx_t;
  typedef logic [TableWidth-1:0] wbt_idx_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [WindowBaseWidth-1:0] window_base_t;
  typedef logic [RegionAddrWidth-1:0] region_addr_t;
  typedef logic [SnoopTagWidth-1:0] snp_tag_t;
  typedef logic [1:0] inst_id_t;

  // owner table entry: home, or instance {1, id}
  typedef logic [2:0] owner_t;
  localparam owner_t OwnerHome = 3'b000;

  function automatic owner_t owner_of_instance(inst_id_t id);
    return {1'b1, id};
  endfunction

  function automatic bank_t line_bank(line_t line);
    return line[BankWidth-1:0];
  endfunction

  function automatic region_t line_region(line_t line);
    return line[RegionLsb-LineOffsetWidth+:RegionWidth];
  endfunction

  function automatic logic line_in_window(line_t line, window_base_t base);
    return line[LineAddrWidth-1-:WindowBaseWidth] == base;
  endfunction

  // window base and region index together, bits [47:21] of the address
  function automatic region_addr_t line_region_addr(line_t line);
    return line[LineAddrWidth-1-:RegionAddrWidth];
  endfunction

  // ---------------------------------------------------------------------------
  // line states

  typedef enum logic [2:0] {
    StI = 3'd0,
    StS = 3'd1,
    StE = 3'd2,
    StM = 3'd3,
    StP = 3'd4
  } line_state_e;

  // ---------------------------------------------------------------------------
  // link messages

  typedef enum logic [2:0] {
    ReqRdShared      = 3'd0,
    ReqRdOwn         = 3'd1,
    ReqCleanEvict    = 3'd2,
    ReqDirtyEvict    = 3'd3,
    ReqRegionClaim   = 3'd4,
    ReqRegionRelease = 3'd5
  } req_op_e;

  typedef enum logic [2:0] {
    RspGo        = 3'd0,
    RspGoErr     = 3'd1,
    RspWbAck     = 3'd2,
    RspRegionAck = 3'd3
  } rsp_op_e;

  typedef enum logic [1:0] {
    SnpInv   = 2'd0,
    SnpData  = 2'd1,
    SnpProbe = 2'd2
  } snp_op_e;

  typedef enum logic [1:0] {
    SrspRspI = 2'd0,
    SrspRspS = 2'd1,
    SrspRspV = 2'd2
  } srsp_op_e;

  typedef enum logic {
    GrantS = 1'b0,
    GrantE = 1'b1
  } grant_e;

  // REQ: line requests and evictions carry a line address, region messages
  // carry the region index in the low bits of addr
  typedef struct packed {
    req_op_e op;
    line_t addr;
    logic [TrackerWidth-1:0] tag;
  } req_msg_t;

  // eviction data (device to home) and fill data (home to device)
  typedef struct packed {
    logic [TrackerWidth-1:0] tag;
    data_t data;
  } dat_msg_t;

  // grant is meaningful on GO, err on RegionAck
  typedef struct packed {
    rsp_op_e op;
    grant_e grant;
    logic err;
    logic [TrackerWidth-1:0] tag;
  } rsp_msg_t;

  typedef struct packed {
    snp_op_e op;
    line_t addr;
    snp_tag_t tag;
  } snp_msg_t;

  typedef struct packed {
    srsp_op_e op;
    logic has_data;
    snp_tag_t tag;
    data_t data;
  } srsp_msg_t;

  // ---------------------------------------------------------------------------
  // axi4 channels, shared by the cluster slave and the hbm master

  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  typedef struct packed {
    axi_id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    data_t data;
    axi_resp_e resp;
    logic last;
  } axi_r_t;

  // ---------------------------------------------------------------------------
  // cluster operations: port to bank input queue

  typedef struct packed {
    logic write;
    line_t line;
    logic local_line;
    logic [SlotWidth-1:0] idx;
    strb_t strb;
    data_t data;
  } cl_op_t;

  // one request of a tracker's list: read slot or write burst entry
  typedef struct packed {
    logic write;
    logic [SlotWidth-1:0] idx;
  } list_req_t;

  // response bus: bank and fill path to port
  typedef struct packed {
    logic write;
    logic [SlotWidth-1:0] idx;
    logic err;
    data_t data;
  } cl_rsp_t;

  // ---------------------------------------------------------------------------
  // bank to trackers, in the bank's decide stage

  typedef struct packed {
    logic valid;
    line_t line;
  } search_t;

  typedef struct packed {
    logic hit;
    trk_idx_t idx;
    logic rd_own;
    logic issued;
    logic go;
    logic data;
    grant_e grant;
    logic err;
    logic local_line;
    way_t way;
    logic [ListCountWidth-1:0] count;
    list_req_t [ListDepth-1:0] list;
    strb_t mask;
  } trk_match_t;

  typedef enum logic [2:0] {
    TrkNone       = 3'd0,
    TrkAlloc      = 3'd1,
    TrkAppend     = 3'd2,
    TrkFillRetire = 3'd3,
    TrkFillReown  = 3'd4
  } trk_cmd_e;

  // alloc uses the bank's spare; append and fill name the tracker
  typedef struct packed {
    trk_cmd_e cmd;
    trk_idx_t idx;
    line_t line;
    way_t way;
    logic rd_own;
    logic local_line;
    logic wait_valid;
    wbt_idx_t wait_idx;
    list_req_t req;
    strb_t strb;
  } trk_update_t;

  typedef struct packed {
    logic valid;
    trk_idx_t idx;
  } spare_t;

  // fill offer, trackers to bank S0
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
    line_t line;
    way_t way;
  } fill_offer_t;

  // fill buffer read, bank S3 request, data at S4
  typedef struct packed {
    logic valid;
    trk_idx_t idx;
  } fbuf_rd_t;

  // ---------------------------------------------------------------------------
  // bank to ordering table

  typedef enum logic [1:0] {
    EvictDirty = 2'd0,
    EvictClean = 2'd1,
    EvictHbm   = 2'd2
  } evict_kind_e;

  typedef struct packed {
    logic hit;
    wbt_idx_t idx;
    evict_kind_e kind;
    logic data_in;
    logic snooped;
  } wbt_match_t;

  // allocation in S2 (uses the bank's spare) and snoop marking
  typedef struct packed {
    logic alloc;
    wbt_idx_t idx;
    line_t line;
    evict_kind_e kind;
    logic mark_snooped;
    wbt_idx_t snoop_idx;
  } wbt_update_t;

  // victim data from S4 into the bank's victim register
  typedef struct packed {
    logic valid;
    wbt_idx_t idx;
    data_t data;
  } victim_t;

  // ---------------------------------------------------------------------------
  // snoop engine to bank and back

  typedef logic [2:0] snp_qidx_t;

  typedef struct packed {
    logic valid;
    snp_op_e op;
    line_t line;
    snp_qidx_t qidx;
  } snp_op_t;

  typedef struct packed {
    logic valid;
    snp_qidx_t qidx;
    logic reject;
    srsp_op_e op;
    logic has_data;
    logic from_table;
    wbt_idx_t table_idx;
    data_t data;
  } snp_result_t;

  // ---------------------------------------------------------------------------
  // flush step: flip sequencer to bank

  typedef struct packed {
    logic valid;
    logic [7:0] set;
    region_addr_t region;
  } flush_op_t;

  typedef struct packed {
    logic valid;
    logic evicted;
    logic dirty;
    logic more;
  } flush_result_t;

  // ---------------------------------------------------------------------------
  // hbm master requests

  typedef struct packed {
    trk_idx_t id;
    line_t line;
  } hbm_rd_req_t;

  typedef struct packed {
    trk_idx_t id;
    data_t data;
    logic err;
  } hbm_rd_rsp_t;

  typedef struct packed {
    wbt_idx_t id;
    line_t line;
    data_t data;
  } hbm_wr_req_t;

  typedef struct packed {
    wbt_idx_t id;
    logic err;
  } hbm_wr_rsp_t;

  // ---------------------------------------------------------------------------
  // observation of tag writes, for checkers only

  typedef struct packed {
    logic valid;
    line_t line;
    way_t way;
    line_state_e state;
    logic local_line;
  } tag_obs_t;

  // protocol error events
  typedef struct packed {
    logic unexpected_go;
    logic unexpected_data;
    logic unexpected_wback;
    logic unexpected_rack;
    logic reserved_op;
  } proto_err_t;

endpackage
