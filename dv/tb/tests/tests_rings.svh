// Ring and interrupt tests

// Ring room and loss ledgers of the model
import "DPI-C" function int unsigned ets_dpi_ring_free_bytes(
  input int unsigned used,
  input int unsigned tail,
  input int unsigned size_log2
);

localparam int LEDGER_CAPTURE = 0;
localparam int LEDGER_VIOLATION = 1;

string ring_names[2] = '{"CAPTURE", "VIOLATION"};
ets_capture_hdr_t ring_violations[$];
longint ring_last_b_cycle;
longint ring_tail_bytes;

// Time of the last write response taken
always @(posedge core_clk) if (axi.bvalid === 1'b1 && axi.bready === 1'b1) ring_last_b_cycle <= core_cycles;

function automatic logic [255:0] ring_unit(ets_ring_reader reader, int unsigned offset);
  logic [255:0] unit;
  int unsigned mask = (1 << reader.size_log2) - 1;
  for (int b = 0; b < 32; b++) unit[8*b+:8] = memory.read_byte(reader.base + ((offset + b) & mask));
  return unit;
endfunction

// Offset after at most count records from the reader's tail, not past head
function automatic int unsigned ring_boundary(ets_ring_reader reader, int unsigned head, int count,
                                              output int taken);
  int unsigned mask = (1 << reader.size_log2) - 1;
  int unsigned offset = reader.tail;
  taken = 0;
  while (offset != head && taken < count) begin
    ets_rec_word0_t word0 = ring_unit(reader, offset);
    if (word0.units == 0) break;
    offset = (offset + word0.units * UNIT_BYTES) & mask;
    taken++;
  end
  return offset;
endfunction

// Keep the headers of the violation records before the reader consumes them
function automatic void ring_keep_violations(int unsigned head);
  int unsigned mask = (1 << violation_ring.size_log2) - 1;
  int unsigned offset = violation_ring.tail;
  while (offset != head) begin
    ets_capture_hdr_t header = ring_unit(violation_ring, offset);
    if (header.word0.units == 0) break;
    if (header.word0.rec_type == REC_VIOLATION) ring_violations.push_back(header);
    offset = (offset + header.word0.units * UNIT_BYTES) & mask;
  end
endfunction

function automatic int ring_violation_count(int port);
  int count = 0;
  foreach (ring_violations[i]) count += ring_violations[i].word0.port == port;
  return count;
endfunction

// Read both rings to their heads
task automatic ring_read_all();
  logic [31:0] head;
  bit ok;
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  if (ok) begin
    ring_tail_bytes += (head - capture_ring.tail) & ((1 << capture_ring.size_log2) - 1);
    host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(head), ok);
  end
  host.read_reg("VIOLATION.RING_HEAD", head, ok);
  if (ok) begin
    ring_keep_violations(head);
    host.write_reg("VIOLATION.RING_TAIL", violation_ring.drain(head), ok);
  end
endtask

// Violation records of capture records lost at the capture ring stay in their own ring
function automatic int ring_forget_lost_captures();
  ets_header_line_t keep[$];
  int forgotten = 0;
  foreach (board.waiting[i]) begin
    longint unsigned seq = board.waiting[i].capture.word0.seq;
    if (seq < board.next_seq && !board.by_seq.exists(seq)) forgotten++;
    else keep.push_back(board.waiting[i]);
  end
  board.waiting = keep;
  return forgotten;
endfunction

task automatic ring_settle(string what);
  int forgotten;
  repeat (3000) @(posedge core_clk);
  for (int round = 0; round < 4; round++) begin
    ring_read_all();
    repeat (1000) @(posedge core_clk);
  end
  forgotten = ring_forget_lost_captures();
  if (forgotten > 0)
    expect_true(forgotten <= board.sequence_gaps, $sformatf(
                "%s: %0d violation records of capture records lost in %0d sequence gaps",
                what,
                forgotten,
                board.sequence_gaps
                ));
  settle(what);
endtask

// Send one frame and let its records reach the FIFOs before the next
task automatic ring_send(ets_frame frame, int gap_cycles = 600);
  board.add(frame);
  pcs[frame.port].to_send.put(frame);
  while (!frame.done) @(posedge core_clk);
  repeat (gap_cycles) @(posedge core_clk);
endtask

