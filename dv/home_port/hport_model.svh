// entries of a fallen device keep their way until its walk frees them
class hport_entry;
  bit [Devices-1:0] present;
  bit exclusive;
  bit [Devices-1:0] ghost;
endclass

class hport_model;

  int unsigned set_bits;
  window_base_t base;

  hport_entry filter[line_t];
  owner_t owner[Regions];
  data_t mem[line_t];
  data_t mem_also[line_t][$];

  longint unsigned cnt_back_inval;
  longint unsigned cnt_recall;
  longint unsigned cnt_stale;
  longint unsigned cnt_go_err;
  longint unsigned back_inval_slack;

  logic [31:0] err_status;
  logic [31:0] err_first;
  addr_t err_addr;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;

  function new(int unsigned set_bits, window_base_t base);
    this.set_bits = set_bits;
    this.base = base;
    reset();
  endfunction

  // everything but memory
  function void reset();
    filter.delete();
    foreach (owner[r]) owner[r] = OwnerHome;
    cnt_back_inval = 0;
    cnt_recall = 0;
    cnt_stale = 0;
    cnt_go_err = 0;
    back_inval_slack = 0;
    err_status = '0;
    err_first = '0;
    err_addr = '0;
    irq_status = '0;
    irq_enable = '0;
  endfunction

  // filter index, our own copy
  function sf_set_t set_of(line_t line);
    line_t mask = (line_t'(1) << set_bits) - 1;
    return sf_set_t'(((line >> SliceWidth) ^ (line >> (SliceWidth + set_bits))) & mask);
  endfunction

  // line aimed at a slice and set
  function line_t aim(line_t seed, int unsigned slice, int unsigned set);
    line_t line = seed;
    line[SliceWidth-1:0] = slice_t'(slice);
    for (int unsigned i = 0; i < set_bits; i++)
    line[SliceWidth+i] = set[i] ^ line[SliceWidth+set_bits+i];
    return line;
  endfunction

  function bit same_set(line_t a, line_t b);
    return a[SliceWidth-1:0] == b[SliceWidth-1:0] && set_of(a) == set_of(b);
  endfunction

  function int set_fill(line_t line);
    int count = 0;
    foreach (filter[other]) if (same_set(other, line)) count++;
    return count;
  endfunction

  function bit set_has_ghost(line_t line);
    foreach (filter[other]) if (same_set(other, line) && filter[other].ghost != '0) return 1;
    return 0;
  endfunction

  function bit is_ghost(line_t line);
    return filter.exists(line) && filter[line].ghost != '0;
  endfunction

  function bit in_window(line_t line);
    return line_in_window(line, base);
  endfunction

  function owner_t owner_of(line_t line);
    if (!in_window(line)) return OwnerHome;
    return owner[line_region(line)];
  endfunction

  function bit home_line(line_t line);
    return owner_of(line) == OwnerHome;
  endfunction

  function data_t value(line_t line);
    if (mem.exists(line)) return mem[line];
    return hport_init_data(line);
  endfunction

  // write with two legal outcomes
  function void write_either(line_t line, data_t first, data_t second);
    mem[line] = first;
    mem_also[line].delete();
    if (second != first) mem_also[line].push_back(second);
  endfunction

  function void write(line_t line, data_t data);
    mem[line] = data;
    mem_also.delete(line);
  endfunction

  function bit [Devices-1:0] present(line_t line);
    if (!filter.exists(line)) return '0;
    return filter[line].present;
  endfunction

  function bit exclusive(line_t line);
    if (!filter.exists(line)) return 1'b0;
    return filter[line].exclusive;
  endfunction

  function void set_entry(line_t line, bit [Devices-1:0] present, bit exclusive);
    if (present == '0) begin
      filter.delete(line);
      return;
    end
    if (!filter.exists(line)) filter[line] = new();
    filter[line].present = present;
    filter[line].exclusive = exclusive;
    filter[line].ghost = '0;
  endfunction

  // way taken at decide
  function void reserve(line_t line);
    if (!filter.exists(line)) filter[line] = new();
  endfunction

  function void clear_device(line_t line, int dev);
    if (!filter.exists(line)) return;
    filter[line].present[dev] = 1'b0;
    if (filter[line].present == '0) filter.delete(line);
    else filter[line].exclusive = 1'b0;
  endfunction

  // device link fall
  function void drop_device(int dev);
    foreach (filter[line]) begin
      if (!filter[line].present[dev]) continue;
      filter[line].present[dev] = 1'b0;
      filter[line].exclusive = 1'b0;
      if (filter[line].present == '0) filter[line].ghost[dev] = 1'b1;
    end
    foreach (owner[r]) if (owner[r] == owner_of_instance(inst_id_t'(dev))) owner[r] = OwnerHome;
  endfunction

  // directory walk ended
  function void free_ghosts(int dev);
    line_t lines[$];
    foreach (filter[line]) if (filter[line].ghost[dev]) lines.push_back(line);
    foreach (lines[i]) filter.delete(lines[i]);
  endfunction

  function void record_error(int unsigned cause, int dev, addr_t addr);
    int unsigned index;
    int unsigned first_dev;
    if (cause <= CauseReqHeld || cause == CauseCreditOverflow) index = dev;
    else if (cause == CauseMemRead) index = HdrErrMemRead;
    else if (cause == CauseMemWrite) index = HdrErrMemWrite;
    else index = HdrErrRegion;
    first_dev = (cause == CauseMemRead || cause == CauseMemWrite) ? 0 : dev;
    if (err_status == '0) begin
      err_first = (32'd1 << HdrFirstValidShift) | (32'(first_dev) << HdrFirstDeviceShift) | 32'(cause);
      err_addr = addr;
    end
    err_status[index] = 1'b1;
    irq_status[HdrIrqError] = 1'b1;
  endfunction

  function void clear_errors(logic [31:0] mask);
    err_status &= ~mask;
  endfunction

  function bit irq();
    return (irq_status & irq_enable) != '0;
  endfunction

  function logic [31:0] owner_word(int unsigned word);
    logic [31:0] value = '0;
    for (int unsigned j = 0; j < OwnersPerWord; j++) value[4*j+:3] = owner[OwnersPerWord*word+j];
    return value;
  endfunction

endclass
