module chc_link_checker
  import chc_pkg::*;
  import chc_bhome_pkg::*;
#(
    parameter int Instance = 0,
    parameter int unsigned RspCredits = RspCreditsDefault,
    parameter int unsigned FillCredits = FillCreditsDefault,
    parameter int unsigned SnpCredits = SnpCreditsDefault
) (
    chc_link_if link
);

  logic clk;
  logic active;
  assign clk = link.clk_i;
  assign active = link.link_active === 1'b1;

  function automatic void fail(string msg);
    tb_error($sformatf("link checker %0d: %s", Instance, msg));
  endfunction

  function automatic bit stray_allowed();
    return chc_bhome::current != null && chc_bhome::current.stray_rsp[Instance];
  endfunction

  // credits held by each sender
  int req_credits;
  int edat_credits;
  int srsp_credits;
  int rsp_credits;
  int fdat_credits;
  int snp_credits;

  function automatic int home_limit(string channel);
    if (chc_bhome::current == null) return 1 << 30;
    case (channel)
      "REQ":   return chc_bhome::current.cfg.req_credits;
      "EDAT":  return chc_bhome::current.cfg.edat_credits;
      default: return chc_bhome::current.cfg.srsp_credits;
    endcase
  endfunction

  // a message may only spend a credit returned in an earlier cycle
  function automatic int spend(int held, logic valid, logic credit, int limit, string channel);
    if (valid && held <= 0) begin
      fail($sformatf("%s sent without a credit", channel));
      held = 1;
    end
    held = held - int'(valid) + int'(credit);
    if (held > limit) begin
      fail($sformatf("%s credits %0d above the %0d buffers", channel, held, limit));
      held = limit;
    end
    return held;
  endfunction

  always @(posedge clk) begin
    if (!active) begin
      req_credits  <= 0;
      edat_credits <= 0;
      srsp_credits <= 0;
      rsp_credits  <= 0;
      fdat_credits <= 0;
      snp_credits  <= 0;
    end else begin
      req_credits <= spend(req_credits, link.req_valid, link.req_credit, home_limit("REQ"), "REQ");
      edat_credits <= spend(
          edat_credits, link.edat_valid, link.edat_credit, home_limit("EDAT"), "EDAT"
      );
      srsp_credits <= spend(
          srsp_credits, link.srsp_valid, link.srsp_credit, home_limit("SRSP"), "SRSP"
      );
      rsp_credits <= spend(rsp_credits, link.rsp_valid, link.rsp_credit, RspCredits, "RSP");
      fdat_credits <= spend(fdat_credits, link.fdat_valid, link.fdat_credit, FillCredits, "FDAT");
      snp_credits <= spend(snp_credits, link.snp_valid, link.snp_credit, SnpCredits, "SNP");
    end
  end

  // a message that a test sends on purpose to a free tracker or entry
  function automatic bit stray();
    return chc_bhome::current != null && chc_bhome::current.link[Instance].stray_rsp;
  endfunction

  // line requests by tracker and evictions by table entry, until answered
  line_t tracker_line[int];
  int tracker_of[line_t];
  line_t entry_line[int];
  int entry_of[line_t];

  always @(posedge clk) begin
    if (!active) begin
      tracker_line.delete();
      tracker_of.delete();
      entry_line.delete();
      entry_of.delete();
    end else begin
      // the request of this cycle left before the answer of this cycle arrived
      if (link.req_valid === 1'b1) begin
        automatic req_msg_t req = link.req_msg;
        automatic int tag = int'(req.tag);
        case (req.op)
          ReqRdShared, ReqRdOwn: begin
            if (entry_of.exists(req.addr))
              fail($sformatf(
                   "%s for line %h while its writeback (entry %0d) is pending",
                   req.op.name(),
                   req.addr,
                   entry_of[req.addr]
                   ));
            if (tracker_of.exists(req.addr))
              fail($sformatf(
                   "%s for line %h while tracker %0d has one outstanding",
                   req.op.name(),
                   req.addr,
                   tracker_of[req.addr]
                   ));
            if (tracker_line.exists(tag))
              fail($sformatf(
                   "tracker %0d sends %s before the GO of its last request", tag, req.op.name()));
            tracker_line[tag] = req.addr;
            tracker_of[req.addr] = tag;
          end
          ReqCleanEvict, ReqDirtyEvict: begin
            if (entry_of.exists(req.addr))
              fail($sformatf(
                   "%s for line %h while entry %0d evicts it",
                   req.op.name(),
                   req.addr,
                   entry_of[req.addr]
                   ));
            if (entry_line.exists(tag))
              fail($sformatf(
                   "entry %0d sends %s before the WbAck of its last eviction", tag, req.op.name()));
            entry_line[tag] = req.addr;
            entry_of[req.addr] = tag;
          end
          default: ;
        endcase
      end

      if (link.rsp_valid === 1'b1) begin
        automatic int tag = int'(link.rsp_msg.tag);
        case (link.rsp_msg.op)
          RspGo, RspGoErr: begin
            if (!tracker_line.exists(tag)) begin
              if (!stray() && !stray_allowed()) fail($sformatf("GO for idle tracker %0d", tag));
            end else begin
              if (tracker_of.exists(tracker_line[tag]) && tracker_of[tracker_line[tag]] == tag)
                tracker_of.delete(tracker_line[tag]);
              tracker_line.delete(tag);
            end
          end
          RspWbAck: begin
            if (!entry_line.exists(tag)) begin
              if (!stray() && !stray_allowed()) fail($sformatf("WbAck for idle entry %0d", tag));
            end else begin
              if (entry_of.exists(entry_line[tag]) && entry_of[entry_line[tag]] == tag)
                entry_of.delete(entry_line[tag]);
              entry_line.delete(tag);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // eviction data travels with its DirtyEvict
  DirtyEvictWithData :
  assert property (@(posedge clk) disable iff (!active)
      link.req_valid && link.req_msg.op == ReqDirtyEvict |->
      link.edat_valid && link.edat_msg.tag == link.req_msg.tag)
  else fail("DirtyEvict without its data beat in the same cycle");

  DataWithDirtyEvict :
  assert property (@(posedge clk) disable iff (!active)
      link.edat_valid |-> link.req_valid && link.req_msg.op == ReqDirtyEvict)
  else fail("eviction data without a DirtyEvict in the same cycle");

  // a link that is down carries nothing
  QuietDeviceWhileDown :
  assert property (@(posedge clk) link.link_active === 1'b0 |->
      !(link.req_valid || link.edat_valid || link.srsp_valid ||
        link.rsp_credit || link.fdat_credit || link.snp_credit))
  else fail("device sends a message or credit while link_active_o is low");

  QuietHomeWhileDown :
  assert property (@(posedge clk) link.link_active === 1'b0 |->
      !(link.rsp_valid || link.fdat_valid || link.snp_valid ||
        link.req_credit || link.edat_credit || link.srsp_credit))
  else fail("home sends a message or credit while link_active_o is low");

  KnownWhileActive :
  assert property (@(posedge clk) active |-> !$isunknown(
      {
        link.req_valid,
        link.edat_valid,
        link.srsp_valid,
        link.rsp_credit,
        link.fdat_credit,
        link.snp_credit
      }
  ))
  else fail("unknown valid or credit from the device while the link is active");

  KnownRequest :
  assert property (@(posedge clk) disable iff (!active) link.req_valid |-> !$isunknown(
      link.req_msg
  ))
  else fail("unknown REQ payload");

  KnownResponse :
  assert property (@(posedge clk) disable iff (!active) link.srsp_valid |-> !$isunknown(
      {link.srsp_msg.op, link.srsp_msg.has_data, link.srsp_msg.tag}
  ))
  else fail("unknown SRSP payload");

endmodule
