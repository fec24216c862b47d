`timescale 1ns / 1ps

module tb_port_line_order;

  import chc_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned DrainLimit = 5000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic beat_valid_i;
  line_t beat_line_i;
  axi_id_t beat_id_i;
  logic beat_illegal_i;
  slot_t beat_slot_i;
  logic beat_take_o;
  logic issue_valid_o;
  line_t issue_line_o;
  logic issue_illegal_o;
  slot_t issue_slot_o;
  logic issue_take_i;
  logic done_i;
  slot_t done_slot_i;

  chc_port_line_order u_dut (.*);

  typedef struct {
    line_t   line;
    axi_id_t id;
    logic    illegal;
    slot_t   slot;
    bit      issued;
    bit      done;
    bit      ordered;
    int      take_cycle;
  } beat_t;

  beat_t beats[$];
  int slot_beat[ReadSlots];
  slot_t free_slots[$];
  slot_t issued_slots[$];
  int key_beats[logic [LineAddrWidth+AxiIdWidth-1:0]][$];

  string test;
  int unsigned errors = 0;
  int unsigned taken = 0;
  int unsigned issued = 0;
  int unsigned completed = 0;
  int unsigned waited = 0;
  int unsigned passed_older = 0;
  int unsigned stream_issues = 0;
  line_t next_line;
  logic beat_pending = 1'b0;

  function automatic void report(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  function automatic logic [LineAddrWidth+AxiIdWidth-1:0] key_of(line_t line, axi_id_t id);
    return {line, id};
  endfunction

  // a legal beat may go on only once every earlier legal beat of its line and id has completed
  function automatic void check_issue(int cycle);
    int seq;
    beat_t beat;
    bit older_open;
    int older[$];
    if (slot_beat[issue_slot_o] < 0) begin
      report($sformatf("cycle %0d: slot %0d issued without a taken beat", cycle, issue_slot_o));
      return;
    end
    seq  = slot_beat[issue_slot_o];
    beat = beats[seq];
    if (beat.issued) begin
      report($sformatf("cycle %0d: slot %0d issued twice", cycle, issue_slot_o));
    end
    if (issue_line_o !== beat.line || issue_illegal_o !== beat.illegal) begin
      report($sformatf(
             "cycle %0d: slot %0d issued with line %h illegal %b, taken as %h %b",
             cycle,
             issue_slot_o,
             issue_line_o,
             issue_illegal_o,
             beat.line,
             beat.illegal
             ));
    end
    if (!beat.illegal) begin
      older = key_beats[key_of(beat.line, beat.id)];
      for (int i = 0; i < older.size() && older[i] < seq; i++) begin
        if (!beats[older[i]].done) begin
          report($sformatf(
                 "cycle %0d: slot %0d passed the open read in slot %0d of line %h id %0d",
                 cycle,
                 beat.slot,
                 beats[older[i]].slot,
                 beat.line,
                 beat.id
                 ));
        end
      end
      if (beat.ordered) waited++;
    end

    // a beat that goes on ahead of an older waiting beat of another line
    older_open = 0;
    for (int other = seq - 1; other >= 0 && other >= seq - 2 * int'(ReadSlots); other--) begin
      if (!beats[other].issued && beats[other].ordered) older_open = 1;
    end
    if (older_open) passed_older++;
    beats[seq].issued = 1;
    issued_slots.push_back(issue_slot_o);
    issued++;
  endfunction

  task automatic cycle_step(int cycle, bit offer);
    int pick;
    bit stream;
    bit ordered;
    int older[$];
    stream = (test == "stream");
    @(negedge clk_i);
    beat_valid_i = beat_pending;

    // completions, one per cycle in any order
    done_i = 1'b0;
    done_slot_i = '0;
    if (issued_slots.size() != 0 && (stream ? (issued_slots.size() > 16 || !offer) : $urandom_range(
            0, 99
        ) < 45)) begin
      pick = stream ? 0 : $urandom_range(0, issued_slots.size() - 1);
      done_i = 1'b1;
      done_slot_i = issued_slots[pick];
      issued_slots.delete(pick);
    end

    // new beat, held until taken
    if (!beat_valid_i && offer && free_slots.size() != 0 && (stream || $urandom_range(
            0, 99
        ) < 70)) begin
      pick = stream ? 0 : $urandom_range(0, free_slots.size() - 1);
      beat_valid_i = 1'b1;
      beat_slot_i = free_slots[pick];
      free_slots.delete(pick);
      if (stream) begin
        beat_line_i = next_line;
        next_line++;
        beat_id_i = '0;
        beat_illegal_i = 1'b0;
      end else begin
        beat_line_i = line_t'($urandom_range(0, 15)) << 4;
        beat_id_i = axi_id_t'($urandom_range(0, 1));
        beat_illegal_i = ($urandom_range(0, 99) < 5);
      end
    end

    #0.2;
    issue_take_i = issue_valid_o && (stream || $urandom_range(0, 99) < 75);
    #0.2;

    // what the next edge does
    if (done_i) begin
      beats[slot_beat[done_slot_i]].done = 1;
      completed++;
    end
    if (done_i) begin
      // the slot can be taken again once its completion has been seen
      slot_beat[done_slot_i] = -1;
      free_slots.push_back(done_slot_i);
    end
    if (beat_valid_i && beat_take_o) begin
      ordered = 0;
      if (!beat_illegal_i) begin
        older = key_beats[key_of(beat_line_i, beat_id_i)];
        foreach (older[i]) if (!beats[older[i]].done) ordered = 1;
      end
      beats.push_back('{beat_line_i, beat_id_i, beat_illegal_i, beat_slot_i, 0, 0, ordered, cycle});
      slot_beat[beat_slot_i] = beats.size() - 1;
      if (!beat_illegal_i) key_beats[key_of(beat_line_i, beat_id_i)].push_back(beats.size() - 1);
      taken++;
    end
    if (issue_take_i) begin
      check_issue(cycle);
      if (stream) stream_issues++;
    end
    beat_pending = beat_valid_i && !beat_take_o;
  endtask

  initial begin
    int cycle;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    beat_valid_i = 1'b0;
    beat_line_i = '0;
    beat_id_i = '0;
    beat_illegal_i = 1'b0;
    beat_slot_i = '0;
    issue_take_i = 1'b0;
    done_i = 1'b0;
    done_slot_i = '0;
    next_line = line_t'(48'h1000);
    for (int slot = 0; slot < ReadSlots; slot++) begin
      slot_beat[slot] = -1;
      free_slots.push_back(slot_t'(slot));
    end
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      cycle_step(cycle, 1'b1);
    end

    // drain: every taken beat must go on and complete
    for (int extra = 0; extra < DrainLimit && completed < taken; extra++) begin
      cycle_step(cycle + extra, 1'b0);
    end
    if (completed != taken || issued != taken) begin
      report($sformatf(
             "%0d beats taken, %0d issued, %0d completed after the drain", taken, issued, completed
             ));
    end

    if (test == "stream") begin
      // distinct lines never wait, so one beat goes on per cycle
      if (stream_issues < Cycles - 200) begin
        report($sformatf("stream issued %0d beats in %0d cycles", stream_issues, Cycles));
      end
      if (waited != 0) begin
        report($sformatf("%0d stream beats waited", waited));
      end
    end else if (waited < 1000 || passed_older < 1000 || taken < Cycles / 3) begin
      report($sformatf(
             "stimulus too weak: %0d taken, %0d waited, %0d passed an older beat",
             taken,
             waited,
             passed_older
             ));
    end
    $display("taken %0d, issued %0d, waited %0d, passed an older beat %0d", taken, issued, waited,
             passed_older);
    $display("TEST %s %s", test, (errors == 0) ? "PASSED" : "FAILED");
    $finish;
  end

endmodule
