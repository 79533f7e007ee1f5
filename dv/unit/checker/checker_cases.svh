// Checker unit test cases

localparam longint unsigned NS_FRAC = 65536;
localparam int PREAMBLE_BYTES = 7;
localparam int HEAD_BYTES = 8;

// SFD stamp of a frame whose first preamble byte is at a given time
function automatic ets_time_t sfd_of(int port, ets_time_t first_bit);
  return add_time(first_bit, PREAMBLE_BYTES * longint'(cfg_if.port[port].byte_time));
endfunction

// Span from the first bit to the end of the FCS plus the guard band, in
// 1/256 ns, for placing frames against a close or a switch
function automatic longint guarded_span(int port, int tclass, int length);
  ets_port_cfg_t port_cfg = cfg_if.port[port];
  return (((longint'(length) + HEAD_BYTES) * longint'(port_cfg.byte_time)) >> 8)
       + 256 * longint'(port_cfg.guard[tclass*GUARD_W+:GUARD_W]);
endfunction

// Check that the model gives the verdict a case was written for
task automatic expect_verdict(int id, bit violation, string what);
  if (frames[id].violation != violation) begin
    errors++;
    $error("%s: model verdict %0b, case written for %0b", what, frames[id].violation, violation);
  end
endtask

task automatic reset_latency();
  max_latency   = 0;
  min_latency   = 1 << 30;
  latency_sum   = 0;
  latency_count = 0;
endtask

task automatic report_latency(string what);
  $display("  %s: alarm latency min %0d, max %0d, mean %0d cycles over %0d frames", what,
           min_latency, max_latency, latency_count != 0 ? int'(latency_sum / latency_count) : 0,
           latency_count);
endtask

// One list: class 0 open for 4000 ns of a 10000 ns cycle
task automatic simple_port(int port, ets_time_t base);
  int          gates    [] = '{8'h01, 8'hFE};
  int unsigned intervals[] = '{4000, 6000};
  load_list(port, 0, 10000, 2, gates, intervals);
  set_view(port, 1'b1, base, 10000);
  set_byte_time(port, BYTE_TIME_10G);
  for (int c = 0; c < NUM_CLASSES; c++) set_guard(port, c, 500);
endtask

// Guard band against a close, one byte time either side
task automatic case_guard_byte();
  int errors_at_start = errors;
  ets_time_t base = make_time(100, 0);
  int id;
  longint limit;
  $display("case guard_byte: guard band misses and clears a close by one byte time");
  simple_port(0, base);
  limit = 4000 * 256 - guarded_span(0, 0, 100);
  id = add_frame(0, 1, sfd_of(0, add_time(base, 7 * 10000 * NS_FRAC + (limit + 205) * 256)), 0, 100,
                 30);
  expect_verdict(id, 1'b1, "miss by one byte time");
  id = add_frame(0, 1, sfd_of(0, add_time(base, 8 * 10000 * NS_FRAC + (limit - 205) * 256)), 0, 100,
                 30);
  expect_verdict(id, 1'b0, "clear by one byte time");
  id = add_frame(0, 1, sfd_of(0, add_time(base, 9 * 10000 * NS_FRAC + limit * 256)), 0, 100, 30);
  expect_verdict(id, 1'b0, "guard end exactly on the close");
  id = add_frame(0, 1, sfd_of(0, add_time(base, 10 * 10000 * NS_FRAC + (limit + 1) * 256)), 0, 100,
                 30);
  expect_verdict(id, 1'b1, "guard end 1/256 ns past the close");
  drain("guard_byte");
  finish_case("guard_byte", errors_at_start);
endtask

// Timestamps exactly on a cycle and on an entry boundary
task automatic case_boundaries();
  int errors_at_start = errors;
  ets_time_t base = make_time(200, 999_999_000, 0);
  int id;
  $display("case boundaries: first bit on a cycle start and on an entry start");
  simple_port(1, base);
  id = add_frame(1, 1, sfd_of(1, add_time(base, 5 * 10000 * NS_FRAC)), 0, 64, 30);
  expect_verdict(id, 1'b0, "cycle start");
  if (frames[id].expected.detail.remainder != 0 || frames[id].expected.detail.cycle != 5) begin
    errors++;
    $error("cycle start: model gives Q %0d R %0d", frames[id].expected.detail.cycle,
           frames[id].expected.detail.remainder);
  end
  id = add_frame(1, 1, sfd_of(1, add_time(base, 6 * 10000 * NS_FRAC + 4000 * NS_FRAC)), 0, 64, 30);
  expect_verdict(id, 1'b1, "entry start, gate closed");
  id = add_frame(1, 1, sfd_of(1, add_time(base, 7 * 10000 * NS_FRAC + 4000 * NS_FRAC - 1)), 0, 64,
                 30);
  expect_verdict(id, 1'b1, "last fraction before the entry start, guard");
  id = add_frame(1, 1, sfd_of(1, add_time(base, 8 * 10000 * NS_FRAC - 1)), 0, 64, 30);
  expect_verdict(id, 1'b1, "last fraction of a cycle, gate closed");
  id = add_frame(1, 1, sfd_of(1, add_time(base, 1_000_000 * 10000 * NS_FRAC)), 0, 64, 30);
  expect_verdict(id, 1'b0, "cycle start a million cycles on");
  drain("boundaries");
  finish_case("boundaries", errors_at_start);
endtask

// Check the phase, entry and verdict that the model gives a placed frame
task automatic expect_first(int id, longint unsigned quotient, longint unsigned remainder,
                            int entry, bit gate_closed, bit guard, string what);
  ets_header_line_t line = frames[id].expected;
  if (line.capture.unscheduled || line.detail.cycle != quotient
      || line.detail.remainder != REM_W'(remainder) || line.detail.entry != GCL_IDX_W'(entry)
      || line.capture.kinds.gate_closed != gate_closed || line.capture.kinds.guard != guard) begin
    errors++;
    $error("%s: model gives Q %0d R %0d entry %0d gate_closed %0b guard %0b unscheduled %0b", what,
           line.detail.cycle, line.detail.remainder, line.detail.entry,
           line.capture.kinds.gate_closed, line.capture.kinds.guard, line.capture.unscheduled);
  end
endtask

// First bit, not the SFD, on a cycle start and on an entry start
task automatic case_first_bit();
  int errors_at_start = errors;
  ets_time_t base = make_time(40, 0);
  longint lead_10g = PREAMBLE_BYTES * longint'(BYTE_TIME_10G);
  longint lead_1g = PREAMBLE_BYTES * longint'(BYTE_TIME_1G);
  longint cycle_frac = 10000 * NS_FRAC;
  longint entry_frac = 4000 * NS_FRAC;
  int id;
  $display("case first_bit: first bit, not the SFD, on a cycle start and on an entry start");
  simple_port(3, base);
  simple_port(5, base);
  set_byte_time(5, BYTE_TIME_1G);

  // First bit on a cycle start, then the SFD there, which puts the first
  // bit in the closed end of the cycle before
  id = add_frame(3, 1, sfd_of(3, add_time(base, 3 * cycle_frac)), 0, 64, 30);
  expect_first(id, 3, 0, 0, 1'b0, 1'b0, "first bit on a cycle start");
  id = add_frame(3, 1, add_time(base, 4 * cycle_frac), 0, 64, 30);
  expect_first(id, 3, (cycle_frac - lead_10g) >> 8, 1, 1'b1, 1'b0, "SFD on a cycle start");

  // First bit on the entry start at 4000 ns, for a class that closes there
  // and for one that opens there
  id = add_frame(3, 1, sfd_of(3, add_time(base, 5 * cycle_frac + entry_frac)), 0, 64, 30);
  expect_first(id, 5, 4000 * 256, 1, 1'b1, 1'b0, "first bit on an entry start, gate closed");
  id = add_frame(3, 1, sfd_of(3, add_time(base, 6 * cycle_frac + entry_frac)), 1, 64, 30);
  expect_first(id, 6, 4000 * 256, 1, 1'b0, 1'b0, "first bit on an entry start, gate open");

  // SFD on the entry start: the first bit is still in the open entry, so
  // the frame runs past the close, a guard violation and not a closed gate
  id = add_frame(3, 1, add_time(base, 7 * cycle_frac + entry_frac), 0, 64, 30);
  expect_first(id, 7, (entry_frac - lead_10g) >> 8, 0, 1'b0, 1'b1, "SFD on an entry start");

  // The same at 1 Gb/s, with a lead of 56 ns
  id = add_frame(5, 1, sfd_of(5, add_time(base, 3 * cycle_frac + entry_frac)), 1, 64, 30);
  expect_first(id, 3, 4000 * 256, 1, 1'b0, 1'b0, "1 Gb/s, first bit on an entry start");
  id = add_frame(5, 1, add_time(base, 5 * cycle_frac), 0, 64, 30);
  expect_first(id, 4, (cycle_frac - lead_1g) >> 8, 1, 1'b1, 1'b0, "1 Gb/s, SFD on a cycle start");
  id = add_frame(5, 1, sfd_of(5, add_time(base, 6 * cycle_frac)), 0, 64, 30);
  expect_first(id, 6, 0, 0, 1'b0, 1'b0, "1 Gb/s, first bit on a cycle start");

  // A first bit on a whole second, then an SFD there, whose first bit
  // borrows the second, and one that borrows only nanoseconds
  id = add_frame(3, 1, sfd_of(3, make_time(41, 0)), 0, 64, 30);
  expect_first(id, 100_000, 0, 0, 1'b0, 1'b0, "first bit on a whole second");
  id = add_frame(3, 1, make_time(42, 0), 0, 64, 30);
  expect_first(id, 199_999, (cycle_frac - lead_10g) >> 8, 1, 1'b1, 1'b0, "SFD on a whole second");
  id = add_frame(3, 1, make_time(42, 2049), 0, 64, 30);
  expect_first(id, 200_000, (2049 * NS_FRAC - lead_10g) >> 8, 0, 1'b0, 1'b0,
               "first bit borrowing nanoseconds");
  drain("first_bit_a");

  // A schedule based at time zero: a first bit before it has none
  simple_port(6, make_time(0, 0));
  id = add_frame(6, 1, make_time(0, 3), 0, 64, 30);
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("model does not call a first bit before time zero unscheduled");
  end
  id = add_frame(6, 1, make_time(0, 10), 0, 64, 30);
  expect_first(id, 0, (10 * NS_FRAC - lead_10g) >> 8, 0, 1'b0, 1'b0, "first bit after time zero");
  drain("first_bit_b");
  finish_case("first_bit", errors_at_start);
endtask

// Frames before the base time and with no schedule
task automatic case_unscheduled();
  int errors_at_start = errors;
  ets_time_t base = make_time(300, 500);
  int id;
  $display("case unscheduled: before the base time, and no oper schedule");
  simple_port(2, base);
  id = add_frame(2, 1, add_time(base, -longint'(NS_FRAC)), 0, 64, 20);
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("model does not call a frame before the base unscheduled");
  end
  id = add_frame(2, 1, make_time(299, 999_999_999, 65535), 3, 1518, 20);
  id = add_frame(2, 1, sfd_of(2, base), 0, 64, 20);
  expect_verdict(id, 1'b0, "first bit exactly on the base time");
  if (frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("model calls a first bit exactly on the base time unscheduled");
  end
  id = add_frame(2, 1, add_time(base, 2 * NS_FRAC), 0, 64, 20);
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("model does not call a frame whose first bit is before the base unscheduled");
  end
  drain("unscheduled_a");
  set_view(2, 1'b0, base, 10000);
  id = add_frame(2, 1, add_time(base, 1000 * NS_FRAC), 0, 64, 20);
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("model does not call a frame with no schedule unscheduled");
  end
  id = add_frame(2, 1, add_time(base, 2000 * NS_FRAC), 0, 64, 20, 8'h01);
  expect_verdict(id, 1'b1, "frame error");
  drain("unscheduled_b");
  finish_case("unscheduled", errors_at_start);
endtask

// A random list of one port and bank
task automatic random_list(int port, int bank, int unsigned cycle_ns);
  int          length = $urandom_range(1, 12);
  int          gates                          [] = new[length];
  int unsigned intervals                      [] = new[length];
  int unsigned share = cycle_ns / length;
  for (int i = 0; i < length; i++) begin
    gates[i] = $urandom_range(0, 255);
    intervals[i] = $urandom_range(1, 2 * share + 1);
  end
  load_list(port, bank, cycle_ns, length, gates, intervals);
endtask

// Every port at full rate, interleaved
task automatic case_full_rate(int frames_per_port);
  int errors_at_start = errors;
  int unsigned cycles[NUM_PORTS] = '{10000, 333333, 1, 2, 1024, 1 << 20, 125000, (1 << 30) - 1};
  ets_time_t stamp[NUM_PORTS];
  longint unsigned granted_before;
  longint start_cycle;
  int first_id;
  $display("case full_rate: %0d frames on each of eight ports, interleaved", frames_per_port);
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_time_t base = make_time(
        $urandom_range(0, 1000), $urandom_range(0, 999_999_999), $urandom_range(0, 65535)
    );
    random_list(p, 0, cycles[p]);
    set_view(p, 1'b1, base, cycles[p]);
    set_byte_time(p, p == 5 ? BYTE_TIME_1G : BYTE_TIME_10G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, $urandom_range(0, 2000));
    stamp[p] = add_time(base, longint'($urandom_range(0, 100000)) * NS_FRAC);
  end
  start_cycle = cycle;
  first_id = frame_count;
  for (int i = 0; i < frames_per_port; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int length = $urandom_range(0, 3) == 0 ? $urandom_range(65, 1518) : 64;
      void'(add_frame(p, 2, stamp[p], $urandom_range(0, 7), length, $urandom_range(0, 40)));
      stamp[p] = add_time(
          stamp[p], (longint'(length) + 20) * longint'(BYTE_TIME_10G) + $urandom_range(0, 3000));
      if ($urandom_range(0, 15) == 0) begin
        add_tick(p, 2, stamp[p]);
      end
    end
  end
  drain("full_rate");
  $display("  %0d headers in %0d cycles", frames_per_port * NUM_PORTS, cycle - start_cycle);
  report_verdicts(first_id);
  finish_case("full_rate", errors_at_start);
endtask

// Stream frames on every port, their ends close together, so that stats
// updates of different frames follow each other within a few cycles
task automatic case_stream_bins(int frames_per_port);
  int errors_at_start = errors;
  int unsigned cycles[NUM_PORTS] = '{10000, 333333, 1, 2, 1024, 1 << 20, 125000, (1 << 30) - 1};
  ets_time_t stamp[NUM_PORTS];
  int expected_updates = 0;
  int checked_at_start = bins_checked;
  $display("case stream_bins: %0d stream frames on each of eight ports", frames_per_port);
  stream_frame.delete();

  // Set up every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_time_t base = make_time(
        $urandom_range(0, 1000), $urandom_range(0, 999_999_999), $urandom_range(0, 65535)
    );
    random_list(p, 0, cycles[p]);
    set_view(p, 1'b1, base, cycles[p]);
    set_byte_time(p, BYTE_TIME_10G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, $urandom_range(0, 2000));
    stamp[p] = add_time(base, longint'($urandom_range(0, 100000)) * NS_FRAC);
  end

  // Queue the frames, each with its own stream and bin shift
  for (int i = 0; i < frames_per_port; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int stream_id = i * NUM_PORTS + p;
      int shift = $urandom_range(0, 2) == 0 ? $urandom_range(0, 31) : $urandom_range(0, 12);
      int id = add_frame(p, 2, stamp[p], $urandom_range(0, 7), 64, $urandom_range(0, 3), '0,
                         stream_id, shift);
      stream_frame[stream_id] = id;
      if (frames[id].bin >= 0) expected_updates++;
      stamp[p] = add_time(stamp[p], 84 * longint'(BYTE_TIME_10G) + $urandom_range(0, 3000));
    end
  end
  drain("stream_bins");

  // Every stream frame must have had its update
  if (bins_checked - checked_at_start != expected_updates) begin
    errors++;
    $error("stream_bins: %0d bins checked, %0d stream updates expected",
           bins_checked - checked_at_start, expected_updates);
  end
  $display("  %0d statistics bins checked", bins_checked - checked_at_start);
  stream_frame.delete();
  finish_case("stream_bins", errors_at_start);
endtask

// Start tokens before hold_from are taken while the hold is up, and no
// later one comes until it drops, as for a locked port
task automatic case_hold();
  int errors_at_start = errors;
  ets_time_t base = make_time(400, 0);
  ets_time_t hold_time = add_time(base, 50 * 10000 * NS_FRAC);
  int early[$];
  $display("case hold: start tokens before the hold time taken during the hold");
  simple_port(3, base);
  view[3].hold = 1'b1;
  view[3].hold_from = '{epoch: 1, ts: hold_time};
  for (int i = 0; i < 4; i++)
    early.push_back(add_frame(3, 1, add_time(hold_time, -(4 - i) * 700 * NS_FRAC), 0, 64, 10));
  repeat (300) @(posedge clk);
  foreach (early[i]) begin
    if (!frames[early[i]].done) begin
      errors++;
      $error("hold: frame before the hold time was not classified");
    end
  end
  view[3].hold = 1'b0;
  void'(add_frame(3, 1, hold_time, 0, 64, 10));
  void'(add_frame(3, 1, add_time(hold_time, 800 * NS_FRAC), 0, 64, 10));
  drain("hold");
  finish_case("hold", errors_at_start);
endtask

// Old and new lists of a port with a pending change at a cycle boundary
task automatic straddle_port(int port, ets_time_t base, ets_time_t change);
  int          old_gates    [] = '{8'h82, 8'h80, 8'h86};
  int unsigned old_intervals[] = '{3000, 4000, 3000};
  int          new_gates    [] = '{8'h06, 8'h80};
  int unsigned new_intervals[] = '{2000, 6000};
  load_list(port, 0, 10000, 3, old_gates, old_intervals);
  load_list(port, 1, 8000, 2, new_gates, new_intervals);
  set_view(port, 1'b1, base, 10000);
  view[port].next_valid = 1'b1;
  view[port].next_base  = change;
  view[port].next_cycle = 8000;
  view[port].t_switch   = '{epoch: 1, ts: change};
  set_byte_time(port, BYTE_TIME_10G);
  for (int c = 0; c < NUM_CLASSES; c++) set_guard(port, c, 100);
  set_guard(port, 7, 500);
  set_guard(port, 2, 500);
  update_switch(port);
endtask

// Schedule change: frames that straddle the switch, and case 4
task automatic case_straddle();
  int errors_at_start = errors;
  ets_time_t base = make_time(500, 0);
  ets_time_t change = add_time(base, 100 * 10000 * NS_FRAC);
  longint unsigned byte_frac = longint'(BYTE_TIME_10G);
  longint to_close;
  longint to_switch;
  int id;
  int first_id = frame_count;
  $display("case straddle: frames across a schedule change");
  straddle_port(4, base, change);

  // Class 1 into a new window that opened at the switch
  id = add_frame(4, 1, add_time(change, -50 * NS_FRAC), 1, 200, 20);
  expect_verdict(id, 1'b0, "straddle into an open window");
  // Class 1 running into the closed part of the new list
  id = add_frame(4, 1, add_time(change, -50 * NS_FRAC - 10 * 10000 * NS_FRAC), 1, 64, 20);
  id = add_frame(4, 1, add_time(change, -50 * NS_FRAC), 1, 2600, 20);
  expect_verdict(id, 1'b1, "straddle past the new close");
  // Guard band past the new close by one byte time
  id = add_frame(4, 1, add_time(change, -(50 * NS_FRAC) + 0 * byte_frac), 1, 2499, 40);
  // Class 7: old always open, new closed at the switch, frame ends 100 ns before it
  id = add_frame(4, 1, add_time(change, -(100 * NS_FRAC) - 65 * byte_frac), 7, 64, 20);
  expect_verdict(id, 1'b1, "case 4, guard into a closed new gate");
  // Class 2: old window ends at the cycle end, new window open at the switch
  id = add_frame(4, 1, add_time(change, -(100 * NS_FRAC) - 65 * byte_frac), 2, 64, 20);
  expect_verdict(id, 1'b0, "case 4 reversed, old close at the cycle end");
  // Guard end exactly on the new close of class 1 (2000 ns after the
  // switch), then 1/256 ns past it
  to_close = (guarded_span(4, 1, 2436) - 2000 * 256) * 256;
  id = add_frame(4, 1, sfd_of(4, add_time(change, -to_close)), 1, 2436, 20);
  expect_verdict(id, 1'b0, "guard end exactly on the new close");
  id = add_frame(4, 1, sfd_of(4, add_time(change, -to_close + 256)), 1, 2436, 20);
  expect_verdict(id, 1'b1, "guard end just past the new close");
  // Guard end exactly on the switch, then 1/256 ns past it
  to_switch = guarded_span(4, 7, 64) * 256;
  id = add_frame(4, 1, sfd_of(4, add_time(change, -to_switch)), 7, 64, 20);
  expect_verdict(id, 1'b0, "guard end exactly on the switch");
  id = add_frame(4, 1, sfd_of(4, add_time(change, -to_switch + 256)), 7, 64, 20);
  expect_verdict(id, 1'b1, "guard end just past the switch");
  // New schedule that begins after the switch
  straddle_port(5, base, change);
  view[5].next_base = add_time(change, 500 * NS_FRAC);
  update_switch(5);
  id = add_frame(5, 1, add_time(change, -100 * NS_FRAC), 7, 64, 20);
  expect_verdict(id, 1'b0, "new base after the switch");
  // Exactly on the switch, the new bank: class 7 closed there
  id = add_frame(4, 1, sfd_of(4, change), 7, 64, 20);
  expect_verdict(id, 1'b1, "first bit exactly on the switch");
  // After the switch, the new bank
  id = add_frame(4, 1, add_time(change, 100 * NS_FRAC), 1, 64, 20);
  expect_verdict(id, 1'b0, "after the switch");
  id = add_frame(4, 1, add_time(change, 2100 * NS_FRAC), 1, 64, 20);
  expect_verdict(id, 1'b1, "after the switch, class closed");
  drain("straddle_a");

  // Switched: every frame takes the new bank, before its base it is unscheduled
  view[4].switched = 1'b1;
  update_switch(4);
  id = add_frame(4, 1, add_time(change, -(3000 * NS_FRAC)), 1, 64, 20);
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("switched: frame before the new base is not unscheduled in the model");
  end
  id = add_frame(4, 1, add_time(change, 8000 * NS_FRAC + 100 * NS_FRAC), 1, 64, 20);
  expect_verdict(id, 1'b0, "switched, new window");
  drain("straddle_c");
  report_verdicts(first_id);
  finish_case("straddle", errors_at_start);
endtask

// One straddling frame on every port at the same switch
task automatic case_straddle_ports();
  int errors_at_start = errors;
  ets_time_t base = make_time(510, 0);
  ets_time_t change = add_time(base, 100 * 10000 * NS_FRAC);
  $display("case straddle_ports: one frame across the same switch on each of eight ports");
  reset_latency();
  for (int p = 0; p < NUM_PORTS; p++) straddle_port(p, base, change);
  for (int p = 0; p < NUM_PORTS; p++) begin
    void'(add_frame(p, 1, add_time(change, -2000 * NS_FRAC), 1, 64, 0));
    void'(add_frame(p, 1, add_time(change, -(40 + p) * NS_FRAC), 1, 2600 + p * 10, 30));
    void'(add_frame(p, 1, add_time(change, 300 * NS_FRAC), 1, 64, 30));
  end
  drain("straddle_ports");
  report_latency("straddling and neighbouring frames");
  reset_latency();
  finish_case("straddle_ports", errors_at_start);
endtask

// Many straddling frames on five ports at once
task automatic case_straddle_burst();
  int errors_at_start = errors;
  ets_time_t base = make_time(520, 0);
  ets_time_t change = add_time(base, 100 * 10000 * NS_FRAC);
  $display("case straddle_burst: six straddling frames on each of five ports at once");
  reset_latency();
  for (int p = 0; p < 5; p++) straddle_port(p, base, change);
  for (int i = 0; i < 6; i++) begin
    for (int p = 0; p < 5; p++) begin
      void'(add_frame(p, 1, add_time(change, -(40 - i) * NS_FRAC), 1 + p % 2, 100 + i * 500, 0));
    end
  end
  drain("straddle_burst");
  report_latency("straddle burst");
  reset_latency();
  finish_case("straddle_burst", errors_at_start);
endtask

// Random old and new lists with frames around the switch on every port
task automatic case_random_switch(int frames_per_port);
  int errors_at_start = errors;
  int first_id = frame_count;
  ets_time_t change[NUM_PORTS];
  $display("case random_switch: random lists, %0d frames around the switch on each port",
           frames_per_port);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int unsigned old_cycle = $urandom_range(500, 20000);
    int unsigned new_cycle = $urandom_range(500, 20000);
    ets_time_t base = make_time(
        $urandom_range(0, 1 << 20), $urandom_range(0, 999_999_999), $urandom_range(0, 65535)
    );
    change[p] = add_time(base, longint'($urandom_range(1, 1000)) * old_cycle * NS_FRAC);
    random_list(p, 0, old_cycle);
    random_list(p, 1, new_cycle);
    set_view(p, 1'b1, base, old_cycle);
    view[p].next_valid = 1'b1;
    view[p].next_base = add_time(
        change[p],
        $urandom_range(
            0, 3
        ) == 0 ? longint'($urandom_range(
            0, 500
        )) * NS_FRAC : -longint'($urandom_range(
            0, 100000)) * NS_FRAC
    );
    view[p].next_cycle = CYCLE_W'(new_cycle);
    view[p].t_switch = '{epoch: 3, ts: change[p]};
    update_switch(p);
    set_byte_time(p, $urandom_range(0, 1) ? BYTE_TIME_10G : BYTE_TIME_1G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, $urandom_range(0, 1500));
  end
  for (int i = 0; i < frames_per_port; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint offset = longint'($urandom_range(0, 6000)) - 4000;
      void'(add_frame(
          p,
          3,
          add_time(
              change[p], offset * NS_FRAC + $urandom_range(0, 65535)
          ),
          $urandom_range(
              0, 7
          ),
          $urandom_range(
              64, 1518
          ),
          $urandom_range(
              0, 40)
      ));
    end
  end
  drain("random_switch");
  report_verdicts(first_id);
  finish_case("random_switch", errors_at_start);
endtask

// A removal drops a context, complete or still in the first-bit path, or
// discards a token not taken yet
task automatic remove_frame(int port, int id);
  // The port queue drops the key items of a removed frame not sent yet
  for (int i = start_queue[port].size() - 1; i >= 0; i--) begin
    if (start_queue[port][i] >= KEY_BASE + KEY_ITEMS * id
        && start_queue[port][i] < KEY_BASE + KEY_ITEMS * (id + 1))
      start_queue[port].delete(i);
  end
  frames[id].aborted = 1'b1;
  start_queue[port].push_back(-1 - frames[id].slot);
endtask

task automatic case_abort();
  int errors_at_start = errors;
  ets_time_t base = make_time(600, 0);
  ets_time_t stamp = add_time(base, 1000 * 10000 * NS_FRAC);
  int first;
  int victim;
  int last;
  int blockers[ets_checker_pkg::CTX_DEPTH];
  int waiting;
  int done_before;
  int discarded_before;
  $display("case abort: unfinished records removed by the port queue");
  simple_port(5, base);
  done_before = removals_done[5];
  discarded_before = removals_discarded[5];
  first = add_frame(5, 1, stamp, 0, 64, 10);
  victim = add_frame(5, 1, add_time(stamp, 100 * NS_FRAC), 0, 64, 1 << 30);
  wait (frames[victim].started);
  repeat (60) @(posedge clk);
  remove_frame(5, victim);
  last = add_frame(5, 1, add_time(stamp, 9000 * NS_FRAC), 0, 64, 10);
  drain("abort_a");

  // Removal right behind its token, while the token is in the first-bit path
  victim = add_frame(5, 1, add_time(stamp, 20000 * NS_FRAC), 0, 64, 1 << 30);
  remove_frame(5, victim);
  for (int i = 0; i < 6; i++) begin
    last = add_frame(5, 1, add_time(stamp, (21000 + i * 100) * NS_FRAC), 0, 64, 5);
  end
  drain("abort_b");

  // Every context taken by an unfinished frame, two more tokens waiting in
  // the unit for a context, then the removals of all six, youngest first.
  // The unit must discard the two waiting tokens without taking them.
  for (int i = 0; i < ets_checker_pkg::CTX_DEPTH; i++) begin
    blockers[i] = add_frame(5, 1, add_time(stamp, (30000 + i * 100) * NS_FRAC), 0, 64, 1 << 30);
  end
  wait (frames[blockers[ets_checker_pkg::CTX_DEPTH-1]].started);
  repeat (60) @(posedge clk);
  victim = add_frame(5, 1, add_time(stamp, 31000 * NS_FRAC), 0, 64, 1 << 30);
  waiting = add_frame(5, 1, add_time(stamp, 31100 * NS_FRAC), 0, 64, 1 << 30);
  wait (frames[waiting].sent);
  repeat (10) @(posedge clk);
  remove_frame(5, waiting);
  remove_frame(5, victim);
  for (int i = ets_checker_pkg::CTX_DEPTH - 1; i >= 0; i--) begin
    remove_frame(5, blockers[i]);
  end
  last = add_frame(5, 1, add_time(stamp, 32000 * NS_FRAC), 0, 64, 5);
  drain("abort_c");
  repeat (4) @(posedge clk);
  if (removals_done[5] - done_before != ets_checker_pkg::CTX_DEPTH + 4) begin
    errors++;
    $error("abort: %0d removals reported, expected %0d", removals_done[5] - done_before,
           ets_checker_pkg::CTX_DEPTH + 4);
  end
  if (removals_discarded[5] - discarded_before < 2) begin
    errors++;
    $error("abort: %0d removals reported as discards, expected at least 2",
           removals_discarded[5] - discarded_before);
  end
  if (removals_sent[5] != removals_done[5]) begin
    errors++;
    $error("abort: %0d removals sent, %0d reported", removals_sent[5], removals_done[5]);
  end
  if (by_slot[5].size() != ets_checker_pkg::CTX_DEPTH + 4) begin
    errors++;
    $error("abort: %0d records left waiting, expected the %0d removed ones", by_slot[5].size(),
           ets_checker_pkg::CTX_DEPTH + 4);
  end
  by_slot[5].delete();
  finish_case("abort", errors_at_start);
endtask

// Alarm hold and early clear
task automatic case_alarm();
  int errors_at_start = errors;
  ets_time_t base = make_time(700, 0);
  int id;
  $display("case alarm: hold after the last violation and early clear");
  simple_port(6, base);
  cfg_if.alarm_hold = 32'd25;
  id = add_frame(6, 1, add_time(base, 5000 * NS_FRAC), 0, 64, 10);
  expect_verdict(id, 1'b1, "gate closed");
  drain("alarm_a");
  if (alarm[6]) begin
    errors++;
    $error("alarm: still up after the hold");
  end
  id = add_frame(6, 1, add_time(base, 15000 * NS_FRAC), 0, 64, 10);
  wait (alarm[6]);
  repeat (5) @(posedge clk);
  cfg_if.alarm_clear[6] <= 1'b1;
  @(posedge clk);
  cfg_if.alarm_clear[6] <= 1'b0;
  @(posedge clk);
  if (alarm[6]) begin
    errors++;
    $error("alarm: clear did not drop the alarm");
  end
  drain("alarm_b");
  for (int i = 0; i < 3; i++) begin
    id = add_frame(6, 1, add_time(base, (25000 + i * 10000) * NS_FRAC), 0, 64, 15 * i);
  end
  drain("alarm_c");
  cfg_if.alarm_hold = 32'd0;
  id = add_frame(6, 1, add_time(base, 65000 * NS_FRAC), 0, 64, 10);
  drain("alarm_d");

  // A hold past 2^17 cycles; the alarm model checks every cycle of it
  cfg_if.alarm_hold = 32'h0002_0003;
  id = add_frame(6, 1, add_time(base, 75000 * NS_FRAC), 0, 64, 10);
  drain("alarm_e");
  for (int i = 0; i < 14; i++) begin
    repeat (10000) @(posedge clk);
    progress = cycle;
  end
  if (alarm[6]) begin
    errors++;
    $error("alarm: still up after a hold of 131075 cycles");
  end
  cfg_if.alarm_hold = 32'd20;
  finish_case("alarm", errors_at_start);
endtask

// Alarm latency from the end descriptor's arrival
task automatic case_latency();
  int errors_at_start = errors;
  ets_time_t base = make_time(800, 0);
  $display("case latency: alarm latency from the end descriptor");
  simple_port(7, base);
  reset_latency();
  for (int i = 0; i < 8; i++) begin
    void'(add_frame(7, 1, add_time(base, (i * 10000 + 5000) * NS_FRAC), 0, 64, 60));
    drain("latency_a");
  end
  report_latency("context complete before the end descriptor");
  reset_latency();
  for (int i = 0; i < 8; i++) begin
    void'(add_frame(7, 1, add_time(base, (100000 + i * 10000 + 5000) * NS_FRAC), 0, 64, 0));
    drain("latency_b");
  end
  report_latency("end descriptor right behind the start token");
  reset_latency();
  finish_case("latency", errors_at_start);
endtask

// Elapsed times over the whole 72-bit range with a 333,333 ns cycle
task automatic case_far_elapsed();
  int          errors_at_start = errors;
  int          gates                                     [] = '{8'h0F, 8'hF0, 8'h3C};
  int unsigned intervals                                 [] = '{111111, 111111, 111111};
  ets_time_t   base = make_time(1000, 123_456_789, 4321);
  int          id;
  $display("case far_elapsed: 333,333 ns cycle, elapsed times up to the top of the range");
  load_list(0, 0, 333333, 3, gates, intervals);
  set_view(0, 1'b1, base, 333333);
  set_byte_time(0, BYTE_TIME_10G);
  for (int c = 0; c < NUM_CLASSES; c++) set_guard(0, c, 1000);
  // Seconds differences in each 16-bit tile of the seconds count
  for (int i = 0; i < 40; i++) begin
    longint unsigned seconds = 64'($urandom) << $urandom_range(0, 2);
    ets_time_t stamp = base;
    stamp.sec  = base.sec + SEC_W'(seconds);
    stamp.ns   = NS_W'($urandom_range(0, 999_999_999));
    stamp.frac = FRAC_W'($urandom);
    void'(add_frame(0, 1, stamp, $urandom_range(0, 7), 64, 10));
  end
  // First bit close to 2^72 in 1/256 ns, which is 2^64 ns, then on it
  for (int i = 0; i < 6; i++) begin
    ets_time_t stamp = base;
    stamp.sec = base.sec + SEC_W'(64'd18_446_744_073);
    stamp.ns  = base.ns + NS_W'(709_551_615 - i);
    void'(add_frame(0, 1, sfd_of(0, stamp), $urandom_range(0, 7), 64, 10));
  end
  begin
    ets_time_t stamp = base;
    stamp.sec = base.sec + SEC_W'(64'd18_446_744_073);
    stamp.ns = base.ns + NS_W'(709_551_616);
    id = add_frame(0, 1, sfd_of(0, stamp), 0, 64, 10);
  end
  if (!frames[id].expected.capture.unscheduled) begin
    errors++;
    $error("far_elapsed: elapsed time of 2^72 is not unscheduled in the model");
  end
  drain("far_elapsed");
  report_verdicts(frame_count - 47);
  finish_case("far_elapsed", errors_at_start);
endtask

// Reset of the unit in mid-traffic, and offers in the first cycle after it
task automatic case_reset(int reset_wait);
  int errors_at_start = errors;
  int first_id = frame_count;
  ets_time_t base = make_time(900, 0);
  $display("case reset: reset %0d cycles into traffic, offers waiting when it ends", reset_wait);
  for (int p = 0; p < NUM_PORTS; p++) simple_port(p, base);
  for (int i = 0; i < 12; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      void'(add_frame(
          p,
          1,
          add_time(
              base, (i * 10000 + 500 * p) * NS_FRAC
          ),
          0,
          $urandom_range(
              64, 300
          ),
          $urandom_range(
              0, 40)
      ));
    end
  end
  repeat (reset_wait) @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);

  // The port queues drop what they held; no header is expected for it
  for (int p = 0; p < NUM_PORTS; p++) begin
    start_queue[p].delete();
    end_queue[p].delete();
  end
  for (int i = first_id; i < frame_count; i++) begin
    if (!frames[i].done) frames[i].aborted = 1'b1;
  end
  for (int i = 0; i < 4; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      void'(add_frame(
          p,
          1,
          add_time(
              base, (200000 + i * 10000 + 500 * p) * NS_FRAC
          ),
          0,
          $urandom_range(
              64, 300
          ),
          $urandom_range(
              0, 20)
      ));
    end
  end
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  drain("reset");
  report_verdicts(first_id);
  finish_case("reset", errors_at_start);
endtask

// A start token withdrawn by the port queue before it was sent
task automatic case_withdraw();
  int errors_at_start = errors;
  int withdrawn_before = withdrawn_offers;
  ets_time_t base = make_time(650, 0);
  ets_time_t stamp = add_time(base, 100 * 10000 * NS_FRAC);
  int id;
  $display("case withdraw: start tokens withdrawn before they are sent");
  simple_port(3, base);
  for (int i = 0; i < 4; i++) begin
    id = add_frame(3, 1, add_time(stamp, i * 20000 * NS_FRAC), 0, 64, 10);
    drain("withdraw_a");
    id = add_frame(3, 1, add_time(stamp, (i * 20000 + 5000) * NS_FRAC), 0, 64, 10);
    frames[id].withdraw = 1'b1;
    repeat (10) @(posedge clk);
  end
  id = add_frame(3, 1, add_time(stamp, 100000 * NS_FRAC), 0, 2000, 10);
  drain("withdraw_b");
  $display("  %0d offers withdrawn before they were sent", withdrawn_offers - withdrawn_before);
  finish_case("withdraw", errors_at_start);
endtask

// Step the master time: the unit and the model take the offset
task automatic step_time(bit negative, ets_time_t magnitude);
  step_value <= '{negative: negative, magnitude: magnitude};
  step_pulse <= 1'b1;
  @(posedge clk);
  step_pulse <= 1'b0;
  ets_ref_step(int'(negative), magnitude.sec, int'(magnitude.ns), int'(magnitude.frac));
  repeat (2) @(posedge clk);
endtask

// Frames stamped in the epoch before a step, against a switch time that
// the step carried into the new epoch
task automatic case_epoch_step();
  int errors_at_start = errors;
  ets_time_t base = make_time(690, 0);
  ets_time_t change = make_time(700, 0);
  ets_time_t forward = make_time(3, 1234, 32768);
  ets_time_t backward = make_time(2, 999_999_777, 4660);
  longint forward_frac = (3 * 64'd1_000_000_000 + 1234) * NS_FRAC + 32768;
  longint backward_frac = (2 * 64'd1_000_000_000 + 999_999_777) * NS_FRAC + 4660;
  longint unsigned byte_frac = longint'(BYTE_TIME_10G);
  longint to_close;
  longint to_switch;
  int id;
  int first_id = frame_count;
  $display("case epoch_step: old-epoch frames against a switch carried by a step");
  straddle_port(6, base, change);
  to_close = (guarded_span(6, 1, 2436) - 2000 * 256) * 256;
  to_switch = guarded_span(6, 7, 64) * 256;
  view[6].t_switch = '{epoch: 2, ts: change};
  update_switch(6);

  // Forward step: the old-epoch stamp t stands for t + offset
  step_time(1'b0, forward);
  id = add_frame(6, 1, add_time(change, -forward_frac - (100 * NS_FRAC) - 65 * byte_frac), 7, 64,
                 20);
  expect_verdict(id, 1'b1, "forward step, guard into a closed new gate");
  id = add_frame(6, 1, add_time(change, -forward_frac - (100 * NS_FRAC) - 65 * byte_frac), 2, 64,
                 20);
  expect_verdict(id, 1'b0, "forward step, old close at the cycle end");
  id = add_frame(6, 1, add_time(change, -forward_frac - 50 * NS_FRAC), 1, 2600, 20);
  expect_verdict(id, 1'b1, "forward step, straddle past the new close");
  id = add_frame(6, 1, sfd_of(6, add_time(change, -forward_frac - to_switch)), 7, 64, 20);
  expect_verdict(id, 1'b0, "forward step, guard end exactly on the switch");
  id = add_frame(6, 1, sfd_of(6, add_time(change, -forward_frac - to_switch + 256)), 7, 64, 20);
  expect_verdict(id, 1'b1, "forward step, guard end just past the switch");
  // Same stamp value in the new epoch is far from the switch
  id = add_frame(6, 2, add_time(change, -forward_frac - (100 * NS_FRAC) - 65 * byte_frac), 7, 64,
                 20);
  expect_verdict(id, 1'b0, "forward step, new epoch, far before the switch");
  // Old-epoch stamp past the switch once moved: checked in the old bank
  id = add_frame(6, 1, add_time(change, -forward_frac + 300 * NS_FRAC), 7, 64, 20);
  drain("epoch_step_a");

  // Backward step
  step_time(1'b1, backward);
  id = add_frame(6, 1, add_time(change, backward_frac - (100 * NS_FRAC) - 65 * byte_frac), 7, 64,
                 20);
  expect_verdict(id, 1'b1, "backward step, guard into a closed new gate");
  id = add_frame(6, 1, sfd_of(6, add_time(change, backward_frac - to_close)), 1, 2436, 20);
  expect_verdict(id, 1'b0, "backward step, guard end exactly on the new close");
  id = add_frame(6, 1, sfd_of(6, add_time(change, backward_frac - to_close + 256)), 1, 2436, 20);
  expect_verdict(id, 1'b1, "backward step, guard end just past the new close");
  id = add_frame(6, 2, add_time(change, -(100 * NS_FRAC) - 65 * byte_frac), 7, 64, 20);
  expect_verdict(id, 1'b1, "backward step, new epoch, guard into a closed new gate");
  drain("epoch_step_b");
  step_time(1'b0, make_time(0, 0));
  report_verdicts(first_id);
  finish_case("epoch_step", errors_at_start);
endtask

// The same against a switch 10 us past a whole second. The forward step's
// nanoseconds carry into the seconds, and the backward step's borrow none,
// so both take the shift's other sum.
task automatic case_epoch_carry();
  int errors_at_start = errors;
  ets_time_t base = make_time(690, 0);
  ets_time_t change = make_time(700, 10_000);
  ets_time_t forward = make_time(3, 20_000, 32768);
  ets_time_t backward = make_time(2, 1234, 4660);
  longint forward_frac = (3 * 64'd1_000_000_000 + 20_000) * NS_FRAC + 32768;
  longint backward_frac = (2 * 64'd1_000_000_000 + 1234) * NS_FRAC + 4660;
  longint unsigned byte_frac = longint'(BYTE_TIME_10G);
  longint to_close;
  longint to_switch;
  int id;
  int first_id = frame_count;
  $display("case epoch_carry: old-epoch frames, step carrying into the seconds");
  straddle_port(5, base, change);
  to_close = (guarded_span(5, 1, 2436) - 2000 * 256) * 256;
  to_switch = guarded_span(5, 7, 64) * 256;
  view[5].t_switch = '{epoch: 2, ts: change};
  update_switch(5);

  // Forward step with a nanosecond carry
  step_time(1'b0, forward);
  id = add_frame(5, 1, add_time(change, -forward_frac - (100 * NS_FRAC) - 65 * byte_frac), 7, 64,
                 20);
  expect_verdict(id, 1'b1, "forward carry, guard into a closed new gate");
  id = add_frame(5, 1, sfd_of(5, add_time(change, -forward_frac - to_switch)), 7, 64, 20);
  expect_verdict(id, 1'b0, "forward carry, guard end exactly on the switch");
  id = add_frame(5, 1, sfd_of(5, add_time(change, -forward_frac - to_switch + 256)), 7, 64, 20);
  expect_verdict(id, 1'b1, "forward carry, guard end just past the switch");
  drain("epoch_carry_a");

  // Backward step with no borrow
  step_time(1'b1, backward);
  id = add_frame(5, 1, add_time(change, backward_frac - (100 * NS_FRAC) - 65 * byte_frac), 7, 64,
                 20);
  expect_verdict(id, 1'b1, "backward no borrow, guard into a closed new gate");
  id = add_frame(5, 1, sfd_of(5, add_time(change, backward_frac - to_close)), 1, 2436, 20);
  expect_verdict(id, 1'b0, "backward no borrow, guard end exactly on the new close");
  id = add_frame(5, 1, sfd_of(5, add_time(change, backward_frac - to_close + 256)), 1, 2436, 20);
  expect_verdict(id, 1'b1, "backward no borrow, guard end just past the new close");
  drain("epoch_carry_b");
  step_time(1'b0, make_time(0, 0));
  report_verdicts(first_id);
  finish_case("epoch_carry", errors_at_start);
endtask

// Check the last-bit fields that the model gives for a frame
task automatic expect_last(int id, ets_window_kind_e kind, int entry, int close, string what);
  if (frames[id].expected.detail.last_window_kind != kind
      || int'(frames[id].expected.detail.last_entry) != entry
      || int'(frames[id].expected.detail.last_close) != close) begin
    errors++;
    $error("%s: model gives last window %0d entry %0d close %0d", what,
           frames[id].expected.detail.last_window_kind, frames[id].expected.detail.last_entry,
           frames[id].expected.detail.last_close);
  end
endtask

// First bit at a remainder in 1/256 ns of a given cycle
function automatic ets_time_t first_at(ets_time_t base, longint cycle_index, longint cycle_ns,
                                       longint remainder);
  return add_time(base, cycle_index * cycle_ns * longint'(NS_FRAC) + remainder * 256);
endfunction

// Last bit in the same run, past its close, in the next cycle, exactly on
// an entry start, in an always-open class, and a close that saturates
task automatic case_last_bit();
  int errors_at_start = errors;
  ets_time_t base = make_time(300, 0);
  int gates[] = '{8'h03, 8'hFE};
  int unsigned intervals[] = '{4000, 6000};
  int long_gates[] = '{8'h01, 8'hFE};
  int unsigned long_intervals[] = '{9_000_000, 1_000_000};
  longint duration;
  int id;
  $display("case last_bit: last-bit window, entry and close");
  load_list(0, 0, 10000, 2, gates, intervals);
  set_view(0, 1'b1, base, 10000);
  set_byte_time(0, BYTE_TIME_10G);
  load_list(1, 0, 10_000_000, 2, long_gates, long_intervals);
  set_view(1, 1'b1, base, 10_000_000);
  set_byte_time(1, BYTE_TIME_10G);
  for (int c = 0; c < NUM_CLASSES; c++) begin
    set_guard(0, c, 0);
    set_guard(1, c, 0);
  end
  duration = ((100 + HEAD_BYTES) * longint'(BYTE_TIME_10G)) >> 8;

  id = add_frame(0, 1, sfd_of(0, first_at(base, 2, 10000, 1000 * 256)), 0, 100, 30);
  expect_last(id, WIN_OPEN, 0, 4000 - 1000 - int'(duration >> 8), "end inside the first run");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 3, 10000, 3950 * 256)), 0, 100, 30);
  expect_last(id, WIN_CLOSED, 1, 10000 - int'((3950 * 256 + duration) >> 8),
              "end past the close");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 4, 10000, 9950 * 256)), 0, 100, 30);
  expect_last(id, WIN_OPEN, 0, 4000 - int'((9950 * 256 + duration) >> 8) + 10000,
              "end in the next cycle");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 5, 10000, 4000 * 256 - duration)), 0, 100, 30);
  expect_last(id, WIN_CLOSED, 1, 6000, "end exactly on an entry start");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 6, 10000, 4000 * 256 - duration - 1)), 0, 100, 30);
  expect_last(id, WIN_OPEN, 0, 1, "end 1/256 ns before an entry start");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 7, 10000, 3950 * 256)), 1, 100, 30);
  expect_last(id, WIN_ALWAYS_OPEN, 1, 0, "always-open class");
  id = add_frame(0, 1, sfd_of(0, first_at(base, 8, 10000, 9990 * 256)), 2, 1500, 30);
  id = add_frame(1, 1, sfd_of(1, first_at(base, 1, 10_000_000, 100 * 256)), 0, 100, 30);
  expect_last(id, WIN_OPEN, 0, (1 << LAST_CLOSE_W) - 1, "close saturated");
  id = add_frame(1, 1, sfd_of(1, first_at(base, 2, 10_000_000, 8_999_000 * 256)), 0, 100, 30);
  expect_last(id, WIN_OPEN, 0, 1000 - int'(duration >> 8), "close below the saturation");
  drain("last_bit");
  finish_case("last_bit", errors_at_start);
endtask

// A commit that shows while frames of its port are in flight. The model
// gives each frame the verdict of a frame taken with the commit in view.
// Every port runs at 1 Gb/s, and the commit shows 0 to 35 cycles after the
// last take, with its change time 150 us or more after every first bit.
// Two short frames end long before the switch, and on the odd ports their
// end descriptors are decided around the cycle the commit shows, some
// while still owed a limit. A 16,000-byte frame of class 7 with a guard
// band of 30,000 ns then ends before the switch, its guard band running
// into a new gate closed there, ending exactly on the switch, 1/256 ns past
// it, and 100 ns before it. Port 4's new schedule has no window at the
// switch.
task automatic case_commit_in_frame();
  localparam int LONG_LENGTH = 16000;
  localparam int LONG_GUARD = 30000;
  int errors_at_start = errors;
  ets_time_t base = make_time(520, 0);
  ets_time_t change = add_time(base, 100 * 10000 * NS_FRAC);
  int first_id = frame_count;
  int short_delay;
  int length;
  int owed_takes = 0;
  int id;
  longint to_switch;
  $display("case commit_in_frame: frames taken before their port's commit shows");
  reset_latency();
  for (int p = 0; p < NUM_PORTS; p++) begin
    straddle_port(p, base, change);
    set_byte_time(p, BYTE_TIME_1G);
    set_guard(p, 7, LONG_GUARD);
    short_delay = p % 2 == 0 ? 150 : 20;

    if (p == 4) begin
      view[p].next_base = add_time(change, 500 * NS_FRAC);
      update_switch(p);
    end

    // Add the frames with the commit in view, for the model
    id = add_frame(p, 1, sfd_of(p, add_time(change, -30 * 10000 * NS_FRAC + 500 * NS_FRAC)), 1, 64,
                   short_delay);
    expect_verdict(id, 1'b0, "commit shown late, ends long before the switch");
    id = add_frame(p, 1, sfd_of(p, add_time(change, -29 * 10000 * NS_FRAC + 500 * NS_FRAC)), 1, 64,
                   short_delay);
    expect_verdict(id, 1'b0, "commit shown late, ends long before the switch");
    length = LONG_LENGTH;
    to_switch = guarded_span(p, 7, length) * 256;
    case (p % 4)
      0: begin
        id = add_frame(p, 1, sfd_of(p, add_time(change, -(150_000 + 1000 * p) * NS_FRAC)), 7,
                       length, 150);
        expect_verdict(id, p != 4, "commit shown late, guard into a closed new gate");
      end
      1: begin
        id = add_frame(p, 1, sfd_of(p, add_time(change, -to_switch)), 7, length, 150);
        expect_verdict(id, 1'b0, "commit shown late, guard end exactly on the switch");
      end
      2: begin
        id = add_frame(p, 1, sfd_of(p, add_time(change, -to_switch + 256)), 7, length, 150);
        expect_verdict(id, 1'b1, "commit shown late, guard end just past the switch");
      end
      default: begin
        id = add_frame(p, 1, sfd_of(p, add_time(change, -to_switch - 100 * NS_FRAC)), 7, length,
                       150);
        expect_verdict(id, 1'b0, "commit shown late, guard end before the switch");
      end
    endcase

    // Hide the commit behind its hold until every frame is taken, then
    // show it
    view[p].next_valid = 1'b0;
    view[p].hold = 1'b1;
    view[p].hold_from = '{epoch: 1, ts: change};
    update_switch(p);
    while (!frames[id].started) @(posedge clk);
    repeat (p % 2 == 1 ? 27 + p : 5 * p) @(posedge clk);
    view[p].next_valid = 1'b1;
    view[p].hold = 1'b0;
    update_switch(p);

    // Count end descriptors taken while their limit is still owed
    repeat (40) begin
      @(posedge clk);
      if (u_dut.end_take[p] && u_dut.head_owed[p]) owed_takes++;
    end
  end
  drain("commit_in_frame");
  $display("  %0d end descriptors taken while owed a switch limit", owed_takes);
  if (owed_takes == 0) begin
    errors++;
    $error("commit_in_frame: no end descriptor was taken while owed a switch limit");
  end
  report_verdicts(first_id);
  report_latency("frames taken before the commit showed");
  reset_latency();
  finish_case("commit_in_frame", errors_at_start);
endtask

// Old bank release under back-to-back frames. Both banks hold the same
// list, so the verdicts do not depend on the bank, and the switch is
// played by turning the oper bank over in mid-traffic. The count of the
// old bank must fall within one frame and one last-bit path, although the
// port always has a frame in flight.
task automatic case_bank_release();
  // Frame of 84 byte times at 10 Gb/s (36 cycles), one request of every
  // other port ahead at arbitration (16), last-bit path (36), bank choice (8)
  localparam int BANK_RELEASE_BOUND = 36 + 16 + 36 + 8;
  int errors_at_start = errors;
  ets_time_t base = make_time(800, 0);
  ets_time_t stamp = add_time(base, 1000 * 10000 * NS_FRAC);
  int          gates    [] = '{8'h01, 8'hFE};
  int unsigned intervals[] = '{4000, 6000};
  int first_id;
  int switch_id;
  int overlap = 0;
  longint switch_cycle;
  longint release_cycle = -1;
  $display("case bank_release: switch under back-to-back 64-byte frames on port 2");
  simple_port(2, base);
  load_list(2, 1, 10000, 2, gates, intervals);
  first_id = frame_count;
  for (int i = 0; i < 40; i++) begin
    void'(add_frame(2, 1, stamp, i % NUM_CLASSES, 64, 36));
    stamp = add_time(stamp, 84 * longint'(BYTE_TIME_10G));
  end
  switch_id = first_id + 15;
  wait (frames[switch_id].started);
  @(posedge clk);
  view[2].oper_bank = 1'b1;
  switch_cycle = cycle;
  while (release_cycle < 0 && cycle < switch_cycle + 2000) begin
    @(posedge clk);
    if (u_dut.bank_count[2][1] != '0 && u_dut.bank_count[2][0] != '0) overlap++;
    if (!inflight[2][0]) release_cycle = cycle;
  end
  if (release_cycle < 0) begin
    errors++;
    $error("bank_release: bank 0 still held 2000 cycles after the switch");
  end else begin
    $display("  bank 0 released %0d cycles after the switch, %0d cycles with frames in both banks",
             release_cycle - switch_cycle, overlap);
    if (release_cycle - switch_cycle > BANK_RELEASE_BOUND) begin
      errors++;
      $error("bank_release: release took %0d cycles, bound %0d", release_cycle - switch_cycle,
             BANK_RELEASE_BOUND);
    end
  end
  if (overlap == 0) begin
    errors++;
    $error("bank_release: no frame of the new bank was in flight beside the old one");
  end
  drain("bank_release");
  view[2].oper_bank = 1'b0;
  finish_case("bank_release", errors_at_start);
endtask

// Give a frame added with a stream id a stream window, and the verdict
// and bin that the stream table's chapter gives it, from its first-bit
// remainder and the cycle time of its port's oper bank
function automatic void stream_window(int id, int unsigned offset, int unsigned length);
  int port = frames[id].port;
  longint c = longint'(view[port].oper_cycle);
  longint r = longint'(frames[id].expected.detail.remainder);
  longint o = longint'(offset) % c;
  longint d = (r - 256 * o) % (256 * c);
  longint arrival;
  int shift = int'(frames[id].start.key.data[STREAM_SHIFT_AT+:5]);
  bit in_window, late, early;
  if (d < 0) d += 256 * c;
  in_window = longint'(length) >= c || d < 256 * longint'(length);
  late = !in_window && 2 * d < 256 * (c + longint'(length));
  early = !in_window && !late;
  arrival = early ? d - 256 * c : d;
  frames[id].start.key.data[STREAM_LENGTH_AT+:24] = 24'(length);
  frames[id].start.key.data[STREAM_OFFSET_AT+:32] = offset;
  if (!frames[id].expected.capture.unscheduled) begin
    frames[id].expected.capture.kinds.stream_early = early;
    frames[id].expected.capture.kinds.stream_late = late;
    frames[id].expected.capture.word0.violation = frames[id].expected.capture.kinds != '0;
    frames[id].violation = frames[id].expected.capture.word0.violation;
    frames[id].bin = 16 + int'(arrival >>> (8 + shift));
    if (frames[id].bin > 31) frames[id].bin = 31;
    if (frames[id].bin < 0) frames[id].bin = 0;
  end
endfunction

// Late stream keys against the end offer, which the port queue makes only
// after the final key item moved: the final key 60, 40, 20, 5 and 1 cycles
// before the end offer, with the context complete at the offer and with
// the end right behind its token. Then provisional keys 50 cycles apart:
// the true key last and a repeating final key 1 cycle before the offer,
// and another stream's key followed by a different final key. The end is
// taken once the verdict of the final key is in, so a key that comes early
// enough costs no cycle.
task automatic case_late_key_latency();
  int errors_at_start = errors;
  ets_time_t base = make_time(810, 0);
  int offsets[] = '{-60, -40, -20, -5, -1};
  int id;
  int slot = 0;
  $display("case late_key_latency: final key items before the end offer");
  simple_port(7, base);
  for (int k = 0; k < offsets.size() + 2; k++) begin
    for (int behind = 0; behind < 2; behind++) begin
      reset_latency();
      for (int i = 0; i < 4; i++) begin
        id = add_frame(7, 1, add_time(base, ((slot * 10 + i) * 10000 + 5000) * NS_FRAC), 0, 64,
                       behind ? 0 : 80, '0, 200 + slot * 10 + i);
        stream_frame[200+slot*10+i] = id;
        if (k < offsets.size()) make_late(id, offsets[k]);
        else if (k == offsets.size()) make_late(id, -1, 2, 1'b1);
        else make_late(id, -1, 2, 1'b0);
        expect_verdict(id, 1'b1, "gate closed");
        drain("late_key_latency");
      end
      slot++;
      if (k < offsets.size()) begin
        $display("  final key %0d cycles before the end offer, end %s: alarm latency %0d to %0d",
                 -offsets[k], behind ? "behind its token" : "after the context", min_latency,
                 max_latency);
      end else begin
        $display("  provisional keys, final key %s, end %s: alarm latency %0d to %0d",
                 k == offsets.size() ? "repeating the last" : "a new one",
                 behind ? "behind its token" : "after the context", min_latency, max_latency);
      end
      if (!behind && (k == 0 || k == offsets.size()) && max_latency > 6) begin
        errors++;
        $error("late_key_latency: %0d cycles for a key whose verdict is in before the end offer",
               max_latency);
      end
    end
  end
  stream_frame.delete();
  reset_latency();
  finish_case("late_key_latency", errors_at_start);
endtask

// Stream windows for late and ordinary keys side by side: in the window,
// early and late, a window that wraps the cycle and an offset above the
// cycle time. Some late keys have provisional items before the final one.
task automatic case_late_stream();
  int errors_at_start = errors;
  ets_time_t base = make_time(820, 0);
  int unsigned offsets[] = '{1000, 3000, 8000, 9000, 25000, 6000};
  int unsigned lengths[] = '{2000, 500, 1000, 3000, 1500, 9000};
  int checked_at_start = bins_checked;
  int expected_updates = 0;
  int id;
  $display("case late_stream: stream windows of late and ordinary keys");
  stream_frame.delete();
  for (int p = 2; p < 4; p++) begin
    int          gates    [] = '{8'hFF};
    int unsigned intervals[] = '{10000};
    load_list(p, 0, 10000, 1, gates, intervals);
    set_view(p, 1'b1, base, 10000);
    set_byte_time(p, BYTE_TIME_10G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, 100);
  end
  for (int i = 0; i < 36; i++) begin
    int p = 2 + i % 2;
    int stream_id = 100 + i;
    longint phase = longint'($urandom_range(0, 9999)) * NS_FRAC + $urandom_range(0, 65535);
    id = add_frame(p, 1, sfd_of(p, add_time(base, (i + 1) * 10000 * NS_FRAC + phase)),
                   $urandom_range(0, 7), 64, $urandom_range(0, 1) ? 60 : 0, '0, stream_id,
                   $urandom_range(0, 12));
    stream_window(id, offsets[i%offsets.size()], lengths[(i/offsets.size())%lengths.size()]);
    stream_frame[stream_id] = id;
    if (frames[id].bin >= 0) expected_updates++;
    if (i % 4 != 3) make_late(id, i % 3 == 0 ? -20 : -1, i % 4, i % 8 < 4);
  end
  drain("late_stream");
  if (bins_checked - checked_at_start != expected_updates) begin
    errors++;
    $error("late_stream: %0d bins checked, %0d stream updates expected",
           bins_checked - checked_at_start, expected_updates);
  end
  $display("  %0d statistics bins checked", bins_checked - checked_at_start);
  stream_frame.delete();
  finish_case("late_stream", errors_at_start);
endtask

// Removal of late frames: before the key items are sent, so the port queue
// drops them, after the final one, 60 cycles after it, and with the token
// still waiting for a context and its key waiting behind it. A record is
// removed only before its end is sent.
task automatic case_late_abort();
  int errors_at_start = errors;
  ets_time_t base = make_time(830, 0);
  ets_time_t stamp = add_time(base, 1000 * 10000 * NS_FRAC);
  int blockers[ets_checker_pkg::CTX_DEPTH];
  int victim;
  int waiting;
  int done_before;
  $display("case late_abort: removals of late frames before and after their key");
  simple_port(4, base);
  done_before = removals_done[4];

  // Removed before the key items are sent
  victim = add_frame(4, 1, stamp, 0, 64, 1 << 20);
  make_late(victim, -100, 1);
  wait (frames[victim].started);
  repeat (50) @(posedge clk);
  remove_frame(4, victim);
  void'(add_frame(4, 1, add_time(stamp, 2000 * NS_FRAC), 0, 64, 10));
  make_late(frame_count - 1, -1);
  drain("late_abort_a");

  // Removed right after its final key item, and 60 cycles after it
  victim = add_frame(4, 1, add_time(stamp, 4000 * NS_FRAC), 0, 64, 1 << 30);
  make_late(victim, -(1 << 30) + 5);
  wait (frames[victim].key_sent != 0);
  remove_frame(4, victim);
  victim = add_frame(4, 1, add_time(stamp, 6000 * NS_FRAC), 0, 64, 1 << 30);
  make_late(victim, -(1 << 30) + 5, 1);
  wait (frames[victim].key_sent != 0);
  repeat (60) @(posedge clk);
  remove_frame(4, victim);
  void'(add_frame(4, 1, add_time(stamp, 8000 * NS_FRAC), 0, 64, 10));
  make_late(frame_count - 1, -5);
  drain("late_abort_b");

  // Every context taken, a late token waiting in the unit with its key
  // behind it, then the removals of all of them
  for (int i = 0; i < ets_checker_pkg::CTX_DEPTH; i++) begin
    blockers[i] = add_frame(4, 1, add_time(stamp, (10000 + i * 100) * NS_FRAC), 0, 64, 1 << 30);
    make_late(blockers[i], -(1 << 30) + 5);
  end
  wait (frames[blockers[ets_checker_pkg::CTX_DEPTH-1]].started);
  repeat (60) @(posedge clk);
  waiting = add_frame(4, 1, add_time(stamp, 11000 * NS_FRAC), 0, 64, 1 << 30);
  make_late(waiting, -(1 << 30) + 5);
  wait (frames[waiting].key_sent != 0);
  repeat (10) @(posedge clk);
  if (frames[waiting].started) begin
    errors++;
    $error("late_abort: a token was taken with every context in use");
  end
  remove_frame(4, waiting);
  for (int i = ets_checker_pkg::CTX_DEPTH - 1; i >= 0; i--) remove_frame(4, blockers[i]);
  void'(add_frame(4, 1, add_time(stamp, 12000 * NS_FRAC), 0, 64, 5));
  make_late(frame_count - 1, -1);
  drain("late_abort_c");
  repeat (4) @(posedge clk);
  if (removals_done[4] - done_before != ets_checker_pkg::CTX_DEPTH + 4) begin
    errors++;
    $error("late_abort: %0d removals reported, expected %0d", removals_done[4] - done_before,
           ets_checker_pkg::CTX_DEPTH + 4);
  end
  by_slot[4].delete();
  finish_case("late_abort", errors_at_start);
endtask

// Every port at 10 Gb/s line rate with back-to-back 64-byte frames, every
// frame with a late key: tokens arrive one frame time (67.2 ns) apart, the
// key item with the end offer or up to 20 cycles before it, and every
// frame hits a stream. No token may wait for a context or for the unit
// for long, and the backlog must not grow.
task automatic case_late_burst(int frames_per_port);
  localparam real FRAME_CYCLES = 84.0 * 0.8 / 1.876172608;
  localparam int TAKE_BOUND = 40;
  int errors_at_start = errors;
  int checked_at_start = bins_checked;
  int expected_updates = 0;
  ets_time_t stamp[NUM_PORTS];
  longint start_cycle = cycle + 10;
  longint worst_wait = 0;
  longint last_due = 0;
  int first_id = frame_count;
  $display("case late_burst: %0d late-key frames on each port at 10 Gb/s line rate",
           frames_per_port);
  stream_frame.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_time_t base = make_time($urandom_range(0, 1000), $urandom_range(0, 999_999_999));
    random_list(p, 0, 10000 + 1000 * p);
    set_view(p, 1'b1, base, 10000 + 1000 * p);
    set_byte_time(p, BYTE_TIME_10G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, $urandom_range(0, 200));
    stamp[p] = add_time(base, longint'($urandom_range(0, 100000)) * NS_FRAC);
  end
  for (int i = 0; i < frames_per_port; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int stream_id = 1000 + i * NUM_PORTS + p;
      int id = add_frame(p, 2, stamp[p], $urandom_range(0, 7), 64, 25, '0, stream_id,
                         $urandom_range(0, 12));
      frames[id].start_due = start_cycle + longint'(i * FRAME_CYCLES) + p;
      last_due = frames[id].start_due;
      make_late(id, $urandom_range(0, 3) == 0 ? -$urandom_range(2, 20) : -1);
      stream_frame[stream_id] = id;
      if (frames[id].bin >= 0) expected_updates++;
      stamp[p] = add_time(stamp[p], 84 * longint'(BYTE_TIME_10G));
    end
  end
  drain("late_burst");
  for (int i = first_id; i < frame_count; i++) begin
    if (frames[i].taken - frames[i].start_due > worst_wait)
      worst_wait = frames[i].taken - frames[i].start_due;
  end
  $display("  last token due %0d cycles after the start, all headers %0d cycles after it",
           last_due - start_cycle, cycle - last_due);
  $display("  worst wait of a token from its arrival to its take: %0d cycles", worst_wait);
  if (worst_wait > TAKE_BOUND) begin
    errors++;
    $error("late_burst: a token waited %0d cycles, bound %0d", worst_wait, TAKE_BOUND);
  end
  if (bins_checked - checked_at_start != expected_updates) begin
    errors++;
    $error("late_burst: %0d bins checked, %0d stream updates expected",
           bins_checked - checked_at_start, expected_updates);
  end
  stream_frame.delete();
  report_verdicts(first_id);
  finish_case("late_burst", errors_at_start);
endtask

// Every port fills its contexts with late-key frames whose keys are in and
// whose ends come later, with frames that carry their keys in the token
// queued behind them. Each late end then frees a context for such a token,
// so end takes and start takes with stream lookups come in long runs. The
// arbiter must leave the stream table a free cycle after 32 lookups in a
// row.
task automatic case_lookup_run(int frames_per_port);
  int errors_at_start = errors;
  ets_time_t stamp[NUM_PORTS];
  int full_cycles = 0;
  int longest = 0;
  int run = 0;
  int start_longest = 0;
  bit running = 1'b1;
  bit starting = 1'b1;
  $display("case lookup_run: %0d frames queued on each port, late keys in groups of four",
           frames_per_port);
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_time_t base = make_time($urandom_range(0, 1000), $urandom_range(0, 999_999_999));
    random_list(p, 0, 20000);
    set_view(p, 1'b1, base, 20000);
    set_byte_time(p, BYTE_TIME_10G);
    for (int c = 0; c < NUM_CLASSES; c++) set_guard(p, c, 100);
    stamp[p] = add_time(base, longint'($urandom_range(0, 100000)) * NS_FRAC);
  end
  // Every context free and four tokens with their keys on every port, so
  // start takes come in a long run
  fork
    begin
      int start_run = 0;
      while (starting) begin
        @(posedge clk);
        start_run = st_if.lookup_valid ? start_run + 1 : 0;
        if (start_run > start_longest) start_longest = start_run;
      end
    end
  join_none
  for (int i = 0; i < ets_checker_pkg::CTX_DEPTH; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      void'(add_frame(p, 2, stamp[p], $urandom_range(0, 7), 64, 0));
      stamp[p] = add_time(stamp[p], 84 * longint'(BYTE_TIME_10G));
    end
  end
  drain("lookup_run_a");
  starting = 1'b0;
  $display("  start tokens alone: longest run of lookups %0d", start_longest);
  if (start_longest < 16 || start_longest >= ets_checker_pkg::LOOKUP_RUN) begin
    errors++;
    $error("lookup_run: longest run of start lookups %0d, expected 16 to %0d", start_longest,
           ets_checker_pkg::LOOKUP_RUN - 1);
  end

  for (int i = 0; i < frames_per_port; i++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit late = (i / ets_checker_pkg::CTX_DEPTH) % 2 == 0;
      int id = add_frame(p, 2, stamp[p], $urandom_range(0, 7), 64, late ? 80 : 0);
      if (late) make_late(id, -60);
      stamp[p] = add_time(stamp[p], 84 * longint'(BYTE_TIME_10G));
    end
  end
  fork
    while (running) begin
      @(posedge clk);
      run = st_if.lookup_valid ? run + 1 : 0;
      if (run > longest) longest = run;
      if (run != 0 && u_dut.key_lookup) full_cycles++;
    end
  join_none
  drain("lookup_run");
  running = 1'b0;
  $display("  longest run of lookups %0d, %0d lookups of late keys inside runs", longest,
           full_cycles);
  if (longest < 8 || longest >= ets_checker_pkg::LOOKUP_RUN || full_cycles == 0) begin
    errors++;
    $error("lookup_run: runs of lookups of both kinds up to %0d, expected 8 to %0d", longest,
           ets_checker_pkg::LOOKUP_RUN - 1);
  end
  finish_case("lookup_run", errors_at_start);
endtask

// Early alarm of error frames, with and without a complete context
task automatic case_error_alarm();
  int errors_at_start = errors;
  ets_time_t base = make_time(850, 0);
  int id;
  longint rise;
  int held;
  $display("case error_alarm: early alarm of end descriptors with error flags");
  simple_port(4, base);

  // Open gate, so frame_error is the only kind
  reset_latency();
  for (int i = 0; i < 8; i++) begin
    id = add_frame(4, 1, add_time(base, (i * 10000 + 1000) * NS_FRAC), 0, 64, 60,
                   ets_rx_errors_t'(1 << (i % 5)));
    expect_verdict(id, 1'b1, "error frame in an open gate");
    drain("error_alarm_a");
  end
  report_latency("error frames, context complete before the end descriptor");

  // Context not complete at the offer: the early write comes long before the verdict
  reset_latency();
  for (int i = 0; i < 8; i++) begin
    id = add_frame(4, 1, add_time(base, (100000 + i * 10000 + 1000) * NS_FRAC), 0, 6 + i, 0,
                   i < 4 ? 8'h03 : 8'h02);
    drain("error_alarm_b");
  end
  report_latency("error runts, end descriptor right behind the start token");

  // Both kinds of frame at once, and a gate-closed error frame
  reset_latency();
  id = add_frame(4, 1, add_time(base, 200000 * NS_FRAC), 0, 64, 0, 8'h01);
  id = add_frame(4, 1, add_time(base, 205000 * NS_FRAC), 0, 64, 0, 8'h00);
  id = add_frame(4, 1, add_time(base, 210000 * NS_FRAC), 0, 64, 0, 8'h04);
  id = add_frame(4, 1, add_time(base, 211000 * NS_FRAC), 0, 12, 0, 8'h02);
  drain("error_alarm_c");
  report_latency("error frames mixed with a gate-closed frame");

  // Back-to-back runts with a hold of 0: offers wait for the buffer, and
  // each must give one early write only
  cfg_if.alarm_hold = 32'd0;
  held = held_error_offers;
  for (int i = 0; i < 6; i++) begin
    id = add_frame(4, 1, add_time(base, (300000 + i * 100) * NS_FRAC), 0, 8 + i, 0, 8'h02);
  end
  drain("error_alarm_d");
  $display("  back-to-back runts: error offers held for %0d cycles", held_error_offers - held);
  if (held_error_offers == held) begin
    errors++;
    $error("error_alarm: no error offer was held, so the case tests nothing");
  end

  // Clear after the early write: the alarm drops and the verdict writes no
  // second pulse
  cfg_if.alarm_hold = 32'd1000;
  id = add_frame(4, 1, add_time(base, 400000 * NS_FRAC), 0, 10, 0, 8'h02);
  wait (alarm[4]);
  rise = cycle;
  @(posedge clk);
  cfg_if.alarm_clear[4] <= 1'b1;
  @(posedge clk);
  cfg_if.alarm_clear[4] <= 1'b0;
  @(posedge clk);
  if (alarm[4]) begin
    errors++;
    $error("error_alarm: clear did not drop the early alarm");
  end
  fork
    begin
      while (!frames[id].done) @(posedge clk);
      repeat (8) @(posedge clk);
    end
    begin
      do @(posedge clk); while (!alarm[4]);
      errors++;
      $error("error_alarm: verdict wrote a second alarm %0d cycles after the early write",
             cycle - rise);
    end
  join_any
  disable fork;
  $display("  no second pulse from the verdict of the cleared error frame");
  drain("error_alarm_e");
  cfg_if.alarm_clear[4] <= 1'b1;
  @(posedge clk);
  cfg_if.alarm_clear[4] <= 1'b0;
  cfg_if.alarm_hold = 32'd20;
  repeat (40) @(posedge clk);
  finish_case("error_alarm", errors_at_start);
endtask

task automatic run_cases();
  case_last_bit();
  case_guard_byte();
  case_boundaries();
  case_first_bit();
  case_unscheduled();
  case_hold();
  case_straddle();
  case_straddle_ports();
  case_straddle_burst();
  case_commit_in_frame();
  case_abort();
  case_bank_release();
  case_withdraw();
  case_alarm();
  case_latency();
  case_error_alarm();
  case_late_key_latency();
  case_late_stream();
  case_late_abort();
  case_late_burst(100);
  case_lookup_run(40);
  case_far_elapsed();
  case_full_rate(200);
  case_stream_bins(60);
  case_random_switch(60);
  case_epoch_step();
  case_epoch_carry();
  case_reset(3);
  case_reset(45);
endtask
