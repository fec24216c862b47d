package chc_home_slice_pkg;

  import chc_pkg::*;
  import chc_home_pkg::*;

  // intakes, one per device and then the host port
  localparam int unsigned Intakes = Devices + 1;
  localparam int unsigned IntakeHost = Devices;
  localparam int unsigned IntakeWidth = 3;

  // data buffer, two banks by the parity of the transaction index
  localparam int unsigned BufBanks = 2;
  localparam int unsigned BufDepth = Txns / BufBanks;

  // readers of the data buffer: the answer lanes of the devices and the host, then the memory
  // writer and the host write merge
  localparam int unsigned AnswerReaders = Devices + 1;
  localparam int unsigned Readers = AnswerReaders + 2;
  localparam int unsigned ReaderHost = Devices;
  localparam int unsigned ReaderWrite = AnswerReaders;
  localparam int unsigned ReaderMerge = AnswerReaders + 1;

  // a lower class wins once after the higher class has gone ahead of it this many times: WbAck
  // behind GO in an answer lane, memory write data behind answer data at a buffer read port
  localparam int unsigned PrecedenceMax = 4;
  localparam int unsigned PrecedenceWidth = 3;

  // groups of the transaction pickers
  localparam int unsigned PickGroups = 8;

  // a waiting walk step wins S0 after this many cycles
  localparam int unsigned WalkWaitMax = 7;
  localparam int unsigned WalkWaitWidth = 3;

  // transactions ended per cycle
  localparam int unsigned Ends = 2;

  localparam int unsigned LineHiWidth = LineAddrWidth - SliceWidth;

  // memory requests
  localparam logic [2:0] MemSizeLine = 3'd6;
  localparam logic [3:0] MemCacheNormal = 4'b0011;

  typedef logic [Devices-1:0] dev_mask_t;
  typedef logic [Txns-1:0] txn_vec_t;
  typedef logic [SfWays-1:0] way_mask_t;
  typedef logic [LineHiWidth-1:0] line_hi_t;
  typedef logic [IntakeWidth-1:0] intake_t;
  typedef logic [TrackerWidth-1:0] req_tag_t;

  // a data buffer word, with the host strobes above the line
  typedef struct packed {
    strb_t strb;
    data_t data;
  } buf_word_t;

  typedef enum logic [2:0] {
    TxnRdShared   = 3'd0,
    TxnRdOwn      = 3'd1,
    TxnCleanEvict = 3'd2,
    TxnDirtyEvict = 3'd3,
    TxnHostRead   = 3'd4,
    TxnHostWrite  = 3'd5,
    TxnBackInval  = 3'd6,
    TxnRecall     = 3'd7
  } txn_kind_e;

  // when the answer of a transaction may leave
  typedef enum logic [1:0] {
    RspNone    = 2'd0,
    RspAtOnce  = 2'd1,
    RspOnData  = 2'd2,
    RspOnWrite = 2'd3
  } rsp_when_e;

  typedef enum logic [2:0] {
    OpIntake = 3'd0,
    OpWake   = 3'd1,
    OpFix    = 3'd2,
    OpClaim  = 3'd3,
    OpDevice = 3'd4,
    OpInit   = 3'd5
  } op_src_e;

  // an operation in S0 to S2. Walk and init steps carry only their set, and devices names the
  // devices that a fix or a device step clears.
  typedef struct packed {
    op_src_e src;
    intake_t intake;
    txn_kind_e kind;
    line_t line;
    sf_set_t set;
    dev_t dev;
    req_tag_t tag;
    txn_idx_t txn;
    logic discard;
    dev_mask_t devices;
    region_addr_t region;
  } op_t;

  // transaction search in S1
  typedef struct packed {
    logic valid;
    txn_idx_t idx;
    logic back_inval;
  } pred_t;

  // filter lookup for the decide stage. Presence here is that of unmasked devices.
  typedef struct packed {
    logic hit;
    sf_way_t hit_way;
    dev_mask_t hit_pres;
    logic hit_excl;
    logic free_valid;
    sf_way_t free_way;
    logic victim_valid;
    sf_way_t victim_way;
    line_t victim_line;
    dev_mask_t victim_pres;
    logic victim_excl;
    logic claim_valid;
    sf_way_t claim_way;
    line_t claim_line;
    dev_mask_t claim_pres;
    logic claim_excl;
    logic claim_more;
  } sf_lookup_t;

  typedef enum logic [1:0] {
    RowKeep  = 2'd0,
    RowWay   = 2'd1,
    RowClear = 2'd2,
    RowInit  = 2'd3
  } row_cmd_e;

  // filter row write of the decide stage
  typedef struct packed {
    row_cmd_e cmd;
    sf_way_t way;
    line_t line;
    dev_mask_t pres;
    logic excl;
    logic touch;
    dev_mask_t devices;
  } row_write_t;

  // a transaction as the decide stage leaves it
  typedef struct packed {
    txn_kind_e kind;
    dev_t dev;
    req_tag_t tag;
    line_hi_t line;
    logic waiting;
    logic refuse;
    logic way_set;
    sf_way_t way;
    logic way_lock;
    snp_op_e snp_op;
    dev_mask_t snp_send;
    logic owner_valid;
    dev_t owner;
    logic fix_on_rspi;
    logic rd_now;
    logic rd_late;
    logic wr_need;
    rsp_when_e rsp_when;
    rsp_op_e rsp_op;
    grant_e grant;
    logic rsp_err;
  } txn_init_t;

  typedef struct packed {
    logic leave;
    logic pop;
    logic retry;
    logic alloc;
    logic update;
    logic chain;
    txn_init_t init;
    logic victim_alloc;
    txn_idx_t victim_idx;
    txn_init_t victim;
    logic use_first;
    logic use_second;
    logic buf_write;
    logic fix_done;
    row_write_t row;
    logic walk_done;
    logic walk_more;
    logic err_held;
    slice_evt_t evt;
  } decision_t;

  // snoop response as the transaction table takes it
  typedef struct packed {
    logic valid;
    txn_idx_t idx;
    dev_t dev;
    logic rspi;
    logic data;
  } srsp_done_t;

  // payloads of the senders
  typedef struct packed {
    logic write;
    host_idx_t idx;
    logic err;
  } host_head_t;

  function automatic line_t line_of(line_hi_t line_hi, slice_t slice);
    return {line_hi, slice};
  endfunction

  function automatic line_hi_t line_hi_of(line_t line);
    return line_hi_t'(line >> SliceWidth);
  endfunction

endpackage
