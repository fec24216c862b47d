`include "chc_assert.svh"

module chc_port_buf #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  logic [     Width-1:0] data_i,
    input  logic                  pop_i,
    output logic                  valid_o,
    output logic [     Width-1:0] data_o,
    output logic [CountWidth-1:0] count_o
);

  // entries shift toward slot 0, so the head always comes straight from a flop
  logic [Depth-1:0][Width-1:0] entry_q, entry_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic do_pop;
  logic [CountWidth-1:0] fill;

  assign valid_o = (count_q != '0);
  assign data_o = entry_q[0];
  assign count_o = count_q;

  assign do_pop = pop_i && valid_o;
  assign fill = count_q - CountWidth'(do_pop);

  always_comb begin
    entry_d = entry_q;
    if (do_pop) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        entry_d[i] = entry_q[i+1];
      end
    end
    if (push_i) begin
      entry_d[fill] = data_i;
    end
    count_d = fill + CountWidth'(push_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  `CHC_ASSERT(PushNotFull, push_i |-> (fill < CountWidth'(Depth)))
  `CHC_ASSERT(PopNotEmpty, pop_i |-> valid_o)
  `CHC_ASSERT_KNOWN(PushKnown, push_i)
  `CHC_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
