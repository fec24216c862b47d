`include "chc_assert.svh"

module chc_own_regs
  import chc_pkg::*;
#(
    parameter int unsigned Sets = SetsDefault,
    parameter int unsigned CountWidth = 16
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input inst_id_t                   instance_id_i,
    input window_base_t               hbm_base_i,
    input owner_t       [Regions-1:0] owners_i,

    // flip control and status
    output logic                     flip_start_o,
    output region_t                  flip_region_o,
    output owner_t                   flip_owner_o,
    input  logic                     flip_busy_i,
    input  logic    [           2:0] flip_step_i,
    input  logic                     flip_done_i,
    input  logic                     flip_error_i,
    input  logic    [CountWidth-1:0] flip_written_back_i,
    input  logic    [CountWidth-1:0] flip_invalidated_i,

    // error events
    input proto_err_t proto_err_i,
    input logic       rd_err_i,
    input line_t      rd_err_line_i,
    input logic       wr_err_i,
    input line_t      wr_err_line_i,
    input logic       rack_err_i,
    input region_t    rack_err_region_i,

    // apb4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o
);

  typedef logic [ApbAddrWidth-1:0] apb_addr_t;
  typedef logic [ApbDataWidth-1:0] apb_data_t;

  // register offsets
  localparam apb_addr_t AddrId = 12'h000;
  localparam apb_addr_t AddrVersion = 12'h004;
  localparam apb_addr_t AddrConfig = 12'h008;
  localparam apb_addr_t AddrWindow = 12'h00c;
  localparam apb_addr_t AddrFlipCtrl = 12'h010;
  localparam apb_addr_t AddrFlipStatus = 12'h014;
  localparam apb_addr_t AddrFlipCount = 12'h018;
  localparam apb_addr_t AddrIrqStatus = 12'h020;
  localparam apb_addr_t AddrIrqEnable = 12'h024;
  localparam apb_addr_t AddrErrStatus = 12'h030;
  localparam apb_addr_t AddrErrFirst = 12'h034;
  localparam apb_addr_t AddrErrAddrLo = 12'h038;
  localparam apb_addr_t AddrErrAddrHi = 12'h03c;
  localparam apb_addr_t AddrOwnerBase = 12'h200;

  localparam apb_data_t IdValue = 32'h4348_4344;
  localparam apb_data_t VersionValue = 32'h0001_0000;

  localparam int unsigned OwnersPerWord = 8;
  localparam int unsigned OwnerFieldWidth = 4;
  localparam int unsigned OwnerWords = Regions / OwnersPerWord;
  localparam int unsigned OwnerWordWidth = $clog2(OwnerWords);
  localparam int unsigned IrqBits = 2;
  localparam int unsigned ErrBits = 13;

  // interrupt and error bits
  localparam int unsigned IrqFlipDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned ErrProtocol = 0;
  localparam int unsigned ErrHbmRead = 1;
  localparam int unsigned ErrHbmWrite = 2;
  localparam int unsigned ErrRegionAck = 3;
  localparam int unsigned ErrDetailLsb = 8;

  typedef enum logic [2:0] {
    CauseNone      = 3'd0,
    CauseProtocol  = 3'd1,
    CauseHbmRead   = 3'd2,
    CauseHbmWrite  = 3'd3,
    CauseRegionAck = 3'd4
  } err_cause_e;

  logic setup;
  logic access;
  logic write_access;
  apb_addr_t addr;
  logic [ErrBits-1:0] write_mask;
  apb_data_t read_data;
  logic decode_err;
  logic start_err;
  logic start_request;
  region_t ctrl_region_next;
  owner_t ctrl_owner_next;

  logic pready_q;
  logic pslverr_q;
  apb_data_t prdata_q;
  region_t ctrl_region_q;
  owner_t ctrl_owner_q;
  logic flip_done_q;
  logic flip_error_q;
  logic [IrqBits-1:0] irq_status_q, irq_status_d;
  logic [IrqBits-1:0] irq_enable_q;
  logic [ErrBits-1:0] err_status_q, err_status_d;
  logic [ErrRegionAck:ErrProtocol] err_summary_kept;
  logic [ErrBits-1:0] err_events;
  err_cause_e first_cause_q;
  addr_t first_addr_q;
  logic irq_q;

  logic [OwnerWords-1:0][ApbDataWidth-1:0] owner_words;

  // read data and errors are taken in the setup phase so that the access
  // phase completes with no wait state
  assign setup = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i && pready_q;
  assign write_access = access && apb_pwrite_i && !pslverr_q;
  assign addr = {apb_paddr_i[ApbAddrWidth-1:2], 2'b00};

  for (genvar bit_idx = 0; bit_idx < ErrBits; bit_idx++) begin : g_mask
    assign write_mask[bit_idx] = apb_pstrb_i[bit_idx/8];
  end

  // owner table words
  for (genvar word = 0; word < OwnerWords; word++) begin : g_owner_word
    for (genvar field = 0; field < OwnersPerWord; field++) begin : g_owner_field
      assign owner_words[word][field*OwnerFieldWidth+:OwnerFieldWidth] = {
        1'b0, owners_i[word*OwnersPerWord+field]
      };
    end
  end

  // flip control fields after this write
  always_comb begin
    ctrl_region_next = ctrl_region_q;
    ctrl_owner_next  = ctrl_owner_q;
    if (apb_pstrb_i[0]) begin
      ctrl_region_next[7:0] = apb_pwdata_i[7:0];
    end
    if (apb_pstrb_i[1]) begin
      ctrl_region_next[RegionWidth-1:8] = apb_pwdata_i[RegionWidth-1:8];
    end
    if (apb_pstrb_i[2]) begin
      ctrl_owner_next = apb_pwdata_i[18:16];
    end
  end

  assign start_request = apb_pwrite_i && (addr == AddrFlipCtrl) && apb_pstrb_i[3] &&
      apb_pwdata_i[31];
  assign start_err = start_request &&
      (flip_busy_i || (ctrl_owner_next != OwnerHome && !ctrl_owner_next[2]));

  // read decode
  always_comb begin
    read_data  = '0;
    decode_err = 1'b0;
    if (addr[ApbAddrWidth-1:OwnerWordWidth+2] == AddrOwnerBase[ApbAddrWidth-1:OwnerWordWidth+2])
    begin
      read_data = owner_words[addr[OwnerWordWidth+1:2]];
    end else begin
      unique case (addr)
        AddrId: read_data = IdValue;
        AddrVersion: read_data = VersionValue;
        AddrConfig: begin
          read_data[1:0]   = instance_id_i;
          read_data[24:16] = 9'(Sets);
        end
        AddrWindow: read_data[WindowBaseWidth-1:0] = hbm_base_i;
        AddrFlipCtrl: begin
          read_data[RegionWidth-1:0] = ctrl_region_q;
          read_data[18:16] = ctrl_owner_q;
        end
        AddrFlipStatus: begin
          read_data[0]   = flip_busy_i;
          read_data[1]   = flip_done_q;
          read_data[2]   = flip_error_q;
          read_data[6:4] = flip_step_i;
        end
        AddrFlipCount: begin
          read_data[15:0]  = 16'(flip_written_back_i);
          read_data[31:16] = 16'(flip_invalidated_i);
        end
        AddrIrqStatus: read_data[IrqBits-1:0] = irq_status_q;
        AddrIrqEnable: read_data[IrqBits-1:0] = irq_enable_q;
        AddrErrStatus: read_data[ErrBits-1:0] = err_status_q;
        AddrErrFirst: read_data[2:0] = first_cause_q;
        AddrErrAddrLo: read_data = first_addr_q[31:0];
        AddrErrAddrHi: read_data[AddrWidth-33:0] = first_addr_q[AddrWidth-1:32];
        default: decode_err = 1'b1;
      endcase
    end
  end

  // flip start
  assign flip_start_o  = write_access && start_request;
  assign flip_region_o = ctrl_region_next;
  assign flip_owner_o  = ctrl_owner_next;

  // error events
  always_comb begin
    err_events = '0;
    err_events[ErrProtocol] = (proto_err_i != '0);
    err_events[ErrHbmRead] = rd_err_i;
    err_events[ErrHbmWrite] = wr_err_i;
    err_events[ErrRegionAck] = rack_err_i;
    err_events[ErrDetailLsb+:$bits(proto_err_t)] = proto_err_i;
  end

  always_comb begin
    irq_status_d = irq_status_q;
    err_status_d = err_status_q;
    if (write_access && addr == AddrIrqStatus) begin
      irq_status_d = irq_status_q & ~(apb_pwdata_i[IrqBits-1:0] & write_mask[IrqBits-1:0]);
    end
    if (write_access && addr == AddrErrStatus) begin
      err_status_d = err_status_q & ~(apb_pwdata_i[ErrBits-1:0] & write_mask[ErrBits-1:0]);
    end
    if (flip_done_i) begin
      irq_status_d[IrqFlipDone] = 1'b1;
    end
    if (err_events != '0) begin
      irq_status_d[IrqError] = 1'b1;
    end
    err_summary_kept = err_status_d[ErrRegionAck:ErrProtocol];
    err_status_d = err_status_d | err_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      ctrl_region_q <= '0;
      ctrl_owner_q <= OwnerHome;
      flip_done_q <= 1'b0;
      flip_error_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_status_q <= '0;
      first_cause_q <= CauseNone;
      first_addr_q <= '0;
      irq_q <= 1'b0;
    end else begin
      pready_q <= setup;
      if (setup) begin
        prdata_q  <= apb_pwrite_i ? '0 : read_data;
        pslverr_q <= decode_err || start_err;
      end

      // writable fields
      if (write_access && addr == AddrFlipCtrl) begin
        ctrl_region_q <= ctrl_region_next;
        ctrl_owner_q  <= ctrl_owner_next;
      end
      if (write_access && addr == AddrIrqEnable && apb_pstrb_i[0]) begin
        irq_enable_q <= apb_pwdata_i[IrqBits-1:0];
      end

      // flip status
      if (flip_start_o) begin
        flip_done_q  <= 1'b0;
        flip_error_q <= 1'b0;
      end else if (flip_done_i) begin
        flip_done_q  <= !flip_error_i;
        flip_error_q <= flip_error_i;
      end

      // an error in the cycle that clears the summary bits counts as first
      if (err_summary_kept == '0) begin
        if (err_events[ErrProtocol]) begin
          first_cause_q <= CauseProtocol;
          first_addr_q  <= '0;
        end else if (err_events[ErrHbmRead]) begin
          first_cause_q <= CauseHbmRead;
          first_addr_q  <= {rd_err_line_i, LineOffsetWidth'(0)};
        end else if (err_events[ErrHbmWrite]) begin
          first_cause_q <= CauseHbmWrite;
          first_addr_q  <= {wr_err_line_i, LineOffsetWidth'(0)};
        end else if (err_events[ErrRegionAck]) begin
          first_cause_q <= CauseRegionAck;
          first_addr_q  <= {hbm_base_i, rack_err_region_i, RegionLsb'(0)};
        end
      end

      irq_status_q <= irq_status_d;
      err_status_q <= err_status_d;
      irq_q <= (irq_status_d & irq_enable_q) != '0;
    end
  end

  assign apb_prdata_o = prdata_q;
  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pready_q && pslverr_q;
  assign irq_o = irq_q;

  // protection attributes are accepted and not checked
  logic unused_prot;
  assign unused_prot = ^apb_pprot_i;

  if (Regions % OwnersPerWord != 0 || Sets > 256) begin : g_bad_map
    $error("register map does not fit the configuration");
  end

  // apb4 protocol
  `CHC_ASSERT(AccessFollowsSetup, apb_psel_i && apb_penable_i |-> $past(apb_psel_i))
  `CHC_ASSERT(AddressHeldInAccess, apb_psel_i && apb_penable_i |-> $stable(apb_paddr_i) && $stable
                                   (apb_pwrite_i))
  `CHC_ASSERT(WriteDataHeldInAccess, apb_psel_i && apb_penable_i && apb_pwrite_i |-> $stable
                                     (apb_pwdata_i) && $stable(apb_pstrb_i))
  `CHC_ASSERT(ReadyOnlyInAccess, apb_pready_o |-> apb_psel_i && apb_penable_i)
  `CHC_ASSERT(ErrorOnlyWithReady, apb_pslverr_o |-> apb_pready_o)
  `CHC_ASSERT(StartOnlyWhenIdle, flip_start_o |-> !flip_busy_i)
  `CHC_ASSERT(StartOwnerLegal, flip_start_o |-> flip_owner_o == OwnerHome || flip_owner_o[2])
  `CHC_ASSERT(DoneOnlyWhenBusy, flip_done_i |-> flip_busy_i)
  `CHC_ASSERT_KNOWN(ReadyKnown, apb_pready_o)
  `CHC_ASSERT_KNOWN(IrqKnown, irq_o)
  `CHC_ASSERT_KNOWN(SelectKnown, apb_psel_i)

  `CHC_COVER(UnmappedAccess, apb_pslverr_o && !start_err)
  `CHC_COVER(StartRefused, setup && start_err)
  `CHC_COVER(IrqRaised, irq_o)

endmodule
