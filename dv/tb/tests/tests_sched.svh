// Schedule tests

// Commit port p's admin values and wait for the controller's answer
task automatic sched_commit(int port, int unsigned numerator, int unsigned denominator,
                            int length, ets_time_t change, output logic [31:0] status,
                            input bit wait_done = 1);
  bit ok;
  int polls = 0;
  host.set(host.port_reg(port, "GCL_ENTRY"), 32'hFF << 8, ok);
  host.set(host.port_reg(port, "GCL_INTERVAL"), 1000, ok);
  host.set(host.port_reg(port, "SCHED_NUMERATOR"), numerator, ok);
  host.set(host.port_reg(port, "SCHED_DENOMINATOR"), denominator, ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), length, ok);
  host.set(host.port_reg(port, "SCHED_CMD"), 1, ok);
  if (!wait_done) return;
  do begin
    repeat (50) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    polls++;
  end while (ok && status[4] && polls < 400);
  if (!ok || status[4]) fail($sformatf("port %0d commit still busy after %0d polls", port, polls));
endtask

// Change time a margin ahead of the model's master time
function automatic ets_time_t sched_change_in(longint margin_ns);
  ets_time_t margin = '0;
  margin.sec = 48'(margin_ns / 1_000_000_000);
  margin.ns  = 30'(margin_ns % 1_000_000_000);
  return time_plus(time_model_now(), margin);
endfunction

