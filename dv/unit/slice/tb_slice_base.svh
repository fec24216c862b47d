// xorshift generator, so that both simulators draw the same sequence
class slice_rng;
  longint unsigned state;

  function new(int unsigned seed);
    state = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    if (state == 0) begin
      state = 1;
    end
    repeat (6) void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[31:0] ^ state[63:32];
  endfunction

  function int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : next() % limit;
  endfunction

  function int unsigned between(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function data_t data();
    data_t value;
    for (int i = 0; i < DataWidth / 32; i++) begin
      value[32*i+:32] = next();
    end
    return value;
  endfunction

  // never empty, often whole
  function strb_t strb();
    strb_t value;
    value = {next(), next()};
    if (chance(25)) begin
      value = '1;
    end
    if (value == '0) begin
      value[0] = 1'b1;
    end
    return value;
  endfunction
endclass

function automatic int unsigned tb_log2(int unsigned value);
  int unsigned bits = 0;
  while ((1 << bits) < value) begin
    bits++;
  end
  return bits;
endfunction

// filter set of a line, written apart from the home package so the two can be compared
function automatic int unsigned tb_set_of(line_t line, int unsigned set_bits);
  longint unsigned above;
  longint unsigned field;
  above = longint'(line) >> SliceWidth;
  field = (64'd1 << set_bits) - 1;
  return int'((above & field) ^ ((above >> set_bits) & field));
endfunction

// moves a line into a set through the low index field, which leaves the tag alone
function automatic line_t tb_aim(line_t line, int unsigned set, int unsigned set_bits);
  int unsigned current;
  current = tb_set_of(line, set_bits);
  return line ^ (line_t'(current ^ set) << SliceWidth);
endfunction

function automatic addr_t tb_addr(line_t line);
  return {line, 6'b0};
endfunction

function automatic data_t tb_initial(line_t line);
  data_t value;
  for (int unsigned word = 0; word < DataWidth / 32; word++) begin
    value[32*word+:32] = line[31:0] * 32'h9e37_79b9 + word * 32'h0101_0101 + line[41:32];
  end
  return value;
endfunction

function automatic data_t tb_merge(data_t old, data_t data, strb_t strb);
  data_t result;
  for (int unsigned i = 0; i < StrbWidth; i++) begin
    result[8*i+:8] = strb[i] ? data[8*i+:8] : old[8*i+:8];
  end
  return result;
endfunction

function automatic bit tb_same_bytes(data_t a, data_t b, strb_t strb);
  for (int unsigned i = 0; i < StrbWidth; i++) begin
    if (strb[i] && (a[8*i+:8] !== b[8*i+:8])) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

function automatic int tb_one_dev(logic [Devices-1:0] mask);
  for (int d = 0; d < Devices; d++) begin
    if (mask[d]) begin
      return d;
    end
  end
  return -1;
endfunction

// knobs of a run, changed by the tests between phases
class slice_cfg;
  // traffic
  int unsigned req_pct = 30;
  int unsigned rdown_pct = 35;
  int unsigned evict_pct = 30;
  int unsigned write_pct = 20;
  int unsigned host_pct = 6;
  int unsigned host_write_pct = 50;
  int unsigned intake_gap_max = 2;
  int unsigned dev_outstanding = 24;

  // devices
  int unsigned snoop_delay_min = 1;
  int unsigned snoop_delay_max = 12;
  int unsigned rsp_stall_pct = 15;
  int unsigned fdat_stall_pct = 10;
  int unsigned snp_stall_pct = 15;
  int unsigned snp_credits = 8;

  // host responses
  int unsigned host_ready_pct = 75;

  // memory
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned ar_ready_pct = 80;
  int unsigned r_delay_min = 2;
  int unsigned r_delay_max = 30;
  int unsigned b_delay_min = 2;
  int unsigned b_delay_max = 40;
  int unsigned b_late_pct = 10;
  int unsigned b_late_max = 200;
  int unsigned r_err_pct = 0;
  int unsigned b_err_pct = 0;

  // faults of the devices: a second answer to a snoop, data in the answer of a sharer
  int unsigned duplicate_srsp_pct = 0;
  int unsigned sharer_data_pct = 0;
endclass
