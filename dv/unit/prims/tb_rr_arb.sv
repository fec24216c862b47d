module tb_rr_arb;

  localparam int unsigned N = 7;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic [N-1:0] req, grant;
  logic [$clog2(N)-1:0] grant_idx;
  logic advance, valid;

  chc_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (req),
      .advance_i  (advance),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (valid)
  );

  // reference: after a grant to k, the next grant goes to the first
  // requester after k in circular order
  int last;
  int unsigned errors = 0;
  int unsigned grants[N];

  initial begin
    req = '0;
    advance = 1'b0;
    last = N - 1;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int expected;
      @(negedge clk_i);
      expected = -1;
      req = N'($urandom) & N'($urandom);
      advance = ($urandom_range(0, 3) != 0);
      #0.1;
      for (int step = 1; step <= N; step++) begin
        automatic int candidate = (last + step) % N;
        if (req[candidate] && expected < 0) expected = candidate;
      end
      if (expected < 0) begin
        if (valid || grant != '0) begin
          errors++;
          $error("grant without request");
        end
      end else begin
        if (!valid || grant != (N'(1) << expected) || grant_idx != expected) begin
          errors++;
          $error("cycle %0d: req %b last %0d grant %b, expected %0d", cycle, req, last, grant,
                 expected);
        end
        if (advance) begin
          last = expected;
          grants[expected]++;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      if (grants[i] < Cycles / (4 * N)) begin
        errors++;
        $error("requester %0d granted only %0d times", i, grants[i]);
      end
    end
    $display("TEST rr_arb %s", (errors == 0) ? "PASSED" : "FAILED");
    $finish;
  end

endmodule
