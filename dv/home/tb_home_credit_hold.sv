// credit pulses of one channel from a device to the home, held back while hold_i is set and
// handed over one per cycle afterwards
module tb_home_credit_hold (
    input  logic        clk_i,
    input  logic        active_i,
    input  logic        hold_i,
    input  logic        credit_i,
    output logic        credit_o,
    output int unsigned owed_o,
    output int unsigned held_o
);

  int unsigned owed = 0;
  int unsigned held = 0;

  assign credit_o = active_i && !hold_i && (credit_i || owed != 0);
  assign owed_o = owed;
  assign held_o = held;

  // a device that leaves its link takes its credits with it
  always @(posedge clk_i) begin
    if (!active_i) begin
      owed <= 0;
    end else begin
      owed <= owed + int'(credit_i) - int'(credit_o);
      if (hold_i && credit_i) held <= held + 1;
    end
  end

endmodule
