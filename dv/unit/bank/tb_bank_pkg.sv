package tb_bank_pkg;

  import chc_pkg::*;

  // settings read by the stand-ins
  int unsigned cfg_trackers = Trackers;
  int unsigned cfg_entries = TableEntries;
  int unsigned cfg_go_min = 4;
  int unsigned cfg_go_max = 30;
  int unsigned cfg_ack_min = 4;
  int unsigned cfg_ack_max = 40;
  int unsigned cfg_err_percent = 0;
  int unsigned cfg_grant_s_percent = 30;
  int unsigned cfg_spare_gap_percent = 0;
  int unsigned cfg_victim_hold_max = 4;
  int unsigned cfg_offer_skip_percent = 0;
  bit cfg_hold_go = 1'b0;
  bit cfg_hold_ack = 1'b0;
  bit cfg_fill_gate = 1'b1;

  longint unsigned cycle;
  int unsigned errors;

  // home memory, shared by the stand-ins and the model
  data_t memory[line_t];
  data_t table_data[TableEntries];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic data_t initial_value(line_t line);
    data_t value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[32*word+:32] = line[31:0] * 32'h9e37_79b9 + word * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic data_t mem_read(line_t line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_value(line);
  endfunction

  function automatic void mem_write(line_t line, data_t data);
    memory[line] = data;
  endfunction

  function automatic data_t merge(data_t old, data_t data, strb_t strb);
    data_t result;
    for (int unsigned byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      result[8*byte_index+:8] = strb[byte_index] ? data[8*byte_index+:8] : old[8*byte_index+:8];
    end
    return result;
  endfunction

  function automatic bit line_local(line_t line);
    return line[11] ^ line[13];
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int unsigned word = 0; word < DataWidth / 32; word++) begin
      value[32*word+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic strb_t random_strb();
    strb_t strb;
    strb = {$urandom(), $urandom()};
    if ($urandom_range(3) == 0) begin
      strb = '1;
    end
    if (strb == '0) begin
      strb[0] = 1'b1;
    end
    return strb;
  endfunction

  // writes to one line in the order the bank took them

  typedef enum int {
    WritePending,
    WriteOk,
    WriteFailed
  } write_status_e;

  class line_model;
    data_t base;
    int unsigned base_count;
    data_t log_data[$];
    strb_t log_strb[$];
    write_status_e log_status[$];
    int unsigned answered;
    int unsigned holds[$];

    function new(data_t init);
      base = init;
    endfunction

    function int unsigned size();
      return base_count + log_data.size();
    endfunction

    function int unsigned add_write(data_t data, strb_t strb);
      log_data.push_back(data);
      log_strb.push_back(strb);
      log_status.push_back(WritePending);
      return size() - 1;
    endfunction

    function void set_status(int unsigned index, write_status_e status);
      if (index < base_count) begin
        fail($sformatf("write %0d answered after it was folded", index));
        return;
      end
      log_status[index-base_count] = status;
      if (index + 1 > answered) begin
        answered = index + 1;
      end
    endfunction

    // a read or snoop taken now may return any value from here on
    function void hold(int unsigned low);
      holds.push_back(low);
    endfunction

    function void unhold(int unsigned low);
      foreach (holds[i]) begin
        if (holds[i] == low) begin
          holds.delete(i);
          return;
        end
      end
    endfunction

    function data_t value(int unsigned count);
      data_t result;
      result = base;
      for (int unsigned i = 0; i + base_count < count; i++) begin
        if (log_status[i] != WriteFailed) begin
          result = merge(result, log_data[i], log_strb[i]);
        end
      end
      return result;
    endfunction

    // data must equal the line after some prefix of writes between low and high
    function bit explains(data_t data, int unsigned low, int unsigned high);
      data_t candidate;
      if (low < base_count) begin
        low = base_count;
      end
      candidate = value(low);
      for (int unsigned count = low; count <= high; count++) begin
        if (count > low && log_status[count-1-base_count] != WriteFailed) begin
          candidate = merge(candidate, log_data[count-1-base_count], log_strb[count-1-base_count]);
        end
        if (candidate === data) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // fold answered writes that no open read can still miss
    function void fold();
      int unsigned limit;
      limit = answered;
      foreach (holds[i]) begin
        if (holds[i] < limit) begin
          limit = holds[i];
        end
      end
      while ((base_count < limit) && (log_data.size() != 0) && (log_status[0] != WritePending)) begin
        if (log_status[0] != WriteFailed) begin
          base = merge(base, log_data[0], log_strb[0]);
        end
        void'(log_data.pop_front());
        void'(log_strb.pop_front());
        void'(log_status.pop_front());
        base_count++;
      end
    endfunction
  endclass

  // operations queued by tests

  typedef struct {
    bit write;
    line_t line;
    strb_t strb;
    data_t data;
    int unsigned gap;
  } op_item_t;

  typedef struct {
    snp_op_e op;
    line_t line;
    int unsigned gap;
  } snoop_item_t;

  typedef list_req_t list_req_queue_t[$];

  typedef struct {
    bit valid;
    line_t line;
    int unsigned low;
    int unsigned write_index;
    longint unsigned taken_at;
  } open_op_t;

  typedef struct packed {
    line_t line;
    line_state_e state;
    logic local_line;
  } shadow_way_t;

  typedef struct {
    bit valid;
    line_t line;
    trk_match_t trk;
    wbt_match_t wbt;
    line_state_e state;
  } search_record_t;

  typedef struct {
    bit valid;
    line_t line;
    evict_kind_e kind;
    wbt_idx_t idx;
  } alloc_record_t;

  typedef struct {
    bit valid;
    line_t line;
    line_state_e old_state;
    line_state_e new_state;
  } obs_record_t;

  // model of the bank as seen at its ports and its tag writes

  class scoreboard;
    virtual tb_bank_if vif;
    int unsigned sets;
    int unsigned bank;
    line_model lines[line_t];
    open_op_t reads[ReadSlots];
    open_op_t writes[WriteBursts];
    shadow_way_t shadow[];
    search_record_t history[4];
    alloc_record_t alloc_last;
    obs_record_t obs_last;
    bit victim_expected;
    line_t victim_line;
    wbt_idx_t victim_idx;
    bit snoop_open;
    snp_op_e snoop_op;
    line_t snoop_line;
    int unsigned snoop_low;
    bit flush_open;
    region_addr_t flush_region;
    int unsigned flush_set;
    line_t watch_line;
    list_req_t watch_accepted[$];
    list_req_t watch_decided[$];
    list_req_t watch_answered[$];
    bit timed_lines[line_t];
    int unsigned timed_done;
    longint unsigned timed_worst;
    int unsigned reads_done;
    int unsigned writes_done;
    int unsigned errs_seen;
    int unsigned snoops_done;
    int unsigned snoop_rejects;
    int unsigned evictions;
    int unsigned flushes_done;
    bit check_alternation;
    int unsigned contest_winner;
    int last_take_set;
    int unsigned max_list;
    int unsigned contests;

    function new(virtual tb_bank_if vif, int unsigned sets, int unsigned bank);
      this.vif = vif;
      this.sets = sets;
      this.bank = bank;
      shadow = new[sets * Ways];
      watch_line = '1;
      check_alternation = 1'b0;
      reset_state();
    endfunction

    function void reset_state();
      foreach (shadow[i]) begin
        shadow[i] = '{line: '0, state: StI, local_line: 1'b0};
      end
      foreach (reads[i]) begin
        reads[i].valid = 1'b0;
      end
      foreach (writes[i]) begin
        writes[i].valid = 1'b0;
      end
      foreach (history[i]) begin
        history[i].valid = 1'b0;
      end
      alloc_last.valid = 1'b0;
      obs_last.valid = 1'b0;
      victim_expected = 1'b0;
      snoop_open = 1'b0;
      flush_open = 1'b0;
      contest_winner = 0;
      last_take_set = -1;
      max_list = 0;
      lines.delete();
    endfunction

    function line_model model(line_t line);
      if (!lines.exists(line)) begin
        lines[line] = new(mem_read(line));
      end
      return lines[line];
    endfunction

    function int unsigned set_of(line_t line);
      return int'(line[BankWidth+:8]) % sets;
    endfunction

    function shadow_way_t way_of(int unsigned set, int unsigned way);
      return shadow[set*Ways+way];
    endfunction

    function line_state_e state_of(line_t line);
      int unsigned set;
      set = set_of(line);
      for (int unsigned way = 0; way < Ways; way++) begin
        if ((shadow[set*Ways+way].state != StI) && (shadow[set*Ways+way].line == line)) begin
          return shadow[set*Ways+way].state;
        end
      end
      return StI;
    endfunction

    // an operation taken by the bank. Writes to one line take effect in this order. A read
    // must see every write of its line answered before it was taken, and may see later ones.
    function void accept(cl_op_t op);
      line_model m;
      m = model(op.line);
      if (op.line == watch_line) begin
        watch_accepted.push_back('{write: op.write, idx: op.idx});
      end
      if (op.write) begin
        if (writes[op.idx].valid) begin
          fail($sformatf("write burst entry %0d reused while open", op.idx));
        end
        writes[op.idx] = '{
            valid: 1'b1,
            line: op.line,
            low: 0,
            write_index: m.add_write(op.data, op.strb),
            taken_at: cycle
        };
      end else begin
        if (reads[op.idx].valid) begin
          fail($sformatf("read slot %0d reused while open", op.idx));
        end
        reads[op.idx] = '{
            valid: 1'b1,
            line: op.line,
            low: m.answered,
            write_index: 0,
            taken_at: cycle
        };
        m.hold(m.answered);
      end
    endfunction

    function void response(cl_rsp_t rsp);
      line_model m;
      if (rsp.write ? (writes[rsp.idx].valid && (writes[rsp.idx].line == watch_line)) :
                      (reads[rsp.idx].valid && (reads[rsp.idx].line == watch_line))) begin
        watch_answered.push_back('{write: rsp.write, idx: rsp.idx});
      end
      if (rsp.write) begin
        if (!writes[rsp.idx].valid) begin
          fail($sformatf("write response for idle entry %0d", rsp.idx));
          return;
        end
        m = model(writes[rsp.idx].line);
        m.set_status(writes[rsp.idx].write_index, rsp.err ? WriteFailed : WriteOk);
        if (timed_lines.exists(writes[rsp.idx].line)) begin
          timed_done++;
          if (cycle - writes[rsp.idx].taken_at > timed_worst) begin
            timed_worst = cycle - writes[rsp.idx].taken_at;
          end
        end
        writes[rsp.idx].valid = 1'b0;
        writes_done++;
        m.fold();
      end else begin
        if (!reads[rsp.idx].valid) begin
          fail($sformatf("read response for idle slot %0d", rsp.idx));
          return;
        end
        m = model(reads[rsp.idx].line);
        if (!rsp.err && !m.explains(rsp.data, reads[rsp.idx].low, m.size())) begin
          fail($sformatf(
               "read slot %0d line %h returned data no write order explains",
               rsp.idx,
               reads[rsp.idx].line
               ));
        end
        if (timed_lines.exists(reads[rsp.idx].line)) begin
          timed_done++;
          if (cycle - reads[rsp.idx].taken_at > timed_worst) begin
            timed_worst = cycle - reads[rsp.idx].taken_at;
          end
        end
        m.unhold(reads[rsp.idx].low);
        reads[rsp.idx].valid = 1'b0;
        reads_done++;
        m.fold();
      end
      if (rsp.err) begin
        errs_seen++;
      end
    endfunction

    function int unsigned open_ops();
      int unsigned count;
      count = 0;
      foreach (reads[i]) begin
        count += reads[i].valid;
      end
      foreach (writes[i]) begin
        count += writes[i].valid;
      end
      return count;
    endfunction

    function void snoop_taken(snp_op_e op, line_t line);
      line_model m;
      m = model(line);
      snoop_open = 1'b1;
      snoop_op = op;
      snoop_line = line;
      snoop_low = m.answered;
      m.hold(snoop_low);
    endfunction

    function void flush_taken(int unsigned set, region_addr_t region);
      flush_open = 1'b1;
      flush_set = set;
      flush_region = region;
    endfunction

    // expected snoop outcome from the rule table, for the state seen in S2
    function void check_snoop(snp_result_t result, snp_op_e op, line_t line);
      search_record_t seen;
      bit reject;
      srsp_op_e rsp_op;
      bit has_data;
      bit from_table;
      bit table_dirty;
      line_model m;
      seen = history[2'(cycle-2)];
      if (!seen.valid || (seen.line != line)) begin
        fail($sformatf("snoop for %h has no search two cycles before its result", line));
        return;
      end
      reject = 1'b0;
      rsp_op = SrspRspI;
      has_data = 1'b0;
      from_table = 1'b0;
      table_dirty = seen.wbt.kind != EvictClean;
      if (seen.wbt.hit) begin
        if (table_dirty && !seen.wbt.data_in) begin
          reject = 1'b1;
        end else if (table_dirty && !seen.wbt.snooped) begin
          has_data = 1'b1;
          from_table = 1'b1;
          rsp_op = (op == SnpProbe) ? SrspRspV : SrspRspI;
        end
      end else if (seen.trk.hit) begin
        reject = seen.trk.go;
      end else if (seen.state inside {StS, StE, StM}) begin
        has_data = seen.state == StM;
        rsp_op   = (op == SnpInv) ? SrspRspI : (op == SnpData) ? SrspRspS : SrspRspV;
      end
      if (result.reject != reject) begin
        fail($sformatf(
             "snoop %s on %h: reject %0d, expected %0d", op.name(), line, result.reject, reject));
        return;
      end
      if (reject) begin
        snoop_rejects++;
        return;
      end
      if ((result.op != rsp_op) || (result.has_data != has_data) ||
          (result.from_table != from_table) || (from_table && (result.table_idx != seen.wbt.idx))) begin
        fail($sformatf(
             "snoop %s on %h answered %s data %0d table %0d, expected %s data %0d table %0d",
             op.name(),
             line,
             result.op.name(),
             result.has_data,
             result.from_table,
             rsp_op.name(),
             has_data,
             from_table
             ));
      end
      m = model(line);
      if (has_data) begin
        data_t data;
        data = from_table ? table_data[result.table_idx] : result.data;
        if (!m.explains(data, snoop_low, m.size())) begin
          fail($sformatf("snoop data for %h matches no write order", line));
        end
        mem_write(line, data);
      end

      // the way changes in the cycle after S2
      if (!seen.wbt.hit && !seen.trk.hit && (seen.state inside {StS, StE, StM}) &&
          ((op == SnpInv) || ((op == SnpData) && (seen.state != StS)))) begin
        if (!obs_last.valid || (obs_last.line != line) ||
            (obs_last.new_state != ((op == SnpInv) ? StI : StS))) begin
          fail($sformatf("snoop %s on %h left the way unchanged", op.name(), line));
        end
      end else if (obs_last.valid && (obs_last.line == line)) begin
        fail($sformatf("snoop %s on %h changed a way it should not", op.name(), line));
      end
      snoops_done++;
    endfunction

    function void snoop_done();
      line_model m;
      m = model(snoop_line);
      m.unhold(snoop_low);
      m.fold();
      snoop_open = 1'b0;
    endfunction

    function void check_flush(flush_result_t result, region_addr_t region, int unsigned set);
      bit remaining;
      remaining = 1'b0;
      for (int unsigned way = 0; way < Ways; way++) begin
        shadow_way_t entry;
        entry = way_of(set, way);
        if ((entry.state inside {StS, StE, StM}) && (line_region_addr(entry.line) == region)) begin
          remaining = 1'b1;
        end
      end
      if (result.evicted) begin
        if (!obs_last.valid || (obs_last.new_state != StI) || (line_region_addr(
                obs_last.line
            ) != region) || (set_of(
                obs_last.line
            ) != set)) begin
          fail("flush step reports an eviction that no tag write shows");
        end else if (result.dirty != (obs_last.old_state == StM)) begin
          fail("flush step reports the wrong dirty flag");
        end
      end
      if (result.more != remaining) begin
        fail($sformatf("flush step more %0d, lines left %0d", result.more, remaining));
      end
      flush_open = 1'b0;
      flushes_done++;
    endfunction

    // tag writes, one cycle after the decide stage
    function void observe(tag_obs_t obs);
      int unsigned set;
      int unsigned way;
      shadow_way_t old;
      bit any_invalid;
      int unsigned first_invalid;
      bit evicts;
      evict_kind_e kind;

      obs_last.valid = 1'b0;
      if (!obs.valid) begin
        if (alloc_last.valid) begin
          fail($sformatf("table entry for %h allocated without a tag write", alloc_last.line));
        end
        alloc_last.valid = 1'b0;
        return;
      end
      set = set_of(obs.line);
      way = int'(obs.way);
      old = way_of(set, way);
      any_invalid = 1'b0;
      first_invalid = 0;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (way_of(set, w).state == StI) begin
          any_invalid   = 1'b1;
          first_invalid = w;
        end
      end
      evicts = 1'b0;

      if ((old.state != StI) && (old.line != obs.line)) begin
        // a new line takes the way
        if (obs.state != StP) begin
          fail($sformatf("way %0d of set %0d changes line without a reservation", way, set));
        end
        if (old.state == StP) begin
          fail($sformatf("way %0d of set %0d replaced while reserved", way, set));
        end
        if (any_invalid) begin
          fail($sformatf(
               "valid way %0d of set %0d replaced while way %0d is invalid", way, set, first_invalid
               ));
        end
        evicts = 1'b1;
      end else if (old.state == StI) begin
        if (obs.state == StP) begin
          if (first_invalid != way) begin
            fail($sformatf(
                 "set %0d allocates invalid way %0d before way %0d", set, way, first_invalid));
          end
        end else if (obs.state != StI) begin
          fail($sformatf("invalid way %0d of set %0d becomes %s", way, set, obs.state.name()));
        end
      end else begin
        unique case (old.state)
          StP:
          if (!(obs.state inside {StE, StS, StM, StI})) begin
            fail($sformatf("reserved way %0d of set %0d becomes %s", way, set, obs.state.name()));
          end
          StS:
          if (!(obs.state inside {StP, StI})) begin
            fail($sformatf("shared way %0d of set %0d becomes %s", way, set, obs.state.name()));
          end
          StE:
          if (!(obs.state inside {StM, StS, StI})) begin
            fail($sformatf("exclusive way %0d of set %0d becomes %s", way, set, obs.state.name()));
          end
          StM:
          if (!(obs.state inside {StS, StI})) begin
            fail($sformatf("modified way %0d of set %0d becomes %s", way, set, obs.state.name()));
          end
          default: ;
        endcase
        if ((obs.state == StI) && alloc_last.valid) begin
          evicts = 1'b1;
        end
        if ((obs.state == StI) && !alloc_last.valid && (old.state == StM)) begin
          // a dirty line leaves only through a snoop that takes its data or a table entry
          evicts = 1'b0;
        end
      end

      if (obs.state inside {StP, StE, StS, StM}) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if ((w != way) && (way_of(
                  set, w
              ).state != StI) && (way_of(
                  set, w
              ).line == obs.line)) begin
            fail($sformatf("line %h in ways %0d and %0d of set %0d", obs.line, w, way, set));
          end
        end
        if (obs.local_line != line_local(obs.line)) begin
          fail($sformatf("line %h written with local bit %0d", obs.line, obs.local_line));
        end
      end

      // an evicted line takes a table entry unless it is clean and local
      if (evicts) begin
        bit needs_entry;
        needs_entry = (old.state == StM) || !old.local_line;
        kind = old.local_line ? EvictHbm : (old.state == StM) ? EvictDirty : EvictClean;
        if (needs_entry && !(alloc_last.valid && (alloc_last.line == old.line) &&
                             (alloc_last.kind == kind))) begin
          fail($sformatf(
               "eviction of %h (%s) without its %s table entry",
               old.line,
               old.state.name(),
               kind.name()
               ));
        end
        if (!needs_entry && alloc_last.valid) begin
          fail($sformatf("clean local line %h took a table entry", old.line));
        end
        if (old.state == StM) begin
          victim_expected = 1'b1;
          victim_line = old.line;
          victim_idx = alloc_last.idx;
        end
        evictions++;
      end else if (alloc_last.valid) begin
        fail($sformatf("table entry for %h without an eviction", alloc_last.line));
      end
      alloc_last.valid = 1'b0;

      obs_last = '{valid: 1'b1, line: obs.line, old_state: old.state, new_state: obs.state};
      shadow[set*Ways+way] = '{line: obs.line, state: obs.state, local_line: obs.local_line};
    endfunction

    function void check_victim(victim_t victim);
      line_model m;
      if (!victim.valid) begin
        if (victim_expected) begin
          fail($sformatf("dirty victim %h sent no data", victim_line));
        end
        victim_expected = 1'b0;
        return;
      end
      if (!victim_expected || (victim.idx != victim_idx)) begin
        fail($sformatf("victim data for table entry %0d not expected", victim.idx));
      end else begin
        m = model(victim_line);
        if (!m.explains(victim.data, m.answered, m.size())) begin
          fail($sformatf("victim data of %h matches no write order", victim_line));
        end
      end
      victim_expected = 1'b0;
    endfunction

    // sampled on every rising edge
    function void sample ();
      search_record_t record;

      // results refer to decisions two cycles back, so they go first
      if (vif.snp_result.valid) begin
        if (!snoop_open) begin
          fail("snoop result without a snoop");
        end else begin
          check_snoop(vif.snp_result, snoop_op, snoop_line);
          snoop_done();
        end
      end
      if (vif.flush_result.valid) begin
        if (!flush_open) begin
          fail("flush result without a flush step");
        end else begin
          check_flush(vif.flush_result, flush_region, flush_set);
        end
      end

      // snoop and fill take turns while both wait, except a fill right behind its own set
      if (check_alternation && vif.snp.valid && vif.fill.valid && (int'(set_of(
              vif.fill.line
          )) != last_take_set)) begin
        contests += vif.snp_take || vif.fill_take;
        if (vif.snp_take && (contest_winner == 1)) begin
          fail("snoop taken twice in a row over a waiting fill");
        end
        if (vif.fill_take && (contest_winner == 2)) begin
          fail("fill taken twice in a row over a waiting snoop");
        end
      end
      contest_winner = vif.snp_take ? 1 : vif.fill_take ? 2 : contest_winner;
      last_take_set = vif.snp_take ? int'(set_of(vif.snp.line)) :
          vif.fill_take ? int'(set_of(vif.fill.line)) : -1;
      if (vif.s2_taken && (vif.s2_line == watch_line)) begin
        watch_decided.push_back(vif.s2_req);
      end
      if (vif.trk_search.valid && vif.trk_match.hit && (int'(vif.trk_match.count) > max_list)) begin
        max_list = int'(vif.trk_match.count);
      end

      check_victim(vif.victim);
      observe(vif.tag_obs);
      if (vif.wbt_update.alloc) begin
        alloc_last = '{
            valid: 1'b1,
            line: vif.wbt_update.line,
            kind: vif.wbt_update.kind,
            idx: vif.wbt_update.idx
        };
      end
      record.valid = vif.trk_search.valid || vif.wbt_search.valid;
      record.line = vif.trk_search.line;
      record.trk = vif.trk_match;
      record.wbt = vif.wbt_match;
      record.state = state_of(vif.trk_search.line);
      history[2'(cycle)] = record;
    endfunction
  endclass

  // tree pseudo-LRU of one set
  // a node is read only after a touch has written it, so the direction a bit stands for is free

  class plru_model;
    bit toward_upper[Ways-1];
    bit known[Ways-1];
    int unsigned recent[$];

    function void touch(int unsigned way);
      int unsigned node;
      bit upper;
      node = 0;
      for (int level = WayWidth - 1; level >= 0; level--) begin
        upper = way[level];
        toward_upper[node] = !upper;
        known[node] = 1'b1;
        node = 2 * node + 1 + upper;
      end
      foreach (recent[i]) begin
        if (recent[i] == way) begin
          recent.delete(i);
          break;
        end
      end
      recent.push_front(way);
    endfunction

    // decided is low when a node never touched picks the side
    function int unsigned victim(logic [Ways-1:0] eligible, output bit decided);
      int unsigned node;
      int unsigned first;
      int unsigned span;
      bit lower_ok;
      bit upper_ok;
      bit upper;
      node = 0;
      first = 0;
      span = Ways;
      decided = 1'b1;
      for (int level = 0; level < WayWidth; level++) begin
        span = span / 2;
        lower_ok = 1'b0;
        upper_ok = 1'b0;
        for (int unsigned way = first; way < first + span; way++) begin
          lower_ok |= eligible[way];
          upper_ok |= eligible[way+span];
        end
        if (lower_ok && upper_ok) begin
          decided &= known[node];
          upper = toward_upper[node];
        end else begin
          upper = upper_ok;
        end
        node  = 2 * node + 1 + upper;
        first = first + (upper ? span : 0);
      end
      return first;
    endfunction

    // a victim has a more recent touch in each of the four sibling subtrees on its path
    function bit recently_touched(int unsigned way);
      for (int unsigned i = 0; (i < WayWidth) && (i < recent.size()); i++) begin
        if (recent[i] == way) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // drivers and the tests

  class env;
    virtual tb_bank_if vif;
    scoreboard sb;
    int unsigned sets;
    int unsigned bank;
    op_item_t ops[$];
    snoop_item_t snoops[$];
    int unsigned rsp_stall_percent;
    bit rsp_hold;
    bit read_busy[ReadSlots];
    bit write_busy[WriteBursts];
    int unsigned ops_sent;
    bit snoop_busy;
    bit flush_busy;
    line_t hot[$];
    longint unsigned timeout;
    int unsigned plru_checks;

    function new(virtual tb_bank_if vif, int unsigned sets, int unsigned bank);
      this.vif = vif;
      this.sets = sets;
      this.bank = bank;
      sb = new(vif, sets, bank);
      timeout = 400000;
    endfunction

    // odd tags fall in the next region but one
    function line_t line_at(int unsigned set, int unsigned tag);
      line_t line;
      line = '0;
      line[BankWidth-1:0] = bank_t'(bank);
      line[BankWidth+:20] = 20'(set % sets + sets * tag);
      line[RegionLsb-LineOffsetWidth+1] = tag[0];
      return line;
    endfunction

    function void push_op(bit write, line_t line, int unsigned gap = 0, strb_t strb = '1);
      op_item_t item;
      item.write = write;
      item.line  = line;
      item.strb  = write ? strb : '0;
      item.data  = random_data();
      item.gap   = gap;
      ops.push_back(item);
    endfunction

    function void push_snoop(snp_op_e op, line_t line, int unsigned gap = 0);
      snoops.push_back('{op: op, line: line, gap: gap});
    endfunction

    // cluster operations in order, each after its gap
    task automatic drive_ops();
      vif.op_valid <= 1'b0;
      @(negedge vif.clk);
      forever begin
        op_item_t item;
        cl_op_t op;
        int idx;
        if (ops.size() == 0) begin
          vif.op_valid <= 1'b0;
          @(negedge vif.clk);
          continue;
        end
        item = ops.pop_front();
        if (item.gap != 0) begin
          vif.op_valid <= 1'b0;
          repeat (item.gap) @(negedge vif.clk);
        end
        idx = -1;
        while (idx < 0) begin
          for (int i = 0; i < ReadSlots; i++) begin
            if (item.write ? !write_busy[i] : !read_busy[i]) begin
              idx = i;
              break;
            end
          end
          if (idx < 0) begin
            vif.op_valid <= 1'b0;
            @(negedge vif.clk);
          end
        end
        if (item.write) begin
          write_busy[idx] = 1'b1;
        end else begin
          read_busy[idx] = 1'b1;
        end
        op.write = item.write;
        op.line = item.line;
        op.local_line = line_local(item.line);
        op.idx = slot_t'(idx);
        op.strb = item.strb;
        op.data = item.data;
        vif.op <= op;
        vif.op_valid <= 1'b1;
        do begin
          @(posedge vif.clk);
        end while (!(op.write ? vif.op_wr_ready : vif.op_rd_ready));
        sb.accept(op);
        ops_sent++;
        @(negedge vif.clk);
      end
    endtask

    task automatic drive_rsp();
      forever begin
        @(negedge vif.clk);
        vif.rsp_ready <= !rsp_hold && ($urandom_range(99) >= rsp_stall_percent);
        @(posedge vif.clk);
        if (vif.rsp_valid && vif.rsp_ready) begin
          sb.response(vif.rsp);
          if (vif.rsp.write) begin
            write_busy[vif.rsp.idx] = 1'b0;
          end else begin
            read_busy[vif.rsp.idx] = 1'b0;
          end
        end
      end
    endtask

    task automatic monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n) begin
          sb.sample();
        end
      end
    endtask

    // one snoop in flight, retried while rejected
    task automatic drive_snoops();
      snp_qidx_t qidx;
      qidx = '0;
      vif.snp <= '0;
      forever begin
        snoop_item_t item;
        bit done;
        @(negedge vif.clk);
        if (snoops.size() == 0) begin
          continue;
        end
        item = snoops.pop_front();
        snoop_busy = 1'b1;
        repeat (item.gap) @(negedge vif.clk);
        done = 1'b0;
        while (!done) begin
          vif.snp <= '{valid: 1'b1, op: item.op, line: item.line, qidx: qidx};
          do begin
            @(posedge vif.clk);
          end while (!vif.snp_take);
          sb.snoop_taken(item.op, item.line);
          @(negedge vif.clk);
          vif.snp <= '0;
          do begin
            @(posedge vif.clk);
          end while (!vif.snp_result.valid);
          if (vif.snp_result.qidx != qidx) begin
            fail("snoop result carries the wrong queue index");
          end
          done = !vif.snp_result.reject;
          if (!done) begin
            repeat ($urandom_range(4, 1)) @(negedge vif.clk);
          end
        end
        qidx++;
        snoop_busy = 1'b0;
      end
    endtask

    task automatic flush(int unsigned set, region_addr_t region);
      flush_result_t result;
      flush_busy = 1'b1;
      do begin
        @(negedge vif.clk);
        vif.flush <= '{valid: 1'b1, set: 8'(set), region: region};
        do begin
          @(posedge vif.clk);
        end while (!vif.flush_take);
        sb.flush_taken(set, region);
        @(negedge vif.clk);
        vif.flush <= '0;
        do begin
          @(posedge vif.clk);
        end while (!vif.flush_result.valid);
        result = vif.flush_result;
      end while (result.more);
      flush_busy = 1'b0;
    endtask

    task automatic wait_idle(int unsigned settle = 120);
      longint unsigned start;
      start = cycle;
      while ((ops.size() != 0) || (sb.open_ops() != 0) || (snoops.size() != 0) || snoop_busy ||
             flush_busy || vif.op_valid) begin
        @(posedge vif.clk);
        if (cycle - start > timeout) begin
          fail($sformatf("no progress: %0d operations open", sb.open_ops()));
          return;
        end
      end
      repeat (settle) @(posedge vif.clk);
    endtask

    // an operation waits at the port from the middle of the reset on
    task automatic reset_bank(int unsigned cycles);
      vif.rst_n <= 1'b0;
      repeat (cycles) begin
        @(posedge vif.clk);
        if (vif.op_rd_ready || vif.op_wr_ready || vif.snp_take || vif.fill_take ||
            vif.flush_take) begin
          fail("bank takes an operation in reset");
        end
      end
      push_op(1'b1, line_at(2, 7), 0);
      @(negedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    // every line read once more must show exactly the last write
    task automatic final_check();
      line_t touched[$];
      foreach (sb.lines[line]) begin
        touched.push_back(line);
      end
      rsp_stall_percent = 0;
      rsp_hold = 1'b0;
      cfg_err_percent = 0;
      cfg_hold_go = 1'b0;
      cfg_hold_ack = 1'b0;
      cfg_fill_gate = 1'b1;
      wait_idle();
      foreach (touched[i]) begin
        push_op(1'b0, touched[i], 1);
      end
      wait_idle();
    endtask


    task automatic test_smoke();
      line_t a;
      line_t b;
      a = line_at(1, 1);
      b = line_at(2, 1);
      push_op(1'b0, a);
      push_op(1'b1, a, 0, strb_t'(64'h00ff));
      push_op(1'b0, a);
      push_op(1'b1, b, 3);
      push_op(1'b0, b, 0);
      wait_idle();
      push_op(1'b0, a);
      push_op(1'b1, b, 0, strb_t'(64'hf0f0_0000));
      push_op(1'b0, b, 0);
      wait_idle();
    endtask

    // same-line operations 0, 1 and 2 cycles apart
    task automatic test_gaps();
      for (int unsigned gap = 0; gap < 3; gap++) begin
        line_t line;
        line = line_at(3, 10 + gap);
        push_op(1'b1, line, 1, strb_t'(64'h0f));
        wait_idle(5);
        push_op(1'b1, line, 0, strb_t'(64'hf0));
        push_op(1'b0, line, gap);
        push_op(1'b1, line, gap, strb_t'(64'hff00));
        push_op(1'b1, line, gap, strb_t'(64'h0ff0));
        push_op(1'b0, line, gap);
        wait_idle(5);
      end

      // a merged write against its fill, with the fill offered at each distance
      for (int unsigned gap = 0; gap < 5; gap++) begin
        line_t line;
        line = line_at(4, 20 + gap);
        cfg_fill_gate = 1'b0;
        push_op(1'b0, line, 1);
        repeat (cfg_go_max + 10) @(posedge vif.clk);
        push_op(1'b1, line, 0, strb_t'(64'h3c));
        while (ops.size() != 0) @(posedge vif.clk);
        repeat (gap) @(negedge vif.clk);
        cfg_fill_gate = 1'b1;
        push_op(1'b0, line, gap);
        wait_idle(5);
      end

      // a read behind a fill at each distance
      for (int unsigned gap = 0; gap < 5; gap++) begin
        line_t line;
        line = line_at(5, 30 + gap);
        cfg_fill_gate = 1'b0;
        push_op(1'b1, line, 1, strb_t'(64'hff));
        repeat (cfg_go_max + 10) @(posedge vif.clk);
        @(negedge vif.clk);
        cfg_fill_gate = 1'b1;
        push_op(1'b0, line, gap);
        push_op(1'b1, line, 0, strb_t'(64'hff00));
        push_op(1'b0, line, 0);
        wait_idle(5);
      end
    endtask

    // back-to-back operations on one set
    task automatic test_same_set();
      line_t line[6];
      foreach (line[i]) begin
        line[i] = line_at(6, 40 + i);
      end
      foreach (line[i]) begin
        push_op(1'(i % 2), line[i], 0, random_strb());
      end
      foreach (line[i]) begin
        push_op(1'b1, line[i], 0, random_strb());
      end
      wait_idle(5);
      for (int unsigned round = 0; round < 8; round++) begin
        foreach (line[i]) begin
          push_op(1'($urandom_range(1)), line[$urandom_range(5)], 0, random_strb());
        end
      end
      wait_idle(5);
    endtask

    function automatic list_req_queue_t writes_of(list_req_t requests[$]);
      list_req_queue_t found;
      foreach (requests[i]) begin
        if (requests[i].write) begin
          found.push_back(requests[i]);
        end
      end
      return found;
    endfunction

    // four secondaries on one tracker while the response bus stalls
    task automatic test_secondaries();
      line_t line;
      line_t others[4];
      bit writes_kept;
      line = line_at(7, 50);
      sb.watch_line = line;
      foreach (others[i]) begin
        others[i] = line_at(8 + i % 2, 60 + i);
        push_op(1'b1, others[i], 0);
      end
      wait_idle(5);
      cfg_hold_go = 1'b1;
      push_op(1'b0, line, 1);
      for (int unsigned i = 0; i < Secondaries; i++) begin
        push_op(1'b0, line, 0);
      end
      push_op(1'b1, line, 0, strb_t'(64'h1));
      push_op(1'b0, line, 0);
      while (ops.size() != 0) @(posedge vif.clk);
      rsp_hold = 1'b1;
      repeat (20) @(posedge vif.clk);
      cfg_hold_go = 1'b0;
      for (int unsigned round = 0; round < 6; round++) begin
        foreach (others[i]) begin
          push_op(1'b0, others[i], 0);
        end
      end
      repeat (cfg_go_max + 60) @(posedge vif.clk);
      rsp_hold = 1'b0;
      wait_idle(5);
      if (sb.max_list != ListDepth) begin
        fail($sformatf("longest list seen %0d", sb.max_list));
      end
      // one line answers in the order in which S2 took its requests, and its writes keep the
      // order in which the bank took them
      writes_kept = writes_of(sb.watch_decided) == writes_of(sb.watch_accepted);
      if ((sb.watch_accepted.size() != 7) || (sb.watch_answered != sb.watch_decided) ||
          !writes_kept) begin
        fail($sformatf(
             "line %h took %0d requests, S2 took %0d and %0d were answered, or out of order",
             line,
             sb.watch_accepted.size(),
             sb.watch_decided.size(),
             sb.watch_answered.size()
             ));
      end
      sb.watch_line = '1;
    endtask

    // a read of a line whose fill is offered while the read is in S1, with the response queue
    // one place short of full: the fill waits a cycle, the read joins the tracker in S2 as the
    // fill enters S0, and the fill answers both reads from the one place that it reserves
    task automatic test_rsp_window();
      line_t cached[chc_bank_pkg::RspQueueDepth-2];
      int unsigned windows;
      int unsigned deferred;
      bit watching;
      windows  = 0;
      deferred = 0;
      watching = 1'b1;
      foreach (cached[i]) begin
        cached[i] = line_at(2 + i % 2, 120 + i);
        push_op(1'b1, cached[i], 0);
      end
      wait_idle(5);
      fork
        while (watching) begin
          @(posedge vif.clk);
          deferred += vif.fill_behind_s1;
          windows += vif.join_at_fill && (vif.rsp_reserved == chc_bank_pkg::RspQueueDepth - 1);
        end
      join_none
      for (int unsigned delay = 0; delay < 8; delay++) begin
        line_t line;
        line = line_at(4, 130 + delay);
        cfg_fill_gate = 1'b0;
        push_op(1'b0, line, 1);
        repeat (cfg_go_max + 10) @(posedge vif.clk);

        // hits take all places but two, and the response bus stalls
        rsp_hold = 1'b1;
        foreach (cached[i]) begin
          push_op(1'b0, cached[i], 0);
        end
        while (ops.size() != 0) @(posedge vif.clk);
        repeat (10) @(posedge vif.clk);
        push_op(1'b0, line, 0);
        repeat (delay) @(negedge vif.clk);
        cfg_fill_gate = 1'b1;
        repeat (30) @(posedge vif.clk);
        rsp_hold = 1'b0;
        wait_idle(5);
      end
      watching = 1'b0;
      $display("response queue window: %0d fills waited on S1, %0d joins as the fill entered S0",
               deferred, windows);
      if (deferred == 0) begin
        fail("no fill was offered while a read of its line was in S1");
      end
      if (windows == 0) begin
        fail("no read joined a tracker as its fill entered S0 with one free response place");
      end
    endtask

    // a fill and snoops meeting in one bank
    task automatic test_fill_snoop();
      line_t cached [4];
      line_t missing[4];
      foreach (cached[i]) begin
        cached[i]  = line_at(9, 70 + i);
        missing[i] = line_at(10 + i % 2, 80 + i);
        push_op(1'b1, cached[i], 0);
      end
      wait_idle(5);
      cfg_fill_gate = 1'b0;
      foreach (missing[i]) begin
        push_op(1'(i % 2), missing[i], 0);
      end
      repeat (cfg_go_max + 10) @(posedge vif.clk);
      @(negedge vif.clk);
      sb.check_alternation = 1'b1;
      cfg_fill_gate = 1'b1;
      push_snoop(SnpData, cached[0]);
      push_snoop(SnpProbe, cached[1]);
      push_snoop(SnpInv, cached[2]);
      push_snoop(SnpData, cached[3]);
      wait_idle(5);
      sb.check_alternation = 1'b0;
      if (sb.contests == 0) begin
        fail("no fill met a snoop in S0");
      end

      // a snoop on the line being filled waits for the fill
      cfg_fill_gate = 1'b0;
      push_op(1'b1, missing[0], 1);
      repeat (cfg_go_max + 10) @(posedge vif.clk);
      push_snoop(SnpInv, missing[0]);
      repeat (12) @(posedge vif.clk);
      cfg_fill_gate = 1'b1;
      wait_idle(5);
      push_op(1'b0, missing[0], 1);
      wait_idle(5);
    endtask

    task automatic test_snoop_rules();
      line_t dirty;
      line_t clean;
      line_t fill_set[Ways];
      dirty = line_at(11, 90);
      clean = line_at(11, 91);
      push_op(1'b1, dirty, 0);
      push_op(1'b0, clean, 0);
      wait_idle(5);

      // every cached state against every snoop
      push_snoop(SnpProbe, dirty);
      push_snoop(SnpProbe, clean);
      push_snoop(SnpData, dirty);
      push_snoop(SnpData, clean);
      push_snoop(SnpInv, dirty);
      push_snoop(SnpInv, clean);
      push_snoop(SnpInv, line_at(11, 92));
      wait_idle(5);

      // a dirty line moving into the table with its data late
      cfg_victim_hold_max = 12;
      push_op(1'b1, dirty, 0);
      push_op(1'b1, clean, 0);
      wait_idle(5);
      foreach (fill_set[i]) begin
        fill_set[i] = line_at(11, 100 + i);
        push_op(1'b0, fill_set[i], 0);
      end
      for (int unsigned i = 0; i < 24; i++) begin
        push_snoop((i % 3 == 0) ? SnpProbe : SnpInv, (i % 2 == 0) ? dirty : clean);
      end
      wait_idle(5);
      cfg_victim_hold_max = 4;

      // trackers before and after their GO
      cfg_hold_go = 1'b1;
      push_op(1'b0, dirty, 0);
      repeat (10) @(posedge vif.clk);
      push_snoop(SnpInv, dirty);
      repeat (20) @(posedge vif.clk);
      cfg_hold_go   = 1'b0;
      cfg_fill_gate = 1'b0;
      repeat (cfg_go_max + 5) @(posedge vif.clk);
      push_snoop(SnpData, dirty);
      repeat (15) @(posedge vif.clk);
      cfg_fill_gate = 1'b1;
      wait_idle(5);
    endtask

    // every way of one set reserved
    task automatic test_all_pending();
      cfg_hold_go = 1'b1;
      for (int unsigned i = 0; i < Ways + 2; i++) begin
        push_op(1'(i % 2), line_at(12, 120 + i), 0);
      end
      push_op(1'b1, line_at(12, 120 + Ways), 0, strb_t'(64'hff));
      push_op(1'b0, line_at(12, 120 + Ways), 0);
      while (ops.size() != 0) @(posedge vif.clk);
      repeat (40) @(posedge vif.clk);
      // sixteen reserved ways, and the two later misses held back
      for (int unsigned way = 0; way < Ways; way++) begin
        if (sb.way_of(12, way).state != StP) begin
          fail($sformatf("way %0d of the full set is %s", way, sb.way_of(12, way).state.name()));
        end
      end
      if (sb.open_ops() != Ways + 4) begin
        fail($sformatf("%0d operations open on the full set", sb.open_ops()));
      end
      cfg_hold_go = 1'b0;
      wait_idle(5);
    endtask

    // a line of the home, whose eviction always needs a table entry
    function line_t home_line(int unsigned set, ref int unsigned tag);
      line_t line;
      bit local_line;
      local_line = 1'b1;
      while (local_line) begin
        line = line_at(set, tag);
        local_line = line_local(line);
        tag++;
      end
      return line;
    endfunction

    // Writes and reads wait for table entries that never free up, while WbAck is withheld.
    // The writes wait in the write park and the reads in the read park. Read hits of the same
    // bank must still be answered, each within HitWait cycles of its acceptance and all of
    // them within HitsWait cycles of being queued at the driver.
    task automatic test_park_hits();
      localparam int unsigned Hits = 12;
      localparam int unsigned Writes = 6;
      localparam int unsigned Parked = 20;
      localparam int unsigned HitWait = 16;
      localparam int unsigned HitsWait = 64;
      line_t hits[Hits];
      int unsigned full_set;
      int unsigned tag;
      longint unsigned start;
      full_set = 5;
      tag = 700;

      // lines to hit on in four other sets, and a set of dirty home lines
      foreach (hits[i]) begin
        hits[i] = home_line(i % 4, tag);
        push_op(1'b1, hits[i], 0);
      end
      for (int unsigned i = 0; i < Ways; i++) begin
        push_op(1'b1, home_line(full_set, tag), 0);
      end
      wait_idle(5);

      // four evictions take every table entry and keep it
      cfg_hold_ack = 1'b1;
      cfg_entries  = 4;
      for (int unsigned i = 0; i < cfg_entries; i++) begin
        push_op(1'b0, home_line(full_set, tag), 0);
      end
      wait_idle(5);

      // misses of the full set that need a table entry
      for (int unsigned i = 0; i < Writes; i++) begin
        push_op(1'b1, home_line(full_set, tag), 0, random_strb());
      end
      for (int unsigned i = 0; i < Parked; i++) begin
        push_op(1'b0, home_line(full_set, tag), 0);
      end
      start = cycle;
      while ((ops.size() != 0) && (cycle - start < 500)) @(posedge vif.clk);
      repeat (20) @(posedge vif.clk);
      if (ops.size() != 0) begin
        fail($sformatf("%0d operations still wait at the bank's inputs", ops.size()));
      end
      if (vif.wpark_count != Writes) begin
        fail($sformatf("write park holds %0d writes, expected %0d", vif.wpark_count, Writes));
      end
      if (vif.park_count != Parked) begin
        fail($sformatf("park holds %0d reads, expected %0d", vif.park_count, Parked));
      end

      // read hits of the same bank
      sb.timed_lines.delete();
      sb.timed_done  = 0;
      sb.timed_worst = 0;
      foreach (hits[i]) begin
        sb.timed_lines[hits[i]] = 1'b1;
        push_op(1'b0, hits[i], 0);
      end
      start = cycle;
      while ((sb.timed_done < Hits) && (cycle - start < HitsWait)) @(posedge vif.clk);
      $display("MEASURE bank_hits_beside_park %0d of %0d answered in %0d cycles, worst %0d",
               sb.timed_done, Hits, cycle - start, sb.timed_worst);
      if (sb.timed_done < Hits) begin
        fail($sformatf(
             "%0d of %0d read hits answered within %0d cycles", sb.timed_done, Hits, HitsWait));
      end else if (sb.timed_worst > HitWait) begin
        fail($sformatf(
             "a read hit took %0d cycles from its acceptance, bound %0d", sb.timed_worst, HitWait));
      end
      sb.timed_lines.delete();

      // WbAck comes back, and everything that waited completes
      cfg_hold_ack = 1'b0;
      cfg_entries  = TableEntries;
      wait_idle();
    endtask

    // Read misses of sets whose ways are all dirty wait for a table entry until the park holds
    // one read for every read slot of the port. Nothing can leave while the table offers no
    // spare, so the park must stay full for FullHold cycles. Once the spare returns, every read
    // must be answered exactly once with its line's data within AnswerWait cycles.
    task automatic test_park_full();
      localparam int unsigned ParkDepth = chc_bank_pkg::ParkDepth;
      localparam int unsigned FirstSet = 8;
      localparam int unsigned DirtySets = 8;
      localparam int unsigned FillWait = 2000;
      localparam int unsigned FullHold = 200;
      localparam int unsigned AnswerWait = 4000;
      line_t expected[ParkDepth];
      int unsigned reads_before;
      int unsigned peak;
      int unsigned full_cycles;
      int unsigned held;
      int unsigned answered;
      int unsigned tag;
      bit watching;
      longint unsigned start;
      longint unsigned answer_cycles;
      peak = 0;
      full_cycles = 0;
      answered = 0;
      tag = 800;
      watching = 1'b1;

      // every way of the dirty sets written
      for (int unsigned set = FirstSet; set < FirstSet + DirtySets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          push_op(1'b1, line_at(set, tag), 0);
          tag++;
        end
      end
      wait_idle(5);
      for (int unsigned set = FirstSet; set < FirstSet + DirtySets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (sb.way_of(set, way).state != StM) begin
            fail($sformatf(
                 "way %0d of set %0d is %s, not M", way, set, sb.way_of(set, way).state.name()));
          end
        end
      end

      // park depth and answers, seen on every edge
      reads_before = sb.reads_done;
      fork
        while (watching) begin
          @(posedge vif.clk);
          if (vif.park_count > peak) begin
            peak = vif.park_count;
          end
          if (vif.park_count == ParkDepth) begin
            full_cycles++;
          end
          answered = sb.reads_done - reads_before;
        end
      join_none

      // the table offers no spare, and one read miss per read slot
      cfg_entries = 0;
      for (int unsigned i = 0; i < ParkDepth; i++) begin
        push_op(1'b0, line_at(FirstSet + i % DirtySets, tag), 0);
        tag++;
      end
      start = cycle;
      while ((vif.park_count != ParkDepth) && (cycle - start < FillWait)) @(posedge vif.clk);
      if (vif.park_count != ParkDepth) begin
        fail($sformatf(
             "park peaked at %0d reads of %0d within %0d cycles", peak, ParkDepth, FillWait));
      end
      foreach (expected[i]) begin
        if (!sb.reads[i].valid) begin
          fail($sformatf("read slot %0d is not open with the park full", i));
        end
        expected[i] = sb.reads[i].line;
      end

      // nothing can leave, so the park must stay full
      held = 0;
      repeat (FullHold) begin
        @(posedge vif.clk);
        held += (vif.park_count == ParkDepth);
      end
      if (held != FullHold) begin
        fail($sformatf("park full for %0d of %0d cycles without a spare", held, FullHold));
      end

      // the spare returns, and every read is answered once
      cfg_entries = TableEntries;
      start = cycle;
      while ((answered < ParkDepth) && (cycle - start < AnswerWait)) @(posedge vif.clk);
      answer_cycles = cycle - start;
      repeat (20) @(posedge vif.clk);
      watching = 1'b0;
      $display(
          "MEASURE bank_park_full peak %0d, full %0d cycles, %0d of %0d answered in %0d cycles",
          peak, full_cycles, answered, ParkDepth, answer_cycles);
      // the scoreboard checks the data of each answer and fails an answer to an idle slot
      foreach (expected[i]) begin
        if (sb.reads[i].valid) begin
          fail($sformatf("read slot %0d of line %h never answered", i, expected[i]));
        end
      end
      if (answered != ParkDepth) begin
        fail($sformatf(
             "%0d of %0d parked reads answered within %0d cycles", answered, ParkDepth, AnswerWait
             ));
      end
      wait_idle();
    endtask

    // One tracker serves a read miss whose list is full, so further reads of its line sleep in
    // the read park, while write misses wait in the write park for want of a spare. The fill of
    // that line wakes both parks and frees the tracker, and every tracker is offered from then
    // on, with read hits queued behind. Whenever the write park head and a woken read park head
    // can both go with the read park's turn due over the write park and a new operation's turn
    // due over the read park, the read park head must be picked.
    task automatic test_park_turn();
      localparam int unsigned FillSet = 2;
      localparam int unsigned FirstWriteSet = 4;
      localparam int unsigned FirstHitSet = 10;
      localparam int unsigned HitSets = 4;
      localparam int unsigned Sleepers = 6;
      localparam int unsigned Hits = 12;
      localparam int unsigned Writes = chc_bank_pkg::TrackerWaitLimit + 2;
      localparam int unsigned SetupWait = 2000;
      localparam int unsigned FillWait = 500;
      localparam int unsigned DrainWait = 5000;
      line_t fill_line;
      line_t hits[Hits];
      int unsigned tag;
      int unsigned in_case;
      int unsigned park_picks;
      int unsigned wrong_picks;
      longint unsigned first_wrong;
      longint unsigned start;
      bit watching;
      bit in_turn;
      tag = 900;
      in_case = 0;
      park_picks = 0;
      wrong_picks = 0;
      first_wrong = 0;
      watching = 1'b1;

      // lines that the new reads will hit on
      foreach (hits[i]) begin
        hits[i] = line_at(FirstHitSet + i % HitSets, tag);
        tag++;
        push_op(1'b1, hits[i], 0);
      end
      wait_idle(5);

      // the S0 case, seen on every edge
      fork
        while (watching) begin
          @(posedge vif.clk);
          in_turn = !vif.snp_req && !vif.fill_req && vif.wpark_req && vif.park_req &&
              !vif.park_head_spare && vif.prefer_park && vif.new_can && vif.prefer_new;
          if (in_turn) begin
            in_case++;
            if (vif.pick_park && !vif.pick_wpark && !vif.pick_new) begin
              park_picks += vif.advance;
            end else begin
              if (wrong_picks == 0) begin
                first_wrong = cycle;
              end
              wrong_picks++;
            end
          end
        end
      join_none

      // one tracker, taken by a read miss and its full list, and held without a grant
      cfg_hold_go = 1'b1;
      cfg_trackers = 1;
      fill_line = line_at(FillSet, tag);
      tag++;
      for (int unsigned i = 0; i < ListDepth + Sleepers; i++) begin
        push_op(1'b0, fill_line, 0);
      end

      // write misses find no spare, and at least four of them wait in the write park
      for (int unsigned i = 0; i < Writes; i++) begin
        push_op(1'b1, line_at(FirstWriteSet + i, tag), 0, random_strb());
        tag++;
      end
      start = cycle;
      while (((vif.park_count != Sleepers) ||
              (vif.wpark_count < chc_bank_pkg::TrackerWaitLimit)) &&
             (cycle - start < SetupWait)) begin
        @(posedge vif.clk);
      end
      repeat (20) @(posedge vif.clk);
      if (vif.park_count != Sleepers) begin
        fail($sformatf("park holds %0d reads, expected %0d", vif.park_count, Sleepers));
      end
      if (vif.wpark_count < chc_bank_pkg::TrackerWaitLimit) begin
        fail($sformatf("write park holds %0d writes", vif.wpark_count));
      end

      // the grant comes, the fill is taken and the hits queue behind it
      cfg_hold_go = 1'b0;
      start = cycle;
      while (!vif.fill_take && (cycle - start < FillWait)) @(posedge vif.clk);
      if (!vif.fill_take) begin
        fail($sformatf("no fill taken within %0d cycles of the grant", FillWait));
      end
      foreach (hits[i]) begin
        push_op(1'b0, hits[i], 0);
      end

      // the fill frees its tracker in S2, and every tracker is offered from the same edge
      while ((vif.trk_update.cmd != TrkFillRetire) && (cycle - start < FillWait)) begin
        @(posedge vif.clk);
      end
      if (vif.trk_update.cmd != TrkFillRetire) begin
        fail($sformatf("the fill freed no tracker within %0d cycles of the grant", FillWait));
      end
      cfg_trackers = Trackers;

      // everything drains
      start = cycle;
      while (((ops.size() != 0) || (sb.open_ops() != 0)) && (cycle - start < DrainWait)) begin
        @(posedge vif.clk);
      end
      if ((ops.size() != 0) || (sb.open_ops() != 0)) begin
        fail($sformatf(
             "%0d operations queued and %0d open after %0d cycles",
             ops.size(),
             sb.open_ops(),
             DrainWait
             ));
      end
      repeat (20) @(posedge vif.clk);
      watching = 1'b0;
      $display("MEASURE bank_park_turn %0d cycles in the case, %0d park picks, %0d other picks",
               in_case, park_picks, wrong_picks);
      if (in_case == 0) begin
        fail("the read park's turn over both the write park and new reads was never reached");
      end
      if (wrong_picks != 0) begin
        fail($sformatf(
             "%0d cycles in the case picked other than the park head, first at cycle %0d",
             wrong_picks,
             first_wrong
             ));
      end
      wait_idle();
    endtask

    // every way of a set written with a dirty home line
    task automatic dirty_set(int unsigned set, ref int unsigned tag);
      for (int unsigned way = 0; way < Ways; way++) begin
        push_op(1'b1, home_line(set, tag), 0);
      end
    endtask

    // WbAck is withheld, and every table entry is taken by an eviction of the full set
    task automatic hold_table(int unsigned set, ref int unsigned tag);
      cfg_hold_ack = 1'b1;
      cfg_entries  = 4;
      for (int unsigned i = 0; i < cfg_entries; i++) begin
        push_op(1'b0, home_line(set, tag), 0);
      end
      wait_idle(5);
    endtask

    // More write misses than there are tracker waiters wait for table entries that never free
    // up, while WbAck is withheld. Write hits of the same bank to lines held M and E must still
    // be answered, each within HitWait cycles of its acceptance and all of them within HitsWait
    // cycles of being queued at the driver.
    task automatic test_write_park_hits();
      localparam int unsigned Hits = 12;
      localparam int unsigned Writes = 10;
      localparam int unsigned FullSet = 5;
      localparam int unsigned SetupWait = 500;
      localparam int unsigned HitWait = 16;
      localparam int unsigned HitsWait = 64;
      line_t hits[Hits];
      int unsigned tag;
      longint unsigned start;
      tag = 1000;

      // lines held M (written) and E (read under an exclusive grant) in four other sets
      cfg_grant_s_percent = 0;
      foreach (hits[i]) begin
        hits[i] = home_line(i % 4, tag);
        push_op(i % 2 == 0, hits[i], 0);
      end
      dirty_set(FullSet, tag);
      wait_idle(5);
      cfg_grant_s_percent = 30;
      foreach (hits[i]) begin
        if (sb.state_of(hits[i]) != ((i % 2 == 0) ? StM : StE)) begin
          fail($sformatf("hit line %h is %s", hits[i], sb.state_of(hits[i]).name()));
        end
      end
      hold_table(FullSet, tag);

      // write misses of the full set that need a table entry
      for (int unsigned i = 0; i < Writes; i++) begin
        push_op(1'b1, home_line(FullSet, tag), 0, random_strb());
      end
      start = cycle;
      while (((ops.size() != 0) || (vif.wpark_count != Writes)) && (cycle - start < SetupWait)) begin
        @(posedge vif.clk);
      end
      if (ops.size() != 0) begin
        fail($sformatf("%0d operations still wait at the bank's inputs", ops.size()));
      end
      if (vif.wpark_count != Writes) begin
        fail($sformatf("write park holds %0d writes, expected %0d", vif.wpark_count, Writes));
      end

      // write hits of the same bank
      sb.timed_lines.delete();
      sb.timed_done  = 0;
      sb.timed_worst = 0;
      foreach (hits[i]) begin
        sb.timed_lines[hits[i]] = 1'b1;
        push_op(1'b1, hits[i], 0, random_strb());
      end
      start = cycle;
      while ((sb.timed_done < Hits) && (cycle - start < HitsWait)) @(posedge vif.clk);
      $display("MEASURE bank_write_hits_beside_park %0d of %0d answered in %0d cycles, worst %0d",
               sb.timed_done, Hits, cycle - start, sb.timed_worst);
      if (sb.timed_done < Hits) begin
        fail($sformatf(
             "%0d of %0d write hits answered within %0d cycles", sb.timed_done, Hits, HitsWait));
      end else if (sb.timed_worst > HitWait) begin
        fail($sformatf(
             "a write hit took %0d cycles from its acceptance, bound %0d", sb.timed_worst, HitWait
             ));
      end
      sb.timed_lines.delete();
      foreach (hits[i]) begin
        if (sb.state_of(hits[i]) != StM) begin
          fail($sformatf("written hit line %h is %s", hits[i], sb.state_of(hits[i]).name()));
        end
      end
      if (vif.wpark_count != Writes) begin
        fail($sformatf("write park holds %0d writes after the hits", vif.wpark_count));
      end

      // WbAck comes back, and everything that waited completes
      cfg_hold_ack = 1'b0;
      cfg_entries  = TableEntries;
      wait_idle();
    endtask

    // Writes of three lines of a full set wait in the write park, the first of each line for a
    // table entry and the rest behind it, with misses of other lines and reads of the first
    // line among them. Once the table frees up, the first line's list fills, so some of its
    // writes wait for the fill after leaving the park while younger ones wait behind them. The
    // writes of the first line must be decided in the order the bank took them, and every read
    // and the final reads must match that order.
    task automatic test_write_park_order();
      localparam int unsigned Lines = 3;
      localparam int unsigned PerLine = 8;
      localparam int unsigned Others = 6;
      localparam int unsigned FullSet = 7;
      localparam int unsigned SetupWait = 800;
      line_t line[Lines];
      list_req_t accepted[$];
      list_req_t decided[$];
      int unsigned tag;
      int unsigned behind;
      longint unsigned start;
      bit watching;
      tag = 1100;
      behind = 0;
      watching = 1'b1;
      dirty_set(FullSet, tag);
      wait_idle(5);
      hold_table(FullSet, tag);
      foreach (line[i]) begin
        line[i] = home_line(FullSet, tag);
      end
      sb.watch_line = line[0];
      sb.watch_accepted.delete();
      sb.watch_decided.delete();
      fork
        while (watching) begin
          @(posedge vif.clk);
          behind += vif.write_behind;
        end
      join_none

      for (int unsigned round = 0; round < PerLine; round++) begin
        foreach (line[i]) begin
          push_op(1'b1, line[i], 0, (round % 2 == 0) ? '1 : random_strb());
        end
        if (round % 3 == 1) begin
          push_op(1'b0, line[0], 0);
        end
        if (round < Others) begin
          push_op(1'b1, home_line(FullSet, tag), 0, random_strb());
        end
      end
      start = cycle;
      while ((ops.size() != 0) && (cycle - start < SetupWait)) @(posedge vif.clk);
      repeat (20) @(posedge vif.clk);
      if (ops.size() != 0) begin
        fail($sformatf("%0d operations still wait at the bank's inputs", ops.size()));
      end
      if (vif.wpark_count != Lines * PerLine + Others) begin
        fail($sformatf(
             "write park holds %0d writes, expected %0d", vif.wpark_count, Lines * PerLine + Others
             ));
      end

      // the table frees up
      cfg_hold_ack = 1'b0;
      cfg_entries  = TableEntries;
      wait_idle();
      watching = 1'b0;
      foreach (sb.watch_accepted[i]) begin
        if (sb.watch_accepted[i].write) begin
          accepted.push_back(sb.watch_accepted[i]);
        end
      end
      foreach (sb.watch_decided[i]) begin
        if (sb.watch_decided[i].write) begin
          decided.push_back(sb.watch_decided[i]);
        end
      end
      $display("MEASURE bank_write_park_order %0d writes of the line decided, %0d rejected behind",
               decided.size(), behind);
      if ((accepted.size() != PerLine) || (decided.size() != PerLine)) begin
        fail($sformatf(
             "%0d writes of the line taken and %0d decided, expected %0d",
             accepted.size(),
             decided.size(),
             PerLine
             ));
      end else begin
        foreach (accepted[i]) begin
          if (decided[i] != accepted[i]) begin
            fail($sformatf(
                 "write %0d of the line decided as write entry %0d, taken as %0d",
                 i,
                 decided[i].idx,
                 accepted[i].idx
                 ));
          end
        end
      end
      if (behind == 0) begin
        fail("no write was rejected behind a parked write of its line");
      end
      sb.watch_line = '1;
    endtask

    function automatic bit dut_head_behind();
      return tb_bank.u_dut.u_wpark.head_behind_q;
    endfunction

    // every write-burst entry holds a write of one line of a full set while the table is held
    task automatic test_write_park_full();
      localparam int unsigned FullSet = 7;
      localparam int unsigned Writes = 128;
      int unsigned tag;
      line_t line;
      longint unsigned start;
      line_t other;
      bit saw_behind_full;
      tag   = 1200;
      other = home_line(3, tag);
      push_op(1'b0, other, 0);
      dirty_set(FullSet, tag);
      wait_idle(5);
      hold_table(FullSet, tag);
      line = home_line(FullSet, tag);
      for (int unsigned i = 0; i < Writes; i++) begin
        push_op(1'b1, line, 0, random_strb());
      end
      start = cycle;
      while ((vif.wpark_count != Writes) && (cycle - start < 3000)) @(posedge vif.clk);
      $display("MEASURE park %0d writes after %0d cycles, head behind %0d", vif.wpark_count,
               cycle - start, vif.write_behind);
      repeat (50) @(posedge vif.clk);
      $display("MEASURE ops left %0d", ops.size());
      // an invalidation of another line of the bank wakes the sleeping oldest write, which
      // leaves, is rejected again and goes back to the last place
      push_snoop(SnpInv, other, 0);
      repeat (50) @(posedge vif.clk);
      $display("MEASURE after the wake: park %0d writes, head behind %0d", vif.wpark_count,
               dut_head_behind());
      saw_behind_full = (vif.wpark_count == Writes) && dut_head_behind();
      cfg_hold_ack = 1'b0;
      cfg_entries = TableEntries;
      start = cycle;
      while ((vif.wpark_count != 0) && (cycle - start < 20000)) @(posedge vif.clk);
      $display("MEASURE after WbAck returns: park %0d writes after %0d cycles", vif.wpark_count,
               cycle - start);
      if (vif.wpark_count != 0) fail("write park never drains");
      if (!saw_behind_full) fail("the park never filled with its head behind an older write");
      wait_idle();
    endtask


    // write misses wait in the park for table entries, and snoops invalidate other lines of the
    // bank now and then, while read hits of the bank are timed
    task automatic test_write_park_wake_hits();
      localparam int unsigned FullSet = 7;
      localparam int unsigned Writes = 100;
      localparam int unsigned Victims = 24;
      localparam int unsigned Hits = 16;
      localparam int unsigned HitBound = 64;
      int unsigned wakes;
      int unsigned tag;
      line_t victims[Victims];
      line_t hits[Hits];
      longint unsigned start;
      tag = 1300;
      cfg_grant_s_percent = 0;
      foreach (hits[i]) begin
        hits[i] = home_line(i % 4, tag);
        push_op(1'b0, hits[i], 0);
      end
      foreach (victims[i]) begin
        victims[i] = home_line(8 + i % 8, tag);
        push_op(1'b0, victims[i], 0);
      end
      dirty_set(FullSet, tag);
      wait_idle(5);
      hold_table(FullSet, tag);
      for (int unsigned i = 0; i < Writes; i++) begin
        push_op(1'b1, home_line(FullSet, tag), 0, random_strb());
      end
      start = cycle;
      while ((vif.wpark_count != Writes) && (cycle - start < 3000)) @(posedge vif.clk);
      $display("MEASURE park %0d writes", vif.wpark_count);
      sb.timed_lines.delete();
      sb.timed_done  = 0;
      sb.timed_worst = 0;
      foreach (hits[i]) sb.timed_lines[hits[i]] = 1'b1;
      // one invalidation every 60 cycles, and a read hit every 8 cycles
      fork
        foreach (victims[i]) begin
          push_snoop(SnpInv, victims[i], 0);
          wakes++;
          repeat (60) @(posedge vif.clk);
        end
      join_none
      for (int unsigned round = 0; round < 8; round++) begin
        foreach (hits[i]) push_op(1'b0, hits[i], 8);
      end
      start = cycle;
      while ((sb.timed_done < 8 * Hits) && (cycle - start < 4000)) @(posedge vif.clk);
      $display("MEASURE read hits beside a waking write park: %0d of %0d in %0d cycles, worst %0d",
               sb.timed_done, 8 * Hits, cycle - start, sb.timed_worst);
      if (sb.timed_done < 8 * Hits) fail("read hits did not all complete beside the write park");
      if (sb.timed_worst > HitBound)
        fail($sformatf(
             "read hit took %0d cycles beside a waking write park, bound %0d",
             sb.timed_worst,
             HitBound
             ));
      if (wakes == 0) fail("no invalidation reached the bank while the hits ran");
      sb.timed_lines.delete();
      cfg_hold_ack = 1'b0;
      cfg_entries  = TableEntries;
      wait_idle();
    endtask

    // writes of a few lines per set stream into sets of dirty lines while the table offers few
    // entries, so parked writes of a line leave while a younger write of the line waits at the
    // park's head and while new writes of the line are probed in S1, one right behind another.
    // Each meeting must be reached, a leave must never meet a rotation of its line, and the
    // scoreboard and the final reads check the order of the writes of every line
    task automatic test_write_park_leave();
      localparam int unsigned FirstSet = 8;
      localparam int unsigned DirtySets = 4;
      localparam int unsigned LinesPerSet = 24;
      localparam int unsigned MaxRounds = 40;
      localparam int unsigned RoundOps = 60;
      line_t pool[$];
      int unsigned tag;
      int unsigned rotations;
      int unsigned kept;
      int unsigned probes;
      int unsigned pushes;
      int unsigned rounds;
      bit watching;
      tag = 1200;
      rotations = 0;
      kept = 0;
      probes = 0;
      pushes = 0;
      watching = 1'b1;
      for (int unsigned set = FirstSet; set < FirstSet + DirtySets; set++) begin
        dirty_set(set, tag);
        for (int unsigned i = 0; i < LinesPerSet; i++) begin
          pool.push_back(home_line(set, tag));
        end
      end
      wait_idle(5);
      fork
        while (watching) begin
          @(posedge vif.clk);
          rotations += vif.leave_meets_rotation;
          kept += vif.leave_meets_kept_head;
          probes += vif.leave_meets_probe;
          pushes += vif.push_meets_probe;
        end
      join_none

      cfg_entries = 3;
      cfg_spare_gap_percent = 30;
      cfg_victim_hold_max = 6;
      rounds = 0;
      while ((rounds < MaxRounds) && ((kept == 0) || (probes == 0) || (pushes == 0))) begin
        for (int unsigned i = 0; i < RoundOps; i++) begin
          line_t target;
          target = pool[$urandom_range(pool.size()-1)];
          repeat ($urandom_range(
              4, 2
          )) begin
            push_op(1'b1, target, 0, random_strb());
          end
          if ($urandom_range(7) == 0) begin
            push_op(1'b0, target, 0);
          end
          while (ops.size() > 12) @(posedge vif.clk);
        end
        rounds++;
      end
      wait_idle();
      watching = 1'b0;
      cfg_entries = TableEntries;
      cfg_spare_gap_percent = 0;
      cfg_victim_hold_max = 4;
      $display(
          "MEASURE bank_write_park_leave %0d rounds, leave meets kept head %0d, %s %0d, %s %0d, %s %0d",
          rounds, kept, "leave meets rotation", rotations, "leave meets probe", probes,
          "push meets probe", pushes);
      if (kept == 0) begin
        fail("a leave never met a kept head of its line");
      end
      if (rotations != 0) begin
        fail($sformatf(
             "%0d leaves met a rotation of their line, which the kept head rules out", rotations));
      end
      if (probes == 0) begin
        fail("a leave never met a probe of its line");
      end
      if (pushes == 0) begin
        fail("a push never met a probe of its line");
      end
    endtask

    task automatic test_flush();
      region_addr_t region;
      line_t other_window;
      int unsigned set;
      set = 13;
      region = line_region_addr(line_at(set, 0));
      other_window = line_t'(1) << (LineAddrWidth - 1);
      for (int unsigned i = 0; i < 12; i++) begin
        push_op(i % 3 == 0, line_at(set, i), 0);
      end

      // same region bits in another window, which a flush of region must keep
      for (int unsigned i = 0; i < 4; i++) begin
        push_op(i % 2 == 0, line_at(set, 40 + 2 * i) | other_window, 0);
      end
      wait_idle(5);
      flush(set, region);
      flush(set, region + 1'b1);
      flush(set, line_region_addr(line_at(set, 1)));
      flush(set, line_region_addr(line_at(set, 40) | other_window));
      for (int unsigned i = 0; i < 6; i++) begin
        push_op(1'b0, line_at(set, i), 0);
      end
      wait_idle(5);
      cfg_entries = 2;
      cfg_victim_hold_max = 10;
      for (int unsigned i = 0; i < 12; i++) begin
        push_op(1'b1, line_at(set, 20 + i), 0);
      end
      wait_idle(5);
      flush(set, line_region_addr(line_at(set, 20)));
      cfg_entries = TableEntries;
      cfg_victim_hold_max = 4;
      wait_idle(5);
    endtask

    task automatic test_errors();
      line_t line[6];
      foreach (line[i]) begin
        line[i] = line_at(14, 140 + i);
      end
      cfg_err_percent = 100;
      foreach (line[i]) begin
        push_op(1'(i % 2), line[i], 0, random_strb());
        push_op(1'b0, line[i], 0);
      end
      wait_idle(5);
      cfg_err_percent = 0;
      foreach (line[i]) begin
        push_op(1'b0, line[i], 0);
        push_op(1'b1, line[i], 0, random_strb());
      end
      wait_idle(5);
      if (sb.errs_seen < 12) begin
        fail($sformatf("only %0d error responses", sb.errs_seen));
      end
    endtask

    task automatic random_traffic(int unsigned count, int unsigned hot_lines,
                                  int unsigned hot_sets);
      hot.delete();
      for (int unsigned i = 0; i < hot_lines; i++) begin
        hot.push_back(line_at(i % hot_sets, 200 + i));
      end
      for (int unsigned i = 0; i < count; i++) begin
        line_t line;
        line = hot[$urandom_range(hot.size()-1)];
        push_op($urandom_range(2) == 0, line, ($urandom_range(3) == 0) ? $urandom_range(3) : 0,
                random_strb());
        if ($urandom_range(99) < 4) begin
          push_snoop(snp_op_e'($urandom_range(2)), hot[$urandom_range(hot.size()-1)],
                     $urandom_range(5));
        end
        while (ops.size() > 8) @(posedge vif.clk);
        if ($urandom_range(999) < 3 && !flush_busy) begin
          flush_busy = 1'b1;
          fork
            flush($urandom_range(hot_sets - 1), line_region_addr(line));
          join_none
        end
      end
    endtask

    // same-line operations back to back while spares come and go
    task automatic test_order();
      line_t line[6];
      foreach (line[i]) begin
        line[i] = line_at(15, 300 + i);
      end
      cfg_trackers = 8;
      cfg_entries = 3;
      cfg_spare_gap_percent = 50;
      cfg_victim_hold_max = 8;
      rsp_stall_percent = 20;
      for (int unsigned i = 0; i < 1500; i++) begin
        line_t target;
        target = line[$urandom_range(5)];
        push_op(1'b1, target, 0, random_strb());
        push_op(1'($urandom_range(1)), target, $urandom_range(1), random_strb());
        if ($urandom_range(3) == 0) begin
          push_op(1'b0, line_at(15, 400 + $urandom_range(40)), 0);
        end
        while (ops.size() > 8) @(posedge vif.clk);
      end
      wait_idle();
      cfg_trackers = Trackers;
      cfg_entries = TableEntries;
      cfg_spare_gap_percent = 0;
      cfg_victim_hold_max = 4;
    endtask

    // read hits on rotating sets, with the response bus always ready
    task automatic test_hit_rate();
      int unsigned count;
      longint unsigned start;
      real rate;
      count = 2000;
      for (int unsigned set = 0; set < sets; set++) begin
        push_op(1'b1, line_at(set, 500), 0);
        push_op(1'b0, line_at(set, 501), 0);
      end
      wait_idle(5);
      for (int unsigned i = 0; i < count; i++) begin
        push_op(1'b0, line_at(i % sets, 500 + (i / sets) % 2), 0);
      end
      while (sb.reads_done == 0 || ops.size() == count) @(posedge vif.clk);
      start = cycle;
      begin
        int unsigned done_before;
        done_before = sb.reads_done;
        while (sb.reads_done < done_before + count - 1) @(posedge vif.clk);
      end
      rate = real'(count - 1) / real'(cycle - start);
      $display("MEASURE bank_read_hits %0.3f TARGET 0.950 %s", rate,
               (rate >= 0.95) ? "PASS" : "FAIL");
      if (rate < 0.95) begin
        fail("read hits below one per cycle");
      end
      wait_idle(5);
    endtask

    task automatic test_random();
      cfg_trackers = 12;
      cfg_entries = 8;
      cfg_spare_gap_percent = 10;
      cfg_err_percent = 2;
      cfg_offer_skip_percent = 20;
      cfg_victim_hold_max = 6;
      rsp_stall_percent = 30;
      random_traffic(3000, 40, 2);
      wait_idle();
      cfg_trackers = Trackers;
      cfg_entries = TableEntries;
      cfg_spare_gap_percent = 0;
      cfg_err_percent = 0;
      cfg_offer_skip_percent = 0;
      rsp_stall_percent = 60;
      random_traffic(2000, 24, 3);
      wait_idle();
    endtask

    function int way_holding(line_t line);
      int unsigned set;
      set = sb.set_of(line);
      for (int unsigned way = 0; way < Ways; way++) begin
        if ((sb.way_of(set, way).state != StI) && (sb.way_of(set, way).line == line)) begin
          return way;
        end
      end
      return -1;
    endfunction

    task automatic settle_line(line_t line);
      wait_idle(5);
      while (sb.state_of(line) == StP) @(posedge vif.clk);
    endtask

    task automatic wait_open(int unsigned open);
      while ((ops.size() != 0) || vif.op_valid || (sb.open_ops() > open)) @(posedge vif.clk);
      repeat (5) @(posedge vif.clk);
    endtask

    task automatic wait_snoops();
      while ((snoops.size() != 0) || snoop_busy) @(posedge vif.clk);
      repeat (5) @(posedge vif.clk);
    endtask

    function logic [Ways-1:0] unreserved(int unsigned set);
      logic [Ways-1:0] eligible;
      for (int unsigned way = 0; way < Ways; way++) begin
        eligible[way] = sb.way_of(set, way).state != StP;
      end
      return eligible;
    endfunction

    function line_t model_victim(plru_model plru, int unsigned set);
      bit decided;
      return sb.way_of(set, plru.victim(unreserved(set), decided)).line;
    endfunction

    function line_t pick_resident(int unsigned set);
      int unsigned way;
      line_state_e state;
      do begin
        way   = $urandom_range(Ways - 1);
        state = sb.way_of(set, way).state;
      end while (!(state inside {StS, StE, StM}));
      return sb.way_of(set, way).line;
    endfunction

    // with operations held open, a write to a shared line would open one more
    task automatic plru_hit(plru_model plru, line_t line, int unsigned open = 0);
      int way;
      bit write;
      way = way_holding(line);
      if (way < 0) begin
        fail($sformatf("line %h is not cached for a hit", line));
        return;
      end
      write = $urandom_range(1) && ((open == 0) || (sb.state_of(line) != StS));
      push_op(write, line, 0, random_strb());
      if (open == 0) begin
        settle_line(line);
      end else begin
        wait_open(open);
      end
      plru.touch(way);
    endtask

    task automatic plru_miss(plru_model plru, line_t line, bit settle);
      int unsigned set;
      logic [Ways-1:0] eligible;
      bit full;
      bit decided;
      int unsigned expected;
      int way;
      set  = sb.set_of(line);
      full = 1'b1;
      for (int unsigned w = 0; w < Ways; w++) begin
        full &= sb.way_of(set, w).state != StI;
      end
      eligible = unreserved(set);
      expected = plru.victim(eligible, decided);

      push_op(1'($urandom_range(1)), line, 0, random_strb());
      while (way_holding(line) < 0) @(posedge vif.clk);
      way = way_holding(line);

      if (full && decided) begin
        plru_checks++;
        if (way != int'(expected)) begin
          fail($sformatf(
               "miss on %h in set %0d took way %0d, expected way %0d (eligible %h)",
               line,
               set,
               way,
               expected,
               eligible
               ));
        end
        if ((eligible == '1) && plru.recently_touched(way)) begin
          fail($sformatf("miss on %h evicted way %0d, one of the last four touched", line, way));
        end
      end
      plru.touch(way);
      if (settle) begin
        settle_line(line);
      end
    endtask

    task automatic plru_rounds(plru_model plru, int unsigned set, ref int unsigned tag,
                               input int unsigned rounds);
      for (int unsigned round = 0; round < rounds; round++) begin
        int unsigned hits;
        hits = $urandom_range(3);
        repeat (hits) begin
          plru_hit(plru, sb.way_of(set, $urandom_range(Ways - 1)).line);
        end
        plru_miss(plru, line_at(set, tag), 1'b1);
        tag++;
      end
    endtask

    // victims of one set against the tree model
    task automatic test_plru_victim();
      plru_model plru;
      int unsigned set;
      int unsigned tag;
      int unsigned order[Ways];
      line_t held[$];
      set  = 5;
      tag  = 600;
      plru = new();

      // fill the set
      for (int unsigned i = 0; i < Ways; i++) begin
        plru_miss(plru, line_at(set, tag), 1'b1);
        tag++;
      end

      // every way hit once in a random order, so every node is known
      foreach (order[i]) begin
        order[i] = i;
      end
      for (int unsigned i = Ways - 1; i > 0; i--) begin
        int unsigned j;
        int unsigned swap;
        j = $urandom_range(i);
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      foreach (order[i]) begin
        plru_hit(plru, sb.way_of(set, order[i]).line);
      end

      plru_rounds(plru, set, tag, 24);

      // an upgrade, misses and a refilled invalid way while GO is held
      cfg_hold_go = 1'b1;
      for (int unsigned pass = 0; pass < 2; pass++) begin
        line_t line;

        // the ways taken are the current victims, so a missed touch always moves the next one
        // a snoop may or may not touch its way, but the next access touches the same way
        line = model_victim(plru, set);
        if (sb.state_of(line) != StS) begin
          push_snoop(SnpData, line);
          wait_snoops();
        end
        push_op(1'b1, line, 0, random_strb());
        while (sb.state_of(line) != StP) @(posedge vif.clk);
        plru.touch(way_holding(line));
        held.push_back(line);
        repeat (4) @(posedge vif.clk);
        plru_miss(plru, line_at(set, tag), 1'b0);
        held.push_back(line_at(set, tag));
        tag++;
        repeat (4) @(posedge vif.clk);

        line = model_victim(plru, set);
        push_snoop(SnpInv, line);
        wait_snoops();
        plru_miss(plru, line_at(set, tag), 1'b0);
        held.push_back(line_at(set, tag));
        tag++;
        repeat (4) @(posedge vif.clk);
        plru_hit(plru, pick_resident(set), held.size());
        plru_miss(plru, line_at(set, tag), 1'b0);
        held.push_back(line_at(set, tag));
        tag++;
        repeat (4) @(posedge vif.clk);
      end
      cfg_hold_go = 1'b0;

      // fills come back in tracker order, and each one touches its way
      while (held.size() != 0) begin
        @(posedge vif.clk);
        if (vif.tag_obs.valid && (vif.tag_obs.state inside {StS, StE, StM})) begin
          foreach (held[i]) begin
            if (held[i] == vif.tag_obs.line) begin
              plru.touch(int'(vif.tag_obs.way));
              held.delete(i);
              break;
            end
          end
        end
      end
      wait_idle(5);

      plru_rounds(plru, set, tag, 16);
      if (plru_checks < 40) begin
        fail($sformatf("only %0d victims checked", plru_checks));
      end
    endtask

    task automatic test_reset();
      rsp_stall_percent = 20;
      random_traffic(300, 20, 2);
      repeat (5) @(posedge vif.clk);
      ops.delete();
      snoops.delete();
      while (snoop_busy || flush_busy) @(posedge vif.clk);
      reset_bank(3);

      // open operations are lost with the bank, but the one being offered stays
      foreach (read_busy[i]) begin
        if (sb.reads[i].valid) begin
          read_busy[i] = 1'b0;
        end
      end
      foreach (write_busy[i]) begin
        if (sb.writes[i].valid) begin
          write_busy[i] = 1'b0;
        end
      end
      sb.reset_state();

      // the bank takes nothing until its sets are walked
      begin
        int unsigned walk;
        walk = 0;
        while (!vif.init_done) begin
          if (vif.op_rd_ready || vif.op_wr_ready || vif.snp_take || vif.fill_take ||
              vif.flush_take) begin
            fail("bank takes an operation before its init walk ends");
          end
          @(posedge vif.clk);
          walk++;
        end
        if (walk < sets) begin
          fail($sformatf("init walk took %0d cycles for %0d sets", walk, sets));
        end
      end
      random_traffic(300, 20, 2);
      wait_idle();
    endtask

    task automatic run(string name);
      vif.rsp_ready <= 1'b0;
      vif.snp <= '0;
      vif.flush <= '0;
      vif.op_valid <= 1'b0;
      fork
        drive_ops();
        drive_rsp();
        monitor();
        drive_snoops();
      join_none
      // an operation offered in the first cycle after reset waits for the init walk
      push_op(1'b0, line_at(0, 1), 0);
      wait (vif.init_done);
      wait_idle(5);
      fork
        begin
          case (name)
            "smoke": test_smoke();
            "gaps": test_gaps();
            "same_set": test_same_set();
            "secondaries": test_secondaries();
            "fill_snoop": test_fill_snoop();
            "rsp_window": test_rsp_window();
            "snoop_rules": test_snoop_rules();
            "all_pending": test_all_pending();
            "park_hits": test_park_hits();
            "park_full": test_park_full();
            "park_turn": test_park_turn();
            "write_park_hits": test_write_park_hits();
            "write_park_order": test_write_park_order();
            "write_park_leave": test_write_park_leave();
            "write_park_full": test_write_park_full();
            "write_park_wake_hits": test_write_park_wake_hits();
            "flush": test_flush();
            "errors": test_errors();
            "order": test_order();
            "hit_rate": test_hit_rate();
            "random": test_random();
            "reset": test_reset();
            "plru_victim": test_plru_victim();
            default: fail($sformatf("unknown test %s", name));
          endcase
          final_check();
        end
        begin
          repeat (int'(timeout)) @(posedge vif.clk);
          fail("watchdog");
        end
      join_any
      disable fork;
      $display(
          "reads %0d writes %0d errors %0d snoops %0d rejected %0d evictions %0d flush steps %0d",
          sb.reads_done, sb.writes_done, sb.errs_seen, sb.snoops_done, sb.snoop_rejects,
          sb.evictions, sb.flushes_done);
      if (errors == 0) begin
        $display("TEST %s PASSED", name);
      end else begin
        $display("TEST %s FAILED (%0d errors)", name, errors);
        $error("test failed");
      end
    endtask
  endclass

endpackage
