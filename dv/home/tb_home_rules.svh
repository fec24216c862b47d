// one row of the decide stage's rule table per test, a few rounds on every slice
class tb_home_test_rule extends tb_home_test;
  string rule;
  int unsigned rounds = 8;
  string none[$];

  function new(tb_home_env env, string rule);
    super.new(env);
    this.rule = rule;
  endfunction

  virtual function void configure();
    if (rule == "stale_evict") env.raw_mode = 1;
  endfunction

  function string snp(int d, string op);
    return $sformatf("%0d:%s", d, op);
  endfunction

  task host_write_line(line_t line, strb_t strb);
    bit err;
    env.host_write(line, random_data(), strb, err);
    if (err) fail($sformatf("host write of line %h failed", line));
  endtask

  task round(int unsigned n);
    int a, b, c;
    int unsigned variant = n % 3;
    line_t line = fresh_line(n % Slices);
    string step = $sformatf("%s round %0d variant %0d", rule, n, variant);
    pick_devices(a, b, c);
    if (env.raw_mode) begin
      // the scripted link takes position 3, so devices come from the other three
      int order[$] = '{0, 1, 2};
      order.shuffle();
      a = order[0];
      b = order[1];
      c = order[2];
    end

    case (rule)
      "rdshared_exclusive": begin
        if (variant == 0) env.dirty_line(a, line);
        else env.fetch_line(a, line);
        env.links.watch(line);
        env.fetch_line(b, line);
        expect_snoops(step, line, '{snp(a, "SnpData")});
        expect_grant(step, b, line, GrantS);
        expect_state(a, line, StS);
        expect_state(b, line, StS);
        host_check(line);
        expect_snoops({step, ", host read"}, line, '{snp(a, "SnpData")});
      end
      "rdshared_shared": begin
        env.fetch_line(a, line);
        env.fetch_line(c, line);
        env.links.watch(line);
        env.fetch_line(b, line);
        expect_snoops(step, line, none);
        expect_grant(step, b, line, GrantS);
        expect_state(b, line, StS);
      end
      "rdshared_none": begin
        env.links.watch(line);
        env.fetch_line(b, line);
        expect_snoops(step, line, none);
        expect_grant(step, b, line, GrantE);
        expect_state(b, line, StE);
        if (variant == 1) begin
          env.dirty_line(b, line);
          expect_state(b, line, StM);
        end
      end
      "rdown_holders": begin
        case (variant)
          0: begin
            env.fetch_line(a, line);
            env.fetch_line(c, line);
            env.links.watch(line);
            env.dirty_line(b, line);
            expect_snoops(step, line, '{snp(a, "SnpInv"), snp(c, "SnpInv")});
            expect_state(c, line, StI);
          end
          1: begin
            env.dirty_line(a, line);
            env.links.watch(line);
            env.dirty_line(b, line);
            expect_snoops(step, line, '{snp(a, "SnpInv")});
          end
          default: begin
            env.fetch_line(a, line);
            env.fetch_line(b, line);
            env.links.watch(line);
            env.dirty_line(b, line);
            expect_snoops(step, line, '{snp(a, "SnpInv")});
          end
        endcase
        expect_grant(step, b, line, GrantE);
        expect_state(a, line, StI);
        expect_state(b, line, StM);
        host_check(line);
      end
      "rdown_none": begin
        env.links.watch(line);
        env.dirty_line(b, line);
        expect_snoops(step, line, none);
        expect_grant(step, b, line, GrantE);
        expect_state(b, line, StM);
        host_check(line);
      end
      "dirty_evict": begin
        env.dirty_line(a, line);
        env.links.watch(line);
        evict_line(a, line);
        expect_snoops(step, line, none);
        expect_at_least({step, ", DirtyEvict"}, env.links.req_count[a][int'(ReqDirtyEvict)], 1);
        env.dirty_line(b, line);
        expect_snoops({step, ", RdOwn after the eviction"}, line, none);
        host_check(line);
      end
      "clean_evict": begin
        env.fetch_line(a, line);
        if (variant == 1) env.fetch_line(c, line);
        env.links.watch(line);
        evict_line(a, line);
        expect_snoops(step, line, none);
        expect_at_least({step, ", CleanEvict"}, env.links.req_count[a][int'(ReqCleanEvict)], 1);
        env.dirty_line(b, line);
        if (variant == 1) expect_snoops({step, ", RdOwn"}, line, '{snp(c, "SnpInv")});
        else expect_snoops({step, ", RdOwn"}, line, none);
        host_check(line);
      end
      "stale_evict": begin
        longint unsigned stale_before = env.links.evt_total(2);
        int tag = int'(n % 32);
        if (variant == 1) env.dirty_line(a, line);
        env.links.watch(line);
        env.raw.send_dirty(line, tag, random_data());
        env.raw.send(ReqCleanEvict, line, tag + 32);
        while (!env.raw.idle_now()) env.wait_cycles(1);
        env.wait_cycles(8);
        expect_snoops(step, line, none);
        expect_count({step, ", stale events"}, env.links.evt_total(2) - stale_before, 2);
        host_check(line);
        if (variant == 1) expect_snoops({step, ", host read"}, line, '{snp(a, "SnpProbe")});
      end
      "host_read_exclusive": begin
        if (variant == 1) env.fetch_line(a, line);
        else env.dirty_line(a, line);
        env.links.watch(line);
        host_check(line);
        expect_snoops(step, line, '{snp(a, "SnpProbe")});
        expect_state(a, line, variant == 1 ? StE : StM);
        env.fetch_line(a, line);
      end
      "host_read_other": begin
        if (variant != 2) begin
          env.fetch_line(a, line);
          env.fetch_line(b, line);
        end
        env.links.watch(line);
        host_check(line);
        expect_snoops(step, line, none);
      end
      "host_write_holders": begin
        case (variant)
          0: begin
            env.fetch_line(a, line);
            env.fetch_line(b, line);
            env.links.watch(line);
            host_write_line(line, random_strb());
            expect_snoops(step, line, '{snp(a, "SnpInv"), snp(b, "SnpInv")});
          end
          1: begin
            env.dirty_line(a, line);
            env.links.watch(line);
            host_write_line(line, random_strb());
            expect_snoops(step, line, '{snp(a, "SnpInv")});
          end
          default: begin
            env.fetch_line(a, line);
            env.links.watch(line);
            host_write_line(line, '0);
            expect_snoops(step, line, '{snp(a, "SnpInv")});
          end
        endcase
        expect_state(a, line, StI);
        expect_state(b, line, StI);
        host_check(line);
        env.fetch_line(c, line);
      end
      "host_write_none": begin
        env.links.watch(line);
        host_write_line(line, variant == 0 ? '1 : random_strb());
        expect_snoops(step, line, none);
        host_check(line);
        env.fetch_line(a, line);
      end
      default: fail($sformatf("no rule named %s", rule));
    endcase
  endtask

  // a region that device a owns refuses the other devices and the host, and serves them again
  // once released
  task go_err_round(int unsigned n);
    int a, b, c;
    region_t region = region_t'(line_region(window) + n);
    line_t base = {cfg_base(), region, 15'h0};
    line_t lines[$];
    bit refused;
    data_t data;
    bit err;
    longint unsigned go_err_before;
    pick_devices(a, b, c);
    for (int k = 0; k < 4; k++) lines.push_back(base + line_t'(k * 37 * 4 + k));
    foreach (lines[k]) env.fetch_line(b, lines[k]);
    env.dirty_line(c, lines[0]);

    env.flip(a, region, owner_of_instance(inst_id_t'(a)), 0, refused);
    foreach (lines[k]) expect_state(b, lines[k], StI);
    foreach (lines[k]) expect_state(c, lines[k], StI);
    go_err_before = env.links.go_err_count[b] + env.links.go_err_count[c];
    foreach (lines[k]) begin
      env.links.watch(lines[k]);
      env.fetch_line(a, lines[k]);
      env.dirty_line(a, lines[k]);
      env.read_line(b, lines[k], data, err);
      if (!err) fail($sformatf("device %0d read line %h of region %0d owned by %0d", b, lines[k], region, a));
      env.write_line(c, lines[k], random_data(), '1, err);
      if (!err) fail($sformatf("device %0d wrote line %h of region %0d owned by %0d", c, lines[k], region, a));
      env.host_read(lines[k], data, err);
      if (!err) fail($sformatf("host read line %h of region %0d owned by %0d", lines[k], region, a));
      expect_snoops($sformatf("go_err round %0d", n), lines[k], none);
    end
    expect_count("GO_ERR answers", env.links.go_err_count[b] + env.links.go_err_count[c] - go_err_before,
                 2 * lines.size());

    env.flip(a, region, OwnerHome, 0, refused);
    foreach (lines[k]) begin
      env.fetch_line(b, lines[k]);
      host_check(lines[k]);
    end
  endtask

  function window_base_t cfg_base();
    return env.cfg.hbm_base;
  endfunction

  virtual task body();
    for (int unsigned n = 0; n < scaled(rounds); n++) begin
      if (rule == "go_err") go_err_round(n);
      else round(n);
    end
  endtask
endclass
