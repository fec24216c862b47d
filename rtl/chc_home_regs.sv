`include "chc_assert.svh"

module chc_home_regs
  import chc_pkg::*;
  import chc_home_pkg::*;
#(
    parameter int unsigned SfSets = SfSetsDefault
) (
    input logic         clk_i,
    input logic         rst_ni,
    input window_base_t hbm_base_i,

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
    output logic                    irq_o,

    // events and errors of the units
    input slice_evt_t [    Slices-1:0] slice_evt_i,
    input home_err_t  [ErrSources-1:0] err_i,

    // link and walk state
    input logic [Devices-1:0] link_active_i,
    input logic [Devices-1:0] walk_busy_i,
    input logic               init_done_i,

    // owner table, eight regions per word
    output logic   [OwnerWordWidth-1:0] owner_word_o,
    input  owner_t [ OwnersPerWord-1:0] owner_word_i
);

  typedef logic [ApbDataWidth-1:0] apb_data_t;

  localparam int unsigned CounterWidth = 32;
  localparam int unsigned Counters = 4;
  localparam int unsigned EventCountWidth = $clog2(Slices * Devices + 1);
  localparam int unsigned OwnerFieldWidth = 4;
  localparam int unsigned SfSetsLog2 = $clog2(SfSets);

  // field positions
  localparam int unsigned ConfigBaseLsb = 0;
  localparam int unsigned ConfigSetsLsb = 20;
  localparam int unsigned ConfigSetsWidth = 12;
  localparam int unsigned LinkActiveLsb = 0;
  localparam int unsigned LinkWalkLsb = 8;
  localparam int unsigned LinkInitDoneBit = 16;
  localparam int unsigned FirstCauseLsb = 0;
  localparam int unsigned FirstDeviceLsb = 8;
  localparam int unsigned FirstValidBit = 31;

  // counters in register order
  localparam int unsigned CountBackInval = 0;
  localparam int unsigned CountRecall = 1;
  localparam int unsigned CountStale = 2;
  localparam int unsigned CountGoErr = 3;

  typedef logic [CounterWidth-1:0] counter_t;

  logic setup;
  logic access;
  logic write_access;
  apb_addr_t addr;
  logic owner_space;
  apb_data_t read_data;
  logic mapped;
  logic writable;
  logic decode_err;

  logic pready_q;
  logic pslverr_q;
  apb_data_t prdata_q;

  // counters
  logic [Counters-1:0][Slices-1:0] events_q;
  logic [Slices-1:0][GoErrWidth-1:0] go_err_q;
  logic [EventCountWidth-1:0] go_err_sum;
  logic [Counters-1:0][EventCountWidth-1:0] event_count;
  counter_t [Counters-1:0] counter_q;

  // errors and interrupts
  logic [HomeErrBits-1:0] err_status_q, err_status_d;
  logic [HomeErrBits-1:0] err_events;
  logic [HomeErrBits-1:0] err_kept;
  logic [ErrSources-1:0] err_valid;
  logic [ErrSources-1:0] err_first_grant;
  home_err_t err_first;
  logic err_any;
  logic err_capture;
  logic first_valid_q;
  home_err_e first_cause_q;
  dev_t first_dev_q;
  addr_t first_addr_q;
  logic [HomeIrqBits-1:0] irq_status_q, irq_status_d;
  logic [HomeIrqBits-1:0] irq_enable_q;
  logic [Devices-1:0] walk_busy_q;
  logic walk_done;
  logic irq_q;

  // an error of a memory port has no device
  function automatic logic device_cause(home_err_e cause);
    return !((cause == ErrMemRead) || (cause == ErrMemWrite));
  endfunction

  // the address is decoded and read data taken in the setup phase, so the access phase needs
  // no wait state
  assign setup = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i && pready_q;
  assign write_access = access && apb_pwrite_i && !pslverr_q;
  assign addr = {apb_paddr_i[ApbAddrWidth-1:2], 2'b00};
  assign owner_space = (addr[ApbAddrWidth-1:OwnerWordWidth+2] ==
                        HomeAddrOwnerBase[ApbAddrWidth-1:OwnerWordWidth+2]);
  assign owner_word_o = addr[OwnerWordWidth+1:2];

  // read decode
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b0;
    if (owner_space) begin
      for (int unsigned field = 0; field < OwnersPerWord; field++) begin
        read_data[field*OwnerFieldWidth+:$bits(owner_t)] = owner_word_i[field];
      end
    end else begin
      unique case (addr)
        HomeAddrId: read_data = HomeIdValue;
        HomeAddrVersion: read_data = HomeVersionValue;
        HomeAddrConfig: begin
          read_data[ConfigBaseLsb+:WindowBaseWidth] = hbm_base_i;
          read_data[ConfigSetsLsb+:ConfigSetsWidth] = ConfigSetsWidth'(SfSets);
        end
        HomeAddrLinkState: begin
          read_data[LinkActiveLsb+:Devices] = link_active_i;
          read_data[LinkWalkLsb+:Devices] = walk_busy_i;
          read_data[LinkInitDoneBit] = init_done_i;
        end
        HomeAddrCntBackInval: read_data = counter_q[CountBackInval];
        HomeAddrCntRecall: read_data = counter_q[CountRecall];
        HomeAddrCntStale: read_data = counter_q[CountStale];
        HomeAddrCntGoErr: read_data = counter_q[CountGoErr];
        HomeAddrErrStatus: begin
          read_data[HomeErrBits-1:0] = err_status_q;
          writable = 1'b1;
        end
        HomeAddrErrFirst: begin
          read_data[FirstCauseLsb+:$bits(home_err_e)] = first_cause_q;
          read_data[FirstDeviceLsb+:DevWidth] = first_dev_q;
          read_data[FirstValidBit] = first_valid_q;
        end
        HomeAddrErrAddrLo: read_data = first_addr_q[31:0];
        HomeAddrErrAddrHi: read_data[AddrWidth-33:0] = first_addr_q[AddrWidth-1:32];
        HomeAddrIrqStatus: begin
          read_data[HomeIrqBits-1:0] = irq_status_q;
          writable = 1'b1;
        end
        HomeAddrIrqEnable: begin
          read_data[HomeIrqBits-1:0] = irq_enable_q;
          writable = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // unmapped offsets, and writes to read-only registers
  assign decode_err = !mapped || (apb_pwrite_i && !writable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= setup;
      if (setup) begin
        prdata_q  <= apb_pwrite_i ? '0 : read_data;
        pslverr_q <= decode_err;
      end
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pready_q && pslverr_q;

  // event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      go_err_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slices; s++) begin
        events_q[CountBackInval][s] <= slice_evt_i[s].back_inval;
        events_q[CountRecall][s] <= slice_evt_i[s].recall;
        events_q[CountStale][s] <= slice_evt_i[s].stale;
        go_err_q[s] <= slice_evt_i[s].go_err;
      end
    end
  end

  // each slice reports one event per cycle, or one GO_ERR per device lane, saturating
  always_comb begin
    go_err_sum = '0;
    for (int unsigned s = 0; s < Slices; s++) begin
      go_err_sum += EventCountWidth'(go_err_q[s]);
    end
  end

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    logic [CounterWidth:0] sum;

    logic [EventCountWidth-1:0] ones;

    assign ones = EventCountWidth'($countones(events_q[counter]));
    assign event_count[counter] = (counter == CountGoErr) ? go_err_sum : ones;
    assign sum = {1'b0, counter_q[counter]} + (CounterWidth + 1)'(event_count[counter]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[counter] <= '0;
      end else begin
        counter_q[counter] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
      end
    end
  end

  // errors of this cycle
  always_comb begin
    err_events = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      err_valid[source] = err_i[source].valid;
      if (err_i[source].valid) begin
        unique case (err_i[source].cause)
          ErrMemRead: err_events[HomeErrMemRead] = 1'b1;
          ErrMemWrite: err_events[HomeErrMemWrite] = 1'b1;
          ErrRegionRefused: err_events[HomeErrRegion] = 1'b1;
          default: err_events[HomeErrProtocolLsb+32'(err_i[source].dev)] = 1'b1;
        endcase
      end
    end
  end

  // of errors in one cycle the lowest source is first: links, then slices, then regions
  assign err_any = (err_valid != '0);
  always_comb begin
    logic [ErrSources-1:0] seen;
    seen = err_valid;
    for (int unsigned step = 1; step < ErrSources; step *= 2) begin
      seen |= seen << step;
    end
    err_first_grant = err_valid & ~(seen << 1);
    err_first = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      err_first |= err_first_grant[source] ? err_i[source] : '0;
    end
  end

  // status bits after a software clear of this cycle, and an error set in the same cycle
  // stays set
  always_comb begin
    err_kept = err_status_q;
    irq_status_d = irq_status_q;
    if (write_access && apb_pstrb_i[0]) begin
      if (addr == HomeAddrErrStatus) begin
        err_kept = err_status_q & ~apb_pwdata_i[HomeErrBits-1:0];
      end
      if (addr == HomeAddrIrqStatus) begin
        irq_status_d = irq_status_q & ~apb_pwdata_i[HomeIrqBits-1:0];
      end
    end
    err_status_d = err_kept | err_events;
    if (err_any) begin
      irq_status_d[HomeIrqError] = 1'b1;
    end
    if (walk_done) begin
      irq_status_d[HomeIrqWalkDone] = 1'b1;
    end
  end

  assign err_capture = err_any && (err_kept == '0);
  assign walk_done   = (walk_busy_q & ~walk_busy_i) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      first_valid_q <= 1'b0;
      first_cause_q <= ErrReservedOp;
      first_dev_q <= '0;
      first_addr_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      walk_busy_q <= '0;
      irq_q <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      if (err_capture) begin
        first_valid_q <= 1'b1;
        first_cause_q <= err_first.cause;
        first_dev_q   <= device_cause(err_first.cause) ? err_first.dev : '0;
        first_addr_q  <= err_first.addr;
      end
      irq_status_q <= irq_status_d;
      if (write_access && (addr == HomeAddrIrqEnable) && apb_pstrb_i[0]) begin
        irq_enable_q <= apb_pwdata_i[HomeIrqBits-1:0];
      end
      walk_busy_q <= walk_busy_i;
      irq_q <= (irq_status_d & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // protection attributes are accepted and not checked
  logic unused_prot;
  assign unused_prot = ^apb_pprot_i;

  if ((SfSets < 16) || (SfSets > 2048) || (SfSets != (1 << SfSetsLog2)) ||
      (Regions != OwnersPerWord * OwnerWords)) begin : g_bad_map
    $error("register map does not fit the configuration");
  end

  // apb4 protocol
  `CHC_ASSERT(AccessFollowsSetup, (apb_psel_i && apb_penable_i) |-> $past(apb_psel_i))
  `CHC_ASSERT(AddressHeldInAccess, (apb_psel_i && apb_penable_i) |-> ($stable(apb_paddr_i)
                                   && $stable(apb_pwrite_i)))
  `CHC_ASSERT(WriteDataHeldInAccess, (apb_psel_i && apb_penable_i && apb_pwrite_i) |-> ($stable
                                     (apb_pwdata_i) && $stable(apb_pstrb_i)))
  `CHC_ASSERT(ReadyOnlyInAccess, apb_pready_o |-> (apb_psel_i && apb_penable_i))
  `CHC_ASSERT(ReadyInEveryAccess, (apb_psel_i && apb_penable_i) |-> apb_pready_o)
  `CHC_ASSERT(ErrorOnlyWithReady, apb_pslverr_o |-> apb_pready_o)
  `CHC_ASSERT_KNOWN(SelectKnown, apb_psel_i)
  `CHC_ASSERT_KNOWN(ReadyKnown, apb_pready_o)
  `CHC_ASSERT_KNOWN(ReadDataKnown, apb_pready_o ? apb_prdata_o : '0)
  `CHC_ASSERT_KNOWN(IrqKnown, irq_o)

  // inputs
  `CHC_ASSERT_KNOWN(ErrValidKnown, err_valid)
  `CHC_ASSERT_KNOWN(EventsKnown, slice_evt_i)
  `CHC_ASSERT(ErrFirstOneSource, $onehot0(err_first_grant))
  `CHC_ASSERT(ErrFirstLowest, err_any |-> ($onehot(err_first_grant)
                              && ((err_valid & (err_first_grant - 1'b1)) == '0)))
  `CHC_ASSERT(ErrFirstKnown, err_any |-> !$isunknown(err_first))

  // state
  `CHC_ASSERT(ErrorRaisesIrq, err_any |=> irq_status_q[HomeIrqError])
  `CHC_ASSERT(StickyErrors,
              !(write_access && (addr == HomeAddrErrStatus)) |=> ((err_status_q & $past
              (err_status_q)) == $past(err_status_q)))
  `CHC_ASSERT(IrqFollowsStatus, irq_o == $past((irq_status_d & irq_enable_q) != '0))

  `CHC_COVER(UnmappedAccess, apb_pslverr_o)
  `CHC_COVER(ErrorsMeet, !$onehot0(err_valid))
  `CHC_COVER(ErrorWhileCleared, err_any && write_access && (addr == HomeAddrErrStatus))
  `CHC_COVER(CounterSaturated, counter_q[CountStale] == '1)
  `CHC_COVER(EventsMeet, event_count[CountStale] > EventCountWidth'(1))
  `CHC_COVER(WalkDone, walk_done)

endmodule
