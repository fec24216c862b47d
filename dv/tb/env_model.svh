localparam int HostSource = 4;
localparam int ImageSource = -1;
localparam int LostSource = -2;
localparam longint Never = 64'sh7fff_ffff_ffff_ffff;

// one write to a line, from a cluster beat, the host or the initial image
class chc_write_rec;
  int unsigned uid;
  line_t line;
  int source;
  int id;
  longint seq;
  longint t_acc;
  longint t_done = Never;
  data_t data;
  strb_t strb;
endclass

// writes that could have given one byte of a completed read
class chc_floor;
  longint ta;
  longint tc;
  chc_write_rec seen[$];
endclass

class chc_line_floors;
  chc_floor byte_floor[StrbWidth][$];
endclass

class chc_line_rec;
  line_t line;
  chc_write_rec writes[$];
  chc_line_floors floors;
endclass

typedef struct {
  string  who;
  line_t  line;
  data_t  data;
  longint ta;
  longint tc;
} chc_read_obs_t;

// reference model of the coherent memory, which keeps every write with its
// window and decides which values a read may return
class chc_model;
  chc_line_rec lines[line_t];
  chc_line_rec touched[line_t];
  chc_read_obs_t pending[$];
  chc_bhome home;
  longint now;
  window_base_t hbm_base;
  owner_t owners[Devices][Regions];
  owner_t home_owner[Regions];
  int unsigned next_uid = 1;
  int unsigned floor_depth = 4;

  longint reads_checked;
  longint bytes_checked;
  longint races_seen;
  int unsigned errors;
  int unsigned max_errors_shown = 20;
  string first_error;

  function new(chc_bhome home);
    this.home = home;
    foreach (home_owner[r]) home_owner[r] = OwnerHome;
    foreach (owners[i, r]) owners[i][r] = OwnerHome;
  endfunction

  function void error(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= max_errors_shown) $error("%s", msg);
  endfunction

  // memory pattern for lines that no test wrote
  function data_t image_of(line_t line);
    data_t d;
    for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = {line[21:0], w[9:0]} ^ 32'h5a3c_96e1;
    return d;
  endfunction

  // the line is read from backing memory at first touch, which is safe
  // because no agent can hold a copy of a line that nobody has accessed yet
  function chc_line_rec line_rec(line_t line);
    chc_line_rec  rec;
    chc_write_rec image;
    if (lines.exists(line)) return lines[line];
    rec = new;
    rec.line = line;
    image = new;
    image.uid = 0;
    image.line = line;
    image.source = ImageSource;
    image.id = -1;
    image.t_acc = -1;
    image.t_done = -1;
    image.strb = '1;
    image.data = home.mem_peek(line);
    if ($isunknown(image.data)) begin
      image.data = image_of(line);
      home.mem_poke(line, image.data);
    end
    rec.writes.push_back(image);
    lines[line] = rec;
    return rec;
  endfunction

  // a beat to a region that another instance owns ends with SLVERR, by the
  // instance's own owner table or by GO_ERR from the home
  function bit slverr_for(int inst, line_t line);
    owner_t  own_view;
    region_t region;
    if (!line_in_window(line, hbm_base)) return 0;
    region   = line_region(line);
    own_view = owners[inst][region];
    if (own_view == owner_of_instance(inst_id_t'(inst))) return 0;
    if (own_view != OwnerHome) return 1;
    return home_owner[region] != OwnerHome;
  endfunction

  // the device lost its dirty copy, so memory holds the line again
  function void data_lost(line_t line, data_t value);
    chc_write_rec w = add_write(LostSource, -1, line, value, '1, now);
    write_done(w, now);
  endfunction

  function void touch(line_t line);
    void'(line_rec(line));
  endfunction

  function chc_write_rec add_write(int source, int id, line_t line, data_t data, strb_t strb,
                                   longint t_acc);
    chc_line_rec  rec = line_rec(line);
    chc_write_rec w = new;
    w.uid = next_uid++;
    w.line = line;
    w.source = source;
    w.id = id;
    w.seq = w.uid;
    w.t_acc = t_acc;
    w.data = data;
    w.strb = strb;
    rec.writes.push_back(w);
    touched[line] = rec;
    return w;
  endfunction

  function void write_done(chc_write_rec w, longint t_done);
    w.t_done = t_done;
    touched[w.line] = lines[w.line];
  endfunction

  // a read is checked at the end of its cycle, once every write accepted in
  // that cycle is known
  function void read_seen(string who, line_t line, data_t data, longint ta, longint tc);
    chc_read_obs_t obs;
    obs.who  = who;
    obs.line = line;
    obs.data = data;
    obs.ta   = ta;
    obs.tc   = tc;
    pending.push_back(obs);
  endfunction

  // w comes first when it completed before later was accepted, or when both
  // come from one axi id
  static function bit precedes(chc_write_rec w, chc_write_rec later);
    if (w.source == ImageSource) return later.source != ImageSource;
    if (later.source == ImageSource) return 0;
    if (w.t_done < later.t_acc) return 1;
    return w.source == later.source && w.id >= 0 && w.id == later.id && w.seq < later.seq;
  endfunction

  function bit superseded(chc_line_rec rec, chc_write_rec w, int b, longint ta);
    foreach (rec.writes[j]) begin
      chc_write_rec other = rec.writes[j];
      if (other != w && other.strb[b] && other.t_done < ta && precedes(w, other)) return 1;
    end
    if (rec.floors != null) begin
      chc_floor floors[$] = rec.floors.byte_floor[b];
      foreach (floors[k]) begin
        chc_floor f = floors[k];
        bit seen = 0;
        bit all_after = 1;
        if (f.tc >= ta) continue;
        foreach (f.seen[m]) begin
          if (f.seen[m] == w) seen = 1;
          if (!precedes(w, f.seen[m])) all_after = 0;
        end
        if (seen) continue;
        if (w.t_done < f.ta || all_after) return 1;
      end
    end
    return 0;
  endfunction

  function void check(chc_read_obs_t obs);
    chc_line_rec rec = line_rec(obs.line);
    int bad = 0;
    string detail;
    reads_checked++;
    for (int b = 0; b < StrbWidth; b++) begin
      logic [7:0] value = obs.data[b*8+:8];
      chc_write_rec candidates[$];
      chc_write_rec hits[$];
      bytes_checked++;
      foreach (rec.writes[j]) begin
        chc_write_rec w = rec.writes[j];
        if (!w.strb[b] || w.t_acc >= obs.tc) continue;
        if (superseded(rec, w, b, obs.ta)) continue;
        candidates.push_back(w);
        if (!$isunknown(value) && w.data[b*8+:8] == value) hits.push_back(w);
      end
      if (hits.size() == 0) begin
        if (bad == 0) begin
          detail = $sformatf("byte %0d is %h, may be:", b, value);
          foreach (candidates[c])
          detail = {
            detail,
            $sformatf(
                " %h (uid %0d src %0d id %0d acc %0d done %0d)",
                candidates[c].data[b*8+:8],
                candidates[c].uid,
                candidates[c].source,
                candidates[c].id,
                candidates[c].t_acc,
                candidates[c].t_done
            )
          };
        end
        bad++;
      end else if (candidates.size() > 1) begin
        chc_floor f = new;
        races_seen++;
        f.ta   = obs.ta;
        f.tc   = obs.tc;
        f.seen = hits;
        if (rec.floors == null) rec.floors = new;
        rec.floors.byte_floor[b].push_back(f);
        if (rec.floors.byte_floor[b].size() > floor_depth)
          void'(rec.floors.byte_floor[b].pop_front());
        touched[obs.line] = rec;
      end
    end
    if (bad != 0)
      error($sformatf(
            "%s read of line %h (accepted %0d, done %0d): %0d bytes wrong, %s",
            obs.who,
            obs.line,
            obs.ta,
            obs.tc,
            bad,
            detail
            ));
  endfunction

  function void check_pending();
    while (pending.size() != 0) check(pending.pop_front());
  endfunction

  // drop writes that no read accepted from oldest_read on can return
  function void prune(longint oldest_read);
    chc_line_rec busy[line_t];
    foreach (touched[line]) begin
      chc_line_rec rec = touched[line];
      chc_write_rec keep[$];
      foreach (rec.writes[i]) begin
        strb_t covered = '0;
        foreach (rec.writes[j])
        if (j != i && rec.writes[j].t_done < oldest_read && precedes(rec.writes[i], rec.writes[j]))
          covered |= rec.writes[j].strb;
        if ((rec.writes[i].strb & ~covered) != '0) keep.push_back(rec.writes[i]);
      end
      rec.writes = keep;
      if (keep.size() > 1) busy[line] = rec;
    end
    touched = busy;
  endfunction

endclass
