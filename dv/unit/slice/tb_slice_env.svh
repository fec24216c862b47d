typedef enum int {
  EvBackInval,
  EvRecall,
  EvStale,
  EvGoErr,
  EvBackInvalEvict,
  EvChained,
  EvHostProbe,
  EvHostInval,
  EvSetLocked,
  EvTableFull,
  EvKinds
} evt_kind_e;

function automatic string evt_name(int kind);
  case (kind)
    EvBackInval: return "back_inval";
    EvRecall: return "recall";
    EvStale: return "stale";
    EvGoErr: return "go_err";
    EvBackInvalEvict: return "back_inval_evict";
    EvChained: return "chained";
    EvHostProbe: return "host_probe";
    EvHostInval: return "host_inval";
    EvSetLocked: return "set_locked";
    default: return "table_full";
  endcase
endfunction

typedef struct {
  home_err_e cause;
  int dev;
  addr_t addr;
  bit check_dev;
} err_record_t;

typedef struct {
  longint cycle;
  int region;
  owner_t owner;
} owner_change_t;

typedef struct {
  longint cycle;
  logic [Devices-1:0] masked;
} mask_change_t;

typedef struct {
  walk_step_t step;
  bit more;
  longint accepted;
  longint done;
} walk_eval_t;

// a back-invalidation or recall announced on evt_o whose snoop has not been matched yet
class internal_record;
  longint cycle;
  bit recall;
  int sets[$];
  bit consumed;
  int unsigned user_set;
  longint user_limit;

  function bit covers(int unsigned set);
    if (sets.size() == 0) begin
      return 1'b1;
    end
    foreach (sets[i]) begin
      if (sets[i] == set) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

