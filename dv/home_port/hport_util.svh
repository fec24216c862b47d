localparam strb_t AllBytes = '1;

// register offsets
localparam int unsigned RegId = 'h000;
localparam int unsigned RegVersion = 'h004;
localparam int unsigned RegConfig = 'h008;
localparam int unsigned RegLinkState = 'h010;
localparam int unsigned RegCntBackInval = 'h020;
localparam int unsigned RegCntRecall = 'h024;
localparam int unsigned RegCntStale = 'h028;
localparam int unsigned RegCntGoErr = 'h02c;
localparam int unsigned RegErrStatus = 'h030;
localparam int unsigned RegErrFirst = 'h034;
localparam int unsigned RegErrAddrLo = 'h038;
localparam int unsigned RegErrAddrHi = 'h03c;
localparam int unsigned RegIrqStatus = 'h040;
localparam int unsigned RegIrqEnable = 'h044;
localparam int unsigned RegOwnerBase = 'h200;

// values from sw/chc_home_regs.h
localparam logic [31:0] HdrIdReset = 32'h4348484D;
localparam logic [31:0] HdrVersionReset = 32'h00010100;
localparam logic [31:0] HdrConfigBaseMask = 32'h0001FFFF;
localparam int unsigned HdrConfigSetsShift = 20;
localparam int unsigned HdrLinkWalkShift = 8;
localparam int unsigned HdrLinkInitDoneShift = 16;
localparam int unsigned HdrErrMemRead = 4;
localparam int unsigned HdrErrMemWrite = 5;
localparam int unsigned HdrErrRegion = 6;
localparam int unsigned HdrFirstDeviceShift = 8;
localparam int unsigned HdrFirstValidShift = 31;
localparam int unsigned HdrIrqError = 0;
localparam int unsigned HdrIrqWalkDone = 1;

// cause codes
localparam int unsigned CauseReservedOp = 0;
localparam int unsigned CauseEdatOrphan = 1;
localparam int unsigned CauseEvictNoData = 2;
localparam int unsigned CauseSrspUnexpected = 3;
localparam int unsigned CauseReqHeld = 4;
localparam int unsigned CauseMemRead = 5;
localparam int unsigned CauseMemWrite = 6;
localparam int unsigned CauseRegionRefused = 7;
localparam int unsigned CauseCreditOverflow = 8;

// initial line contents
function automatic data_t hport_init_data(line_t line);
  data_t data;
  for (int i = 0; i < DataWidth / 64; i++) data[64*i+:64] = {6'(i), 16'h5eed, line};
  return data;
endfunction

function automatic data_t hport_random_data();
  data_t data;
  for (int i = 0; i < DataWidth / 32; i++) data[32*i+:32] = $urandom();
  return data;
endfunction

function automatic strb_t hport_random_strb();
  return {$urandom(), $urandom()};
endfunction

function automatic data_t hport_merge(data_t old_data, data_t new_data, strb_t strb);
  data_t result = old_data;
  for (int b = 0; b < StrbWidth; b++) if (strb[b]) result[8*b+:8] = new_data[8*b+:8];
  return result;
endfunction

function automatic addr_t hport_addr(line_t line);
  return {line, 6'b0};
endfunction

function automatic line_t hport_region_line(window_base_t base, region_t region,
                                            int unsigned index);
  line_t line = '0;
  line[LineAddrWidth-1-:WindowBaseWidth] = base;
  line[RegionLsb-LineOffsetWidth+:RegionWidth] = region;
  line[RegionLsb-LineOffsetWidth-1:0] = 15'(index);
  return line;
endfunction

function automatic addr_t hport_region_base(window_base_t base, region_t region);
  return {base, region, 21'b0};
endfunction

function automatic string hport_hex(data_t data);
  return $sformatf("%h..%h", data[511:448], data[63:0]);
endfunction
