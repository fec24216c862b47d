module tb_ram;
  import chc_pkg::*;

  localparam int unsigned SmallDepth = 16;
  localparam int unsigned SmallWidth = 32;
  localparam int unsigned BigDepth = 256;
  localparam int unsigned BigWidth = 100;
  localparam int unsigned Cycles = 4000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // one flop array and one tiled macro array, same stimulus
  logic small_rd_en, small_wr_en;
  logic [$clog2(SmallDepth)-1:0] small_rd_addr, small_wr_addr;
  logic [SmallWidth-1:0] small_wr_data, small_rd_data;
  logic big_rd_en, big_wr_en;
  logic [$clog2(BigDepth)-1:0] big_rd_addr, big_wr_addr;
  logic [BigWidth-1:0] big_wr_data, big_rd_data;

  chc_ram_1r1w #(
      .Depth(SmallDepth),
      .Width(SmallWidth)
  ) u_small (
      .clk_i,
      .rst_ni,
      .rd_en_i  (small_rd_en),
      .rd_addr_i(small_rd_addr),
      .rd_data_o(small_rd_data),
      .wr_en_i  (small_wr_en),
      .wr_addr_i(small_wr_addr),
      .wr_data_i(small_wr_data)
  );

  chc_ram_1r1w #(
      .Depth(BigDepth),
      .Width(BigWidth)
  ) u_big (
      .clk_i,
      .rst_ni,
      .rd_en_i  (big_rd_en),
      .rd_addr_i(big_rd_addr),
      .rd_data_o(big_rd_data),
      .wr_en_i  (big_wr_en),
      .wr_addr_i(big_wr_addr),
      .wr_data_i(big_wr_data)
  );

  class ram_model #(
      int unsigned Depth = 16,
      int unsigned Width = 32
  );
    logic [Width-1:0] mem[Depth];
    bit written[Depth];
    logic [Width-1:0] expected;
    bit expect_valid;
    bit expect_unknown;
    int unsigned checks;
    int unsigned collisions;
    int unsigned errors;

    // called at the edge with this cycle's requests
    function void step(bit rd_en, int unsigned rd_addr, bit wr_en, int unsigned wr_addr,
                       logic [Width-1:0] wr_data);
      if (rd_en) begin
        expect_unknown = wr_en && (wr_addr == rd_addr);
        expect_valid = expect_unknown || written[rd_addr];
        expected = mem[rd_addr];
      end else begin
        expect_valid = 1'b0;
      end
      if (wr_en) begin
        mem[wr_addr] = wr_data;
        written[wr_addr] = 1'b1;
      end
    endfunction

    function void check(string name, logic [Width-1:0] seen);
      if (!expect_valid) return;
      checks++;
      if (expect_unknown) begin
        collisions++;
        // a two-state simulator shows the undefined word as some value
`ifndef VERILATOR
        if (seen !== {Width{1'bx}}) begin
          errors++;
          $error("%s: read of the word being written returned %h, expected all unknown", name, seen);
        end
`endif
      end else if (seen !== expected) begin
        errors++;
        $error("%s: read %h, expected %h", name, seen, expected);
      end
    endfunction
  endclass

  ram_model #(SmallDepth, SmallWidth) small_model = new();
  ram_model #(BigDepth, BigWidth) big_model = new();

  initial begin
    small_rd_en = 1'b0;
    small_wr_en = 1'b0;
    big_rd_en = 1'b0;
    big_wr_en = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      small_rd_en = $urandom_range(0, 1);
      small_wr_en = $urandom_range(0, 1);
      small_rd_addr = $urandom_range(0, SmallDepth - 1);
      // force same-address collisions often
      small_wr_addr = ($urandom_range(0, 3) == 0) ? small_rd_addr : $urandom_range(0, SmallDepth - 1);
      small_wr_data = {$urandom};
      big_rd_en = $urandom_range(0, 1);
      big_wr_en = $urandom_range(0, 1);
      big_rd_addr = $urandom_range(0, BigDepth - 1);
      big_wr_addr = ($urandom_range(0, 3) == 0) ? big_rd_addr : $urandom_range(0, BigDepth - 1);
      big_wr_data = {$urandom, $urandom, $urandom, $urandom};
      @(posedge clk_i);
      small_model.step(small_rd_en, small_rd_addr, small_wr_en, small_wr_addr, small_wr_data);
      big_model.step(big_rd_en, big_rd_addr, big_wr_en, big_wr_addr, big_wr_data);
      #0.5;
      small_model.check("flop array", small_rd_data);
      big_model.check("macro array", big_rd_data);
    end

    if (small_model.collisions == 0 || big_model.collisions == 0 ||
        small_model.checks < 1000 || big_model.checks < 1000) begin
      $error("stimulus too weak: %0d/%0d checks, %0d/%0d collisions", small_model.checks,
             big_model.checks, small_model.collisions, big_model.collisions);
      $display("TEST ram FAILED");
    end else if (small_model.errors + big_model.errors != 0) begin
      $display("TEST ram FAILED");
    end else begin
      $display("checks %0d and %0d, collisions %0d and %0d", small_model.checks, big_model.checks,
               small_model.collisions, big_model.collisions);
      $display("TEST ram PASSED");
    end
    $finish;
  end

endmodule
