`include "chc_assert.svh"

module chc_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic                  valid_o,
    output logic [     Width-1:0] data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // storage sits behind the ram wrapper, whose read data comes a cycle late,
  // so a two-entry head buffer keeps the fifo first-word-fall-through
  logic [PtrWidth-1:0] wr_ptr_q, wr_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q, rd_ptr_d;
  logic [CountWidth-1:0] ram_count_q, ram_count_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic ram_inflight_q;
  logic [1:0] head_count_q, head_count_d;
  logic [Width-1:0] head0_q, head0_d;
  logic [Width-1:0] head1_q, head1_d;

  logic do_push;
  logic do_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [Width-1:0] ram_rd_data;
  logic [2:0] head_space;

  assign full_o = (count_q == CountWidth'(Depth));
  assign valid_o = (head_count_q != 2'd0);
  assign data_o = head0_q;
  assign count_o = count_q;

  // a full fifo takes a push in the cycle of a pop
  assign do_push = push_i && (!full_o || do_pop);
  assign do_pop = pop_i && valid_o;

  // head slots not yet claimed after this cycle's pop
  assign head_space = 3'd2 - 3'(head_count_q) - 3'(ram_inflight_q) + 3'(do_pop);

  assign bypass = do_push && (ram_count_q == '0) && (head_space != 3'd0);
  assign ram_write = do_push && !bypass;
  assign ram_read = (ram_count_q != '0) && (head_space != 3'd0);

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    ram_count_d = ram_count_q;
    count_d = count_q;
    head_count_d = head_count_q;
    head0_d = head0_q;
    head1_d = head1_q;

    if (ram_write) begin
      wr_ptr_d = (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
    end
    if (ram_read) begin
      rd_ptr_d = (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
    end
    ram_count_d = ram_count_q + CountWidth'(ram_write) - CountWidth'(ram_read);
    count_d = count_q + CountWidth'(do_push) - CountWidth'(do_pop);

    // head buffer: drop the popped word, then append ram data, then bypass
    if (do_pop) begin
      head0_d = head1_q;
      head_count_d = head_count_q - 2'd1;
    end
    if (ram_inflight_q) begin
      if (head_count_d == 2'd0) begin
        head0_d = ram_rd_data;
      end else begin
        head1_d = ram_rd_data;
      end
      head_count_d = head_count_d + 2'd1;
    end
    if (bypass) begin
      if (head_count_d == 2'd0) begin
        head0_d = data_i;
      end else begin
        head1_d = data_i;
      end
      head_count_d = head_count_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      ram_inflight_q <= 1'b0;
      head_count_q <= 2'd0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      ram_count_q <= ram_count_d;
      count_q <= count_d;
      ram_inflight_q <= ram_read;
      head_count_q <= head_count_d;
    end
  end

  // head words carry data only
  always_ff @(posedge clk_i) begin
    head0_q <= head0_d;
    head1_q <= head1_d;
  end

  chc_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i,
      .rst_ni,
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(data_i)
  );

  `CHC_ASSERT(NoPushWhenFull, push_i |-> (!full_o || pop_i))
  `CHC_ASSERT(NoPopWhenEmpty, pop_i |-> valid_o)
  `CHC_ASSERT(CountInRange, count_q <= CountWidth'(Depth))
  `CHC_ASSERT(HeadInRange, head_count_q <= 2'd2)
  `CHC_ASSERT(CountsAgree,
              count_q == ram_count_q + CountWidth'(head_count_q) + CountWidth'(ram_inflight_q))

endmodule
