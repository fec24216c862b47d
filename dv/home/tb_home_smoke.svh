// a few reads and writes from one device and the host
class tb_home_test_smoke extends tb_home_test;
  function new(tb_home_env env);
    super.new(env);
  endfunction

  virtual task body();
    line_t lines[$];
    data_t data;
    bit err;
    for (int k = 0; k < 8; k++) lines.push_back(fresh_line(k % Slices));
    lines.push_back(fresh_window_line());

    foreach (lines[k]) env.fetch_line(0, lines[k]);
    foreach (lines[k]) env.dirty_line(0, lines[k]);
    foreach (lines[k]) host_check(lines[k]);
    foreach (lines[k]) begin
      env.host_write(lines[k], random_data(), k % 2 ? random_strb() : '1, err);
      if (err) fail($sformatf("host write of line %h failed", lines[k]));
    end
    foreach (lines[k]) env.fetch_line(k % 2, lines[k]);
    foreach (lines[k]) env.dirty_line(1, lines[k]);
    foreach (lines[k]) env.fetch_line(0, lines[k]);
    read_back(lines);
  endtask
endclass
