class hport_tests;

  hport_flow env;
  hport_test_host host;
  hport_test_regs regs;
  hport_test_link link;
  hport_test_rules rules;
  hport_test_filter filter;
  hport_test_region region;
  hport_test_reset reset;
  hport_test_lanes lanes;

  function new(hport_flow env);
    this.env = env;
    host = new(env);
    regs = new(env);
    link = new(env);
    rules = new(env);
    filter = new(env);
    region = new(env);
    reset = new(env);
    lanes = new(env);
  endfunction

  task run(string name);
    bit found = 0;
    if (!found) host.run(name, found);
    if (!found) regs.run(name, found);
    if (!found) link.run(name, found);
    if (!found) rules.run(name, found);
    if (!found) filter.run(name, found);
    if (!found) region.run(name, found);
    if (!found) reset.run(name, found);
    if (!found) lanes.run(name, found);
    if (!found) env.error($sformatf("no test named %s", name));
  endtask

endclass
