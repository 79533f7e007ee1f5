// Unit boundary review tests

localparam int BOUNDARY_PHASES = 16;
localparam int BOUNDARY_EDGE_CLEAR_PS = 300;
localparam int BOUNDARY_RX_PERIOD_PS = 6400;
localparam int BOUNDARY_TIMEOUT_NS = 1000;
localparam int BOUNDARY_SINK_LATENCY_NS = 990;
localparam int BOUNDARY_FIT_RING_LOG2 = 11;

// Latest rising edge of each receive clock
longint boundary_rx_rise_ps[NUM_PORTS];
for (genvar p = 0; p < NUM_PORTS; p++) begin : g_boundary_rise
  always @(posedge rx_clk[p]) boundary_rx_rise_ps[p] = $time;
end

// Time of the latest core edge
longint boundary_core_edge_ps;
always @(posedge core_clk) boundary_core_edge_ps = $time;

// Step off a port's rising rx edge, so that the reset's first edge is defined
task automatic boundary_clear_rx_edge(int port);
  longint since = $time - boundary_rx_rise_ps[port];
  while (since < BOUNDARY_EDGE_CLEAR_PS || since > BOUNDARY_RX_PERIOD_PS - BOUNDARY_EDGE_CLEAR_PS) begin
    #100;
    since = $time - boundary_rx_rise_ps[port];
  end
endtask

// Assert a port's rx reset now, away from its rx edges, for a number of rx cycles
task automatic boundary_rx_reset(int port, int cycles, output int core_phase_ps);
  boundary_clear_rx_edge(port);
  core_phase_ps = int'($time - boundary_core_edge_ps);
  rx_rst_n[port] = 1'b0;
  repeat (cycles) @(negedge rx_clk[port]);
  rx_rst_n[port] = 1'b1;
endtask

// Wait for a core edge, then a part of the core period
task automatic boundary_core_phase(int phase, int jitter_ps);
  @(posedge core_clk);
  #((phase * 1876) / BOUNDARY_PHASES + jitter_ps);
endtask

