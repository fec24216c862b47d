package chc_home_pkg;

  import chc_pkg::*;

  // geometry
  localparam int unsigned Devices = 4;
  localparam int unsigned DevWidth = 2;
  localparam int unsigned Slices = 4;
  localparam int unsigned SliceWidth = 2;

  // snoop filter
  localparam int unsigned SfSetsDefault = 2048;
  localparam int unsigned SfSetsLayout = 64;
  localparam int unsigned SfSetWidthMax = 11;
  localparam int unsigned SfWays = 16;
  localparam int unsigned SfWayWidth = 4;
  localparam int unsigned SfLruBits = SfWays - 1;

  // transaction table, the last entry kept for back-invalidations
  localparam int unsigned Txns = 128;
  localparam int unsigned TxnWidth = 7;
  localparam int unsigned TxnReserved = Txns - 1;
  localparam int unsigned MemIdWidth = TxnWidth;

  // credits advertised to each device
  localparam int unsigned ReqCredits = 16;
  localparam int unsigned EdatCredits = 8;
  localparam int unsigned SrspCredits = 8;

  // host port
  localparam int unsigned HostReads = 32;
  localparam int unsigned HostWrites = 32;
  localparam int unsigned HostIdxWidth = 5;

  // region unit
  localparam int unsigned RegionQueueDepth = 4;

  // responses toward a device come from the slices and the region unit, in that order
  localparam int unsigned RspSources = Slices + 1;
  localparam int unsigned RspSourceRegion = Slices;

  // error reporters: links, slices, region unit, in that order
  localparam int unsigned ErrSources = Devices + Slices + 1;

  typedef logic [DevWidth-1:0] dev_t;
  typedef logic [SliceWidth-1:0] slice_t;
  typedef logic [TxnWidth-1:0] txn_idx_t;
  typedef logic [MemIdWidth-1:0] mem_id_t;
  typedef logic [HostIdxWidth-1:0] host_idx_t;
  typedef logic [SfSetWidthMax-1:0] sf_set_t;
  typedef logic [SfWayWidth-1:0] sf_way_t;

  // ---------------------------------------------------------------------------
  // published filter index: with 2**k sets, set = line[k+1:2] ^ line[2k+1:k+2] and the tag is
  // line[41:k+2], where line is the 42-bit line address and line[1:0] is the slice

  function automatic slice_t line_slice(line_t line);
    return line[SliceWidth-1:0];
  endfunction

  function automatic sf_set_t sf_set_of(line_t line, int unsigned set_bits);
    sf_set_t set;
    for (int unsigned i = 0; i < SfSetWidthMax; i++) begin
      if (i < set_bits) begin
        set[i] = line[SliceWidth+i] ^ line[SliceWidth+set_bits+i];
      end else begin
        set[i] = 1'b0;
      end
    end
    return set;
  endfunction

  // snoop tag: slice and transaction index
  function automatic snp_tag_t snp_tag_of(slice_t slice, txn_idx_t txn);
    return {slice, txn};
  endfunction

  function automatic slice_t snp_tag_slice(snp_tag_t tag);
    return tag[SnoopTagWidth-1-:SliceWidth];
  endfunction

  function automatic txn_idx_t snp_tag_txn(snp_tag_t tag);
    return tag[TxnWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // memory master channels, the transaction index as id

  typedef struct packed {
    mem_id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } mem_ax_t;

  typedef struct packed {
    mem_id_t id;
    axi_resp_e resp;
  } mem_b_t;

  typedef struct packed {
    mem_id_t id;
    data_t data;
    axi_resp_e resp;
    logic last;
  } mem_r_t;

  // ---------------------------------------------------------------------------
  // link to slice: a request at the head of its intake buffer, with the eviction data of a
  // DirtyEvict. The head stays until the slice pops it, which frees the buffer and returns
  // the credit.

  typedef struct packed {
    req_msg_t msg;
    data_t data;
  } home_req_t;

  // slice to link: a response, with its FDAT beat in the same cycle when with_data is set
  typedef struct packed {
    dev_t dev;
    rsp_msg_t msg;
    logic with_data;
  } home_rsp_t;

  // slice to links: one snoop, sent to every device of mask
  typedef struct packed {
    logic [Devices-1:0] mask;
    snp_msg_t msg;
  } home_snp_t;

  // ---------------------------------------------------------------------------
  // host port to slice and back

  typedef struct packed {
    logic write;
    line_t line;
    host_idx_t idx;
    strb_t strb;
    data_t data;
  } host_op_t;

  typedef struct packed {
    logic write;
    host_idx_t idx;
    logic err;
    data_t data;
  } host_rsp_t;

  // ---------------------------------------------------------------------------
  // walks of the region unit through the slice pipeline

  typedef enum logic {
    WalkClaim  = 1'b0,
    WalkDevice = 1'b1
  } walk_kind_e;

  // a claim step recalls one line of region from the set; a device step clears the
  // presence and exclusive bits of devices in every way of the set
  typedef struct packed {
    walk_kind_e kind;
    sf_set_t set;
    region_addr_t region;
    logic [Devices-1:0] devices;
  } walk_step_t;

  // ---------------------------------------------------------------------------
  // events and errors

  // one pulse per event and cycle; the registers count the first four, the rest are
  // observation points of the testbench. go_err counts the GO_ERR answers granted in the cycle,
  // at most one per device lane.
  localparam int unsigned GoErrWidth = $clog2(Devices + 1);

  typedef struct packed {
    logic back_inval;
    logic recall;
    logic stale;
    logic [GoErrWidth-1:0] go_err;
    logic back_inval_evict;
    logic chained;
    logic host_probe;
    logic host_inval;
    logic set_locked;
    logic table_full;
  } slice_evt_t;

  typedef enum logic [3:0] {
    ErrReservedOp    = 4'd0,
    ErrEdatOrphan    = 4'd1,
    ErrEvictNoData   = 4'd2,
    ErrSrspUnexpected = 4'd3,
    ErrReqHeld       = 4'd4,
    ErrMemRead       = 4'd5,
    ErrMemWrite      = 4'd6,
    ErrRegionRefused = 4'd7,
    ErrCreditOverflow = 4'd8
  } home_err_e;

  typedef struct packed {
    logic valid;
    home_err_e cause;
    dev_t dev;
    addr_t addr;
  } home_err_t;

  // ---------------------------------------------------------------------------
  // registers

  typedef logic [ApbAddrWidth-1:0] apb_addr_t;

  localparam apb_addr_t HomeAddrId = 12'h000;
  localparam apb_addr_t HomeAddrVersion = 12'h004;
  localparam apb_addr_t HomeAddrConfig = 12'h008;
  localparam apb_addr_t HomeAddrLinkState = 12'h010;
  localparam apb_addr_t HomeAddrCntBackInval = 12'h020;
  localparam apb_addr_t HomeAddrCntRecall = 12'h024;
  localparam apb_addr_t HomeAddrCntStale = 12'h028;
  localparam apb_addr_t HomeAddrCntGoErr = 12'h02c;
  localparam apb_addr_t HomeAddrErrStatus = 12'h030;
  localparam apb_addr_t HomeAddrErrFirst = 12'h034;
  localparam apb_addr_t HomeAddrErrAddrLo = 12'h038;
  localparam apb_addr_t HomeAddrErrAddrHi = 12'h03c;
  localparam apb_addr_t HomeAddrIrqStatus = 12'h040;
  localparam apb_addr_t HomeAddrIrqEnable = 12'h044;
  localparam apb_addr_t HomeAddrOwnerBase = 12'h200;

  localparam logic [31:0] HomeIdValue = 32'h4348_484d;
  localparam logic [31:0] HomeVersionValue = 32'h0001_0100;

  localparam int unsigned OwnersPerWord = 8;
  localparam int unsigned OwnerWords = Regions / OwnersPerWord;
  localparam int unsigned OwnerWordWidth = 7;

  // error status bits
  localparam int unsigned HomeErrProtocolLsb = 0;
  localparam int unsigned HomeErrMemRead = 4;
  localparam int unsigned HomeErrMemWrite = 5;
  localparam int unsigned HomeErrRegion = 6;
  localparam int unsigned HomeErrBits = 7;

  // interrupt status bits
  localparam int unsigned HomeIrqError = 0;
  localparam int unsigned HomeIrqWalkDone = 1;
  localparam int unsigned HomeIrqBits = 2;

endpackage
