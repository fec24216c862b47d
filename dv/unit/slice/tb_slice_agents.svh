typedef struct {
  line_t line;
  bit dirty;
  data_t data;
  bit snooped;
} dev_evict_t;

typedef struct {
  srsp_msg_t msg;
  longint due;
  bit injected;
} dev_srsp_t;

// a device as the slice sees it: its cache of the slice's lines, its trackers and ordering
// table, and its side of the link
class slice_device;
  int index;
  line_state_e state[line_t];
  data_t data[line_t];
  line_t requests[int];
  dev_evict_t evictions[int];
  int evict_of[line_t];
  home_req_t intake[$];
  int unsigned gap;
  dev_srsp_t srsp_q[$];
  int unsigned srsp_stuck;
  int unsigned snp_credits;
  bit down;
  int unsigned snoops;

  function new(int index);
    this.index = index;
    reset(8);
  endfunction

  function void reset(int unsigned credits);
    state.delete();
    data.delete();
    requests.delete();
    evictions.delete();
    evict_of.delete();
    intake.delete();
    srsp_q.delete();
    gap = 0;
    srsp_stuck = 0;
    snp_credits = credits;
  endfunction

  function line_state_e state_of(line_t line);
    return state.exists(line) ? state[line] : StI;
  endfunction

  function bit busy(line_t line);
    if (evict_of.exists(line)) begin
      return 1'b1;
    end
    foreach (requests[tag]) begin
      if (requests[tag] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit holds(line_t line);
    return state_of(line) inside {StS, StE, StM};
  endfunction

  function int free_tag(bit eviction);
    for (int tag = 0; tag < 64; tag++) begin
      if (eviction ? !evictions.exists(tag) : !requests.exists(tag)) begin
        return tag;
      end
    end
    return -1;
  endfunction

  function int unsigned outstanding();
    return requests.num() + evictions.num();
  endfunction

  function int unsigned dirty_evicts_queued();
    int unsigned count = 0;
    foreach (intake[i]) begin
      if (intake[i].msg.op == ReqDirtyEvict) begin
        count++;
      end
    end
    return count;
  endfunction

  // a request for a line that the device does not hold, or an upgrade of an S line
  function home_req_t request(line_t line, bit rd_own, int tag);
    home_req_t message;
    message = '0;
    message.msg.op = rd_own ? ReqRdOwn : ReqRdShared;
    message.msg.addr = line;
    message.msg.tag = 6'(tag);
    requests[tag] = line;
    state[line] = StP;
    intake.push_back(message);
    return message;
  endfunction

  function home_req_t evict(line_t line, int tag);
    home_req_t message;
    bit dirty;
    dirty = state_of(line) == StM;
    message = '0;
    message.msg.op = dirty ? ReqDirtyEvict : ReqCleanEvict;
    message.msg.addr = line;
    message.msg.tag = 6'(tag);
    if (dirty) begin
      message.data = data[line];
    end
    evictions[tag] = '{line: line, dirty: dirty, data: dirty ? data[line] : '0, snooped: 1'b0};
    evict_of[line] = tag;
    state.delete(line);
    data.delete(line);
    intake.push_back(message);
    return message;
  endfunction

  // the snoop rules of the device, without the reject cases that the unit cannot reach
  function srsp_msg_t snoop(snp_msg_t msg);
    srsp_msg_t answer;
    line_t line;
    line = msg.addr;
    answer = '0;
    answer.tag = msg.tag;
    answer.op = SrspRspI;
    snoops++;
    if (evict_of.exists(line)) begin
      int tag;
      tag = evict_of[line];
      if (evictions[tag].dirty && !evictions[tag].snooped) begin
        answer.has_data = 1'b1;
        answer.data = evictions[tag].data;
        if (msg.op == SnpProbe) begin
          answer.op = SrspRspV;
        end else begin
          evictions[tag].snooped = 1'b1;
        end
      end
    end else begin
      case (state_of(line))
        StM: begin
          answer.has_data = 1'b1;
          answer.data = data[line];
          case (msg.op)
            SnpInv: begin
              state.delete(line);
              data.delete(line);
            end
            SnpData: begin
              answer.op = SrspRspS;
              state[line] = StS;
            end
            default: answer.op = SrspRspV;
          endcase
        end
        StE, StS: begin
          case (msg.op)
            SnpInv: begin
              state.delete(line);
              data.delete(line);
            end
            SnpData: begin
              answer.op = SrspRspS;
              state[line] = StS;
            end
            default: answer.op = SrspRspV;
          endcase
        end
        default: ;
      endcase
    end
    if (answer.has_data) begin
    end
    return answer;
  endfunction
endclass

typedef struct {
  int id;
  line_t line;
  data_t data;
  strb_t strb;
  longint due;
  axi_resp_e resp;
  slice_op op;
} mem_write_t;

typedef struct {
  int id;
  line_t line;
  data_t data;
  longint due;
  axi_resp_e resp;
  slice_op op;
} mem_read_t;

// AXI4 slave behind the memory port. A read takes the store as it is when its AR is accepted,
// and a write reaches the store only when its B is offered, so a read that passes a write
// returns the old line.
class slice_memory;
  data_t store[line_t];
  mem_ax_t aw_q[$];
  slice_op aw_ops[$];
  axi_w_t w_q[$];
  mem_write_t b_q[$];
  mem_read_t r_q[$];
  bit b_busy;
  mem_write_t b_cur;
  bit r_busy;
  mem_read_t r_cur;
  bit write_open[int];
  bit read_open[int];
  int unsigned open_writes[line_t];
  int unsigned b_stuck;
  int unsigned r_stuck;
  line_t hold_b_lines[$];

  function void reset();
    aw_q.delete();
    aw_ops.delete();
    w_q.delete();
    b_q.delete();
    r_q.delete();
    b_busy = 1'b0;
    r_busy = 1'b0;
    write_open.delete();
    read_open.delete();
    open_writes.delete();
    b_stuck = 0;
    r_stuck = 0;
    hold_b_lines.delete();
  endfunction

  function data_t read(line_t line);
    return store.exists(line) ? store[line] : tb_initial(line);
  endfunction

  function void write(line_t line, data_t data, strb_t strb);
    store[line] = tb_merge(read(line), data, strb);
  endfunction

  function bit held(line_t line);
    foreach (hold_b_lines[i]) begin
      if (hold_b_lines[i] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && r_q.size() == 0 &&
        !b_busy && !r_busy;
  endfunction
endclass