task automatic ring_setup(int coalesce_count, int timer, int flush, output bit ok);
  ok = 1;
  foreach (ring_names[r]) begin
    host.set({ring_names[r], ".RING_COALESCE"}, 32'(coalesce_count) | (32'(flush) << 16), ok);
    host.set({ring_names[r], ".RING_TIMER"}, 32'(timer), ok);
    host.set({ring_names[r], ".RING_CMD"}, 32'h1, ok);
  end
endtask

// The host frees the ring in random chunks of records while four ports send
task automatic test_ring_tail_chunks();
  bit ok;
  int chunks = 0;
  int batches = 0;
  longint start;
  capture_size_log2 = 12;
  bring_up(8'h0F, 8'h00, 128, ok);
  if (!ok) return;
  $display("[%0t] host frees the 4 KB ring in random chunks under traffic", $time);
  start = core_cycles;
  while (core_cycles - start < 1_500_000) begin
    logic [31:0] head;
    int available;
    int taken;
    int unsigned boundary;
    bit idle = pcs[0].idle() && pcs[1].idle() && pcs[2].idle() && pcs[3].idle();

    // Keep traffic coming until the ring has wrapped twice
    if (idle && chunks >= 40 && ring_tail_bytes >= 2 * 4096) break;
    if (idle && ring_tail_bytes < 2 * 4096 && batches < 8) begin
      send_case("all_ports.frames", 8'h0F);
      batches++;
    end
    host.read_reg("CAPTURE.RING_HEAD", head, ok);
    if (!ok) return;
    void'(ring_boundary(capture_ring, head, 1 << 30, available));
    boundary = ring_boundary(capture_ring, head, available == 0 ? 0 : $urandom_range(available, 1), taken);
    ring_tail_bytes += (boundary - capture_ring.tail) & ((1 << capture_ring.size_log2) - 1);
    host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(boundary), ok);
    host.read_reg("VIOLATION.RING_HEAD", head, ok);
    host.write_reg("VIOLATION.RING_TAIL", violation_ring.drain(head), ok);
    chunks++;
    repeat ($urandom_range(50, 1500)) @(posedge core_clk);
  end

  // Read the rest, then one frame per port carries the last losses
  ring_settle_quiet();
  for (int p = 0; p < 4; p++) ring_send(trig_frame(TRIG_PATTERN_SHORT, p));
  ring_settle("ring freed in random chunks under traffic");
  expect_true(ring_tail_bytes >= 2 * 4096 && capture_ring.pads > 0, $sformatf(
              "%0d chunks, %0d bytes read (%0d wraps), %0d pad records skipped",
              chunks,
              ring_tail_bytes,
              ring_tail_bytes / 4096,
              capture_ring.pads
              ));
  expect_true(board.sequence_gaps == board.frames_lost, $sformatf(
              "every discarded record counted once: %0d sequence gaps, %0d frames counted lost",
              board.sequence_gaps,
              board.frames_lost
              ));
endtask

task automatic ring_settle_quiet();
  repeat (3000) @(posedge core_clk);
  repeat (3) begin
    ring_read_all();
    repeat (1000) @(posedge core_clk);
  end
endtask

// Walk the sequence numbers: a missing record was discarded, a present one carries the model's drops
function automatic int ring_ledger_check(int port, longint unsigned first, longint unsigned last,
                                         string what);
  int wrong = 0;
  ets_dpi_ledger_reset(LEDGER_CAPTURE);
  for (longint unsigned seq = first; seq <= last; seq++) begin
    if (!board.by_seq.exists(seq)) begin
      ets_dpi_ledger_discard(LEDGER_CAPTURE, port, 0, 0);
    end else begin
      int unsigned expected = ets_dpi_ledger_pass(LEDGER_CAPTURE, port, 0);
      if (board.by_seq[seq].drops != expected) begin
        wrong++;
        fail($sformatf("%s: record %0d carries %0d drops, model %0d", what, seq,
                       board.by_seq[seq].drops, expected));
      end
    end
  end
  return wrong;
endfunction

// Hold the tail of a 2 KB capture ring: the model says which records fit
task automatic test_ring_full_counted();
  bit ok;
  logic [31:0] head;
  int unsigned position = 0;
  int accepted = 0;
  int refused = 0;
  capture_size_log2 = 11;
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;
  $display("[%0t] 24 records of 128 bytes into a 2 KB ring with the tail held at 0", $time);
  for (int i = 0; i < 24; i++) begin
    ring_send(trig_frame(TRIG_PATTERN_SHORT, 0));
    if (128 <= ets_dpi_ring_free_bytes(position, 0, 11)) begin
      position += 128;
      accepted++;
    end else refused++;
  end
  repeat (2000) @(posedge core_clk);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == position && head != 0, $sformatf(
              "full ring: head %0d, model %0d (%0d records fit, %0d refused)",
              head,
              position,
              accepted,
              refused
              ));

  // Free the ring; the next record reports every refused one
  ring_read_all();
  for (int i = 0; i < 3; i++) ring_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  ring_settle("capture ring full, drops reported in the next record");
  expect_true(ring_ledger_check(0, 0, 26, "capture ring full") == 0 && board.frames_lost == refused,
              $sformatf("drop fields as the model counts them, %0d frames counted lost, model %0d",
                        board.frames_lost, refused));
endtask

// Hold the tail of a 2 KB violation ring while the capture ring runs
task automatic test_ring_violation_full();
  bit ok;
  logic [31:0] head;
  int unsigned position = 0;
  int refused = 0;
  int wrong = 0;
  int matched = 0;
  violation_size_log2 = 11;
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  $display("[%0t] 40 violating frames into a 2 KB violation ring with its tail held", $time);
  for (int i = 0; i < 40; i++) begin
    ring_send(trig_frame(TRIG_PATTERN_SHORT, 0));
    if (64 <= ets_dpi_ring_free_bytes(position, 0, 11)) position += 64;
    else refused++;
    if ((i % 8) == 7) begin
      host.read_reg("CAPTURE.RING_HEAD", head, ok);
      host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(head), ok);
    end
  end
  repeat (2000) @(posedge core_clk);
  host.read_reg("VIOLATION.RING_HEAD", head, ok);
  expect_true(ok && head == position, $sformatf("full violation ring: head %0d, model %0d", head,
                                                position));
  ring_read_all();
  for (int i = 0; i < 2; i++) ring_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  ring_settle("violation ring full beside a running capture ring");

  // Capture records lose nothing; violation records carry their own ring's losses
  expect_true(board.frames_lost == 0 && board.sequence_gaps == 0, $sformatf(
              "capture ring unaffected: %0d frames lost, %0d sequence gaps",
              board.frames_lost,
              board.sequence_gaps
              ));
  ets_dpi_ledger_reset(LEDGER_VIOLATION);
  for (int seq = 0; seq < 42; seq++) begin
    int found[$] = ring_violations.find_first_index(v) with (v.word0.seq == seq);
    if (found.size() == 0) begin
      ets_dpi_ledger_discard(LEDGER_VIOLATION, 0, 0, 0);
    end else begin
      int unsigned expected = ets_dpi_ledger_pass(LEDGER_VIOLATION, 0, 0);
      matched++;
      if (ring_violations[found[0]].drops != expected) begin
        wrong++;
        fail($sformatf("violation record of capture %0d carries %0d drops, model %0d", seq,
                       ring_violations[found[0]].drops, expected));
      end
    end
  end
  expect_true(wrong == 0 && matched == 42 - refused, $sformatf(
              "%0d violation records, %0d refused at the full ring and counted as the model counts",
              matched,
              refused
              ));
