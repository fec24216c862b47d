`include "chc_assert.svh"

module chc_home_slice_data
  import chc_pkg::*;
  import chc_home_pkg::*;
  import chc_home_slice_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // writes, where the decide stage's data always wins its bank
    input  logic      s3_wr_i,
    input  txn_idx_t  s3_idx_i,
    input  buf_word_t s3_word_i,
    input  logic      srsp_wr_i,
    input  txn_idx_t  srsp_idx_i,
    input  buf_word_t srsp_word_i,
    output logic      srsp_grant_o,
    input  logic      mem_wr_i,
    input  txn_idx_t  mem_idx_i,
    input  buf_word_t mem_word_i,
    output logic      mem_grant_o,
    output logic      starve_o,

    // reads, data in the next cycle
    input  logic      [ Readers-1:0] rd_req_i,
    input  txn_idx_t  [ Readers-1:0] rd_idx_i,
    output logic      [ Readers-1:0] rd_grant_o,
    output buf_word_t [BufBanks-1:0] rd_data_o
);

  localparam int unsigned BankAddrWidth = TxnWidth - 1;
  localparam int unsigned ReaderIdxWidth = $clog2(Readers);

  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [Readers-1:0] reader_vec_t;
  typedef logic [PrecedenceWidth-1:0] behind_t;

  localparam reader_vec_t WriteReader = reader_vec_t'(1) << ReaderWrite;

  logic [BufBanks-1:0] prefer_srsp_q;
  behind_t [BufBanks-1:0] write_behind_q;
  logic starve_q;
  logic starve_d;
  logic [BufBanks-1:0][Readers-1:0] bank_rd_grant;
  logic [BufBanks-1:0] srsp_bank_grant;
  logic [BufBanks-1:0] mem_bank_grant;

  for (genvar b = 0; b < BufBanks; b++) begin : g_bank
    logic s3_here;
    logic srsp_here;
    logic mem_here;
    logic wr_en;
    bank_addr_t wr_addr;
    buf_word_t wr_word;
    reader_vec_t rd_here;
    reader_vec_t first_here;
    reader_vec_t first_grant;
    // verilator lint_off UNUSEDSIGNAL
    // the read address is selected by the one-hot grant
    logic [ReaderIdxWidth-1:0] first_idx;
    // verilator lint_on UNUSEDSIGNAL
    logic first_valid;
    logic write_here;
    logic write_turn;
    logic rd_en;
    bank_addr_t rd_addr;
    logic [$bits(buf_word_t)-1:0] rd_bits;

    assign s3_here = s3_wr_i && (s3_idx_i[0] == 1'(b));
    assign srsp_here = srsp_wr_i && (srsp_idx_i[0] == 1'(b));
    assign mem_here = mem_wr_i && (mem_idx_i[0] == 1'(b));

    // the snoop response and memory paths take turns when they meet
    assign srsp_bank_grant[b] = !s3_here && srsp_here && (!mem_here || prefer_srsp_q[b]);
    assign mem_bank_grant[b] = !s3_here && mem_here && !srsp_bank_grant[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prefer_srsp_q[b] <= 1'b0;
      end else if (srsp_here && mem_here && !s3_here) begin
        prefer_srsp_q[b] <= !prefer_srsp_q[b];
      end
    end

    always_comb begin
      wr_en = s3_here || srsp_bank_grant[b] || mem_bank_grant[b];
      if (s3_here) begin
        wr_addr = s3_idx_i[TxnWidth-1:1];
        wr_word = s3_word_i;
      end else if (srsp_bank_grant[b]) begin
        wr_addr = srsp_idx_i[TxnWidth-1:1];
        wr_word = srsp_word_i;
      end else begin
        wr_addr = mem_idx_i[TxnWidth-1:1];
        wr_word = mem_word_i;
      end
    end

    for (genvar r = 0; r < Readers; r++) begin : g_reader
      assign rd_here[r] = rd_req_i[r] && (rd_idx_i[r][0] == 1'(b));
    end

    // answer data goes ahead of memory write data, which wins once after it has lost
    // PrecedenceMax times
    assign first_here = rd_here & ~WriteReader;
    assign write_here = rd_here[ReaderWrite];
    assign write_turn = write_here &&
        ((first_here == '0) || (write_behind_q[b] == behind_t'(PrecedenceMax)));

    chc_rr_arb #(
        .N(Readers)
    ) u_rd_arb (
        .clk_i,
        .rst_ni,
        .req_i      (first_here),
        .advance_i  (!write_turn),
        .grant_o    (first_grant),
        .grant_idx_o(first_idx),
        .valid_o    (first_valid)
    );

    assign bank_rd_grant[b] = write_turn ? WriteReader : first_grant;
    assign rd_en = write_turn || first_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_behind_q[b] <= '0;
      end else if (write_turn || !write_here) begin
        write_behind_q[b] <= '0;
      end else if (first_valid) begin
        write_behind_q[b] <= write_behind_q[b] + 1'b1;
      end
    end

    always_comb begin
      rd_addr = '0;
      for (int unsigned r = 0; r < Readers; r++) begin
        rd_addr |= bank_rd_grant[b][r] ? rd_idx_i[r][TxnWidth-1:1] : '0;
      end
    end

    chc_ram_1r1w #(
        .Depth(BufDepth),
        .Width($bits(buf_word_t))
    ) u_ram (
        .clk_i,
        .rst_ni,
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_bits),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_word)
    );

    assign rd_data_o[b] = buf_word_t'(rd_bits);

    // no reader waits on a word that is written in the same cycle
    `CHC_ASSERT(NoReadOfWrittenWord, rd_en && wr_en |-> (rd_addr != wr_addr))
    `CHC_ASSERT(OneWrite, $onehot0({s3_here, srsp_bank_grant[b], mem_bank_grant[b]}))
    `CHC_ASSERT(OneRead, $onehot0(bank_rd_grant[b]))
    `CHC_ASSERT(WriteBehindBounded, write_behind_q[b] <= behind_t'(PrecedenceMax))
    `CHC_COVER(WriteWinsAtBound, write_turn && (first_here != '0))
  end

  assign srsp_grant_o = |srsp_bank_grant;
  assign mem_grant_o  = |mem_bank_grant;

  always_comb begin
    rd_grant_o = '0;
    for (int unsigned b = 0; b < BufBanks; b++) begin
      rd_grant_o |= bank_rd_grant[b];
    end
  end

  // a write that lost its bank to the decide stage asks S0 for a gap
  assign starve_d = (srsp_wr_i && !srsp_grant_o) || (mem_wr_i && !mem_grant_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= 1'b0;
    end else begin
      starve_q <= starve_d;
    end
  end

  assign starve_o = starve_q;

  `CHC_ASSERT(ReadGrantRequested, (rd_grant_o & ~rd_req_i) == '0)
  `CHC_ASSERT(SrspGrantRequested, srsp_grant_o |-> srsp_wr_i)
  `CHC_ASSERT(MemGrantRequested, mem_grant_o |-> mem_wr_i)
  `CHC_ASSERT_KNOWN(WriteKnown, {s3_wr_i, srsp_wr_i, mem_wr_i})
  `CHC_ASSERT_KNOWN(ReadKnown, rd_req_i)

endmodule
