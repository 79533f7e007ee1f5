// Port defect tests

localparam longint DEFECTS_STALE_LIMIT_PS = 100_000;
localparam int DEFECTS_EDGE_CLEARANCE_PS = 800;
localparam int DEFECTS_REDUCED_ID_LOW = 44;
localparam int DEFECTS_REDUCED_ID_HIGH = 300;
localparam int DEFECTS_STREAM_COUNTERS = 5;

// A record marked locked must carry a timestamp near the arrival time. The
// limit is far above the loop's error and far below any stop of a receive
// clock that these tests make, so only a stale slave counter trips it
class ets_defects_stamp_predictor extends ets_predictor;
  int checked;
  int unlocked;

  virtual function string capture(ets_frame frame, ets_capture_hdr_t header, inout int unsigned kinds);
    longint error_ps;
    if (header.word0.unlocked) begin
      unlocked++;
      return "";
    end
    checked++;
    error_ps = ets_dpi_time_error_ps(header.sec, header.ns, header.frac, frame.arrival_sec, frame.arrival_ns,
                                     frame.arrival_frac);
    if (error_ps > DEFECTS_STALE_LIMIT_PS || error_ps < -DEFECTS_STALE_LIMIT_PS)
      return $sformatf("locked record stamped %0d ps from the arrival time", error_ps);
    return "";
  endfunction
endclass

// Last rising edge of each receive clock, and the core cycle of the last write response
longint defects_rx_rise_ps[NUM_PORTS];
logic [NUM_PORTS-1:0] defects_rx_before;
longint defects_bresp_cycle;

always @(rx_clk) begin
  for (int p = 0; p < NUM_PORTS; p++)
  if (rx_clk[p] === 1'b1 && defects_rx_before[p] !== 1'b1) defects_rx_rise_ps[p] = $time;
  defects_rx_before = rx_clk;
end

always @(posedge core_clk) if (axil.bvalid === 1'b1 && axil.bready === 1'b1) defects_bresp_cycle <= core_cycles;

