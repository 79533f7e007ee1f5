// Change lead of schedule commits

localparam int LEAD_GUARD_NS = 100;
localparam int LEAD_WAIT_CYCLES = 3000;
localparam int LEAD_QUICK_CYCLES = 100;
int lead_offsets_ns[$] = '{200, 657, 1_114, 1_571, 2_029, 2_486, 2_943, 3_400};

// Good frame with a VLAN tag of the given PCP and a serial number in its payload
function automatic ets_frame lead_frame(int port, int length, int pcp, int start_lane);
  ets_frame frame = new();
  byte unsigned bytes[$];
  frame.port = port;
  frame.start_lane = start_lane;
  frame.idle_bytes = ALARM_IDLE_BYTES;
  frame.index = alarm_frames_made++;
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h00, 8'h03, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h04, 8'(port)};
  bytes.push_back(8'h81);
  bytes.push_back(8'h00);
  bytes.push_back(8'(pcp << 5));
  bytes.push_back(8'h09);
  bytes.push_back(8'h88);
  bytes.push_back(8'hB5);
  for (int b = 3; b >= 0; b--) bytes.push_back(8'(frame.index >> (8 * b)));
  while (bytes.size() < length - 4) bytes.push_back(8'(bytes.size() * 3));
  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Write a port's admin list, base zero and a whole-ns cycle, in the block and the model
task automatic lead_write(int port, logic [7:0] gates[$], int unsigned intervals[$], int unsigned cycle_ns,
                          output bit ok);
  ok = 1;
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
endtask

// Write the change time of a port
task automatic lead_write_change(int port, ets_time_t change, output bit ok);
  ok = 1;
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
endtask

// Read the master time, place the change time ahead_ns after it and pulse
// COMMIT. The status that the commit must end with follows from that lead.
task automatic lead_pulse(int port, longint unsigned ahead_ns, output ets_time_t change, output ets_key_t now,
                          output longint read_ps, output int expected, output bit ok);
  bit step_ok;
  read_master_time(now, ok);
  read_ps = $time;
  change = time_after(now.ts, ahead_ns);
  lead_write_change(port, change, step_ok);
  ok &= step_ok;
  expected = commit_expected(change, now);
  host.set(host.port_reg(port, "SCHED_CMD"), 32'h1, step_ok);
  ok &= step_ok;
endtask

// Poll SCHED_STATUS without a pause until BUSY falls, and count the cycles
task automatic lead_wait_done(int port, output logic [31:0] status, output longint busy_cycles, output bit ok);
  longint start = core_cycles;
  do host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
  while (ok && status[4] && core_cycles - start < 200_000);
  busy_cycles = core_cycles - start;
  ok &= !status[4];
endtask

// Check a commit's end against the status expected. An accepted commit goes
// to the model, which then also takes the port's guard bands again.
task automatic lead_check(int port, string what, logic [31:0] status, int expected, int unsigned cycle_ns,
                          int length, ets_time_t change, int unsigned guard_ns, output bit accepted);
  int unsigned cycle;
  accepted = 0;
  expect_true(expected >= 0 && status[3:0] == 4'(expected), $sformatf(
              "%s: port %0d commit status %0d, expected %0d", what, port, status[3:0], expected));
  if (expected != ST_OK || status[3:0] != ST_OK) return;
  accepted = 1;
  void'(ets_dpi_cycle_status(cycle_ns, 1_000_000_000, cycle));
  void'(ets_dpi_gcl_commit(port, length, cycle, 0, 0, 0, change.sec, change.ns, change.frac));
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, guard_ns);
endtask

// First cycle boundary at or after a change time, for base zero
function automatic ets_time_t lead_boundary(ets_time_t change, int unsigned cycle_ns);
  ets_time_t result = change;
  longint unsigned total = longint'(change.sec) * 1_000_000_000 + longint'(change.ns);
  longint unsigned rest = total % cycle_ns;
  if (rest != 0 || change.frac != 0) total = total - rest + cycle_ns;
  result.sec = 48'(total / 1_000_000_000);
  result.ns = 30'(total % 1_000_000_000);
  result.frac = 0;
  return result;
endfunction

// Compare the model's T_switch of a port with the test's own boundary
function automatic void lead_expect_switch(int port, ets_time_t change, int unsigned cycle_ns, string what);
  ets_key_t model = review_switch_key(port);
  ets_time_t wanted = lead_boundary(change, cycle_ns);
  expect_true(model.ts.sec == wanted.sec && model.ts.ns == wanted.ns && model.ts.frac == 0, $sformatf(
              "%s: T_switch %0d.%09d, first boundary of the %0d ns cycle at or after the change time %0d.%09d",
              what, model.ts.sec, model.ts.ns, cycle_ns, change.sec, change.ns));
endfunction

// Poll PENDING until it falls. It must not fall while the master time is
// still before T_switch, checked with the master time read after each poll.
task automatic lead_wait_switch(int port, ets_time_t t_switch, string what);
  logic [31:0] status;
  ets_key_t now;
  bit ok;
  int polls = 0;
  do begin
    repeat (200) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    read_master_time(now, ok);
    polls++;
  end while (ok && status[5] && polls < 2000);
  expect_true(ok && !status[5] && status[6] && change_lead_ns(t_switch, now) <= 0, $sformatf(
              "%s: port %0d switched with the master time %0d ns past T_switch", what, port,
              -change_lead_ns(t_switch, now)));
endtask

// Hand-over to the SFD and to the last byte of a frame on an idle port, in
// ps. A violating frame's alarm is noted as a control case, and any other
// frame must raise none.
task automatic lead_measure(ets_frame frame, string label, bit violating, output longint sfd_lead_ps,
                            output longint end_lead_ps);
  longint put_ps;
  longint latency_ps;
  longint rise_before = alarm_rise_ps[frame.port];
  foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
  repeat (50) @(posedge core_clk);
  near_switch_send(frame, put_ps);
  while (!frame.sfd_sent) @(posedge core_clk);
  sfd_lead_ps = $time - put_ps;
  if (violating) begin
    near_switch_alarm(frame, rise_before, latency_ps);
    alarm_note(frame, latency_ps, label);
  end else begin
    lead_expect_quiet(frame, rise_before, label);
  end
  end_lead_ps = frame.last_sim_ps - put_ps;
endtask

// Wait for a violating frame's last byte and note its alarm
task automatic lead_note_alarm(ets_frame frame, string label);
  longint rise_before;
  longint latency_ps;
  while (!frame.done) @(posedge core_clk);
  rise_before = alarm_rise_ps[frame.port];
  near_switch_alarm(frame, rise_before, latency_ps);
  alarm_note(frame, latency_ps, label);
endtask

// Hand a frame over so that its SFD comes at a master time, given the master
// time read at a known simulation time
task automatic lead_send_at(ets_frame frame, ets_key_t now, longint read_ps, ets_time_t at, longint sfd_lead_ps);
  longint put_at_ps = read_ps + change_lead_ns(at, now) * 1000 - sfd_lead_ps;
  longint put_ps;
  while ($time < put_at_ps) @(posedge core_clk);
  near_switch_send(frame, put_ps);
endtask

// Check that a frame raised no alarm by 200 cycles after its last byte
task automatic lead_expect_quiet(ets_frame frame, longint rise_before, string what);
  while (!frame.done) @(posedge core_clk);
  repeat (200) @(posedge core_clk);
  expect_true(alarm_rise_ps[frame.port] == rise_before, $sformatf("%s: no alarm for frame %0d", what, frame.index));
endtask

// Guard bands of one value on every class of a port, in the block and the model
task automatic lead_guards(int port, int unsigned guard_ns, output bit ok);
  ok = 1;
  host.set(host.port_reg(port, "PORT_GUARD_01"), guard_ns | (guard_ns << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_23"), guard_ns | (guard_ns << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_45"), guard_ns | (guard_ns << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_67"), guard_ns | (guard_ns << 16), ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, guard_ns);
endtask

// A 1,518-byte frame at 1 Gb/s under a list that keeps every class open,
// and a commit of a list closing every class. A commit 2.5, 2.8 or 3.1 us
// before the last byte with the change time 1 us after it is refused, and the
// frame keeps the old list's verdict. A far commit is accepted and the frame
// that straddles its T_switch gets the guard verdict of the switch rule.
task automatic test_lead_straddle_1g();
  bit ok;
  logic [7:0] open_gates[$] = '{8'hFF};
  logic [7:0] closed_gates[$] = '{8'h00};
  int unsigned intervals[$] = '{1000};
  int before_ns[$] = '{2_500, 2_800, 3_100};
  ets_time_t zero = '0;
  longint sfd_lead_ps;
  longint end_lead_ps;
  int sent = 0;
  bring_up(8'h01, 8'h01, 128, ok);
  if (!ok) return;
  ets_dpi_sched_history(0, 1);
  host.set("ALARM_HOLD", 0, ok);
  load_schedule(0, open_gates, intervals, 1, 1_000_000, zero, zero, ok);
  lead_guards(0, LEAD_GUARD_NS, ok);
  if (!ok) return;
  lead_measure(lead_frame(0, 1518, 5, 0), "1 Gb/s, 1,518 bytes, no commit", 0, sfd_lead_ps, end_lead_ps);
  $display("[%0t] 1,518-byte frame: SFD %0d ps and last byte %0d ps after its hand-over", $time, sfd_lead_ps,
           end_lead_ps);

  // Commit near the frame's end, change time 1 us after the write
  foreach (before_ns[i]) begin
    ets_frame frame = lead_frame(0, 1518, 5, 0);
    ets_time_t change;
    ets_key_t now;
    longint read_ps;
    longint put_ps;
    longint busy_cycles;
    logic [31:0] status;
    int expected;
    int violations_before = board.violations_seen;
    longint rise_before = alarm_rise_ps[0];
    bit accepted;
    string what = $sformatf("commit %0d ns before the last byte, change time 1 us ahead", before_ns[i]);
    lead_write(0, closed_gates, intervals, 1000, ok);
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    near_switch_send(frame, put_ps);
    while ($time < put_ps + end_lead_ps - longint'(before_ns[i]) * 1000) @(posedge core_clk);
    lead_pulse(0, 1_000, change, now, read_ps, expected, ok);
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, what, status, expected, 1000, 1, change, LEAD_GUARD_NS, accepted);
    lead_expect_quiet(frame, rise_before, what);
    $display("[%0t] %s: master time read %.1f ns before the last byte", $time, what,
             real'(frame.last_sim_ps - read_ps) / 1000.0);
    drain_rings(20_000);
    expect_true(board.violations_seen == violations_before, $sformatf(
                "%s: %0d violation records", what, board.violations_seen - violations_before));

    // Put the open list back after a commit that the block took against the rule
    if (status[3:0] == ST_OK) begin
      lead_wait_switch(0, lead_boundary(change, 1000), what);
      load_schedule(0, open_gates, intervals, 1, 1_000_000, zero, zero, ok);
    end
  end

  // Commit far ahead, and send the frame so that it ends 6 us after T_switch
  begin
    ets_frame frame = lead_frame(0, 1518, 5, 0);
    ets_time_t change;
    ets_key_t now;
    longint read_ps;
    longint busy_cycles;
    longint latency_ps;
    logic [31:0] status;
    int expected;
    int violations_before = board.violations_seen;
    longint rise_before = alarm_rise_ps[0];
    bit accepted;
    string what = "far commit, frame across T_switch";
    lead_write(0, closed_gates, intervals, 1000, ok);
    lead_pulse(0, COMMIT_AHEAD_NS, change, now, read_ps, expected, ok);
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, what, status, expected, 1000, 1, change, LEAD_GUARD_NS, accepted);
    lead_expect_switch(0, change, 1000, what);
    if (accepted) begin
      ets_time_t t_switch = lead_boundary(change, 1000);
      longint put_at_ps = read_ps + change_lead_ns(t_switch, now) * 1000 + 6_000_000 - end_lead_ps;
      longint put_ps;
      while ($time < put_at_ps) @(posedge core_clk);
      near_switch_send(frame, put_ps);
      near_switch_alarm(frame, rise_before, latency_ps);
      alarm_note(frame, latency_ps, "1 Gb/s, 1,518 bytes across T_switch");
      sent++;
      drain_rings(20_000);
      expect_true(board.violations_seen == violations_before + 1, $sformatf(
                  "%s: %0d violation records, 1 expected", what, board.violations_seen - violations_before));
      lead_wait_switch(0, t_switch, what);
    end
  end
  settle("1,518-byte frames around near and far commits, verdicts from the model");
  alarm_report("1 Gb/s, 1,518-byte frames around commits", sent);
endtask

// A port whose list closes every class, and a commit with its change time
// 1 us ahead, refused. One 64-byte frame has its SFD d after that change
// time, and every frame is recorded with its alarm. Then far commits, with
// frames d before and after the change time.
task automatic test_lead_held(bit gigabit);
  bit ok;
  logic [7:0] old_gates[$] = '{8'h00};
  int unsigned old_intervals[$] = '{250};
  logic [7:0] new_gates[$] = '{8'h00, 8'h00, 8'h00};
  int unsigned new_intervals[$] = '{100, 100, 100};
  ets_time_t zero = '0;
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  longint sfd_lead_ps;
  longint end_lead_ps;
  int sent = 0;
  alarm_start(8'h01, {7'h00, gigabit}, 64, 8'h00, ok);
  if (!ok) return;
  ets_dpi_sched_history(0, 1);
  load_schedule(0, old_gates, old_intervals, 250, 1_000_000_000, zero, zero, ok);
  if (!ok) return;
  lead_measure(alarm_frame(0, 64, 0), $sformatf("%s, no commit", rate), 1, sfd_lead_ps, end_lead_ps);
  sent++;

  // Near commits, one frame each
  foreach (lead_offsets_ns[i]) begin
    ets_frame frame = alarm_frame(0, 64, 0);
    ets_time_t change;
    ets_key_t now;
    longint read_ps;
    longint busy_cycles;
    longint latency_ps;
    logic [31:0] status;
    int expected;
    longint rise_before = alarm_rise_ps[0];
    bit accepted;
    string what = $sformatf("%s, SFD %0d ns after a change time 1 us ahead", rate, lead_offsets_ns[i]);
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    repeat (50) @(posedge core_clk);
    lead_write(0, old_gates, old_intervals, 250, ok);
    lead_pulse(0, 1_000, change, now, read_ps, expected, ok);
    fork
      lead_send_at(frame, now, read_ps, time_after(change, lead_offsets_ns[i]), sfd_lead_ps);
    join_none
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, what, status, expected, 250, 1, change, 0, accepted);
    near_switch_alarm(frame, rise_before, latency_ps);
    alarm_note(frame, latency_ps, $sformatf("%s, near commit", rate));
    sent++;
    if (status[3:0] == ST_OK) lead_wait_switch(0, lead_boundary(change, 250), what);
  end
  drain_rings(20_000);
  expect_true(board.frames_lost == 0, $sformatf("%s: %0d frames dropped around the near commits", rate,
                                                board.frames_lost));

  // Far commits, with frames d before and after the change time, every other d each
  for (int round = 0; round < 2; round++) begin
    ets_time_t change;
    ets_key_t now;
    longint read_ps;
    longint busy_cycles;
    logic [31:0] status;
    int expected;
    int in_flight = 0;
    bit accepted;
    string what = $sformatf("%s, far commit %0d", rate, round);
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    if (round == 0) lead_write(0, new_gates, new_intervals, 300, ok);
    else lead_write(0, old_gates, old_intervals, 250, ok);
    lead_pulse(0, COMMIT_AHEAD_NS, change, now, read_ps, expected, ok);
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, what, status, expected, round == 0 ? 300 : 250, round == 0 ? 3 : 1, change, 0, accepted);
    lead_expect_switch(0, change, round == 0 ? 250 : 300, what);
    if (!accepted) continue;
    // Take every other d before the change time and the rest after it, so
    // that no two frames overlap at 1 Gb/s. Each frame is handed over in a
    // process of its own, so that the alarms are timed apart.
    for (int i = 0; i < lead_offsets_ns.size(); i++) begin
      ets_frame frame = alarm_frame(0, 64, 0);
      bit early = (i + round) % 2 == 0;
      int unsigned offset_ns = lead_offsets_ns[i];
      $display("[%0t] %s: frame %0d with its SFD %0d ns %s the change time", $time, what, frame.index, offset_ns,
               early ? "before" : "after");
      fork
        begin
          if (early) lead_send_at(frame, now, read_ps, change, sfd_lead_ps + longint'(offset_ns) * 1000);
          else lead_send_at(frame, now, read_ps, time_after(change, offset_ns), sfd_lead_ps);
          lead_note_alarm(frame, $sformatf("%s, far commit", rate));
          in_flight--;
        end
      join_none
      in_flight++;
      sent++;
    end
    while (in_flight != 0) @(posedge core_clk);
    drain_rings(20_000);
    lead_wait_switch(0, lead_boundary(change, round == 0 ? 250 : 300), what);
  end
  settle($sformatf("%s: frames around near and far commits, each against its list", rate));
  expect_true(board.frames_lost == 0, $sformatf("%s: %0d frames dropped", rate, board.frames_lost));
  alarm_report($sformatf("%s, frames around commits of a closed list", rate), sent);
endtask

// The rule at its boundary: leads at the pulse well below and well above
// CHANGE_LEAD_NS, leads that run out while commits wait behind other ports,
// and steps of the master time while a commit is busy
task automatic test_lead_boundary();
  bit ok;
  logic [7:0] open_gates[$] = '{8'hFF};
  logic [7:0] closed_gates[$] = '{8'h00};
  int unsigned intervals[$] = '{1000};
  ets_time_t zero = '0;
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++)
    load_schedule(p, open_gates, intervals, 1, 1_000_000, zero, zero, ok, p == NUM_PORTS - 1);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) wait_not_pending(p, 1_000);

  // Port 0: a lead of 30 us is refused among the quick checks, one of 200 us is taken
  begin
    ets_time_t change;
    ets_key_t now;
    longint read_ps;
    longint busy_cycles;
    logic [31:0] status;
    logic [31:0] oper;
    int expected;
    bit accepted;
    lead_write(0, closed_gates, intervals, 1000, ok);
    lead_pulse(0, 30_000, change, now, read_ps, expected, ok);
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, "lead 30 us", status, expected, 1000, 1, change, 0, accepted);
    host.read_reg(host.port_reg(0, "SCHED_OPER_CYCLE"), oper, ok);
    expect_true(busy_cycles <= LEAD_QUICK_CYCLES && !status[5] && oper[29:0] == 1000, $sformatf(
                "lead 30 us: busy %0d cycles (quick checks), pending %0b, oper cycle %0d ns", busy_cycles,
                status[5], oper[29:0]));

    lead_write(0, closed_gates, intervals, 1000, ok);
    lead_pulse(0, 200_123, change, now, read_ps, expected, ok);
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, "lead 200 us", status, expected, 1000, 1, change, 0, accepted);
    lead_expect_switch(0, change, 1000, "lead 200 us");
    if (accepted) begin
      ets_time_t t_switch = lead_boundary(change, 1000);
      ets_frame early = alarm_frame(0, 64, 0);
      ets_frame late = alarm_frame(0, 64, 0);
      longint sfd_lead_ps;
      longint end_lead_ps;
      lead_measure(alarm_frame(0, 64, 0), "10 Gb/s, no commit", 0, sfd_lead_ps, end_lead_ps);
      read_master_time(now, ok);
      read_ps = $time;
      lead_send_at(early, now, read_ps, time_after(t_switch, 0), sfd_lead_ps + 300_000);
      lead_send_at(late, now, read_ps, time_after(t_switch, 30), sfd_lead_ps);
      lead_wait_switch(0, t_switch, "lead 200 us");
    end
  end

  // Ports 1 and 2 far ahead, ports 3 to 7 with 143 us, every COMMIT in a row.
  // Ports 3 to 7 wait behind two accepted commits of about 2,630 cycles each,
  // so their leads fall below CHANGE_LEAD_NS before they can show.
  begin
    ets_time_t change[NUM_PORTS];
    ets_key_t now;
    logic [31:0] status;
    longint busy_cycles;
    bit accepted[NUM_PORTS];
    for (int p = 1; p < NUM_PORTS; p++) lead_write(p, closed_gates, intervals, 1000, ok);
    read_master_time(now, ok);
    for (int p = 1; p < NUM_PORTS; p++) begin
      change[p] = time_after(now.ts, p < 3 ? 200_000 : 143_000);
      lead_write_change(p, change[p], ok);
    end
    $display("[%0t] COMMIT on ports 1 to 7 in a row", $time);
    for (int p = 1; p < NUM_PORTS; p++) host.set(host.port_reg(p, "SCHED_CMD"), 32'h1, ok);
    for (int p = 1; p < NUM_PORTS; p++) begin
      int expected = p < 3 ? ST_OK : ST_CHANGE_NEAR;
      lead_wait_done(p, status, busy_cycles, ok);
      lead_check(p, $sformatf("port %0d behind %0d commits", p, p - 1), status, expected, 1000, 1, change[p], 0,
                 accepted[p]);
    end
    for (int p = 1; p < 3; p++) begin
      lead_expect_switch(p, change[p], 1000, $sformatf("port %0d", p));
      if (accepted[p]) lead_wait_switch(p, lead_boundary(change[p], 1000), $sformatf("port %0d", p));
    end
  end

  // Port 0: forward steps while the commit is busy, one that leaves the lead
  // above CHANGE_LEAD_NS and one that takes it below
  for (int i = 0; i < 2; i++) begin
    ets_time_t change;
    ets_time_t offset = '0;
    ets_key_t now;
    longint read_ps;
    longint busy_cycles;
    logic [31:0] status;
    logic [3:0] step_status;
    int expected;
    int tries = 0;
    bit accepted;
    string what = $sformatf("step of %0d us while busy, lead 200 us", i == 0 ? 5 : 70);
    offset.ns = i == 0 ? 30'd5_000 : 30'd70_000;
    if (i == 0) lead_write(0, open_gates, intervals, 1000, ok);
    else lead_write(0, closed_gates, intervals, 1000, ok);
    lead_pulse(0, 200_000, change, now, read_ps, expected, ok);
    repeat (300) @(posedge core_clk);
    do begin
      time_step(1'b0, offset, step_status, ok);
      tries++;
    end while (ok && step_status == ST_BUSY && tries < 20);
    expect_true(ok && step_status == ST_OK, $sformatf("%s: step status %0d", what, step_status));
    if (i == 1 && expected == ST_OK) expected = ST_CHANGE_NEAR;
    lead_wait_done(0, status, busy_cycles, ok);
    lead_check(0, what, status, expected, 1000, 1, change, 0, accepted);
    if (accepted) begin
      lead_expect_switch(0, change, 1000, what);
      lead_wait_switch(0, lead_boundary(change, 1000), what);
    end
  end
  settle("frames around a switch placed by the change lead rule");
endtask

// Run the test called name if this group has it
task automatic run_tests_lead(string name, inout bit found);
  found = 1'b1;
  case (name)
    "lead_straddle_1g": test_lead_straddle_1g();
    "lead_held_10g": test_lead_held(1'b0);
    "lead_held_1g": test_lead_held(1'b1);
    // Last byte swept where an accepted commit would show, then around the show of a far one
    "lead_end_1g": begin
      near_switch_sweep(1'b1, 5_300, 2_555, 5, 15, 1'b0, 0);
      near_switch_sweep(1'b1, COMMIT_AHEAD_NS, -70, 9, 8, 1'b1, 0, 0);
    end
    "lead_boundary": test_lead_boundary();
    default: found = 1'b0;
  endcase
endtask
