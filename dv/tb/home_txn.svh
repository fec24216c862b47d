localparam int Devices = 4;
localparam int HostAgent = 4;
localparam int Agents = 5;
localparam int NoOwner = -1;

typedef enum int {
  TxRdShared,
  TxRdOwn,
  TxCleanEvict,
  TxDirtyEvict,
  TxHostRead,
  TxHostWrite,
  TxHostEvict,
  TxRecall
} home_txn_kind_e;

typedef struct {
  int owner;
  logic [Agents-1:0] sharers;
} dir_entry_t;

class chc_region_op;
  int dev;
  region_t region;
  int pending;
  bit dropped;
endclass

class chc_home_txn;
  home_txn_kind_e kind;
  int agent;
  line_t line;
  logic [TrackerWidth-1:0] tag;
  data_t data;
  strb_t strb;
  bit probe;
  int pending;
  bit aborted;
  bit refused;
  bit finished;
  data_t result;
  longint t_start;
  longint t_end;
  chc_region_op region_op;

  function new(home_txn_kind_e kind, int agent, line_t line);
    this.kind  = kind;
    this.agent = agent;
    this.line  = line;
  endfunction

  function bit from_device(int dev);
    return agent == dev && kind inside {TxRdShared, TxRdOwn, TxCleanEvict, TxDirtyEvict};
  endfunction

  function string describe();
    return $sformatf("%s agent %0d line %h", kind.name(), agent, line);
  endfunction
endclass

class chc_home_snoop;
  int dev;
  snp_op_e op;
  snp_tag_t tag;
  line_t line;
  chc_home_txn txn;
  longint t_sent;

  // the answer to a snoop that a test sent, which has no transaction
  bit answered;
  srsp_op_e answer;
  bit has_data;
  data_t data;
endclass

// a GO, GO_ERR or WbAck that the home holds back for a test
class chc_home_held;
  line_t line;
  rsp_msg_t msg;
  dat_msg_t fill;
  bit has_fill;
  bit go_sent;
  longint go_due;
endclass

// a message taken from a device, waiting out the inbound latency
typedef struct {
  longint due;
  bit is_req;
  req_msg_t req;
  bit has_edat;
  dat_msg_t edat;
  srsp_msg_t srsp;
} home_in_t;

typedef struct {
  longint   due;
  longint   seq;
  rsp_msg_t msg;
  bit       stray;
} home_out_rsp_t;

typedef struct {
  longint   due;
  dat_msg_t msg;
} home_out_dat_t;

typedef struct {
  longint   due;
  longint   after_seq;
  snp_msg_t msg;
} home_out_snp_t;
