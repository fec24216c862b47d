`include "chc_assert.svh"

module chc_wbt_outq #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o,
    input  logic             ready_i,
    output logic [      1:0] count_o
);

  // head register drives the outputs, the second register catches a push
  // while the head waits
  logic head_valid_q, head_valid_d;
  logic tail_valid_q, tail_valid_d;
  logic [Width-1:0] head_q, head_d;
  logic [Width-1:0] tail_q, tail_d;
  logic pop;

  assign pop = head_valid_q && ready_i;

  always_comb begin
    head_valid_d = head_valid_q;
    tail_valid_d = tail_valid_q;
    head_d = head_q;
    tail_d = tail_q;
    if (pop || !head_valid_q) begin
      if (tail_valid_q) begin
        head_valid_d = 1'b1;
        head_d = tail_q;
        tail_valid_d = push_i;
        tail_d = data_i;
      end else begin
        head_valid_d = push_i;
        head_d = data_i;
      end
    end else if (push_i) begin
      tail_valid_d = 1'b1;
      tail_d = data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
      tail_valid_q <= tail_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    tail_q <= tail_d;
  end

  assign valid_o = head_valid_q;
  assign data_o  = head_q;
  assign count_o = 2'(head_valid_q) + 2'(tail_valid_q);

  `CHC_ASSERT_KNOWN(PushKnown, push_i)
  `CHC_ASSERT_KNOWN(ReadyKnown, ready_i)
  `CHC_ASSERT(NoOverflow, push_i |-> !(head_valid_q && tail_valid_q))
  `CHC_ASSERT(TailBehindHead, tail_valid_q |-> head_valid_q)
  `CHC_ASSERT(HeadHeld, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `CHC_PROVE(ProveTailBehindHead, !tail_valid_q || head_valid_q)

endmodule
