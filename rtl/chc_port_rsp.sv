`include "chc_assert.svh"

module chc_port_rsp
  import chc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // bank responses
    input  logic    [Banks-1:0] rsp_valid_i,
    input  cl_rsp_t [Banks-1:0] rsp_i,
    output logic    [Banks-1:0] rsp_ready_o,

    // local completions
    input  logic  local_valid_i,
    input  logic  local_write_i,
    input  slot_t local_idx_i,
    input  logic  local_err_i,
    output logic  local_take_o,

    // read data into the return buffer
    output logic  ret_wr_en_o,
    output slot_t ret_wr_slot_o,
    output data_t ret_wr_data_o,

    // completion, one cycle after the data write
    output logic  done_valid_o,
    output logic  done_write_o,
    output slot_t done_idx_o,
    output logic  done_err_o
);

  localparam int unsigned Sources = Banks + 1;

  logic [Sources-1:0] grant;
  logic [$clog2(Sources)-1:0] grant_idx;
  logic any;
  logic sel_write;
  slot_t sel_idx;
  logic sel_err;
  data_t sel_data;
  logic bank_granted;

  // round robin over the banks and the local completions
  chc_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      ({local_valid_i, rsp_valid_i}),
      .advance_i  (1'b1),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .valid_o    (any)
  );

  assign rsp_ready_o  = grant[Banks-1:0];
  assign local_take_o = grant[Banks];
  assign bank_granted = (grant[Banks-1:0] != '0);

  always_comb begin
    sel_write = local_write_i;
    sel_idx   = local_idx_i;
    sel_err   = local_err_i;
    sel_data  = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (grant[bank]) begin
        sel_write = rsp_i[bank].write;
        sel_idx   = rsp_i[bank].idx;
        sel_err   = rsp_i[bank].err;
        sel_data  = rsp_i[bank].data;
      end
    end
  end

  assign ret_wr_en_o   = bank_granted && !sel_write;
  assign ret_wr_slot_o = sel_idx;
  assign ret_wr_data_o = sel_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_write_o <= 1'b0;
      done_idx_o   <= '0;
      done_err_o   <= 1'b0;
    end else begin
      done_valid_o <= any;
      done_write_o <= sel_write;
      done_idx_o   <= sel_idx;
      done_err_o   <= sel_err;
    end
  end

  `CHC_ASSERT(OneResponsePerCycle, $onehot0(grant))
  `CHC_ASSERT(ReadyOnlyWithValid, (rsp_ready_o & ~rsp_valid_i) == '0)
  `CHC_ASSERT(LocalTakeWithValid, local_take_o |-> local_valid_i)
  `CHC_ASSERT(ResponseKnown, bank_granted |-> !$isunknown({sel_write, sel_idx, sel_err}))
  `CHC_ASSERT(GrantIndexAgrees, any |-> grant[grant_idx])
  `CHC_COVER(AllBanksResponding, rsp_valid_i == '1)
  `CHC_COVER(LocalWaitsForBank, local_valid_i && !local_take_o)

endmodule