class slice_env;
  virtual tb_slice_if vif;
  string name;
  int unsigned seed;
  slice_rng rng;
  slice_cfg cfg;
  int unsigned sf_sets;
  int unsigned set_bits;
  int unsigned slice_index;
  window_base_t base;
  longint now;
  int unsigned errors;
  bit resetting;
  bit started;
  longint release_cycle;
  longint init_cycle;

  slice_device devices[Devices];
  slice_memory memory;

  // reference model
  slice_line lines[line_t];
  slice_line set_lines[int][$];
  longint set_frees[int][$];
  slice_op by_txn[int];
  slice_op dev_reads[Devices][int];
  slice_op dev_evicts[Devices][int];
  slice_op host_reads[int];
  slice_op host_writes[int];
  slice_op pop_at[longint];
  int unsigned serial;
  internal_record internals[$];
  int latency;
  longint chained_pending[$];
  slice_op chain_checks[$];
  slice_op all_ops[$];

  // host port
  host_op_t host_q[$];
  int unsigned host_gap;
  bit host_read_busy[HostReads];
  bit host_write_busy[HostWrites];

  // region unit
  logic [Devices-1:0] masked;
  owner_change_t owner_changes[$];
  mask_change_t mask_changes[$];
  walk_step_t walk_q[$];
  bit walk_busy;
  bit walk_sent;
  walk_step_t walk_cur;
  longint walk_accept;
  int unsigned walk_steps;
  int unsigned walk_mores;
  int unsigned walk_recalls;
  longint walk_last_done;
  walk_eval_t walk_evals[$];
  bit claim_open;
  region_addr_t claim_region;
  longint claim_cycle;
  longint claim_quiet_since;

  // offers in progress, one per lane
  logic [Devices-1:0] rsp_offer;
  home_rsp_t rsp_last[Devices];
  data_t rsp_data_last[Devices];
  logic [Devices-1:0] snp_offer;
  snp_msg_t snp_last[Devices];
  slice_op snp_lane_op[Devices];
  slice_op snp_op;

  // a snoop leaves lane by lane; per transaction index, the operation of the snoop under way,
  // the lanes that offered it and its entry in the snoop log
  slice_op snp_open_op[int];
  logic [Devices-1:0] snp_open_lanes[int];
  int snp_open_log[int];
  bit host_rsp_offer;
  host_rsp_t host_rsp_last;

  // observation
  int unsigned evt_count[EvKinds];
  int unsigned evt_expect[EvKinds];
  err_record_t errs_seen[$];
  err_record_t errs_expected[$];
  int unsigned gos;
  int unsigned go_errs;
  int unsigned wbacks;
  int unsigned host_done;
  int unsigned mem_reads;
  int unsigned mem_writes;
  int unsigned snoops_sent;
  int unsigned ops_done;
  int unsigned ops_taken;
  int unsigned internals_done;
  int unsigned txn_127;
  int unsigned stray_srsps;
  int unsigned sharer_data;
  int unsigned masked_serves;
  int unsigned overtakes;
  int unsigned dropped_evictions;
  int unsigned unsent_host_snoops[EvKinds];
  int unsigned dropped_reads;
  int unsigned early_reads;
  int unsigned walk_wait;
  int unsigned walk_wait_max;

  // logs for directed checks
  home_snp_t snoop_log[$];
  home_rsp_t answer_log[$];

  // link stalls set by a test
  bit rsp_block[Devices];
  bit snp_block[Devices];

  bit trace;

  // traffic
  bit traffic;
  bit host_traffic;
  line_t hot[$];
  line_t host_hot[$];

  function new(virtual tb_slice_if vif, string name, int unsigned seed, int unsigned sf_sets,
               int unsigned slice_index);
    this.vif = vif;
    this.name = name;
    this.seed = seed;
    this.sf_sets = sf_sets;
    this.slice_index = slice_index;
    set_bits = tb_log2(sf_sets);
    rng = new(seed);
    cfg = new();
    memory = new();
    base = 17'h00005;
    latency = -1;
    trace = $test$plusargs("TRACE");
    for (int d = 0; d < Devices; d++) begin
      devices[d] = new(d);
    end
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= 40) begin
      $display("ERROR cycle %0d: %s", now, message);
    end
  endfunction

  // lines and contexts

  function slice_line line_of(line_t line);
    if (!lines.exists(line)) begin
      slice_line l;
      l = new(line, tb_set_of(line, set_bits));
      l.stored = memory.read(line);
      l.value = l.stored;
      lines[line] = l;
      set_lines[l.set].push_back(l);
    end
    return lines[line];
  endfunction

  function int unsigned set_count(int unsigned set);
    int unsigned count = 0;
    if (set_lines.exists(set)) begin
      slice_line group[$];
      group = set_lines[set];
      foreach (group[i]) begin
        if (group[i].held()) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // back-invalidations announced for a set whose victim the model has not seen yet
  function int unsigned unmatched_in_set(int unsigned set);
    int unsigned count = 0;
    foreach (internals[i]) begin
      if (!internals[i].consumed && !internals[i].recall && internals[i].covers(set)) begin
        count++;
      end
    end
    return count;
  endfunction

  function void show_set(int unsigned set);
    if (set_lines.exists(set)) begin
      slice_line group[$];
      group = set_lines[set];
      foreach (group[i]) begin
        if (group[i].held() || group[i].queue.size() != 0) begin
          show_line(group[i]);
        end
      end
    end
  endfunction

  // lines of a set whose decision the model has taken ahead of the slice
  function int unsigned uncertain_in_set(int unsigned set, slice_op except);
    int unsigned count = 0;
    if (set_lines.exists(set)) begin
      slice_line group[$];
      group = set_lines[set];
      foreach (group[i]) begin
        slice_line l;
        l = group[i];
        foreach (l.queue[k]) begin
          if (l.queue[k] != except && l.queue[k].planned && !l.queue[k].committed) begin
            count++;
            break;
          end
        end
      end
    end
    return count;
  endfunction

  function int unsigned frees_since(int unsigned set, longint cycle);
    int unsigned count = 0;
    if (set_frees.exists(set)) begin
      longint group[$];
      group = set_frees[set];
      foreach (group[i]) begin
        if (group[i] >= cycle) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  function void set_presence(slice_line l, logic [Devices-1:0] presence, bit excl);
    if (l.held() && presence == '0) begin
      set_frees[l.set].push_back(now);
      if (set_frees[l.set].size() > 64) begin
        void'(set_frees[l.set].pop_front());
      end
    end
    l.presence = presence;
    l.excl = excl && (presence != '0);
  endfunction

  function bit line_home(line_t line);
    if (!line_in_window(line, base)) begin
      return 1'b1;
    end
    return vif.owner_table[line_region(line)] == OwnerHome;
  endfunction

  function context_t context_of(line_t line);
    context_t ctx;
    ctx.home_owned = line_home(line);
    ctx.masked = masked;
    return ctx;
  endfunction

  // every owner and mask that the decide stage may have used since a cycle
  function void contexts_since(line_t line, longint since, ref context_t list[$]);
    bit owners[2];
    logic [Devices-1:0] masks[$];
    owners[0] = 1'b0;
    owners[1] = 1'b0;
    owners[line_home(line)] = 1'b1;
    if (line_in_window(line, base)) begin
      foreach (owner_changes[i]) begin
        if (owner_changes[i].cycle >= since && owner_changes[i].region == line_region(line)) begin
          owners[owner_changes[i].owner == OwnerHome] = 1'b1;
        end
      end
    end
    masks.push_back(masked);
    foreach (mask_changes[i]) begin
      if (mask_changes[i].cycle >= since) begin
        masks.push_back(mask_changes[i].masked);
      end
    end
    list.delete();
    for (int o = 0; o < 2; o++) begin
      if (owners[o]) begin
        foreach (masks[m]) begin
          context_t ctx;
          bit seen_before = 1'b0;
          ctx.home_owned = o[0];
          ctx.masked = masks[m];
          foreach (list[k]) begin
            if (list[k] == ctx) begin
              seen_before = 1'b1;
            end
          end
          if (!seen_before) begin
            list.push_back(ctx);
          end
        end
      end
    end
  endfunction

  function logic [Devices-1:0] masked_recently();
    logic [Devices-1:0] any;
    any = masked;
    foreach (mask_changes[i]) begin
      if (mask_changes[i].cycle >= now - 4) begin
        any |= mask_changes[i].masked;
      end
    end
    return any;
  endfunction

  // the lanes seen so far of a snoop, which the plan must name; the lanes still due are
  // checked as the snoop is granted and answered
  function bit mask_ok(logic [Devices-1:0] planned, logic [Devices-1:0] seen);
    return (seen != '0) && ((seen & ~planned) == '0);
  endfunction

  function void set_owner(int region, owner_t owner);
    if (trace) begin
      $display("%0d: owner of region %0d is %b", now, region, owner);
    end
    owner_changes.push_back('{cycle: now, region: region, owner: vif.owner_table[region]});
    vif.owner_table[region] = owner;
  endfunction

  function void set_masked(logic [Devices-1:0] value);
    if (trace) begin
      $display("%0d: masked %b", now, value);
    end
    if (value != masked) begin
      mask_changes.push_back('{cycle: now, masked: masked});
      masked = value;
      recheck_all();
    end
  endfunction

  // operations that a change of the masks may have completed
  function void recheck_all();
    foreach (lines[key]) begin
      slice_op ops[$];
      ops = lines[key].queue;
      foreach (ops[i]) begin
        try_finish(ops[i]);
      end
    end
  endfunction

  function void expect_err(home_err_e cause, int dev, addr_t addr, bit check_dev);
    errs_expected.push_back('{cause: cause, dev: dev, addr: addr, check_dev: check_dev});
  endfunction

  // decisions

  // the S2 rule for an operation against the filter state of its line
  function void plan_op(slice_op op, context_t ctx);
    slice_line l;
    logic [Devices-1:0] holders;
    logic [Devices-1:0] others;
    logic [Devices-1:0] presence;
    bit excl;
    bit new_excl;
    int req;
    l = line_of(op.line);
    op.clear_plan();
    op.planned = 1'b1;
    op.plan_cycle = now;
    op.ctx = ctx;
    op.snap_presence = l.presence;
    op.snap_excl = l.excl;
    holders = l.presence & ~ctx.masked;
    excl = l.excl && (holders != '0);
    if ((l.presence & ctx.masked) != '0 && op.dev >= 0 && !ctx.masked[op.dev]) begin
      masked_serves++;
    end
    presence = holders;
    new_excl = excl;
    req = op.dev;
    // the slice discards a request of a device whose link fell even when its decision came first
    if (req >= 0) begin
      op.discard = ctx.masked[req] || devices[req].down;
    end
    case (op.kind)
      OpRdShared, OpRdOwn: begin
        if (!ctx.home_owned) begin
          op.refused = 1'b1;
          op.answer = AnsGoErr;
          return;
        end
        if ((op.kind == OpRdShared) ? holders[req] : (excl && holders[req])) begin
          op.held_err = 1'b1;
          holders[req] = 1'b0;
          if (holders == '0) begin
            excl = 1'b0;
          end
        end
        others = holders & ~(Devices'(1) << req);
        op.answer = AnsGo;
        op.memory_source = 1'b1;
        if (op.kind == OpRdShared) begin
          op.grant = (others != '0) ? GrantS : GrantE;
          if (others != '0 && excl) begin
            op.snoop_planned = 1'b1;
            op.snoop_op = SnpData;
            op.snoop_mask = others;
            op.owner = tb_one_dev(others);
            op.write_plan = WriteOwner;
          end
          presence = others | (Devices'(1) << req);
          new_excl = others == '0;
        end else begin
          op.grant = GrantE;
          if (others != '0) begin
            op.snoop_planned = 1'b1;
            op.snoop_op = SnpInv;
            op.snoop_mask = others;
            if (excl) begin
              op.owner = tb_one_dev(others);
              op.write_plan = WriteOwner;
            end
          end
          presence = Devices'(1) << req;
          new_excl = 1'b1;
        end
        if (op.discard) begin
          presence[req] = 1'b0;
        end
      end
      OpDirtyEvict, OpCleanEvict: begin
        op.answer = AnsWbAck;
        if (op.kind == OpDirtyEvict && holders[req] && excl) begin
          op.write_plan = WriteEvict;
        end else if (!(op.kind == OpCleanEvict && holders[req])) begin
          op.stale = 1'b1;
        end
        presence[req] = 1'b0;
        if (presence == '0) begin
          new_excl = 1'b0;
        end
      end
      OpHostRead: begin
        if (!ctx.home_owned) begin
          op.refused = 1'b1;
          op.answer = AnsHostErr;
          return;
        end
        op.answer = AnsHostRead;
        op.memory_source = 1'b1;
        if (excl) begin
          op.snoop_planned = 1'b1;
          op.snoop_op = SnpProbe;
          op.snoop_mask = holders;
          op.owner = tb_one_dev(holders);
          op.write_plan = WriteOwner;
        end
        presence = l.presence;
        new_excl = l.excl;
      end
      OpHostWrite: begin
        if (!ctx.home_owned) begin
          op.refused = 1'b1;
          op.answer = AnsHostErr;
          return;
        end
        op.answer = AnsHostWrite;
        op.write_plan = WriteHost;
        if (holders != '0) begin
          op.snoop_planned = 1'b1;
          op.snoop_op = SnpInv;
          op.snoop_mask = holders;
          if (excl) begin
            op.owner = tb_one_dev(holders);
          end
        end
        presence = '0;
        new_excl = 1'b0;
      end
      default: ;
    endcase
    set_presence(l, presence, new_excl);
  endfunction

  function void unplan(slice_op op);
    slice_line l;
    l = line_of(op.line);
    // a refusal leaves the filter alone and may have been decided out of order
    if (!op.refused) begin
      l.presence = op.snap_presence;
      l.excl = op.snap_excl;
    end
    op.clear_plan();
  endfunction

  // a request for a line that a device owns, and has owned for long enough that no decide stage
  // can have seen the home as owner, is refused whatever is ahead of it on the line
  function bit sure_refusal(slice_op op);
    context_t list[$];
    if (!(op.is_read() || op.is_host())) begin
      return 1'b0;
    end
    contexts_since(op.line, now - 6, list);
    foreach (list[i]) begin
      if (list[i].home_owned) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void commit(slice_op op);
    op.committed = 1'b1;
    op.commit_cycle = now;
    if (op.direct && !op.refused) begin
      fail($sformatf("%s decided at once while an earlier transaction on its line is live",
                     op.describe()));
    end
    if (trace) begin
      $display("%0d: commit %s: %s", now, op.describe(), plan_text(op));
    end
    if (op.stale) begin
      evt_expect[EvStale]++;
      if (trace) begin
        $display("%0d: stale %s", now, op.describe());
      end
    end
    if (op.refused && op.is_read()) begin
      evt_expect[EvGoErr]++;
    end
    if (op.held_err) begin
      expect_err(ErrReqHeld, op.dev, tb_addr(op.line), 1'b1);
    end
    if (op.snoop_planned && op.kind == OpHostRead) begin
      evt_expect[EvHostProbe]++;
    end
    if (op.snoop_planned && op.kind == OpHostWrite) begin
      evt_expect[EvHostInval]++;
    end
  endfunction

  function bit fits(slice_op op, seen_e seen, snp_op_e snoop, logic [Devices-1:0] mask,
                    answer_e answer, grant_e grant);
    case (seen)
      SeenSnoop:
      return op.snoop_planned && !op.snoop_seen && (snoop == op.snoop_op) &&
          mask_ok(op.snoop_mask, mask);
      SeenRead: return op.memory_source && !op.ar_seen && !op.refused;
      SeenWrite:
      return !op.aw_seen && !op.refused &&
          ((op.write_plan inside {WriteEvict, WriteHost}) ||
           (op.write_plan == WriteOwner && op.snoop_data_valid));
      default: begin
        case (answer)
          AnsGoErr: return op.answer == AnsGoErr || (op.answer == AnsGo && op.r_err);
          AnsHostErr: return op.answer == AnsHostErr || (op.answer == AnsHostRead && op.r_err);
          AnsGo:
          return op.answer == AnsGo && grant == op.grant && (!op.r_err || op.snoop_data_valid);
          default: return answer == op.answer;
        endcase
      end
    endcase
  endfunction

  function string plan_text(slice_op op);
    string text;
    if (!op.planned) begin
      return "not decided";
    end
    case (op.answer)
      AnsGo: text = (op.grant == GrantE) ? "GO-E" : "GO-S";
      AnsGoErr: text = "GO_ERR";
      AnsWbAck: text = op.stale ? "stale WbAck" : "WbAck";
      AnsHostRead: text = "host read data";
      AnsHostWrite: text = "host write";
      AnsHostErr: text = "SLVERR";
      default: text = "nothing";
    endcase
    if (op.snoop_planned) begin
      text = {text, $sformatf(" after %s to %b", op.snoop_op.name(), op.snoop_mask)};
    end
    return text;
  endfunction

  // all the work of an operation but its answer: snoops, memory read and write
  function bit work_done(slice_op op);
    logic [Devices-1:0] gone;
    gone = masked_recently();
    if (!op.planned) begin
      return 1'b0;
    end
    if (op.snoop_planned && !op.snoop_seen && !op.discard && ((op.snoop_mask & ~gone) != '0)) begin
      return 1'b0;
    end
    if (op.snoop_seen && (((op.snoop_left | op.srsp_wait) & ~gone) != '0)) begin
      return 1'b0;
    end
    if (op.ar_seen && !op.r_seen) begin
      return 1'b0;
    end
    if (op.read_due() && !op.ar_seen && !op.discard && op.answer_due()) begin
      return 1'b0;
    end
    if (op.aw_seen && !(op.w_seen && op.b_seen)) begin
      return 1'b0;
    end
    if (op.write_due() && !op.aw_seen) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // a transaction keeps later operations on its line waiting until it ends, that is until its
  // work is done and its answer has left toward the device. A refusal and a stale eviction are
  // answered at once without a transaction, and a host response is no link message, so those
  // answers may leave after later operations have started.
  function bit blocking(slice_op op);
    if (!op.planned || op.is_internal() || (op.discard && !op.committed)) begin
      return 1'b1;
    end
    if (op.is_device() && op.answer_due() && !op.answered && !op.refused && !op.stale) begin
      return 1'b1;
    end
    return !work_done(op);
  endfunction

  function bit clear_ahead(slice_line l, slice_op op);
    foreach (l.queue[i]) begin
      if (l.queue[i] == op) begin
        return 1'b1;
      end
      if (blocking(l.queue[i])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function slice_op first_blocking(slice_line l, slice_op op);
    foreach (l.queue[i]) begin
      if (l.queue[i] == op) begin
        return null;
      end
      if (blocking(l.queue[i])) begin
        return l.queue[i];
      end
    end
    return null;
  endfunction

  // the operation that line activity belongs to; uncommitted operations of a device gone down
  // that the activity does not fit were discarded by the slice
  function slice_op open_for(slice_line l, seen_e seen, snp_op_e snoop, logic [Devices-1:0] mask);
    slice_op op;
    op = first_open(l);
    while (op != null && op.discard && !op.committed && op.planned &&
           !fits(op, seen, snoop, mask, AnsNone, GrantS)) begin
      drop(op);
      op = first_open(l);
    end
    return op;
  endfunction

  function slice_op first_open(slice_line l);
    foreach (l.queue[i]) begin
      if (blocking(l.queue[i]) || (l.queue[i].discard && !l.queue[i].committed)) begin
        return l.queue[i];
      end
    end
    return null;
  endfunction

  function void show_line(slice_line l);
    string held = "";
    for (int d = Devices - 1; d >= 0; d--) begin
      held = {held, devices[d].evict_of.exists(l.line) ? "v" :
              devices[d].state_of(l.line).name().substr(2, 2)};
    end
    $display("  line %h set %0d presence %b%s, devices %s, %0d in order, last end %0d", l.line,
             l.set, l.presence, l.excl ? " exclusive" : "", held, l.queue.size(), l.last_end);
    foreach (l.queue[i]) begin
      $display("    %s: %s, popped %0d, chained %0d behind %0d, committed %0d, blocking %0d",
               l.queue[i].describe(), plan_text(l.queue[i]), l.queue[i].pop_cycle,
               l.queue[i].chained, l.queue[i].behind_known, l.queue[i].committed,
               blocking(l.queue[i]));
    end
  endfunction

  // decide every operation of the line that nothing blocks any more
  function void advance(slice_line l);
    foreach (l.queue[i]) begin
      if (!l.queue[i].planned) begin
        l.queue[i].ahead_end = now;
        plan_op(l.queue[i], context_of(l.line));
        // the decide stage discards a request of a masked device, and the rest moves up
        if (l.queue[i].discard) begin
          drop(l.queue[i]);
          return;
        end
      end
      if (blocking(l.queue[i])) begin
        break;
      end
    end
  endfunction

  // uncommitted operations of a device gone down can end without a trace
  function void drop_discarded(slice_line l, slice_op op);
    while (l.queue.size() > 1 && l.queue[0] != op && l.queue[0].discard && !l.queue[0].committed
           && !l.queue[0].snoop_seen && !l.queue[0].ar_seen && !l.queue[0].aw_seen) begin
      drop(l.queue[0]);
    end
  endfunction

  // an operation of a device gone down that the slice discarded without a trace
  function void drop(slice_op op);
    slice_line l;
    bit later_planned = 1'b0;
    bit after = 1'b0;
    l = line_of(op.line);
    foreach (l.queue[i]) begin
      if (after && l.queue[i].planned) begin
        later_planned = 1'b1;
      end
      if (l.queue[i] == op) begin
        after = 1'b1;
      end
    end
    // a later decision already built on this one keeps it; it touched only the masked device
    if (op.planned && !op.committed && !later_planned) begin
      unplan(op);
    end
    if (op.is_evict()) begin
      dropped_evictions++;
    end else if (op.is_read()) begin
      dropped_reads++;
    end
    if (trace) begin
      $display("%0d: dropped %s", now, op.describe());
    end
    op.planned = 1'b1;
    op.committed = 1'b1;
    finish(op);
  endfunction

  // port activity of an operation: order on its line and fit with its decision
  function bit evidence(slice_op op, seen_e seen, snp_op_e snoop, logic [Devices-1:0] mask,
                        answer_e answer, grant_e grant, string what);
    slice_line l;
    slice_op ahead;
    context_t list[$];
    l = line_of(op.line);
    drop_discarded(l, op);
    ahead = op.bypass ? null : first_blocking(l, op);
    // a refusal answered past the operations ahead of it, decided on a device owner
    if (ahead != null && !op.planned && seen == SeenAnswer &&
        (answer == AnsGoErr || answer == AnsHostErr) && (op.is_read() || op.is_host())) begin
      contexts_since(op.line, op.pop_cycle - 6, list);
      foreach (list[i]) begin
        if (!list[i].home_owned && ahead != null) begin
          plan_op(op, list[i]);
          op.bypass = 1'b1;
          ahead = null;
        end
      end
    end
    if (op.done || ahead != null) begin
      fail($sformatf("%s for %s while %s is ahead on the line", what, op.describe(),
                     (ahead != null) ? ahead.describe() : "nothing"));
      return 1'b0;
    end
    foreach (l.queue[i]) begin
      if (l.queue[i] == op) begin
        break;
      end
      if (!l.queue[i].answered && l.queue[i].answer_due() && !op.overtook) begin
        op.overtook = 1'b1;
        overtakes++;
      end
    end
    if (!op.planned) begin
      op.ahead_end = now;
      plan_op(op, context_of(op.line));
    end
    if (fits(op, seen, snoop, mask, answer, grant)) begin
      if (!op.committed) begin
        commit(op);
      end
      return 1'b1;
    end
    // another owner or mask seen by the decide stage, as long as the activity so far fits it
    if (!op.committed || replannable(op)) begin
      context_t first;
      bit was_committed;
      first = op.ctx;
      was_committed = op.committed;
      contexts_since(op.line, op.plan_cycle - 6, list);
      foreach (list[i]) begin
        if (list[i] != first) begin
          unplan(op);
          plan_op(op, list[i]);
          if (fits(op, seen, snoop, mask, answer, grant) && history_fits(op)) begin
            if (!was_committed) begin
              commit(op);
            end
            return 1'b1;
          end
        end
      end
      unplan(op);
      plan_op(op, first);
    end
    fail($sformatf("%s for %s, but the filter state (presence %b%s) gives %s", what,
                   op.describe(), op.snap_presence, op.snap_excl ? " exclusive" : "",
                   plan_text(op)));
    if (trace) begin
      show_line(l);
    end
    return 1'b0;
  endfunction

  // a committed decision can still be exchanged while no snoop response has changed the line
  // and no later operation was decided on top of it
  function bit replannable(slice_op op);
    slice_line l;
    bit after;
    l = line_of(op.line);
    if (op.snoop_seen || op.answered) begin
      return 1'b0;
    end
    after = 1'b0;
    foreach (l.queue[i]) begin
      if (after && l.queue[i].planned) begin
        return 1'b0;
      end
      if (l.queue[i] == op) begin
        after = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function bit history_fits(slice_op op);
    if (op.ar_seen && !op.memory_source) begin
      return 1'b0;
    end
    if (op.aw_seen && op.write_plan == WriteNone) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void try_finish(slice_op op);
    if (op.done || !op.planned) begin
      return;
    end
    if (op.committed && work_done(op) && (op.answered || !op.answer_due())) begin
      finish(op);
    end else begin
      advance(line_of(op.line));
    end
  endfunction

  function void finish(slice_op op);
    slice_line l;
    int position = -1;
    l = line_of(op.line);
    op.done = 1'b1;
    foreach (l.queue[i]) begin
      if (l.queue[i] == op) begin
        position = i;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("%s ends twice", op.describe()));
    end else begin
      l.queue.delete(position);
    end
    l.last_end = now;
    if (op.txn >= 0 && by_txn.exists(op.txn) && by_txn[op.txn] == op) begin
      by_txn.delete(op.txn);
    end
    if (op.is_device()) begin
      if (op.is_evict()) begin
        if (dev_evicts[op.dev].exists(op.tag) && dev_evicts[op.dev][op.tag] == op) begin
          dev_evicts[op.dev].delete(op.tag);
        end
      end else if (dev_reads[op.dev].exists(op.tag) && dev_reads[op.dev][op.tag] == op) begin
        dev_reads[op.dev].delete(op.tag);
      end
    end else if (op.is_internal()) begin
      internals_done++;
    end
    // a host snoop whose device was masked before the decide stage may never have been decided
    if (op.is_host() && op.snoop_planned && !op.snoop_seen) begin
      unsent_host_snoops[op.kind == OpHostRead ? EvHostProbe : EvHostInval]++;
    end
    ops_done++;
    advance(l);
  endfunction

  // a popped message enters the line's order
  function void enqueue(slice_op op);
    slice_line l;
    l = line_of(op.line);
    if (trace) begin
      $display("%0d: pop %s", now, op.describe());
    end
    op.pop_cycle = now;
    pop_at[now] = op;
    ops_taken++;
    all_ops.push_back(op);
    // an uncommitted operation of a device gone down may not exist in the slice at all
    op.behind_known = 1'b0;
    foreach (l.queue[i]) begin
      if (blocking(l.queue[i]) && !(l.queue[i].discard && !l.queue[i].committed)) begin
        op.behind_known = 1'b1;
      end
    end
    if (first_blocking(l, null) != null && sure_refusal(op)) begin
      l.queue.push_back(op);
      plan_op(op, context_of(op.line));
      op.bypass = 1'b1;
    end else if (first_blocking(l, null) == null) begin
      int unsigned count;
      op.ahead_end = l.last_end;
      count = set_count(l.set);
      l.queue.push_back(op);
      plan_op(op, context_of(op.line));
      op.takes_way = op.snap_presence == '0 && l.held();
      op.set_before = count;
      op.unmatched_before = unmatched_in_set(l.set);
      if (op.discard) begin
        drop(op);
      end
    end else begin
      l.queue.push_back(op);
    end
    chain_checks.push_back(op);
  endfunction

  // back-invalidations and recalls

  function internal_record internal_for(slice_line l, home_snp_t snp);
    slice_op head;
    logic [Devices-1:0] presence;
    longint limit;
    if (snp.msg.op != SnpInv) begin
      return null;
    end
    head = null;
    foreach (l.queue[i]) begin
      if (l.queue[i].committed && blocking(l.queue[i])) begin
        return null;
      end
      if (!l.queue[i].committed && !(l.queue[i].planned && l.queue[i].refused)) begin
        head = l.queue[i];
        break;
      end
    end
    // the filter as it was before decisions that the model took ahead of the slice
    presence = (head != null && head.planned) ? head.snap_presence : l.presence;
    if (presence == '0 || !mask_ok(presence & ~masked, snp.mask)) begin
      return null;
    end
    if (head != null) begin
      if (head.committed || head.behind_known || head.is_internal()) begin
        return null;
      end
      // the head was decided at its pop unless it was chained behind something unseen
      if (latency >= 0 && !head.chained && head.pop_cycle < now - latency) begin
        return null;
      end
      // a chain in the cycle its predecessor ended, whose own snoop this can be
      if (head.ahead_end >= head.pop_cycle - 3 && head.planned &&
          fits(head, SeenSnoop, snp.msg.op, snp.mask, AnsNone, GrantS)) begin
        return null;
      end
    end
    foreach (internals[i]) begin
      if (!internals[i].consumed && internals[i].recall && internals[i].covers(l.set) &&
          claim_open && line_in_window(l.line, base) &&
          line_region_addr(l.line) == claim_region) begin
        return internals[i];
      end
    end
    // a record whose set is known goes first, one of a woken waiter can be for any set. The
    // snoops of back-invalidations can leave out of order, so the youngest record that fits is
    // taken, which leaves the older ones to lines whose waiters need them.
    limit = (head == null) ? now : head.pop_cycle;
    for (int open_set = 0; open_set < 2; open_set++) begin
      for (int i = internals.size() - 1; i >= 0; i--) begin
        if (!internals[i].consumed && !internals[i].recall && internals[i].covers(l.set) &&
            ((internals[i].sets.size() == 0) == open_set[0]) && internals[i].cycle <= limit) begin
          internals[i].user_set = l.set;
          internals[i].user_limit = limit;
          return internals[i];
        end
      end
    end
    // a record taken earlier by a victim that another record serves as well is handed over
    foreach (internals[i]) begin
      if (internals[i].consumed && !internals[i].recall && internals[i].covers(l.set) &&
          internals[i].cycle <= limit) begin
        foreach (internals[k]) begin
          if (!internals[k].consumed && !internals[k].recall &&
              internals[k].covers(internals[i].user_set) &&
              internals[k].cycle <= internals[i].user_limit) begin
            internals[k].consumed = 1'b1;
            internals[k].user_set = internals[i].user_set;
            internals[k].user_limit = internals[i].user_limit;
            internals[i].user_set = l.set;
            internals[i].user_limit = limit;
            internals[i].consumed = 1'b0;
            return internals[i];
          end
        end
      end
    end
    return null;
  endfunction

  function slice_op start_internal(slice_line l, home_snp_t snp, internal_record record);
    slice_op op;
    logic [Devices-1:0] holders;
    int unsigned count;
    int position;
    op = new(serial++, record.recall ? OpRecall : OpBackInval, l.line);
    // the recall or back-invalidation goes ahead of the first decision the model took early;
    // refusals need no filter state and keep their place
    position = l.queue.size();
    foreach (l.queue[i]) begin
      if (!l.queue[i].committed && !(l.queue[i].planned && l.queue[i].refused)) begin
        position = i;
        break;
      end
    end
    for (int i = l.queue.size() - 1; i >= position; i--) begin
      if (l.queue[i].planned && !l.queue[i].refused) begin
        unplan(l.queue[i]);
      end
    end
    count = set_count(l.set);
    if (!record.recall &&
        count + frees_since(l.set, record.cycle - 2) + uncertain_in_set(l.set, null) < SfWays)
        begin
      fail($sformatf("back-invalidation of %h in set %0d, which held %0d lines", l.line, l.set,
                     count));
      if (trace) begin
        show_set(l.set);
      end
    end
    holders = l.presence & ~masked;
    op.planned = 1'b1;
    op.committed = 1'b1;
    op.plan_cycle = now;
    op.commit_cycle = now;
    op.pop_cycle = now;
    op.snap_presence = l.presence;
    op.snap_excl = l.excl;
    op.snoop_planned = 1'b1;
    op.snoop_op = SnpInv;
    op.snoop_mask = holders;
    op.write_plan = WriteOwner;
    if (l.excl) begin
      op.owner = tb_one_dev(holders);
    end
    set_presence(l, '0, 1'b0);
    l.queue.insert(position, op);
    all_ops.push_back(op);
    record.consumed = 1'b1;
    evt_expect[record.recall ? EvRecall : EvBackInval]++;
    if (record.recall) begin
      walk_recalls++;
    end
    return op;
  endfunction

  // driving the slice's inputs

  function void drive_idle();
    vif.link_down = '0;
    vif.req_valid = '0;
    vif.req = '0;
    vif.srsp_valid = '0;
    vif.srsp = '0;
    vif.rsp_allow = '0;
    vif.fdat_allow = '0;
    vif.snp_allow = '0;
    vif.host_valid = 1'b0;
    vif.host = '0;
    vif.host_rsp_ready = 1'b0;
    vif.walk_valid = 1'b0;
    vif.walk = '0;
    vif.claim_valid = 1'b0;
    vif.claim_region = '0;
    vif.dev_masked = '1;
    vif.mem_aw_ready = 1'b0;
    vif.mem_w_ready = 1'b0;
    vif.mem_b_valid = 1'b0;
    vif.mem_b = '0;
    vif.mem_ar_ready = 1'b0;
    vif.mem_r_valid = 1'b0;
    vif.mem_r = '0;
  endfunction

  function void drive();
    for (int d = 0; d < Devices; d++) begin
      slice_device dv;
      dv = devices[d];
      vif.link_down[d] = dv.down;
      vif.req_valid[d] = !dv.down && dv.intake.size() != 0 && dv.gap == 0;
      vif.req[d] = (dv.intake.size() != 0) ? dv.intake[0] : '0;
      if (dv.srsp_q.size() != 0 && dv.srsp_q[0].due <= now) begin
        vif.srsp_valid[d] = 1'b1;
        vif.srsp[d] = dv.srsp_q[0].msg;
      end else begin
        vif.srsp_valid[d] = 1'b0;
      end
      vif.rsp_allow[d] = dv.down || (!rsp_block[d] && !rng.chance(cfg.rsp_stall_pct));
      vif.fdat_allow[d] = dv.down || !rng.chance(cfg.fdat_stall_pct);
      // no snoop goes to a device while it offers a stray response, so that the stray cannot
      // meet a snoop of its own index
      vif.snp_allow[d] = dv.down ||
          (!snp_block[d] && dv.snp_credits != 0 && !rng.chance(cfg.snp_stall_pct) &&
           !(vif.srsp_valid[d] && dv.srsp_q[0].injected));
    end
    vif.host_valid = host_q.size() != 0 && host_gap == 0;
    vif.host = (host_q.size() != 0) ? host_q[0] : '0;
    vif.host_rsp_ready = rng.chance(cfg.host_ready_pct);
    vif.walk_valid = walk_busy && !walk_sent;
    vif.walk = walk_cur;
    vif.claim_valid = claim_open;
    vif.claim_region = claim_region;
    vif.dev_masked = masked;
    vif.mem_aw_ready = rng.chance(cfg.aw_ready_pct);
    vif.mem_w_ready = rng.chance(cfg.w_ready_pct);
    vif.mem_ar_ready = rng.chance(cfg.ar_ready_pct);
    drive_memory_responses();
  endfunction

  function void drive_memory_responses();
    if (!memory.b_busy) begin
      int pick = -1;
      int due_count = 0;
      foreach (memory.b_q[i]) begin
        if (memory.b_q[i].due <= now && !memory.held(memory.b_q[i].line)) begin
          due_count++;
          if (rng.below(due_count) == 0) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        memory.b_cur = memory.b_q[pick];
        memory.b_q.delete(pick);
        memory.b_busy = 1'b1;
        if (memory.b_cur.resp inside {RespOkay, RespExOkay}) begin
          memory.write(memory.b_cur.line, memory.b_cur.data, memory.b_cur.strb);
        end
      end
    end
    vif.mem_b_valid = memory.b_busy;
    vif.mem_b = memory.b_busy ? '{id: mem_id_t'(memory.b_cur.id), resp: memory.b_cur.resp} : '0;
    if (!memory.r_busy) begin
      int pick = -1;
      int due_count = 0;
      foreach (memory.r_q[i]) begin
        if (memory.r_q[i].due <= now) begin
          due_count++;
          if (rng.below(due_count) == 0) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        memory.r_cur = memory.r_q[pick];
        memory.r_q.delete(pick);
        memory.r_busy = 1'b1;
      end
    end
    vif.mem_r_valid = memory.r_busy;
    if (memory.r_busy) begin
      vif.mem_r.id = mem_id_t'(memory.r_cur.id);
      vif.mem_r.data = (memory.r_cur.resp inside {RespOkay, RespExOkay}) ? memory.r_cur.data :
          rng.data();
      vif.mem_r.resp = memory.r_cur.resp;
      vif.mem_r.last = 1'b1;
    end else begin
      vif.mem_r = '0;
    end
  endfunction

  // observing the slice's outputs, once per cycle after the inputs have settled

  function void check_reset_outputs();
    string active = "";
    if (vif.rsp_valid !== 1'b0) active = {active, " rsp_valid"};
    if (vif.snp_valid !== 1'b0) active = {active, " snp_valid"};
    if (vif.req_pop !== '0) active = {active, " req_pop"};
    if (vif.host_pop !== 1'b0) active = {active, " host_pop"};
    if (vif.host_rsp_valid !== 1'b0) active = {active, " host_rsp_valid"};
    if (vif.walk_ready !== 1'b0) active = {active, " walk_ready"};
    if (vif.walk_done !== 1'b0) active = {active, " walk_done"};
    if (vif.srsp_ready !== '0) active = {active, " srsp_ready"};
    if (vif.mem_aw_valid !== 1'b0) active = {active, " mem_aw_valid"};
    if (vif.mem_w_valid !== 1'b0) active = {active, " mem_w_valid"};
    if (vif.mem_ar_valid !== 1'b0) active = {active, " mem_ar_valid"};
    if (vif.mem_b_ready !== 1'b0) active = {active, $sformatf(" mem_b_ready=%b", vif.mem_b_ready)};
    if (vif.mem_r_ready !== 1'b0) active = {active, $sformatf(" mem_r_ready=%b", vif.mem_r_ready)};
    if (vif.init_done !== 1'b0) active = {active, " init_done"};
    if (vif.err.valid !== 1'b0) active = {active, " err_o.valid"};
    if (vif.evt !== '0) active = {active, " evt_o"};
    if (vif.claim_live !== 1'b0) active = {active, " claim_live"};
    if (active != "") begin
      fail($sformatf("in reset these outputs are active or unknown:%s", active));
    end
  endfunction

  function void check_before_init();
    if (vif.req_pop !== '0 || vif.host_pop !== 1'b0 || vif.walk_ready !== 1'b0 ||
        vif.rsp_valid !== 1'b0 || vif.snp_valid !== 1'b0 || vif.mem_aw_valid !== 1'b0 ||
        vif.mem_ar_valid !== 1'b0 || vif.mem_w_valid !== 1'b0 || vif.evt !== '0) begin
      fail("the slice takes or sends something before its init walk has ended");
    end
  endfunction

  function void sample();
    if (resetting) begin
      check_reset_outputs();
      return;
    end
    if (!started) begin
      if (vif.init_done === 1'b1) begin
        started = 1'b1;
        init_cycle = now;
      end else begin
        check_before_init();
        return;
      end
    end else if (vif.init_done !== 1'b1) begin
      fail("init_done fell");
    end
    observe_rsp();
    observe_host_rsp();
    observe_srsp();
    observe_b();
    observe_r();
    observe_pops();
    observe_walk();
    observe_events();
    observe_snoop();
    observe_ar();
    observe_aw();
    observe_w();
    observe_errors();
    observe_claim();
  endfunction

  function slice_op rsp_target(home_rsp_t rsp);
    int d;
    int tag;
    d = rsp.dev;
    tag = rsp.msg.tag;
    case (rsp.msg.op)
      RspGo, RspGoErr: return dev_reads[d].exists(tag) ? dev_reads[d][tag] : null;
      RspWbAck: return dev_evicts[d].exists(tag) ? dev_evicts[d][tag] : null;
      default: return null;
    endcase
  endfunction

  // one answer lane per device; a lane of a masked device may drop its offer
  function void observe_rsp();
    for (int d = 0; d < Devices; d++) begin
      home_rsp_t rsp;
      rsp = '{dev: dev_t'(d), msg: vif.rsp[d], with_data: vif.rsp_with_data[d]};
      if (vif.rsp_valid[d] !== 1'b1) begin
        if (vif.rsp_valid[d] !== 1'b0) begin
          fail("rsp_valid unknown");
        end
        if (rsp_offer[d] && !masked_recently()[d]) begin
          fail($sformatf("a response to device %0d was withdrawn before its grant", d));
        end
        rsp_offer[d] = 1'b0;
        continue;
      end
      if (rsp_offer[d]) begin
        if (rsp !== rsp_last[d] || (rsp.with_data && vif.rsp_data[d] !== rsp_data_last[d])) begin
          fail($sformatf("a response to device %0d changed before its grant", d));
        end
      end else begin
        rsp_offer[d] = 1'b1;
        rsp_last[d] = rsp;
        rsp_data_last[d] = vif.rsp_data[d];
        check_rsp_offer(rsp);
      end
      if (vif.rsp_grant[d]) begin
        rsp_offer[d] = 1'b0;
        take_rsp(rsp, vif.rsp_data[d]);
      end
    end
  endfunction

  // GO only with all snoops answered and its data in, WbAck only once memory has the write
  function void check_rsp_offer(home_rsp_t rsp);
    slice_op op;
    if (devices[rsp.dev].down) begin
      return;
    end
    op = rsp_target(rsp);
    if (op == null || !op.planned) begin
      return;
    end
    if (rsp.msg.op == RspGo) begin
      if (op.snoop_seen && (((op.snoop_left | op.srsp_wait) & ~masked_recently()) != '0)) begin
        fail($sformatf("GO offered for %s before all its snoops were answered", op.describe()));
      end
      if (op.snoop_planned && !op.snoop_seen && ((op.snoop_mask & ~masked_recently()) != '0)) begin
        fail($sformatf("GO offered for %s before its snoop was sent", op.describe()));
      end
    end
    if (rsp.msg.op == RspWbAck && op.write_plan == WriteEvict && !(op.aw_seen && op.w_seen)) begin
      fail($sformatf("WbAck offered for %s before memory accepted the write", op.describe()));
    end
  endfunction

  function void take_rsp(home_rsp_t rsp, data_t data);
    slice_op op;
    slice_device dv;
    answer_e answer;
    int d;
    if (trace) begin
      $display("%0d: %s to device %0d tag %0d", now, rsp.msg.op.name(), rsp.dev, rsp.msg.tag);
    end
    d = rsp.dev;
    dv = devices[d];
    op = rsp_target(rsp);
    if (dv.down) begin
      if (op != null) begin
        op.answered = 1'b1;
        try_finish(op);
      end
      return;
    end
    if (rsp.msg.op == RspRegionAck || rsp.msg.op > RspWbAck) begin
      fail($sformatf("slice sends response opcode %0d to device %0d", rsp.msg.op, d));
      return;
    end
    if (op == null) begin
      fail($sformatf("%s to device %0d tag %0d, which has no such request", rsp.msg.op.name(), d,
                     rsp.msg.tag));
      return;
    end
    case (rsp.msg.op)
      RspGo: answer = AnsGo;
      RspGoErr: answer = AnsGoErr;
      default: answer = AnsWbAck;
    endcase
    if (op.answered) begin
      fail($sformatf("second answer for %s", op.describe()));
      return;
    end
    if (!evidence(op, SeenAnswer, SnpInv, '0, answer, rsp.msg.grant, rsp.msg.op.name())) begin
      op.answered = 1'b1;
      return;
    end
    op.answered = 1'b1;
    answer_log.push_back(rsp);
    case (rsp.msg.op)
      RspGo: begin
        gos++;
        if (!rsp.with_data) begin
          fail($sformatf("GO without its data beat for %s", op.describe()));
        end
        if (op.snoop_data_valid) begin
          if (data !== op.snoop_data) begin
            fail($sformatf("GO data for %s is not the owner's snoop data", op.describe()));
          end
        end else if (!op.r_seen) begin
          fail($sformatf("GO for %s before its memory read returned", op.describe()));
        end else if (data !== op.r_data) begin
          fail($sformatf("GO data for %s is not the line read from memory", op.describe()));
        end
        apply_go(op, rsp.msg.grant, data);
      end
      RspGoErr: begin
        go_errs++;
        if (rsp.with_data) begin
          fail($sformatf("GO_ERR with a data beat for %s", op.describe()));
        end
        dv.state.delete(op.line);
        dv.requests.delete(op.tag);
      end
      default: begin
        wbacks++;
        if (rsp.with_data) begin
          fail($sformatf("WbAck with a data beat for %s", op.describe()));
        end
        dv.evictions.delete(op.tag);
        dv.evict_of.delete(op.line);
      end
    endcase
    // the device may reuse the tag at once, while the transaction can wait for its write response
    if (op.is_evict()) begin
      dev_evicts[d].delete(op.tag);
    end else begin
      dev_reads[d].delete(op.tag);
    end
    try_finish(op);
  endfunction

  // the device takes its line, and no other agent may keep a copy that conflicts
  function void apply_go(slice_op op, grant_e grant, data_t data);
    slice_device dv;
    dv = devices[op.dev];
    for (int e = 0; e < Devices; e++) begin
      if (e != op.dev && !devices[e].down) begin
        if ((grant == GrantE && devices[e].holds(op.line)) ||
            (devices[e].state_of(op.line) inside {StE, StM})) begin
          fail($sformatf("%s granted %s while device %0d holds the line in %s", op.describe(),
                         grant.name(), e, devices[e].state_of(op.line).name()));
        end
      end
    end
    dv.requests.delete(op.tag);
    if (grant == GrantS) begin
      dv.state[op.line] = StS;
      dv.data[op.line] = data;
    end else if (op.kind == OpRdOwn) begin
      dv.state[op.line] = StM;
      dv.data[op.line] = tb_merge(data, rng.data(), rng.strb());
    end else begin
      dv.state[op.line] = StE;
      dv.data[op.line] = data;
    end
  endfunction

  function void observe_host_rsp();
    host_rsp_t rsp;
    slice_op op;
    answer_e answer;
    rsp = vif.host_rsp;
    if (vif.host_rsp_valid !== 1'b1) begin
      if (host_rsp_offer) begin
        fail("a host response was withdrawn before it was taken");
      end
      host_rsp_offer = 1'b0;
      return;
    end
    if (host_rsp_offer && rsp !== host_rsp_last) begin
      fail("a host response changed before it was taken");
    end
    host_rsp_offer = 1'b1;
    host_rsp_last = rsp;
    if (!vif.host_rsp_ready) begin
      return;
    end
    host_rsp_offer = 1'b0;
    if (rsp.write) begin
      op = host_writes.exists(rsp.idx) ? host_writes[rsp.idx] : null;
    end else begin
      op = host_reads.exists(rsp.idx) ? host_reads[rsp.idx] : null;
    end
    if (op == null) begin
      fail($sformatf("host %s response for idx %0d, which has no operation",
                     rsp.write ? "write" : "read", rsp.idx));
      return;
    end
    if (op.answered) begin
      fail($sformatf("second host response for %s", op.describe()));
      return;
    end
    answer = rsp.err ? AnsHostErr : (rsp.write ? AnsHostWrite : AnsHostRead);
    if (trace) begin
      $display("%0d: host %s response idx %0d%s", now, rsp.write ? "write" : "read", rsp.idx,
               rsp.err ? " SLVERR" : "");
    end
    op.answered = 1'b1;
    host_done++;
    if (rsp.write) begin
      host_writes.delete(rsp.idx);
      host_write_busy[rsp.idx] = 1'b0;
    end else begin
      host_reads.delete(rsp.idx);
      host_read_busy[rsp.idx] = 1'b0;
    end
    if (!evidence(op, SeenAnswer, SnpInv, '0, answer, GrantS, "host response")) begin
      return;
    end
    if (!rsp.write) begin
      if (rsp.err) begin
        if (rsp.data !== '0) begin
          fail($sformatf("SLVERR for %s carries data", op.describe()));
        end
      end else if (op.snoop_data_valid) begin
        if (rsp.data !== op.snoop_data) begin
          fail($sformatf("host read data for %s is not the owner's snoop data", op.describe()));
        end
      end else if (!op.r_seen) begin
        fail($sformatf("host read answered for %s before its memory read returned",
                       op.describe()));
      end else if (rsp.data !== op.r_data) begin
        fail($sformatf("host read data for %s is not the line read from memory", op.describe()));
      end
    end
    try_finish(op);
  endfunction

  function void observe_srsp();
    for (int d = 0; d < Devices; d++) begin
      slice_device dv;
      dv = devices[d];
      if (vif.srsp_valid[d] && vif.srsp_ready[d] === 1'b1) begin
        dev_srsp_t item;
        item = dv.srsp_q.pop_front();
        dv.srsp_stuck = 0;
        if (item.injected) begin
          expect_err(ErrSrspUnexpected, d, '0, 1'b1);
          stray_srsps++;
        end else begin
          dv.snp_credits++;
          take_srsp(d, item.msg);
          if (rng.chance(cfg.duplicate_srsp_pct)) begin
            dv.srsp_q.push_front('{msg: item.msg, due: now, injected: 1'b1});
            if (trace) begin
              $display("%0d: second snoop response of device %0d with transaction %0d", now, d,
                       snp_tag_txn(item.msg.tag));
            end
          end
        end
      end else if (vif.srsp_valid[d]) begin
        dv.srsp_stuck++;
        if (dv.srsp_stuck == 100) begin
          fail($sformatf("snoop response of device %0d not taken for 100 cycles", d));
        end
      end
    end
  endfunction

  function void take_srsp(int d, srsp_msg_t msg);
    slice_op op;
    int txn;
    txn = snp_tag_txn(msg.tag);
    op = by_txn.exists(txn) ? by_txn[txn] : null;
    if (trace) begin
      $display("%0d: %s%s from device %0d for transaction %0d", now, msg.op.name(),
               msg.has_data ? " with data" : "", d, txn);
    end
    if (op == null || !op.srsp_wait[d]) begin
      if (!masked_recently()[d]) begin
        fail($sformatf("model has no snoop of transaction %0d to device %0d", txn, d));
      end
      return;
    end
    op.srsp_wait[d] = 1'b0;
    if (d == op.owner) begin
      if (msg.has_data) begin
        op.snoop_data_valid = 1'b1;
        op.snoop_data = msg.data;
      end
      // the holder that gave the line up on SnpData is no longer present
      if (op.snoop_op == SnpData && msg.op == SrspRspI) begin
        slice_line l;
        l = line_of(op.line);
        set_presence(l, l.presence & ~(Devices'(1) << d), l.excl);
      end
    end
    try_finish(op);
  endfunction

  function void observe_b();
    if (!memory.b_busy) begin
      return;
    end
    if (vif.mem_b_ready !== 1'b1) begin
      memory.b_stuck++;
      if (memory.b_stuck == 100) begin
        fail("write response not taken for 100 cycles");
      end
      return;
    end
    memory.b_stuck = 0;
    memory.b_busy = 1'b0;
    if (trace) begin
      $display("%0d: B id %0d %s", now, memory.b_cur.id, memory.b_cur.resp.name());
    end
    memory.write_open.delete(memory.b_cur.id);
    begin
      slice_op op;
      slice_line l;
      op = memory.b_cur.op;
      l = line_of(memory.b_cur.line);
      if (l.writes_open != 0) begin
        l.writes_open--;
      end
      if (memory.open_writes.exists(l.line)) begin
        memory.open_writes[l.line]--;
      end
      if (memory.b_cur.resp inside {RespOkay, RespExOkay}) begin
        l.stored = tb_merge(l.stored, memory.b_cur.data, memory.b_cur.strb);
      end else begin
        expect_err(ErrMemWrite, 0, tb_addr(l.line), 1'b0);
        l.value = l.stored;
      end
      if (op != null) begin
        op.b_seen = 1'b1;
        try_finish(op);
      end
    end
  endfunction

  function void observe_r();
    slice_op op;
    if (!memory.r_busy) begin
      return;
    end
    if (vif.mem_r_ready !== 1'b1) begin
      memory.r_stuck++;
      if (memory.r_stuck == 100) begin
        fail("read data not taken for 100 cycles");
      end
      return;
    end
    memory.r_stuck = 0;
    memory.r_busy = 1'b0;
    if (trace) begin
      $display("%0d: R id %0d %s", now, memory.r_cur.id, memory.r_cur.resp.name());
    end
    memory.read_open.delete(memory.r_cur.id);
    op = memory.r_cur.op;
    if (op == null) begin
      return;
    end
    op.r_seen = 1'b1;
    if (memory.r_cur.resp inside {RespOkay, RespExOkay}) begin
      op.r_data = memory.r_cur.data;
      if (memory.r_cur.data !== op.r_expect) begin
        fail($sformatf("memory read for %s returned a line older than the last write",
                       op.describe()));
      end
    end else begin
      slice_line l;
      l = line_of(op.line);
      op.r_err = 1'b1;
      op.r_data = '0;
      expect_err(ErrMemRead, 0, tb_addr(op.line), 1'b0);
      if (op.is_read() && !op.snoop_data_valid) begin
        evt_expect[EvGoErr]++;
        set_presence(l, l.presence & ~(Devices'(1) << op.dev), l.excl);
      end
    end
    try_finish(op);
  endfunction

  function void observe_pops();
    for (int d = 0; d < Devices; d++) begin
      if (vif.req_pop[d] !== 1'b1) begin
        if (vif.req_pop[d] !== 1'b0) begin
          fail($sformatf("req_pop of device %0d unknown", d));
        end
        continue;
      end
      if (!vif.req_valid[d]) begin
        fail($sformatf("pop of device %0d's intake while it presents nothing", d));
        continue;
      end
      take_request(d, devices[d].intake.pop_front());
      devices[d].gap = rng.below(cfg.intake_gap_max + 1);
    end
    if (vif.host_pop === 1'b1) begin
      if (!vif.host_valid) begin
        fail("pop of the host intake while it presents nothing");
      end else begin
        take_host(host_q.pop_front());
        host_gap = rng.below(cfg.intake_gap_max + 1);
      end
    end else if (vif.host_pop !== 1'b0) begin
      fail("host_pop unknown");
    end
    if ($countones({vif.req_pop & vif.req_valid, vif.host_pop && vif.host_valid}) > 1) begin
      fail("two intakes popped in one cycle");
    end
  endfunction

  function void take_request(int d, home_req_t message);
    slice_op op;
    line_t line;
    op_kind_e kind;
    case (message.msg.op)
      ReqRdShared: kind = OpRdShared;
      ReqRdOwn: kind = OpRdOwn;
      ReqCleanEvict: kind = OpCleanEvict;
      default: kind = OpDirtyEvict;
    endcase
    line = message.msg.addr;
    op = new(serial++, kind, line);
    op.dev = d;
    op.tag = message.msg.tag;
    op.data = message.data;
    if (op.is_evict()) begin
      if (dev_evicts[d].exists(op.tag)) begin
        fail($sformatf("model holds eviction tag %0d of device %0d twice", op.tag, d));
      end
      dev_evicts[d][op.tag] = op;
    end else begin
      dev_reads[d][op.tag] = op;
    end
    enqueue(op);
  endfunction

  function void take_host(host_op_t host);
    slice_op op;
    line_t line;
    line = host.line;
    op = new(serial++, host.write ? OpHostWrite : OpHostRead, line);
    op.host_idx = host.idx;
    op.data = host.data;
    op.strb = host.strb;
    if (host.write) begin
      host_writes[host.idx] = op;
    end else begin
      host_reads[host.idx] = op;
    end
    enqueue(op);
  endfunction

  function void observe_walk();
    if (vif.walk_valid && vif.walk_ready === 1'b1) begin
      walk_sent = 1'b1;
      walk_accept = now;
      walk_wait = 0;
    end else if (vif.walk_valid) begin
      walk_wait++;
      if (walk_wait > walk_wait_max) begin
        walk_wait_max = walk_wait;
      end
      if (walk_wait == 64) begin
        fail("a walk step waits 64 cycles for its intake share");
      end
    end
    if (vif.walk_done === 1'b1) begin
      if (!walk_busy || !walk_sent) begin
        fail("walk_done without a step in flight");
      end else begin
        finish_walk(vif.walk_more);
      end
    end else if (vif.walk_more === 1'b1) begin
      fail("walk_more without walk_done");
    end
  endfunction

  function void finish_walk(bit more);
    walk_steps++;
    walk_busy = 1'b0;
    if (walk_cur.kind == WalkDevice) begin
      if (more) begin
        fail($sformatf("device step of set %0d answered more", walk_cur.set));
      end
      if (set_lines.exists(walk_cur.set)) begin
        slice_line group[$];
        group = set_lines[walk_cur.set];
        foreach (group[i]) begin
          slice_line l;
          l = group[i];
          if (l.queue.size() != 0 && l.queue[0].planned && !l.queue[0].committed) begin
            l.queue[0].snap_presence &= ~walk_cur.devices;
          end
          set_presence(l, l.presence & ~walk_cur.devices, l.excl);
        end
      end
    end else begin
      walk_evals.push_back('{step: walk_cur, more: more, accepted: walk_accept, done: now});
      if (more) begin
        walk_mores++;
        walk_q.push_front(walk_cur);
      end
    end
    walk_last_done = now;
  endfunction

  // a claim step is judged a cycle after its walk_done, when the pulse of its recall is in
  function void check_claim_step(walk_eval_t result);
    int unsigned remaining = 0;
    int unsigned pending = 0;
    if (set_lines.exists(result.step.set)) begin
      slice_line group[$];
      group = set_lines[result.step.set];
      foreach (group[i]) begin
        slice_line l;
        l = group[i];
        if (l.held() && line_in_window(l.line, base) &&
            line_region_addr(l.line) == result.step.region) begin
          remaining++;
        end
      end
    end
    foreach (internals[i]) begin
      if (internals[i].recall && !internals[i].consumed && internals[i].covers(result.step.set))
          begin
        pending++;
      end
    end
    if (pending > 1) begin
      fail($sformatf("claim step of set %0d started %0d recalls", result.step.set, pending));
    end
    if (!result.more && remaining > pending) begin
      fail($sformatf("claim step of set %0d ends the set with %0d lines of the region left",
                     result.step.set, remaining - pending));
    end
    if (result.more && remaining <= pending && frees_since(result.step.set, result.accepted) == 0)
        begin
      fail($sformatf("claim step of set %0d asks for more with no line of the region left",
                     result.step.set));
    end
  endfunction

  function void observe_events();
    slice_evt_t evt;
    evt = vif.evt;
    if (trace && evt != '0) begin
      $display("%0d: evt %b", now, evt);
    end
    if ($isunknown(evt)) begin
      fail("evt_o unknown");
      return;
    end
    if (evt.back_inval) evt_count[EvBackInval]++;
    if (evt.recall) evt_count[EvRecall]++;
    if (evt.stale) evt_count[EvStale]++;
    evt_count[EvGoErr] += evt.go_err;
    if (evt.back_inval_evict) evt_count[EvBackInvalEvict]++;
    if (evt.chained) evt_count[EvChained]++;
    if (evt.host_probe) evt_count[EvHostProbe]++;
    if (evt.host_inval) evt_count[EvHostInval]++;
    if (evt.set_locked) evt_count[EvSetLocked]++;
    if (evt.table_full) evt_count[EvTableFull]++;

    // the latency from a decide stage to its pulse, learned from the first clear chain
    if (evt.chained) begin
      if (latency < 0) begin
        bit here = pop_at.exists(now);
        bit earlier = pop_at.exists(now - 1);
        if (here && !earlier) begin
          latency = 0;
        end else if (earlier && !here) begin
          latency = 1;
        end else if (!here && !earlier) begin
          fail("chained event without a pop");
        end
      end
      chained_pending.push_back(now);
    end
    if (latency >= 0) begin
      while (chained_pending.size() != 0) begin
        longint cycle;
        cycle = chained_pending.pop_front() - latency;
        if (pop_at.exists(cycle)) begin
          pop_at[cycle].chained = 1'b1;
        end else begin
          fail("chained event without a pop in its decide cycle");
        end
      end
      while (chain_checks.size() != 0 && chain_checks[0].pop_cycle <= now - latency) begin
        slice_op op;
        op = chain_checks.pop_front();
        // a refusal needs no filter state and may be answered at once, so the check waits for
        // the decision that the operation shows
        if (op.behind_known && !op.chained && !op.discard && !op.bypass) begin
          if (!op.committed) begin
            op.direct = 1'b1;
          end else if (!op.refused) begin
            fail($sformatf("%s decided at once while an earlier transaction on its line is live",
                           op.describe()));
          end
        end
      end
    end
    // a new line takes a way of a full set only with a back-invalidation
    if (latency >= 0 && pop_at.exists(now - latency)) begin
      slice_op op;
      int unsigned unmatched;
      op = pop_at[now - latency];
      unmatched = op.unmatched_before;
      if (op.planned && !op.behind_known && !op.chained) begin
        int unsigned uncertain;
        uncertain = uncertain_in_set(line_of(op.line).set, op);
        if (op.takes_way && !evt.back_inval && op.set_before >= SfWays + unmatched + uncertain)
            begin
          fail($sformatf("%s takes a way of full set %0d without a back-invalidation",
                         op.describe(), line_of(op.line).set));
          if (trace) begin
            show_set(line_of(op.line).set);
            foreach (internals[i]) begin
              $display("  pending %s from %0d, sets %p, consumed %0d",
                       internals[i].recall ? "recall" : "back-invalidation", internals[i].cycle,
                       internals[i].sets, internals[i].consumed);
            end
          end
        end
        if (evt.back_inval && !op.takes_way) begin
          fail($sformatf("back-invalidation started by %s, which needs no new way",
                         op.describe()));
        end
        if (evt.back_inval &&
            op.set_before + frees_since(line_of(op.line).set, now - 4) + uncertain < SfWays) begin
          fail($sformatf("back-invalidation for %s in set %0d, which held %0d lines",
                         op.describe(), line_of(op.line).set, op.set_before));
          if (trace) begin
            show_set(line_of(op.line).set);
          end
        end
      end
    end

    if (evt.back_inval || evt.recall) begin
      internal_record record;
      record = new();
      record.recall = evt.recall;
      record.cycle = now - ((latency > 0) ? latency : 0);
      if (evt.recall) begin
        if (!(walk_cur.kind == WalkClaim && (walk_busy || walk_last_done >= now - 2))) begin
          fail("recall event without a claim step");
        end
        record.sets.push_back(walk_cur.set);
      end else begin
        // a woken waiter pops nothing, and its set stays open
        for (int back = 0; back <= 1; back++) begin
          if ((latency < 0 || latency == back) && pop_at.exists(now - back)) begin
            record.sets.push_back(line_of(pop_at[now - back].line).set);
          end
        end

      end
      internals.push_back(record);
    end
    while (walk_evals.size() != 0 && walk_evals[0].done < now) begin
      check_claim_step(walk_evals.pop_front());
    end
    while (internals.size() != 0 && internals[0].consumed && internals[0].cycle < now - 500) begin
      void'(internals.pop_front());
    end
    while (all_ops.size() > 256 && all_ops[0].done) begin
      void'(all_ops.pop_front());
    end
    if (pop_at.exists(now - 256)) begin
      pop_at.delete(now - 256);
    end
  endfunction

  // one snoop lane per device. Lanes that start to offer one message in one cycle count as one
  // snoop, and a lane that offers a message of a snoop already under way joins it.
  function void observe_snoop();
    logic [Devices-1:0] fresh;
    fresh = '0;
    for (int d = 0; d < Devices; d++) begin
      if (vif.snp_lane_valid[d] !== 1'b1) begin
        if (vif.snp_lane_valid[d] !== 1'b0) begin
          fail("snp_valid unknown");
        end
        if (snp_offer[d] && !masked_recently()[d]) begin
          fail($sformatf("a snoop to device %0d was withdrawn before its grant", d));
        end
        snp_offer[d] = 1'b0;
      end else if (snp_offer[d]) begin
        if (vif.snp_lane[d] !== snp_last[d]) begin
          fail($sformatf("a snoop to device %0d changed before its grant", d));
        end
      end else begin
        fresh[d] = 1'b1;
      end
    end
    for (int d = 0; d < Devices; d++) begin
      if (fresh[d]) begin
        logic [Devices-1:0] same;
        same = '0;
        for (int e = d; e < Devices; e++) begin
          if (fresh[e] && vif.snp_lane[e] === vif.snp_lane[d]) begin
            same[e] = 1'b1;
          end
        end
        fresh &= ~same;
        lane_snoop(vif.snp_lane[d], same);
        for (int e = d; e < Devices; e++) begin
          if (same[e]) begin
            snp_offer[e] = 1'b1;
            snp_last[e] = vif.snp_lane[d];
            snp_lane_op[e] = snp_op;
          end
        end
      end
    end
    for (int d = 0; d < Devices; d++) begin
      if (snp_offer[d]) begin
        if (masked[d] && !masked_recently_rose()[d]) begin
          fail($sformatf("snoop to masked device %0d", d));
        end
        if (vif.snp_grant[d]) begin
          home_snp_t granted;
          granted.mask = '0;
          granted.mask[d] = 1'b1;
          granted.msg = snp_last[d];
          snp_op = snp_lane_op[d];
          grant_snoop(d, granted);
          snp_offer[d] = 1'b0;
        end
      end
    end
  endfunction

  function void lane_snoop(snp_msg_t msg, logic [Devices-1:0] lanes);
    int txn;
    slice_op op;
    txn = snp_tag_txn(msg.tag);
    if (by_txn.exists(txn) && snp_open_op.exists(txn) && snp_open_op[txn] == by_txn[txn]) begin
      op = by_txn[txn];
      snp_op = op;
      if (msg !== snoop_log[snp_open_log[txn]].msg) begin
        fail($sformatf("transaction %0d offers %s for %h after %s for %h", txn, msg.op.name(),
                       msg.addr, snoop_log[snp_open_log[txn]].msg.op.name(),
                       snoop_log[snp_open_log[txn]].msg.addr));
        return;
      end
      if ((lanes & snp_open_lanes[txn]) != '0) begin
        fail($sformatf("%s of %s offered twice to devices %b", msg.op.name(), op.describe(),
                       lanes & snp_open_lanes[txn]));
      end
      if ((lanes & ~op.snoop_mask) != '0) begin
        fail($sformatf("%s of %s to devices %b outside its plan %b", msg.op.name(), op.describe(),
                       lanes, op.snoop_mask));
      end
      snp_open_lanes[txn] |= lanes;
      snoop_log[snp_open_log[txn]].mask |= lanes;
      if (trace) begin
        $display("%0d: %s line %h joined by lanes %b", now, msg.op.name(), msg.addr, lanes);
      end
      return;
    end
    new_snoop('{mask: lanes, msg: msg});
    if (snp_op != null) begin
      // the lanes still due are those of the plan
      snp_op.snoop_left = snp_op.snoop_mask & ~masked;
      snp_open_op[txn] = snp_op;
      snp_open_lanes[txn] = lanes;
      snp_open_log[txn] = snoop_log.size() - 1;
    end
  endfunction

  function logic [Devices-1:0] masked_recently_rose();
    logic [Devices-1:0] rose = '0;
    foreach (mask_changes[i]) begin
      if (mask_changes[i].cycle >= now - 3) begin
        rose |= masked & ~mask_changes[i].masked;
      end
    end
    return rose;
  endfunction

  function void new_snoop(home_snp_t snp);
    slice_op op;
    slice_line l;
    int txn;
    internal_record record;
    if (trace) begin
      $display("%0d: %s line %h to %b tag %h", now, snp.msg.op.name(), snp.msg.addr, snp.mask,
               snp.msg.tag);
    end
    snp_op = null;
    snoops_sent++;
    if (snp_tag_slice(snp.msg.tag) != slice_t'(slice_index)) begin
      fail($sformatf("snoop tag %h names slice %0d", snp.msg.tag, snp_tag_slice(snp.msg.tag)));
    end
    if (line_slice(snp.msg.addr) != slice_t'(slice_index)) begin
      fail($sformatf("snoop for line %h of another slice", snp.msg.addr));
    end
    if (snp.mask == '0) begin
      fail("snoop offered to no device");
    end
    txn = snp_tag_txn(snp.msg.tag);
    l = line_of(snp.msg.addr);
    if (by_txn.exists(txn)) begin
      op = by_txn[txn];
      if (op.line != snp.msg.addr) begin
        fail($sformatf("transaction %0d snoops %h while it serves %s", txn, snp.msg.addr,
                       op.describe()));
        return;
      end
      if (!evidence(op, SeenSnoop, snp.msg.op, snp.mask, AnsNone, GrantS, "snoop")) begin
        return;
      end
    end else begin
      record = internal_for(l, snp);
      if (trace) begin
        foreach (internals[i]) begin
          $display("  pending %s from %0d, sets %p, consumed %0d",
                   internals[i].recall ? "recall" : "back-invalidation", internals[i].cycle,
                   internals[i].sets, internals[i].consumed);
        end
      end
      if (record != null) begin
        op = start_internal(l, snp, record);
      end else if (open_for(l, SeenSnoop, snp.msg.op, snp.mask) == null) begin
        fail($sformatf("%s for line %h to %b, which has no transaction or back-invalidation",
                       snp.msg.op.name(), snp.msg.addr, snp.mask));
        return;
      end else begin
        op = first_open(l);
        if (!evidence(op, SeenSnoop, snp.msg.op, snp.mask, AnsNone, GrantS,
                      $sformatf("%s to %b", snp.msg.op.name(), snp.mask))) begin
          return;
        end
      end
      if (!bind_txn(op, txn)) begin
        return;
      end
    end
    if (txn == TxnReserved && !op.is_internal()) begin
      fail($sformatf("entry %0d, kept for back-invalidations, serves %s", TxnReserved,
                     op.describe()));
    end
    if (txn == TxnReserved) begin
      txn_127++;
    end
    op.snoop_seen = 1'b1;
    op.snoop_left = snp.mask;
    snoop_log.push_back(snp);
    snp_op = op;
  endfunction

  function bit bind_txn(slice_op op, int txn);
    if (op.txn >= 0 && op.txn != txn) begin
      fail($sformatf("%s uses transaction index %0d and %0d", op.describe(), op.txn, txn));
      return 1'b0;
    end
    if (by_txn.exists(txn) && by_txn[txn] != op) begin
      fail($sformatf("transaction index %0d serves %s while it still serves %s", txn,
                     op.describe(), by_txn[txn].describe()));
      return 1'b0;
    end
    op.txn = txn;
    by_txn[txn] = op;
    return 1'b1;
  endfunction

  function void grant_snoop(int d, home_snp_t snp);
    slice_device dv;
    dv = devices[d];
    if (trace) begin
      $display("%0d: %s line %h granted to device %0d", now, snp.msg.op.name(), snp.msg.addr, d);
    end
    if (snp_op != null) begin
      snp_op.snoop_left[d] = 1'b0;
    end
    if (dv.down) begin
      return;
    end
    if (dv.snp_credits == 0) begin
      fail($sformatf("snoop granted to device %0d without a credit", d));
    end else begin
      dv.snp_credits--;
    end
    if (snp_op != null) begin
      snp_op.srsp_wait[d] = 1'b1;
    end
    begin
      srsp_msg_t answer;
      bit sharer;
      sharer = dv.state_of(snp.msg.addr) == StS && !dv.evict_of.exists(snp.msg.addr);
      answer = dv.snoop(snp.msg);
      // a sharer has no dirty data, and the slice must ignore any that it sends
      if (sharer && !answer.has_data && rng.chance(cfg.sharer_data_pct)) begin
        answer.has_data = 1'b1;
        answer.data = rng.data();
        sharer_data++;
      end
      dv.srsp_q.push_back('{msg: answer,
                            due: now + rng.between(cfg.snoop_delay_min, cfg.snoop_delay_max),
                            injected: 1'b0});
    end
  endfunction

  function slice_op memory_target(mem_ax_t ax, bit write, string what);
    slice_op op;
    slice_line l;
    int txn;
    txn = ax.id;
    if (ax.addr[5:0] != '0 || ax.len != 0 || ax.size != 3'd6 || ax.burst != BurstIncr ||
        ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'b000) begin
      fail($sformatf("%s for %h has fields len %0d size %0d burst %0d lock %0d cache %b prot %0d",
                     what, ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.prot));
    end
    if (line_slice(ax.addr[AddrWidth-1:6]) != slice_t'(slice_index)) begin
      fail($sformatf("%s for %h of another slice", what, ax.addr));
    end
    l = line_of(ax.addr[AddrWidth-1:6]);
    if (by_txn.exists(txn)) begin
      op = by_txn[txn];
      if (op.line != l.line) begin
        fail($sformatf("%s with id %0d for %h while that index serves %s", what, txn, ax.addr,
                       op.describe()));
        if (trace) begin
          $display({"  discard %0d committed %0d answered %0d work done %0d snoop %0d/%b/%b ",
                    "read %0d/%0d write %0d/%0d/%0d"},
                   op.discard, op.committed, op.answered, work_done(op), op.snoop_seen,
                   op.snoop_left, op.srsp_wait, op.ar_seen, op.r_seen, op.aw_seen, op.w_seen,
                   op.b_seen);
          show_line(line_of(op.line));
        end
        return null;
      end
    end else begin
      op = open_for(l, write ? SeenWrite : SeenRead, SnpInv, '0);
      if (op == null) begin
        fail($sformatf("%s for line %h, which has no transaction", what, l.line));
        return null;
      end
    end
    if (!evidence(op, write ? SeenWrite : SeenRead, SnpInv, '0, AnsNone, GrantS, what)) begin
      return null;
    end
    if (!bind_txn(op, txn)) begin
      return null;
    end
    return op;
  endfunction

  function void observe_ar();
    mem_ax_t ar;
    slice_op op;
    slice_line l;
    if (vif.mem_ar_valid !== 1'b1 || vif.mem_ar_ready !== 1'b1) begin
      return;
    end
    ar = vif.mem_ar;
    mem_reads++;
    if (trace) begin
      $display("%0d: AR id %0d line %h", now, ar.id, ar.addr[AddrWidth-1:6]);
    end
    if (ar.id == TxnReserved) begin
      fail("memory read with the id kept for back-invalidation writes");
    end
    if (memory.read_open.exists(ar.id)) begin
      fail($sformatf("second memory read with id %0d outstanding", ar.id));
    end
    l = line_of(ar.addr[AddrWidth-1:6]);
    if (memory.open_writes.exists(l.line) && memory.open_writes[l.line] != 0) begin
      fail($sformatf("memory read of %h while a write of the line waits for its response",
                     l.line));
    end
    op = memory_target(ar, 1'b0, "memory read");
    memory.read_open[ar.id] = 1'b1;
    if (op != null) begin
      op.ar_seen = 1'b1;
      op.r_expect = l.value;
      if (op.owner >= 0 && !masked_recently()[op.owner] &&
          (!op.snoop_seen || ((op.snoop_left | op.srsp_wait) != '0))) begin
        early_reads++;
      end
    end
    memory.r_q.push_back('{id: ar.id, line: l.line, data: memory.read(l.line),
                          due: now + rng.between(cfg.r_delay_min, cfg.r_delay_max),
                          resp: rng.chance(cfg.r_err_pct) ?
                              (rng.chance(50) ? RespSlvErr : RespDecErr) : RespOkay,
                          op: op});
  endfunction

  function void observe_aw();
    mem_ax_t aw;
    slice_op op;
    slice_line l;
    if (vif.mem_aw_valid !== 1'b1 || vif.mem_aw_ready !== 1'b1) begin
      return;
    end
    aw = vif.mem_aw;
    mem_writes++;
    if (trace) begin
      $display("%0d: AW id %0d line %h", now, aw.id, aw.addr[AddrWidth-1:6]);
    end
    if (memory.write_open.exists(aw.id)) begin
      fail($sformatf("second memory write with id %0d outstanding", aw.id));
    end
    l = line_of(aw.addr[AddrWidth-1:6]);
    if (memory.open_writes.exists(l.line) && memory.open_writes[l.line] != 0) begin
      fail($sformatf("memory write of %h while an earlier write of it waits for its response",
                     l.line));
    end
    op = memory_target(aw, 1'b1, "memory write");
    if (aw.id == TxnReserved && (op == null || op.kind != OpBackInval)) begin
      fail("memory write with the id kept for back-invalidations serves something else");
    end
    memory.write_open[aw.id] = 1'b1;
    memory.open_writes[l.line] = memory.open_writes.exists(l.line) ?
        memory.open_writes[l.line] + 1 : 1;
    l.writes_open++;
    if (op != null) begin
      op.aw_seen = 1'b1;
    end
    memory.aw_q.push_back(aw);
    memory.aw_ops.push_back(op);
    pair_writes();
  endfunction

  function void observe_w();
    if (vif.mem_w_valid !== 1'b1 || vif.mem_w_ready !== 1'b1) begin
      return;
    end
    memory.w_q.push_back(vif.mem_w);
    pair_writes();
  endfunction

  // W beats follow the order of their AWs
  function void pair_writes();
    while (memory.aw_q.size() != 0 && memory.w_q.size() != 0) begin
      mem_ax_t aw;
      axi_w_t w;
      slice_op op;
      slice_line l;
      data_t data;
      strb_t strb;
      aw = memory.aw_q.pop_front();
      w = memory.w_q.pop_front();
      op = memory.aw_ops.pop_front();
      l = line_of(aw.addr[AddrWidth-1:6]);
      if (!w.last) begin
        fail($sformatf("memory write of %h without last", l.line));
      end
      if (op != null) begin
        op.w_seen = 1'b1;
        case (op.write_plan)
          WriteEvict: begin
            data = op.data;
            strb = '1;
          end
          WriteOwner: begin
            data = op.snoop_data;
            strb = '1;
          end
          default: begin
            if (op.snoop_data_valid) begin
              data = tb_merge(op.snoop_data, op.data, op.strb);
              strb = '1;
            end else begin
              data = op.data;
              strb = op.strb;
            end
          end
        endcase
        if (w.strb !== strb || !tb_same_bytes(w.data, data, strb)) begin
          fail($sformatf("memory write for %s carries the wrong %s", op.describe(),
                         (w.strb !== strb) ? "strobes" : "data"));
        end
        l.value = tb_merge(l.value, data, strb);
      end
      memory.b_q.push_back('{id: aw.id, line: l.line, data: w.data, strb: w.strb,
                            due: now + (rng.chance(cfg.b_late_pct) ?
                                rng.between(cfg.b_delay_max, cfg.b_late_max) :
                                rng.between(cfg.b_delay_min, cfg.b_delay_max)),
                            resp: rng.chance(cfg.b_err_pct) ?
                                (rng.chance(50) ? RespSlvErr : RespDecErr) : RespOkay,
                            op: op});
    end
  endfunction

  function void observe_errors();
    home_err_t err;
    err = vif.err;
    if (err.valid === 1'b1) begin
      errs_seen.push_back('{cause: err.cause, dev: err.dev, addr: err.addr, check_dev: 1'b1});
    end else if (err.valid !== 1'b0) begin
      fail("err_o.valid unknown");
    end
  endfunction

  // claim_live follows the live transactions of the claimed region, two cycles behind
  function void observe_claim();
    bit live;
    bit any;
    slice_op witness;
    if (!claim_open || now < claim_cycle + 3) begin
      claim_quiet_since = now;
      return;
    end
    live = 1'b0;
    any = 1'b0;
    foreach (lines[key]) begin
      slice_line l;
      l = lines[key];
      if (l.queue.size() != 0 && line_in_window(l.line, base) &&
          line_region_addr(l.line) == claim_region) begin
        any = 1'b1;
        foreach (l.queue[i]) begin
          slice_op op;
          op = l.queue[i];
          if (op.committed && !op.refused && op.commit_cycle <= now - 3) begin
            live = 1'b1;
            witness = op;
          end
        end
      end
    end
    if (live && vif.claim_live !== 1'b1) begin
      fail($sformatf("claim_live low while %s of the claimed region is live",
                     witness.describe()));
    end
    if (any) begin
      claim_quiet_since = now;
    end else if (now - claim_quiet_since > 8 && vif.claim_live === 1'b1) begin
      fail("claim_live stays high with no transaction of the claimed region");
    end
  endfunction

  // agents between the cycles

  function void tick();
    for (int d = 0; d < Devices; d++) begin
      slice_device dv;
      dv = devices[d];
      if (dv.gap != 0 && !vif.req_pop[d]) begin
        dv.gap--;
      end
      if (traffic && !dv.down && started) begin
        device_traffic(dv);
      end
    end
    if (host_gap != 0) begin
      host_gap--;
    end
    if (host_traffic && started && hot.size() != 0) begin
      host_traffic_step();
    end
    if (!walk_busy && walk_q.size() != 0) begin
      walk_cur = walk_q.pop_front();
      walk_busy = 1'b1;
      walk_sent = 1'b0;
    end
  endfunction

  function line_t pick_hot(ref line_t pool[$]);
    return pool[rng.below(pool.size())];
  endfunction

  function void device_traffic(slice_device dv);
    line_t line;
    int tag;
    if (hot.size() == 0) begin
      return;
    end
    // silent writes of E and M lines
    if (rng.chance(cfg.write_pct)) begin
      line = pick_hot(hot);
      if (dv.state_of(line) inside {StE, StM}) begin
        dv.state[line] = StM;
        dv.data[line] = tb_merge(dv.data[line], rng.data(), rng.strb());
      end
    end
    if (!rng.chance(cfg.req_pct) || dv.intake.size() >= ReqCredits ||
        dv.outstanding() >= cfg.dev_outstanding) begin
      return;
    end
    line = pick_hot(hot);
    if (dv.busy(line)) begin
      return;
    end
    case (dv.state_of(line))
      StI: begin
        tag = dv.free_tag(1'b0);
        if (tag >= 0) begin
          void'(dv.request(line, rng.chance(cfg.rdown_pct), tag));
        end
      end
      StS: begin
        if (rng.chance(cfg.evict_pct)) begin
          tag = dv.free_tag(1'b1);
          if (tag >= 0) begin
            void'(dv.evict(line, tag));
          end
        end else begin
          tag = dv.free_tag(1'b0);
          if (tag >= 0) begin
            void'(dv.request(line, 1'b1, tag));
          end
        end
      end
      StE, StM: begin
        if (rng.chance(cfg.evict_pct) &&
            (dv.state_of(line) == StE || dv.dirty_evicts_queued() < EdatCredits)) begin
          tag = dv.free_tag(1'b1);
          if (tag >= 0) begin
            void'(dv.evict(line, tag));
          end
        end
      end
      default: ;
    endcase
  endfunction

  function int free_host_idx(bit write);
    int start;
    start = rng.below(HostReads);
    for (int i = 0; i < HostReads; i++) begin
      int idx;
      idx = (start + i) % HostReads;
      if (write ? !host_write_busy[idx] : !host_read_busy[idx]) begin
        return idx;
      end
    end
    return -1;
  endfunction

  function void push_host(bit write, line_t line, strb_t strb, data_t data);
    host_op_t op;
    int idx;
    idx = free_host_idx(write);
    if (idx < 0) begin
      return;
    end
    op = '0;
    op.write = write;
    op.line = line;
    op.idx = host_idx_t'(idx);
    op.strb = write ? strb : '0;
    op.data = write ? data : '0;
    if (write) begin
      host_write_busy[idx] = 1'b1;
    end else begin
      host_read_busy[idx] = 1'b1;
    end
    host_q.push_back(op);
  endfunction

  function void host_traffic_step();
    line_t line;
    if (!rng.chance(cfg.host_pct) || host_q.size() >= 8) begin
      return;
    end
    line = (host_hot.size() != 0) ? pick_hot(host_hot) : pick_hot(hot);
    push_host(rng.chance(cfg.host_write_pct), line, rng.strb(), rng.data());
  endfunction

  // cycles, reset and drain

  task step();
    @(posedge vif.clk);
    #1;
    now++;
    if (resetting) begin
      drive_idle();
    end else begin
      drive();
    end
    #1;
    sample();
    if (!resetting) begin
      tick();
    end
  endtask

  task run_cycles(int unsigned cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  function void clear_model();
    lines.delete();
    set_lines.delete();
    set_frees.delete();
    by_txn.delete();
    for (int d = 0; d < Devices; d++) begin
      dev_reads[d].delete();
      dev_evicts[d].delete();
      devices[d].reset(cfg.snp_credits);
      devices[d].down = 1'b0;
    end
    host_reads.delete();
    host_writes.delete();
    pop_at.delete();
    internals.delete();
    chained_pending.delete();
    chain_checks.delete();
    all_ops.delete();
    host_q.delete();
    host_gap = 0;
    for (int i = 0; i < HostReads; i++) begin
      host_read_busy[i] = 1'b0;
      host_write_busy[i] = 1'b0;
    end
    walk_q.delete();
    walk_busy = 1'b0;
    walk_sent = 1'b0;
    claim_open = 1'b0;
    rsp_offer = 1'b0;
    snp_offer = 1'b0;
    snp_open_op.delete();
    snp_open_lanes.delete();
    snp_open_log.delete();
    host_rsp_offer = 1'b0;
    memory.reset();
    for (int r = 0; r < Regions; r++) begin
      vif.owner_table[r] = OwnerHome;
    end
    owner_changes.delete();
    mask_changes.delete();
  endfunction

  // reset held for some cycles; the memory behind the port keeps its contents
  task do_reset(int unsigned cycles);
    resetting = 1'b1;
    started = 1'b0;
    vif.rst_n = 1'b0;
    // counts restart with the state, as operations cut by the reset leave them uneven
    for (int e = 0; e < EvKinds; e++) begin
      evt_count[e] = 0;
      evt_expect[e] = 0;
      unsent_host_snoops[e] = 0;
    end
    dropped_evictions = 0;
    dropped_reads = 0;
    errs_seen.delete();
    errs_expected.delete();
    drive_idle();
    clear_model();
    masked = '1;
    run_cycles(cycles);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    resetting = 1'b0;
    release_cycle = now;
  endtask

  function void check_init_walk();
    if (init_cycle < release_cycle + sf_sets || init_cycle > release_cycle + sf_sets + 16) begin
      fail($sformatf("init walk of %0d sets took %0d cycles", sf_sets, init_cycle - release_cycle));
    end
  endfunction

  // the region unit lowers the masks when the init walk has ended
  task wait_init();
    int unsigned limit = 0;
    while (!started && limit < sf_sets + 200) begin
      step();
      limit++;
    end
    if (!started) begin
      fail("init_done never rose");
      return;
    end
    check_init_walk();
    set_masked('0);
  endtask

  function int unsigned open_ops();
    int unsigned count = 0;
    foreach (lines[key]) begin
      count += lines[key].queue.size();
    end
    return count;
  endfunction

  function bit idle();
    if (open_ops() != 0 || host_q.size() != 0 || !memory.idle() || walk_busy ||
        walk_q.size() != 0 || rsp_offer || snp_offer) begin
      return 1'b0;
    end
    for (int d = 0; d < Devices; d++) begin
      if (devices[d].intake.size() != 0 || devices[d].srsp_q.size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void release_holds();
    memory.hold_b_lines.delete();
  endfunction

  function void drop_discarded_all();
    foreach (lines[key]) begin
      slice_line l;
      l = lines[key];
      while (l.queue.size() != 0 && l.queue[0].discard && !l.queue[0].committed) begin
        drop(l.queue[0]);
      end
    end
  endfunction

  task drain(int unsigned limit);
    int unsigned cycles = 0;
    traffic = 1'b0;
    host_traffic = 1'b0;
    release_holds();
    while (!idle() && cycles < limit) begin
      step();
      drop_discarded_all();
      cycles++;
    end
    if (!idle()) begin
      fail($sformatf("not idle %0d cycles after traffic stopped: %0d operations open",
                     limit, open_ops()));
      foreach (lines[key]) begin
        if (lines[key].queue.size() != 0) begin
          slice_op op;
          op = lines[key].queue[0];
          $display({"  open: %s, %s, snoop %0d left %b wait %b, read %0d/%0d, ",
                    "write %0d/%0d/%0d, answered %0d"},
                   op.describe(), plan_text(op), op.snoop_seen, op.snoop_left, op.srsp_wait,
                   op.ar_seen, op.r_seen, op.aw_seen, op.w_seen, op.b_seen, op.answered);
        end
      end
    end
    run_cycles(8);
  endtask

  // checks at the end of a test

  function void check_counts();
    int unsigned exact[$] = '{EvStale, EvGoErr, EvHostProbe, EvHostInval, EvRecall};
    // an operation of a masked device that the slice discards may still have been counted
    int unsigned slack[EvKinds];
    slack[EvStale] = dropped_evictions;
    slack[EvGoErr] = dropped_reads;
    foreach (exact[i]) begin
      if (evt_count[exact[i]] + unsent_host_snoops[exact[i]] < evt_expect[exact[i]] ||
          evt_count[exact[i]] > evt_expect[exact[i]] + slack[exact[i]]) begin
        fail($sformatf("%0d %s events, the model expects %0d", evt_count[exact[i]],
                       evt_name(exact[i]), evt_expect[exact[i]]));
      end
    end
    if (evt_count[EvBackInval] < evt_expect[EvBackInval] ||
        (masked == '0 && mask_changes.size() == 0 &&
         evt_count[EvBackInval] != evt_expect[EvBackInval])) begin
      fail($sformatf("%0d back_inval events, the model saw %0d back-invalidations",
                     evt_count[EvBackInval], evt_expect[EvBackInval]));
    end
  endfunction

  function void check_errors();
    err_record_t seen[$];
    seen = errs_seen;
    foreach (errs_expected[i]) begin
      int found = -1;
      foreach (seen[k]) begin
        if (found < 0 && seen[k].cause == errs_expected[i].cause &&
            seen[k].addr == errs_expected[i].addr &&
            (!errs_expected[i].check_dev || seen[k].dev == errs_expected[i].dev)) begin
          found = k;
        end
      end
      if (found < 0) begin
        fail($sformatf("error %s of device %0d at %h was not reported",
                       errs_expected[i].cause.name(), errs_expected[i].dev,
                       errs_expected[i].addr));
      end else begin
        seen.delete(found);
      end
    end
    foreach (seen[k]) begin
      fail($sformatf("unexpected error %s of device %0d at %h", seen[k].cause.name(),
                     seen[k].dev, seen[k].addr));
    end
  endfunction

  // every device copy is in the filter, and memory holds what the model wrote
  function void check_state();
    foreach (lines[key]) begin
      slice_line l;
      l = lines[key];
      for (int d = 0; d < Devices; d++) begin
        if (devices[d].holds(l.line) && !l.presence[d] && !devices[d].down) begin
          fail($sformatf("device %0d holds %h in %s but the model filter lacks it", d, l.line,
                         devices[d].state_of(l.line).name()));
        end
      end
      if (memory.read(l.line) !== l.stored) begin
        fail($sformatf("memory of %h differs from the model", l.line));
      end
    end
  endfunction

  function void report();
    $display("cycles %0d, operations %0d taken, %0d ended, internal %0d", now, ops_taken,
             ops_done, internals_done);
    $display("GO %0d, GO_ERR %0d, WbAck %0d, host %0d, snoops %0d, memory reads %0d writes %0d",
             gos, go_errs, wbacks, host_done, snoops_sent, mem_reads, mem_writes);
    $display("answers passed by later operations %0d, reads before the owner answered %0d",
             overtakes, early_reads);
    $display("longest wait of a walk step %0d", walk_wait_max);
    for (int e = 0; e < EvKinds; e++) begin
      $display("EVENT slice_%s %0d", evt_name(e), evt_count[e]);
    end
  endfunction

  function void verdict();
    if (errors == 0) begin
      $display("TEST %s PASSED", name);
    end else begin
      $display("TEST %s FAILED (%0d errors)", name, errors);
    end
  endfunction

  task finish_test(int unsigned drain_limit = 20000);
    drain(drain_limit);
    check_counts();
    check_errors();
    check_state();
    report();
  endtask

endclass