// Receive and core resets at every core phase against a port queue pop (CR-10)
task automatic test_review_reset_pop_phase();
  bit ok;
  int rx_rounds = 6;
  int core_rounds = 1;
  int first = $urandom_range(BOUNDARY_PHASES - 1);
  void'($value$plusargs("POP_RX_ROUNDS=%d", rx_rounds));
  void'($value$plusargs("POP_CORE_ROUNDS=%d", core_rounds));
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  drain_window_open(0);
  drain_window_open(1);

  // Reset port 0's rx domain at a core phase and a core cycle after an SFD, port 1 busy beside it
  for (int round = 0; round < rx_rounds; round++) begin
    ets_frame frames[$];
    int phase = (first + round) % BOUNDARY_PHASES;
    int after_sfd = $urandom_range(40);
    int reset_cycles = 2 + $urandom_range(14);
    int core_phase_ps;
    string what;
    drain_frames(0, 40, 12, frames);
    drain_frames(1, 40, 12, frames);
    drain_send(frames);
    drain_wait_sfd(frames[20], 0);
    repeat (after_sfd) @(posedge core_clk);
    boundary_core_phase(phase, $urandom_range(1876 / BOUNDARY_PHASES - 1));
    pcs[0].drive_through_reset = 1;
    boundary_rx_reset(0, reset_cycles, core_phase_ps);
    what = $sformatf("pop round %0d", round);
    $display("[%0t] %s: rx reset of port 0, %0d core cycles after an SFD, %0d ps after a core edge, %0d rx cycles",
             $time, what, after_sfd, core_phase_ps, reset_cycles);
    drain_read_after_reset(0, what);
    review_hold(0);
    while (!pcs[0].idle() || !pcs[1].idle()) @(posedge core_clk);
    drain_resume(0, 0, what);
  end
  begin
    ets_frame frames[$];
    drain_frames(0, 16, 12, frames);
    drain_send(frames);
  end
  wait_sent(400_000, ok);
  settle("rx resets at every core phase against a pop");
  drain_check("rx resets against a pop", 0, DRAIN_UNCHECKED, 0, DRAIN_UNCHECKED, DRAIN_UNCHECKED, 0);
  drain_check("port beside the rx resets", 1, DRAIN_UNCHECKED, 0, 0, 0, 0);

  // Assert the core reset at a core phase and a core cycle after an SFD
  for (int round = 0; round < core_rounds; round++) begin
    ets_frame frames[$];
    logic [31:0] value;
    logic [1:0] response;
    int phase = (first + 5 * round + 3) % BOUNDARY_PHASES;
    int after_sfd = $urandom_range(40);
    string what = $sformatf("core reset round %0d", round);
    drain_frames(0, 40, 12, frames);
    drain_frames(1, 40, 12, frames);
    drain_send(frames);
    drain_wait_sfd(frames[20], 0);
    repeat (after_sfd) @(posedge core_clk);
    boundary_core_phase(phase, $urandom_range(1876 / BOUNDARY_PHASES - 1));
    $display("[%0t] %s: core reset %0d core cycles after an SFD, %0d ps after a core edge", $time, what, after_sfd,
             $time - boundary_core_edge_ps);
    core_rst_n = 1'b0;
    repeat (16) @(posedge core_clk);
    core_rst_n <= 1'b1;
    bus.read(16'(map.address("ID")), value, response, ok, 1'b1);
    expect_true(ok && response == 2'b00 && value == 32'h4554_534E, $sformatf(
                "%s: ID read in the first cycle after the core reset", what));
    master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
    foreach (pcs[p]) pcs[p].zero_ps = master_zero_ps;
    capture_ring = null;
    violation_ring = null;

    // Start over once the taps are quiet: nothing from before may appear or be counted
    review_withdraw_all();
    while (!pcs[0].idle() || !pcs[1].idle()) @(posedge core_clk);
    board = new();
    drain_restart();
    bring_up(8'h03, 8'h00, 64, ok);
    if (!ok) return;
    drain_window_open(0);
    drain_window_open(1);
    frames.delete();
    drain_frames(0, 24, 12, frames);
    drain_frames(1, 24, 12, frames);
    drain_send(frames);
    wait_sent(400_000, ok);
    settle(what);
    for (int p = 0; p < 2; p++) drain_check(what, p, 0, 0, 0, 0, 0);
  end
endtask

