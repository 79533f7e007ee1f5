// Trigger tests

// Read side model
import "DPI-C" function void ets_dpi_trig_reset();
import "DPI-C" function void ets_dpi_trig_config(
  input int triggered,
  input int rearm,
  input int unsigned kinds,
  input int unsigned pre,
  input int unsigned post
);
import "DPI-C" function void ets_dpi_trig_arm();
import "DPI-C" function void ets_dpi_trig_force();
import "DPI-C" function int ets_dpi_trig_record(
  input int port,
  input int units,
  input int unsigned kinds,
  input int step
);
import "DPI-C" function int ets_dpi_trig_outcome(
  input int seq,
  output int unsigned drops
);
import "DPI-C" function int ets_dpi_trig_armed();
import "DPI-C" function int ets_dpi_trig_fired();

localparam logic [7:0] KIND_GATE_CLOSED = 8'h01;
localparam logic [7:0] KIND_FRAME_ERROR = 8'h40;
localparam int TRIG_PATTERN_SHORT = 3;  // 78 bytes, untagged
localparam int TRIG_PATTERN_TAGGED = 1;  // 128 bytes, PCP 6
localparam int TRIG_PATTERN_LONG = 4;  // 300 bytes, PCP 4

ets_frame trig_patterns[$];
int trig_records;
int unsigned trig_record_kinds[int];
bit trig_record_step[int];
int trig_snap = 128;
bit trig_class0_closed;

// Ring sequence number and step count where the model's first record starts
longint unsigned trig_seq_base;
int trig_steps_base;

// Copy a frame of the smoke traffic onto a port
function automatic ets_frame trig_frame(int index, int port, ets_error_e error = ERR_NONE);
  ets_frame frame;
  if (trig_patterns.size() == 0) void'(read_frames({cases, "/smoke.frames"}, trig_patterns));
  frame = trig_patterns[index].copy();
  frame.port = port;
  frame.error = error;
  return frame;
endfunction

// Violation kinds a frame gets under the test's schedule
function automatic logic [7:0] trig_frame_kinds(ets_frame frame);
  logic [7:0] kinds = '0;
  int pcp = frame.tags == 0 ? 0 : frame.pcp;
  if (frame.error != ERR_NONE) kinds |= KIND_FRAME_ERROR;
  if (trig_class0_closed && ((board.pcp_class[frame.port] >> (3 * pcp)) & 7) == 0)
    kinds |= KIND_GATE_CLOSED;
  return kinds;
endfunction

function automatic int trig_units(ets_frame frame);
  int snap = board.snap_len[frame.port];
  int captured = frame.bytes.size() < snap ? frame.bytes.size() : snap;
  return 1 + (captured + 31) / 32;
endfunction

// Hand a record to the model in merge order
function automatic void trig_model_record(ets_frame frame);
  int seq;
  logic [7:0] kinds = trig_frame_kinds(frame);
  seq = ets_dpi_trig_record(frame.port, trig_units(frame), kinds, 0);
  trig_record_kinds[seq] = kinds;
  trig_records = seq + 1;
endfunction

function automatic void trig_model_step();
  int seq = ets_dpi_trig_record(0, 1, 0, 1);
  trig_record_step[seq] = 1;
  trig_records = seq + 1;
endfunction

// Send one frame and let its record settle before the next, so the merge order is the send order
task automatic trig_send(ets_frame frame, int gap_cycles = 400);
  board.add(frame);
  pcs[frame.port].to_send.put(frame);
  while (!frame.done) @(posedge core_clk);
  repeat (gap_cycles) @(posedge core_clk);
  trig_model_record(frame);
endtask

// Queue frames back to back on one port
task automatic trig_send_burst(ets_frame frame, int count);
  for (int i = 0; i < count; i++) begin
    ets_frame copy = frame.copy();
    board.add(copy);
    pcs[copy.port].to_send.put(copy);
    trig_model_record(copy);
  end
endtask

