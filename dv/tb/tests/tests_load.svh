// Tests under load

// Read side and statistics models at line rate
import "DPI-C" function void ets_dpi_stats_cut_frames(
  input int port,
  input int unsigned frames
);
import "DPI-C" function int ets_dpi_stats_snapshot_cut();
import "DPI-C" function int unsigned ets_dpi_stats_frames_logged(input int port);

localparam int LOAD_REPEATS = 4;
localparam longint LOAD_ORDER_SLACK_PS = 2 * TOLERANCE_PS;
localparam int LOAD_UPDATE_CYCLES = 200;

// Records a port holds at a snap of 64 bytes: 256 record queue slots, then
// 8 frames in the crossing (8 start entries, 64 data words of 8 each)
localparam int LOAD_HELD_SNAP64 = 256 + 8;

ets_frame load_frames[$];
int load_repeats = LOAD_REPEATS;

// Reading every stream counter takes about 300 us of simulated time, so CI reads every 64th
int load_stream_step = 64;
ets_frame load_flush[$];

// Sum of the steps taken since master zero, which the arrival times do not follow
longint load_step_ps;

function automatic longint load_time_ps(longint unsigned sec, int unsigned ns, int unsigned frac);
  return longint'(sec) * 64'd1_000_000_000_000 + longint'(ns) * 1000 + (longint'(frac) * 1000) / 65536;
endfunction

function automatic longint load_arrival_ps(ets_frame frame);
  return load_time_ps(frame.arrival_sec, frame.arrival_ns, frame.arrival_frac);
endfunction

