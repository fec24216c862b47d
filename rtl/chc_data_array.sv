`include "chc_assert.svh"

module chc_data_array
  import chc_pkg::*;
#(
    parameter  int unsigned Sets     = SetsDefault,
    localparam int unsigned Rows     = Sets * Ways,
    localparam int unsigned RowWidth = $clog2(Rows)
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 read, row returned in S4 after the S3 bypass
    input  logic                 rd_en_i,
    input  logic  [RowWidth-1:0] rd_row_i,
    output data_t                rd_data_o,

    // S4 merged write of the row read two cycles before
    input  logic                 wr_en_i,
    input  logic  [RowWidth-1:0] wr_row_i,
    input  data_t                wr_data_i,
    input  strb_t                wr_strb_i,
    output data_t                wr_merged_o
);

  logic s3_valid_q;
  logic [RowWidth-1:0] s3_row_q;
  logic s4_valid_q;
  logic [RowWidth-1:0] s4_row_q;
  data_t s4_data_q;
  logic last_valid_q;
  logic [RowWidth-1:0] last_row_q;
  data_t last_data_q;
  data_t ram_data;
  data_t s3_data;
  logic bypass_now;
  logic bypass_last;

  // merge
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrbWidth; byte_index++) begin
      wr_merged_o[8*byte_index+:8] = wr_strb_i[byte_index] ? wr_data_i[8*byte_index+:8] :
          s4_data_q[8*byte_index+:8];
    end
  end

  chc_ram_1r1w #(
      .Depth(Rows),
      .Width(DataWidth)
  ) u_ram (
      .clk_i,
      .rst_ni,
      .rd_en_i,
      .rd_addr_i(rd_row_i),
      .rd_data_o(ram_data),
      .wr_en_i,
      .wr_addr_i(wr_row_i),
      .wr_data_i(wr_merged_o)
  );

  // S3 bypass from the S4 write, then from last cycle's write
  assign bypass_now  = wr_en_i && (wr_row_i == s3_row_q);
  assign bypass_last = last_valid_q && (last_row_q == s3_row_q);

  always_comb begin
    if (bypass_now) begin
      s3_data = wr_merged_o;
    end else if (bypass_last) begin
      s3_data = last_data_q;
    end else begin
      s3_data = ram_data;
    end
  end

  assign rd_data_o = s4_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q   <= 1'b0;
      s4_valid_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      s3_valid_q   <= rd_en_i;
      s4_valid_q   <= s3_valid_q;
      last_valid_q <= wr_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_row_q <= rd_row_i;
    s4_row_q <= s3_row_q;
    last_row_q <= wr_row_i;
    last_data_q <= wr_merged_o;
    if (s3_valid_q) begin
      s4_data_q <= s3_data;
    end
  end

  // a read that met a write in its own cycle is always served by the bypass
  logic read_collision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_collision_q <= 1'b0;
    end else begin
      read_collision_q <= rd_en_i && wr_en_i && (rd_row_i == wr_row_i);
    end
  end

  `CHC_ASSERT(CollisionBypassed, read_collision_q |-> s3_valid_q && (bypass_now || bypass_last))
  `CHC_ASSERT(WriteAfterRead, wr_en_i |-> s4_valid_q && (s4_row_q == wr_row_i))
  `CHC_ASSERT_KNOWN(WriteEnableKnown, wr_en_i)
  `CHC_COVER(BypassLast, s3_valid_q && bypass_last && !bypass_now)

endmodule
