// Second code review tests

import "DPI-C" function void ets_dpi_sched_history(
  input int port,
  input int enable
);

// Commit to done on a port with back-to-back frames, pulsed after its previous switch
localparam int REVIEW_COMMIT_LIMIT_CYCLES = 3_000;
localparam longint REVIEW_AROUND_SWITCH_PS = 1_000_000;
localparam int REVIEW_STREAM_COMMAND_LIMIT_CYCLES = 760;

// Count the handshakes of the AXI master
longint review_aw_taken;
longint review_w_taken;
longint review_b_taken;
longint review_taken_in_reset;
int review_outstanding;
bit review_watch_aw;
longint unsigned review_first_aw;
bit review_since_reset;
longint review_bready_early;

always @(posedge core_clk) begin
  automatic bit aw = axi.awvalid === 1'b1 && axi.awready === 1'b1;
  automatic bit w = axi.wvalid === 1'b1 && axi.wready === 1'b1;
  automatic bit b = axi.bvalid === 1'b1 && axi.bready === 1'b1;
  review_aw_taken <= review_aw_taken + longint'(aw);
  review_w_taken  <= review_w_taken + longint'(w);
  review_b_taken  <= review_b_taken + longint'(b);
  if (core_rst_n !== 1'b1) begin
    review_taken_in_reset <= review_taken_in_reset + longint'(aw || w || b);
    review_outstanding <= 0;
    review_since_reset <= 1'b1;
  end else begin
    review_outstanding <= review_outstanding + int'(aw) - int'(b);
    if (aw) review_since_reset <= 1'b0;

    // Count cycles with bready high after a reset and before the first new burst
    if (review_since_reset && !aw && axi.bready === 1'b1) review_bready_early <= review_bready_early + 1;
  end
  if (aw && review_watch_aw) begin
    review_first_aw <= axi.awaddr;
    review_watch_aw <= 1'b0;
  end
end

// Reads of the unit windows, each answered OKAY
task automatic review_window_reads(string what);
  string names[3] = '{"STREAM_COUNT", "XTAP_MAX[0]", "STATS_INFO"};
  logic [31:0] value;
  logic [1:0] response;
  bit ok;
  foreach (names[i]) begin
    bus.read(16'(map.address(names[i])), value, response, ok);
    expect_true(ok && response == 2'b00, $sformatf("%s: %s read, response %0d, value %08h", what, names[i],
                                                   response, value));
  end
endtask

// Wait for a cycle with a burst in the middle of its data and at least the
// wanted number of bursts without a response, then assert the core reset at
// the next edge. The memory model's counts are taken once that edge has passed
task automatic review_reset_mid_burst(int cycles, int wanted, output bit hit, output int outstanding,
                                      output longint counts[3]);
  longint start = core_cycles;
  int peak = 0;
  hit = 0;
  outstanding = 0;
  while (core_cycles - start < 400_000) begin
    @(negedge core_clk);
    if (review_outstanding > peak) peak = review_outstanding;
    if (review_outstanding >= wanted && axi.wvalid === 1'b1 && axi.wready === 1'b1 && axi.wlast !== 1'b1) begin
      hit = 1;
      outstanding = review_outstanding;
      break;
    end
  end
  if (!hit) $display("[%0t] no cycle with %0d bursts outstanding in mid-data, peak %0d", $time, wanted, peak);
  @(posedge core_clk);
  core_rst_n <= 1'b0;
  @(negedge core_clk);
  counts = '{memory.bursts, memory.beats, memory.responses};
  repeat (cycles) @(posedge core_clk);
  core_rst_n <= 1'b1;
  master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
  foreach (pcs[p]) pcs[p].zero_ps = master_zero_ps;
endtask

// Take back every frame not yet started, on every port
task automatic review_withdraw_all();
  ets_frame unsent[$];
  foreach (pcs[p]) pcs[p].withdraw(unsent);
endtask

// Copies of a traffic file's frames of one port, queued back to back
function automatic void review_port_frames(string name, int source_port, int port, int count,
                                           ref ets_frame frames[$]);
  ets_frame all[$];
  ets_frame picked[$];
  void'(read_frames({cases, "/", name}, all));
  foreach (all[i]) if (all[i].port == source_port) picked.push_back(all[i]);
  if (picked.size() == 0) begin
    fail($sformatf("%s has no frame of port %0d", name, source_port));
    return;
  end
  for (int i = 0; i < count; i++) begin
    ets_frame frame = picked[i%picked.size()].copy();
    frame.port = port;
    frame.index = frames.size();
    frames.push_back(frame);
  end
endfunction

function automatic ets_frame review_long_frame(int port, int length);
  ets_frame all[$];
  ets_frame frame;
  void'(read_frames({cases, "/one_port.frames"}, all));
  foreach (all[i]) begin
    if (all[i].length() != length) continue;
    frame = all[i].copy();
    frame.port = port;
    frame.idle_bytes = 12;
    return frame;
  end
  fail($sformatf("one_port.frames has no %0d-byte frame", length));
  return null;
endfunction

task automatic review_queue(ets_frame frames[$]);
  foreach (frames[i]) begin
    board.add(frames[i]);
    pcs[frames[i].port].to_send.put(frames[i]);
  end
endtask

// Take back a port's frames that have not started
task automatic review_hold(int port);
  ets_frame unsent[$];
  pcs[port].hold = 1;
  pcs[port].withdraw(unsent);
  board.withdraw(unsent);
endtask

function automatic int review_started(ets_frame frames[$]);
  int count = 0;
  foreach (frames[i]) count += frames[i].sfd_sent;
  return count;
endfunction

// Check frames received against the port's counters
task automatic review_port_counters(int port, int received, longint unsigned expected_reset, string what);
  longint unsigned value[4];
  int counters[4] = '{STATS_FRAMES, STATS_DROP_SFD, STATS_DROP_QUEUE, STATS_DROP_RESET};
  int written = 0;
  bit ok;
  stats_snapshot(what, ok);
  foreach (counters[i]) stats_value(STATS_PORT, port, counters[i], value[i], ok);
  foreach (board.by_seq[seq]) written += board.by_seq[seq].word0.port == port;
  $display("[%0t] port %0d: %0d received, FRAMES %0d, DROP_SFD %0d, DROP_QUEUE %0d, DROP_RESET %0d, %0d records",
           $time, port, received, value[0], value[1], value[2], value[3], written);
  expect_true(ok && received == value[0] + value[1] + value[2] + value[3], $sformatf(
              "%s: port %0d received %0d = FRAMES %0d + DROP_SFD %0d + DROP_QUEUE %0d + DROP_RESET %0d",
              what,
              port,
              received,
              value[0],
              value[1],
              value[2],
              value[3]
              ));
  if (expected_reset != '1)
    expect_true(ok && value[3] == expected_reset, $sformatf(
                "%s: port %0d DROP_RESET %0d, expected %0d", what, port, value[3], expected_reset));
endtask

// Commit a list on a port and time it from the command to the end of busy
task automatic review_commit(int port, logic [7:0] gates[$], int unsigned intervals[$], int unsigned cycle_ns,
                             int unsigned margin_ns, output longint busy_cycles, output logic [3:0] status,
                             output bit ok);
  ets_time_t change;
  ets_time_t zero = '0;
  ets_key_t now;
  logic [31:0] value;
  longint start;
  int unsigned cycle;
  ok = 1;
  change_ahead(margin_ns, change, ok);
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
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), gates.size(), ok);
  read_master_time(now, ok);
  if (commit_expected(change, now) != ST_OK)
    fail($sformatf("port %0d commit: change time %0d ns ahead of the master time, not a sure acceptance", port,
                   change_lead_ns(change, now)));
  host.set(host.port_reg(port, "SCHED_CMD"), 32'h1, ok);
  start = core_cycles;
  do host.read_reg(host.port_reg(port, "SCHED_STATUS"), value, ok); while (ok && value[4] && core_cycles - start < 200_000);
  busy_cycles = core_cycles - start;
  status = value[3:0];
  ok &= !value[4];
  $display("[%0t] port %0d commit of %0d entries: status %0d after %0d cycles%s", $time, port, gates.size(), status,
           busy_cycles, value[4] ? ", still busy" : "");
  if (!ok || status != ST_OK) return;
  void'(ets_dpi_cycle_status(cycle_ns, 1_000_000_000, cycle));
  void'(ets_dpi_gcl_commit(port, gates.size(), cycle, 0, 0, 0, change.sec, change.ns, change.frac));
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, 0);
endtask

// Wait for the pending change of a port to take effect
task automatic review_wait_switch(int port, output bit ok);
  logic [31:0] value;
  longint start = core_cycles;
  do begin
    repeat (50) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), value, ok);
  end while (ok && value[5] && core_cycles - start < 200_000);
  ok &= !value[5];
  expect_true(ok, $sformatf("port %0d change took effect after %0d cycles", port, core_cycles - start));
