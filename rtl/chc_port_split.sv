`include "chc_assert.svh"

module chc_port_split
  import chc_pkg::*;
#(
    parameter int unsigned TagWidth = AxiIdWidth
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      load_valid_i,
    input  addr_t                     load_addr_i,
    input  logic       [         7:0] load_len_i,
    input  logic       [         2:0] load_size_i,
    input  axi_burst_e                load_burst_i,
    input  logic       [TagWidth-1:0] load_tag_i,
    output logic                      load_take_o,
    output logic                      beat_valid_o,
    output line_t                     beat_line_o,
    output logic                      beat_last_o,
    output logic                      beat_illegal_o,
    output logic       [TagWidth-1:0] beat_tag_o,
    input  logic                      beat_take_i
);

  localparam int unsigned MaxSize = LineOffsetWidth;
  localparam int unsigned WrapWidth = 10;
  localparam int unsigned SizeMaskWidth = MaxSize;

  typedef enum logic [1:0] {
    StepFixed,
    StepIncr,
    StepWrap
  } step_e;

  logic valid_q;
  addr_t addr_q;
  logic [7:0] count_q;
  logic [7:0] len_q;
  logic [2:0] size_q;
  step_e step_q;
  logic [WrapWidth-1:0] wrap_mask_q;
  logic [TagWidth-1:0] tag_q;
  logic illegal_q;

  logic [2:0] load_size;
  step_e load_step;
  logic [WrapWidth-1:0] load_wrap_mask;
  logic legal_wrap;
  logic [SizeMaskWidth-1:0] size_mask;
  logic wrap_aligned;
  logic load_illegal;
  addr_t step_bytes;
  addr_t incremented;
  addr_t wrap_keep;
  addr_t next_addr;
  logic advance;

  assign beat_valid_o = valid_q;
  assign beat_line_o = addr_q[AddrWidth-1:LineOffsetWidth];
  assign beat_last_o = (count_q == len_q);
  assign beat_tag_o = tag_q;
  assign beat_illegal_o = illegal_q;

  assign advance = valid_q && beat_take_i;
  assign load_take_o = load_valid_i && (!valid_q || (advance && beat_last_o));

  // an illegal burst still walks its beats, each answered slverr with no
  // bank access; sizes above the bus width step by a whole line
  assign load_size = (load_size_i > 3'(MaxSize)) ? 3'(MaxSize) : load_size_i;
  assign legal_wrap = (load_len_i == 8'd1) || (load_len_i == 8'd3) ||
                      (load_len_i == 8'd7) || (load_len_i == 8'd15);
  assign size_mask = (SizeMaskWidth'(1) << load_size) - 1'b1;
  assign wrap_aligned = (load_addr_i[MaxSize-1:0] & size_mask[MaxSize-1:0]) == '0;
  assign load_illegal = (load_size_i > 3'(MaxSize)) || (load_burst_i == axi_burst_e'(2'b11)) ||
                        ((load_burst_i == BurstWrap) && (!legal_wrap || !wrap_aligned));

  always_comb begin
    case (load_burst_i)
      BurstFixed: load_step = StepFixed;
      BurstWrap:  load_step = legal_wrap ? StepWrap : StepIncr;
      default:    load_step = StepIncr;
    endcase
  end

  assign load_wrap_mask = (WrapWidth'(load_len_i[3:0]) << load_size) |
                          ((WrapWidth'(1) << load_size) - 1'b1);

  // the step is not aligned first: it divides the line, so the unaligned
  // offset of the first beat never changes the line of a later beat
  assign step_bytes = AddrWidth'(1) << size_q;
  assign incremented = addr_q + step_bytes;
  assign wrap_keep = ~AddrWidth'(wrap_mask_q);

  always_comb begin
    case (step_q)
      StepFixed: next_addr = addr_q;
      StepWrap:  next_addr = (addr_q & wrap_keep) | (incremented & ~wrap_keep);
      default:   next_addr = incremented;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      addr_q <= '0;
      count_q <= '0;
      len_q <= '0;
      size_q <= '0;
      step_q <= StepIncr;
      wrap_mask_q <= '0;
      tag_q <= '0;
      illegal_q <= 1'b0;
    end else if (load_take_o) begin
      valid_q <= 1'b1;
      addr_q <= load_addr_i;
      count_q <= '0;
      len_q <= load_len_i;
      size_q <= load_size;
      step_q <= load_step;
      wrap_mask_q <= load_wrap_mask;
      tag_q <= load_tag_i;
      illegal_q <= load_illegal;
    end else if (advance) begin
      if (beat_last_o) begin
        valid_q <= 1'b0;
      end else begin
        addr_q  <= next_addr;
        count_q <= count_q + 1'b1;
      end
    end
  end

  `CHC_ASSERT(TakeWhenValid, beat_take_i |-> valid_q)
  `CHC_ASSERT(LoadWhenOffered, load_take_o |-> load_valid_i)
  `CHC_ASSERT(LastBeatInRange, valid_q |-> (count_q <= len_q))
  `CHC_ASSERT_KNOWN(BeatValidKnown, beat_valid_o)
  `CHC_COVER(WrapTurnsAround,
             advance && step_q == StepWrap && next_addr[WrapWidth-1:0] < addr_q[WrapWidth-1:0])
  `CHC_COVER(IllegalBurst, load_take_o && load_illegal)
  `CHC_COVER(CrossesPage,
             advance && !beat_last_o && step_q == StepIncr && next_addr[12] != addr_q[12])

endmodule
