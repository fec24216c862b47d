module tb_group_arb;

  localparam int unsigned N = 64;
  localparam int unsigned Group = 8;
  localparam int unsigned Groups = N / Group;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic [N-1:0] req, grant;
  logic [$clog2(N)-1:0] grant_idx;
  logic advance, valid;

  chc_group_arb #(
      .N    (N),
      .Group(Group)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (req),
      .advance_i  (advance),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (valid)
  );

  // reference: after a grant in group g at position k, the next grant goes to
  // the first requesting group after g in circular order, and inside that
  // group to the first requester after the one it was last granted
  int last_group;
  int last_local[Groups];
  int unsigned errors = 0;
  int unsigned grants[N];

  function automatic logic [N-1:0] draw_requests();
    logic [N-1:0] vector;
    // sparse, dense and single-group patterns, so that both levels wrap
    case ($urandom_range(
        0, 3
    ))
      0: vector = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
      1: vector = {$urandom, $urandom} | {$urandom, $urandom};
      2: vector = N'($urandom_range(0, 255)) << (Group * $urandom_range(0, Groups - 1));
      default: vector = N'(1) << $urandom_range(0, N - 1);
    endcase
    return vector;
  endfunction

  initial begin
    req = '0;
    advance = 1'b0;
    last_group = Groups - 1;
    foreach (last_local[g]) last_local[g] = Group - 1;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int expected_group;
      int expected;
      @(negedge clk_i);
      req = draw_requests();
      advance = ($urandom_range(0, 3) != 0);
      #0.1;
      expected_group = -1;
      expected = -1;
      for (int step = 1; step <= Groups; step++) begin
        automatic int candidate = (last_group + step) % Groups;
        if (req[candidate*Group+:Group] != '0 && expected_group < 0) expected_group = candidate;
      end
      if (expected_group >= 0) begin
        for (int step = 1; step <= Group; step++) begin
          automatic int candidate = (last_local[expected_group] + step) % Group;
          if (req[expected_group*Group+candidate] && expected < 0) begin
            expected = expected_group * Group + candidate;
          end
        end
      end
      if (expected < 0) begin
        if (valid || grant != '0) begin
          errors++;
          $error("grant without request");
        end
      end else begin
        if (!valid || grant != (N'(1) << expected) || grant_idx != expected) begin
          errors++;
          $error("cycle %0d: req %h grant %h, expected %0d", cycle, req, grant, expected);
        end
        if (advance) begin
          last_group = expected_group;
          last_local[expected_group] = expected % Group;
          grants[expected]++;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      if (grants[i] < Cycles / (16 * N)) begin
        errors++;
        $error("requester %0d granted only %0d times", i, grants[i]);
      end
    end
    $display("TEST group_arb %s", (errors == 0) ? "PASSED" : "FAILED");
    $finish;
  end

endmodule
