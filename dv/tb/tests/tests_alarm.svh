// Alarm latency tests

localparam int ALARM_WAIT_CYCLES = 400;
localparam int ALARM_IDLE_BYTES = 12;

int alarm_frames_made;
int alarm_late_total;
int alarm_measured_total;
int alarm_missing_total;
longint alarm_worst_total = -1;
string alarm_worst_where;
string alarm_case_order[$];
longint alarm_case_worst[string];
int alarm_case_worst_length[string];
int alarm_case_frames[string];
int alarm_case_late[string];

// Untagged frame with a local EtherType, a numbered payload and its FCS
function automatic ets_frame alarm_frame(int port, int length, int start_lane);
  ets_frame frame = new();
  byte unsigned bytes[$];
  frame.port = port;
  frame.start_lane = start_lane;
  frame.idle_bytes = ALARM_IDLE_BYTES;
  frame.index = alarm_frames_made++;
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h02, 8'(port), 8'h88, 8'hB5};
  for (int b = 3; b >= 0; b--) bytes.push_back(8'(frame.index >> (8 * b)));
  while (bytes.size() < length - 4) bytes.push_back(8'($urandom));
  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Length residue that puts the last byte in a lane. /S/ and seven preamble
// and SFD bytes fill one word, so data byte i lands in lane (start + i) % 8.
function automatic int alarm_residue(int start_lane, int last_lane);
  return ((last_lane - start_lane + 1) % 8 + 8) % 8;
endfunction

// Frame lengths with the last byte in lane 7: the shortest, the last at or
// under the snap length, the first over it and long frames, 1,024 to 1,044
// bytes at snap 256
function automatic void alarm_lane7_lengths(int snap, int start_lane, ref int lengths[$]);
  int residue = alarm_residue(start_lane, 7);
  int picked[$];
  lengths.delete();
  picked.push_back(64 + residue);
  picked.push_back(residue == 0 ? snap : snap - 8 + residue);
  picked.push_back(residue == 0 ? snap + 8 : snap + residue);
  picked.push_back(1024 + residue);
  if (snap == 256) begin
    picked.push_back(1032 + residue);
    if (1040 + residue <= 1044) picked.push_back(1040 + residue);
  end
  picked.sort();
  foreach (picked[i]) begin
    if (picked[i] < 64) continue;
    if (lengths.size() > 0 && lengths[lengths.size()-1] == picked[i]) continue;
    lengths.push_back(picked[i]);
  end
endfunction

// Close every class on a port
task automatic alarm_close_port(int port, output bit ok, input bit wait_switch = 1);
  logic [7:0] gates[$] = '{8'h00, 8'h00};
  int unsigned intervals[$] = '{500, 500};
  ets_time_t zero = '0;
  load_schedule(port, gates, intervals, 1, 1_000_000, zero, zero, ok, wait_switch);
endtask

// Bring the ports up with one-cycle alarm pulses and every class closed on the sending ports
task automatic alarm_start(logic [NUM_PORTS-1:0] ports, logic [NUM_PORTS-1:0] gigabit, int snap,
                           logic [NUM_PORTS-1:0] closed, output bit ok);
  bit step_ok;
  bring_up(ports, gigabit, snap, ok);
  if (!ok) return;
  host.set("ALARM_HOLD", 0, ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!closed[p]) continue;
    alarm_close_port(p, step_ok, 0);
    ok &= step_ok;
  end
  wait_switched(closed);
  $display("[%0t] snap %0d bytes, ports %b up, %b at 1 Gb/s, every class closed on %b, limit %0d ps", $time, snap,
           ports, gigabit, closed, ALARM_LIMIT_PS);
endtask

// Tally one alarm under its case
function automatic void alarm_note(ets_frame frame, longint latency_ps, string label);
  string key = $sformatf("%s, /S/ lane %0d", label, frame.start_lane);
  int last_lane = (frame.start_lane + frame.length() - 1) % 8;
  if (!alarm_case_frames.exists(key)) begin
    alarm_case_order.push_back(key);
    alarm_case_worst[key] = -1;
    alarm_case_worst_length[key] = 0;
    alarm_case_frames[key] = 0;
    alarm_case_late[key] = 0;
  end
  if (frame.last_lane != last_lane)
    fail($sformatf("port %0d frame %0d: last byte in lane %0d, %0d expected", frame.port, frame.index,
                   frame.last_lane, last_lane));
  alarm_case_frames[key]++;
  alarm_measured_total++;
  $display("[%0t] %s, port %0d, %0d bytes, last byte in lane %0d: %s", $time, key, frame.port, frame.length(),
           frame.last_lane, alarm_text(latency_ps));
  if (latency_ps < 0) alarm_missing_total++;
  if (alarm_late(latency_ps)) begin
    alarm_late_total++;
    alarm_case_late[key]++;
    fail($sformatf("%s, port %0d, %0d bytes: %s after the last byte", key, frame.port, frame.length(),
                   alarm_text(latency_ps)));
  end
  if (latency_ps > alarm_case_worst[key]) begin
    alarm_case_worst[key] = latency_ps;
    alarm_case_worst_length[key] = frame.length();
  end
  if (latency_ps > alarm_worst_total) begin
    alarm_worst_total = latency_ps;
    alarm_worst_where = $sformatf("%s, port %0d, %0d bytes", key, frame.port, frame.length());
  end
endfunction

// Send frames that start together, at most one a port, and measure each alarm
task automatic alarm_round(ets_frame frames[$], bit align, string label);
  longint rise_before[NUM_PORTS];
  longint start;
  bit risen;
  foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
  @(posedge core_clk);
  if (align) foreach (pcs[p]) pcs[p].align_valid = 1;
  foreach (rise_before[p]) rise_before[p] = alarm_rise_ps[p];
  foreach (frames[i]) begin
    board.add(frames[i]);
    pcs[frames[i].port].to_send.put(frames[i]);
  end
  foreach (frames[i]) while (!frames[i].done) @(posedge core_clk);

  // Wait for every alarm, and long enough past the limit to see a late one
  start = core_cycles;
  do begin
    @(posedge core_clk);
    risen = 1;
    foreach (frames[i]) risen &= alarm_rise_ps[frames[i].port] != rise_before[frames[i].port];
  end while (!risen && core_cycles - start < ALARM_WAIT_CYCLES);
  foreach (frames[i]) begin
    int port = frames[i].port;
    alarm_note(frames[i], alarm_latency_ps(port, rise_before[port], frames[i].last_sim_ps), label);
  end
endtask

// Print the worst alarm of each case and check target 4 over them all
task automatic alarm_report(string what, int expected);
  foreach (alarm_case_order[i]) begin
    string key = alarm_case_order[i];
    $display("%s: %0d frames, worst %s with %0d bytes, %0d late", key, alarm_case_frames[key],
             alarm_text(alarm_case_worst[key]), alarm_case_worst_length[key], alarm_case_late[key]);
  end
  $display("target 4, %s: worst %s (%s), limit %0d ps", what, alarm_text(alarm_worst_total), alarm_worst_where,
           ALARM_LIMIT_PS);
  expect_true(alarm_late_total == 0 && alarm_measured_total == expected, $sformatf(
              "target 4, %s: %0d of %0d alarms later than 64 core cycles, %0d missing, worst %.1f cycles", what,
              alarm_late_total, alarm_measured_total, alarm_missing_total, alarm_cycles(alarm_worst_total)));
endtask

// 1 Gb/s, last byte in lane 7, /S/ in every lane, on port 0 alone
task automatic test_alarm_lane7_one(int snap);
  bit ok;
  int lengths[$];
  int sent = 0;
  alarm_start(8'h01, 8'h01, snap, 8'h01, ok);
  if (!ok) return;
  for (int lane = 0; lane < 8; lane++) begin
    alarm_lane7_lengths(snap, lane, lengths);
    foreach (lengths[i]) begin
      ets_frame frames[$];
      frames.push_back(alarm_frame(0, lengths[i], lane));
      alarm_round(frames, 1'b0, $sformatf("1 Gb/s, snap %0d, one port", snap));
      sent++;
    end
  end
  settle("gate verdicts of every frame");
  alarm_report($sformatf("1 Gb/s, snap %0d, last byte in lane 7, one port", snap), sent);
endtask

// 1 Gb/s, last byte in lane 7, /S/ in every lane, all eight ports in the same rx cycle
task automatic test_alarm_lane7_all(int snap);
  bit ok;
  int lengths[$];
  int sent = 0;
  alarm_start(8'hFF, 8'hFF, snap, 8'hFF, ok);
  if (!ok) return;
  for (int lane = 0; lane < 8; lane++) begin
    alarm_lane7_lengths(snap, lane, lengths);
    foreach (lengths[i]) begin
      ets_frame frames[$];
      for (int p = 0; p < NUM_PORTS; p++) frames.push_back(alarm_frame(p, lengths[i], lane));
      alarm_round(frames, 1'b1, $sformatf("1 Gb/s, snap %0d, eight ports", snap));
      sent += NUM_PORTS;
    end
  end
  settle("gate verdicts of every frame");
  alarm_report($sformatf("1 Gb/s, snap %0d, last byte in lane 7, eight ports at once", snap), sent);
endtask

// Four pairs and every port requesting: each case runs two rounds, in which
// the even ports send new sources into closed gates and the odd ports the
// copies of the round before, late against a 50 ns maximum. The second round
// of a case has every frame of the same length and /S/ lane.
task automatic test_alarm_lane7_busy(int snap);
  bit ok;
  int lengths[$];
  int sent = 0;
  int copies = 0;
  ets_frame previous[NUM_PORTS / 2];
  if (!xtap_present()) return;
  alarm_start(8'hFF, 8'hFF, snap, 8'h55, ok);
  if (!ok) return;
  xtap_model_start();
  for (int p = 0; p < NUM_PORTS; p += 2) set_pair(p / 2, 1, p, p + 1, 0, 50, 1_000_000, ok);
  for (int lane = 0; lane <= 8; lane++) begin
    if (lane < 8) alarm_lane7_lengths(snap, lane, lengths);
    else lengths = '{0};
    foreach (lengths[i]) begin
      for (int repeat_index = 0; repeat_index < (lane < 8 ? 2 : 1); repeat_index++) begin
        ets_frame frames[$];
        for (int p = 0; p < NUM_PORTS; p += 2) begin
          if (previous[p/2] != null) begin
            ets_frame copy = previous[p/2].copy();
            copy.port = p + 1;
            copy.index = alarm_frames_made++;
            frames.push_back(copy);
            copies++;
          end
          previous[p/2] = null;
          if (lane < 8) begin
            previous[p/2] = alarm_frame(p, lengths[i], lane);
            frames.push_back(previous[p/2]);
          end
        end
        alarm_round(frames, 1'b1, $sformatf("1 Gb/s, snap %0d, four pairs", snap));
        sent += frames.size();
      end
    end
  end
  settle("gate and cross-tap verdicts with every port requesting");
  xtap_predictor.report();
  expect_true(ets_dpi_xtap_count(1) == copies, $sformatf("every copy late by the model (%0d of %0d)",
                                                         ets_dpi_xtap_count(1), copies));
  alarm_report($sformatf("1 Gb/s, snap %0d, last byte in lane 7, four pairs, every port requesting", snap), sent);
endtask

// 10 Gb/s, snap 256, every /S/ lane against every last lane, on port 0 alone
task automatic test_alarm_10g_snap256();
  bit ok;
  int sent = 0;
  alarm_start(8'h01, 8'h00, 256, 8'h01, ok);
  if (!ok) return;
  for (int lane = 0; lane < 8; lane++) begin
    for (int last = 0; last < 8; last++) begin
      int residue = alarm_residue(lane, last);
      int lengths[3] = '{64 + residue, 256 + (residue == 0 ? 8 : residue), 1024 + residue};
      foreach (lengths[i]) begin
        ets_frame frames[$];
        frames.push_back(alarm_frame(0, lengths[i], lane));
        alarm_round(frames, 1'b0, "10 Gb/s, snap 256, one port");
        sent++;
      end
    end
  end
  settle("gate verdicts of every frame");
  alarm_report("10 Gb/s, snap 256, last byte in every lane, one port", sent);
endtask

// Frames of alarm_1g and xtap_alarm_1g at snap 256: on port p each /S/ lane
// sends one frame just over the snap with its last byte in lane (lane + shift) % 8,
// so the ports together take every pair of lanes. Every long_step-th /S/ lane
// from the shift also sends a long frame with its last byte in lane 7.
function automatic void alarm_snap256_frames(int port, int lane_shift, int long_step, ref ets_frame frames[$]);
  frames.delete();
  for (int lane = 0; lane < 8; lane++) begin
    int residue = alarm_residue(lane, (lane + lane_shift) % 8);
    frames.push_back(alarm_frame(port, 256 + (residue == 0 ? 8 : residue), lane));
    if ((lane - lane_shift + 8) % long_step == 0)
      frames.push_back(alarm_frame(port, 1024 + alarm_residue(lane, 7), lane));
  end
endfunction

// alarm_1g at snap 256 with /S/ in every lane, each port in turn
task automatic test_alarm_1g_snap256();
  bit ok;
  int sent = 0;
  alarm_start(8'hFF, 8'hFF, 256, 8'hFF, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_frame frames[$];
    alarm_snap256_frames(p, p, 8, frames);
    foreach (frames[i]) begin
      ets_frame one[$];
      one.push_back(frames[i]);
      alarm_round(one, 1'b0, "1 Gb/s, snap 256");
      sent++;
    end
  end
  settle("gate verdicts of every frame");
  alarm_report("1 Gb/s, snap 256, /S/ in every lane, each port alone", sent);
endtask

// xtap_alarm_1g at snap 256 with /S/ in every lane: each source, then its copy
task automatic test_xtap_alarm_1g_snap256();
  bit ok;
  int sent = 0;
  int copies = 0;
  if (!xtap_present()) return;
  alarm_start(8'hFF, 8'hFF, 256, 8'h55, ok);
  if (!ok) return;
  xtap_model_start();
  for (int p = 0; p < NUM_PORTS; p += 2) set_pair(p / 2, 1, p, p + 1, 0, 50, 1_000_000, ok);
  for (int p = 0; p < NUM_PORTS; p += 2) begin
    ets_frame frames[$];
    alarm_snap256_frames(p, p / 2, 4, frames);
    foreach (frames[i]) begin
      ets_frame one[$];
      ets_frame copy = frames[i].copy();
      copy.port = p + 1;
      copy.index = alarm_frames_made++;
      one.push_back(frames[i]);
      alarm_round(one, 1'b0, "1 Gb/s, snap 256, source");
      one.delete();
      one.push_back(copy);
      alarm_round(one, 1'b0, "1 Gb/s, snap 256, sink");
      sent += 2;
      copies++;
    end
  end
  settle("gate verdicts on sources and cross-tap verdicts on sinks");
  xtap_predictor.report();
  expect_true(ets_dpi_xtap_count(1) == copies, $sformatf("every copy late by the model (%0d of %0d)",
                                                         ets_dpi_xtap_count(1), copies));
  alarm_report("1 Gb/s, snap 256, /S/ in every lane, four pairs", sent);
endtask

// Run the test called name if this group has it
task automatic run_tests_alarm(string name, inout bit found);
  found = 1'b1;
  case (name)
    "alarm_lane7_one_64": test_alarm_lane7_one(64);
    "alarm_lane7_one_128": test_alarm_lane7_one(128);
    "alarm_lane7_one_192": test_alarm_lane7_one(192);
    "alarm_lane7_one_256": test_alarm_lane7_one(256);
    "alarm_lane7_all_64": test_alarm_lane7_all(64);
    "alarm_lane7_all_128": test_alarm_lane7_all(128);
    "alarm_lane7_all_192": test_alarm_lane7_all(192);
    "alarm_lane7_all_256": test_alarm_lane7_all(256);
    "alarm_lane7_busy_64": test_alarm_lane7_busy(64);
    "alarm_lane7_busy_128": test_alarm_lane7_busy(128);
    "alarm_lane7_busy_192": test_alarm_lane7_busy(192);
    "alarm_lane7_busy_256": test_alarm_lane7_busy(256);
    "alarm_10g_snap256": test_alarm_10g_snap256();
    "alarm_1g_snap256": test_alarm_1g_snap256();
    "xtap_alarm_1g_snap256": test_xtap_alarm_1g_snap256();
    default: found = 1'b0;
  endcase
endtask