task automatic trig_configure(bit triggered, bit rearm, logic [7:0] kinds, int pre, int post,
                              output bit ok);
  ok = 1;
  $display("[%0t] trigger: %s, re-arm %0b, kinds %02h, N %0d, M %0d", $time,
           triggered ? "triggered" : "continuous", rearm, kinds, pre, post);
  host.set("TRIG_CTRL", 32'(triggered) | (32'(rearm) << 1) | (32'(kinds) << 8), ok);
  host.set("TRIG_COUNT", 32'(pre) | (32'(post) << 16), ok);
  host.set("TRIG_CMD", 32'h1, ok);
  repeat (20) @(posedge core_clk);
  ets_dpi_trig_config(triggered, rearm, kinds, pre, post);
endtask

task automatic trig_command(string name);
  bit ok;
  $display("[%0t] trigger command %s", $time, name);
  host.write_reg("TRIG_CMD", name == "arm" ? 32'h2 : 32'h4, ok);
  repeat (20) @(posedge core_clk);
  if (name == "arm") ets_dpi_trig_arm();
  else ets_dpi_trig_force();
endtask

task automatic trig_expect_armed(string when);
  logic [31:0] status;
  bit ok;
  host.read_reg("TRIG_STATUS", status, ok);
  expect_true(ok && status[0] == ets_dpi_trig_armed(), $sformatf(
              "%s: TRIG_STATUS.ARMED %0b, model %0d", when, status[0], ets_dpi_trig_armed()));
endtask

// Check the trigger interrupt bit and clear it
task automatic trig_expect_irq(bit expected, string when);
  logic [31:0] raw;
  bit ok;
  host.read_reg("IRQ_RAW", raw, ok);
  expect_true(ok && raw[IRQ_TRIGGER] == expected && (irq === expected), $sformatf(
              "%s: IRQ_RAW.TRIGGER %0b, irq %0b, expected %0b", when, raw[IRQ_TRIGGER], irq, expected));
  if (raw[IRQ_TRIGGER]) begin
    host.write_reg("IRQ_STATUS", 32'(1 << IRQ_TRIGGER), ok);
    repeat (4) @(posedge core_clk);
    expect_true(irq === 1'b0, $sformatf("%s: irq low after the clear", when));
  end
endtask

// Read both rings until their heads stop moving
task automatic trig_collect(int quiet_cycles = 3000);
  logic [31:0] capture_head;
  logic [31:0] violation_head;
  logic [31:0] capture_last = '1;
  logic [31:0] violation_last = '1;
  bit ok;
  repeat (quiet_cycles) @(posedge core_clk);
  for (int round = 0; round < 40; round++) begin
    host.read_reg("CAPTURE.RING_HEAD", capture_head, ok);
    host.read_reg("VIOLATION.RING_HEAD", violation_head, ok);
    if (!ok) return;
    host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(capture_head), ok);
    host.write_reg("VIOLATION.RING_TAIL", violation_ring.drain(violation_head), ok);
    if (capture_head == capture_last && violation_head == violation_last) return;
    capture_last = capture_head;
    violation_last = violation_head;
    repeat (1000) @(posedge core_clk);
  end
endtask

// Compare every record the merge numbered with the model's outcome
task automatic trig_check(string what);
  int wrong = 0;
  int passed_records = 0;
  int removed = 0;
  int held = 0;
  int steps = 0;
  int removed_violating = 0;
  int orphans = 0;
  ets_header_line_t keep[$];
  for (int seq = 0; seq < trig_records; seq++) begin
    int unsigned drops;
    int outcome = ets_dpi_trig_outcome(seq, drops);
    longint unsigned ring_seq = trig_seq_base + seq;
    bit seen = board.by_seq.exists(ring_seq);
    if (trig_record_step.exists(seq)) begin
      steps += outcome == 1;
      continue;
    end
    if (outcome == 1) begin
      passed_records++;
      if (!seen || board.by_seq[ring_seq].drops != drops) begin
        wrong++;
        if (wrong <= 8)
          fail($sformatf(
               "record %0d: %s, model passes it with %0d drops",
               ring_seq,
               seen ? $sformatf("%0d drops", board.by_seq[ring_seq].drops) : "missing",
               drops
               ));
      end
    end else begin
      removed += outcome == 2;
      held += outcome == 0;
      if (trig_record_kinds.exists(seq) && trig_record_kinds[seq] != 0) removed_violating++;
      if (seen) begin
        wrong++;
        if (wrong <= 8)
          fail($sformatf("record %0d reached the ring, model %s it", ring_seq, outcome == 2 ? "discards" :
                         "holds"));
      end
    end
  end
  expect_true(wrong == 0 && passed_records > 0, $sformatf(
              "%s: %0d records passed, %0d discarded, %0d held, as the model predicts",
              what,
              passed_records,
              removed,
              held
              ));
  expect_true(capture_ring.steps - trig_steps_base == steps, $sformatf(
              "%s: %0d step records in the ring, model %0d", what, capture_ring.steps - trig_steps_base, steps));

  // Violation records stay in their own ring when the trigger removes the capture record
  foreach (board.waiting[i]) begin
    int unsigned drops;
    if (ets_dpi_trig_outcome(board.waiting[i].capture.word0.seq - trig_seq_base, drops) == 1)
      keep.push_back(board.waiting[i]);
    else orphans++;
  end
  board.waiting = keep;
  expect_true(orphans == removed_violating, $sformatf(
              "%s: %0d violation records of removed capture records, model %0d",
              what,
              orphans,
              removed_violating
              ));
  board.finish();
  expect_true(board.mismatches == 0 && board.outstanding() == 0, $sformatf(
              "%s: %0d records match the frames, %0d frames unaccounted, %0d mismatches",
              what,
              board.records_seen,
              board.outstanding(),
              board.mismatches
              ));
endtask

function automatic void trig_model_reset(int snap);
  ets_dpi_trig_reset();
  trig_seq_base = 0;
  trig_steps_base = 0;
  trig_records = 0;
  trig_record_kinds.delete();
  trig_record_step.delete();
  trig_snap = snap;
endfunction

task automatic trig_start(logic [NUM_PORTS-1:0] ports, int snap, output bit ok);
  trig_model_reset(snap);
  bring_up(ports, 8'h00, snap, ok);
endtask

// N before and M after a frame error, then armed again by command
task automatic test_trigger_pre_post();
  bit ok;
  trig_start(8'h01, 128, ok);
  if (!ok) return;
  host.set("IRQ_ENABLE", 32'(1 << IRQ_TRIGGER), ok);
  trig_configure(1, 0, KIND_FRAME_ERROR, 3, 2, ok);
  trig_expect_armed("after apply");
  for (int i = 0; i < 12; i++) begin
    if (i == 6) trig_expect_irq(0, "before the error frame");
    trig_send(trig_frame(TRIG_PATTERN_SHORT, 0, i == 6 ? ERR_BAD_CRC : ERR_NONE));
    if (i == 6) trig_expect_irq(1, "after the error frame");
  end
  trig_expect_armed("after the post window");

  // Arm again, fire a second time, and leave one record discarded while stopped
  trig_command("arm");
  trig_expect_armed("after the arm command");
  for (int i = 12; i < 20; i++) trig_send(trig_frame(TRIG_PATTERN_SHORT, 0, i == 16 ? ERR_BAD_CRC : ERR_NONE));
  trig_expect_irq(1, "after the second error frame");
  trig_expect_armed("stopped after the second window");
  trig_configure(0, 0, 0, 0, 0, ok);
  trig_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  trig_collect();
  trig_check("pre- and post-trigger on a frame error");
endtask

// Gate-closed and frame-error records do not fire a trigger that selects other kinds
task automatic test_trigger_kinds();
  bit ok;
  trig_start(8'h01, 128, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  trig_class0_closed = 1;
  host.set("IRQ_ENABLE", 32'(1 << IRQ_TRIGGER), ok);
  trig_configure(1, 0, 8'hBE, 2, 0, ok);
  for (int i = 0; i < 12; i++) begin
    int pattern = (i % 4) == 3 ? TRIG_PATTERN_TAGGED : TRIG_PATTERN_SHORT;
    trig_send(trig_frame(pattern, 0, (i % 3) == 2 ? ERR_BAD_CRC : ERR_NONE));
  end
  trig_expect_irq(0, "gate-closed and frame-error records with kinds 0xBE selected");
  trig_expect_armed("still armed");
  begin
    logic [31:0] head;
    host.read_reg("CAPTURE.RING_HEAD", head, ok);
    expect_true(ok && head == 0, $sformatf("no capture record written while armed, head %0d", head));
  end

  // Release the held records by force, then select the gate-closed kind
  trig_command("force");
  trig_expect_irq(1, "forced trigger");
  trig_expect_armed("stopped after the forced trigger");
  trig_configure(1, 0, KIND_GATE_CLOSED, 2, 1, ok);
  trig_command("arm");
  trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  trig_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  trig_expect_irq(1, "gate-closed record with its kind selected");
  trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  trig_configure(0, 0, 0, 0, 0, ok);
  trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  trig_collect();
  trig_check("only selected kinds fire");
endtask

// A second selected record inside the post window does not fire again
task automatic test_trigger_post_window();
  bit ok;
  trig_start(8'h01, 128, ok);
  if (!ok) return;
  host.set("IRQ_ENABLE", 32'(1 << IRQ_TRIGGER), ok);
  trig_configure(1, 1, KIND_FRAME_ERROR, 2, 3, ok);
  for (int i = 0; i < 18; i++) begin
    bit error = i == 5 || i == 6 || i == 14;
    trig_send(trig_frame(TRIG_PATTERN_SHORT, 0, error ? ERR_BAD_CRC : ERR_NONE));
    if (i == 5) trig_expect_irq(1, "first error frame fires");
    if (i == 6) trig_expect_irq(0, "second error frame inside the post window");
    if (i == 8) trig_expect_armed("re-armed after three post records");
    if (i == 14) trig_expect_irq(1, "error frame after the window fires again");
  end
  expect_true(ets_dpi_trig_fired() == 2, "model fired twice");
  trig_expect_armed("re-armed after the second window");
  trig_configure(0, 0, 0, 0, 0, ok);
  trig_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  trig_collect();
  trig_check("second trigger inside the post window");
endtask

// Discards on three ports, each counted in its own port's next record
task automatic test_trigger_port_drops();
  bit ok;
  trig_start(8'h07, 128, ok);
  if (!ok) return;
  trig_configure(1, 0, KIND_FRAME_ERROR, 2, 1, ok);
  for (int i = 0; i < 12; i++) trig_send(trig_frame(TRIG_PATTERN_SHORT, i % 3, i == 9 ? ERR_BAD_CRC : ERR_NONE));
  trig_configure(0, 0, 0, 0, 0, ok);
  for (int p = 0; p < 3; p++) trig_send(trig_frame(TRIG_PATTERN_SHORT, p));
  trig_collect();
  trig_check("trigger discards counted per port");
endtask

// Hold 150 records of 9 units with pre-trigger count N, optionally step master time
// forward 1 us, hold 120 more, then force the trigger
task automatic trig_hold(int pre, bit with_step, string what);
  bit ok;
  logic [31:0] head;
  trig_start(8'h01, 256, ok);
  if (!ok) return;
  trig_configure(1, 0, 8'h00, pre, 0, ok);
  $display("[%0t] 150 records of 9 units into a FIFO held for N = %0d", $time, pre);
  trig_send_burst(trig_frame(TRIG_PATTERN_LONG, 0), 150);
  wait_sent(400_000, ok);
  repeat (2000) @(posedge core_clk);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == 0, $sformatf("nothing written while held, head %0d", head));
  if (with_step) begin
    ets_time_t offset = '0;
    logic [3:0] step_status;
    offset.ns = 1000;
    step_master(1'b0, offset, step_status, ok);
    expect_true(ok && step_status == ST_OK, $sformatf("step accepted, status %0d", step_status));
    trig_model_step();
  end
  $display("[%0t] 120 more records", $time);
  trig_send_burst(trig_frame(TRIG_PATTERN_LONG, 0), 120);
  wait_sent(400_000, ok);
  trig_collect();
  if (with_step)
    expect_true(capture_ring.steps == 1 && board.records_seen == 0, $sformatf(
                "step record written while armed: %0d step records, %0d capture records",
                capture_ring.steps,
                board.records_seen
                ));
  trig_expect_armed("still armed");

  trig_command("force");
  trig_configure(0, 0, 0, 0, 0, ok);
  trig_send(trig_frame(TRIG_PATTERN_LONG, 0));
  trig_collect();
  trig_check(what);
endtask

// A jabber frame at 1 Gb/s on port 1 holds the merge for about 77 us while port 0
// sends 600 short frames, so port 0 drops frames at the SFD while the trigger
// discards its records; every drop must reach a record that passes
task automatic test_trigger_sfd_drops();
  bit ok;
  ets_frame jabber;
  trig_model_reset(64);
  bring_up(8'h03, 8'h02, 64, ok);
  if (!ok) return;
  trig_configure(1, 0, 8'h00, 2, 0, ok);
  jabber = trig_frame(TRIG_PATTERN_LONG, 1, ERR_JABBER);
  board.add(jabber);
  pcs[1].to_send.put(jabber);
  while (!jabber.sfd_sent) @(posedge core_clk);
  $display("[%0t] 600 frames on port 0 behind a jabber frame on port 1", $time);
  for (int i = 0; i < 600; i++) begin
    ets_frame frame = trig_frame(0, 0);
    board.add(frame);
    pcs[0].to_send.put(frame);
  end
  wait_sent(1_000_000, ok);
  repeat (5000) @(posedge core_clk);
  trig_command("force");
  trig_configure(0, 0, 0, 0, 0, ok);
  ring_send(trig_frame(0, 0));
  ring_send(trig_frame(0, 1));
  ring_settle("SFD drops carried through trigger discards");
  expect_true(board.frames_lost > board.sequence_gaps, $sformatf(
              "%0d frames counted lost, %0d of them records discarded by the trigger, the rest dropped at the SFD",
              board.frames_lost,
              board.sequence_gaps
              ));
endtask

// Held records after a re-arm pass when an apply clears triggered mode and lowers N
task automatic test_trigger_clear_held();
  bit ok;
  trig_start(8'h03, 128, ok);
  if (!ok) return;
  trig_configure(1, 1, KIND_FRAME_ERROR, 5, 1, ok);

  // Fire once, then hold N records of the next run on two ports
  for (int i = 0; i < 14; i++)
    trig_send(trig_frame(TRIG_PATTERN_SHORT, i % 2, i == 3 ? ERR_BAD_CRC : ERR_NONE));
  trig_expect_armed("re-armed after the window");

  // Clear triggered mode with N and M of 0 in the same apply
  trig_configure(0, 0, 0, 0, 0, ok);
  for (int p = 0; p < 2; p++) trig_send(trig_frame(TRIG_PATTERN_SHORT, p));
  trig_collect();
  trig_check("held records pass when an apply clears triggered mode");
endtask

// Run the test called name if this group has it
task automatic run_tests_trigger(string name, inout bit found);
  found = 1'b1;
  case (name)
    "trigger_pre_post": test_trigger_pre_post();
    "trigger_kinds": test_trigger_kinds();
    "trigger_post_window": test_trigger_post_window();
    "trigger_port_drops": test_trigger_port_drops();
    "trigger_hold_step": trig_hold(1000, 1, "held full FIFO with a step record");
    "trigger_hold_full": trig_hold(1000, 0, "pre-trigger count above what the FIFO holds");
    "trigger_step_held": trig_hold(4, 1, "step record behind four held records");
    "trigger_sfd_drops": test_trigger_sfd_drops();
    "trigger_clear_held": test_trigger_clear_held();
    default: found = 1'b0;
  endcase
endtask
