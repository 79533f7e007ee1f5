// Random top-level tests

localparam int RANDOM_TRAFFIC_PS = 200_000_000;
localparam int RANDOM_ERROR_PERCENT = 10;

// Build one frame of the given length with a random header and a good FCS
function automatic ets_frame random_frame(int port, int length);
  ets_frame frame = new();
  byte unsigned bytes[$];
  logic [15:0] push_word;
  int header = $urandom_range(5);
  int tags = $urandom_range(3) == 0 ? 2 : $urandom_range(1);
  frame.port = port;
  frame.start_lane = $urandom_range(7);
  frame.idle_bytes = 5 + $urandom_range(35);

  // Take addresses, then zero to two tags
  bytes.push_back(8'h02);
  repeat (5) bytes.push_back(8'($urandom));
  bytes.push_back(8'h02);
  bytes.push_back(8'(port));
  repeat (4) bytes.push_back(8'($urandom));
  for (int t = 0; t < tags; t++) begin
    push_word = t == 0 && tags == 2 ? 16'h88A8 : 16'h8100;
    bytes.push_back(push_word[15:8]);
    bytes.push_back(push_word[7:0]);
    push_word = $urandom_range(16'hFFFF);
    bytes.push_back(push_word[15:8]);
    bytes.push_back(push_word[7:0]);
  end

  // Add a header of a random kind
  case (header)
    0, 1: begin
      int protocol = header == 0 ? 17 : 6;
      push_word = 16'h0800;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h45);
      repeat (5) bytes.push_back(8'($urandom));
      push_word = $urandom_range(3) == 0 ? 16'h2000 : 16'h0000;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h40);
      bytes.push_back(8'(protocol));
      repeat (10) bytes.push_back(8'($urandom));
      push_word = $urandom_range(1) ? 319 : $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      push_word = $urandom_range(1) ? 319 : $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      repeat (4) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(15)));
    end
    2: begin
      push_word = 16'h86DD;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h60);
      repeat (5) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(1) ? 17 : 6));
      repeat (33) bytes.push_back(8'($urandom));
      push_word = 319;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      push_word = 319;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      repeat (4) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(15)));
    end
    3: begin
      push_word = 16'h88F7;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'($urandom_range(15)));
    end
    default: begin
      push_word = $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
    end
  endcase

  // Fill to the length less the FCS and append it
  if (bytes.size() > length - 4) bytes = bytes[0:length-5];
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

// Frame length: mostly short, some up to 1,518 bytes, a few jumbo frames
function automatic int random_length();
  int pick = $urandom_range(99);
  if (pick < 60) return 64 + $urandom_range(136);
  if (pick < 90) return 201 + $urandom_range(1317);
  return 1519 + $urandom_range(7481);
endfunction

int unsigned random_guard[NUM_PORTS][NUM_CLASSES];

// A random list for one port, loaded without waiting for the switch; new guard bands with the first
task automatic random_schedule(int port, ets_time_t change, output bit ok);
  logic [7:0] gates[$];
  int unsigned intervals[$];
  int unsigned cycle = 0;
  int length = 1 + $urandom_range(5);
  bit first = change == '0;
  ets_time_t zero = '0;
  for (int i = 0; i < length; i++) begin
    gates.push_back(8'($urandom));
    intervals.push_back(500 + $urandom_range(30_000));
    cycle += intervals[i];
  end

  // Clip or stretch the cycle against the list now and then
  case ($urandom_range(3))
    0: cycle = cycle - cycle / 4;
    1: cycle = cycle + 1_000 + $urandom_range(5_000);
    default: ;
  endcase
  $display("[%0t] port %0d: %0d entries, cycle %0d ns%s", $time, port, length, cycle,
           first ? "" : ", changed under traffic");
  load_schedule(port, gates, intervals, cycle, 1_000_000_000, zero, change, ok, 0);

  // Give the model the guard bands again, since a load clears them there
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (first) random_guard[port][c] = $urandom_range(3) == 0 ? 0 : $urandom_range(400);
    ets_dpi_check_cfg(port, pcs[port].byte_time, c, random_guard[port][c]);
  end
  if (!first) return;
  host.set(host.port_reg(port, "PORT_GUARD_01"),
           random_guard[port][0] | (random_guard[port][1] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_23"),
           random_guard[port][2] | (random_guard[port][3] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_45"),
           random_guard[port][4] | (random_guard[port][5] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_67"),
           random_guard[port][6] | (random_guard[port][7] << 16), ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
endtask

// A random default PCP, class map, key mode and snap length, sent at a new activation
bit random_ip_mode[NUM_PORTS];

task automatic random_port_fields(int port, int snap, output bit ok);
  logic [23:0] pcp_class;
  for (int pcp = 0; pcp < 8; pcp++) pcp_class[3*pcp+:3] = 3'($urandom_range(7));
  random_ip_mode[port] = 1'($urandom_range(1));
  host.write_reg(host.port_reg(port, "PORT_SNAP"), snap, ok);
  board.snap_len[port] = snap;
  parser_configure(port, $urandom_range(7), pcp_class, random_ip_mode[port], ok);
  ets_dpi_stream_port(port, random_ip_mode[port], board.default_pcp[port], pcs[port].byte_time);
endtask

// Frames of a traffic time's worth on every port, built but not yet queued
function automatic void random_build(logic [NUM_PORTS-1:0] gigabit, longint traffic_ps, ref ets_frame queued[NUM_PORTS][$],
                                     ref int frames_sent, ref int errors_sent);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint budget_ps = traffic_ps;
    while (budget_ps > 0) begin
      ets_frame frame = random_frame(p, random_length());
      if ($urandom_range(99) < RANDOM_ERROR_PERCENT) begin
        case ($urandom_range(gigabit[p] ? 3 : 4))
          // Half the CRC faults become a missing SFD, with no draw of their own, so the seeds keep their traffic
          0: begin
            frame.error = (frames_sent % 2) == 1 ? ERR_NO_SFD : ERR_BAD_CRC;
            frame.no_sfd_value = 8'(frames_sent * 37);
          end
          1: frame.error = ERR_CODE;
          2: frame.error = ERR_RUNT;
          3: frame.error = ERR_NO_TERMINATE;
          default: frame.error = ERR_JABBER;
        endcase
        errors_sent++;
      end
      frame.index = frames_sent++;
      budget_ps -= longint'(frame.length() + 20 + frame.idle_bytes) * pcs[p].byte_time * 1000 / 65536;
      queued[p].push_back(frame);
    end
  end
endfunction

task automatic random_queue(ref ets_frame queued[NUM_PORTS][$]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (queued[p][i]) begin
      board.add(queued[p][i]);
      pcs[p].to_send.put(queued[p][i]);
    end
  end
endtask

// A stream for a queued frame with a random window in its port's cycle
int random_stream_ids;
ets_frame random_streams[$];

task automatic random_stream_insert(ets_frame frame, output bit ok);
  int unsigned offset = $urandom_range(20_000);
  int unsigned length = 100 + $urandom_range(20_000);
  stream_change(STREAM_INSERT, frame.port, frame, random_stream_ids++, offset, length, ok);
  random_streams.push_back(frame);
endtask

task automatic random_stream_delete(output bit ok);
  int pick;
  ok = 1;
  if (random_streams.size() == 0) return;
  pick = $urandom_range(random_streams.size() - 1);
  stream_change(STREAM_DELETE, random_streams[pick].port, random_streams[pick], 0, 0, 0, ok);
  random_streams.delete(pick);
endtask

// Step master time by up to 10 us either way; a refused step changes nothing
task automatic random_step();
  ets_time_t offset = '0;
  logic [3:0] status;
  bit negative = 1'($urandom_range(1));
  bit ok;
  offset.ns = 30'(1 + $urandom_range(10_000));
  offset.frac = 16'($urandom);
  $display("[%0t] random: step master time by %s%0d ns", $time, negative ? "-" : "+", offset.ns);
  // The testbench's arrival times do not follow a step, so timestamps are no longer compared with them
  foreach (board.check_time[p]) board.check_time[p] = 0;
  step_master(negative, offset, status, ok);
  expect_true(ok && (status == ST_OK || status == ST_BUSY), $sformatf("random step: status %0d", status));
  if (ok && status == ST_OK) begin
    longint step_ps = longint'(offset.ns) * 1000 + (longint'(offset.frac) * 1000) / 65536;
    load_step_ps += negative ? -step_ps : step_ps;
  end
endtask

// Frames each port received in the main traffic by the drain model's rule,
// and the frames each reset cut off
localparam int RANDOM_FRAMES_AFTER_RESET = 4;
int random_received[NUM_PORTS];
int random_cut[NUM_PORTS];
int random_extra_index = 1_000_000;

// Reset one receive domain in mid-traffic, drop the frames not yet sent, and
// send a few more after it, so the next record can carry the frames it cut off
task automatic random_rx_reset(int port);
  bit ok;
  ets_frame unsent[$];
  ets_frame unreceived[$];
  int resets = pcs[port].reset_edges.size();
  longint reset_edge;
  int cut = 0;
  $display("[%0t] random: rx reset of port %0d in mid-traffic", $time, port);
  pcs[port].drive_through_reset = 1;
  drain_reset_rx(port, 4 + $urandom_range(20));
  pcs[port].hold = 1;
  pcs[port].withdraw(unsent);
  board.withdraw(unsent);
  random_received[port] -= unsent.size();

  // Sort the frames still waiting for a record by the rule at edge R
  reset_edge = pcs[port].reset_edges[resets];
  foreach (board.expected[port][i]) begin
    ets_frame frame = board.expected[port][i];
    int outcome = drain_at_reset(frame, reset_edge);
    if (outcome == DRAIN_OUTCOME_NONE) unreceived.push_back(frame);
    cut += outcome == DRAIN_OUTCOME_CUT;
    frame.cut = 0;
    if (outcome != DRAIN_OUTCOME_COMPLETE || frame.close_edge + 8 > reset_edge)
      $display("[%0t] random: port %0d frame %0d, SFD word at edge %0d, closing word at %0d, %s", $time, port,
               frame.index, frame.sfd_edge, frame.close_edge, outcome == DRAIN_OUTCOME_NONE ? "not received" :
               outcome == DRAIN_OUTCOME_CUT ? "cut off" : "complete");
  end
  board.withdraw(unreceived);
  random_received[port] -= unreceived.size();
  random_cut[port] += cut;
  random_reset[port] = 1;
  $display("[%0t] random: port %0d edge R %0d, %0d frames cut off, %0d not received", $time, port, reset_edge, cut,
           unreceived.size());

  wait_locked(port, 200_000, ok);
  expect_true(ok, $sformatf("port %0d locks again after its rx reset", port));
  pcs[port].drive_through_reset = 0;
  pcs[port].hold = 0;

  // Send good frames after the reset
  repeat (RANDOM_FRAMES_AFTER_RESET) begin
    ets_frame frame = random_frame(port, random_length());
    frame.index = random_extra_index++;
    board.add(frame);
    pcs[port].to_send.put(frame);
    random_received[port]++;
  end
endtask

// Expected losses of the phase under check, by port: frames the resets cut
// off (DROP_RESET by the drain rule), records the trigger model discards and
// the violating ones among them, and the ports reset in the phase
int random_trigger[NUM_PORTS];
int random_trigger_violating[NUM_PORTS];
bit random_reset[NUM_PORTS];

// Port counters up to DROP_RESET, steps lost, sequence gaps and violation
// records at the start and the end of the phase
localparam int RANDOM_COUNTERS = STATS_DROP_RESET + 1;
longint unsigned random_counts[2][NUM_PORTS][RANDOM_COUNTERS];
longint unsigned random_steps_lost[2];
longint unsigned random_gaps[2];
int random_violations[2][NUM_PORTS];
int random_unreceived[NUM_PORTS];

// Start a phase: its expected losses are zero, and its counts start from the
// end of the previous phase, or from zero after a core reset
function automatic void random_phase_start(bit after_core_reset);
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_cut[p] = 0;
    random_trigger[p] = 0;
    random_trigger_violating[p] = 0;
    random_reset[p] = 0;
    random_unreceived[p] = board.unreceived_by_port[p];
    random_violations[0][p] = after_core_reset ? 0 : random_violations[1][p];
    for (int c = 0; c < RANDOM_COUNTERS; c++) random_counts[0][p][c] = after_core_reset ? 0 : random_counts[1][p][c];
  end
  random_steps_lost[0] = after_core_reset ? 0 : random_steps_lost[1];
  random_gaps[0] = after_core_reset ? 0 : random_gaps[1];
endfunction

// Take a snapshot and read the counts at the end of a phase
task automatic random_phase_end(string what, output bit ok);
  logic [31:0] value;
  bit read_ok;
  stats_snapshot(what, ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < RANDOM_COUNTERS; c++) begin
      stats_value(STATS_PORT, p, c, random_counts[1][p][c], read_ok);
      ok &= read_ok;
    end
    random_violations[1][p] = violation_ring.violations_by_port[p];
  end
  host.read_reg("TRIG_STEPS_LOST", value, read_ok);
  ok &= read_ok;
  random_steps_lost[1] = value;
  random_gaps[1] = board.sequence_gaps;
  expect_true(ok, $sformatf("%s: port counters read from a snapshot", what));
endtask

// Check the frame identity and every drop counter of every port over one
// phase, from the capture records numbered first_seq on. DROP_RESET, DROP_TRIGGER
// and DROP_STOPPED are predicted, and so is DROP_QUEUE of a port that was not
// reset. The testbench cannot tell when the crossing or the ring was full, so
// DROP_SFD and DROP_CAPTURE_FULL are pinned by the two identities of the
// counters, and DROP_CAPTURE_FULL's sum by the sequence numbers the ring skipped
task automatic random_phase_check(string what, longint unsigned first_seq);
  int records[NUM_PORTS];
  longint drops[NUM_PORTS];
  int violating[NUM_PORTS];
  int errors[NUM_PORTS][5];
  longint unsigned discarded = 0;
  longint unsigned steps_lost;
  longint unsigned gaps;
  bit ok;
  random_phase_end(what, ok);
  if (!ok) return;
  steps_lost = random_steps_lost[1] - random_steps_lost[0];
  gaps = random_gaps[1] - random_gaps[0];
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    int p = header.word0.port;
    logic [7:0] flags;
    if (seq < first_seq || header.word0.rec_type != REC_CAPTURE) continue;
    records[p]++;
    drops[p] += header.drops;
    violating[p] += header.word0.violation;
    flags = header.word0.errors;
    for (int e = 0; e < 5; e++) errors[p][e] += flags[e];
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned d[RANDOM_COUNTERS];
    longint unsigned late;
    int written_violations = random_violations[1][p] - random_violations[0][p];
    int classified_violating = violating[p] + random_trigger_violating[p];
    foreach (d[c]) d[c] = random_counts[1][p][c] - random_counts[0][p][c];

    // Take out the frames the scoreboard found on the tap after a reset edge,
    // which the sort at the reset had not seen start
    random_received[p] -= board.unreceived_by_port[p] - random_unreceived[p];
    random_unreceived[p] = board.unreceived_by_port[p];
    late = d[STATS_DROP_TRIGGER] + d[STATS_DROP_CAPTURE_FULL] + d[STATS_DROP_STOPPED];
    discarded += late;
    $display("[%0t] %s: port %0d received %0d, %0d records, drops fields %0d, FRAMES %0d, drops %0d %0d %0d %0d %0d %0d %0d",
             $time, what, p, random_received[p], records[p], drops[p], d[STATS_FRAMES], d[STATS_DROP_SFD],
             d[STATS_DROP_QUEUE], d[STATS_DROP_TRIGGER], d[STATS_DROP_CAPTURE_FULL], d[STATS_DROP_VIOLATION],
             d[STATS_DROP_STOPPED], d[STATS_DROP_RESET]);

    // Check the identity in the ring and the two identities of the counters
    expect_true(random_received[p] == records[p] + drops[p], $sformatf(
                "%s: port %0d received %0d = %0d records + %0d in drops fields", what, p, random_received[p],
                records[p], drops[p]));
    expect_true(random_received[p] == d[STATS_FRAMES] + d[STATS_DROP_SFD] + d[STATS_DROP_QUEUE] + d[STATS_DROP_RESET],
                $sformatf("%s: port %0d received %0d = FRAMES %0d + DROP_SFD %0d + DROP_QUEUE %0d + DROP_RESET %0d",
                          what, p, random_received[p], d[STATS_FRAMES], d[STATS_DROP_SFD], d[STATS_DROP_QUEUE],
                          d[STATS_DROP_RESET]));
    expect_true(d[STATS_FRAMES] == records[p] + late, $sformatf(
                "%s: port %0d FRAMES %0d = %0d records + DROP_TRIGGER %0d + DROP_CAPTURE_FULL %0d + DROP_STOPPED %0d",
                what, p, d[STATS_FRAMES], records[p], d[STATS_DROP_TRIGGER], d[STATS_DROP_CAPTURE_FULL],
                d[STATS_DROP_STOPPED]));

    // Compare the counters the testbench predicts
    expect_true(d[STATS_DROP_RESET] == random_cut[p], $sformatf("%s: port %0d DROP_RESET %0d, drain rule %0d", what,
                                                                 p, d[STATS_DROP_RESET], random_cut[p]));
    expect_true(d[STATS_DROP_TRIGGER] == random_trigger[p], $sformatf(
                "%s: port %0d DROP_TRIGGER %0d, trigger model %0d", what, p, d[STATS_DROP_TRIGGER], random_trigger[p]));
    expect_true(d[STATS_DROP_STOPPED] == 0, $sformatf("%s: port %0d DROP_STOPPED %0d, rings never stopped", what, p,
                                                      d[STATS_DROP_STOPPED]));
    // Around a receive reset a frame whose end descriptor was written before
    // edge R has a record or is in DROP_QUEUE, by how far the queue had read
    // the crossing, and frames dropped at the SFD are in DROP_SFD. Only the sum
    // of the two counters is predictable there, and the identities check it
    if (!random_reset[p])
      expect_true(d[STATS_DROP_QUEUE] == 0, $sformatf("%s: port %0d DROP_QUEUE %0d, never down", what, p,
                                                      d[STATS_DROP_QUEUE]));

    // Count violation records: a record discarded at a full ring took its kinds
    // with it, so without the trigger model only bounds are known then
    if (d[STATS_DROP_CAPTURE_FULL] + d[STATS_DROP_STOPPED] == 0)
      expect_true(written_violations + d[STATS_DROP_VIOLATION] == classified_violating, $sformatf(
                  "%s: port %0d %0d violation records + DROP_VIOLATION %0d = %0d violating frames", what, p,
                  written_violations, d[STATS_DROP_VIOLATION], classified_violating));
    else
      expect_true(written_violations + d[STATS_DROP_VIOLATION] >= classified_violating &&
                  written_violations + d[STATS_DROP_VIOLATION] <=
                  classified_violating + d[STATS_DROP_CAPTURE_FULL] + d[STATS_DROP_STOPPED], $sformatf(
                  "%s: port %0d %0d violation records + DROP_VIOLATION %0d within %0d violating frames and %0d more",
                  what, p, written_violations, d[STATS_DROP_VIOLATION], classified_violating,
                  d[STATS_DROP_CAPTURE_FULL] + d[STATS_DROP_STOPPED]));

    // Compare the error counters while every classified frame has its record
    if (late == 0)
      for (int e = 0; e < 5; e++)
        expect_true(d[2+e] == errors[p][e], $sformatf("%s: port %0d %s %0d, %0d records with the flag", what, p,
                                                       stats_port_names[2+e], d[2+e], errors[p][e]));
  end
  expect_true(gaps == discarded + steps_lost, $sformatf(
              "%s: %0d sequence numbers skipped = %0d capture records discarded + %0d step records lost", what, gaps,
              discarded, steps_lost));
endtask

// Pre- and post-trigger with random settings on a line-rate burst, every
// record against the model. It runs before any list is loaded, so that only
// frame errors carry kinds
task automatic random_trigger_phase();
  bit ok;
  int order[$];
  int wrong;
  int pre = 1 + $urandom_range(63);
  int post = $urandom_range(64);
  bit rearm = 1'($urandom_range(1));
  int error_port = $urandom_range(NUM_PORTS - 1);
  drain_rings(20_000);
  random_phase_start(1);
  foreach (random_received[p]) random_received[p] = 0;
  trig_model_reset(0);
  trig_seq_base = board.next_seq;
  trig_steps_base = capture_ring.steps;
  load_flush.delete();
  $display("[%0t] random: trigger on a frame error of port %0d, N %0d, M %0d, re-arm %0b", $time,
           error_port, pre, post, rearm);
  host.set("TRIG_CTRL", 32'h1 | (32'(rearm) << 1) | (32'(KIND_FRAME_ERROR) << 8), ok);
  host.set("TRIG_COUNT", 32'(pre) | (32'(post) << 16), ok);
  host.set("TRIG_CMD", 32'h1, ok);
  repeat (20) @(posedge core_clk);
  load_repeats = 2;
  load_queue(8'hFF, error_port, 1 + $urandom_range(30));
  wait_sent(1_000_000, ok);
  repeat (3000) @(posedge core_clk);
  load_trigger_registers(0, 0, 0, 0, ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_frame frame = trig_frame(TRIG_PATTERN_SHORT, p);
    load_flush.push_back(frame);
    ring_send(frame, 200);
  end
  trig_collect();
  load_merge_order(trig_seq_base, order, ok);
  if (!ok) return;
  wrong = load_trigger_model(order, KIND_FRAME_ERROR, pre, post, rearm);
  $display("[%0t] random: %0d records of the trigger phase differ from the model", $time, wrong);
  trig_check("random trigger settings on a line-rate burst");

  // Take the frames received and the model's discards by port, for the frame identity
  foreach (load_frames[i]) random_received[load_frames[i].port]++;
  foreach (load_flush[i]) random_received[load_flush[i].port]++;
  for (int seq = 0; seq < trig_records; seq++) begin
    int unsigned drops;
    int p;
    if (seq >= order.size() + load_flush.size() || ets_dpi_trig_outcome(seq, drops) != 2) continue;
    p = seq < order.size() ? load_frames[order[seq]].port : load_flush[seq-order.size()].port;
    random_trigger[p]++;
    random_trigger_violating[p] += trig_record_kinds.exists(seq) && trig_record_kinds[seq] != 0;
  end
  random_phase_check("random trigger phase", trig_seq_base);
endtask

// Reset the core in mid-traffic, then bring the block up again and check new traffic
task automatic random_core_reset_phase(logic [NUM_PORTS-1:0] gigabit, int reset_port);
  bit ok;
  ets_frame queued[NUM_PORTS][$];
  int frames_sent = 0;
  int errors_sent = 0;
  logic [31:0] value;
  logic [1:0] response;
  random_build(gigabit, 10_000_000, queued, frames_sent, errors_sent);
  random_queue(queued);
  repeat (2000 + $urandom_range(3000)) @(posedge core_clk);
  $display("[%0t] random: core reset in mid-traffic", $time);
  @(posedge core_clk);
  core_rst_n <= 1'b0;
  repeat (4 + $urandom_range(20)) @(posedge core_clk);
  core_rst_n <= 1'b1;
  master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
  foreach (pcs[p]) pcs[p].zero_ps = master_zero_ps;
  load_step_ps = 0;
  bus.read(16'(map.address("ID")), value, response, ok, 1'b1);
  expect_true(ok && response == 2'b00 && value == 32'h4554_534E,
              "register read in the first cycle after a core reset");
  wait_sent(3_000_000, ok);

  // Start over: configuration, schedules, streams and rings are gone
  capture_ring = null;
  violation_ring = null;
  board = new();
  for (int p = 0; p < NUM_PORTS; p++) ets_dpi_sched_clear(p);
  ets_dpi_stream_clear();
  for (int p = 0; p < NUM_PORTS; p++) ets_dpi_stream_port(p, 0, 0, pcs[p].byte_time);
  configure_sync(ok);
  enable_rings(ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit port_ok;
    configure_port(p, gigabit[p], 64 + $urandom_range(192), port_ok);
    ok &= port_ok;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit port_ok;
    wait_locked(p, 200_000, port_ok);
    expect_true(port_ok, $sformatf("port %0d up and locked after the core reset, snap %0d", p, board.snap_len[p]));
    ok &= port_ok;
  end
  if (!ok) return;
  foreach (queued[p]) queued[p].delete();
  random_build(gigabit, 10_000_000, queued, frames_sent, errors_sent);

  // Count from the core reset on, with one more receive reset in mid-traffic
  random_phase_start(1);
  for (int p = 0; p < NUM_PORTS; p++) random_received[p] = queued[p].size();
  random_queue(queued);
  fork
    wait_sent(3_000_000, ok);
    drain_rings(3_000_000);
    begin
      repeat (1_000 + $urandom_range(3_000)) @(posedge core_clk);
      random_rx_reset(reset_port);
    end
  join
  settle("random traffic after a core reset in mid-traffic");
  random_phase_check("random traffic after the core reset", 0);
endtask

// Eight ports at random rates, sizes, snap lengths, errors, schedules, streams,
// steps, resets and trigger settings, with host-memory timing at random
task automatic test_random();
  bit ok;
  logic [NUM_PORTS-1:0] gigabit = '0;
  logic [NUM_PORTS-1:0] scheduled = '0;
  int snap[NUM_PORTS];
  int frames_sent = 0;
  int errors_sent = 0;
  bit streams = map.has("STREAM_CMD");
  int reset_port = $urandom_range(NUM_PORTS - 1);
  int change_port = (reset_port + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
  ets_frame queued[NUM_PORTS][$];
  longint locked_cycle;
  longint unsigned first_seq;
  for (int p = 0; p < NUM_PORTS; p++) begin
    gigabit[p] = $urandom_range(2) == 0;
    scheduled[p] = $urandom_range(4) != 0;
    snap[p] = 64 + $urandom_range(192);
  end
  memory.delay_max_ps = longint'($urandom_range(1000)) * 1000;
  memory.aw_ready_percent = 30 + $urandom_range(70);
  memory.w_ready_percent = 30 + $urandom_range(70);
  $display("[%0t] random: 1 Gb/s ports %b, scheduled %b, responses up to %0d ns, ready %0d%% and %0d%%",
           $time, gigabit, scheduled, memory.delay_max_ps / 1000, memory.aw_ready_percent,
           memory.w_ready_percent);
  bring_up(8'hFF, gigabit, 64, ok);
  if (!ok) return;
  if (streams) stream_model_start();
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_port_fields(p, snap[p], ok);
    expect_true(ok, $sformatf("port %0d: snap %0d, default PCP %0d, class map %06o, %s keys", p, snap[p],
                              board.default_pcp[p], board.pcp_class[p], random_ip_mode[p] ? "IP" : "L2"));
    if (!ok) return;
  end
  locked_cycle = core_cycles;
  random_trigger_phase();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!scheduled[p]) continue;
    random_schedule(p, '0, ok);
    if (!ok) return;
  end

  // Let the first lists take effect before the traffic. The model takes a
  // list as in force from the next commit of its port on, so a frame stamped
  // before the first switch and read back after the change below would be
  // checked against the wrong list
  for (int p = 0; p < NUM_PORTS; p++) if (scheduled[p]) wait_not_pending(p, 0);

  // Measure timestamps once the loops have run 50 us past lock
  while (core_cycles - locked_cycle < 26_650) @(posedge core_clk);
  foreach (board.check_time[p]) board.check_time[p] = 1;

  // Insert streams for some of the frames before they are queued
  random_build(gigabit, RANDOM_TRAFFIC_PS, queued, frames_sent, errors_sent);
  if (streams) begin
    for (int k = 0; k < 6; k++) begin
      int p = $urandom_range(NUM_PORTS - 1);
      if (queued[p].size() == 0) continue;
      random_stream_insert(queued[p][$urandom_range(queued[p].size() - 1)], ok);
    end
  end
  first_seq = board.next_seq;
  random_phase_start(0);
  for (int p = 0; p < NUM_PORTS; p++) random_received[p] = queued[p].size();
  random_queue(queued);
  $display("[%0t] random: %0d frames queued, %0d with errors", $time, frames_sent, errors_sent);

  // Read the rings while the traffic runs. Streams change first, then master
  // time steps at least 10 us later, so no frame after a backward step is
  // stamped before a stream command; one port's list changes and another
  // port's receive domain is reset
  fork
    wait_sent(3_000_000, ok);
    drain_rings(3_000_000);
    begin
      bit event_ok;
      repeat (2_000 + $urandom_range(4_000)) @(posedge core_clk);
      if (streams) begin
        random_stream_delete(event_ok);
        if (queued[change_port].size() > 0)
          random_stream_insert(queued[change_port][queued[change_port].size() - 1], event_ok);
      end
      repeat (11_000 + $urandom_range(4_000)) @(posedge core_clk);
      random_step();
      repeat (2_000 + $urandom_range(10_000)) @(posedge core_clk);
      random_rx_reset(reset_port);
    end
    begin
      bit change_ok;
      ets_time_t change;
      repeat (2_000 + $urandom_range(10_000)) @(posedge core_clk);
      if (scheduled[change_port]) begin
        logic [31:0] status;
        int polls = 0;

        // Wait for the first list to take effect, since a step back can hold it
        // pending and a commit meanwhile is refused with PENDING
        do begin
          host.read_reg(host.port_reg(change_port, "SCHED_STATUS"), status, change_ok);
          if (status[5]) repeat (500) @(posedge core_clk);
          polls++;
        end while (change_ok && status[5] && polls < 400);
        change_ahead(COMMIT_AHEAD_NS + 10_000 + $urandom_range(10_000), change, change_ok);
        change.ns = change.ns + 30'($urandom_range(999));
        random_schedule(change_port, change, change_ok);
      end
    end
  join
  settle("random traffic on eight ports, every record against the model");
  $display("[%0t] random: %0d frames lost and counted", $time, board.frames_lost);
  random_phase_check("random main traffic", first_seq);

  random_core_reset_phase(gigabit, $urandom_range(NUM_PORTS - 1));
endtask

// Run the test called name if this group has it
task automatic run_tests_random(string name, inout bit found);
  found = 1'b1;
  case (name)
    "random": test_random();
    default: found = 1'b0;
  endcase
endtask