// Queue copies of the 64-byte line-rate pattern on a set of ports, all at once
task automatic load_queue(logic [NUM_PORTS-1:0] ports, int error_port, int error_index,
                          logic [NUM_PORTS-1:0] periodic = '0, int error_every = 0);
  ets_frame pattern[$];
  int count[NUM_PORTS];
  void'($value$plusargs("LOAD_REPEATS=%d", load_repeats));
  void'(read_frames({cases, "/line_rate_64.frames"}, pattern));
  load_frames.delete();
  for (int r = 0; r < load_repeats; r++) begin
    foreach (pattern[i]) begin
      ets_frame frame;
      int p = pattern[i].port;
      if (!ports[p]) continue;
      frame = pattern[i].copy();
      frame.index = count[p]++;
      if (p == error_port && frame.index == error_index) frame.error = ERR_BAD_CRC;
      if (periodic[p] && error_every > 0 && (frame.index % error_every) == error_every - 1)
        frame.error = ERR_BAD_CRC;
      load_frames.push_back(frame);
    end
  end
  $display("[%0t] %0d back-to-back 64-byte frames on ports %b", $time, load_frames.size(), ports);
  foreach (load_frames[i]) begin
    board.add(load_frames[i]);
    pcs[load_frames[i].port].to_send.put(load_frames[i]);
  end
endtask

// Order the burst as the merge must have: each record seen in the ring sits at
// its sequence number, and the frames not seen fill the gaps in arrival order.
// Arrival times closer than two timestamp tolerances may swap
task automatic load_merge_order(longint unsigned first_seq, output int order[$], output bit ok);
  int by_arrival[$];
  int next[NUM_PORTS];
  int port_frames[NUM_PORTS][$];
  int slot[];
  bit seen[];
  int fill = 0;
  int n = load_frames.size();
  ok = 1;
  order.delete();
  foreach (load_frames[i]) port_frames[load_frames[i].port].push_back(i);

  // Merge the ports by arrival time
  for (int k = 0; k < n; k++) begin
    int best = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (next[p] >= port_frames[p].size()) continue;
      if (best < 0 || load_arrival_ps(load_frames[port_frames[p][next[p]]]) <
          load_arrival_ps(load_frames[port_frames[best][next[best]]]))
        best = p;
    end
    by_arrival.push_back(port_frames[best][next[best]]);
    next[best]++;
  end

  // Place the records seen in the ring
  slot = new[n];
  seen = new[n];
  foreach (slot[k]) slot[k] = -1;
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    longint stamp = load_time_ps(header.sec, header.ns, header.frac) - load_step_ps;
    int best = -1;
    longint best_error = 0;
    int candidates[$] = port_frames[header.word0.port];
    if (seq < first_seq || seq >= first_seq + n) continue;
    foreach (candidates[j]) begin
      int index = candidates[j];
      longint error = load_arrival_ps(load_frames[index]) - stamp;
      if (error < 0) error = -error;
      if (best < 0 || error < best_error) begin
        best = index;
        best_error = error;
      end
    end
    if (best < 0 || best_error > LOAD_ORDER_SLACK_PS || seen[best]) begin
      fail($sformatf("record %0d (port %0d) matches no frame of the burst", seq, header.word0.port));
      ok = 0;
      continue;
    end
    slot[seq-first_seq] = best;
    seen[best] = 1;
  end

  // Fill the gaps with the frames not seen, in arrival order
  foreach (slot[k]) begin
    if (slot[k] >= 0) continue;
    while (fill < n && seen[by_arrival[fill]]) fill++;
    slot[k] = by_arrival[fill++];
  end
  foreach (slot[k]) order.push_back(slot[k]);

  // Check the order against the arrival times and each port's own order
  for (int k = 1; k < n; k++) begin
    ets_frame earlier = load_frames[order[k-1]];
    ets_frame later = load_frames[order[k]];
    if (load_arrival_ps(later) + LOAD_ORDER_SLACK_PS < load_arrival_ps(earlier) ||
        (earlier.port == later.port && earlier.index > later.index)) begin
      fail($sformatf(
           "merge order: port %0d frame %0d at %0d ps before port %0d frame %0d at %0d ps",
           earlier.port,
           earlier.index,
           load_arrival_ps(earlier),
           later.port,
           later.index,
           load_arrival_ps(later)
           ));
      ok = 0;
    end
  end
endtask

// Feed the burst and the flush frames to the read side model, and count the
// records whose outcome or drop field differs from the ring
function automatic int load_trigger_model(int order[$], logic [7:0] kinds, int pre, int post,
                                          bit rearm = 0);
  int wrong = 0;
  longint unsigned seq_base = trig_seq_base;
  int steps_base = trig_steps_base;
  trig_model_reset(trig_snap);
  trig_seq_base = seq_base;
  trig_steps_base = steps_base;
  ets_dpi_trig_config(1, rearm, kinds, pre, post);
  foreach (order[k]) trig_model_record(load_frames[order[k]]);
  ets_dpi_trig_config(0, 0, 0, 0, 0);
  foreach (load_flush[i]) trig_model_record(load_flush[i]);
  for (int seq = 0; seq < trig_records; seq++) begin
    int unsigned drops;
    int outcome = ets_dpi_trig_outcome(seq, drops);
    bit seen = board.by_seq.exists(trig_seq_base + seq);
    if (seen != (outcome == 1) || (seen && board.by_seq[trig_seq_base+seq].drops != drops)) wrong++;
  end
  return wrong;
endfunction

task automatic load_trigger_registers(bit triggered, logic [7:0] kinds, int pre, int post,
                                      output bit ok);
  ok = 1;
  $display("[%0t] trigger: %s, kinds %02h, N %0d, M %0d", $time,
           triggered ? "triggered" : "continuous", kinds, pre, post);
  host.set("TRIG_CTRL", 32'(triggered) | (32'(kinds) << 8), ok);
  host.set("TRIG_COUNT", 32'(pre) | (32'(post) << 16), ok);
  host.set("TRIG_CMD", 32'h1, ok);
  repeat (20) @(posedge core_clk);
endtask

// Pre- and post-trigger on a frame error while eight ports run at line rate
task automatic test_load_trigger();
  bit ok;
  int order[$];
  int wrong;
  int pre = 24;
  int post = 40;
  logic [31:0] status;
  trig_model_reset(128);
  load_flush.delete();
  bring_up(8'hFF, 8'h00, 128, ok);
  if (!ok) return;
  load_trigger_registers(1, KIND_FRAME_ERROR, pre, post, ok);

  // Put one CRC error on port 5, about 60 % into the burst
  load_queue(8'hFF, 5, 40);
  wait_sent(400_000, ok);
  repeat (2000) @(posedge core_clk);
  host.read_reg("TRIG_STATUS", status, ok);
  expect_true(ok && !status[0], $sformatf("trigger stopped after its window: TRIG_STATUS %08h", status));

  // Take each port's losses into one more record in continuous mode
  load_trigger_registers(0, 0, 0, 0, ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_frame frame = trig_frame(TRIG_PATTERN_SHORT, p);
    load_flush.push_back(frame);
    ring_send(frame, 200);
  end
  trig_collect();

  // Check every record: exactly N released ahead of the trigger record
  load_merge_order(0, order, ok);
  if (!ok) return;
  wrong = load_trigger_model(order, KIND_FRAME_ERROR, pre, post);
  $display("[%0t] %0d records differ from the model", $time, wrong);
  trig_check("pre- and post-trigger on a frame error, eight ports at line rate");
endtask

// Count a frame in the statistics model with the error flags the model reads from its bytes
function automatic void load_stats_count(ets_frame frame);
  int pcp = frame.tags == 0 ? board.default_pcp[frame.port] : frame.pcp;
  int tclass = (board.pcp_class[frame.port] >> (3 * pcp)) & 7;
  int unsigned errors;
  int unsigned closed_length;
  logic [7:0] kinds = '0;
  ets_dpi_frame_clear();
  foreach (frame.bytes[i]) ets_dpi_frame_push(frame.bytes[i]);
  errors = ets_dpi_frame_errors(frame.error == ERR_CODE, frame.error != ERR_NO_TERMINATE,
                                board.jabber_limit[frame.port], closed_length);
  if (errors != 0) kinds |= STATS_KIND_ERROR;
  if (stats_closed[frame.port] && tclass == 0) kinds |= STATS_KIND_GATE;
  ets_dpi_stats_frame(frame.port, tclass, frame.expected_length, errors, kinds, 0, 0, 0, 0, 0, 0, 0,
                      0);
  stats_sent[frame.port]++;
  if (kinds != 0) stats_violating[frame.port]++;
endfunction

// Count every frame of the burst that is done and not yet counted, port by port in order
int load_counted[NUM_PORTS];

function automatic void load_count_done();
  int port_frames[NUM_PORTS][$];
  foreach (load_frames[i]) port_frames[load_frames[i].port].push_back(i);
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (load_counted[p] < port_frames[p].size() && load_frames[port_frames[p][load_counted[p]]].done) begin
      load_stats_count(load_frames[port_frames[p][load_counted[p]]]);
      load_counted[p]++;
    end
  end
endfunction

// Statistics under line rate on eight ports, a snapshot in mid-traffic and one after it
task automatic test_load_stats();
  bit ok;
  longint command_start_ps;
  longint command_end_ps;
  int lower[NUM_PORTS];
  int upper[NUM_PORTS];
  int bounds_wrong = 0;
  logic [31:0] status;
  longint start;
  stats_start(8'hFF, ok, 20);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  stats_closed[1] = 1;
  foreach (load_counted[p]) load_counted[p] = 0;

  // Send the burst with CRC errors on ports 2 and 3, and take a snapshot halfway
  load_queue(8'hFF, -1, -1, 8'h0C, 7);
  begin
    int half = pcs[0].frames_done + load_repeats * 8;
    while (pcs[0].frames_done < half) @(posedge core_clk);
  end
  $display("[%0t] snapshot in mid-traffic", $time);
  host.set("IRQ_STATUS", 32'(1 << STATS_IRQ), ok);
  command_start_ps = $time;
  host.write_reg("STATS_CMD", 32'h1, ok);
  command_end_ps = $time;

  // Bound each port's frames in the snapshot: ended long before the command, or ended by its end
  foreach (load_frames[i]) begin
    ets_frame frame = load_frames[i];
    if (frame.done && frame.last_sim_ps + LOAD_UPDATE_CYCLES * 1876 <= command_start_ps) lower[frame.port]++;
    if (frame.done && frame.last_sim_ps <= command_end_ps) upper[frame.port]++;
  end
  start = core_cycles;
  do begin
    repeat (200) @(posedge core_clk);
    host.read_reg("STATS_STATUS", status, ok);
  end while (ok && status[0] && core_cycles - start < STATS_SWEEP_LIMIT);
  expect_true(ok && !status[0] && status[7:4] == ST_OK, $sformatf(
              "mid-traffic snapshot done after %0d cycles, STATS_STATUS %08h", core_cycles - start, status));
  load_count_done();

  // Take the model's cut at each port's frame count, which must lie within its bounds
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned frames;
    stats_value(STATS_PORT, p, STATS_FRAMES, frames, ok);
    if (!ok || frames < lower[p] || frames > upper[p] || frames > ets_dpi_stats_frames_logged(p)) begin
      bounds_wrong++;
      fail($sformatf("port %0d: %0d frames in the mid-traffic snapshot, %0d to %0d possible", p, frames,
                     lower[p], upper[p]));
    end else begin
      $display("port %0d: %0d frames in the snapshot (%0d to %0d possible)", p, frames, lower[p], upper[p]);
    end
    ets_dpi_stats_cut_frames(p, ok ? int'(frames) : 0);
  end
  expect_true(bounds_wrong == 0 && ets_dpi_stats_snapshot_cut() == 0,
              "every port's frame count in the mid-traffic snapshot lies within its timing bounds");
  stats_compare_all("snapshot in mid-traffic at line rate", load_stream_step);

  // Finish the burst and read every record
  wait_sent(400_000, ok);
  repeat (3000) @(posedge core_clk);
  ring_read_all();
  repeat (2000) @(posedge core_clk);
  ring_read_all();
  load_count_done();
  stats_snapshot("after the burst", ok);
  if (!ok) return;
  stats_compare_all("after eight ports at line rate", load_stream_step);
  stats_identities("after eight ports at line rate");
  stats_records("after eight ports at line rate");
endtask

// Port 0 drops frames at the SFD behind a jabber frame on port 1, and the
// records it kept then overflow a 4 KB capture ring whose tail is held
task automatic test_load_sfd_ring_full();
  bit ok;
  ets_frame jabber;
  ets_frame held[$];
  ets_frame final_frame;
  logic [31:0] info;
  logic [31:0] head;
  int sent = 600;
  int unsigned position = 0;
  int passed = 0;
  int wrong = 0;
  longint unsigned seq = 0;
  int unsigned expected_drops[longint unsigned];
  bit expected_pass[longint unsigned];
  int unsigned final_drops;
  trig_model_reset(64);
  stats_seq = 0;
  capture_size_log2 = 12;
  bring_up(8'h03, 8'h02, 64, ok);
  if (!ok) return;
  host.read_reg("STATS_INFO", info, ok);
  if (ok && info[15:0] != 0) stats_streams = info[15:0];
  ets_dpi_stats_reset(stats_streams);
  ring_setup(64, 53_300, 64, ok);
  ets_dpi_ledger_reset(LEDGER_CAPTURE);

  jabber = trig_frame(TRIG_PATTERN_LONG, 1, ERR_JABBER);
  board.add(jabber);
  pcs[1].to_send.put(jabber);
  while (!jabber.sfd_sent) @(posedge core_clk);
  $display("[%0t] %0d frames on port 0 behind a jabber frame on port 1, capture ring 4 KB held",
           $time, sent);
  for (int i = 0; i < sent; i++) begin
    ets_frame frame = trig_frame(0, 0);
    frame.index = i;
    board.add(frame);
    pcs[0].to_send.put(frame);
    if (i < LOAD_HELD_SNAP64) held.push_back(frame);
  end
  wait_sent(1_000_000, ok);
  repeat (5000) @(posedge core_clk);

  // Predict the ring: the jabber record first, then port 0's held records while they fit
  load_stats_count(jabber);
  foreach (held[i]) load_stats_count(held[i]);
  held.push_front(jabber);
  foreach (held[i]) begin
    int units = trig_units(held[i]);
    if (32 * units <= ets_dpi_ring_free_bytes(position, 0, capture_size_log2)) begin
      position += 32 * units;
      expected_pass[seq] = 1;
      expected_drops[seq] = ets_dpi_ledger_pass(LEDGER_CAPTURE, held[i].port, 0);
      passed++;
    end else begin
      expected_pass[seq] = 0;
      ets_dpi_ledger_discard(LEDGER_CAPTURE, held[i].port, 0, 0);
      ets_dpi_stats_drop(held[i].port, STATS_DROP_CAPTURE_FULL, 1);
    end
    seq++;
  end
  ets_dpi_stats_drop(0, STATS_DROP_SFD, sent - LOAD_HELD_SNAP64);
  stats_sent[0] += sent - LOAD_HELD_SNAP64;
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == ((position + 63) & ~32'd63), $sformatf(
              "full ring: head %0d, model %0d with the pad of the last beat", head,
              (position + 63) & ~32'd63));
  ring_read_all();
  repeat (2000) @(posedge core_clk);
  ring_read_all();

  // One more frame per port carries the losses
  final_frame = trig_frame(0, 0);
  final_drops = ets_dpi_ledger_pass(LEDGER_CAPTURE, 0, sent - LOAD_HELD_SNAP64);
  expected_pass[seq] = 1;
  expected_drops[seq++] = final_drops;
  ring_send(final_frame);
  load_stats_count(final_frame);
  final_frame = trig_frame(0, 1);
  expected_pass[seq] = 1;
  expected_drops[seq++] = ets_dpi_ledger_pass(LEDGER_CAPTURE, 1, 0);
  ring_send(final_frame);
  load_stats_count(final_frame);
  repeat (2000) @(posedge core_clk);
  ring_read_all();
  repeat (2000) @(posedge core_clk);
  ring_read_all();

  // Compare every numbered record with the prediction
  foreach (expected_pass[s]) begin
    bit seen = board.by_seq.exists(s);
    if (seen != expected_pass[s] || (seen && board.by_seq[s].drops != expected_drops[s])) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf("record %0d: %s, model %s", s,
                       seen ? $sformatf("drops %0d", board.by_seq[s].drops) : "missing",
                       expected_pass[s] ? $sformatf("passes with drops %0d", expected_drops[s]) :
                       "discards it"));
    end
  end
  expect_true(wrong == 0 && passed > 1, $sformatf(
              "%0d records: %0d fit the held ring, %0d discarded, the last of port 0 carries %0d drops (%0d at the SFD)",
              seq, passed, LOAD_HELD_SNAP64 + 1 - passed, final_drops, sent - LOAD_HELD_SNAP64));

  stats_snapshot("after SFD drops and a full ring", ok);
  if (!ok) return;
  stats_compare_all("SFD drops and ring-full discards", load_stream_step);
  stats_identities("SFD drops and ring-full discards");
  stats_records("SFD drops and ring-full discards");
endtask

// A 2 ns cycle of two 1 ns entries, class 0 open in the first, on every port at
// line rate. Every frame violates (guard in entry 0, gate closed in entry 1), so
// each one's phase and entry are compared in its violation record. About one
// first bit in 512 lands exactly on the cycle boundary (R = 0) and one in 512
// exactly on the entry boundary (R = 256) by chance. One frame in the middle of
// each port's burst is put there on purpose: with the loop gains at their
// smallest, the port's PHY latency is chosen from stamps read back, and the
// burst starts on a planned receive edge
localparam int LOAD_PLACED_INDEX = 100;

task automatic test_load_exact_boundaries();
  bit ok;
  int on_cycle = 0;
  int on_entry = 0;
  int before_entry = 0;
  logic [7:0] gates[$] = '{8'hFF, 8'hFE};
  int unsigned intervals[$] = '{1, 1};
  ets_time_t zero = '0;
  ets_frame pattern[$];
  ets_frame calibration[3][NUM_PORTS];
  longint stamps[3][NUM_PORTS];
  ets_frame burst[NUM_PORTS][$];
  longint words[NUM_PORTS][$];
  int lanes[NUM_PORTS][$];
  longint planned_edges[NUM_PORTS];
  longint ahead[NUM_PORTS];
  longint predicted[NUM_PORTS];
  longint wanted[NUM_PORTS];
  bit sent_ok[NUM_PORTS];
  int ports_sent = 0;
  int unsigned bt = BYTE_TIME_10G;
  longint cycle_units = 2 * EXACT_UNITS_PER_NS;
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) begin
    load_schedule(p, gates, intervals, 2, 1_000_000_000, zero, zero, ok, p == NUM_PORTS - 1);
    if (!ok) return;
  end
  exact_calibrate(8'hFF, calibration, stamps, ok);
  if (!ok) return;

  // Build each port's burst of the 64-byte line-rate pattern
  load_repeats = 16;
  void'($value$plusargs("LOAD_REPEATS=%d", load_repeats));
  void'(read_frames({cases, "/line_rate_64.frames"}, pattern));
  for (int r = 0; r < load_repeats; r++) begin
    foreach (pattern[i]) begin
      ets_frame frame = pattern[i].copy();
      frame.index = burst[frame.port].size();
      burst[frame.port].push_back(frame);
    end
  end

  // Choose each port's PHY latency so that its placed frame's first bit lands on the boundary
  for (int p = 0; p < NUM_PORTS; p++) begin
    int k = LOAD_PLACED_INDEX;
    longint shift;
    exact_sfd_words(burst[p], words[p], lanes[p]);
    wanted[p] = p < NUM_PORTS / 2 ? 0 : 256;
    ahead[p] = exact_edges(p, 0, EXACT_LEAD_PS);
    planned_edges[p] = calibration[2][p].sfd_edge_ps + (ahead[p] * exact_period_fs(p)) / 1000;
    predicted[p] = exact_predict(p, calibration, stamps, ahead[p] + words[p][k]) + longint'(lanes[p][k]) * bt;
    shift = (predicted[p] - 7 * longint'(bt) - EXACT_MARGIN_UNITS - wanted[p] * 256) % cycle_units;
    predicted[p] -= shift;
    pcs[p].phy_latency += int'(shift);
    host.set(host.port_reg(p, "PORT_PHY_LATENCY"), pcs[p].phy_latency, ok);
  end
  exact_reactivate(8'hFF);

  // Start every burst on its planned edge
  $display("[%0t] %0d back-to-back 64-byte frames per port, frame %0d of each placed on a boundary", $time,
           burst[0].size(), LOAD_PLACED_INDEX);
  for (int p = 0; p < NUM_PORTS; p++) begin
    fork
      automatic int port = p;
      begin
        exact_send_at(port, burst[port], planned_edges[port], sent_ok[port]);
        ports_sent++;
      end
    join_none
  end
  while (ports_sent < NUM_PORTS) @(posedge core_clk);
  fork
    wait_sent(2_000_000, ok);
    drain_rings(2_000_000);
  join
  settle("2 ns cycle on eight ports at line rate, every first bit against the model");

  // Check each placed frame's edge, lane and record
  for (int p = 0; p < NUM_PORTS; p++) begin
    ets_frame frame = burst[p][LOAD_PLACED_INDEX];
    longint seen = exact_edges(p, calibration[2][p].sfd_edge_ps, frame.sfd_edge_ps);
    bit found = 0;
    expect_true(sent_ok[p] && frame.sfd_sent && seen == ahead[p] + words[p][LOAD_PLACED_INDEX] &&
                    frame.sfd_lane == lanes[p][LOAD_PLACED_INDEX], $sformatf(
                "port %0d frame %0d sampled %0d edges on in lane %0d (seen %0d, lane %0d)", p, LOAD_PLACED_INDEX,
                ahead[p] + words[p][LOAD_PLACED_INDEX], lanes[p][LOAD_PLACED_INDEX], seen, frame.sfd_lane));
    foreach (board.by_seq[seq]) begin
      ets_capture_hdr_t header = board.by_seq[seq];
      longint offset = exact_units(header.sec, header.ns, header.frac) - predicted[p];
      int unsigned kinds;
      int unscheduled;
      longint unsigned quotient;
      longint unsigned remainder;
      int entry;
      int window_kind;
      int unsigned window_open;
      int unsigned window_close;
      if (header.word0.rec_type != REC_CAPTURE || header.word0.port != p || offset < -1000 || offset > 1000) continue;
      found = 1;
      void'(ets_dpi_check(p, header.sec, header.ns, header.frac, header.length, header.tclass, kinds, unscheduled,
                          quotient, remainder, entry, window_kind, window_open, window_close));
      expect_true(!unscheduled && longint'(remainder) == wanted[p], $sformatf(
                  "port %0d frame %0d under load: first bit R %0d, wanted %0d (%s), stamp %0d units from the prediction",
                  p, LOAD_PLACED_INDEX, remainder, wanted[p], wanted[p] == 0 ? "cycle boundary" : "entry boundary",
                  offset));
    end
    expect_true(found, $sformatf("port %0d has a record of its placed frame", p));
  end

  // Count the first bits the model puts exactly on a boundary
  foreach (board.by_seq[seq]) begin
    ets_capture_hdr_t header = board.by_seq[seq];
    int unsigned kinds;
    int unscheduled;
    longint unsigned quotient;
    longint unsigned remainder;
    int entry;
    int window_kind;
    int unsigned window_open;
    int unsigned window_close;
    void'(ets_dpi_check(header.word0.port, header.sec, header.ns, header.frac, header.length, header.tclass, kinds,
                        unscheduled, quotient, remainder, entry, window_kind, window_open, window_close));
    on_cycle += remainder == 0;
    on_entry += remainder == 256;
    before_entry += remainder == 255;
  end
  $display("[%0t] first bits exactly on a cycle boundary %0d, on an entry boundary %0d, 1/256 ns before it %0d",
           $time, on_cycle, on_entry, before_entry);
  expect_true(on_cycle >= NUM_PORTS / 2 && on_entry >= NUM_PORTS / 2, $sformatf(
              "%0d first bits on a cycle boundary and %0d on an entry boundary, each checked against the model",
              on_cycle, on_entry));
endtask

// First lists committed on four ports while they carry line-rate traffic, so
// that frames are taken just before and just after each port's first switch
task automatic test_load_first_switch();
  bit ok;
  logic [7:0] gates[$] = '{8'h0F, 8'hF0};
  int unsigned intervals[$] = '{3_000, 7_000};
  ets_time_t zero = '0;
  bring_up(8'h0F, 8'h00, 64, ok);
  if (!ok) return;
  load_repeats = 170;
  load_queue(8'h0F, -1, -1);
  repeat (2_000) @(posedge core_clk);
  for (int p = 0; p < 4; p++) begin
    load_schedule(p, gates, intervals, 1, 100_000, zero, zero, ok, 0);
    if (!ok) return;
  end
  fork
    wait_sent(2_000_000, ok);
    drain_rings(2_000_000);
  join
  settle("first lists taking effect under line-rate traffic on four ports");
endtask

// Run the test called name if this group has it
task automatic run_tests_load(string name, inout bit found);
  found = 1'b1;
  void'($value$plusargs("LOAD_STREAM_STEP=%d", load_stream_step));
  case (name)
    "load_trigger": test_load_trigger();
    "load_stats": test_load_stats();
    "load_sfd_ring_full": test_load_sfd_ring_full();
    "load_exact_boundaries": test_load_exact_boundaries();
    "load_first_switch": test_load_first_switch();
    default: found = 1'b0;
  endcase
endtask
