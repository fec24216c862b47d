// backing store of host memory and of the hbm window
class chc_mem;

  window_base_t base;
  protected data_t store[line_t];

  function new(window_base_t base);
    this.base = base;
  endfunction

  // untouched lines read as a pattern of their own address
  static function data_t initial_value(line_t line);
    data_t value;
    for (int word = 0; word < DataWidth / 64; word++) begin
      value[word*64+:64] = {8'h5a ^ 8'(word), 14'h0, line};
    end
    return value;
  endfunction

  function data_t read(line_t line);
    if (store.exists(line)) return store[line];
    return initial_value(line);
  endfunction

  function void write(line_t line, data_t data, strb_t strb = '1);
    data_t value = read(line);
    for (int i = 0; i < StrbWidth; i++) begin
      if (strb[i]) value[i*8+:8] = data[i*8+:8];
    end
    store[line] = value;
  endfunction

  function bit in_window(line_t line);
    return line_in_window(line, base);
  endfunction

endclass

function automatic data_t chc_merge(data_t old_data, data_t new_data, strb_t strb);
  data_t value = old_data;
  for (int i = 0; i < StrbWidth; i++) begin
    if (strb[i]) value[i*8+:8] = new_data[i*8+:8];
  end
  return value;
endfunction
