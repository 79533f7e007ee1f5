// Alarm latency at a late stream key and at a near switch

localparam int LATE_KEY_IPV6_TCP = 0;
localparam int LATE_KEY_IPV4_UDP = 1;
localparam int LATE_KEY_RUNT = 2;
localparam int LATE_KEY_EARLY = 3;
localparam int LATE_KEY_KINDS = 4;
localparam int NEAR_SWITCH_WAIT_CYCLES = 3000;
localparam int NEAR_SWITCH_POLLS = 4000;

longint near_switch_lead_ps[8];

// Named kinds of late-key frames, with their base lengths
function automatic string late_key_name(int kind);
  case (kind)
    LATE_KEY_IPV6_TCP: return "IPv6/TCP, two tags, ports past the end";
    LATE_KEY_IPV4_UDP: return "IPv4 with 40 option bytes/UDP, two tags, UDP header past the end";
    LATE_KEY_RUNT: return "IPv6/UDP runt, two tags, cut in the addresses";
    default: return "IPv6/TCP, two tags, key complete before the end";
  endcase
endfunction

function automatic int late_key_base_length(int kind);
  case (kind)
    LATE_KEY_RUNT: return 56;
    LATE_KEY_EARLY: return 128;
    default: return 64;
  endcase
endfunction

