`include "chc_assert.svh"

module chc_home_link_return #(
    parameter int unsigned Initial = 16,
    parameter int unsigned Events = 4,
    localparam int unsigned CountWidth = $clog2(Initial + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              load_i,
    input  logic              live_i,
    input  logic [Events-1:0] free_i,
    output logic              credit_o
);

  typedef logic [CountWidth-1:0] count_t;

  // frees are registered before they are counted, so the slices' pops reach only a flop
  logic [Events-1:0] free_q;
  count_t owed_q, owed_d;
  count_t owed;
  logic credit_q, credit_d;

  always_comb begin
    owed = owed_q;
    for (int i = 0; i < Events; i++) begin
      owed = owed + count_t'(free_q[i]);
    end

    credit_d = 1'b0;
    owed_d   = '0;
    if (load_i) begin
      owed_d = count_t'(Initial);
    end else if (live_i) begin
      credit_d = (owed != '0);
      owed_d   = owed - count_t'(credit_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '0;
      owed_q   <= '0;
      credit_q <= 1'b0;
    end else begin
      free_q   <= free_i;
      owed_q   <= owed_d;
      credit_q <= credit_d;
    end
  end

  assign credit_o = credit_q;

  `CHC_ASSERT_KNOWN(ControlKnown, {load_i, live_i, free_i})
  `CHC_ASSERT(LoadOnlyWhenIdle, load_i |-> !live_i && (owed_q == '0) && (free_q == '0))
  `CHC_ASSERT(OwedInRange, owed_q <= count_t'(Initial))
  `CHC_ASSERT(NoOverflow, live_i |-> 32'(owed) <= Initial)
  `CHC_ASSERT(IdleWhileNotLive, !live_i && !load_i |=> (owed_q == '0) && !credit_o)
  `CHC_PROVE(ProveOwedInRange, owed_q <= count_t'(Initial))

endmodule
