// bytes 0 to 3 of a line, for traces
function automatic string line_head(data_t data);
  return $sformatf("%h %h %h %h ..", data[7:0], data[15:8], data[23:16], data[31:24]);
endfunction

// one value that memory may hold for a line after the reset of a device: the line as it stood
// when the device took it, or the data of a message that the device sent since
class tb_home_alternative;
  string what;
  int device;
  longint formed;
  longint reset_at = Never;
  logic [7:0] values[StrbWidth][$];

  function void add(int b, logic [7:0] value);
    foreach (values[b][k]) if (values[b][k] === value) return;
    values[b].push_back(value);
  endfunction

  function bit has(int b, logic [7:0] value);
    foreach (values[b][k]) if (values[b][k] === value) return 1;
    return 0;
  endfunction
endclass

// For a line that a device held dirty, a reset of the device leaves memory with the line as it
// stood when the device took it, or with the data of a DirtyEvict, snoop answer or memory write
// of the device since then. Each of these values stays legal until a write accepted after it has
// its response.
class tb_home_fallback;
  chc_model model;

  tb_home_alternative taken[Devices][line_t];
  tb_home_alternative sent[Devices][line_t][$];
  tb_home_alternative live[line_t][$];

  longint unsigned alternatives_made;
  longint unsigned reads_on_alternatives;

  function new(chc_model model);
    this.model = model;
  endfunction

  // Creating an object draws from the creating thread's generator. These put its state back, so
  // that a seed keeps its stimulus whatever the scoreboard creates.
  static function tb_home_fallback create(chc_model model);
    string state = process::self().get_randstate();
    tb_home_fallback f = new(model);
    process::self().set_randstate(state);
    return f;
  endfunction

  static function tb_home_alternative make();
    string state = process::self().get_randstate();
    tb_home_alternative a = new;
    process::self().set_randstate(state);
    return a;
  endfunction

  // the values that a read of the line could return in this cycle
  function void took(int d, line_t line, longint now);
    chc_line_rec rec = model.line_rec(line);
    tb_home_alternative a = make();
    a.what = $sformatf("the line when device %0d took it in cycle %0d", d, now);
    a.device = d;
    a.formed = now;
    for (int b = 0; b < StrbWidth; b++)
    foreach (rec.writes[j]) begin
      chc_write_rec w = rec.writes[j];
      if (w.strb[b] && w.t_acc < now && !model.superseded(rec, w, b, now)) a.add(b, w.data[b*8+:8]);
    end
    taken[d][line] = a;
    sent[d].delete(line);
  endfunction

  function void sent_data(int d, line_t line, data_t data, strb_t strb, longint now, string what);
    tb_home_alternative a = make();
    a.what = $sformatf("the %s of device %0d in cycle %0d", what, d, now);
    a.device = d;
    a.formed = now;
    for (int b = 0; b < StrbWidth; b++) if (strb[b]) a.add(b, data[b*8+:8]);
    sent[d][line].push_back(a);
  endfunction

  // Every message since the take stays an alternative, because a write cut off by the reset
  // leaves its value only there. The line as taken is one only where the data may be lost.
  function void device_reset(int d, bit dirty[line_t], longint now);
    foreach (dirty[line]) begin
      if (!taken[d].exists(line)) begin
        model.error($sformatf(
                    "cycle %0d: device %0d held line %h dirty at its reset, but no take of the line was seen",
                    now,
                    d,
                    line
                    ));
        continue;
      end
      attach(line, taken[d][line], now);
    end
    foreach (sent[d][line]) foreach (sent[d][line][k]) attach(line, sent[d][line][k], now);
    forget(d);
  endfunction

  function void forget(int d);
    taken[d].delete();
    sent[d].delete();
  endfunction

  function void attach(line_t line, tb_home_alternative a, longint now);
    a.reset_at = now;
    live[line].push_back(a);
    alternatives_made++;
  endfunction

  // A write accepted after the value was formed replaces it once it has its response. Writes that
  // the reset device made before its reset are exempt, because their data is what was lost.
  function bit replaced(tb_home_alternative a, chc_line_rec rec, int b, longint ta);
    foreach (rec.writes[j]) begin
      chc_write_rec w = rec.writes[j];
      if (!w.strb[b] || w.t_done >= ta || w.t_acc < a.formed) continue;
      if (w.source == a.device && w.t_acc < a.reset_at) continue;
      return 1;
    end
    return 0;
  endfunction

  function bit allows(tb_home_alternative a, chc_read_obs_t obs, int b);
    if (obs.tc < a.reset_at || !a.has(b, obs.data[b*8+:8])) return 0;
    return !replaced(a, model.line_rec(obs.line), b, obs.ta);
  endfunction

  // for the host's order: an alternative formed after the given cycle
  function bit allows_after(chc_read_obs_t obs, int b, longint after);
    if (!live.exists(obs.line)) return 0;
    foreach (live[obs.line][k])
    if (live[obs.line][k].formed > after && allows(live[obs.line][k], obs, b)) return 1;
    return 0;
  endfunction

  function bit model_allows(chc_line_rec rec, chc_read_obs_t obs, int b);
    logic [7:0] value = obs.data[b*8+:8];
    if ($isunknown(value)) return 0;
    foreach (rec.writes[j]) begin
      chc_write_rec w = rec.writes[j];
      if (w.strb[b] && w.t_acc < obs.tc && w.data[b*8+:8] == value &&
          !model.superseded(rec, w, b, obs.ta))
        return 1;
    end
    return 0;
  endfunction

  // Reads that the model alone explains are left to it. The others are checked here and taken
  // out of its queue.
  function void check_pending();
    chc_read_obs_t keep[$];
    foreach (model.pending[k]) begin
      chc_read_obs_t obs = model.pending[k];
      chc_line_rec rec;
      bit plain = 1;
      if (!live.exists(obs.line)) begin
        keep.push_back(obs);
        continue;
      end
      rec = model.line_rec(obs.line);
      for (int b = 0; b < StrbWidth && plain; b++) if (!model_allows(rec, obs, b)) plain = 0;
      if (plain) keep.push_back(obs);
      else check(rec, obs);
    end
    model.pending = keep;
  endfunction

  function void check(chc_line_rec rec, chc_read_obs_t obs);
    int bad = 0;
    string detail;
    model.reads_checked++;
    reads_on_alternatives++;
    for (int b = 0; b < StrbWidth; b++) begin
      bit ok = model_allows(rec, obs, b);
      model.bytes_checked++;
      foreach (live[obs.line][k]) if (!ok && allows(live[obs.line][k], obs, b)) ok = 1;
      if (ok) continue;
      if (bad == 0) detail = explain(rec, obs, b);
      bad++;
    end
    if (bad != 0)
      model.error($sformatf(
                  "%s read of line %h (accepted %0d, done %0d): %0d bytes wrong, %s",
                  obs.who,
                  obs.line,
                  obs.ta,
                  obs.tc,
                  bad,
                  detail
                  ));
  endfunction

  function string explain(chc_line_rec rec, chc_read_obs_t obs, int b);
    string text = $sformatf("byte %0d is %h, may be:", b, obs.data[b*8+:8]);
    foreach (rec.writes[j]) begin
      chc_write_rec w = rec.writes[j];
      if (!w.strb[b] || w.t_acc >= obs.tc || model.superseded(rec, w, b, obs.ta)) continue;
      text = {
        text,
        $sformatf(
            " %h (uid %0d src %0d id %0d acc %0d done %0d)",
            w.data[b*8+:8],
            w.uid,
            w.source,
            w.id,
            w.t_acc,
            w.t_done
        )
      };
    end
    foreach (live[obs.line][k]) begin
      tb_home_alternative a = live[obs.line][k];
      string values = "";
      if (obs.tc < a.reset_at || replaced(a, rec, b, obs.ta)) continue;
      foreach (a.values[b][v]) values = {values, $sformatf(" %h", a.values[b][v])};
      text = {text, $sformatf(";%s (%s, reset in cycle %0d)", values, a.what, a.reset_at)};
    end
    return text;
  endfunction

  // drop alternatives that every byte of a read accepted from oldest_read on has seen replaced
  function void prune(longint oldest_read);
    line_t empty[$];
    foreach (live[line]) begin
      chc_line_rec rec = model.line_rec(line);
      tb_home_alternative keep[$];
      foreach (live[line][k]) begin
        bit gone = 1;
        for (int b = 0; b < StrbWidth && gone; b++)
        if (live[line][k].values[b].size() != 0 && !replaced(live[line][k], rec, b, oldest_read))
          gone = 0;
        if (!gone) keep.push_back(live[line][k]);
      end
      live[line] = keep;
      if (keep.size() == 0) empty.push_back(line);
    end
    foreach (empty[k]) live.delete(empty[k]);
  endfunction

endclass
