module chc_state_checker
  import chc_pkg::*;
  import chc_bhome_pkg::*;
#(
    parameter int unsigned Sets = SetsDefault,
    parameter int unsigned Instances = 4,
    parameter int unsigned SweepCycles = 4096
) (
    input logic clk_i,
    input logic [Instances-1:0] rst_ni,
    input tag_obs_t [Banks-1:0] tag_obs_i[Instances]
);

  localparam int unsigned SetWidth = $clog2(Sets);

  typedef struct {
    line_t line;
    line_state_e state;
  } held_t;

  // what every instance holds, from its tag writes
  held_t ways[Instances][int];
  line_state_e states[Instances][line_t];
  int location[Instances][line_t];
  int unsigned cycles;
  bit reported[line_t];

  function automatic void fail(string msg);
    tb_error($sformatf("state checker: %s", msg));
  endfunction

  function automatic int way_key(int bank, line_t line, way_t way);
    return (bank << (SetWidth + WayWidth)) | (int'(line[BankWidth+:SetWidth]) << WayWidth) |
        int'(way);
  endfunction

  function automatic string holder_list(line_t line);
    string text = "";
    for (int inst = 0; inst < Instances; inst++) begin
      if (states[inst].exists(line))
        text = {text, $sformatf(" instance %0d %s", inst, states[inst][line].name())};
    end
    if (chc_bhome::current != null && chc_bhome::current.host_state(line) != StI)
      text = {text, $sformatf(" host %s", chc_bhome::current.host_state(line).name())};
    return text;
  endfunction

  // one writer or many readers across instances and host
  function automatic void check_line(line_t line);
    int writers = 0;
    int readers = 0;
    line_state_e host = StI;
    for (int inst = 0; inst < Instances; inst++) begin
      if (!states[inst].exists(line)) continue;
      if (states[inst][line] inside {StE, StM}) writers++;
      else if (states[inst][line] == StS) readers++;
    end
    if (chc_bhome::current != null) host = chc_bhome::current.host_state(line);
    if (host inside {StE, StM}) writers++;
    else if (host == StS) readers++;
    // each line is reported once, at the first cycle it breaks the rule
    if ((writers > 1 || (writers == 1 && readers > 0)) && !reported.exists(line)) begin
      reported[line] = 1;
      fail($sformatf("line %h held by%s", line, holder_list(line)));
    end
  endfunction

  function automatic void observe(int inst, int bank, tag_obs_t obs, ref line_t touched[$]);
    int key = way_key(bank, obs.line, obs.way);
    if (int'(obs.line[BankWidth-1:0]) != bank)
      fail($sformatf("instance %0d bank %0d writes a tag of line %h", inst, bank, obs.line));
    if (ways[inst].exists(key)) begin
      line_t old = ways[inst][key].line;
      if (location[inst].exists(old) && location[inst][old] == key) begin
        states[inst].delete(old);
        location[inst].delete(old);
      end
      ways[inst].delete(key);
      touched.push_back(old);
    end
    if (obs.state != StI) begin
      if (location[inst].exists(obs.line) && location[inst][obs.line] != key)
        fail($sformatf("instance %0d holds line %h in two ways", inst, obs.line));
      ways[inst][key] = '{line: obs.line, state: obs.state};
      states[inst][obs.line] = obs.state;
      location[inst][obs.line] = key;
    end
    touched.push_back(obs.line);
  endfunction

  always @(posedge clk_i) begin
    line_t touched[$];
    if (chc_bhome::current != null) chc_bhome::current.watch_host = 1;

    for (int inst = 0; inst < Instances; inst++) begin
      if (rst_ni[inst] !== 1'b1) begin
        ways[inst].delete();
        states[inst].delete();
        location[inst].delete();
        continue;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (tag_obs_i[inst][bank].valid === 1'b1)
          observe(inst, bank, tag_obs_i[inst][bank], touched);
        else if (tag_obs_i[inst][bank].valid !== 1'b0)
          fail($sformatf("instance %0d bank %0d tag write valid unknown", inst, bank));
      end
    end

    if (chc_bhome::current != null) begin
      while (chc_bhome::current.host_touched.size() != 0)
      touched.push_back(chc_bhome::current.host_touched.pop_front());
    end
    foreach (touched[i]) check_line(touched[i]);

    // a full sweep now and then
    cycles++;
    if (cycles % SweepCycles == 0) begin
      for (int inst = 0; inst < Instances; inst++) begin
        line_t line;
        if (states[inst].first(line)) begin
          do check_line(line); while (states[inst].next(line));
        end
      end
    end
  end

endmodule
