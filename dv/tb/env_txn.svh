// one axi4 burst, kept from generation to its last response
class chc_axi_txn;
  rand axi_id_t id;
  rand axi_burst_e burst;
  rand logic [7:0] len;
  rand logic [2:0] size;
  rand int unsigned offset;

  bit write;
  bit lock;
  bit illegal;
  bit lenient;
  addr_t block;
  int unsigned block_bytes = 256;
  int unsigned partial_pct = 30;
  int unsigned zero_strobe_pct = 5;
  int unsigned stray_strobe_pct = 0;

  int unsigned uid;
  addr_t addr;
  addr_t beat_addr[$];
  strb_t strb[$];
  data_t data[$];
  bit slverr[$];
  chc_write_rec record[$];

  // progress
  longint t_addr = -1;
  int unsigned beats_sent;
  int unsigned beats_back;
  bit addr_driven;
  bit w_early;
  bit complete;
  bit lost;
  axi_resp_e resp_seen[$];
  data_t rdata[$];

  // responses given by a test in place of the model's, and when the port answered
  bit expected_slverr[$];
  realtime accept_time = -1;
  realtime resp_time[$];

  constraint c_legal {
    burst != 2'b11;
    size <= 3'd6;
    offset < block_bytes;
    burst == BurstWrap -> len inside {1, 3, 7, 15};
    burst == BurstFixed -> len <= 15;
    burst == BurstWrap -> (offset & ((1 << size) - 1)) == 0;
    burst == BurstWrap -> ((len + 1) << size) <= block_bytes;
    burst == BurstIncr -> (((offset >> size) + len + 1) << size) <= block_bytes;
  }

  // shape drawn before the solver runs, so that every draw is satisfiable
  axi_burst_e want_burst = BurstIncr;
  logic [2:0] want_size = 3'd6;
  int unsigned len_low;
  int unsigned len_high;

  constraint c_shape {
    burst == want_burst;
    size == want_size;
    len >= len_low;
    len <= len_high;
  }

  function void pick_shape();
    int unsigned most;
    int unsigned wrap_most;
    int unsigned draw = $urandom_range(9);
    want_size  = $urandom_range(9) < 6 ? 3'd6 : 3'($urandom_range(5));
    want_burst = draw < 6 ? BurstIncr : draw < 8 ? BurstWrap : BurstFixed;
    wrap_most  = block_bytes >> want_size;
    if (want_burst == BurstWrap && wrap_most < 2) want_burst = BurstIncr;
    case (want_burst)
      BurstFixed: most = 15;
      BurstWrap: most = wrap_most >= 16 ? 15 : wrap_most - 1;
      default: most = (block_bytes >> want_size) - 1;
    endcase
    if (most > 255) most = 255;

    // mostly short bursts, with a tail up to the longest that fits
    draw = $urandom_range(11);
    if (draw < 5) {len_low, len_high} = {32'd0, 32'd0};
    else if (draw < 9) {len_low, len_high} = {32'd1, 32'd3};
    else if (draw < 11) {len_low, len_high} = {32'd4, 32'd15};
    else {len_low, len_high} = {32'd16, 32'd255};
    if (len_high > most) len_high = most;
    if (len_low > len_high) len_low = 0;
    if (want_burst == BurstWrap) begin
      if (len_low == 0) len_low = 1;
      if (len_high < 1) len_high = 1;
    end
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function line_t beat_line(int unsigned n);
    return beat_addr[n][AddrWidth-1:LineOffsetWidth];
  endfunction

  function axi_ax_t ax();
    axi_ax_t a;
    a.id = id;
    a.addr = addr;
    a.len = len;
    a.size = size;
    a.burst = burst;
    a.lock = lock;
    a.cache = 4'b0011;
    a.prot = 3'b000;
    return a;
  endfunction

  // byte lanes of one beat, as the axi4 address rules give them
  function strb_t lanes(int unsigned n);
    longint unsigned bytes = longint'(1) << size;
    longint unsigned first = longint'(beat_addr[n]);
    longint unsigned aligned = first & ~(bytes - 1);
    int unsigned low = first % StrbWidth;
    int unsigned high = (aligned % StrbWidth) + bytes - 1;
    strb_t mask = '0;
    if (illegal || size > 3'd6) return '1;
    for (int unsigned b = low; b <= high; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  function void build();
    longint unsigned start = longint'(block) + offset;
    longint unsigned bytes = longint'(1) << size;
    longint unsigned aligned = start & ~(bytes - 1);
    longint unsigned wrap_bytes = bytes * beats();
    longint unsigned wrap_low = start & ~(wrap_bytes - 1);
    addr = addr_t'(start);
    beat_addr.delete();
    strb.delete();
    data.delete();
    for (int unsigned n = 0; n < beats(); n++) begin
      longint unsigned a;
      if (illegal) begin
        beat_addr.push_back(addr);
        continue;
      end
      case (burst)
        BurstFixed: a = start;
        BurstWrap: begin
          a = aligned + n * bytes;
          if (a >= wrap_low + wrap_bytes) a -= wrap_bytes;
        end
        default: a = (n == 0) ? start : aligned + n * bytes;
      endcase
      beat_addr.push_back(addr_t'(a));
    end
    if (write) fill_write();
  endfunction

  // burst type 3, a size wider than the bus, or a WRAP of a length or
  // alignment that axi4 forbids
  function void make_illegal();
    int unsigned kind = $urandom_range(3);
    illegal = 1;
    case (kind)
      0: burst = axi_burst_e'(2'b11);
      1: size = 3'd7;
      2: begin
        burst = BurstWrap;
        len   = 8'd2;
      end
      default: begin
        burst = BurstWrap;
        size = 3'd2;
        len = 8'd3;
        offset = (offset & ~32'h3) | 32'h1;
      end
    endcase
  endfunction

  function void fill_write();
    bit partial = $urandom_range(99) < partial_pct;
    bit stray = $urandom_range(99) < stray_strobe_pct;
    for (int unsigned n = 0; n < beats(); n++) begin
      data_t d;
      strb_t s = lanes(n);
      for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom();
      if (stray) for (int w = 0; w < StrbWidth / 32; w++) s[w*32+:32] |= $urandom();
      if ($urandom_range(99) < zero_strobe_pct) begin
        s = '0;
      end else if (partial) begin
        strb_t keep;
        for (int w = 0; w < StrbWidth / 32; w++) keep[w*32+:32] = $urandom();
        s &= keep;
      end
      data.push_back(d);
      strb.push_back(s);
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s#%0d id %0d addr %h len %0d size %0d burst %0d%s%s",
        write ? "W" : "R",
        uid,
        id,
        addr,
        len,
        size,
        burst,
        lock ? " excl" : "",
        illegal ? " illegal" : ""
    );
  endfunction

endclass

// traffic shape of one stream
class chc_stream_cfg;
  addr_t blocks[$];
  addr_t other_blocks[$];
  int unsigned other_pct;
  addr_t range_base;
  longint unsigned range_bytes;
  int unsigned block_bytes = 256;
  int unsigned write_pct = 50;
  int unsigned lock_pct = 5;
  int unsigned partial_pct = 30;
  int unsigned zero_strobe_pct = 5;
  int unsigned stray_strobe_pct = 0;
  int unsigned illegal_pct = 0;
  int unsigned id_count = AxiIds;
  int unsigned txns = 100;

  function int unsigned range_blocks();
    return int'(range_bytes / block_bytes);
  endfunction
endclass
