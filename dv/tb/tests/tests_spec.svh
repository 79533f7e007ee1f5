// Specification cases

logic [7:0] spec_first_gates[$] = '{8'hFE, 8'hFE};
int unsigned spec_first_intervals[$] = '{500, 500};
logic [7:0] spec_a_gates[$] = '{8'h01, 8'h00};
int unsigned spec_a_intervals[$] = '{400, 600};

// Violation records of a port read so far, in ring order
function automatic int spec_violations(int port, output longint unsigned drops_sum, output int with_drops);
  int count = 0;
  drops_sum = 0;
  with_drops = 0;
  foreach (ring_violations[i]) begin
    if (ring_violations[i].word0.port != port || ring_violations[i].kinds.xtap_timeout) continue;
    count++;
    drops_sum += ring_violations[i].drops;
    with_drops += ring_violations[i].drops != 0;
  end
  return count;
endfunction

// Capture records of a port with a violation, and those of them that carry drops
function automatic int spec_violating_captures(int port, output int with_drops);
  int count = 0;
  with_drops = 0;
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    if (header.word0.port != port || !header.word0.violation) continue;
    count++;
    with_drops += header.drops != 0;
  end
  return count;
endfunction

// Violation record of a capture sequence number, if one was read
function automatic bit spec_violation_of(longint unsigned seq, output ets_capture_hdr_t found);
  foreach (ring_violations[i]) begin
    if (ring_violations[i].word0.seq != seq[31:0] || ring_violations[i].kinds.xtap_timeout) continue;
    found = ring_violations[i];
    return 1;
  end
  return 0;
endfunction

