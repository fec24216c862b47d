typedef enum int {
  OpRdShared,
  OpRdOwn,
  OpCleanEvict,
  OpDirtyEvict,
  OpHostRead,
  OpHostWrite,
  OpBackInval,
  OpRecall
} op_kind_e;

typedef enum int {
  AnsNone,
  AnsGo,
  AnsGoErr,
  AnsWbAck,
  AnsHostRead,
  AnsHostWrite,
  AnsHostErr
} answer_e;

typedef enum int {
  WriteNone,
  WriteEvict,
  WriteOwner,
  WriteHost
} write_plan_e;

// what a decide stage may have seen: the owner of the line and the masked devices
typedef struct packed {
  logic home_owned;
  logic [Devices-1:0] masked;
} context_t;

// first port activity of a transaction, used to pin down its decision
typedef enum int {
  SeenSnoop,
  SeenRead,
  SeenWrite,
  SeenAnswer
} seen_e;

function automatic string kind_name(op_kind_e kind);
  case (kind)
    OpRdShared: return "RdShared";
    OpRdOwn: return "RdOwn";
    OpCleanEvict: return "CleanEvict";
    OpDirtyEvict: return "DirtyEvict";
    OpHostRead: return "host read";
    OpHostWrite: return "host write";
    OpBackInval: return "back-invalidation";
    default: return "recall";
  endcase
endfunction

// one request, host access, back-invalidation or recall, from its pop to its end
class slice_op;
  int unsigned serial;
  op_kind_e kind;
  int dev;
  int unsigned tag;
  int unsigned host_idx;
  line_t line;
  data_t data;
  strb_t strb;
  longint pop_cycle;
  bit chained;
  bit behind_known;
  longint ahead_end;
  bit takes_way;
  bit overtook;
  bit bypass;
  bit direct;
  int unsigned set_before;
  int unsigned unmatched_before;

  // decision
  bit planned;
  bit committed;
  longint plan_cycle;
  longint commit_cycle;
  logic [Devices-1:0] snap_presence;
  bit snap_excl;
  context_t ctx;
  bit refused;
  bit stale;
  bit held_err;
  bit discard;
  answer_e answer;
  grant_e grant;
  bit snoop_planned;
  snp_op_e snoop_op;
  logic [Devices-1:0] snoop_mask;
  int owner;
  bit memory_source;
  write_plan_e write_plan;

  // progress
  int txn;
  bit snoop_seen;
  logic [Devices-1:0] snoop_left;
  logic [Devices-1:0] srsp_wait;
  bit snoop_data_valid;
  data_t snoop_data;
  bit ar_seen;
  bit r_seen;
  bit r_err;
  data_t r_expect;
  data_t r_data;
  bit aw_seen;
  bit w_seen;
  bit b_seen;
  bit answered;
  bit done;

  function new(int unsigned serial, op_kind_e kind, line_t line);
    this.serial = serial;
    this.kind = kind;
    this.line = line;
    dev = -1;
    txn = -1;
    snap_presence = '0;
    snoop_left = '0;
    srsp_wait = '0;
    ctx = '0;
    clear_plan();
  endfunction

  function void clear_plan();
    planned = 1'b0;
    refused = 1'b0;
    stale = 1'b0;
    held_err = 1'b0;
    discard = 1'b0;
    answer = AnsNone;
    grant = GrantS;
    snoop_planned = 1'b0;
    snoop_mask = '0;
    owner = -1;
    memory_source = 1'b0;
    write_plan = WriteNone;
  endfunction

  function bit is_device();
    return kind inside {OpRdShared, OpRdOwn, OpCleanEvict, OpDirtyEvict};
  endfunction

  function bit is_host();
    return kind inside {OpHostRead, OpHostWrite};
  endfunction

  function bit is_internal();
    return kind inside {OpBackInval, OpRecall};
  endfunction

  function bit is_read();
    return kind inside {OpRdShared, OpRdOwn};
  endfunction

  function bit is_evict();
    return kind inside {OpCleanEvict, OpDirtyEvict};
  endfunction

  // the data that a GO or a host read return must carry
  function data_t source_data();
    if (snoop_data_valid) begin
      return snoop_data;
    end
    return r_data;
  endfunction

  function bit write_due();
    case (write_plan)
      WriteEvict, WriteHost: return !discard || aw_seen;
      WriteOwner: return snoop_data_valid;
      default: return 1'b0;
    endcase
  endfunction

  function bit read_due();
    return memory_source && !snoop_data_valid && !refused;
  endfunction

  function bit answer_due();
    return (answer != AnsNone) && !(discard && is_device());
  endfunction

  function string describe();
    string who;
    if (is_device()) begin
      who = $sformatf(" from device %0d tag %0d", dev, tag);
    end else if (is_host()) begin
      who = $sformatf(" idx %0d", host_idx);
    end
    return $sformatf("%s%s line %h (#%0d)", kind_name(kind), who, line, serial);
  endfunction
endclass

// filter entry and memory of one line, and its transactions in decide order
class slice_line;
  line_t line;
  int unsigned set;
  logic [Devices-1:0] presence;
  bit excl;
  data_t value;
  data_t stored;
  slice_op queue[$];
  longint last_end;
  int unsigned writes_open;

  function new(line_t line, int unsigned set);
    this.line = line;
    this.set = set;
    presence = '0;
    value = tb_initial(line);
    stored = value;
    last_end = -100;
  endfunction

  function bit held();
    return presence != '0;
  endfunction

  function bit locked();
    return queue.size() != 0;
  endfunction
endclass