// An rx reset while a start token waits at the classifier, then two
// schedule changes on that port, each taking effect (CR-11)
task automatic test_review_abort_waiting_token();
  bit ok;
  int target = 7;
  int rounds = 3;
  int base = $urandom_range(12);
  ets_time_t zero = '0;
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) drain_window_open(p);
  ets_dpi_sched_history(target, 1);
  load_schedule(target, review_closed_gates, review_closed_intervals, 1, 1_000_000, zero, zero, ok);
  if (!ok) return;
  for (int round = 0; round < rounds; round++) begin
    ets_frame frames[$];
    ets_frame long_frame;
    longint busy[2];
    logic [3:0] status[2];
    int core_phase_ps;
    int after_sfd = base + 4 * round;
    string what = $sformatf("waiting token round %0d", round);

    // Start a frame on every port in the same rx cycle, so the start tokens meet at the classifier
    long_frame = review_long_frame(target, 1518);
    if (long_frame == null) return;
    long_frame.idle_bytes = 12;
    long_frame.start_lane = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ets_frame more[$];
      if (p == target) continue;
      drain_frames(p, 24, 12, more);
      more[0].start_lane = 0;
      foreach (more[i]) frames.push_back(more[i]);
    end
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    @(posedge core_clk);
    begin
      ets_frame one[$] = '{long_frame};
      drain_send(frames);
      drain_send(one);
    end
    drain_wait_sfd(long_frame, 0);
    repeat (after_sfd) @(posedge core_clk);
    pcs[target].drive_through_reset = 1;
    boundary_rx_reset(target, 12, core_phase_ps);
    $display("[%0t] %s: rx reset of port %0d, %0d core cycles after the SFD with every port starting a frame", $time,
             what, target, after_sfd);
    expect_true(long_frame.sfd_sent && (long_frame.cut || !long_frame.done), $sformatf(
                "%s: the 1,518-byte frame was on the tap at the reset", what));
    review_hold(target);
    drain_resume(target, 120, what);

    // Two changes, each committed after the one before took effect
    review_commit(target, review_open_gates, review_open_intervals, 1000, COMMIT_AHEAD_NS, busy[0], status[0], ok);
    expect_true(ok && status[0] == ST_OK && busy[0] <= REVIEW_COMMIT_LIMIT_CYCLES, $sformatf(
                "%s: first commit after the rx reset, status %0d after %0d cycles, limit %0d", what, status[0],
                busy[0], REVIEW_COMMIT_LIMIT_CYCLES));
    review_wait_switch(target, ok);
    review_commit(target, review_third_gates, review_third_intervals, 1000, COMMIT_AHEAD_NS, busy[1], status[1], ok);
    expect_true(ok && status[1] == ST_OK && busy[1] <= REVIEW_COMMIT_LIMIT_CYCLES, $sformatf(
                "%s: second commit, into the bank the first switch released, status %0d after %0d cycles", what,
                status[1], busy[1]));
    review_wait_switch(target, ok);
    wait_sent(2_000_000, ok);
  end
  settle("rx resets with a start token waiting, each followed by two changes");
  begin
    int queue_drops[NUM_PORTS] = '{default: 0};
    queue_drops[target] = DRAIN_UNCHECKED;
    identity_check("rx resets with a start token waiting", 8'hFF, queue_drops);
  end
endtask

// A sink frame just inside the timeout, followed back to back by another (CR-12)
task automatic test_review_xtap_sink_back_to_back();
  bit ok;
  ets_frame sources[$];
  ets_frame sinks[$];
  int rounds = 4;
  longint lead_ps = 0;
  int placed = 0;
  logic [31:0] value;
  if (!xtap_present()) return;
  bring_up(8'h03, 8'h00, 128, ok);
  if (!ok) return;
  xtap_model_start();
  set_pair(0, 1, 0, 1, 0, 500, BOUNDARY_TIMEOUT_NS, ok);
  review_port_frames("line_rate_64.frames", 0, 0, rounds, sources);
  review_port_frames("line_rate_64.frames", 1, 1, rounds + 1, sinks);

  // Measure how long a frame put on port 1's tap takes to reach its SFD
  begin
    ets_frame probe = sinks[rounds];
    longint put_ps;
    probe.idle_bytes = 12;
    @(posedge core_clk);
    put_ps = $time;
    board.add(probe);
    pcs[1].to_send.put(probe);
    while (!probe.sfd_sent) @(posedge core_clk);
    lead_ps = probe.sfd_edge_ps + pcs[1].zero_ps - put_ps;
    $display("[%0t] port 1 puts a frame's SFD on the tap %0d ps after it is queued", $time, lead_ps);
    wait_timeout(BOUNDARY_TIMEOUT_NS);
  end
  for (int round = 0; round < rounds; round++) begin
    ets_frame source = sources[round];
    ets_frame copy = source.copy();
    ets_frame other = sinks[round];
    longint release_ps;
    longint latency_ps[2];
    copy.port = 1;
    copy.idle_bytes = 12;
    other.idle_bytes = 12;

    // Source A, then sink B just under the timeout and sink C right behind it
    board.add(source);
    pcs[0].to_send.put(source);
    while (!source.sfd_sent) @(posedge core_clk);
    release_ps = source.sfd_edge_ps + pcs[0].zero_ps + longint'(BOUNDARY_SINK_LATENCY_NS) * 1000 - lead_ps;
    if (release_ps > $time) #(release_ps - $time);
    board.add(copy);
    board.add(other);
    pcs[1].to_send.put(copy);
    pcs[1].to_send.put(other);
    while (!other.done) @(posedge core_clk);
    latency_ps[0] = copy.sfd_edge_ps - source.sfd_edge_ps;
    latency_ps[1] = other.sfd_edge_ps - source.sfd_edge_ps;
    lead_ps += latency_ps[0] - longint'(BOUNDARY_SINK_LATENCY_NS) * 1000;
    $display("[%0t] round %0d: sink B %0d ps and sink C %0d ps after source A, timeout %0d ns", $time, round,
             latency_ps[0], latency_ps[1], BOUNDARY_TIMEOUT_NS);
    if (latency_ps[0] >= (BOUNDARY_TIMEOUT_NS - 25) * 1000 && latency_ps[0] < BOUNDARY_TIMEOUT_NS * 1000 &&
        latency_ps[1] > BOUNDARY_TIMEOUT_NS * 1000)
      placed++;
    wait_timeout(BOUNDARY_TIMEOUT_NS * 4);
  end
  expect_true(placed > 0, $sformatf(
              "%0d of %0d rounds put sink B within 25 ns under the timeout and sink C past it", placed, rounds));
  wait_sent(400_000, ok);
  wait_timeout(BOUNDARY_TIMEOUT_NS * 4);
  settle("sink frames back to back around the timeout");
  xtap_predictor.report();
  expect_true(ets_dpi_xtap_count(1) == rounds && ets_dpi_xtap_count(3) == 0 && xtap_predictor.timeout_records == 0,
              $sformatf("every B matched its A late, model %0d of %0d, %0d expired, %0d timeout records",
                        ets_dpi_xtap_count(1), rounds, ets_dpi_xtap_count(3), xtap_predictor.timeout_records));
  host.read_reg(host.port_reg(0, "XTAP_TIMEOUTS"), value, ok);
  expect_true(ok && value == 0, $sformatf("pair 0 counts %0d timeouts, none expected", value));
endtask

// Target 4 at 1 Gb/s, last byte in lane 7, four pairs active and every port
// requesting: the eight ports start their frames in the same rx cycle (CR-9)
task automatic test_review_alarm_1g_busy();
  bit ok;
  int rounds = 6;
  longint worst[NUM_PORTS];
  longint worst_busy = 0;
  int late = 0;
  int measured = 0;
  ets_frame sources[NUM_PORTS / 2][$];
  if (!xtap_present()) return;
  bring_up(8'hFF, 8'hFF, 64, ok);
  if (!ok) return;
  xtap_model_start();
  for (int p = 0; p < NUM_PORTS; p += 2) begin
    ets_frame made[$];
    load_closed_schedule(p, ok, 0);
    set_pair(p / 2, 1, p, p + 1, 0, 50, 1_000_000, ok);
    review_port_frames("line_rate_64.frames", p, p, rounds, made);
    sources[p/2] = made;
  end
  wait_switched(8'h55);

  // Each round: a new source on every even port and the previous source's copy on every odd one
  for (int round = 0; round <= rounds; round++) begin
    ets_frame sent[$];
    longint rise_before[NUM_PORTS];
    bit busy = round > 0 && round < rounds;
    foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
    @(posedge core_clk);
    foreach (pcs[p]) pcs[p].align_valid = 1;
    foreach (rise_before[p]) rise_before[p] = alarm_rise_ps[p];
    for (int p = 0; p < NUM_PORTS; p++) begin
      ets_frame frame = null;
      if (p % 2 == 0 && round < rounds) frame = sources[p/2][round];
      if (p % 2 == 1 && round > 0) begin
        frame = sources[p/2][round-1].copy();
        frame.port = p;
      end
      if (frame == null) continue;
      frame.start_lane = 0;
      frame.idle_bytes = 12;
      board.add(frame);
      pcs[p].to_send.put(frame);
      sent.push_back(frame);
    end
    foreach (sent[i]) while (!sent[i].done) @(posedge core_clk);
    repeat (ALARM_LIMIT_CYCLES + 8) @(posedge core_clk);
    foreach (sent[i]) begin
      int p = sent[i].port;
      longint latency_ps = alarm_latency_ps(p, rise_before[p], sent[i].last_sim_ps);
      measured++;
      if (sent[i].last_lane != 7) fail($sformatf("port %0d: last byte in lane %0d, not 7", p, sent[i].last_lane));
      if (alarm_late(latency_ps)) begin
        late++;
        fail($sformatf("round %0d port %0d: %s after the last byte", round, p, alarm_text(latency_ps)));
      end
      if (latency_ps > worst[p]) worst[p] = latency_ps;
      if (busy && latency_ps > worst_busy) worst_busy = latency_ps;
    end
    host.write_reg("ALARM_CLEAR", 32'hFF, ok);
  end
  foreach (worst[p]) $display("port %0d: worst alarm latency %.1f core cycles", p, alarm_cycles(worst[p]));
  $display("target 4 at 1 Gb/s with every port requesting: worst %.1f core cycles (%0d ps), limit %0d ps",
           alarm_cycles(worst_busy), worst_busy, ALARM_LIMIT_PS);
  settle("gate and cross-tap verdicts with every port requesting");
  xtap_predictor.report();
  expect_true(ets_dpi_xtap_count(1) == rounds * NUM_PORTS / 2, $sformatf(
              "every copy late by the model (%0d of %0d)", ets_dpi_xtap_count(1), rounds * NUM_PORTS / 2));
  expect_true(late == 0 && measured == 2 * rounds * NUM_PORTS / 2, $sformatf(
              "target 4 at 1 Gb/s, last byte in lane 7, four pairs, every port requesting: %0d of %0d alarms late",
              late, measured));
endtask

// Host accesses in the first core cycle after each reset ends
task automatic boundary_first_access(string what, string read_name, logic [31:0] read_value, logic [31:0] read_mask,
                                     string write_name, logic [31:0] write_value);
  logic [31:0] value;
  logic [1:0] response;
  bit ok;
  bus.read(16'(map.address(read_name)), value, response, ok, 1'b1);
  expect_true(ok && response == 2'b00 && (value & read_mask) == read_value, $sformatf(
              "%s: %s read in the first cycle, %08h, response %0d, expected %08h under mask %08h", what, read_name,
              value, response, read_value, read_mask));
  bus.write(16'(map.address(write_name)), write_value, ORDER_TOGETHER, response, ok, 1'b1);
  expect_true(ok && response == 2'b00, $sformatf("%s: %s write right after, response %0d", what, write_name,
                                                 response));
  host.read_reg(write_name, value, ok);
  expect_true(ok && value == write_value, $sformatf("%s: %s holds %08h, written %08h", what, write_name, value,
                                                    write_value));
endtask

// Core edges at which a watched reset is first seen released and the first AXI4-Lite valid is sampled
longint boundary_release_edge;
longint boundary_valid_edge;
bit boundary_watch_valid;
int boundary_watch_port = -1;
logic boundary_reset_before = 1'b1;
always @(posedge core_clk) begin
  automatic logic level = boundary_watch_port < 0 ? core_rst_n : rx_rst_n[boundary_watch_port < 0 ? 0 :
                                                                          boundary_watch_port];
  if (boundary_watch_valid && level === 1'b1 && boundary_reset_before !== 1'b1) boundary_release_edge <= core_cycles;
  if (boundary_watch_valid && level === 1'b1 && (axil.arvalid === 1'b1 || axil.awvalid === 1'b1)) begin
    boundary_valid_edge  <= core_cycles;
    boundary_watch_valid <= 1'b0;
  end
  boundary_reset_before <= level;
end

task automatic boundary_watch(int port);
  boundary_watch_port = port;
  boundary_release_edge = -1;
  boundary_valid_edge = -2;
  boundary_watch_valid = 1;
endtask

task automatic boundary_expect_first_valid(string what);
  expect_true(boundary_release_edge >= 0 && boundary_valid_edge == boundary_release_edge, $sformatf(
              "%s: the first AXI4-Lite valid was sampled %0d core edges after the first edge with the reset released",
              what, boundary_valid_edge - boundary_release_edge));
endtask

// Release a port's rx reset between two core edges, away from its rx edges,
// and return on the core edge before, so that a transfer started now is
// sampled on the first core edge after the release. A static process makes
// the release, because the transfer must start in the same time step
int boundary_release_port = -1;
int boundary_release_after_ps;
initial begin
  forever begin
    @(posedge core_clk);
    if (boundary_release_port >= 0) begin
      #(boundary_release_after_ps);
      rx_rst_n[boundary_release_port] = 1'b1;
      boundary_release_port = -1;
    end
  end
end

task automatic boundary_release_rx_between(int port);
  int candidates[3] = '{300, 800, 1300};
  int delay_ps = 0;
  while (delay_ps == 0) begin
    @(negedge core_clk);
    foreach (candidates[i]) begin
      longint phase = ($time + 938 + candidates[i] - boundary_rx_rise_ps[port]) % BOUNDARY_RX_PERIOD_PS;
      if (delay_ps == 0 && phase >= BOUNDARY_EDGE_CLEAR_PS && phase <= BOUNDARY_RX_PERIOD_PS - BOUNDARY_EDGE_CLEAR_PS)
        delay_ps = candidates[i];
    end
  end
  boundary_release_after_ps = delay_ps;
  boundary_release_port = port;
  @(posedge core_clk);
endtask

task automatic test_axil_first_cycle();
  bit ok;
  logic [31:0] value;
  logic [1:0] response;
  string windows[3] = '{"STREAM_COUNT", "XTAP_MAX[0]", "STATS_INFO"};

  // Core reset: a read, a write and a window access in the first cycle after it
  foreach (windows[w]) begin
    string what = $sformatf("core reset %0d", w);
    boundary_watch(-1);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (16) @(posedge core_clk);
    core_rst_n <= 1'b1;
    master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
    foreach (pcs[p]) pcs[p].zero_ps = master_zero_ps;
    capture_ring = null;
    violation_ring = null;
    case (w)
      0: boundary_first_access(what, "ID", 32'h4554_534E, 32'hFFFF_FFFF, "SCRATCH", 32'h5A3C_96E1);
      1: begin
        bus.write(16'(map.address("SCRATCH")), 32'h0F1E_2D3C, ORDER_TOGETHER, response, ok, 1'b1);
        expect_true(ok && response == 2'b00, $sformatf("%s: SCRATCH write in the first cycle, response %0d", what,
                                                       response));
        host.read_reg("SCRATCH", value, ok);
        expect_true(ok && value == 32'h0F1E_2D3C, $sformatf("%s: SCRATCH holds %08h after the write", what, value));
      end
      default: ;
    endcase
    bus.read(16'(map.address(windows[w])), value, response, ok, w == 2);
    expect_true(ok && response == 2'b00, $sformatf("%s: %s window read, response %0d, value %08h", what, windows[w],
                                                   response, value));
    boundary_expect_first_valid(what);
  end

  // Receive reset of each port in turn: that port's registers in the first core cycle after it ends
  board = new();
  bring_up(8'h0F, 8'h00, 128, ok);
  if (!ok) return;
  for (int p = 0; p < 4; p++) begin
    string what = $sformatf("rx reset of port %0d", p);
    boundary_watch(p);
    boundary_clear_rx_edge(p);
    rx_rst_n[p] = 1'b0;
    repeat (12) @(negedge rx_clk[p]);
    boundary_release_rx_between(p);
    bus.read(16'(map.address(host.port_reg(p, "PORT_STATUS"))), value, response, ok, 1'b1);
    expect_true(ok && response == 2'b00 && value[1:0] != PORT_UP, $sformatf(
                "%s: PORT_STATUS read in the first core cycle after it, state %0d, response %0d", what, value[1:0],
                response));
    boundary_expect_first_valid(what);
    bus.write(16'(map.address(host.port_reg(p, "PORT_PHY_LATENCY"))), 32'(24 + p), ORDER_TOGETHER, response, ok,
              1'b1);
    host.read_reg(host.port_reg(p, "PORT_PHY_LATENCY"), value, ok);
    expect_true(ok && response == 2'b00 && value == 32'(24 + p), $sformatf(
                "%s: PORT_PHY_LATENCY written right after, reads %0d", what, value));
    host.write_reg(host.port_reg(p, "PORT_PHY_LATENCY"), pcs[p].phy_latency, ok);
    wait_locked(p, 300_000, ok);
    expect_true(ok, $sformatf("%s: the port is up and locked again", what));
  end

  // Traffic after the resets arrives whole
  send_case("all_ports.frames", 8'h0F);
  wait_sent(2_000_000, ok);
  settle("traffic after accesses in the first cycle after each reset");
endtask

// Fill the capture ring to within one record: a record that fits exactly is
// written, and the next one is dropped and counted. Every record is a whole
// number of beats, so the ring writer never pads between them
task automatic test_ring_fill_one_record();
  bit ok;
  logic [31:0] head;
  ets_frame plan[$];
  int unsigned position = 0;
  int refused = 0;
  int exact = -1;
  longint unsigned full_drops;
  capture_size_log2 = BOUNDARY_FIT_RING_LOG2;
  bring_up(8'h01, 8'h00, 256, ok);
  if (!ok) return;

  // Plan one 192-byte record and fifteen 128-byte ones, so the fifteenth fits exactly
  plan.push_back(review_long_frame(0, 129));
  if (plan[0] == null) return;
  for (int i = 0; i < 15; i++) plan.push_back(trig_frame(TRIG_PATTERN_SHORT, 0));
  foreach (plan[i]) begin
    int unsigned size = 32 * trig_units(plan[i]);
    int unsigned room = ets_dpi_ring_free_bytes(position, 0, BOUNDARY_FIT_RING_LOG2);
    if (size <= room) begin
      if (size == room) exact = i;
      position += size;
    end else refused++;
  end
  $display("[%0t] %0d records into a 2 KB ring with the tail held at 0: record %0d fits exactly, %0d refused, head %0d",
           $time, plan.size(), exact, refused, position);
  expect_true(exact == plan.size() - 2 && refused == 1, $sformatf(
              "the plan has its second-last record fit exactly (record %0d) and its last refused (%0d refused)", exact,
              refused));

  // Send the records one at a time, so no beat is in flight when the next one is checked
  foreach (plan[i]) begin
    plan[i].idle_bytes = 12;
    ring_send(plan[i], 1500);
  end
  repeat (2000) @(posedge core_clk);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == position, $sformatf("ring filled to within one record: head %0d, model %0d", head,
                                                position));
  stats_snapshot("ring filled to within one record", ok);
  stats_value(STATS_PORT, 0, STATS_DROP_CAPTURE_FULL, full_drops, ok);
  expect_true(ok && full_drops == refused, $sformatf("DROP_CAPTURE_FULL %0d, model %0d", full_drops, refused));

  // Free the ring: the next record counts the one refused
  ring_read_all();
  for (int i = 0; i < 2; i++) ring_send(trig_frame(0, 0));
  ring_settle("capture ring filled to within one record");
  expect_true(ring_ledger_check(0, 0, plan.size() + 1, "ring filled to within one record") == 0 &&
              board.frames_lost == refused, $sformatf("%0d frames counted lost, model %0d", board.frames_lost,
                                                      refused));
endtask

task automatic run_tests_boundary(string name, inout bit found);
  found = 1'b1;
  case (name)
    "review_reset_pop_phase": test_review_reset_pop_phase();
    "review_abort_waiting_token": test_review_abort_waiting_token();
    "review_xtap_sink_back_to_back": test_review_xtap_sink_back_to_back();
    "review_alarm_1g_busy": test_review_alarm_1g_busy();
    "axil_first_cycle": test_axil_first_cycle();
    "ring_fill_one_record": test_ring_fill_one_record();
    default: found = 1'b0;
  endcase
endtask
