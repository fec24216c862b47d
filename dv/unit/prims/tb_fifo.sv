module tb_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // a shallow flop fifo and a deep one on macros
  logic push_small, pop_small, full_small, valid_small;
  logic [Width-1:0] data_in_small, data_out_small;
  logic [$clog2(5+1)-1:0] count_small;
  logic push_big, pop_big, full_big, valid_big;
  logic [99:0] data_in_big, data_out_big;
  logic [$clog2(64+1)-1:0] count_big;

  chc_fifo #(
      .Width(Width),
      .Depth(5)
  ) u_small (
      .clk_i,
      .rst_ni,
      .push_i (push_small),
      .data_i (data_in_small),
      .full_o (full_small),
      .pop_i  (pop_small),
      .valid_o(valid_small),
      .data_o (data_out_small),
      .count_o(count_small)
  );

  chc_fifo #(
      .Width(100),
      .Depth(64)
  ) u_big (
      .clk_i,
      .rst_ni,
      .push_i (push_big),
      .data_i (data_in_big),
      .full_o (full_big),
      .pop_i  (pop_big),
      .valid_o(valid_big),
      .data_o (data_out_big),
      .count_o(count_big)
  );

  logic [Width-1:0] small_queue[$];
  logic [99:0] big_queue[$];
  int unsigned errors = 0;
  int unsigned pops = 0;
  int unsigned full_seen = 0;
  int unsigned one_cycle_latency = 0;

  initial begin
    push_small = 1'b0;
    pop_small = 1'b0;
    push_big = 1'b0;
    pop_big = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // phases of fill-up and drain-down
      automatic int push_odds = ((cycle / 500) % 2 == 0) ? 80 : 30;
      @(negedge clk_i);
      if (valid_small !== (small_queue.size() != 0)) begin
        errors++;
        $error("small fifo valid %b with %0d entries", valid_small, small_queue.size());
      end
      if (full_small !== (small_queue.size() == 5)) begin
        errors++;
        $error("small fifo full %b with %0d entries", full_small, small_queue.size());
      end
      if (count_small != small_queue.size()) begin
        errors++;
        $error("small fifo count %0d with %0d entries", count_small, small_queue.size());
      end
      if (valid_big !== (big_queue.size() != 0) || count_big != big_queue.size()) begin
        errors++;
        $error("big fifo valid %b count %0d with %0d entries", valid_big, count_big,
               big_queue.size());
      end
      full_seen += full_small + full_big;

      push_small = !full_small && ($urandom_range(0, 99) < push_odds);
      data_in_small = Width'($urandom);
      pop_small = valid_small && ($urandom_range(0, 99) < 55);
      push_big = !full_big && ($urandom_range(0, 99) < push_odds);
      data_in_big = {$urandom, $urandom, $urandom, $urandom};
      pop_big = valid_big && ($urandom_range(0, 99) < 55);

      if (pop_small) begin
        pops++;
        if (data_out_small !== small_queue.pop_front()) begin
          errors++;
          $error("small fifo order broken at cycle %0d", cycle);
        end
      end
      if (pop_big) begin
        pops++;
        if (data_out_big !== big_queue.pop_front()) begin
          errors++;
          $error("big fifo order broken at cycle %0d", cycle);
        end
      end
      if (push_small) small_queue.push_back(data_in_small);
      if (push_big) big_queue.push_back(data_in_big);

      // a word pushed into an empty fifo is visible on the next cycle
      if (push_small && small_queue.size() == 1 && !pop_small) begin
        @(negedge clk_i);
        push_small = 1'b0;
        pop_small = 1'b0;
        push_big = 1'b0;
        pop_big = 1'b0;
        if (valid_small) one_cycle_latency++;
        else begin
          errors++;
          $error("pushed word not visible one cycle later");
        end
      end
    end

    if (pops < 10000 || full_seen == 0 || one_cycle_latency == 0) begin
      $error("stimulus too weak: %0d pops, full seen %0d, latency checks %0d", pops, full_seen,
             one_cycle_latency);
      errors++;
    end
    $display("pops %0d, full cycles %0d, latency checks %0d", pops, full_seen, one_cycle_latency);
    $display("TEST fifo %s", (errors == 0) ? "PASSED" : "FAILED");
    $finish;
  end

endmodule
