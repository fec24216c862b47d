`include "chc_assert.svh"

module chc_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseFlops = (Depth * Width) <= FlopLimitBits;

  // macro choice by depth
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // a read of the word written in the same cycle is undefined
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
`ifndef SYNTHESIS
        if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
          rd_data_q <= 'x;
        end else begin
          rd_data_q <= mem_q[rd_addr_i];
        end
`else
        rd_data_q <= mem_q[rd_addr_i];
`endif
      end
    end

    assign rd_data_o = rd_data_q;
  end else begin : g_macros
    logic [PaddedWidth-1:0] wr_data_padded;
    logic [Rows-1:0][PaddedWidth-1:0] rd_data_rows;
    logic [PaddedWidth-1:0] rd_data_padded;

    assign wr_data_padded = PaddedWidth'(wr_data_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;
      logic [MacroAddrWidth-1:0] row_rd_addr;
      logic [MacroAddrWidth-1:0] row_wr_addr;

      if (Rows > 1) begin : g_decode
        assign row_rd_en = rd_en_i && (rd_addr_i[AddrWidth-1:MacroAddrWidth] == row);
        assign row_wr_en = wr_en_i && (wr_addr_i[AddrWidth-1:MacroAddrWidth] == row);
      end else begin : g_single
        assign row_rd_en = rd_en_i;
        assign row_wr_en = wr_en_i;
      end
      assign row_rd_addr = MacroAddrWidth'(rd_addr_i);
      assign row_wr_addr = MacroAddrWidth'(wr_addr_i);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == 32) begin : g_m32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (row_rd_addr),
              .rdata_out(rd_data_rows[row][column*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (row_wr_addr),
              .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_m64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (row_rd_addr),
              .rdata_out(rd_data_rows[row][column*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (row_wr_addr),
              .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_m128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (row_rd_addr),
              .rdata_out(rd_data_rows[row][column*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (row_wr_addr),
              .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // row select follows the registered read address
    if (Rows > 1) begin : g_row_sel
      logic [RowWidth-1:0] rd_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= rd_addr_i[AddrWidth-1:MacroAddrWidth];
        end
      end

      assign rd_data_padded = rd_data_rows[rd_row_q];
    end else begin : g_row_only
      assign rd_data_padded = rd_data_rows[0];
    end
    assign rd_data_o = rd_data_padded[Width-1:0];
  end

  `CHC_ASSERT_KNOWN(ReadEnableKnown, rd_en_i)
  `CHC_ASSERT_KNOWN(WriteEnableKnown, wr_en_i)
  `CHC_ASSERT(ReadAddrInRange, rd_en_i |-> (32'(rd_addr_i) < Depth))
  `CHC_ASSERT(WriteAddrInRange, wr_en_i |-> (32'(wr_addr_i) < Depth))

endmodule