// Untagged frame of class 0 with a good FCS
function automatic ets_frame defects_frame(int port, int length, int index);
  ets_frame frame = new();
  byte unsigned bytes[$];
  frame.port = port;
  frame.index = index;
  frame.idle_bytes = 12;
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h10, 8'h01, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h20, 8'(port), 8'h88, 8'hB5};
  while (bytes.size() < length - 4) bytes.push_back(8'(bytes.size() * 7));
  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Hand frames to the scoreboard and their tap
task automatic defects_send(ets_frame frames[$]);
  foreach (frames[i]) begin
    board.add(frames[i]);
    pcs[frames[i].port].to_send.put(frames[i]);
  end
endtask

// Back-to-back 64-byte frames on one port, numbered from a first index
task automatic defects_send_64(int port, int count, int first_index);
  ets_frame frames[$];
  review_port_frames("line_rate_64.frames", port, port, count, frames);
  foreach (frames[i]) frames[i].index = first_index + i;
  defects_send(frames);
endtask

// Wait until a port has sent everything queued
task automatic defects_wait_idle(int port, int timeout_cycles, output bit ok);
  longint start = core_cycles;
  ok = 0;
  while (core_cycles - start < timeout_cycles) begin
    if (pcs[port].idle()) begin
      ok = 1;
      return;
    end
    @(posedge core_clk);
  end
endtask

// Drain the rings with a bound of our own, then check that every frame is in a record or counted
task automatic defects_settle(string what, int timeout_cycles);
  drain_rings(timeout_cycles);
  board.finish();
  expect_true(board.outstanding() == 0 && board.mismatches == 0 && board.records_seen > 0, $sformatf(
              "%s: %0d records match the model, %0d frames unaccounted, %0d mismatches", what, board.records_seen,
              board.outstanding(), board.mismatches));
endtask

// Assert a receive reset for a number of rx cycles, at least
// DEFECTS_EDGE_CLEARANCE_PS from any rising edge, and release it mid-cycle
task automatic defects_pulse_rx_reset(int port, int rx_cycles);
  longint since = $time - defects_rx_rise_ps[port];
  longint period = 2 * RX_HALF_PERIOD_FS / 1000;
  if (since < DEFECTS_EDGE_CLEARANCE_PS) #(DEFECTS_EDGE_CLEARANCE_PS - since);
  else if (period - since < DEFECTS_EDGE_CLEARANCE_PS) #(period - since + DEFECTS_EDGE_CLEARANCE_PS);
  rx_rst_n[port] = 1'b0;
  repeat (rx_cycles) @(posedge rx_clk[port]);
  #(period / 2);
  rx_rst_n[port] = 1'b1;
endtask

// Write PORT_CTRL and PORT_CMD.APPLY, then wait a number of core cycles after the response
task automatic defects_apply_then_wait(int port, bit enable, int cycles, output bit ok);
  ok = 1;
  host.set(host.port_reg(port, "PORT_CTRL"), 32'(enable), ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  while (core_cycles < defects_bresp_cycle + cycles) @(posedge core_clk);
endtask

// Commit a list without waiting for its switch, with the change time a
// number of ns after master time, read just before the commit. The status
// that the commit must end with follows from that lead.
task automatic defects_commit(int port, logic [7:0] gates[$], int unsigned intervals[$], int unsigned cycle_ns,
                              int unsigned ahead_ns, output ets_time_t change, output logic [31:0] status,
                              output bit ok, output int expected);
  ets_key_t now;
  longint unsigned ns;
  int unsigned cycle;
  int polls = 0;
  ok = 1;

  // Write the list and its cycle
  foreach (gates[i]) begin
    host.set(host.port_reg(port, "GCL_ENTRY"), 32'(i) | (32'(gates[i]) << 8), ok);
    host.set(host.port_reg(port, "GCL_INTERVAL"), intervals[i], ok);
    ets_dpi_gcl_entry(port, 1, i, gates[i], intervals[i]);
  end
  host.set(host.port_reg(port, "SCHED_BASE_FRAC"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_NS"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_LO"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_HI"), 0, ok);
  host.set(host.port_reg(port, "SCHED_NUMERATOR"), cycle_ns, ok);
  host.set(host.port_reg(port, "SCHED_DENOMINATOR"), 1_000_000_000, ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), gates.size(), ok);

  // Place the change time and commit
  read_master_time(now, ok);
  ns = longint'(now.ts.ns) + ahead_ns;
  change = '0;
  change.sec = now.ts.sec + 48'(ns / 1_000_000_000);
  change.ns = 30'(ns % 1_000_000_000);
  expected = commit_expected(change, now);
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 0, ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_CMD"), 32'h1, ok);
  do begin
    repeat (20) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    polls++;
  end while (ok && status[4] && polls < 500);

  // Give the model only a commit the block took
  if (ok && !status[4] && status[3:0] == ST_OK && ets_dpi_cycle_status(cycle_ns, 1_000_000_000, cycle) == 0) begin
    void'(ets_dpi_gcl_commit(port, gates.size(), cycle, 0, 0, 0, change.sec, change.ns, 0));
    for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, 0);
  end
endtask

// Stop a port's receive clock and start it again with traffic around it
task automatic defects_clock_restart(int down_timeout);
  bit ok;
  ets_defects_stamp_predictor stamps = new();
  int queue_drops[NUM_PORTS] = '{default: DRAIN_UNCHECKED};
  string what = $sformatf("receive clock restart, PORT_DOWN_TIMEOUT %0d", down_timeout);
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;
  board.predictors.push_back(stamps);
  host.set(host.port_reg(0, "PORT_DOWN_TIMEOUT"), down_timeout, ok);
  host.set(host.port_reg(0, "PORT_CMD"), 32'h1, ok);

  // Send five frames on the locked port
  $display("[%0t] port 0 at 10 Gb/s, PORT_DOWN_TIMEOUT %0d: five frames", $time, down_timeout);
  defects_send_64(0, 5, 0);
  defects_wait_idle(0, 100_000, ok);
  expect_true(ok, "port 0 sent its first five frames");
  repeat (500) @(posedge core_clk);

  // Stop the clock low with the reset left high
  $display("[%0t] port 0 receive clock stopped", $time);
  rx_clock_stopped[0] = 1;
  if (down_timeout != 0) begin
    ports_wait_state(0, PORT_DOWN, 40_000, ok);
    expect_true(ok, "port 0 goes down after its timeout with the clock stopped");
    repeat (2000) @(posedge core_clk);
  end else begin
    repeat (6000) @(posedge core_clk);
    ports_wait_state(0, PORT_UP, 1_000, ok);
    expect_true(ok, "port 0 stays up with the clock stopped and no down timeout");
  end

  // Run the clock again and send as soon as the port reads up
  $display("[%0t] port 0 receive clock running again", $time);
  rx_clock_stopped[0] = 0;
  ports_wait_state(0, PORT_UP, 300_000, ok);
  expect_true(ok, "port 0 reads up again with its enable untouched");
  $display("[%0t] port 0 up: 30 back-to-back 64-byte frames", $time);
  defects_send_64(0, 30, 5);
  defects_wait_idle(0, 100_000, ok);
  expect_true(ok, "port 0 sent 30 frames after the restart");
  repeat (2000) @(posedge core_clk);

  // Every frame in a record or counted, in timestamp order
  defects_settle(what, 60_000);
  $display("[%0t] %s: %0d locked records within %0d ps of arrival, %0d unlocked", $time, what, stamps.checked,
           DEFECTS_STALE_LIMIT_PS, stamps.unlocked);
  identity_check(what, 8'h01, queue_drops);
endtask

task automatic test_defect_clock_restart();
  defects_clock_restart(4_000);
endtask

task automatic test_defect_clock_restart_up();
  defects_clock_restart(0);
endtask

// Receive reset of a port shortly after a write of its PORT_CTRL and
// PORT_CMD.APPLY, at every core cycle of the windows given as first and
// last pairs (+CFG_RESET_FIRST and +CFG_RESET_LAST replace them), for 1 and 2 rx cycles,
// and with the write started at DEFECTS_WRITE_PHASES phases of the receive
// clock. With enable set the port is down before the write, otherwise it
// is up and has just sent frames. The port is waited for up, not locked,
// to keep the run short
localparam int DEFECTS_WRITE_PHASES = 4;

task automatic defects_config_reset(bit enable, int windows[$]);
  bit ok;
  int queue_drops[NUM_PORTS] = '{default: DRAIN_UNCHECKED};
  int sent = 0;
  int rounds = 0;
  longint period = 2 * RX_HALF_PERIOD_FS / 1000;
  int phases = DEFECTS_WRITE_PHASES;
  string what = enable ? "receive reset after an enable" : "receive reset after a disable under traffic";
  int first_cycle;
  int last_cycle;
  int offsets[$];
  if ($value$plusargs("CFG_RESET_FIRST=%d", first_cycle) && $value$plusargs("CFG_RESET_LAST=%d", last_cycle))
    windows = '{first_cycle, last_cycle};
  void'($value$plusargs("CFG_RESET_PHASES=%d", phases));
  for (int w = 0; w + 1 < windows.size(); w += 2)
  for (int cycles = windows[w]; cycles <= windows[w+1]; cycles++) offsets.push_back(cycles);
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;

  foreach (offsets[i]) begin
    int cycles = offsets[i];
    for (int rx_cycles = 1; rx_cycles <= 2; rx_cycles++) begin
      for (int phase = 0; phase < phases; phase++) begin
        bit step_ok;

        // Frames on the up port, the last of them just off the wire at a disable
        defects_send_64(0, 4, sent);
        sent += 4;
        defects_wait_idle(0, 100_000, step_ok);
        if (enable) begin
          drain_rings(20_000);
          ports_enable(0, 0);
          ports_wait_state(0, PORT_DOWN, 40_000, step_ok);
          expect_true(step_ok, $sformatf("%s, round %0d: port 0 down before the enable", what, rounds));
        end

        // Write the command at a phase of the receive clock and reset the receive side in the window
        @(posedge rx_clk[0]);
        #(phase * period / phases);
        defects_apply_then_wait(0, enable, cycles, step_ok);
        $display("[%0t] %s, round %0d: rx reset %0d core cycles after the response, %0d rx cycles long", $time,
                 what, rounds, core_cycles - defects_bresp_cycle, rx_cycles);
        defects_pulse_rx_reset(0, rx_cycles);

        // Bring the port back
        if (!enable) begin
          ports_wait_state(0, PORT_DOWN, 40_000, step_ok);
          expect_true(step_ok, $sformatf("%s, round %0d: port 0 down after the disable", what, rounds));
          ports_enable(0, 1);
        end
        ports_wait_state(0, PORT_UP, 100_000, step_ok);
        expect_true(step_ok, $sformatf("%s, round %0d: port 0 up again", what, rounds));
        if (!step_ok) return;
        rounds++;
      end
    end
  end

  // Frames after the last round, then the identity over every round
  wait_locked(0, 300_000, ok);
  expect_true(ok, $sformatf("%s: port 0 locked after %0d rounds", what, rounds));
  defects_send_64(0, 8, sent);
  defects_wait_idle(0, 100_000, ok);
  repeat (2000) @(posedge core_clk);
  defects_settle(what, 100_000);
  identity_check(what, 8'h01, queue_drops);
endtask

// The send into a busy crossing after an enable was reported with the reset
// 15 to 19 cycles after the response. In this testbench it shows only with
// the reset 28 to 40 cycles after it, at some phases of the receive clock,
// so the sweep adds 28 to 35
task automatic test_defect_cfg_reset_enable();
  defects_config_reset(1'b1, '{15, 19, 28, 35});
endtask

task automatic test_defect_cfg_reset_disable();
  defects_config_reset(1'b0, '{22, 32});
endtask

// A 16,000-byte frame at 1 Gb/s (128 us) under a list that keeps every
// class open, with T_switch of a new list inside it. A frame taken before its
// commit shows would have to last longer than CHANGE_LEAD_NS to reach
// T_switch, which no frame within the jabber limit does, so the commit comes
// first and the frame starts 122 us before its change time.
task automatic defects_switch(string what, logic [7:0] gates[$], int unsigned intervals[$], int unsigned cycle_ns);
  bit ok;
  ets_frame frame;
  ets_frame frames[$];
  ets_time_t change;
  logic [31:0] status;
  longint limit_ps = (longint'(ALARM_LIMIT_CYCLES) * 2 * CORE_HALF_PERIOD_AS + 500_000) / 1_000_000;
  longint rise_before;
  int violations_before;
  int expected;
  jabber_limit = 16_383;
  bring_up(8'h01, 8'h01, 128, ok);
  if (!ok) return;
  load_open_schedule(0, 1000, ok);
  if (!ok) return;

  // Commit, then send the frame so that T_switch falls 6 us before its end
  rise_before = alarm_rise_ps[0];
  violations_before = board.violations_seen;
  defects_commit(0, gates, intervals, cycle_ns, COMMIT_AHEAD_NS, change, status, ok, expected);
  $display("[%0t] %s: committed, change time %0d.%09d, status %0d", $time, what, change.sec, change.ns,
           status[3:0]);
  expect_true(ok && !status[4] && expected == ST_OK && status[3:0] == ST_OK, $sformatf(
              "%s: commit status %0d, expected %0d", what, status[3:0], expected));
  wait_change_within(change, 122_000);
  frame = defects_frame(0, 16_000, 0);
  frames.push_back(frame);
  defects_send(frames);
  wait_change_within(change, 0);
  expect_true(frame.sfd_sent && !frame.done, $sformatf("%s: the frame is on the wire at the change time", what));

  // Alarm within the target-4 bound of the last byte
  while (!frame.done) @(posedge core_clk);
  repeat (ALARM_LIMIT_CYCLES + 20) @(posedge core_clk);
  if (alarm_rise_ps[0] == rise_before)
    fail($sformatf("%s: no alarm within %0d ps of the last byte", what, limit_ps));
  else
    expect_true(alarm_rise_ps[0] - frame.last_sim_ps <= limit_ps, $sformatf(
                "%s: alarm %0d ps after the last byte, bound %0d ps (64 core cycles)", what,
                alarm_rise_ps[0] - frame.last_sim_ps, limit_ps));

  // Guard verdict and its violation record, from the model
  defects_settle(what, 40_000);
  expect_true(board.violations_seen > violations_before, $sformatf(
              "%s: %0d violation records for the straddling frame", what, board.violations_seen - violations_before));
endtask

task automatic test_defect_switch_closed();
  logic [7:0] gates[$] = '{8'h00, 8'h00};
  int unsigned intervals[$] = '{500, 500};
  defects_switch("switch to a list closing every class", gates, intervals, 1000);
endtask

task automatic test_defect_switch_window();
  logic [7:0] gates[$] = '{8'hFF, 8'h00};
  int unsigned intervals[$] = '{300, 700};
  defects_switch("switch to a list open 300 ns from each boundary", gates, intervals, 1000);
endtask

// Send copies of a key's frame and count the records of port 0 that carry a stream id
task automatic defects_stream_frames(ets_frame key, int count, int id, string what);
  ets_frame frames[$];
  int carried = 0;
  longint unsigned first_seq = board.next_seq;
  bit ok;
  for (int i = 0; i < count; i++) begin
    ets_frame frame = key.copy();
    frame.index = i;
    frames.push_back(frame);
  end
  defects_send(frames);
  wait_sent(200_000, ok);
  defects_settle(what, 60_000);
  foreach (board.by_seq[seq])
  if (seq >= first_seq && board.by_seq[seq].word0.rec_type == REC_CAPTURE && board.by_seq[seq].stream_hit &&
      board.by_seq[seq].stream_id == 12'(id))
    carried++;
  expect_true(carried == count, $sformatf("%s: %0d of %0d records carry stream id %0d", what, carried, count, id));
endtask

// Check that no counter of a stream entry has moved
task automatic defects_stream_untouched(int id, string what);
  longint unsigned value;
  bit ok;
  stats_snapshot(what, ok);
  for (int c = 0; c < DEFECTS_STREAM_COUNTERS; c++) begin
    bit read_ok;
    stats_value(STATS_STREAM, id, c, value, read_ok);
    expect_true(read_ok && value == 0, $sformatf("%s: stream %0d counter %0d is %0d", what, id, c, value));
  end
endtask

// Stream ids above the reduced stream count
task automatic test_defect_reduced_ids();
  bit ok;
  ets_frame low_key;
  ets_frame high_key;
`ifndef ETS_REDUCED
  fail("defect_reduced_ids runs in the reduced build only");
  return;
`endif
  if (!stream_table_present()) return;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  stream_model_start();
  set_key_mode(0, 0, ok);
  load_open_schedule(0, 1000, ok);

  // Insert two keys whose ids agree in their low 8 bits
  low_key = case_frame("line_rate_64.frames", 0, 0);
  high_key = case_frame("line_rate_64.frames", 0, 1);
  $display("[%0t] reduced build: insert ids %0d and %0d", $time, DEFECTS_REDUCED_ID_LOW, DEFECTS_REDUCED_ID_HIGH);
  stream_change(STREAM_INSERT, 0, low_key, DEFECTS_REDUCED_ID_LOW, 0, 1000, ok);
  stream_change(STREAM_INSERT, 0, high_key, DEFECTS_REDUCED_ID_HIGH, 0, 1000, ok);
  stream_read_back(STREAM_READ_ID, 0, low_key, DEFECTS_REDUCED_ID_LOW, 0, 1000, ST_OK);
  stream_read_back(STREAM_READ_ID, 0, high_key, DEFECTS_REDUCED_ID_HIGH, 0, 1000, ST_OK);
  stream_read_back(STREAM_READ_KEY, 0, high_key, DEFECTS_REDUCED_ID_HIGH, 0, 1000, ST_OK);
  defects_stream_frames(high_key, 16, DEFECTS_REDUCED_ID_HIGH, "reduced build, ids 44 and 300 both inserted");
  defects_stream_untouched(DEFECTS_REDUCED_ID_LOW, "reduced build, frames of id 300 beside id 44");

  // Insert the id-300 key alone and send its frames again
  $display("[%0t] reduced build: id %0d alone in the table", $time, DEFECTS_REDUCED_ID_HIGH);
  stream_change(STREAM_DELETE, 0, low_key, 0, 0, 0, ok);
  stream_change(STREAM_DELETE, 0, high_key, 0, 0, 0, ok);
  stream_change(STREAM_INSERT, 0, high_key, DEFECTS_REDUCED_ID_HIGH, 0, 1000, ok);
  stream_read_back(STREAM_READ_ID, 0, high_key, DEFECTS_REDUCED_ID_HIGH, 0, 1000, ST_OK);
  defects_stream_frames(high_key, 16, DEFECTS_REDUCED_ID_HIGH, "reduced build, id 300 alone");
  defects_stream_untouched(DEFECTS_REDUCED_ID_LOW, "reduced build, frames of id 300 alone");
endtask

// Read PORT_EVENTS and compare it with a value
task automatic defects_expect_events(logic [31:0] expected, string when);
  logic [31:0] value;
  bit ok;
  host.read_reg("PORT_EVENTS", value, ok);
  expect_true(ok && value == expected, $sformatf(
              "PORT_EVENTS %08h %s, expected %08h", value, when, expected));
endtask

// PORT_EVENTS fields at their map positions in the reduced build
task automatic test_defect_reduced_events();
  bit ok;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] lock_both = 32'h0003_0000;
  logic [31:0] bits[$];
`ifndef ETS_REDUCED
  fail("defect_reduced_events runs in the reduced build only");
  return;
`endif
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  defects_expect_events(lock_both, "after both ports locked");

  // Refuse a commit on port 0 with a zero denominator
  host.set(host.port_reg(0, "SCHED_NUMERATOR"), 1, ok);
  host.set(host.port_reg(0, "SCHED_DENOMINATOR"), 0, ok);
  host.set(host.port_reg(0, "SCHED_LENGTH"), 1, ok);
  host.set(host.port_reg(0, "SCHED_CMD"), 32'h1, ok);
  repeat (200) @(posedge core_clk);
  host.read_reg(host.port_reg(0, "SCHED_STATUS"), status, ok);
  expect_true(ok && status[3:0] == ST_ZERO_DENOM, $sformatf("port 0 commit refused, status %0d", status[3:0]));
  defects_expect_events(lock_both | 32'h0000_0100, "after a refused commit on port 0");

  // Take port 1 down
  ports_enable(1, 0);
  ports_wait_state(1, PORT_DOWN, 40_000, ok);
  expect_true(ok, "port 1 goes down after its disable");
  repeat (200) @(posedge core_clk);
  defects_expect_events(lock_both | 32'h0000_0102, "after port 1 went down");

  // Clear each bit alone and check that only it goes
  bits = '{32'h0000_0002, 32'h0000_0100, 32'h0001_0000, 32'h0002_0000};
  value = lock_both | 32'h0000_0102;
  foreach (bits[i]) begin
    host.set("PORT_EVENTS", bits[i], ok);
    value &= ~bits[i];
    defects_expect_events(value, $sformatf("after writing %08h", bits[i]));
  end

  // Raise events in two fields again and write back the value read, which must clear them all
  for (int p = 0; p < 2; p++) begin
    host.set(host.port_reg(p, "SCHED_NUMERATOR"), 1, ok);
    host.set(host.port_reg(p, "SCHED_DENOMINATOR"), 0, ok);
    host.set(host.port_reg(p, "SCHED_LENGTH"), 1, ok);
    host.set(host.port_reg(p, "SCHED_CMD"), 32'h1, ok);
  end
  ports_enable(0, 0);
  ports_wait_state(0, PORT_DOWN, 40_000, ok);
  expect_true(ok, "port 0 goes down after its disable");
  repeat (200) @(posedge core_clk);
  host.read_reg("PORT_EVENTS", value, ok);
  expect_true(ok && (value & 32'hFF00_FFFF) == 32'h0000_0301, $sformatf(
              "PORT_EVENTS %08h after refused commits on ports 0 and 1 and port 0 down, expected %s", value,
              "00000301 beside any lock events"));
  host.set("PORT_EVENTS", value, ok);
  defects_expect_events(0, $sformatf("after writing back %08h", value));
endtask

// Run the test called name if this group has it
task automatic run_tests_defects(string name, inout bit found);
  found = 1'b1;
  case (name)
    "defect_clock_restart": test_defect_clock_restart();
    "defect_clock_restart_up": test_defect_clock_restart_up();
    "defect_cfg_reset_enable": test_defect_cfg_reset_enable();
    "defect_cfg_reset_disable": test_defect_cfg_reset_disable();
    "defect_switch_closed": test_defect_switch_closed();
    "defect_switch_window": test_defect_switch_window();
    "defect_reduced_ids": test_defect_reduced_ids();
    "defect_reduced_events": test_defect_reduced_events();
    default: found = 1'b0;
  endcase
endtask