endtask

function automatic ets_key_t review_switch_key(int port);
  ets_key_t key = '0;
  longint unsigned sec;
  int unsigned ns;
  int unsigned frac;
  ets_dpi_switch_time(port, sec, ns, frac);
  key.ts.sec  = sec[47:0];
  key.ts.ns   = ns[29:0];
  key.ts.frac = frac[15:0];
  return key;
endfunction

// Records of a port within 1 us of a switch, which the scoreboard has checked
function automatic int review_records_around(int port, ets_key_t when);
  int count = 0;
  longint unsigned centre = longint'(when.ts.sec) * 1_000_000_000_000 + longint'(when.ts.ns) * 1000;
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    longint unsigned stamp = longint'(header.sec) * 1_000_000_000_000 + longint'(header.ns) * 1000;
    if (header.word0.rec_type != REC_CAPTURE || header.word0.port != port) continue;
    if (stamp + REVIEW_AROUND_SWITCH_PS > centre && stamp < centre + REVIEW_AROUND_SWITCH_PS) count++;
  end
  return count;
endfunction

// Cut the next frame of a list in mid-frame with an rx reset
task automatic review_cut_next(int port, ets_frame frames[$], int words_in, output ets_frame cut);
  longint start = core_cycles;
  cut = null;
  foreach (frames[i]) begin
    if (frames[i].sfd_sent) continue;
    cut = frames[i];
    break;
  end
  if (cut == null) begin
    fail($sformatf("port %0d has no frame left to cut", port));
    return;
  end
  while (!cut.sfd_sent && core_cycles - start < 100_000) @(posedge core_clk);
  repeat (words_in) @(posedge rx_clk[port]);
  expect_true(cut.sfd_sent && !cut.done, $sformatf("port %0d frame %0d on the tap when the rx reset asserts", port,
                                                   cut.index));
  pcs[port].drive_through_reset = 1;
  reset_rx(port, 12);
endtask

// Core resets with sixteen write bursts outstanding and one in mid-data, each
// followed by a read of another register or unit window in the first cycle
// after the reset, then traffic that must arrive whole
localparam int REVIEW_BURSTS_WANTED = 16;