// Frame with two tags and an IP header, cut at its length, with its FCS
function automatic ets_frame late_key_frame(int port, int kind, int length, int start_lane);
  ets_frame frame = new();
  byte unsigned bytes[$];
  bit ipv6 = kind != LATE_KEY_IPV4_UDP;
  byte unsigned addresses[8] = '{8'd10, 8'd0, 8'd0, 8'(alarm_frames_made), 8'd10, 8'd0, 8'd1, 8'(port)};
  byte unsigned protocol = (kind == LATE_KEY_IPV6_TCP || kind == LATE_KEY_EARLY) ? 8'd6 : 8'd17;
  frame.port = port;
  frame.start_lane = start_lane;
  frame.idle_bytes = ALARM_IDLE_BYTES;
  frame.index = alarm_frames_made++;
  frame.tags = 2;
  frame.vid = 12'h123;
  frame.pcp = 5;

  // Add addresses and the two tags
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h00, 8'h07, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h03, 8'(port)};
  bytes.push_back(8'h88);
  bytes.push_back(8'hA8);
  bytes.push_back(8'hA1);
  bytes.push_back(8'h23);
  bytes.push_back(8'h81);
  bytes.push_back(8'h00);
  bytes.push_back(8'h44);
  bytes.push_back(8'h56);

  // Add the IP header
  if (ipv6) begin
    bytes.push_back(8'h86);
    bytes.push_back(8'hDD);
    bytes.push_back(8'h60);
    repeat (3) bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h40);
    bytes.push_back(protocol);
    bytes.push_back(8'd64);
    for (int b = 0; b < 16; b++) bytes.push_back(b == 0 ? 8'h20 : b == 15 ? 8'(frame.index) : 8'(b));
    for (int b = 0; b < 16; b++) bytes.push_back(b == 0 ? 8'h20 : b == 15 ? 8'(port) : 8'(16 + b));
  end else begin
    bytes.push_back(8'h08);
    bytes.push_back(8'h00);
    bytes.push_back(8'h4F);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'd96);
    bytes.push_back(8'(frame.index >> 8));
    bytes.push_back(8'(frame.index));
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'd64);
    bytes.push_back(protocol);
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    foreach (addresses[i]) bytes.push_back(addresses[i]);
    repeat (40) bytes.push_back(8'h01);
  end

  // Add the transport ports and a numbered payload
  bytes.push_back(8'h13);
  bytes.push_back(8'h88);
  bytes.push_back(8'h01);
  bytes.push_back(8'h3F);
  while (bytes.size() < length - 4) bytes.push_back(8'(bytes.size()));
  while (bytes.size() > length - 4) void'(bytes.pop_back());

  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Frames keyed by IP five-tuple whose key is complete only at the frame's
// end, /S/ in every lane, every class closed. At 1 Gb/s the last byte is in
// lane 7, and at 10 Gb/s in every lane on one port, because there the lane
// of /T/ sets the front end's write latency, or in lanes 6 and 7 on all
// eight ports at once.
task automatic test_alarm_late_key(bit gigabit, bit every_port);
  bit ok;
  int sent = 0;
  int last_lanes = gigabit ? 1 : every_port ? 2 : 8;
  logic [NUM_PORTS-1:0] ports = every_port ? '1 : 8'h01;
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  string where = every_port ? "eight ports at once" : "port 0";
  if (!stream_table_present()) return;
  alarm_start(ports, gigabit ? ports : '0, 64, ports, ok);
  if (!ok) return;
  stream_model_start();
  for (int p = 0; p < NUM_PORTS && ok; p++) if (ports[p]) set_key_mode(p, 1'b1, ok);
  if (!ok) return;
  $display("[%0t] %s, %s keyed by five-tuple, last byte in lanes %0d to 7", $time, rate, where, 8 - last_lanes);

  // Send each kind from every start lane
  for (int kind = 0; kind < LATE_KEY_KINDS; kind++) begin
    for (int lane = 0; lane < 8; lane++) begin
      for (int last = 8 - last_lanes; last < 8; last++) begin
        ets_frame frames[$];
        int length = late_key_base_length(kind) + alarm_residue(lane, last);
        for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) frames.push_back(late_key_frame(p, kind, length, lane));
        alarm_round(frames, every_port, $sformatf("%s, %s, %s", rate, where, late_key_name(kind)));
        sent += frames.size();
      end
    end
  end

  settle("gate, stream and error verdicts of every frame");
  stream_predictor.report();
  alarm_report($sformatf("%s, %s, five-tuple key complete at the frame's end", rate, where), sent);
endtask

// Schedule writes of a commit, up to its change time
task automatic near_switch_write(int port, int index, output bit ok);
  logic [7:0] gates[$] = '{8'h00, 8'h00};
  int unsigned intervals[$];
  ok = 1;
  if (index % 2 == 0) intervals = '{300, 700};
  else intervals = '{500, 500};
  foreach (gates[i]) begin
    host.set(host.port_reg(port, "GCL_ENTRY"), 32'(i) | (32'(gates[i]) << 8), ok);
    host.set(host.port_reg(port, "GCL_INTERVAL"), intervals[i], ok);
    ets_dpi_gcl_entry(port, 1, i, gates[i], intervals[i]);
  end
  host.set(host.port_reg(port, "SCHED_BASE_FRAC"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_NS"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_LO"), 0, ok);
  host.set(host.port_reg(port, "SCHED_BASE_SEC_HI"), 0, ok);
  host.set(host.port_reg(port, "SCHED_NUMERATOR"), 1000, ok);
  host.set(host.port_reg(port, "SCHED_DENOMINATOR"), 1_000_000_000, ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), gates.size(), ok);
endtask

// Place the change time ahead of master time and pulse COMMIT. The pulse
// time is taken when the write's response returns, and the status that the
// commit must end with follows from the lead over the master time read.
task automatic near_switch_pulse(int port, int unsigned ahead_ns, output ets_time_t change,
                                 output longint pulse_ps, output longint pulse_cycle, output int expected,
                                 output bit ok);
  ets_key_t now;
  longint unsigned ns;
  ok = 1;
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
  pulse_ps = $time;
  pulse_cycle = core_cycles;
endtask

// Poll SCHED_STATUS without a pause until BUSY falls. The commit showed
// between the ends of the last two reads.
task automatic near_switch_poll(int port, output logic [31:0] status, output longint busy_ps,
                                output longint idle_ps, output bit ok);
  int polls = 0;
  busy_ps = $time;
  do begin
    idle_ps = $time;
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    if (status[4]) busy_ps = $time;
    polls++;
  end while (ok && status[4] && polls < NEAR_SWITCH_POLLS);
  idle_ps = $time;
  ok &= !status[4];
endtask

// Check a commit's status against the one expected. Hand an accepted commit
// to the model and wait for its switch. A refused one leaves the old list.
task automatic near_switch_accept(int port, ets_time_t change, logic [31:0] status, int expected, output bit ok);
  int unsigned cycle;
  int polls = 0;
  ok = expected >= 0 && status[3:0] == 4'(expected);
  expect_true(ok, $sformatf("port %0d commit with change time %0d.%09d: status %0d, expected %0d", port, change.sec,
                            change.ns, status[3:0], expected));
  if (!ok || expected != ST_OK) return;
  void'(ets_dpi_cycle_status(1000, 1_000_000_000, cycle));
  void'(ets_dpi_gcl_commit(port, 2, cycle, 0, 0, 0, change.sec, change.ns, 0));
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, 0);
  while (ok && status[5] && polls < 1000) begin
    repeat (100) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    polls++;
  end
  ok &= !status[5];
  if (!ok) fail($sformatf("port %0d did not switch after its commit", port));
endtask

// Lane of a sweep frame's last byte: lane 7 at 1 Gb/s, and at 10 Gb/s a
// different lane for each /S/ lane, because there the last lane sets the
// front end's write latency
function automatic int near_switch_last_lane(int port, int start_lane);
  return pcs[port].gigabit ? 7 : (3 * start_lane) % 8;
endfunction

// Send one frame with the next valid word, and note when it was handed over
task automatic near_switch_send(ets_frame frame, output longint put_ps);
  pcs[frame.port].align_valid = 1;
  put_ps = $time;
  board.add(frame);
  pcs[frame.port].to_send.put(frame);
endtask

// Wait for a frame's last byte and its alarm, and return the latency or -1
task automatic near_switch_alarm(ets_frame frame, longint rise_before, output longint latency_ps);
  longint start;
  while (!frame.done) @(posedge core_clk);
  start = core_cycles;
  while (alarm_rise_ps[frame.port] == rise_before && core_cycles - start < NEAR_SWITCH_WAIT_CYCLES)
    @(posedge core_clk);
  latency_ps = alarm_latency_ps(frame.port, rise_before, frame.last_sim_ps);
endtask

// Print a frame's first bit and last byte against the change time and
// T_switch, in ns after the change time
function automatic void near_switch_times(ets_frame frame, ets_time_t change);
  longint unsigned switch_sec;
  int unsigned switch_ns;
  int unsigned switch_frac;
  longint first_ns;
  longint switch_from_change;
  longint byte_ns = frame.port < NUM_PORTS && pcs[frame.port].gigabit ? 8 : 1;
  ets_dpi_switch_time(frame.port, switch_sec, switch_ns, switch_frac);
  first_ns = (longint'(frame.arrival_sec) - longint'(change.sec)) * 1_000_000_000
      + longint'(frame.arrival_ns) - longint'(change.ns) - 7 * byte_ns;
  switch_from_change = (longint'(switch_sec) - longint'(change.sec)) * 1_000_000_000 + longint'(switch_ns)
      - longint'(change.ns);
  $display("[%0t] frame %0d: first bit %0d ns and end %0d ns after the change time, T_switch %0d ns after it",
           $time, frame.index, first_ns, first_ns + (8 + frame.length()) * byte_ns, switch_from_change);
endfunction

// Print what the registers show of a port whose frame raised no alarm
task automatic near_switch_state(int port);
  logic [31:0] port_status;
  logic [31:0] sched_status;
  logic [31:0] alarm_state;
  logic [31:0] head;
  bit ok;
  host.read_reg(host.port_reg(port, "PORT_STATUS"), port_status, ok);
  host.read_reg(host.port_reg(port, "SCHED_STATUS"), sched_status, ok);
  host.read_reg("ALARM_STATE", alarm_state, ok);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  $display("[%0t] port %0d: PORT_STATUS %08h, SCHED_STATUS %08h, ALARM_STATE %02h, capture head %0d", $time, port,
           port_status, sched_status, alarm_state, head);
  $display("[%0t] %0d frames unaccounted", $time, board.outstanding());
endtask

// Time from a frame's hand-over to its last byte, per /S/ lane, measured on
// frames sent without a commit. Their alarms are the control case.
task automatic near_switch_leads(int port, string rate);
  for (int lane = 0; lane < 8; lane++) begin
    ets_frame frame = alarm_frame(port, 64 + alarm_residue(lane, near_switch_last_lane(port, lane)), lane);
    longint put_ps;
    longint rise_before = alarm_rise_ps[port];
    longint latency_ps;
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    near_switch_send(frame, put_ps);
    near_switch_alarm(frame, rise_before, latency_ps);
    near_switch_lead_ps[lane] = frame.last_sim_ps - put_ps;
    alarm_note(frame, latency_ps, $sformatf("%s, no commit", rate));
  end
endtask

// Violating frames on a port that is committing a schedule whose change time
// lies ahead_ns after the master time. Frame k has its last byte at
// first_offset + k * step core cycles from the COMMIT response, one frame a
// commit, and every class is closed in every list. The frames start in
// every lane in turn unless start_lane is given. Without fresh the sweep
// goes on from an earlier one on the same port, and the counts add up.
task automatic near_switch_sweep(bit gigabit, int unsigned ahead_ns, int first_offset, int step, int count,
                                 bit from_show, int start_lane = -1, bit fresh = 1);
  bit ok;
  longint lead_low_ps;
  longint lead_high_ps;
  longint period_ps = CORE_PERIOD_AS / 1_000_000;
  longint show_cycles = 0;
  longint write_cycles = 0;
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  string label = $sformatf("%s, change time %0d ns ahead", rate, ahead_ns);
  int sent = fresh ? 0 : alarm_measured_total;
  int late_count = 0;
  int swept = 0;
  ok = 1;
  if (fresh) alarm_start(8'h01, {7'h00, gigabit}, 64, 8'h01, ok);
  if (!ok) return;

  // Measure the commit's processing time on a quiet port
  begin
    ets_time_t change;
    longint pulse_ps;
    longint pulse_cycle;
    longint busy_ps;
    longint idle_ps;
    logic [31:0] status;
    int expected;
    bit step_ok;
    longint start_cycle;
    near_switch_write(0, 1, ok);
    start_cycle = core_cycles;
    near_switch_pulse(0, ahead_ns, change, pulse_ps, pulse_cycle, expected, step_ok);
    write_cycles = pulse_cycle - start_cycle;
    ok &= step_ok;
    near_switch_poll(0, status, busy_ps, idle_ps, step_ok);
    ok &= step_ok;
    show_cycles = (busy_ps + idle_ps) / 2 - pulse_ps;
    show_cycles = (show_cycles + period_ps / 2) * 1_000_000 / CORE_PERIOD_AS;
    $display("[%0t] quiet commit ended %.1f to %.1f core cycles after the COMMIT response", $time,
             alarm_cycles(busy_ps - pulse_ps), alarm_cycles(idle_ps - pulse_ps));
    near_switch_accept(0, change, status, expected, step_ok);
    ok &= step_ok;
    if (!ok) return;
  end

  // Measure the control alarms and each lane's lead
  near_switch_leads(0, rate);
  sent += 8;
  lead_low_ps = near_switch_lead_ps[0];
  lead_high_ps = near_switch_lead_ps[0];
  foreach (near_switch_lead_ps[lane]) begin
    if (near_switch_lead_ps[lane] < lead_low_ps) lead_low_ps = near_switch_lead_ps[lane];
    if (near_switch_lead_ps[lane] > lead_high_ps) lead_high_ps = near_switch_lead_ps[lane];
  end
  $display("[%0t] %s: frame leads %0d to %0d ps, sweep %0d frames from %0d cycles after the %s in steps of %0d",
           $time, label, lead_low_ps, lead_high_ps, count, first_offset,
           from_show ? "commit shows" : "COMMIT response", step);

  // Send one frame a commit at each offset and measure its alarm. The
  // COMMIT response is planned 1,000 cycles ahead and the frame handed over
  // before it where its offset asks for that.
  for (int k = 0; k < count; k++) begin
    int lane = start_lane < 0 ? k % 8 : start_lane;
    ets_frame frame = alarm_frame(0, 64 + alarm_residue(lane, near_switch_last_lane(0, lane)), lane);
    ets_time_t change;
    longint pulse_ps;
    longint pulse_cycle;
    longint busy_ps;
    longint idle_ps;
    longint put_ps;
    longint latency_ps;
    longint rise_before;
    longint target_cycle;
    longint planned_cycle;
    logic [31:0] status;
    int expected;
    bit step_ok;
    real end_from_show;
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    rise_before = alarm_rise_ps[0];
    near_switch_write(0, k, ok);
    planned_cycle = core_cycles + 1000;
    target_cycle = planned_cycle + (from_show ? show_cycles : 0) + first_offset + k * step
        - (near_switch_lead_ps[lane] * 1_000_000 + CORE_PERIOD_AS / 2) / CORE_PERIOD_AS;
    fork
      begin
        longint fork_put_ps;
        while (core_cycles < target_cycle) @(posedge core_clk);
        near_switch_send(frame, fork_put_ps);
      end
    join_none
    while (core_cycles < planned_cycle - write_cycles) @(posedge core_clk);
    near_switch_pulse(0, ahead_ns, change, pulse_ps, pulse_cycle, expected, step_ok);
    ok &= step_ok;
    near_switch_poll(0, status, busy_ps, idle_ps, step_ok);
    ok &= step_ok;
    near_switch_alarm(frame, rise_before, latency_ps);
    end_from_show = alarm_cycles(frame.last_sim_ps - (busy_ps + idle_ps) / 2);
    late_count += alarm_late(latency_ps);
    $display("[%0t] commit %0d: ended %.1f to %.1f cycles after the response, last byte %.1f cycles %s it",
             $time, k, alarm_cycles(busy_ps - pulse_ps), alarm_cycles(idle_ps - pulse_ps),
             end_from_show < 0 ? -end_from_show : end_from_show, end_from_show < 0 ? "before" : "after");
    alarm_note(frame, latency_ps, label);
    if (latency_ps < 0) near_switch_state(0);
    sent++;
    swept++;
    near_switch_accept(0, change, status, expected, step_ok);
    ok &= step_ok;
    near_switch_times(frame, change);
    if (!ok) break;

    // A frame dropped at the SFD is counted only in the next record, so
    // its drain would wait for nothing
    if (latency_ps >= 0) drain_rings(10_000);
  end

  // Send one more frame with no commit, whose record carries any frames
  // dropped at the SFD during the sweep
  if (ok) begin
    ets_frame frame = alarm_frame(0, 64 + alarm_residue(0, 7), 0);
    longint put_ps;
    longint latency_ps;
    longint rise_before = alarm_rise_ps[0];
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    near_switch_send(frame, put_ps);
    near_switch_alarm(frame, rise_before, latency_ps);
    alarm_note(frame, latency_ps, $sformatf("%s, no commit", rate));
    sent++;
  end

  settle("gate verdicts of every frame around the commits");
  $display("%s: %0d frames of port 0 counted lost in the drops fields", label, board.lost_by_port[0]);
  $display("%s: %0d of %0d frames sent during a commit have a late or no alarm", label, late_count, swept);
  alarm_report($sformatf("%s, frames ending while the commit is processed", label), sent);
endtask

// Run the test called name if this group has it
task automatic run_tests_alarm_edge(string name, inout bit found);
  found = 1'b1;
  case (name)
    "alarm_late_key_1g": test_alarm_late_key(1'b1, 1'b0);
    "alarm_late_key_10g": test_alarm_late_key(1'b0, 1'b0);
    "alarm_late_key_10g_all": test_alarm_late_key(1'b0, 1'b1);
    // Change time less than CHANGE_LEAD_NS ahead, last byte swept around the end of the refused commit
    "alarm_near_switch_1g": near_switch_sweep(1'b1, 6_000, -60, 2, 24, 1'b1);
    "alarm_near_switch_10g": near_switch_sweep(1'b0, 6_000, -60, 2, 24, 1'b1);
    // Change time 1 us ahead, last byte swept over what an accepted commit's processing would take
    "alarm_near_switch_held_1g": near_switch_sweep(1'b1, 1_000, 200, 150, 20, 1'b0);
    "alarm_near_switch_held_10g": near_switch_sweep(1'b0, 1_000, 200, 150, 20, 1'b0);
    default: found = 1'b0;
  endcase
endtask