endtask

task automatic ring_expect_stopped(int ring, logic [3:0] code, string what);
  logic [31:0] status;
  logic [31:0] raw;
  bit ok;
  host.read_reg({ring_names[ring], ".RING_STATUS"}, status, ok);
  host.read_reg("IRQ_RAW", raw, ok);
  expect_true(ok && status[4] && status[3:0] == code && raw[IRQ_CAPTURE_ERR+ring] && irq === 1'b1,
              $sformatf(
              "%s: %s ring stopped %0b status %0d, IRQ_RAW %03h, irq %0b",
              what,
              ring_names[ring],
              status[4],
              status[3:0],
              raw,
              irq
              ));
  host.write_reg("IRQ_STATUS", 32'(1 << (IRQ_CAPTURE_ERR + ring)), ok);
  host.write_reg({ring_names[ring], ".RING_CMD"}, 32'h2, ok);
  repeat (50) @(posedge core_clk);
  host.read_reg({ring_names[ring], ".RING_STATUS"}, status, ok);
  expect_true(ok && !status[4] && irq === 1'b0, $sformatf(
              "%s: %s ring runs again after restart, status %02h", what, ring_names[ring], status));
endtask

// SLVERR on the capture ring, then DECERR on the violation ring, each restarted
task automatic test_ring_error_restart();
  bit ok;
  int violating = 0;
  int lost = 0;
  bring_up(8'h03, 8'h00, 128, ok);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  trig_class0_closed = 1;
  host.set("IRQ_ENABLE", 32'(3 << IRQ_CAPTURE_ERR), ok);
  memory.error_base = CAPTURE_BASE;
  memory.error_limit = CAPTURE_BASE + (64'd1 << capture_size_log2);
  memory.error_response = 2'b10;
  memory.errors_sent = 0;
  $display("[%0t] SLVERR on the first capture burst", $time);
  for (int i = 0; i < 16; i++) begin
    ets_frame frame = trig_frame(i % 9, i % 2);
    if (frame.port == 1 && trig_frame_kinds(frame) != 0) violating++;
    ring_send(frame, 100);
    if (i == 7) begin
      repeat (3000) @(posedge core_clk);
      ring_expect_stopped(0, ST_SLVERR, "after SLVERR");
    end
  end
  ring_settle_quiet();

  $display("[%0t] DECERR on the next violation burst", $time);
  memory.error_base = VIOLATION_BASE;
  memory.error_limit = VIOLATION_BASE + (64'd1 << violation_size_log2);
  memory.error_response = 2'b11;
  memory.errors_sent = 0;
  for (int i = 0; i < 12; i++) begin
    ring_send(trig_frame(TRIG_PATTERN_SHORT, 1), 100);
    violating++;
    if (i == 5) begin
      repeat (3000) @(posedge core_clk);
      ring_expect_stopped(1, ST_DECERR, "after DECERR");
    end
  end
  ring_settle("capture ring restarted after SLVERR, violation ring after DECERR");

  // Violating frames of port 1 are either in the violation ring or in a drop field there
  foreach (ring_violations[i]) lost += ring_violations[i].drops;
  expect_true(memory.errors_sent == 1 && ring_violations.size() + lost == violating, $sformatf(
              "violation ring: %0d records written plus %0d counted lost, %0d violating frames sent",
              ring_violations.size(),
              lost,
              violating
              ));
endtask

// Events by record count on both rings, with the mask and the clear
task automatic test_ring_coalesce_count();
  bit ok;
  int events[2];
  int counts[2] = '{5, 3};
  int record_bytes[2] = '{128, 64};
  logic [31:0] enable = 32'h3;
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  foreach (ring_names[r]) begin
    host.set({ring_names[r], ".RING_COALESCE"}, 32'(counts[r]) | (32'd64 << 16), ok);
    host.set({ring_names[r], ".RING_TIMER"}, 0, ok);
    host.set({ring_names[r], ".RING_CMD"}, 32'h1, ok);
  end
  host.set("IRQ_ENABLE", enable, ok);
  for (int i = 1; i <= 16; i++) begin
    logic [31:0] raw;
    logic [31:0] status;
    logic [31:0] heads[2];

    // Mask the capture event for frames 6 to 12
    if (i == 6) begin
      enable = 32'h2;
      host.set("IRQ_ENABLE", enable, ok);
    end
    if (i == 13) begin
      enable = 32'h3;
      host.set("IRQ_ENABLE", enable, ok);
    end
    ring_send(trig_frame(TRIG_PATTERN_SHORT, 0), 1500);
    host.read_reg("IRQ_RAW", raw, ok);
    host.read_reg("IRQ_STATUS", status, ok);
    host.read_reg("CAPTURE.RING_HEAD", heads[0], ok);
    host.read_reg("VIOLATION.RING_HEAD", heads[1], ok);
    expect_true(ok && status == (raw & enable) && irq === (status != 0), $sformatf(
                "frame %0d: IRQ_RAW %03h, IRQ_STATUS %03h, irq %0b with enable %03h", i, raw, status,
                irq, enable));
    foreach (ring_names[r]) begin
      int committed = heads[r] / record_bytes[r];
      bit expected = committed / counts[r] > events[r];
      expect_true(raw[r] == expected, $sformatf(
                  "frame %0d: %s event %0b with %0d records committed, %0d events so far",
                  i,
                  ring_names[r],
                  raw[r],
                  committed,
                  events[r]
                  ));
      if (raw[r] && enable[r]) begin
        events[r]++;
        host.write_reg("IRQ_STATUS", 32'(1 << r), ok);
      end
    end
    repeat (4) @(posedge core_clk);
    host.read_reg("IRQ_RAW", raw, ok);
    expect_true(ok && (raw & enable & 32'h3) == 0 && irq === 1'b0, $sformatf(
                "frame %0d: events cleared, IRQ_RAW %03h, irq %0b", i, raw, irq));
  end
  expect_true(events[0] == 3 && events[1] == 5, $sformatf(
              "16 records: %0d capture events (model 3), %0d violation events (model 5)",
              events[0],
              events[1]
              ));
  ring_settle("coalescing by count");
endtask

// Wait for the interrupt line and time it against the record and its commit
task automatic ring_timer_event(int ring, int timer, string what);
  bit ok;
  logic [31:0] head;
  longint done_cycle;
  longint rise_cycle = -1;
  ets_frame frame = trig_frame(TRIG_PATTERN_SHORT, 0);
  host.set("IRQ_ENABLE", 32'h3, ok);
  host.set("IRQ_STATUS", 32'h3, ok);
  host.set("IRQ_ENABLE", 32'(1 << ring), ok);
  board.add(frame);
  pcs[0].to_send.put(frame);
  while (!frame.done) @(posedge core_clk);
  done_cycle = core_cycles;
  while (core_cycles - done_cycle < 4 * timer + 4000) begin
    @(posedge core_clk);
    if (irq === 1'b1) begin
      rise_cycle = core_cycles;
      break;
    end
  end
  host.read_reg({ring_names[ring], ".RING_HEAD"}, head, ok);
  expect_true(rise_cycle >= 0 && rise_cycle - done_cycle >= timer && ring_last_b_cycle < rise_cycle &&
              rise_cycle - ring_last_b_cycle <= timer + 64, $sformatf(
              "%s: %s event %0d cycles after the last byte, %0d after the last write response (timer %0d)",
              what,
              ring_names[ring],
              rise_cycle - done_cycle,
              rise_cycle - ring_last_b_cycle,
              timer
              ));
  expect_true(ok && head != 0 && head != (ring == 0 ? capture_ring.tail : violation_ring.tail),
              $sformatf("%s: head %0d holds the signalled record", what, head));
  host.set("IRQ_STATUS", 32'h3, ok);
  repeat (2 * timer) @(posedge core_clk);
  expect_true(irq === 1'b0, $sformatf("%s: no second event without new records", what));
  ring_read_all();
endtask

// Events by time-out on both rings, and an event per commit with both settings zero
task automatic test_ring_coalesce_timer();
  bit ok;
  logic [31:0] raw;
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  host.set("CAPTURE.RING_COALESCE", 32'd0 | (32'd64 << 16), ok);
  host.set("CAPTURE.RING_TIMER", 32'd3000, ok);
  host.set("CAPTURE.RING_CMD", 32'h1, ok);
  host.set("VIOLATION.RING_COALESCE", 32'd0 | (32'd64 << 16), ok);
  host.set("VIOLATION.RING_TIMER", 32'd1500, ok);
  host.set("VIOLATION.RING_CMD", 32'h1, ok);
  ring_timer_event(0, 3000, "capture timer");
  ring_timer_event(1, 1500, "violation timer");

  $display("[%0t] count and timer both zero: an event at every commit", $time);
  ring_setup(0, 0, 64, ok);
  host.set("IRQ_ENABLE", 32'h3, ok);
  for (int i = 0; i < 3; i++) begin
    host.set("IRQ_STATUS", 32'h3, ok);
    ring_send(trig_frame(TRIG_PATTERN_SHORT, 0), 1500);
    host.read_reg("IRQ_RAW", raw, ok);
    expect_true(ok && raw[1:0] == 2'b11 && irq === 1'b1, $sformatf(
                "frame %0d with count and timer zero: IRQ_RAW %03h", i, raw));
  end
  host.set("IRQ_STATUS", 32'h3, ok);
  ring_settle("coalescing by time-out");
endtask

// Run the test called name if this group has it
task automatic run_tests_rings(string name, inout bit found);
  found = 1'b1;
  case (name)
    "ring_tail_chunks": test_ring_tail_chunks();
    "ring_full_counted": test_ring_full_counted();
    "ring_violation_full": test_ring_violation_full();
    "ring_error_restart": test_ring_error_restart();
    "ring_coalesce_count": test_ring_coalesce_count();
    "ring_coalesce_timer": test_ring_coalesce_timer();
    default: found = 1'b0;
  endcase
endtask