// Every status code of the schedule controller, on every port but port 0
task automatic test_sched_codes();
  bit ok;
  logic [31:0] status;
  logic [31:0] value;
  ets_time_t past = '0;
  int unsigned cycle;
  int unsigned oper_cycle[NUM_PORTS];
  ets_dpi_master_reset();
  host.set("IRQ_ENABLE", 32'(1 << IRQ_SCHED), ok);
  past.ns = 30'd1;
  repeat (2000) @(posedge core_clk);

  for (int port = 1; port < NUM_PORTS; port++) begin
    int unsigned numerator = port;
    int unsigned denominator = 1_000_000;
    int expected;
    $display("[%0t] port %0d: every commit status code", $time, port);

    // Refuse before any schedule: the first failing check in order wins
    sched_commit(port, 1, 0, 0, past, status);
    expect_true(status[3:0] == ST_ZERO_DENOM, $sformatf(
                "port %0d: zero denominator, length 0, change past: status %0d", port, status[3:0]));
    sched_commit(port, 1, 3_000 + port, 1, sched_change_in(20_000), status);
    expected = ets_dpi_cycle_status(1, 3_000 + port, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_NOT_WHOLE_NS, $sformatf(
                "port %0d: 1/%0d s: status %0d, model %0d", port, 3_000 + port, status[3:0],
                expected));
    sched_commit(port, 0, 1, 300, past, status);
    expected = ets_dpi_cycle_status(0, 1, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_CYCLE_RANGE, $sformatf(
                "port %0d: zero cycle and length 300: status %0d, model %0d", port, status[3:0],
                expected));
    sched_commit(port, 2, 1, 1, sched_change_in(20_000), status);
    expected = ets_dpi_cycle_status(2, 1, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_CYCLE_RANGE, $sformatf(
                "port %0d: 2 s cycle: status %0d, model %0d", port, status[3:0], expected));
    sched_commit(port, numerator, denominator, 257, past, status);
    expect_true(status[3:0] == ST_LENGTH_RANGE, $sformatf(
                "port %0d: length 257 with the change past: status %0d", port, status[3:0]));
    sched_commit(port, numerator, denominator, 1, past, status);
    expect_true(status[3:0] == ST_CHANGE_PAST, $sformatf(
                "port %0d: change time in the past: status %0d", port, status[3:0]));
    expect_true(!status[7], $sformatf("port %0d: no oper schedule after refusals", port));

    // Accept one, and refuse a pulse while it runs and a commit while it is pending
    sched_commit(port, numerator, denominator, 1, sched_change_in(COMMIT_AHEAD_NS), status, 0);
    host.set(host.port_reg(port, "SCHED_CMD"), 1, ok);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), value, ok);
    expect_true(ok && value[3:0] == ST_PENDING && value[4], $sformatf(
                "port %0d: commit pulse while busy: status %0d, busy %0b", port, value[3:0],
                value[4]));
    do begin
      repeat (50) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    end while (ok && status[4]);
    expected = ets_dpi_cycle_status(numerator, denominator, cycle);
    oper_cycle[port] = cycle;
    expect_true(status[3:0] == ST_OK && expected == 0 && status[5], $sformatf(
                "port %0d: running commit reports its own status %0d, pending %0b", port,
                status[3:0], status[5]));
    sched_commit(port, 0, 0, 0, past, status);
    expect_true(status[3:0] == ST_PENDING && status[5], $sformatf(
                "port %0d: commit while a change is pending (and every other check failing): status %0d",
                port, status[3:0]));

    // Wait for the switch, then read the oper cycle
    wait_not_pending(port, 0);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    host.read_reg(host.port_reg(port, "SCHED_OPER_CYCLE"), value, ok);
    expect_true(ok && status[6] && status[7] && value[29:0] == oper_cycle[port], $sformatf(
                "port %0d: switched, oper valid, oper cycle %0d ns, model %0d", port, value[29:0],
                oper_cycle[port]));
    host.read_reg("PORT_EVENTS", value, ok);
    expect_true(ok && value[8+port], $sformatf("port %0d: schedule event in PORT_EVENTS %08h",
                                               port, value));
    host.write_reg("PORT_EVENTS", 32'(1 << (8 + port)), ok);
  end

  // Refuse a change time 5 us ahead at the pulse, then step the master
  // time past a far one while its commit runs
  begin
    ets_time_t offset = '0;
    ets_time_t change;
    ets_key_t now;
    logic [3:0] step_status;
    int expected;
    $display("[%0t] port 3: change time 5 us ahead", $time);
    read_master_time(now, ok);
    change = time_after(now.ts, 5_000);
    expected = commit_expected(change, now);
    sched_commit(3, 1, 2_000, 1, change, status);
    expect_true(expected == ST_CHANGE_NEAR && status[3:0] == ST_CHANGE_NEAR && !status[5], $sformatf(
                "port 3: change time 5 us ahead: status %0d, expected %0d, pending %0b", status[3:0],
                expected, status[5]));

    offset.ns = 30'd200_000;
    $display("[%0t] port 3: step of 200 us past the change time while the commit runs", $time);
    read_master_time(now, ok);
    change = time_after(now.ts, COMMIT_AHEAD_NS);
    sched_commit(3, 1, 2_000, 1, change, status, 0);
    repeat (500) @(posedge core_clk);
    time_step(1'b0, offset, step_status, ok);
    expect_true(ok && step_status == ST_OK, $sformatf("step, status %0d", step_status));
    do begin
      repeat (50) @(posedge core_clk);
      host.read_reg(host.port_reg(3, "SCHED_STATUS"), status, ok);
    end while (ok && status[4]);
    expect_true(status[3:0] == ST_CHANGE_NEAR && !status[5], $sformatf(
                "port 3: commit whose change time a step passed while busy: status %0d, pending %0b",
                status[3:0], status[5]));
    host.read_reg(host.port_reg(3, "SCHED_OPER_CYCLE"), value, ok);
    expect_true(ok && value[29:0] == oper_cycle[3], $sformatf(
                "port 3: oper cycle still %0d ns after the refusals", value[29:0]));
  end
  host.read_reg("IRQ_RAW", value, ok);
  expect_true(ok && value[IRQ_SCHED] && irq === 1'b1, $sformatf(
              "schedule interrupt raised (raw %03h)", value));
endtask

// A change on port 2 while the other seven ports carry traffic
task automatic test_sched_change_traffic();
  bit ok;
  logic [7:0] gates[$] = '{8'h0F, 8'hF0, 8'hFF, 8'h00};
  int unsigned intervals[$] = '{3_000, 2_500, 4_000, 500};
  logic [7:0] new_gates[$] = '{8'hAA, 8'h55, 8'hFF};
  int unsigned new_intervals[$] = '{1_700, 2_900, 2_400};
  ets_time_t zero = '0;
  ets_time_t change;
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h30, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) begin
    load_schedule(p, gates, intervals, 1, 100_000, zero, zero, ok, 0);
    for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(p, pcs[p].byte_time, c, 40 * c);
    host.set(host.port_reg(p, "PORT_GUARD_01"), 32'd0 | (32'd40 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_23"), 32'd80 | (32'd120 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_45"), 32'd160 | (32'd200 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_67"), 32'd240 | (32'd280 << 16), ok);
    host.set(host.port_reg(p, "PORT_CMD"), 32'h1, ok);
  end
  wait_switched(8'hFF);

  // Commit port 2's change, and start traffic on every port so that the change
  // comes 30 us into it, with traffic on port 2 as well
  change_ahead(COMMIT_AHEAD_NS, change, ok);
  change.ns = change.ns + 30'd1_234;
  load_schedule(2, new_gates, new_intervals, 1, 100_000, zero, change, ok, 0);
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(2, pcs[2].byte_time, c, 40 * c);
  wait_change_within(change, 37_500);
  $display("[%0t] port 2: schedule change under traffic on the other seven ports", $time);
  for (int r = 0; r < 3; r++) send_case("all_ports.frames", 8'hFF);
  repeat (4000) @(posedge core_clk);
  send_case("all_ports.frames", 8'h04);
  send_case("all_ports.frames", 8'h04);
  wait_sent(4_000_000, ok);
  wait_not_pending(2, 10_000);
  settle("schedule change on port 2 beside seven ports of traffic");
endtask

// Seventeen steps while changes are pending, so the epoch wraps past the pending switch times
task automatic test_sched_17_steps();
  bit ok;
  logic [7:0] gates[$] = '{8'h0F, 8'hF0, 8'hFF, 8'h00};
  int unsigned intervals[$] = '{3_000, 2_500, 4_000, 500};
  logic [7:0] new_gates[$] = '{8'hAA, 8'h55, 8'hFF};
  int unsigned new_intervals[$] = '{1_700, 2_900, 2_400};
  ets_time_t zero = '0;
  ets_time_t late_change;
  ets_time_t early_change;
  ets_time_t offset = '0;
  int steps = 0;
  int refusals = 0;
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) load_schedule(p, gates, intervals, 1, 100_000, zero, zero, ok, 0);
  wait_switched(8'hFF);

  // Commit a change on port 2 far beyond the steps and one on port 5 that they pass
  late_change = sched_change_in(400_000);
  load_schedule(2, new_gates, new_intervals, 1, 100_000, zero, late_change, ok, 0);
  early_change = sched_change_in(COMMIT_AHEAD_NS + 5_000);
  load_schedule(5, new_gates, new_intervals, 1, 100_000, zero, early_change, ok, 0);
  for (int r = 0; r < 4; r++) send_case("all_ports.frames", 8'hFF);

  // Step forward 17 times by 10 us, taking a refusal as a reason to wait. The
  // steps are long enough to pass port 5's change time, which lies more than
  // CHANGE_LEAD_NS ahead
  offset.ns = 30'd10_000;
  $display("[%0t] 17 steps of 10 us with changes pending on ports 2 and 5", $time);
  while (steps < 17 && refusals < 400) begin
    logic [3:0] status;
    time_step(1'b0, offset, status, ok);
    if (ok && status == ST_OK) begin
      steps++;
      $display("[%0t] step %0d accepted after %0d refusals", $time, steps, refusals);
    end else begin
      refusals++;
    end
    repeat (1000) @(posedge core_clk);
  end
  expect_true(steps == 17, $sformatf("%0d steps accepted, %0d refused as busy", steps, refusals));
  begin
    ets_key_t now;
    read_master_time(now, ok);
    expect_true(ok && now.epoch == 4'd1, $sformatf("master epoch %0d after 17 steps", now.epoch));
  end

  // Both ports switch once the master reaches their switch times
  wait_not_pending(5, 10_000);
  for (int r = 0; r < 2; r++) send_case("all_ports.frames", 8'hFF);
  wait_sent(4_000_000, ok);
  wait_not_pending(2, 400_000);
  send_case("all_ports.frames", 8'hFF);
  wait_sent(4_000_000, ok);
  settle("verdicts across 17 steps with pending changes, against the model");
endtask

// Last-bit results

import "DPI-C" function int ets_dpi_margins(
  input int port,
  input longint unsigned sec,
  input int unsigned ns,
  input int unsigned frac,
  input int length,
  input int tclass,
  output longint guard_over,
  output longint last_to_close,
  output longint last_from_open
);

localparam longint LAST_NOT_PLACED = 64'sd1 << 62;
localparam int LAST_BYTE_UNITS = 205;

// Frame whose FCS is spoiled, so that every frame has a violation record and its details
function automatic ets_frame last_frame(int port, int length, int pcp, int start_lane, int idle_bytes);
  ets_frame frame = new();
  byte unsigned bytes[$];
  frame.port = port;
  frame.start_lane = start_lane;
  frame.idle_bytes = idle_bytes;
  frame.error = ERR_BAD_CRC;

  // Take addresses, an optional tag and a local EtherType
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h01, 8'(port)};
  if (pcp >= 0) begin
    bytes.push_back(8'h81);
    bytes.push_back(8'h00);
    bytes.push_back(8'(pcp << 5));
    bytes.push_back(8'h07);
  end
  bytes.push_back(8'h88);
  bytes.push_back(8'hB5);

  // Fill and append the FCS
  while (bytes.size() < length - 4) bytes.push_back(8'(bytes.size()));
  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Queue frames back to back, each starting in the lane where the previous one leaves off
task automatic last_burst(int port, int count, int length, int pcp, int idle_bytes);
  int lane = 0;
  for (int i = 0; i < count; i++) begin
    ets_frame frame = last_frame(port, length, pcp, lane, idle_bytes);
    frame.index = i;
    board.add(frame);
    pcs[port].to_send.put(frame);
    lane = (lane + 8 + length + 1 + idle_bytes) % 8;
  end
endtask

// Guard bands of a port, in the registers and the model
task automatic last_guards(int port, int unsigned guard_ns[NUM_CLASSES], output bit ok);
  ok = 1;
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, guard_ns[c]);
  host.set(host.port_reg(port, "PORT_GUARD_01"), guard_ns[0] | (guard_ns[1] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_23"), guard_ns[2] | (guard_ns[3] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_45"), guard_ns[4] | (guard_ns[5] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_67"), guard_ns[6] | (guard_ns[7] << 16), ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
endtask

// Counts of a port's captured frames by where the model places them
typedef struct {
  int frames;
  int last_kind[4];
  int end_before_close;
  int end_on_close;
  int end_after_close;
  int guard_clear;
  int guard_on_close;
  int guard_miss;
  int next_cycle;
  int cycles_spanned;
  int saturated;
} last_counts_t;

function automatic last_counts_t last_count(int port);
  last_counts_t counts = '{default: 0};
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    int last_kind;
    int last_entry;
    int unsigned last_close;
    longint unsigned last_quotient;
    longint unsigned last_remainder;
    int unsigned kinds;
    int unscheduled;
    longint unsigned quotient;
    longint unsigned remainder;
    int entry;
    int window_kind;
    int unsigned window_open;
    int unsigned window_close;
    longint guard_over;
    longint last_to_close;
    longint last_from_open;
    if (header.word0.port != 3'(port)) continue;
    counts.frames++;
    void'(ets_dpi_check(port, header.sec, header.ns, header.frac, header.length, header.tclass, kinds,
                        unscheduled, quotient, remainder, entry, window_kind, window_open, window_close));
    void'(ets_dpi_check_last(port, header.sec, header.ns, header.frac, header.length, header.tclass,
                             last_kind, last_entry, last_close, last_quotient, last_remainder));
    void'(ets_dpi_margins(port, header.sec, header.ns, header.frac, header.length, header.tclass,
                          guard_over, last_to_close, last_from_open));
    counts.last_kind[last_kind&3]++;
    if (last_close == 32'h3F_FFFF) counts.saturated++;
    if (!unscheduled && last_quotient == quotient + 1) counts.next_cycle++;
    if (!unscheduled && last_quotient > quotient + 1) counts.cycles_spanned++;
    if (last_to_close != LAST_NOT_PLACED && last_to_close > 0 && last_to_close <= LAST_BYTE_UNITS)
      counts.end_before_close++;
    if (last_from_open == 0) counts.end_on_close++;
    if (last_from_open != LAST_NOT_PLACED && last_from_open > 0 && last_from_open <= LAST_BYTE_UNITS)
      counts.end_after_close++;
    if (guard_over != LAST_NOT_PLACED && guard_over < 0 && guard_over >= -LAST_BYTE_UNITS) counts.guard_clear++;
    if (guard_over == 0) counts.guard_on_close++;
    if (guard_over != LAST_NOT_PLACED && guard_over > 0 && guard_over <= LAST_BYTE_UNITS) counts.guard_miss++;
  end
  $display("[%0t] port %0d: %0d frames, last window open %0d closed %0d always %0d none %0d", $time, port,
           counts.frames, counts.last_kind[0], counts.last_kind[1], counts.last_kind[2], counts.last_kind[3]);
  $display("[%0t] port %0d: last bit within a byte time before %0d, on %0d, after %0d a close", $time, port,
           counts.end_before_close, counts.end_on_close, counts.end_after_close);
  $display("[%0t] port %0d: guard end within a byte time before %0d, on %0d, past %0d a close", $time, port,
           counts.guard_clear, counts.guard_on_close, counts.guard_miss);
  $display("[%0t] port %0d: last bit in the next cycle %0d, further %0d, last close saturated %0d", $time, port,
           counts.next_cycle, counts.cycles_spanned, counts.saturated);
  return counts;
endfunction

// Violation details compared by the scoreboard, with every frame's record expected
function automatic void last_expect_details(int expected, string what);
  expect_true(board.details_compared >= expected, $sformatf(
              "%s: %0d violation details compared, %0d frames sent", what, board.details_compared, expected));
endfunction

// Sweep frame ends across the closes of a 100 ns cycle in steps of one byte time
task automatic test_sched_last_close();
  bit ok;
  // Take class 0 open for 80 ns and closed for 20 ns; class 1 the other way round
  logic [7:0] gates[$] = '{8'h01, 8'h02};
  int unsigned intervals[$] = '{80, 20};
  int unsigned no_guard[NUM_CLASSES] = '{default: 0};
  int unsigned guard[NUM_CLASSES] = '{default: 10};
  ets_time_t zero = '0;
  last_counts_t counts;
  bring_up(8'h18, 8'h00, 64, ok);
  if (!ok) return;
  load_schedule(3, gates, intervals, 1, 10_000_000, zero, zero, ok);
  load_schedule(4, gates, intervals, 1, 10_000_000, zero, zero, ok);
  last_guards(3, no_guard, ok);
  last_guards(4, guard, ok);

  // Repeat every 126 bytes (100.8 ns), so each frame lands one byte time later in the cycle
  $display("[%0t] ports 3 and 4: 130 frames of 64 bytes, each one byte time later in a 100 ns cycle", $time);
  last_burst(3, 130, 64, -1, 53);
  last_burst(4, 130, 64, -1, 53);
  wait_sent(400_000, ok);
  settle("frame ends swept across 100 ns cycles, last-bit details against the model");
  last_expect_details(260, "ports 3 and 4");

  // Check that the sweep met each case
  counts = last_count(3);
  expect_true(counts.end_before_close > 0 && counts.end_after_close > 0 && counts.next_cycle > 0, $sformatf(
              "port 3: last bit one byte time or less before (%0d) and after (%0d) a close, and in the next cycle (%0d)",
              counts.end_before_close, counts.end_after_close, counts.next_cycle));
  if (counts.end_on_close == 0)
    $display("[%0t] port 3: no last bit fell exactly on a close; the sweep steps by whole byte times", $time);
  counts = last_count(4);
  expect_true(counts.guard_clear > 0 && counts.guard_miss > 0, $sformatf(
              "port 4: guard end one byte time or less before (%0d) and past (%0d) a close",
              counts.guard_clear, counts.guard_miss));
endtask

// Long frames over a 300 ns cycle, so that one frame spans several cycles
task automatic test_sched_last_short_cycle();
  bit ok;
  logic [7:0] gates[$] = '{8'h01, 8'h03, 8'h02, 8'h00, 8'h04};
  int unsigned intervals[$] = '{100, 50, 70, 30, 50};
  int unsigned guard[NUM_CLASSES] = '{default: 20};
  ets_time_t zero = '0;
  last_counts_t counts;
  bring_up(8'h24, 8'h20, 64, ok);
  if (!ok) return;
  load_schedule(2, gates, intervals, 3, 10_000_000, zero, zero, ok);
  load_schedule(5, gates, intervals, 3, 10_000_000, zero, zero, ok);
  last_guards(2, guard, ok);
  last_guards(5, guard, ok);

  // Send classes 0 to 2 with lengths up to a jumbo frame at 10 Gb/s and 1 Gb/s
  $display("[%0t] port 2 at 10 Gb/s and port 5 at 1 Gb/s: long frames over a 300 ns cycle", $time);
  foreach (intervals[i]) begin
    for (int pcp = 0; pcp < 3; pcp++) begin
      last_burst(2, 1, 300 + 397 * i + 113 * pcp, pcp, 12 + 5 * i);
      last_burst(2, 1, 1518, pcp, 19 + pcp);
    end
  end
  last_burst(2, 2, 9000, 1, 12);
  for (int pcp = 0; pcp < 3; pcp++) last_burst(5, 2, 700 + 411 * pcp, pcp, 12 + pcp);
  wait_sent(2_000_000, ok);
  settle("long frames over a 300 ns cycle, last-bit details against the model");
  last_expect_details(38, "ports 2 and 5");
  counts = last_count(2);
  expect_true(counts.cycles_spanned > 0 && counts.last_kind[0] > 0 && counts.last_kind[1] > 0, $sformatf(
              "port 2: frames spanning several cycles (%0d), last bit in open (%0d) and closed (%0d) runs",
              counts.cycles_spanned, counts.last_kind[0], counts.last_kind[1]));
  counts = last_count(5);
  expect_true(counts.cycles_spanned == counts.frames, $sformatf(
              "port 5: every 1 Gb/s frame spans several cycles (%0d of %0d)", counts.cycles_spanned, counts.frames));
endtask

// Always-open and always-closed classes, an unscheduled port, and one whose base is ahead
task automatic test_sched_last_open_none();
  bit ok;
  logic [7:0] gates[$] = '{8'h05, 8'h03};
  int unsigned intervals[$] = '{400, 600};
  int unsigned guard[NUM_CLASSES] = '{default: 50};
  ets_time_t zero = '0;
  ets_time_t later;
  last_counts_t counts;
  bring_up(8'h07, 8'h00, 64, ok);
  if (!ok) return;
  load_schedule(0, gates, intervals, 1, 1_000_000, zero, zero, ok);
  last_guards(0, guard, ok);

  // Put port 2's base time far ahead of its traffic
  change_ahead(20_000, later, ok);
  later.sec = later.sec + 48'd10;
  load_schedule(2, gates, intervals, 1, 1_000_000, later, zero, ok);
  last_guards(2, guard, ok);

  // Send class 0 (always open), 2 (open then closed) and 3 (always closed) on port 0, and
  // the same on port 1, which has no schedule, and port 2, before its base
  $display("[%0t] port 0: always-open and always-closed classes; ports 1 and 2 unscheduled", $time);
  for (int p = 0; p < 3; p++) begin
    for (int r = 0; r < 4; r++) begin
      last_burst(p, 1, 64 + 300 * r, 0, 12 + r);
      last_burst(p, 1, 90 + 211 * r, -1, 12);
      last_burst(p, 1, 128 + 301 * r, 2, 12);
      last_burst(p, 1, 1000 + 77 * r, 3, 12);
    end
  end
  wait_sent(1_000_000, ok);
  settle("always-open, closed and unscheduled frames, last-bit details against the model");
  last_expect_details(48, "ports 0 to 2");
  counts = last_count(0);
  expect_true(counts.last_kind[2] > 0 && counts.last_kind[1] > 0 && counts.last_kind[3] == 0, $sformatf(
              "port 0: last bit always open %0d, closed %0d, none %0d", counts.last_kind[2], counts.last_kind[1],
              counts.last_kind[3]));
  counts = last_count(1);
  expect_true(counts.last_kind[3] == counts.frames && counts.frames == 16, $sformatf(
              "port 1: every frame without a schedule has last window none (%0d of %0d)", counts.last_kind[3],
              counts.frames));
  counts = last_count(2);
  expect_true(counts.last_kind[3] == counts.frames && counts.frames == 16, $sformatf(
              "port 2: every frame before the base time has last window none (%0d of %0d)", counts.last_kind[3],
              counts.frames));
endtask

// A 10 ms cycle whose runs outlast the 22-bit last close, and a list with an entry that
// covers no time between two entries of the same gate bit
task automatic test_sched_last_saturate_zero();
  bit ok;
  logic [7:0] long_gates[$] = '{8'h05, 8'h02};
  int unsigned long_intervals[$] = '{9_000_000, 1_000_000};
  logic [7:0] zero_gates[$] = '{8'h01, 8'h02, 8'h03, 8'h00, 8'h01};
  int unsigned zero_intervals[$] = '{100, 0, 50, 70, 80};
  int unsigned guard[NUM_CLASSES] = '{default: 0};
  ets_time_t zero = '0;
  last_counts_t counts;
  bring_up(8'h48, 8'h00, 64, ok);
  if (!ok) return;
  load_schedule(3, long_gates, long_intervals, 1, 100, zero, zero, ok);
  load_schedule(6, zero_gates, zero_intervals, 3, 10_000_000, zero, zero, ok);
  last_guards(3, guard, ok);
  last_guards(6, guard, ok);

  // Send classes 0 (open 9 ms), 1 (closed 9 ms) and 3 (always closed) on port 3, and
  // classes 0 and 1 with ends sweeping the zero-interval entry on port 6
  $display("[%0t] port 3: runs of up to 10 ms; port 6: an entry with a zero interval", $time);
  for (int r = 0; r < 3; r++) begin
    last_burst(3, 1, 64 + 500 * r, -1, 12);
    last_burst(3, 1, 64 + 500 * r, 1, 12);
    last_burst(3, 1, 64 + 500 * r, 3, 12);
  end
  last_burst(6, 60, 64, -1, 53);
  last_burst(6, 60, 64, 1, 53);
  wait_sent(1_000_000, ok);
  settle("saturated last close and a zero-interval entry, last-bit details against the model");
  last_expect_details(129, "ports 3 and 6");
  counts = last_count(3);
  expect_true(counts.saturated == 9, $sformatf("port 3: last close saturated in %0d of 9 frames", counts.saturated));
  counts = last_count(6);
  expect_true(counts.last_kind[0] > 0 && counts.last_kind[1] > 0, $sformatf(
              "port 6: last bit in open (%0d) and closed (%0d) runs", counts.last_kind[0], counts.last_kind[1]));
endtask

// Read both rings once, so that records of a running burst reach the scoreboard
task automatic last_drain_once();
  logic [31:0] head;
  bit ok;
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  if (ok) host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(head), ok);
  host.read_reg("VIOLATION.RING_HEAD", head, ok);
  if (ok) host.write_reg("VIOLATION.RING_TAIL", violation_ring.drain(head), ok);
endtask

function automatic longint unsigned last_units(ets_capture_hdr_t header);
  return ((longint'(header.sec) * 1_000_000_000 + longint'(header.ns)) << 16) | longint'(header.frac);
endfunction

function automatic ets_time_t last_time(longint unsigned units);
  ets_time_t t;
  longint unsigned ns = units >> 16;
  t.frac = 16'(units & 16'hFFFF);
  t.sec = 48'(ns / 1_000_000_000);
  t.ns = 30'(ns % 1_000_000_000);
  return t;
endfunction

// Place a close exactly under the last bit of a frame, by sliding a burst across it. The
// port's receive clock runs 13 ppm slow, so frames 100 ns apart on the wire move about
// 1/3 of 1/256 ns later in a 100 ns cycle each. The base of a second schedule is set from
// the stamps of the running burst, so that the slide starts 100/256 ns before the close
task automatic test_sched_last_on_close();
  localparam int PORT = 4;
  localparam int LENGTH = 64;
  localparam longint CYCLE_UNITS = 100 * 65536;
  bit ok;
  logic [7:0] gates[$] = '{8'h01, 8'h00};
  int unsigned intervals[$] = '{80, 20};
  int unsigned no_guard[NUM_CLASSES] = '{default: 0};
  ets_time_t zero = '0;
  ets_time_t change;
  ets_time_t base;
  longint unsigned first_units;
  longint unsigned latest_units;
  longint unsigned target_units;
  longint unsigned first_seq = '1;
  longint unsigned latest_seq = 0;
  real spacing;
  real intercept;
  longint unsigned duration;
  last_counts_t counts;
  bring_up(8'(1 << PORT), 8'h00, 64, ok);
  if (!ok) return;
  load_schedule(PORT, gates, intervals, 1, 10_000_000, zero, zero, ok);
  last_guards(PORT, no_guard, ok);

  // Start 3,000 frames 125 bytes apart and read the stamps of the first 60 us
  $display("[%0t] port %0d: 3,000 frames of %0d bytes, 100 ns apart", $time, PORT, LENGTH);
  last_burst(PORT, 3000, LENGTH, -1, 125 - 9 - LENGTH);
  repeat (32_000) @(posedge core_clk);
  last_drain_once();
  foreach (board.by_seq[seq]) begin
    if (board.by_seq[seq].word0.port != 3'(PORT)) continue;
    if (seq < first_seq) first_seq = seq;
    if (seq >= latest_seq) latest_seq = seq;
  end
  if (latest_seq <= first_seq) begin
    fail("no stamps of the running burst to place the close with");
    return;
  end
  first_units = last_units(board.by_seq[first_seq]);
  latest_units = last_units(board.by_seq[latest_seq]);

  // Fit a line to the stamps by least squares. The change lead puts the
  // frame that is placed 150 us past the stamps, where the error of a line
  // through two stamps, each within a byte time, would exceed a nanosecond.
  begin
    real n = 0;
    real sum_x = 0;
    real sum_y = 0;
    real sum_xx = 0;
    real sum_xy = 0;
    foreach (board.by_seq[seq]) begin
      real x;
      real y;
      if (board.by_seq[seq].word0.port != 3'(PORT)) continue;
      y = real'(last_units(board.by_seq[seq]) - first_units);
      x = real'((longint'(last_units(board.by_seq[seq]) - first_units) + CYCLE_UNITS / 2) / CYCLE_UNITS);
      n += 1;
      sum_x += x;
      sum_y += y;
      sum_xx += x * x;
      sum_xy += x * y;
    end
    spacing = (n * sum_xy - sum_x * sum_y) / (n * sum_xx - sum_x * sum_x);
    intercept = (sum_y - spacing * sum_x) / n;
    $display("[%0t] frames %0.4f ns apart by the stamps of %0.0f frames", $time, spacing / 65536.0, n);
  end

  // Put the second schedule's base so that a frame 2 us after the switch ends 100/256 ns
  // before the close at 80 ns, in the middle of a 1/256 ns step
  change_ahead(COMMIT_AHEAD_NS, change, ok);
  target_units = last_units('{word0: '0, sec: change.sec, ns: change.ns, frac: 0, default: '0}) + 64'd2000 * 65536;
  begin
    longint frames_ahead = longint'((real'(target_units - first_units) - intercept) / spacing) + 1;
    longint unsigned sfd_units = first_units + longint'(intercept + real'(frames_ahead) * spacing);
    longint unsigned first_bit_units = sfd_units - 7 * longint'(pcs[PORT].byte_time);
    longint unsigned offset_units;
    duration = ((8 + LENGTH) * longint'(pcs[PORT].byte_time)) >> 8;
    offset_units = (longint'(80 * 256 - 100) - longint'(duration)) * 256 + 128;
    base = last_time((first_bit_units - offset_units) % CYCLE_UNITS);
  end
  load_schedule(PORT, gates, intervals, 1, 10_000_000, base, change, ok, 0);
  last_guards(PORT, no_guard, ok);

  // Keep the rings drained until the burst ends
  while (!pcs[PORT].idle()) begin
    repeat (5000) @(posedge core_clk);
    last_drain_once();
  end
  wait_sent(400_000, ok);
  wait_not_pending(PORT, 1_000);
  settle("frames slid across a close in steps below 1/256 ns, last-bit details against the model");
  last_expect_details(3000, "port 4");
  counts = last_count(PORT);
  expect_true(counts.end_on_close > 0 && counts.guard_on_close > 0, $sformatf(
              "port %0d: last bit exactly on a close (%0d frames), guard end exactly on it (%0d)", PORT,
              counts.end_on_close, counts.guard_on_close));
  expect_true(counts.end_before_close > 0 && counts.end_after_close > 0, $sformatf(
              "port %0d: last bit less than a byte time before (%0d) and after (%0d) a close", PORT,
              counts.end_before_close, counts.end_after_close));
endtask

// Long frames back to back over a schedule change, so that some end past the switch
task automatic test_sched_last_switch();
  bit ok;
  logic [7:0] old_gates[$] = '{8'h03, 8'h01, 8'h00};
  int unsigned old_intervals[$] = '{600, 250, 150};
  logic [7:0] new_gates[$] = '{8'h00, 8'h03, 8'h02};
  int unsigned new_intervals[$] = '{300, 500, 200};
  int unsigned guard[NUM_CLASSES] = '{default: 40};
  ets_time_t zero = '0;
  ets_time_t change;
  ets_time_t t_switch;
  int straddling = 0;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  load_schedule(0, old_gates, old_intervals, 1, 1_000_000, zero, zero, ok);
  last_guards(0, guard, ok);

  // Commit the change 430 ns into a cycle, and send 40 us of long frames from 30 us before it
  change_ahead(COMMIT_AHEAD_NS, change, ok);
  change.ns = change.ns + 30'd430;
  load_schedule(0, new_gates, new_intervals, 1, 1_000_000, zero, change, ok, 0);
  last_guards(0, guard, ok);
  begin
    longint unsigned sec;
    int unsigned ns;
    int unsigned frac;
    ets_dpi_switch_time(0, sec, ns, frac);
    t_switch.sec = 48'(sec);
    t_switch.ns = 30'(ns);
    t_switch.frac = 16'(frac);
  end
  wait_change_within(change, 30_000);
  $display("[%0t] port 0: long frames of classes 0 and 1 across a switch at %0d.%09d", $time, t_switch.sec,
           t_switch.ns);
  for (int i = 0; i < 34; i++) last_burst(0, 1, 1200 + 37 * i, i % 2, 12 + i % 7);
  wait_sent(2_000_000, ok);
  wait_not_pending(0, 1_000);
  settle("long frames across a schedule change, last-bit details against the model");
  last_expect_details(34, "port 0");

  // Count frames whose first bit is before the switch and whose last bit is after it
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    longint unsigned first_sec;
    int unsigned first_ns;
    int unsigned first_frac;
    longint unsigned end_sec;
    int unsigned end_ns;
    int unsigned end_frac;
    if (header.word0.port != 0) continue;
    ets_dpi_add_bytes(header.sec, header.ns, header.frac, -7, pcs[0].byte_time, first_sec, first_ns, first_frac);
    ets_dpi_add_bytes(header.sec, header.ns, header.frac, 1 + header.length, pcs[0].byte_time, end_sec, end_ns,
                      end_frac);
    if (ets_dpi_key_compare(0, first_sec, first_ns, first_frac, 0, t_switch.sec, t_switch.ns, t_switch.frac) < 0 &&
        ets_dpi_key_compare(0, end_sec, end_ns, end_frac, 0, t_switch.sec, t_switch.ns, t_switch.frac) > 0)
      straddling++;
  end
  expect_true(straddling > 0, $sformatf("%0d frames start before the switch and end after it", straddling));
endtask

// First bits placed exactly on boundaries. The loops are set to the
// smallest gains, so that each slave counter advances by a fixed increment
// per receive edge. Three frames read back give that increment, and the PHY
// latency of each port is then chosen so that a frame sent on a planned edge
// has the wanted first-bit remainder. The port is taken down and up again in
// between, because the receive side takes its PHY latency at activation. The
// first bit is put 128/65536 ns into its 1/256 ns step, which absorbs the
// error of the prediction.
localparam int EXACT_PORTS = 7;
localparam int unsigned EXACT_CYCLE_NS = 250;
localparam int unsigned EXACT_OPEN_NS = 100;
localparam int unsigned EXACT_GUARD_NS = 20;
localparam longint EXACT_UNITS_PER_NS = 65_536;
localparam longint EXACT_MARGIN_UNITS = 128;
localparam int EXACT_SPACING_CYCLES = 16_000;
localparam longint EXACT_LEAD_PS = 15_000_000;

typedef struct {
  string what;
  logic [7:0] gates[2];
  longint remainder;
  int unsigned guard_ns;
  int unsigned kinds;
  int entry;
} exact_case_t;

function automatic longint exact_units(longint unsigned sec, int unsigned ns, int unsigned frac);
  return (longint'(sec) * 1_000_000_000 + longint'(ns)) * EXACT_UNITS_PER_NS + longint'(frac);
endfunction

function automatic longint exact_period_fs(int port);
  return 2 * (RX_HALF_PERIOD_FS + (RX_HALF_PERIOD_FS * rx_ppm[port]) / 1_000_000);
endfunction

// Receive edges of a port between two edge times
function automatic longint exact_edges(int port, longint from_ps, longint to_ps);
  return ((to_ps - from_ps) * 1000 + exact_period_fs(port) / 2) / exact_period_fs(port);
endfunction

// Duration of a frame in 1/256 ns, as the checker takes it
function automatic longint exact_duration(int length, int unsigned byte_time);
  return (longint'(8 + length) * byte_time) >> 8;
endfunction

// Latest capture record of a port
function automatic bit exact_latest(int port, output ets_capture_hdr_t header);
  bit found = 0;
  foreach (board.by_seq[seq]) begin
    if (board.by_seq[seq].word0.rec_type != REC_CAPTURE || board.by_seq[seq].word0.port != port) continue;
    header = board.by_seq[seq];
    found = 1;
  end
  return found;
endfunction

function automatic ets_frame exact_frame(int port);
  ets_frame frame = case_frame("line_rate_64.frames", port, 0);
  if (frame == null) return null;
  frame = frame.copy();
  frame.port = port;
  frame.start_lane = 0;
  frame.idle_bytes = 0;
  return frame;
endfunction

// Send one frame on each port of a set and read its stamp back, less the SFD lane's share
task automatic exact_send_read(logic [NUM_PORTS-1:0] ports, output ets_frame frames[NUM_PORTS],
                               output longint stamps[NUM_PORTS], output bit ok);
  ets_capture_hdr_t header;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!ports[p]) continue;
    frames[p] = exact_frame(p);
    board.add(frames[p]);
    pcs[p].to_send.put(frames[p]);
  end
  wait_sent(100_000, ok);
  drain_rings(200_000);
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit found;
    if (!ports[p]) continue;
    found = exact_latest(p, header);
    ok &= found && board.outstanding() == 0;
    stamps[p] = found ? exact_units(header.sec, header.ns, header.frac) - longint'(frames[p].sfd_lane) *
        pcs[p].byte_time : 0;
  end
endtask

// Set the smallest loop gains, then read back three stamps per port, 30 us apart
task automatic exact_calibrate(logic [NUM_PORTS-1:0] ports, output ets_frame calibration[3][NUM_PORTS],
                               output longint stamps[3][NUM_PORTS], output bit ok);
  $display("[%0t] loop gains set to 2^-31", $time);
  host.set("SYNC_GAINS", 32'd31 | (32'd31 << 8) | (32'd32 << 16), ok);
  host.set("SYNC_CMD", 32'h1, ok);
  repeat (8_000) @(posedge core_clk);
  for (int i = 0; i < 3; i++) begin
    if (i > 0) repeat (EXACT_SPACING_CYCLES) @(posedge core_clk);
    exact_send_read(ports, calibration[i], stamps[i], ok);
    expect_true(ok, $sformatf("stamp %0d of every port read back", i));
    if (!ok) return;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint spacing;
    longint middle;
    if (!ports[p]) continue;
    spacing = exact_edges(p, calibration[0][p].sfd_edge_ps, calibration[2][p].sfd_edge_ps);
    middle = exact_edges(p, calibration[0][p].sfd_edge_ps, calibration[1][p].sfd_edge_ps);
    $display("[%0t] port %0d: middle stamp %0d units off the line through the other two", $time, p,
             stamps[1][p] - stamps[0][p] - ((stamps[2][p] - stamps[0][p]) * middle + spacing / 2) / spacing);
  end
endtask

// Stamp less the SFD lane's share at a number of edges after the last calibration stamp
function automatic longint exact_predict(int port, ets_frame calibration[3][NUM_PORTS],
                                         longint stamps[3][NUM_PORTS], longint ahead);
  longint spacing = exact_edges(port, calibration[0][port].sfd_edge_ps, calibration[2][port].sfd_edge_ps);
  return stamps[2][port] + ((stamps[2][port] - stamps[0][port]) * ahead + spacing / 2) / spacing;
endfunction

// Take ports down and up again, so that their receive sides take a new PHY latency
task automatic exact_reactivate(logic [NUM_PORTS-1:0] ports);
  bit ok;
  for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) ports_enable(p, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!ports[p]) continue;
    ports_wait_state(p, PORT_DOWN, 20_000, ok);
    ports_enable(p, 1);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!ports[p]) continue;
    ports_wait_state(p, PORT_UP, 20_000, ok);
    expect_true(ok, $sformatf("port %0d up again with PHY latency %0d", p, pcs[p].phy_latency));
  end
endtask

// Queue a port's frames a quarter period after the edge two before the
// planned one, so that the PCS model lays the first at the next edge and the
// planned edge samples its first word. The time is taken from the edge
// arithmetic, not from an event on rx_clk[port], because Verilator gives an
// event control indexed by a task's own variable the index of the last
// forked sender
task automatic exact_send_at(int port, ets_frame frames[$], longint edge_ps, output bit ok);
  longint period_ps = exact_period_fs(port) / 1000;
  longint lay_ps = pcs[port].zero_ps + edge_ps - (7 * period_ps) / 4;
  ok = $time < lay_ps;
  if (!ok) return;
  #(lay_ps - $time);
  foreach (frames[i]) begin
    board.add(frames[i]);
    pcs[port].to_send.put(frames[i]);
  end
endtask

// Words from the first word laid to the one that holds each frame's SFD, and
// the SFD lanes, as the PCS model packs frames that follow each other
function automatic void exact_sfd_words(ets_frame frames[$], output longint words[$], output int lanes[$]);
  longint position = 0;
  words = {};
  lanes = {};
  foreach (frames[i]) begin
    int pad = frames[i].idle_bytes;
    while (((position + pad) % 8) != frames[i].start_lane) pad++;
    position += pad;
    words.push_back((position + 7) / 8);
    lanes.push_back(int'((position + 7) % 8));
    position += 8 + frames[i].length() + 1;
  end
endfunction

task automatic test_sched_exact_placed();
  bit ok;
  bit sent_ok[NUM_PORTS];
  ets_time_t zero = '0;
  ets_frame calibration[3][NUM_PORTS];
  ets_frame placed[NUM_PORTS];
  longint stamps[3][NUM_PORTS];
  longint predicted[NUM_PORTS];
  longint planned_edges[NUM_PORTS];
  longint ahead[NUM_PORTS];
  int ports_sent = 0;
  exact_case_t cases_wanted[EXACT_PORTS];
  logic [NUM_PORTS-1:0] ports = (1 << EXACT_PORTS) - 1;
  int unsigned bt = BYTE_TIME_10G;
  longint cycle_units = longint'(EXACT_CYCLE_NS) * EXACT_UNITS_PER_NS;
  longint meets;
  longint duration;

  // Pick the cases, remainders in 1/256 ns
  for (int p = 0; p < EXACT_PORTS; p++) begin
    placed[p] = exact_frame(p);
    if (placed[p] == null) return;
  end
  duration = exact_duration(placed[3].length(), bt);
  meets = longint'(EXACT_OPEN_NS - EXACT_GUARD_NS) * 256 - duration;
  cases_wanted[0] = '{"first bit on a cycle boundary", '{8'h00, 8'hFF}, 0, 0, 32'h1, 0};
  cases_wanted[1] = '{"first bit on an entry boundary", '{8'hFF, 8'h00}, longint'(EXACT_OPEN_NS) * 256, 0, 32'h1, 1};
  cases_wanted[2] = '{"first bit 1/256 ns before an entry boundary", '{8'hFF, 8'h00},
                      longint'(EXACT_OPEN_NS) * 256 - 1, 0, 32'h2, 0};
  cases_wanted[3] = '{"guard band that just meets the close", '{8'hFF, 8'h00}, meets, EXACT_GUARD_NS, 32'h0, 0};
  cases_wanted[4] = '{"guard band that misses the close by one byte time", '{8'hFF, 8'h00},
                      meets + exact_duration(placed[4].length() + 1, bt) - exact_duration(placed[4].length(), bt),
                      EXACT_GUARD_NS, 32'h2, 0};
  cases_wanted[5] = '{"guard band that misses the close by 1/256 ns", '{8'hFF, 8'h00}, meets + 1, EXACT_GUARD_NS,
                      32'h2, 0};
  cases_wanted[6] = '{"first bit 1/256 ns before a cycle boundary", '{8'h00, 8'hFF},
                      longint'(EXACT_CYCLE_NS) * 256 - 1, 0, 32'h2, 1};

  // Bring the ports up with their guard bands and lists, base time 0
  bring_up(ports, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < EXACT_PORTS; p++) begin
    int unsigned guard = cases_wanted[p].guard_ns;
    logic [7:0] gates[$] = '{cases_wanted[p].gates[0], cases_wanted[p].gates[1]};
    int unsigned intervals[$] = '{EXACT_OPEN_NS, EXACT_CYCLE_NS - EXACT_OPEN_NS};
    host.set(host.port_reg(p, "PORT_GUARD_01"), guard | (guard << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_23"), guard | (guard << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_45"), guard | (guard << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_67"), guard | (guard << 16), ok);
    host.set(host.port_reg(p, "PORT_CMD"), 32'h1, ok);
    load_schedule(p, gates, intervals, EXACT_CYCLE_NS, 1_000_000_000, zero, zero, ok, p == EXACT_PORTS - 1);
    for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(p, bt, c, guard);
  end
  exact_calibrate(ports, calibration, stamps, ok);
  if (!ok) return;

  // Predict the stamp at a planned edge and choose the PHY latency that puts its first bit where wanted
  for (int p = 0; p < EXACT_PORTS; p++) begin
    longint shift;
    ahead[p] = exact_edges(p, 0, EXACT_LEAD_PS);
    planned_edges[p] = calibration[2][p].sfd_edge_ps + (ahead[p] * exact_period_fs(p)) / 1000;
    predicted[p] = exact_predict(p, calibration, stamps, ahead[p]) + 7 * longint'(bt);
    shift = (predicted[p] - 7 * longint'(bt) - EXACT_MARGIN_UNITS - cases_wanted[p].remainder * 256) % cycle_units;
    predicted[p] -= shift;
    pcs[p].phy_latency += int'(shift);
    host.set(host.port_reg(p, "PORT_PHY_LATENCY"), pcs[p].phy_latency, ok);
    $display("[%0t] port %0d: PHY latency %0d units for the %s", $time, p, pcs[p].phy_latency, cases_wanted[p].what);
  end
  exact_reactivate(ports);

  // Send each placed frame on its planned edge
  for (int p = 0; p < EXACT_PORTS; p++) begin
    fork
      automatic int port = p;
      begin
        ets_frame frames[$] = '{placed[port]};
        exact_send_at(port, frames, planned_edges[port], sent_ok[port]);
        ports_sent++;
      end
    join_none
  end
  while (ports_sent < EXACT_PORTS) @(posedge core_clk);
  wait_sent(100_000, ok);
  settle("frames placed on cycle, entry and guard boundaries, verdicts from the model");

  // Check that each frame met its edge and its first bit the wanted remainder
  for (int p = 0; p < EXACT_PORTS; p++) begin
    ets_capture_hdr_t header;
    int unsigned kinds;
    int unscheduled;
    longint unsigned quotient;
    longint unsigned remainder;
    int entry;
    int window_kind;
    int unsigned window_open;
    int unsigned window_close;
    bit found = exact_latest(p, header);
    longint seen_ahead = exact_edges(p, calibration[2][p].sfd_edge_ps, placed[p].sfd_edge_ps);
    expect_true(sent_ok[p] && placed[p].sfd_sent && seen_ahead == ahead[p] && placed[p].sfd_lane == 7, $sformatf(
                "port %0d frame sampled on its planned edge, %0d edges on (seen %0d, SFD lane %0d)", p, ahead[p],
                seen_ahead, placed[p].sfd_lane));
    if (!found) begin
      fail($sformatf("port %0d has no record of its placed frame", p));
      continue;
    end
    void'(ets_dpi_check(p, header.sec, header.ns, header.frac, header.length, header.tclass, kinds, unscheduled,
                        quotient, remainder, entry, window_kind, window_open, window_close));
    $display("[%0t] port %0d: stamp %0d units from the prediction; model R %0d, entry %0d, kinds %02h", $time, p,
             exact_units(header.sec, header.ns, header.frac) - predicted[p], remainder, entry, kinds);
    expect_true(!unscheduled && longint'(remainder) == cases_wanted[p].remainder && entry == cases_wanted[p].entry &&
                    (kinds & 32'h3) == cases_wanted[p].kinds && 8'(header.kinds) == 8'(kinds),
                $sformatf("port %0d %s: R %0d (wanted %0d), entry %0d (%0d), kinds %02h (%02h), record kinds %02h",
                          p, cases_wanted[p].what, remainder, cases_wanted[p].remainder, entry,
                          cases_wanted[p].entry, kinds, cases_wanted[p].kinds, header.kinds));
  end
endtask

// Run the test called name if this group has it
task automatic run_tests_sched(string name, inout bit found);
  found = 1'b1;
  case (name)
    "sched_codes": test_sched_codes();
    "sched_change_traffic": test_sched_change_traffic();
    "sched_17_steps": test_sched_17_steps();
    "sched_last_close": test_sched_last_close();
    "sched_last_short_cycle": test_sched_last_short_cycle();
    "sched_last_open_none": test_sched_last_open_none();
    "sched_last_switch": test_sched_last_switch();
    "sched_last_on_close": test_sched_last_on_close();
    "sched_last_saturate_zero": test_sched_last_saturate_zero();
    "sched_exact_placed": test_sched_exact_placed();
    default: found = 1'b0;
  endcase
endtask
