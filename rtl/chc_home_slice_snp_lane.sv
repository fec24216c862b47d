`include "chc_assert.svh"

module chc_home_slice_snp_lane
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
#(
    parameter int unsigned SliceIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic masked_i,

    // transactions with a snoop for this device
    input  txn_vec_t            ready_i,
    input  snp_op_e  [Txns-1:0] op_i,
    input  line_hi_t [Txns-1:0] line_i,
    output txn_vec_t            pick_o,
    output txn_vec_t            held_o,
    output txn_vec_t            sent_o,

    // toward the link
    output logic     valid_o,
    output snp_msg_t snp_o,
    input  logic     grant_i
);

  logic valid_q;
  txn_vec_t onehot_q;
  txn_idx_t idx_q;
  snp_op_e op_q;
  line_hi_t line_q;

  logic load;
  txn_vec_t grant;
  txn_idx_t grant_idx;
  logic grant_valid;
  snp_op_e pick_op;
  line_hi_t pick_line;

  // a masked device takes nothing, and what the lane holds for it is dropped
  assign load = !masked_i && (!valid_q || grant_i);

  chc_home_pick #(
      .N     (Txns),
      .Groups(PickGroups)
  ) u_pick (
      .clk_i,
      .rst_ni,
      .req_i      (ready_i),
      .advance_i  (load),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (grant_valid)
  );

  // payload of the one-hot pick
  always_comb begin
    logic [$bits(snp_op_e)-1:0] op_bits;
    op_bits   = '0;
    pick_line = '0;
    for (int unsigned i = 0; i < Txns; i++) begin
      op_bits |= grant[i] ? op_i[i] : '0;
      pick_line |= grant[i] ? line_i[i] : '0;
    end
    pick_op = snp_op_e'(op_bits);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      onehot_q <= '0;
    end else if (masked_i) begin
      valid_q  <= 1'b0;
      onehot_q <= '0;
    end else if (load) begin
      valid_q  <= grant_valid;
      onehot_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && grant_valid) begin
      idx_q  <= grant_idx;
      op_q   <= pick_op;
      line_q <= pick_line;
    end
  end

  assign valid_o = valid_q && !masked_i;
  assign snp_o = '{
          op: op_q,
          addr: line_of(line_q, slice_t'(SliceIndex)),
          tag: snp_tag_of(slice_t'(SliceIndex), idx_q)
      };

  assign pick_o = load ? grant : '0;
  assign held_o = onehot_q;
  assign sent_o = (valid_o && grant_i) ? onehot_q : '0;

  `CHC_ASSERT(GrantOnValid, grant_i |-> valid_o)
  `CHC_ASSERT(HeldOneHot, $onehot0(onehot_q) && ((onehot_q != '0) == valid_q))
  `CHC_ASSERT(HeldIsIndex, valid_q |-> onehot_q[idx_q])
  `CHC_ASSERT(PickReady, (pick_o & ~ready_i) == '0)
  `CHC_ASSERT(NoPickOfHeld, (pick_o & onehot_q) == '0)
  `CHC_ASSERT(Stable, valid_o && !grant_i |=> masked_i || (valid_o && $stable(snp_o)))
  `CHC_ASSERT_KNOWN(ValidKnown, valid_o)
  `CHC_ASSERT_KNOWN(SnpKnown, valid_o ? snp_o : '0)

endmodule