task automatic test_reset_core_mid();
  string names[5] = '{"ID", "STREAM_STATUS", "XTAP_MAX[0]", "STATS_STATUS", "STATS_INFO"};
  logic [31:0] masks[5] = '{32'hFFFF_FFFF, 32'h10, 32'hFFFF_FFFF, 32'h1, 32'h00FF_0000};
  logic [31:0] expected[5] = '{32'h4554_534E, 32'h10, 32'h7FFF_FFFF, 32'h1, 32'h0016_0000};
  bit ok;
  bit hit;
  int outstanding;
  logic [31:0] value;
  logic [1:0] response;
  longint taken[3];
  longint counts[3];

  // Responses 2 us late hold every slot at line rate
  memory.delay_max_ps = 2_000_000;
  memory.delay_fixed = 1;
  foreach (names[round]) begin
    board = new();
    review_watch_aw = 1'b1;
    bring_up(8'hFF, 8'h00, 128, ok);
    if (!ok) return;
    for (int r = 0; r < 6; r++) send_case("line_rate_64.frames", 8'hFF);
    review_reset_mid_burst(10, REVIEW_BURSTS_WANTED, hit, outstanding, counts);
    bus.read(16'(map.address(names[round])), value, response, ok, 1'b1);
    $display("[%0t] core reset %0d with %0d bursts outstanding, one in mid-data", $time, round, outstanding);
    expect_true(hit, $sformatf("core reset %0d asserted with %0d of %0d bursts outstanding and W beats pending",
                               round, outstanding, REVIEW_BURSTS_WANTED));
    expect_true(ok && response == 2'b00 && (value & masks[round]) == expected[round], $sformatf(
                "%s read in the first cycle after core reset %0d: %08h, response %0d, expected %08h under mask %08h",
                names[round], round, value, response, expected[round], masks[round]));

    // The first burst after enabling starts at the capture ring's base
    expect_true(review_first_aw == CAPTURE_BASE, $sformatf(
                "first burst after enabling the rings for reset %0d at %h, the capture ring's base", round,
                review_first_aw));

    // Nothing moves on the master from the reset edge until a ring is enabled
    taken = '{review_aw_taken, review_w_taken, review_b_taken};
    review_withdraw_all();
    wait_sent(200_000, ok);
    host.read_reg("CAPTURE.RING_HEAD", value, ok);
    expect_true(ok && value == 0, $sformatf("capture ring head %0d after core reset %0d", value, round));
    expect_true(review_taken_in_reset == 0, $sformatf("%0d AXI transfers taken in reset", review_taken_in_reset));
    expect_true(review_aw_taken == taken[0] && review_w_taken == taken[1] && review_b_taken == taken[2],
                $sformatf("no AXI transfer after core reset %0d until a ring is enabled (%0d AW, %0d W, %0d B)",
                          round, review_aw_taken - taken[0], review_w_taken - taken[1], review_b_taken - taken[2]));
    expect_true(memory.bursts == counts[0] && memory.beats == counts[1] && memory.responses == counts[2], $sformatf(
                "the memory model saw nothing from the edge of core reset %0d on (%0d bursts, %0d beats, %0d responses)",
                round, memory.bursts - counts[0], memory.beats - counts[1], memory.responses - counts[2]));
    expect_true(review_bready_early == 0, $sformatf(
                "bready low from core reset %0d until the first new burst (%0d cycles high)", round,
                review_bready_early));
    capture_ring = null;
    violation_ring = null;
  end

  // Start over: configuration and rings are gone, frames after re-enable must arrive
  board = new();
  review_watch_aw = 1'b1;
  bring_up(8'hFF, 8'h00, 128, ok);
  if (!ok) return;
  send_case("all_ports.frames", 8'hFF);
  wait_sent(2_000_000, ok);
  settle("traffic after core resets with bursts outstanding");
  begin
    int queue_drops[NUM_PORTS] = '{default: 0};
    identity_check("traffic after core resets", 8'hFF, queue_drops);
  end
  begin
    int first_flagged = 0;
    bit seen[NUM_PORTS];
    foreach (board.by_seq[seq]) begin
      int port = board.by_seq[seq].word0.port;
      if (seen[port]) continue;
      seen[port] = 1;
      first_flagged += board.by_seq[seq].word0.discontinuity;
    end
    expect_true(first_flagged == NUM_PORTS, $sformatf(
                "first record of %0d of 8 ports after the core reset carries the discontinuity flag", first_flagged));
  end
  expect_true(review_first_aw == CAPTURE_BASE, $sformatf(
              "first burst after the last reset at %h, the capture ring's base", review_first_aw));
  expect_true(review_outstanding == 0 && review_bready_early == 0, $sformatf(
              "every burst after the resets answered (%0d outstanding)", review_outstanding));
  expect_true(memory.protocol_errors == 0, $sformatf("%0d AXI protocol errors", memory.protocol_errors));
endtask

// Cut a 1,518-byte frame on busy port 3 with its rx reset
task automatic test_reset_rx_mid();
  bit ok;
  ets_frame frames[$];
  ets_frame more[$];
  ets_frame long_frame;
  ets_frame unreceived[$];
  longint reset_edge;
  int received = 0;
  int cut = 0;
  int cut_drops = -1;
  bring_up(8'hFF, 8'h00, 128, ok);
  if (!ok) return;
  for (int r = 0; r < 6; r++) send_case("line_rate_64.frames", 8'hF7);
  review_port_frames("line_rate_64.frames", 3, 3, 24, frames);
  long_frame = review_long_frame(3, 1518);
  if (long_frame == null) return;
  long_frame.index = frames.size();
  frames.push_back(long_frame);
  review_port_frames("line_rate_64.frames", 3, 3, 24, frames);
  review_queue(frames);

  // Keep the tap running through the reset, so the first word after it carries traffic
  while (!long_frame.sfd_sent) @(posedge core_clk);
  repeat (40) @(posedge rx_clk[3]);
  // Check the tap in mid-frame; its monitor exists only at the full size
`ifndef ETS_REDUCED
  expect_true(tb_cover.g_tap[3].in_frame && !long_frame.done, "port 3 in mid-frame when its rx reset asserts");
`else
  expect_true(0, "port 3 exists at the full size only");
`endif
  $display("[%0t] rx reset of port 3, 320 bytes into a 1,518-byte frame", $time);
  pcs[3].drive_through_reset = 1;
  reset_rx(3, 12);
  review_window_reads("after the rx reset of port 3");
  review_hold(3);
  expect_true(long_frame.cut, "the 1,518-byte frame was cut by the reset");

  // Sort port 3's frames by the model's rule at edge R. A frame cut off is
  // counted in the next record's drops field, so it must not be skipped
  reset_edge = pcs[3].reset_edges[pcs[3].reset_edges.size()-1];
  foreach (frames[i]) begin
    int outcome = drain_at_reset(frames[i], reset_edge);
    if (outcome == DRAIN_OUTCOME_NONE) begin
      if (frames[i].sfd_edge >= 0) unreceived.push_back(frames[i]);
      continue;
    end
    received++;
    cut += outcome == DRAIN_OUTCOME_CUT;
    frames[i].cut = 0;
  end
  board.withdraw(unreceived);
  $display("[%0t] port 3 at edge R %0d: model %0d frames received, %0d cut off, %0d on the tap not received", $time,
           reset_edge, received, cut, unreceived.size());
  expect_true(cut == 1 && long_frame.cut == 0, $sformatf(
              "model cuts off the 1,518-byte frame alone (%0d frames cut)", cut));
  wait_sent(2_000_000, ok);
  wait_locked(3, 200_000, ok);
  expect_true(ok, "port 3 locks again after its rx reset");
  pcs[3].hold = 0;
  review_port_frames("line_rate_64.frames", 3, 3, 16, more);
  review_queue(more);
  foreach (more[i]) frames.push_back(more[i]);
  wait_sent(400_000, ok);
  settle("rx reset of port 3 in mid-frame, other ports untouched");
  expect_true(board.frames_lost == cut, $sformatf("%0d frames in drops fields, model %0d", board.frames_lost, cut));
  review_port_counters(3, received + review_started(more), cut, "rx reset in mid-frame");
  begin
    int queue_drops[NUM_PORTS] = '{default: 0};
    queue_drops[3] = DRAIN_UNCHECKED;
    identity_check("rx reset in mid-frame", 8'hFF, queue_drops);
  end

  // Only each port's first record after the core reset and port 3's first record after the cut are flagged
  begin
    longint cut_ps = longint'(long_frame.arrival_sec) * 1_000_000_000_000 + longint'(long_frame.arrival_ns) * 1000;
    int records[NUM_PORTS];
    int flagged[NUM_PORTS];
    int wrong = 0;
    bit after_cut = 0;
    foreach (board.by_seq[seq]) begin
      ets_capture_hdr_t header = board.by_seq[seq];
      int port = header.word0.port;
      longint stamp_ps = longint'(header.sec) * 1_000_000_000_000 + longint'(header.ns) * 1000;
      bit wanted = records[port] == 0;
      if (header.word0.rec_type != REC_CAPTURE) continue;
      if (port == 3 && !after_cut && stamp_ps > cut_ps) begin
        after_cut = 1;
        wanted = 1;
        cut_drops = header.drops;
      end
      records[port]++;
      flagged[port] += header.word0.discontinuity;
      wrong += header.word0.discontinuity != wanted;
    end
    $display("[%0t] discontinuity flags per port: %p", $time, flagged);
    expect_true(after_cut && wrong == 0 && flagged[3] == 2, $sformatf(
                "discontinuity flag on port 3's first record after the cut and on no record it does not belong to (%0d wrong)",
                wrong));
    expect_true(cut_drops == cut, $sformatf("port 3's first record after the cut carries %0d drops, model %0d",
                                            cut_drops, cut));
  end
endtask

// Queue 600 more back-to-back 64-byte frames (about 40 us) on a port,
// starting 20 us before a switch time
task automatic review_traffic_before(int port, ets_key_t when, ref ets_frame frames[$]);
  ets_frame more[$];
  int first = frames.size();
  wait_change_within(when.ts, 20_000);
  review_port_frames("line_rate_64.frames", 0, port, 600, frames);
  for (int i = first; i < frames.size(); i++) more.push_back(frames[i]);
  review_queue(more);
endtask

// Gate lists that tell the banks apart: class 0 closed, open, and closed on three entries
logic [7:0] review_closed_gates[$] = '{8'hFE, 8'hFE};
int unsigned review_closed_intervals[$] = '{500, 500};
logic [7:0] review_open_gates[$] = '{8'hFF};
int unsigned review_open_intervals[$] = '{1000};
logic [7:0] review_third_gates[$] = '{8'hFE, 8'hFE, 8'hFE};
int unsigned review_third_intervals[$] = '{300, 300, 400};

// Two commits, each right after the switch before it, under back-to-back 64-byte frames
task automatic test_review_bank_release();
  bit ok;
  ets_frame frames[$];
  longint busy[3];
  logic [3:0] status;
  ets_key_t switches[3];
  ets_time_t zero = '0;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  ets_dpi_sched_history(0, 1);
  load_schedule(0, review_closed_gates, review_closed_intervals, 1, 1_000_000, zero, zero, ok);

  // Queue about 40 us of back-to-back 64-byte frames, and as much again from
  // 20 us before each switch, so that every commit and switch meets traffic
  review_port_frames("line_rate_64.frames", 0, 0, 600, frames);
  $display("[%0t] %0d back-to-back 64-byte frames on port 0", $time, frames.size());
  review_queue(frames);
  repeat (2000) @(posedge core_clk);

  // Commit into the free bank, then twice into the bank that the switch before released
  review_commit(0, review_open_gates, review_open_intervals, 1000, COMMIT_AHEAD_NS, busy[0], status, ok);
  expect_true(ok && status == ST_OK, $sformatf("first commit under traffic: status %0d", status));
  switches[0] = review_switch_key(0);
  review_traffic_before(0, switches[0], frames);
  review_wait_switch(0, ok);
  review_commit(0, review_third_gates, review_third_intervals, 1000, COMMIT_AHEAD_NS, busy[1], status, ok);
  expect_true(ok && status == ST_OK, $sformatf("commit right after the first switch: status %0d", status));
  switches[1] = review_switch_key(0);
  review_traffic_before(0, switches[1], frames);
  review_wait_switch(0, ok);
  review_commit(0, review_open_gates, review_open_intervals, 1000, COMMIT_AHEAD_NS, busy[2], status, ok);
  expect_true(ok && status == ST_OK, $sformatf("commit right after the second switch: status %0d", status));
  switches[2] = review_switch_key(0);
  for (int i = 1; i < 3; i++)
    expect_true(busy[i] <= REVIEW_COMMIT_LIMIT_CYCLES, $sformatf(
                "commit %0d after a switch under line-rate traffic: %0d cycles from command to done, limit %0d",
                i + 1,
                busy[i],
                REVIEW_COMMIT_LIMIT_CYCLES
                ));
  wait_sent(2_000_000, ok);
  settle("three commits under back-to-back 64-byte frames, every frame against its bank");
  expect_true(board.frames_lost == 0, $sformatf("%0d frames dropped around the commits", board.frames_lost));
  for (int i = 0; i < 2; i++)
    expect_true(review_records_around(0, switches[i]) > 0, $sformatf(
                "switch %0d at %0d.%09d: %0d records within 1 us of it checked against the model",
                i + 1,
                switches[i].ts.sec,
                switches[i].ts.ns,
                review_records_around(0, switches[i])
                ));
  $display("commit to done: %0d, %0d and %0d cycles", busy[0], busy[1], busy[2]);
endtask

// An rx reset cuts a frame just before a switch, and the next commit must still complete
task automatic test_review_bank_rx_reset();
  bit ok;
  ets_frame frames[$];
  ets_frame more[$];
  ets_frame cut;
  ets_frame unreceived[$];
  longint reset_edge;
  int received = 0;
  int cut_off = 0;
  longint busy;
  logic [3:0] status;
  ets_key_t now;
  ets_key_t target;
  longint wait_ns;
  ets_time_t zero = '0;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  ets_dpi_sched_history(0, 1);
  load_schedule(0, review_closed_gates, review_closed_intervals, 1, 1_000_000, zero, zero, ok);
  review_port_frames("line_rate_64.frames", 0, 0, 600, frames);
  review_queue(frames);
  repeat (2000) @(posedge core_clk);
  review_commit(0, review_open_gates, review_open_intervals, 1000, COMMIT_AHEAD_NS, busy, status, ok);
  expect_true(ok && status == ST_OK, $sformatf("commit under traffic: status %0d", status));

  // Reset port 0's rx domain in mid-frame about 1 us before the switch
  target = review_switch_key(0);
  review_traffic_before(0, target, frames);
  read_master_time(now, ok);
  wait_ns = (longint'(target.ts.sec) - longint'(now.ts.sec)) * 1_000_000_000 + longint'(target.ts.ns) -
      longint'(now.ts.ns) - 1000;
  if (wait_ns > 0) repeat (int'(wait_ns * 1000 / 1876)) @(posedge core_clk);
  $display("[%0t] rx reset of port 0 in mid-frame, about 1 us before the switch at %0d.%09d", $time, target.ts.sec,
           target.ts.ns);
  review_cut_next(0, frames, 3, cut);
  review_hold(0);
  expect_true(cut != null && cut.cut, "the frame on the tap was cut by the reset");

  // Sort port 0's frames by the drain rule at edge R: a frame cut off must be in a drops field
  reset_edge = pcs[0].reset_edges[pcs[0].reset_edges.size()-1];
  foreach (frames[i]) begin
    int outcome = drain_at_reset(frames[i], reset_edge);
    if (outcome == DRAIN_OUTCOME_NONE) begin
      if (frames[i].sfd_edge >= 0) unreceived.push_back(frames[i]);
      continue;
    end
    received++;
    cut_off += outcome == DRAIN_OUTCOME_CUT;
    frames[i].cut = 0;
  end
  board.withdraw(unreceived);
  $display("[%0t] port 0 at edge R %0d: model %0d frames received, %0d cut off, %0d on the tap not received", $time,
           reset_edge, received, cut_off, unreceived.size());
  review_wait_switch(0, ok);
  wait_locked(0, 200_000, ok);
  expect_true(ok, "port 0 locks again after its rx reset");
  pcs[0].hold = 0;
  review_port_frames("line_rate_64.frames", 0, 0, 600, more);
  review_queue(more);
  repeat (2000) @(posedge core_clk);

  // CR-1: the old bank must be released although a frame on it was removed
  review_commit(0, review_third_gates, review_third_intervals, 1000, COMMIT_AHEAD_NS, busy, status, ok);
  expect_true(ok && status == ST_OK && busy <= REVIEW_COMMIT_LIMIT_CYCLES, $sformatf(
              "CR-1: commit after the rx reset: status %0d after %0d cycles, limit %0d",
              status,
              busy,
              REVIEW_COMMIT_LIMIT_CYCLES
              ));
  review_wait_switch(0, ok);
  wait_sent(2_000_000, ok);
  settle("rx reset in mid-frame before a switch, then a further commit");
  review_port_counters(0, received + review_started(more), cut_off, "rx reset in mid-frame before a switch");
  begin
    int queue_drops[NUM_PORTS] = '{default: 0};
    queue_drops[0] = DRAIN_UNCHECKED;
    identity_check("rx reset in mid-frame before a switch", 8'h01, queue_drops);
  end
endtask

// A start token discarded while the port is down, then an rx reset before its end descriptor
task automatic test_review_discard_reset();
  bit ok;
  ets_frame first;
  ets_frame second;
  ets_frame after[$];
  ets_frame sent[$];
  logic [31:0] value;
  int timeout_cycles = 4000;
  longint release_ps;
  bring_up(8'h01, 8'h00, 128, ok);
  if (!ok) return;

  // Stop the ticks, so the port goes down a fixed time after its last start token. The receive
  // side takes the tick setting at activation, so the port is disabled and enabled again
  host.set(host.port_reg(0, "PORT_TICK"), 0, ok);
  host.set(host.port_reg(0, "PORT_DOWN_TIMEOUT"), 32'(timeout_cycles), ok);
  host.set(host.port_reg(0, "PORT_CTRL"), 32'h0, ok);
  host.set(host.port_reg(0, "PORT_CMD"), 32'h1, ok);
  ports_wait_state(0, PORT_DOWN, 100_000, ok);
  host.set(host.port_reg(0, "PORT_CTRL"), 32'h1, ok);
  host.set(host.port_reg(0, "PORT_CMD"), 32'h1, ok);
  ports_wait_state(0, PORT_UP, 100_000, ok);
  expect_true(ok, "port 0 up again without ticks");
  review_port_frames("line_rate_64.frames", 0, 0, 1, sent);
  first = sent[0];
  second = review_long_frame(0, 1518);
  if (second == null) return;
  sent.push_back(second);

  // Start the long frame just after the timeout, before the disable reaches the rx side
  board.add(first);
  pcs[0].to_send.put(first);
  while (!first.sfd_sent) @(posedge core_clk);
  release_ps = first.sfd_edge_ps + pcs[0].zero_ps + longint'(timeout_cycles) * 1876 + 10_000;
  if (release_ps > $time) #(release_ps - $time);
  board.add(second);
  pcs[0].to_send.put(second);
  while (!second.sfd_sent) @(posedge core_clk);

  // A port still up 250 ns into the frame took its start token, which would have restarted the timeout
  repeat (40) @(posedge rx_clk[0]);
  host.read_reg(host.port_reg(0, "PORT_STATUS"), value, ok);
  $display("[%0t] 320 bytes into the long frame, port 0 state %0d", $time, value[1:0]);
  expect_true(ok && value[1:0] != PORT_UP, $sformatf(
              "port 0 left up before the long frame's start token (state %0d)", value[1:0]));
  pcs[0].drive_through_reset = 1;
  reset_rx(0, 12);
  expect_true(second.cut, "the long frame was cut by the rx reset");

  // The cut frame was received, so a later record of port 0 must count it
  second.cut = 0;

  // Bring the port back with ticks and send more
  host.set(host.port_reg(0, "PORT_TICK"), 16, ok);
  host.set(host.port_reg(0, "PORT_DOWN_TIMEOUT"), 533_333, ok);
  host.set(host.port_reg(0, "PORT_CMD"), 32'h1, ok);
  wait_locked(0, 200_000, ok);
  expect_true(ok, "port 0 up again");
  review_port_frames("line_rate_64.frames", 0, 0, 16, after);
  review_queue(after);
  foreach (after[i]) sent.push_back(after[i]);
  wait_sent(400_000, ok);
  settle("start token discarded while down, end descriptor removed by an rx reset");
  review_port_counters(0, review_started(sent), '1, "frame between a discarded start token and an rx reset");

  // The long frame's start token was discarded while the port was down and
  // its end descriptor never written, so it is in DROP_RESET and no frame in DROP_QUEUE
  begin
    int queue_drops[NUM_PORTS] = '{default: 0};
    identity_check("frame between a discarded start token and an rx reset", 8'h01, queue_drops);
  end
endtask

// Disable the capture ring, or enable it again from its base with a new reader
task automatic review_capture_enable(bit enable, output bit ok);
  ok = 1;
  if (enable) host.set("CAPTURE.RING_TAIL", 0, ok);
  host.set("CAPTURE.RING_CTRL", 32'(enable) | (32'(capture_size_log2) << 8), ok);
  host.set("CAPTURE.RING_CMD", 32'h1, ok);
  if (enable) capture_ring = new(memory, board, CAPTURE_BASE, capture_size_log2, 0);
  repeat (1000) @(posedge core_clk);
endtask

// Step master time by 1 us and check the status
task automatic review_step(string what);
  bit ok;
  logic [3:0] status;
  ets_time_t offset = '0;
  offset.ns = 30'd1000;
  step_master(1'b0, offset, status, ok);
  expect_true(ok && status == ST_OK, $sformatf("step %s: status %0d", what, status));
  repeat (2000) @(posedge core_clk);
endtask

// Step records lost at a disabled capture ring while port 0 is disabled
task automatic test_review_step_lost();
  bit ok;
  logic [31:0] lost;
  logic [63:0] word0;
  ets_frame frames[$];
  int flagged = 0;
  int first_seq = -1;
  bring_up(8'h02, 8'h00, 64, ok);
  if (!ok) return;
  if (!map.has("TRIG_STEPS_LOST")) begin
    fail("the register map has no TRIG_STEPS_LOST");
    return;
  end

  // Lose a step record, then let a capture record of port 1 leave first
  review_capture_enable(0, ok);
  review_step("with the capture ring disabled");
  host.read_reg("TRIG_STEPS_LOST", lost, ok);
  expect_true(ok && lost == 1, $sformatf("TRIG_STEPS_LOST %0d after one step at a disabled ring", lost));
  review_capture_enable(1, ok);
  review_port_frames("line_rate_64.frames", 1, 1, 4, frames);
  foreach (frames[i]) frames[i].idle_bytes = 200;
  review_queue(frames);
  wait_sent(100_000, ok);
  drain_rings(20_000);
  foreach (board.by_seq[seq]) begin
    word0 = board.by_seq[seq].word0;
    if (word0[15]) flagged++;
    if (first_seq < 0) first_seq = int'(seq);
  end
  expect_true(flagged == 1 && first_seq >= 0 && board.by_seq[first_seq].word0[15], $sformatf(
              "step lost set in the first capture record after the loss only (%0d of %0d records)",
              flagged,
              board.by_seq.size()
              ));

  // Lose a second one, then let a step record leave first
  review_capture_enable(0, ok);
  review_step("with the capture ring disabled again");
  review_capture_enable(1, ok);
  review_step("with the capture ring enabled");
  host.read_reg("TRIG_STEPS_LOST", lost, ok);
  expect_true(ok && lost == 2, $sformatf("TRIG_STEPS_LOST %0d after two lost step records", lost));
  drain_rings(20_000);
  expect_true(capture_ring.step_records.size() == 1 && capture_ring.step_records[0][15], $sformatf(
              "the step record after the second loss carries step lost (%0d step records)",
              capture_ring.step_records.size()));
  // Take the lost step records out of the sequence gaps, which the scoreboard books against frames
  drain_rings(20_000);
  board.sequence_gaps -= lost;
  settle("step records lost at a disabled ring with port 0 disabled");
  expect_true(board.frames_lost == 0, $sformatf("no drop field counts the lost steps (%0d)", board.frames_lost));
endtask

// Records held in the staging buffer when the capture ring is disabled
task automatic test_review_ring_disable();
  bit ok;
  ets_frame frames[$];
  ets_frame more[$];
  ets_frame sent[$];
  capture_size_log2 = 16;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;

  // Keep partial bursts in the staging buffer with a long flush time
  host.set("CAPTURE.RING_COALESCE", 32'd64 | (32'd60_000 << 16), ok);
  host.set("CAPTURE.RING_CMD", 32'h1, ok);
  review_port_frames("line_rate_64.frames", 0, 0, 5, frames);
  foreach (frames[i]) sent.push_back(frames[i]);
  review_queue(frames);
  wait_sent(100_000, ok);
  repeat (2000) @(posedge core_clk);
  drain_rings(2000);
  $display("[%0t] capture ring disabled with %0d records of %0d not yet written", $time,
           board.outstanding(), frames.size());
  expect_true(board.outstanding() > 0, "records wait in the staging buffer when the ring is disabled");
  review_capture_enable(0, ok);

  // Enable the ring again: whatever was lost shows in port 0's next record
  host.set("CAPTURE.RING_COALESCE", 32'd64 | (32'd512 << 16), ok);
  review_capture_enable(1, ok);
  review_port_frames("line_rate_64.frames", 0, 0, 8, more);
  foreach (more[i]) sent.push_back(more[i]);
  review_queue(more);
  wait_sent(100_000, ok);
  settle("records in the staging buffer when the capture ring is disabled");
  review_port_counters(0, review_started(sent), 0, "staging buffer at ring disable");
  begin
    longint unsigned stopped;
    stats_value(STATS_PORT, 0, STATS_DROP_STOPPED, stopped, ok);
    expect_true(ok && stopped == board.frames_lost && stopped > 0, $sformatf(
                "DROP_STOPPED %0d, drop fields %0d", stopped, board.frames_lost));
  end
endtask

// Cross-tap timeout records lost at a disabled violation ring
task automatic test_review_timeout_lost();
  bit ok;
  ets_frame frames[$];
  logic [31:0] timeouts;
  longint unsigned dropped;
  if (!xtap_present()) return;
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  host.set("VIOLATION.RING_CTRL", 32'(violation_size_log2) << 8, ok);
  host.set("VIOLATION.RING_CMD", 32'h1, ok);
  set_pair(0, 1, 0, 1, 0, 1000, 2000, ok);

  // Send source frames with no copy on the sink port, so each times out
  review_port_frames("line_rate_64.frames", 0, 0, 12, frames);
  foreach (frames[i]) frames[i].idle_bytes = 200;
  review_queue(frames);
  wait_sent(200_000, ok);
  wait_timeout(2000);
  settle("source frames whose copies never come");
  host.read_reg(host.port_reg(0, "XTAP_TIMEOUTS"), timeouts, ok);
  stats_snapshot("timeout records lost", ok);
  stats_value(STATS_PORT, 0, STATS_DROP_VIOLATION, dropped, ok);
  expect_true(ok && timeouts == frames.size() && dropped == timeouts, $sformatf(
              "%0d timeout records of %0d source frames, DROP_VIOLATION of port 0 %0d",
              timeouts,
              frames.size(),
              dropped
              ));
endtask

// Run one stream command against the model and time it to the end of busy
task automatic review_stream_command(int op, int port, ets_frame frame, int id, int unsigned offset_ns,
                                     int unsigned length_ns, inout longint worst, output bit ok);
  int kind;
  int expected;
  ets_key_t issued;
  ets_key_t finished;
  logic [31:0] value;
  bit step_ok;
  longint start;
  longint latency;
  stream_operands(port, frame, id, offset_ns, length_ns, 3, kind, ok);
  read_master_time(issued, step_ok);
  ok &= step_ok;
  host.write_reg("STREAM_CMD", 32'(op), step_ok);
  ok &= step_ok;
  start = core_cycles;
  do host.read_reg("STREAM_STATUS", value, step_ok); while (step_ok && value[4] && core_cycles - start < 100_000);
  latency = core_cycles - start;
  ok &= step_ok && !value[4];
  if (latency > worst) worst = latency;
  read_master_time(finished, step_ok);
  if (op == STREAM_INSERT)
    expected = ets_dpi_stream_insert(id, offset_ns, length_ns, 3, issued.ts.sec, issued.ts.ns, finished.ts.sec,
                                     finished.ts.ns);
  else expected = ets_dpi_stream_delete(issued.ts.sec, issued.ts.ns, finished.ts.sec, finished.ts.ns);
  expect_true(ok && value[3:0] == expected[3:0], $sformatf(
              "stream %s under load, port %0d id %0d: status %0d, model %0d, done within %0d cycles",
              op == STREAM_INSERT ? "insert" : "delete",
              port,
              id,
              value[3:0],
              expected,
              latency
              ));
endtask

// Inserts, moves and deletes while every port carries back-to-back 64-byte
// frames. Each port sends its keys in segments of back-to-back copies, all
// ports in step, and every command changes the key its port is sending at
// that moment, so each command meets several lookups of its own key. The
// model keeps one change per key between ring reads, so no key changes twice
localparam int REVIEW_STREAM_SEGMENTS = 8;
localparam int REVIEW_STREAM_COPIES = 96;
localparam int REVIEW_STREAM_GROUPS = REVIEW_STREAM_SEGMENTS / 2;

// Distinct stream keys of a port in a traffic file
function automatic void review_port_keys(int port, int count, output ets_frame keys[$]);
  ets_frame all[$];
  string seen[string];
  keys = {};
  void'(read_frames({cases, "/line_rate_64.frames"}, all));
  foreach (all[i]) begin
    string key = "";
    if (all[i].port != port || keys.size() >= count) continue;
    for (int b = 0; b < 6; b++) key = {key, $sformatf("%02h", all[i].bytes[b])};
    key = {key, $sformatf(" %0d %0d %0d", all[i].tags, all[i].vid, all[i].pcp)};
    if (seen.exists(key)) continue;
    seen[key] = key;
    keys.push_back(all[i]);
  end
endfunction

function automatic ets_frame review_copy(ets_frame frame, int port, int index);
  ets_frame copy = frame.copy();
  copy.port = port;
  copy.idle_bytes = 12;
  copy.index = index;
  return copy;
endfunction

task automatic test_review_stream_load();
  bit ok;
  ets_frame template;
  ets_frame keys[NUM_PORTS][$];
  ets_frame first[REVIEW_STREAM_GROUPS][$];
  ets_frame second[REVIEW_STREAM_GROUPS][$];
  ets_frame mover[REVIEW_STREAM_GROUPS];
  ets_frame traffic[NUM_PORTS][$];
  int moved_sent[REVIEW_STREAM_GROUPS];
  longint worst = 0;
  longint worst_kind[3];
  longint idle_read;
  logic [31:0] value;
  int commands = 0;
  int moves_before;
  bit commands_ok = 1;
  if (!stream_table_present()) return;
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  stream_model_start();
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_key_mode(p, 0, ok);
    load_open_schedule(p, 1000 + 7 * p, ok, 0);
  end
  wait_switched(8'hFF);

  // Time one status read with the table idle, the resolution of the latency
  idle_read = core_cycles;
  host.read_reg("STREAM_STATUS", value, ok);
  idle_read = core_cycles - idle_read;

  // Per group on port 0, four keys in a way-0 bucket and four behind them in a way-1 bucket,
  // so that a ninth key with the same two buckets moves one of the first four
  template = case_frame("line_rate_64.frames", 0, 0);
  if (template == null) return;
  for (int g = 0; g < REVIEW_STREAM_GROUPS; g++) begin
    for (int i = 0; i < 4; i++) begin
      first[g].push_back(bucket_frame(template, 0, 300 + 16 * g, 400 + 16 * g, 20 + 100 * g + i));
      second[g].push_back(bucket_frame(template, 0, 300 + 16 * g, 500 + 16 * g, 30 + 100 * g + i));
    end
    mover[g] = bucket_frame(template, 0, 300 + 16 * g, 500 + 16 * g, 40 + 100 * g);
    for (int i = 0; i < 4; i++) review_stream_command(STREAM_INSERT, 0, first[g][i], 300 + 10 * g + i, 0, 1000, worst, ok);
    for (int i = 0; i < 4; i++) review_stream_command(STREAM_INSERT, 0, second[g][i], 340 + 10 * g + i, 0, 1000, worst, ok);
  end

  // Other ports: every second key in the table before the traffic
  for (int p = 1; p < NUM_PORTS; p++) begin
    review_port_keys(p, REVIEW_STREAM_SEGMENTS, keys[p]);
    if (keys[p].size() < REVIEW_STREAM_SEGMENTS)
      fail($sformatf("line_rate_64.frames has %0d distinct keys on port %0d, %0d wanted", keys[p].size(), p,
                     REVIEW_STREAM_SEGMENTS));
    for (int k = 0; k < keys[p].size(); k += 2)
    review_stream_command(STREAM_INSERT, p, keys[p][k], 16 * p + k, 97 * k, 300 + 50 * k, worst, ok);
  end

  // Port 0 sends the group's moved key, the key deleted later and the mover in turn; other ports one key a segment
  for (int k = 0; k < REVIEW_STREAM_SEGMENTS; k++) begin
    int g = k / 2;
    for (int c = 0; c < REVIEW_STREAM_COPIES; c++) begin
      ets_frame pick = c % 3 == 0 ? first[g][0] : c % 3 == 1 ? second[g][0] : mover[g];
      traffic[0].push_back(review_copy(pick, 0, traffic[0].size()));
      moved_sent[g] += c % 3 == 0;
      for (int p = 1; p < NUM_PORTS; p++)
      if (k < keys[p].size()) traffic[p].push_back(review_copy(keys[p][k], p, traffic[p].size()));
    end
  end
  $display("[%0t] stream commands while all eight ports carry back-to-back 64-byte frames, %0d segments of %0d",
           $time, REVIEW_STREAM_SEGMENTS, REVIEW_STREAM_COPIES);
  foreach (traffic[p]) review_queue(traffic[p]);
  worst = 0;
  worst_kind = '{0, 0, 0};
  moves_before = ets_dpi_stream_moves();

  // Change each port's key a few frames into its segment: a move and a delete on port 0, one
  // insert or delete on every other port
  fork
    begin
      wait_sent(4_000_000, ok);
      drain_rings(2_000_000);
    end
    for (int k = 0; k < REVIEW_STREAM_SEGMENTS; k++) begin
      int g = k / 2;
      ets_frame marker = traffic[1][k * REVIEW_STREAM_COPIES + 8];
      longint latency;
      bit step_ok;
      while (!marker.sfd_sent) @(posedge core_clk);
      step_ok = 1;
      latency = 0;
      if (k % 2 == 0) begin
        review_stream_command(STREAM_INSERT, 0, mover[g], 380 + g, 0, 1000, latency, step_ok);
        expect_true(ets_dpi_stream_moves() == moves_before + g + 1, $sformatf(
                    "the model moved one stream for group %0d's insert (%0d moves)", g,
                    ets_dpi_stream_moves() - moves_before));
        if (latency > worst_kind[0]) worst_kind[0] = latency;
      end else begin
        review_stream_command(STREAM_DELETE, 0, second[g][0], 0, 0, 0, latency, step_ok);
        if (latency > worst_kind[2]) worst_kind[2] = latency;
      end
      commands_ok &= step_ok;
      commands++;
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (k >= keys[p].size()) continue;
        latency = 0;
        if (k % 2 == 0) begin
          review_stream_command(STREAM_DELETE, p, keys[p][k], 0, 0, 0, latency, step_ok);
          if (latency > worst_kind[2]) worst_kind[2] = latency;
        end else begin
          review_stream_command(STREAM_INSERT, p, keys[p][k], 16 * p + k, 97 * k, 300 + 50 * k, latency, step_ok);
          if (latency > worst_kind[1]) worst_kind[1] = latency;
        end
        commands_ok &= step_ok;
        commands++;
      end
      expect_true(!traffic[1][(k + 1) * REVIEW_STREAM_COPIES - 1].sfd_sent, $sformatf(
                  "segment %0d's commands done while its key is still on the wire", k));
    end
  join
  foreach (worst_kind[i]) if (worst_kind[i] > worst) worst = worst_kind[i];
  settle("stream commands under back-to-back 64-byte frames on all eight ports");
  stream_predictor.report();

  // Every frame of a moved stream hits
  for (int g = 0; g < REVIEW_STREAM_GROUPS; g++) begin
    int id = 300 + 10 * g;
    int hits = stream_predictor.hits_by_id.exists(id) ? stream_predictor.hits_by_id[id] : 0;
    expect_true(hits == moved_sent[g], $sformatf("every frame of group %0d's moved stream hits (%0d of %0d)", g, hits,
                                                 moved_sent[g]));
  end
  expect_true(stream_predictor.in_doubt >= commands, $sformatf(
              "%0d lookups met one of the %0d commands under load", stream_predictor.in_doubt, commands));
  $display("worst stream command latency under load: %0d core cycles (insert with a move %0d, insert %0d, delete %0d),",
           worst, worst_kind[0], worst_kind[1], worst_kind[2]);
  $display("from the command write to the end of the status read that showed it done (one idle status read takes %0d cycles)",
           idle_read);
  expect_true(commands_ok, $sformatf("every one of the %0d commands under load finished", commands));

  // The measure ends with a status read, so allow one read beyond the limit
  expect_true(worst <= REVIEW_STREAM_COMMAND_LIMIT_CYCLES + idle_read, $sformatf(
              "worst command under load %0d cycles, limit %0d plus one status read of %0d",
              worst,
              REVIEW_STREAM_COMMAND_LIMIT_CYCLES,
              idle_read
              ));
endtask

// Run the test called name if this group has it
task automatic run_tests_review(string name, inout bit found);
  found = 1'b1;
  case (name)
    "review_bank_release": test_review_bank_release();
    "review_bank_rx_reset": test_review_bank_rx_reset();
    "review_discard_reset": test_review_discard_reset();
    "review_step_lost": test_review_step_lost();
    "review_ring_disable": test_review_ring_disable();
    "review_timeout_lost": test_review_timeout_lost();
    "review_stream_load": test_review_stream_load();
    default: found = 1'b0;
  endcase
endtask