// Hold the merge with a jabber frame at 1 Gb/s on port 1 while port 0 sends 600
// short frames into its closed class-0 gate, so that port 0 drops frames at the
// SFD and every record it keeps is violating
task automatic spec_sfd_hold(output bit ok);
  ets_frame jabber;
  bring_up(8'h03, 8'h02, 64, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  jabber = trig_frame(TRIG_PATTERN_LONG, 1, ERR_JABBER);
  board.add(jabber);
  pcs[1].to_send.put(jabber);
  while (!jabber.sfd_sent) @(posedge core_clk);
  $display("[%0t] 600 violating frames on port 0 behind a jabber frame on port 1", $time);
  for (int i = 0; i < 600; i++) begin
    ets_frame frame = trig_frame(0, 0);
    board.add(frame);
    pcs[0].to_send.put(frame);
  end
  wait_sent(1_000_000, ok);
  repeat (5000) @(posedge core_clk);
endtask

// Violating frames carry SFD drops in their capture records, and no violation record is lost
task automatic test_spec_violation_drops();
  bit ok;
  int captures;
  int captures_with_drops;
  int violations;
  int violations_with_drops;
  int carried = 0;
  int carried_clean = 0;
  longint unsigned drops_sum;
  spec_sfd_hold(ok);
  if (!ok) return;
  ring_send(trig_frame(0, 0));
  ring_send(trig_frame(0, 1));
  ring_settle("violating frames behind SFD drops");

  // Compare the two drops fields of each frame that carries SFD drops
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    ets_capture_hdr_t violation;
    if (header.word0.port != 0 || !header.word0.violation || header.drops == 0) continue;
    carried++;
    if (spec_violation_of(seq, violation) && violation.drops == 0) carried_clean++;
    else if (carried - carried_clean <= 8)
      fail($sformatf("capture %0d carries %0d SFD drops, its violation record %s", seq, header.drops,
                     spec_violation_of(seq, violation) ? $sformatf("carries %0d drops", violation.drops) :
                     "is missing"));
  end
  captures = spec_violating_captures(0, captures_with_drops);
  violations = spec_violations(0, drops_sum, violations_with_drops);
  expect_true(board.frames_lost > 0 && carried > 0 && carried == carried_clean, $sformatf(
              "%0d frames dropped at the SFD, carried by %0d capture records whose violation records carry 0 (%0d do)",
              board.frames_lost,
              carried,
              carried_clean
              ));
  expect_true(violations == captures && drops_sum == 0, $sformatf(
              "port 0: %0d violating capture records, %0d violation records, %0d violation records lost by their drops fields",
              captures,
              violations,
              drops_sum
              ));
  expect_true(board.violation_drops_exact > 0, $sformatf(
              "scoreboard compared %0d violation drops fields with the model exactly", board.violation_drops_exact));
endtask

// The same with the violation ring held full, so violation records are lost as well
task automatic test_spec_violation_drops_full();
  bit ok;
  int captures;
  int captures_with_drops;
  int violations;
  int violations_with_drops;
  longint unsigned drops_sum;
  violation_size_log2 = 11;
  spec_sfd_hold(ok);
  if (!ok) return;
  $display("[%0t] violation ring of 2 KB read only now", $time);
  ring_read_all();
  ring_send(trig_frame(0, 0));
  ring_send(trig_frame(0, 0));
  ring_send(trig_frame(0, 1));
  ring_settle("violating frames behind SFD drops with the violation ring full");
  captures = spec_violating_captures(0, captures_with_drops);
  violations = spec_violations(0, drops_sum, violations_with_drops);
  expect_true(board.frames_lost > 0 && captures_with_drops > 0, $sformatf(
              "%0d frames dropped at the SFD, carried by %0d violating capture records", board.frames_lost,
              captures_with_drops));
  expect_true(violations < captures && violations_with_drops > 0 && violations + drops_sum == captures, $sformatf(
              "port 0: %0d violating capture records = %0d violation records + %0d lost by their drops fields (%0d records carry losses)",
              captures,
              violations,
              drops_sum,
              violations_with_drops
              ));
  expect_true(board.violation_drops_exact > 0, $sformatf(
              "scoreboard compared %0d violation drops fields with the model exactly", board.violation_drops_exact));
endtask

// Ring status, head and the error bit of IRQ_RAW
task automatic spec_ring_state(int ring, output logic [31:0] status, output logic [31:0] head,
                               output logic [31:0] raw, output bit ok);
  host.read_reg({ring_names[ring], ".RING_STATUS"}, status, ok);
  host.read_reg({ring_names[ring], ".RING_HEAD"}, head, ok);
  host.read_reg("IRQ_RAW", raw, ok);
endtask

// RESTART while a ring runs, then an error on a later burst: the ring stops and stays stopped
task automatic spec_restart_then_error(int ring, logic [1:0] response, logic [3:0] code, int port);
  bit ok;
  logic [31:0] status;
  logic [31:0] head;
  logic [31:0] raw;
  logic [31:0] stopped_head;
  string what = $sformatf("%s ring, %s", ring_names[ring], response == 2'b10 ? "SLVERR" : "DECERR");
  longint unsigned base = ring == 0 ? CAPTURE_BASE : VIOLATION_BASE;
  int size_log2 = ring == 0 ? capture_size_log2 : violation_size_log2;

  // Let the ring commit records, then restart it while it runs
  for (int i = 0; i < 4; i++) ring_send(trig_frame(TRIG_PATTERN_SHORT, port), 100);
  repeat (3000) @(posedge core_clk);
  spec_ring_state(ring, status, head, raw, ok);
  expect_true(ok && !status[4] && status[3:0] == ST_OK && head != 0, $sformatf(
              "%s: running before the restart, status %02h, head %0d", what, status, head));
  $display("[%0t] %s: RESTART while the ring runs", $time, what);
  host.write_reg({ring_names[ring], ".RING_CMD"}, 32'h2, ok);
  repeat (200) @(posedge core_clk);
  spec_ring_state(ring, status, head, raw, ok);
  expect_true(ok && !status[4] && status[3:0] == ST_OK, $sformatf(
              "%s: restart while running has no effect, status %02h", what, status));

  // Answer the next burst of the ring with the error
  memory.error_base = base;
  memory.error_limit = base + (64'd1 << size_log2);
  memory.error_response = response;
  memory.errors_sent = 0;
  $display("[%0t] %s on the next burst", $time, what);
  for (int i = 0; i < 6; i++) ring_send(trig_frame(TRIG_PATTERN_SHORT, port), 100);
  repeat (3000) @(posedge core_clk);
  spec_ring_state(ring, status, stopped_head, raw, ok);
  expect_true(ok && memory.errors_sent == 1 && status[4] && status[3:0] == code && raw[IRQ_CAPTURE_ERR+ring],
              $sformatf(
              "%s: ring stopped after the error (errors sent %0d), stopped %0b status %0d, IRQ_RAW %03h",
              what,
              memory.errors_sent,
              status[4],
              status[3:0],
              raw
              ));

  // More records and time change nothing while the ring is stopped
  for (int i = 0; i < 6; i++) ring_send(trig_frame(TRIG_PATTERN_SHORT, port), 100);
  repeat (20_000) @(posedge core_clk);
  spec_ring_state(ring, status, head, raw, ok);
  expect_true(ok && status[4] && status[3:0] == code && head == stopped_head, $sformatf(
              "%s: ring stays stopped, stopped %0b status %0d, head %0d (at the stop %0d)",
              what,
              status[4],
              status[3:0],
              head,
              stopped_head
              ));

  // Restart it as the host would
  memory.error_base = 0;
  memory.error_limit = 0;
  host.write_reg("IRQ_STATUS", 32'(1 << (IRQ_CAPTURE_ERR + ring)), ok);
  host.write_reg({ring_names[ring], ".RING_CMD"}, 32'h2, ok);
  repeat (200) @(posedge core_clk);
  spec_ring_state(ring, status, head, raw, ok);
  expect_true(ok && !status[4] && status[3:0] == ST_OK, $sformatf(
              "%s: restart of the stopped ring, status %02h", what, status));
  ring_settle_quiet();
endtask

task automatic test_spec_restart_running();
  bit ok;
  bring_up(8'h03, 8'h00, 128, ok);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  trig_class0_closed = 1;
  host.set("IRQ_ENABLE", 32'(3 << IRQ_CAPTURE_ERR), ok);
  spec_restart_then_error(0, 2'b10, ST_SLVERR, 0);
  spec_restart_then_error(1, 2'b11, ST_DECERR, 1);
  ring_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  ring_send(trig_frame(TRIG_PATTERN_SHORT, 1));
  ring_settle("RESTART while running, then write errors on both rings");
endtask

// Write a port's admin values and pulse COMMIT without waiting
task automatic spec_admin_commit(int port, int unsigned cycle_ns, int length, ets_time_t base, ets_time_t change,
                                 output bit ok);
  ok = 1;
  host.set(host.port_reg(port, "SCHED_BASE_FRAC"), 32'(base.frac), ok);
  host.set(host.port_reg(port, "SCHED_BASE_NS"), 32'(base.ns), ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_LO"), base.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_HI"), 32'(base.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_NUMERATOR"), cycle_ns, ok);
  host.set(host.port_reg(port, "SCHED_DENOMINATOR"), 1_000_000_000, ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), length, ok);
  host.set(host.port_reg(port, "SCHED_CMD"), 32'h1, ok);
endtask

// Bring port 0 up under back-to-back frames with one change done. A commit
// then stays busy for about 2,600 cycles
task automatic spec_busy_setup(output bit ok);
  ets_frame frames[$];
  ets_time_t zero = '0;
  longint busy_cycles;
  logic [3:0] status;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  ets_dpi_sched_history(0, 1);
  load_schedule(0, spec_first_gates, spec_first_intervals, 1, 1_000_000, zero, zero, ok);
  review_port_frames("line_rate_64.frames", 0, 0, 2700, frames);
  $display("[%0t] %0d back-to-back 64-byte frames on port 0", $time, frames.size());
  review_queue(frames);
  repeat (2000) @(posedge core_clk);
  review_commit(0, review_third_gates, review_third_intervals, 1000, COMMIT_AHEAD_NS, busy_cycles, status, ok);
  expect_true(ok && status == ST_OK, $sformatf("commit under traffic: status %0d", status));
  review_wait_switch(0, ok);
endtask

// Wait for the end of busy and return the status
task automatic spec_wait_done(int port, output logic [31:0] value, output bit ok);
  longint start = core_cycles;
  do host.read_reg(host.port_reg(port, "SCHED_STATUS"), value, ok); while (ok && value[4] && core_cycles - start < 200_000);
  ok &= !value[4];
endtask

// Check that a change time is far enough ahead for its commit to be accepted
// after up to allowance_ns of processing and waiting
task automatic spec_expect_lead(ets_time_t change, int unsigned allowance_ns);
  ets_key_t now;
  bit ok;
  read_master_time(now, ok);
  if (!ok || commit_expected(change, now, allowance_ns) != ST_OK)
    fail($sformatf("change time %0d ns ahead of the master time, not a sure acceptance", change_lead_ns(change, now)));
endtask

// Hand commit A to the model
task automatic spec_model_commit(int port, logic [7:0] gates[$], int unsigned cycle_ns, ets_time_t change);
  int unsigned cycle;
  void'(ets_dpi_cycle_status(cycle_ns, 1_000_000_000, cycle));
  void'(ets_dpi_gcl_commit(port, gates.size(), cycle, 0, 0, 0, change.sec, change.ns, change.frac));
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, 0);
endtask

// Stage a list for a port in the admin list and in the model
task automatic spec_write_list(int port, logic [7:0] gates[$], int unsigned intervals[$], output bit ok);
  ok = 1;
  foreach (gates[i]) begin
    host.set(host.port_reg(port, "GCL_ENTRY"), 32'(i) | (32'(gates[i]) << 8), ok);
    host.set(host.port_reg(port, "GCL_INTERVAL"), intervals[i], ok);
    ets_dpi_gcl_entry(port, 1, i, gates[i], intervals[i]);
  end
endtask

// COMMIT B while commit A waits is refused with PENDING, and A takes effect
// with its own values. Commit A of port 0 waits while port 1's commit, under
// back-to-back frames, holds the schedule controller
task automatic test_spec_commit_refused();
  bit ok;
  logic [31:0] value;
  logic [31:0] raw;
  logic [31:0] oper_cycle;
  ets_frame frames[$];
  ets_time_t zero = '0;
  ets_time_t change_a;
  ets_time_t change_b;
  ets_time_t change_other;
  ets_time_t base_b = '0;
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < 2; p++) begin
    ets_dpi_sched_history(p, 1);
    load_schedule(p, spec_first_gates, spec_first_intervals, 1, 1_000_000, zero, zero, ok, 0);
    review_port_frames("line_rate_64.frames", 0, p, 2700, frames);
  end
  wait_switched(8'h03);
  $display("[%0t] 2700 back-to-back 64-byte frames on each of ports 0 and 1", $time);
  review_queue(frames);
  repeat (2000) @(posedge core_clk);

  // Stage port 1's commit and all of A before either COMMIT
  spec_write_list(1, review_third_gates, review_third_intervals, ok);
  spec_write_list(0, spec_a_gates, spec_a_intervals, ok);
  change_ahead(COMMIT_AHEAD_NS + 10_000, change_a, ok);
  change_other = change_a;
  host.set(host.port_reg(0, "SCHED_BASE_FRAC"), 0, ok);
  host.set(host.port_reg(0, "SCHED_BASE_NS"), 0, ok);
  host.set(host.port_reg(0, "SCHED_BASE_SEC_LO"), 0, ok);
  host.set(host.port_reg(0, "SCHED_BASE_SEC_HI"), 0, ok);
  host.set(host.port_reg(0, "SCHED_NUMERATOR"), 1000, ok);
  host.set(host.port_reg(0, "SCHED_DENOMINATOR"), 1_000_000_000, ok);
  host.set(host.port_reg(0, "SCHED_CHANGE_FRAC"), 32'(change_a.frac), ok);
  host.set(host.port_reg(0, "SCHED_CHANGE_NS"), 32'(change_a.ns), ok);
  host.set(host.port_reg(0, "SCHED_CHANGE_SEC_LO"), change_a.sec[31:0], ok);
  host.set(host.port_reg(0, "SCHED_CHANGE_SEC_HI"), 32'(change_a.sec[47:32]), ok);
  host.set(host.port_reg(0, "SCHED_LENGTH"), spec_a_gates.size(), ok);

  // Port 1 first, then A, which waits for the controller
  $display("[%0t] COMMIT on port 1, then COMMIT A on port 0", $time);
  spec_admin_commit(1, 1000, review_third_gates.size(), zero, change_other, ok);
  spec_expect_lead(change_a, 16_000);
  host.set(host.port_reg(0, "SCHED_CMD"), 32'h1, ok);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
  expect_true(ok && value[4], $sformatf("commit A is busy after its COMMIT, SCHED_STATUS %03h", value));
  host.write_reg("IRQ_STATUS", 32'(1 << IRQ_SCHED), ok);

  // Commit B with every admin value changed but the list, cycle time first
  change_ahead(COMMIT_AHEAD_NS + 30_000, change_b, ok);
  base_b.ns = 300;
  $display("[%0t] COMMIT B while A waits: 700 ns cycle, length 1, base 300 ns", $time);
  host.set(host.port_reg(0, "SCHED_NUMERATOR"), 700, ok);
  host.set(host.port_reg(0, "SCHED_LENGTH"), 1, ok);
  spec_admin_commit(0, 700, 1, base_b, change_b, ok);
  host.read_reg("IRQ_RAW", raw, ok);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
  expect_true(ok && value[4] && value[3:0] == ST_PENDING && raw[IRQ_SCHED], $sformatf(
              "COMMIT B refused while A is busy: busy %0b status %0d (PENDING is %0d), SCHED event %0b",
              value[4],
              value[3:0],
              ST_PENDING,
              raw[IRQ_SCHED]
              ));

  // Both commits finish, A with its own values
  spec_wait_done(1, value, ok);
  expect_true(ok && value[3:0] == ST_OK, $sformatf("port 1 commit: status %0d", value[3:0]));
  spec_model_commit(1, review_third_gates, 1000, change_other);
  spec_wait_done(0, value, ok);
  expect_true(ok && value[3:0] == ST_OK, $sformatf("commit A reports its own status: %0d, busy %0b", value[3:0],
                                                   value[4]));
  spec_model_commit(0, spec_a_gates, 1000, change_a);
  review_wait_switch(0, ok);
  review_wait_switch(1, ok);
  host.read_reg(host.port_reg(0, "SCHED_OPER_CYCLE"), oper_cycle, ok);
  expect_true(ok && oper_cycle[29:0] == 1000, $sformatf("oper cycle after the switch %0d ns, A's 1000",
                                                        oper_cycle[29:0]));
  wait_sent(2_000_000, ok);
  settle("frames after a refused COMMIT checked against commit A's schedule");
  expect_true(board.frames_lost == 0, $sformatf("%0d frames dropped around the commits", board.frames_lost));
endtask

// A GCL_INTERVAL write while the commit is busy is refused and reported, and A's list takes effect
task automatic test_spec_gcl_busy();
  bit ok;
  bit write_ok;
  logic [31:0] value;
  logic [31:0] entry;
  ets_time_t zero = '0;
  ets_time_t change_a;
  spec_busy_setup(ok);
  if (!ok) return;

  // Commit A: list A, 1,000 ns cycle
  change_ahead(COMMIT_AHEAD_NS, change_a, ok);
  foreach (spec_a_gates[i]) begin
    host.set(host.port_reg(0, "GCL_ENTRY"), 32'(i) | (32'(spec_a_gates[i]) << 8), ok);
    host.set(host.port_reg(0, "GCL_INTERVAL"), spec_a_intervals[i], ok);
    ets_dpi_gcl_entry(0, 1, i, spec_a_gates[i], spec_a_intervals[i]);
  end
  spec_expect_lead(change_a, COMMIT_ALLOWANCE_NS);
  spec_admin_commit(0, 1000, spec_a_gates.size(), zero, change_a, ok);

  // Write entry 0 with every gate open while A is busy
  $display("[%0t] GCL_ENTRY index 0 gates FF and GCL_INTERVAL 1000 while commit A is busy", $time);
  host.set(host.port_reg(0, "GCL_ENTRY"), 32'hFF << 8, ok);
  host.write_reg(host.port_reg(0, "GCL_INTERVAL"), 1000, write_ok);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
  host.read_reg(host.port_reg(0, "GCL_ENTRY"), entry, ok);
  expect_true(ok && value[4], $sformatf("commit A still busy after the list write, SCHED_STATUS %03h", value));
  expect_true(ok && write_ok && value[9], $sformatf(
              "GCL_INTERVAL write while busy: response %s, LIST_REFUSED %0b", write_ok ? "OKAY" : "not OKAY",
              value[9]));
  expect_true(ok && entry[7:0] == 0 && entry[15:8] == 8'hFF, $sformatf(
              "refused write leaves GCL_ENTRY as written: index %0d gates %02h, expected 0 and FF", entry[7:0],
              entry[15:8]));

  // A completes on its own list, and the refusal stays reported
  spec_wait_done(0, value, ok);
  expect_true(ok && value[3:0] == ST_OK && value[9], $sformatf(
              "commit A done: status %0d, LIST_REFUSED %0b held", value[3:0], value[9]));
  spec_model_commit(0, spec_a_gates, 1000, change_a);
  host.write_reg(host.port_reg(0, "SCHED_STATUS"), 32'h0000_0200, ok);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
  expect_true(ok && !value[9] && value[3:0] == ST_OK, $sformatf(
              "LIST_REFUSED cleared by writing one, SCHED_STATUS %03h", value));

  // The same word written again once the port is idle is taken
  host.write_reg(host.port_reg(0, "GCL_INTERVAL"), 1000, write_ok);
  host.read_reg(host.port_reg(0, "GCL_ENTRY"), entry, ok);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
  expect_true(ok && write_ok && entry[7:0] == 1 && !value[9], $sformatf(
              "GCL_INTERVAL taken when idle: index now %0d, LIST_REFUSED %0b", entry[7:0], value[9]));
  review_wait_switch(0, ok);
  wait_sent(2_000_000, ok);
  settle("frames after a refused list write checked against commit A's list");
  expect_true(board.frames_lost == 0, $sformatf("%0d frames dropped around the commits", board.frames_lost));
endtask

// Read TRIG_STATUS.FIRED against the trigger model, from a gate-closed fire to its clear
task automatic spec_expect_trigger(bit fired, string when);
  logic [31:0] status;
  bit ok;
  host.read_reg("TRIG_STATUS", status, ok);
  expect_true(ok && status[1] == fired && status[0] == ets_dpi_trig_armed(), $sformatf(
              "%s: TRIG_STATUS FIRED %0b ARMED %0b, expected %0b and %0d", when, status[1], status[0], fired,
              ets_dpi_trig_armed()));
endtask

task automatic test_spec_trig_fired();
  bit ok;
  trig_start(8'h01, 128, ok);
  if (!ok) return;
  load_closed_schedule(0, ok);
  if (!ok) return;
  trig_class0_closed = 1;
  trig_configure(1, 1, KIND_GATE_CLOSED, 2, 2, ok);
  spec_expect_trigger(0, "armed, nothing selected yet");

  // Open-gate frames, then one into the closed gate of class 0
  for (int i = 0; i < 3; i++) trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  spec_expect_trigger(0, "three frames of an open class");
  trig_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  spec_expect_trigger(1, "gate closed at the first bit fires");

  // The post window ends and the trigger re-arms, FIRED stays
  for (int i = 0; i < 4; i++) trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  spec_expect_trigger(1, "re-armed after the post window");
  repeat (20_000) @(posedge core_clk);
  spec_expect_trigger(1, "20,000 cycles later");

  // Writes without the FIRED bit leave it; a one clears it
  host.write_reg("TRIG_STATUS", 32'h1, ok);
  spec_expect_trigger(1, "after writing one to ARMED only");
  host.write_reg("TRIG_STATUS", 32'h2, ok);
  spec_expect_trigger(0, "after writing one to FIRED");

  // FORCE while armed sets it again, and the re-arm after its window leaves it
  trig_command("force");
  spec_expect_trigger(1, "FORCE while armed");
  for (int i = 0; i < 3; i++) trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  spec_expect_trigger(1, "re-armed after the forced window");

  // Without re-arm the trigger stops at the fire, and an ARM leaves FIRED set
  trig_configure(1, 0, KIND_GATE_CLOSED, 2, 0, ok);
  host.write_reg("TRIG_STATUS", 32'h2, ok);
  spec_expect_trigger(0, "cleared before the third fire");
  trig_send(trig_frame(TRIG_PATTERN_SHORT, 0));
  spec_expect_trigger(1, "gate-closed fire that stops the trigger");
  trig_command("arm");
  spec_expect_trigger(1, "ARM of the stopped trigger");
  host.write_reg("TRIG_STATUS", 32'h2, ok);
  spec_expect_trigger(0, "cleared while armed");
  trig_configure(0, 0, 0, 0, 0, ok);
  trig_send(trig_frame(TRIG_PATTERN_TAGGED, 0));
  trig_collect();
  trig_check("TRIG_STATUS.FIRED held from each fire until cleared");
endtask

// Run the test called name if this group has it
task automatic run_tests_spec(string name, inout bit found);
  found = 1'b1;
  case (name)
    "spec_violation_drops": test_spec_violation_drops();
    "spec_violation_drops_full": test_spec_violation_drops_full();
    "spec_restart_running": test_spec_restart_running();
    "spec_commit_refused": test_spec_commit_refused();
    "spec_gcl_busy": test_spec_gcl_busy();
    "spec_trig_fired": test_spec_trig_fired();
    default: found = 1'b0;
  endcase
endtask
