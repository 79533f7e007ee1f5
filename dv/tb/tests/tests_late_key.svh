// Frames whose stream key completes late

localparam int LKEY_WAIT_CYCLES = 400;
localparam int LKEY_MAX_LENGTH = 128;
localparam int LKEY_STREAM_CYCLE_NS = 4000;
localparam int LKEY_STREAM_ROUNDS = 10;
localparam int LKEY_LOAD_REPEATS = 19;

// A frame shape: tags, IP version, IPv4 header length in words, transport
// protocol and a flow number that goes into the addresses and source port
typedef struct {
  int tags;
  bit ipv6;
  int ihl;
  int protocol;
  int flow;
} lkey_shape_t;

// Worst alarm per frame length, and the frames that missed
longint lkey_worst_by_length[LKEY_MAX_LENGTH];
int lkey_frames_by_length[LKEY_MAX_LENGTH];
bit lkey_missing_by_length[LKEY_MAX_LENGTH];
string lkey_misses[$];

// Frame of a shape, cut at its length, with its FCS
function automatic ets_frame lkey_frame(int port, lkey_shape_t shape, int length, int start_lane);
  ets_frame frame = new();
  byte unsigned bytes[$];
  frame.port = port;
  frame.start_lane = start_lane;
  frame.idle_bytes = ALARM_IDLE_BYTES;
  frame.index = alarm_frames_made++;
  frame.tags = shape.tags;
  frame.vid = shape.tags > 0 ? 12'h123 : 0;
  frame.pcp = shape.tags > 0 ? 5 : 0;

  // Add addresses and tags
  bytes = '{8'h02, 8'h00, 8'h5E, 8'h00, 8'h00, 8'h09, 8'h02, 8'h00, 8'h5E, 8'h00, 8'h04, 8'(port)};
  if (shape.tags > 0) begin
    bytes.push_back(shape.tags > 1 ? 8'h88 : 8'h81);
    bytes.push_back(shape.tags > 1 ? 8'hA8 : 8'h00);
    bytes.push_back(8'hA1);
    bytes.push_back(8'h23);
  end
  if (shape.tags > 1) begin
    bytes.push_back(8'h81);
    bytes.push_back(8'h00);
    bytes.push_back(8'h44);
    bytes.push_back(8'h56);
  end

  // Add the IP header
  if (shape.ipv6) begin
    bytes.push_back(8'h86);
    bytes.push_back(8'hDD);
    bytes.push_back(8'h60);
    repeat (3) bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'h40);
    bytes.push_back(8'(shape.protocol));
    bytes.push_back(8'd64);
    for (int b = 0; b < 16; b++)
    bytes.push_back(b == 0 ? 8'h20 : b == 14 ? 8'(port) : b == 15 ? 8'(shape.flow) : 8'(b));
    for (int b = 0; b < 16; b++) bytes.push_back(b == 0 ? 8'h20 : b == 15 ? 8'h01 : 8'(16 + b));
  end else begin
    bytes.push_back(8'h08);
    bytes.push_back(8'h00);
    bytes.push_back(8'h40 | 8'(shape.ihl));
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'd96);
    bytes.push_back(8'(frame.index >> 8));
    bytes.push_back(8'(frame.index));
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'd64);
    bytes.push_back(8'(shape.protocol));
    bytes.push_back(8'h00);
    bytes.push_back(8'h00);
    bytes.push_back(8'd10);
    bytes.push_back(8'd0);
    bytes.push_back(8'(port));
    bytes.push_back(8'(shape.flow));
    bytes.push_back(8'd10);
    bytes.push_back(8'd1);
    bytes.push_back(8'd0);
    bytes.push_back(8'd1);
    repeat (4 * (shape.ihl - 5)) bytes.push_back(8'h01);
  end

  // Add the transport ports and a numbered payload. Destination port 319
  // makes the parser read the first UDP payload byte for the PTP flag
  bytes.push_back(8'h13);
  bytes.push_back(8'(shape.flow));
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

function automatic lkey_shape_t lkey_make_shape(int tags, bit ipv6, int ihl, int protocol, int flow);
  lkey_shape_t shape;
  shape.tags = tags;
  shape.ipv6 = ipv6;
  shape.ihl = ihl;
  shape.protocol = protocol;
  shape.flow = flow;
  return shape;
endfunction

function automatic string lkey_shape_name(lkey_shape_t shape);
  string header = shape.ipv6 ? "IPv6" : $sformatf("IPv4 IHL %0d", shape.ihl);
  return $sformatf("%s/%s, %0d tags", header, shape.protocol == 6 ? "TCP" : "UDP", shape.tags);
endfunction

// Byte offset of the last byte the parser needs for the key
function automatic int lkey_key_byte(lkey_shape_t shape);
  int l4 = 14 + 4 * shape.tags + (shape.ipv6 ? 40 : 4 * shape.ihl);
  return shape.protocol == 6 ? l4 + 3 : l4 + 8;
endfunction

// Start lane that puts a frame's last byte in a lane
function automatic int lkey_start_lane(int length, int last_lane);
  return ((last_lane - length + 1) % 8 + 8) % 8;
endfunction

// Note one alarm under its frame length as well as its case
function automatic void lkey_note(ets_frame frame, longint latency_ps, string label);
  int length = frame.length();
  alarm_note(frame, latency_ps, label);
  if (length >= LKEY_MAX_LENGTH) return;
  if (latency_ps < 0) lkey_missing_by_length[length] = 1;
  if (lkey_frames_by_length[length] == 0 || latency_ps > lkey_worst_by_length[length])
    lkey_worst_by_length[length] = latency_ps;
  lkey_frames_by_length[length]++;
  if (alarm_late(latency_ps))
    lkey_misses.push_back($sformatf("port %0d, %s, %0d bytes, /S/ lane %0d: %s", frame.port, label, length,
                                    frame.start_lane, alarm_text(latency_ps)));
endfunction

// Send frames that start together and measure each alarm by frame length
task automatic lkey_round(ets_frame frames[$], bit align, string label);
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
  end while (!risen && core_cycles - start < LKEY_WAIT_CYCLES);
  foreach (frames[i]) begin
    int port = frames[i].port;
    lkey_note(frames[i], alarm_latency_ps(port, rise_before[port], frames[i].last_sim_ps), label);
  end
endtask

// Print the worst alarm by length, the shortest length with its alarms on
// time, the length from which every longer one is on time, and every miss
function automatic void lkey_length_report(string what);
  int shortest_on_time = -1;
  int from_on_time = -1;
  bit all_on_time = 1;
  for (int length = LKEY_MAX_LENGTH - 1; length >= 0; length--) begin
    bit on_time;
    if (lkey_frames_by_length[length] == 0) continue;
    on_time = !lkey_missing_by_length[length] && !alarm_late(lkey_worst_by_length[length]);
    if (on_time) shortest_on_time = length;
    all_on_time &= on_time;
    if (all_on_time) from_on_time = length;
  end
  for (int length = 0; length < LKEY_MAX_LENGTH; length++) begin
    if (lkey_frames_by_length[length] == 0) continue;
    $display("%s: %0d bytes, %0d frames, worst %s%s", what, length, lkey_frames_by_length[length],
             alarm_text(lkey_worst_by_length[length]), lkey_missing_by_length[length] ? ", one with no alarm" : "");
  end
  $display("%s: shortest frame with its alarms on time %0d bytes, every alarm on time from %0d bytes up", what,
           shortest_on_time, from_on_time);
  foreach (lkey_misses[i]) $display("%s: missed, %s", what, lkey_misses[i]);
endfunction

// Shapes and lengths of the sweep, with the length range of each
function automatic void lkey_sweep_shapes(ref lkey_shape_t shapes[$], ref int first[$], ref int last[$]);
  // IPv4 with 20 option bytes and TCP, one tag: runts and key in the last words
  shapes.push_back(lkey_make_shape(1, 0, 10, 6, 1));
  first.push_back(56);
  last.push_back(71);

  // IPv4 with a 60-byte header and UDP, two tags: key past the end, in the
  // last word and a little before it
  shapes.push_back(lkey_make_shape(2, 0, 15, 17, 2));
  first.push_back(64);
  last.push_back(104);

  // IPv4 with a 60-byte header and UDP, untagged
  shapes.push_back(lkey_make_shape(0, 0, 15, 17, 3));
  first.push_back(64);
  last.push_back(100);

  // IPv6 with two tags, TCP and UDP, runts from 56 bytes
  shapes.push_back(lkey_make_shape(2, 1, 5, 6, 4));
  first.push_back(56);
  last.push_back(71);
  shapes.push_back(lkey_make_shape(2, 1, 5, 17, 5));
  first.push_back(56);
  last.push_back(79);

  // Short frames with one tag, down to the shortest that carries it whole
  shapes.push_back(lkey_make_shape(1, 0, 5, 17, 6));
  first.push_back(20);
  last.push_back(55);
endfunction

// Every late-key shape at every length of its range, every class closed.
// The last byte is in lane 7 at 1 Gb/s and in lanes 6 and 7 at 10 Gb/s, so
// /S/ takes every lane over the lengths. Keyed by five-tuple, or by L2 key,
// where a tagged or PTP frame still has its tags and PTP flag late
task automatic test_late_key_sweep(bit gigabit, bit every_port, bit ip_mode = 1'b1);
  bit ok;
  int sent = 0;
  int last_lanes = gigabit ? 1 : 2;
  logic [NUM_PORTS-1:0] ports = every_port ? '1 : 8'h01;
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  string where = every_port ? $sformatf("%0d ports at once", NUM_PORTS) : "port 0";
  lkey_shape_t shapes[$];
  int first[$];
  int last[$];
  if (!stream_table_present()) return;
  alarm_start(ports, gigabit ? ports : '0, 64, ports, ok);
  if (!ok) return;
  stream_model_start();
  for (int p = 0; p < NUM_PORTS && ok; p++) if (ports[p]) set_key_mode(p, ip_mode, ok);
  if (!ok) return;
  if (!ip_mode) rate = {rate, ", L2 key"};
  lkey_sweep_shapes(shapes, first, last);
  $display("[%0t] %s, %s keyed by %s, last byte in lanes %0d to 7", $time, rate, where,
           ip_mode ? "five-tuple" : "L2 key", 8 - last_lanes);

  // Send each shape at every length of its range
  foreach (shapes[s]) begin
    string label = $sformatf("%s, %s, key byte %0d", rate, lkey_shape_name(shapes[s]), lkey_key_byte(shapes[s]));
    $display("[%0t] %s: %0d to %0d bytes", $time, label, first[s], last[s]);
    for (int length = first[s]; length <= last[s]; length++) begin
      for (int last_lane = 8 - last_lanes; last_lane < 8; last_lane++) begin
        ets_frame frames[$];
        int lane = lkey_start_lane(length, last_lane);
        for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) frames.push_back(lkey_frame(p, shapes[s], length, lane));
        lkey_round(frames, every_port, label);
        sent += frames.size();
      end
    end
  end

  settle("gate, stream and error verdicts of every frame");
  stream_predictor.report();
  lkey_length_report($sformatf("%s, %s", rate, where));
  alarm_report($sformatf("%s, %s, late keys", rate, where), sent);
endtask

// Capture kinds by frame, and the statistics model fed from every record.
// Each value passed on is one the scoreboard has compared with the model.
class lkey_stats_predictor extends ets_stream_predictor;
  int unsigned kinds_by_frame[int];
  int unsigned cycle_ns;
  int unsigned offset_by_id[int];
  int unsigned length_by_id[int];
  int shift_by_id[int];
  int problems;
  int jabber = 9600;

  virtual function string capture(ets_frame frame, ets_capture_hdr_t header, inout int unsigned kinds);
    string problem = super.capture(frame, header, kinds);
    int unsigned gate_kinds;
    int unscheduled;
    longint unsigned quotient;
    longint unsigned remainder;
    int entry;
    int window_kind;
    int unsigned window_open;
    int unsigned window_close;
    int unsigned errors;
    int unsigned closed_length;
    int unsigned all_kinds;
    int id = header.stream_id;
    bit hit = header.stream_hit;
    if (problem != "") begin
      problems++;
      return problem;
    end
    void'(ets_dpi_check(frame.port, header.sec, header.ns, header.frac, header.length, header.tclass, gate_kinds,
                        unscheduled, quotient, remainder, entry, window_kind, window_open, window_close));
    ets_dpi_frame_clear();
    foreach (frame.bytes[i]) ets_dpi_frame_push(frame.bytes[i]);
    ets_dpi_frame_sfd(ets_pcs_model::sfd_byte(frame));
    errors = ets_dpi_frame_errors(0, 1, jabber, closed_length);
    all_kinds = kinds | gate_kinds | (errors != 0 ? ETS_KIND_FRAME_ERROR : 0);
    kinds_by_frame[frame.index] = all_kinds;
    ets_dpi_stats_frame(frame.port, header.tclass, header.length, errors, all_kinds, hit, hit ? id : 0,
                        !unscheduled, remainder, cycle_ns, hit ? offset_by_id[id] : 0, hit ? length_by_id[id] : 0,
                        hit ? shift_by_id[id] : 0);
    return "";
  endfunction
endclass

lkey_stats_predictor lkey_predictor;

// Insert a flow's stream into the block and the model
task automatic lkey_insert(int port, ets_frame template_frame, int id, int unsigned offset_ns, int unsigned length_ns,
                           int shift, output bit ok);
  int kind;
  int expected;
  ets_key_t issued;
  ets_key_t finished;
  logic [31:0] value;
  bit step_ok;
  stream_operands(port, template_frame, id, offset_ns, length_ns, shift, kind, ok);
  read_master_time(issued, step_ok);
  ok &= step_ok;
  host.set("STREAM_CMD", 32'(STREAM_INSERT), ok);
  stream_wait(value, step_ok);
  ok &= step_ok;
  read_master_time(finished, step_ok);
  ok &= step_ok;
  expected = ets_dpi_stream_insert(id, offset_ns, length_ns, shift, issued.ts.sec, issued.ts.ns, finished.ts.sec,
                                   finished.ts.ns);
  lkey_predictor.offset_by_id[id] = offset_ns;
  lkey_predictor.length_by_id[id] = length_ns;
  lkey_predictor.shift_by_id[id] = shift;
  expect_true(ok && value[3:0] == ST_OK && expected == ST_OK, $sformatf(
              "stream %0d on port %0d, key kind %0d, window [%0d, +%0d) ns, shift %0d: status %0d, model %0d", id,
              port, kind, offset_ns, length_ns, shift, value[3:0], expected));
  ok &= value[3:0] == ST_OK;
endtask

// Flows of the stream test: shape, length and whether the table has it
function automatic void lkey_stream_flows(ref lkey_shape_t shapes[$], ref int lengths[$], ref bit inserted[$]);
  // IPv6/TCP with two tags, ports past the end
  shapes.push_back(lkey_make_shape(2, 1, 5, 6, 11));
  lengths.push_back(64);
  inserted.push_back(1);

  // IPv6/UDP with two tags, ports in the last word
  shapes.push_back(lkey_make_shape(2, 1, 5, 17, 12));
  lengths.push_back(71);
  inserted.push_back(1);

  // IPv4 with a 60-byte header and UDP, two tags, key in the last word
  shapes.push_back(lkey_make_shape(2, 0, 15, 17, 13));
  lengths.push_back(94);
  inserted.push_back(1);

  // IPv4 with 20 option bytes and TCP, one tag
  shapes.push_back(lkey_make_shape(1, 0, 10, 6, 14));
  lengths.push_back(66);
  inserted.push_back(1);

  // IPv6/UDP runt with two tags, cut in the destination address
  shapes.push_back(lkey_make_shape(2, 1, 5, 17, 15));
  lengths.push_back(58);
  inserted.push_back(1);

  // A flow that is not in the table
  shapes.push_back(lkey_make_shape(2, 0, 15, 17, 16));
  lengths.push_back(94);
  inserted.push_back(0);
endfunction

// Streams keyed by five-tuple whose keys complete late, on port 0 at
// 1 Gb/s and port 1 at 10 Gb/s, every class open in a 4 us cycle. Frames
// land at random phases, so each meets its window or misses it early or
// late. A frame with a kind must raise its alarm within 64 cycles and a
// frame without one must raise none. Stream counters and bins are read back
task automatic test_late_key_streams();
  bit ok;
  logic [31:0] info;
  lkey_shape_t shapes[$];
  int lengths[$];
  bit inserted[$];
  ets_frame sent[$];
  longint latency_by_frame[int];
  int ids[$];
  int streams = 4096;
  int late = 0;
  int unexpected = 0;
  int stream_only = 0;
  int wrong = 0;
  int compared = 0;
  longint worst_stream_only = -1;
  int unsigned offsets[6] = '{0, 700, 1500, 2300, 3500, 3100};
  int unsigned window_lengths[6] = '{1200, 1100, 1000, 1500, 1000, 0};
  if (!stream_table_present()) return;
  alarm_start(8'h03, 8'h01, 64, 8'h00, ok);
  if (!ok) return;
  host.read_reg("STATS_INFO", info, ok);
  if (ok && info[15:0] != 0) streams = info[15:0];
  ets_dpi_stats_reset(streams);
  ets_dpi_stream_clear();
  lkey_predictor = new();
  lkey_predictor.cycle_ns = LKEY_STREAM_CYCLE_NS;
  stream_predictor = lkey_predictor;
  board.predictors.push_back(lkey_predictor);
  lkey_stream_flows(shapes, lengths, inserted);
  for (int p = 0; p < 2; p++) begin
    set_key_mode(p, 1'b1, ok);
    load_open_schedule(p, LKEY_STREAM_CYCLE_NS, ok);
    foreach (shapes[f]) begin
      int id = 200 + 16 * p + f;
      if (!inserted[f]) continue;
      lkey_insert(p, lkey_frame(p, shapes[f], lengths[f], 0), id, offsets[f], window_lengths[f], 5 + f, ok);
      ids.push_back(id);
    end
  end
  if (!ok) return;

  // Send the flows in turn on both ports, one frame at a time at a random
// phase, with the last byte in lane 7 in every second round
  $display("[%0t] %0d rounds of %0d flows on port 0 at 1 Gb/s and port 1 at 10 Gb/s, cycle %0d ns", $time,
           LKEY_STREAM_ROUNDS, shapes.size(), LKEY_STREAM_CYCLE_NS);
  for (int round = 0; round < LKEY_STREAM_ROUNDS; round++) begin
    foreach (shapes[f]) begin
      for (int p = 0; p < 2; p++) begin
        int lane = round % 2 == 0 ? lkey_start_lane(lengths[f], 7) : $urandom_range(7);
        ets_frame frame = lkey_frame(p, shapes[f], lengths[f], lane);
        longint rise_before;
        longint start;
        foreach (pcs[q]) while (!pcs[q].idle()) @(posedge core_clk);
        repeat ($urandom_range(2200)) @(posedge core_clk);
        rise_before = alarm_rise_ps[p];
        board.add(frame);
        pcs[p].to_send.put(frame);
        while (!frame.done) @(posedge core_clk);
        start = core_cycles;
        while (alarm_rise_ps[p] == rise_before && core_cycles - start < LKEY_WAIT_CYCLES) @(posedge core_clk);
        latency_by_frame[frame.index] = alarm_latency_ps(p, rise_before, frame.last_sim_ps);
        sent.push_back(frame);
      end
    end
  end
  settle("stream hit, id and window verdicts of late keys");
  stream_predictor.report();

  // Check each alarm against the frame's kinds
  foreach (sent[i]) begin
    ets_frame frame = sent[i];
    longint latency_ps = latency_by_frame[frame.index];
    int unsigned kinds;
    string label;
    if (!lkey_predictor.kinds_by_frame.exists(frame.index)) continue;
    kinds = lkey_predictor.kinds_by_frame[frame.index];
    label = $sformatf("port %0d frame %0d, %0d bytes, kinds %02h", frame.port, frame.index, frame.length(), kinds);
    if (kinds != 0 && alarm_late(latency_ps)) begin
      late++;
      fail($sformatf("%s: %s after the last byte", label, alarm_text(latency_ps)));
    end
    if (kinds == 0 && latency_ps >= 0) begin
      unexpected++;
      fail($sformatf("%s: an alarm with no violation, %s", label, alarm_text(latency_ps)));
    end
    if ((kinds & ~32'h0C) == 0 && kinds != 0) begin
      stream_only++;
      if (latency_ps > worst_stream_only) worst_stream_only = latency_ps;
    end
    if (kinds != 0) $display("%s: %s", label, alarm_text(latency_ps));
  end
  $display("stream window alone: %0d frames, worst %s", stream_only, alarm_text(worst_stream_only));
  expect_true(lkey_predictor.kinds_by_frame.num() == sent.size() && lkey_predictor.problems == 0, $sformatf(
              "%0d of %0d frames predicted, %0d stream mismatches", lkey_predictor.kinds_by_frame.num(), sent.size(),
              lkey_predictor.problems));
  expect_true(late == 0 && unexpected == 0 && stream_only > 0 && lkey_predictor.early > 0 && lkey_predictor.late > 0,
              $sformatf("late-key streams: %0d early and %0d late frames, %0d alarms late, %0d with no violation",
                        lkey_predictor.early, lkey_predictor.late, late, unexpected));

  // Compare every stream's counters and bins, and both ports' counters
  stats_snapshot("late-key streams", ok);
  foreach (ids[i]) begin
    for (int c = 0; c < 5; c++)
    stats_compare(STATS_STREAM, ids[i], c, $sformatf("stream %0d counter %0d", ids[i], c), wrong, compared);
    for (int b = 0; b < 32; b++)
    stats_compare(STATS_HIST, ids[i], b, $sformatf("stream %0d bin %0d", ids[i], b), wrong, compared);
  end
  for (int p = 0; p < 2; p++)
  for (int c = 0; c < STATS_PORT_COUNTERS; c++)
  stats_compare(STATS_PORT, p, c, $sformatf("port %0d %s", p, stats_port_names[c]), wrong, compared);
  expect_true(wrong == 0, $sformatf("late-key streams: %0d stream, bin and port counters as the model, %0d differ",
                                    compared, wrong));
endtask

// Insert a stream with a window that is never met for a frame's key, once
// per port and key, so that the frame's only violation is its stream window
int lkey_stream_ids[string];
int lkey_next_id = 1000;

task automatic lkey_ensure_stream(ets_frame frame, output bit ok);
  string key;
  int kind;
  model_frame(frame);
  kind = ets_dpi_stream_key(frame.port);
  key = $sformatf("%0d %0d", frame.port, kind);
  for (int i = 0; i < 10; i++) key = {key, $sformatf(" %08h", ets_dpi_stream_key_word(i))};
  ok = 1;
  if (kind == 0 || lkey_stream_ids.exists(key)) return;
  lkey_stream_ids[key] = lkey_next_id;
  stream_change(STREAM_INSERT, frame.port, frame, lkey_next_id++, 0, 0, ok);
endtask

// Stream-only violations with late keys and every port requesting, every
// class open. At 1 Gb/s the last byte is in lane 7, with four pairs whose
// copies arrive within bounds, so no cross-tap kind is set: even ports send
// new sources and odd ports the copies of the round before. At 10 Gb/s
// every port sends at once with the last byte in lanes 6 and 7. The shapes
// have the key at the end, in the last word and in mid-frame
task automatic test_late_key_stream_busy(bit gigabit);
  bit ok;
  int sent = 0;
  int copies = 0;
  ets_frame previous[NUM_PORTS / 2];
  lkey_shape_t shapes[4];
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  shapes[0] = lkey_make_shape(2, 1, 5, 6, 41);
  shapes[1] = lkey_make_shape(2, 0, 15, 17, 42);
  shapes[2] = lkey_make_shape(1, 0, 10, 6, 43);
  shapes[3] = lkey_make_shape(0, 0, 5, 17, 44);
  if (!stream_table_present() || (gigabit && !xtap_present())) return;
  alarm_start('1, gigabit ? '1 : '0, 64, '0, ok);
  if (!ok) return;
  stream_model_start();
  if (gigabit) xtap_model_start();
  for (int p = 0; p < NUM_PORTS && ok; p++) begin
    set_key_mode(p, 1'b1, ok);
    load_open_schedule(p, LKEY_STREAM_CYCLE_NS, ok);
  end
  if (gigabit)
    for (int p = 0; p < NUM_PORTS; p += 2) set_pair(p / 2, 1, p, p + 1, 0, 100_000_000, 200_000_000, ok);
  if (!ok) return;
  $display("[%0t] %s, %0d ports keyed by five-tuple, every class open, windows never met%s", $time, rate,
           NUM_PORTS, gigabit ? ", four pairs" : "");

  for (int lane = 0; lane <= 8; lane++) begin
    foreach (shapes[s]) begin
      if (lane == 8 && (s > 0 || !gigabit)) break;
      for (int last_lane = gigabit ? 7 : 6; last_lane < 8; last_lane++) begin
        ets_frame frames[$];
        int length = 64 + alarm_residue(lane, last_lane);
        string label = $sformatf("%s, stream only, %s", rate, lkey_shape_name(shapes[s]));
        if (gigabit) begin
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
              previous[p/2] = lkey_frame(p, shapes[s], length, lane);
              frames.push_back(previous[p/2]);
            end
          end
        end else begin
          for (int p = 0; p < NUM_PORTS; p++) frames.push_back(lkey_frame(p, shapes[s], length, lane));
        end
        foreach (frames[i]) lkey_ensure_stream(frames[i], ok);
        lkey_round(frames, 1'b1, label);
        sent += frames.size();
      end
    end
  end
  settle("stream verdicts of late keys with every port requesting");
  stream_predictor.report();
  if (gigabit) begin
    xtap_predictor.report();
    expect_true(ets_dpi_xtap_count(0) == copies && ets_dpi_xtap_count(1) == 0 && ets_dpi_xtap_count(2) == 0,
                $sformatf("every copy matched within bounds by the model (%0d of %0d)", ets_dpi_xtap_count(0),
                          copies));
  end
  lkey_length_report($sformatf("%s, stream only", rate));
  alarm_report($sformatf("%s, late keys, stream window the only violation, every port requesting", rate), sent);
endtask

// Frames that end before their class is known or just after it, tagged and
// untagged, on port 0 keyed by five-tuple. Each is a runt, so each raises
// the alarm for its frame error
task automatic test_late_key_runts(bit gigabit);
  bit ok;
  int sent = 0;
  int last_lanes = gigabit ? 1 : 2;
  string rate = gigabit ? "1 Gb/s" : "10 Gb/s";
  lkey_shape_t shapes[2];
  shapes[0] = lkey_make_shape(0, 0, 5, 17, 51);
  shapes[1] = lkey_make_shape(1, 0, 5, 17, 52);
  if (!stream_table_present()) return;
  alarm_start(8'h01, gigabit ? 8'h01 : 8'h00, 64, 8'h01, ok);
  if (!ok) return;
  stream_model_start();
  set_key_mode(0, 1'b1, ok);
  if (!ok) return;
  foreach (shapes[s]) begin
    string label = $sformatf("%s, runt, %0d tags", rate, shapes[s].tags);
    for (int length = 6; length <= 21; length++) begin
      for (int last_lane = 8 - last_lanes; last_lane < 8; last_lane++) begin
        ets_frame frames[$];
        frames.push_back(lkey_frame(0, shapes[s], length, lkey_start_lane(length, last_lane)));
        lkey_round(frames, 1'b0, label);
        sent++;
      end
    end
  end
  settle("records and frame errors of short runts");
  lkey_length_report($sformatf("%s, short runts", rate));
  alarm_report($sformatf("%s, runts of 6 to 21 bytes", rate), sent);
endtask

// A frame whose key completes at its end or in its last word, followed at a
// gap of 1 or 5 idle bytes by an IPv4/UDP frame with /S/ in every lane, at
// 10 Gb/s. Each key has a stream of its own, so a key item given to the
// wrong frame shows as a wrong stream id
task automatic test_late_key_order();
  bit ok;
  int gaps[2] = '{1, 5};
  int lengths[2] = '{64, 70};
  lkey_shape_t first_shape = lkey_make_shape(2, 1, 5, 6, 61);
  lkey_shape_t second_shape = lkey_make_shape(0, 0, 5, 17, 62);
  if (!stream_table_present()) return;
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  stream_model_start();
  set_key_mode(0, 1'b1, ok);
  if (!ok) return;
  foreach (lengths[k]) begin
    foreach (gaps[g]) begin
      $display("[%0t] %0d-byte frames with late keys, each followed by a frame %0d idle bytes later", $time,
               lengths[k], gaps[g]);
      for (int lane = 0; lane < 8; lane++) begin
        for (int next_lane = 0; next_lane < 8; next_lane++) begin
          ets_frame frames[$];
          frames.push_back(lkey_frame(0, first_shape, lengths[k], lane));
          frames.push_back(lkey_frame(0, second_shape, 64, next_lane));
          frames[1].idle_bytes = gaps[g];
          foreach (frames[i]) lkey_ensure_stream(frames[i], ok);
          foreach (pcs[p]) while (!pcs[p].idle()) @(posedge core_clk);
          repeat (20) @(posedge core_clk);
          foreach (frames[i]) begin
            board.add(frames[i]);
            pcs[0].to_send.put(frames[i]);
          end
        end
      end
    end
  end
  wait_sent(400_000, ok);
  settle("stream hits of late keys followed closely by the next frame");
  stream_predictor.report();
  expect_true(stream_predictor.hits[0] == 512, $sformatf("%0d of 512 frames hit their own stream",
                                                         stream_predictor.hits[0]));
endtask

// Insert a stream for the key of the first count bytes of a frame, as the
// front end has it when the frame has gone no further, once per port and key
task automatic lkey_insert_prefix(int port, ets_frame frame, int count, int unsigned length_ns, output bit ok);
  string key;
  int kind;
  int expected;
  ets_key_t issued;
  ets_key_t finished;
  logic [31:0] value;
  bit step_ok;
  ets_dpi_stream_frame_clear();
  for (int i = 0; i < count; i++) ets_dpi_frame_byte(frame.bytes[i]);
  kind = ets_dpi_stream_key(port);
  key = $sformatf("%0d %0d", port, kind);
  for (int i = 0; i < 10; i++) key = {key, $sformatf(" %08h", ets_dpi_stream_key_word(i))};
  ok = 1;
  if (kind == 0 || lkey_stream_ids.exists(key)) return;
  lkey_stream_ids[key] = lkey_next_id;
  for (int i = 0; i < 10; i++) host.set($sformatf("STREAM_KEY_%0d", i), ets_dpi_stream_key_word(i), ok);
  host.set("STREAM_KEY_CTRL", 32'(kind) | (32'(port) << 4), ok);
  host.set("STREAM_ID", 32'(lkey_next_id), ok);
  host.set("STREAM_OFFSET", 0, ok);
  host.set("STREAM_LENGTH", length_ns, ok);
  host.set("STREAM_BIN_SHIFT", 3, ok);
  read_master_time(issued, step_ok);
  ok &= step_ok;
  host.set("STREAM_CMD", 32'(STREAM_INSERT), ok);
  stream_wait(value, step_ok);
  ok &= step_ok;
  read_master_time(finished, step_ok);
  ok &= step_ok;
  expected = ets_dpi_stream_insert(lkey_next_id, 0, length_ns, 3, issued.ts.sec, issued.ts.ns, finished.ts.sec,
                                   finished.ts.ns);
  expect_true(ok && value[3:0] == ST_OK && expected == ST_OK, $sformatf(
              "stream %0d for port %0d, the key of the first %0d bytes of a %0d-byte frame: status %0d, model %0d",
              lkey_next_id, port, count, frame.length(), value[3:0], expected));
  lkey_next_id++;
endtask

// Every key a frame shows on its way has a stream of its own: the final
// key, whose window is never met, and the key of each 8-byte prefix that
// differs from it, whose window covers the whole cycle. A verdict or id taken from a key before
// the final one shows as a wrong stream id or a missing stream kind. Port 0
// runs at 1 Gb/s, where provisional keys are written, and port 1 at 10 Gb/s
task automatic test_late_key_provisional();
  bit ok;
  int sent = 0;
  lkey_shape_t shapes[$];
  int lengths[$];
  if (!stream_table_present()) return;
  alarm_start(8'h03, 8'h01, 64, 8'h00, ok);
  if (!ok) return;
  stream_model_start();
  shapes.push_back(lkey_make_shape(2, 1, 5, 6, 71));
  lengths.push_back(71);
  shapes.push_back(lkey_make_shape(2, 1, 5, 17, 72));
  lengths.push_back(80);
  shapes.push_back(lkey_make_shape(2, 0, 15, 17, 73));
  lengths.push_back(100);
  shapes.push_back(lkey_make_shape(1, 0, 10, 6, 74));
  lengths.push_back(72);
  shapes.push_back(lkey_make_shape(0, 0, 5, 17, 75));
  lengths.push_back(64);
  for (int p = 0; p < 2 && ok; p++) begin
    set_key_mode(p, 1'b1, ok);
    load_open_schedule(p, LKEY_STREAM_CYCLE_NS, ok);
    foreach (shapes[f]) begin
      ets_frame template_frame = lkey_frame(p, shapes[f], lengths[f], 0);
      lkey_ensure_stream(template_frame, ok);
      for (int count = 16; count < lengths[f]; count += 8)
      lkey_insert_prefix(p, template_frame, count, LKEY_STREAM_CYCLE_NS, ok);
    end
  end
  if (!ok) return;
  $display("[%0t] %0d streams for the keys of every prefix and the final keys", $time, lkey_next_id - 1000);

  // Send each shape from every start lane on both ports
  for (int lane = 0; lane < 8; lane++) begin
    foreach (shapes[f]) begin
      for (int p = 0; p < 2; p++) begin
        ets_frame frames[$];
        frames.push_back(lkey_frame(p, shapes[f], lengths[f], lane));
        lkey_round(frames, 1'b0, $sformatf("%s, final key only, %s", p == 0 ? "1 Gb/s" : "10 Gb/s",
                                           lkey_shape_name(shapes[f])));
        sent++;
      end
    end
  end
  settle("stream ids of the final keys");
  stream_predictor.report();
  expect_true(stream_predictor.hits[0] == sent / 2 && stream_predictor.hits[1] == sent / 2 &&
              stream_predictor.early + stream_predictor.late == sent, $sformatf(
              "%0d and %0d frames hit their final key's stream, %0d early and %0d late of %0d", stream_predictor.hits[0],
              stream_predictor.hits[1], stream_predictor.early, stream_predictor.late, sent));
  alarm_report("late keys with a stream for every prefix key", sent);
endtask

// Target 4 at 1 Gb/s with late keys: last byte in lane 7, /S/ in every
// lane, every port keyed by five-tuple, four pairs and every port
// requesting. Even ports send new sources into closed gates and odd ports
// the copies of the round before, late against a 50 ns maximum
task automatic test_late_key_busy();
  bit ok;
  int sent = 0;
  int copies = 0;
  ets_frame previous[NUM_PORTS / 2];
  lkey_shape_t shapes[3];
  shapes[0] = lkey_make_shape(2, 1, 5, 6, 21);
  shapes[1] = lkey_make_shape(2, 0, 15, 17, 22);
  shapes[2] = lkey_make_shape(1, 0, 10, 6, 23);
  if (!stream_table_present() || !xtap_present()) return;
  alarm_start(8'hFF, 8'hFF, 64, 8'h55, ok);
  if (!ok) return;
  stream_model_start();
  xtap_model_start();
  for (int p = 0; p < NUM_PORTS && ok; p++) set_key_mode(p, 1'b1, ok);
  for (int p = 0; p < NUM_PORTS; p += 2) set_pair(p / 2, 1, p, p + 1, 0, 50, 1_000_000, ok);
  if (!ok) return;
  for (int lane = 0; lane <= 8; lane++) begin
    foreach (shapes[s]) begin
      int length = 64 + alarm_residue(lane, 7);
      if (lane == 8 && s > 0) break;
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
            previous[p/2] = lkey_frame(p, shapes[s], length, lane);
            frames.push_back(previous[p/2]);
          end
        end
        lkey_round(frames, 1'b1, $sformatf("1 Gb/s, four pairs, %s", lkey_shape_name(shapes[s])));
        sent += frames.size();
      end
    end
  end
  settle("gate and cross-tap verdicts of late keys with every port requesting");
  xtap_predictor.report();
  stream_predictor.report();
  expect_true(ets_dpi_xtap_count(1) == copies, $sformatf("every copy late by the model (%0d of %0d)",
                                                         ets_dpi_xtap_count(1), copies));
  lkey_length_report("1 Gb/s, four pairs");
  alarm_report("1 Gb/s, last byte in lane 7, late keys, four pairs, every port requesting", sent);
endtask

// Target 2 traffic with every port keyed by five-tuple: back-to-back
// 64-byte IPv4/UDP frames, snap 128, write responses delayed up to 1 us.
// The plusarg LKEY_LOAD_REPEATS sets the rounds of 16 frames per port
task automatic test_late_key_load();
  bit ok;
  int repeats = LKEY_LOAD_REPEATS;
  void'($value$plusargs("LKEY_LOAD_REPEATS=%d", repeats));
  memory.delay_max_ps = 1_000_000;
  memory.delay_fixed = 0;
  capture_size_log2 = 22;
  if (!stream_table_present()) return;
  bring_up(8'hFF, 8'h00, 128, ok);
  if (!ok) return;
  stream_model_start();
  for (int p = 0; p < NUM_PORTS && ok; p++) set_key_mode(p, 1'b1, ok);
  if (!ok) return;
  $display("[%0t] %0d frames per port, about %0d us, every port keyed by five-tuple", $time, repeats * 16,
           repeats * 16 * 84 * 8 / 10_000);
  for (int r = 0; r < repeats; r++) send_case("line_rate_64.frames", 8'hFF);
  wait_sent(2_000_000_000, ok);
  settle("late keys at line rate on every port");
  stream_predictor.report();
  expect_true(board.frames_lost == 0, $sformatf("late keys at line rate: %0d frames dropped", board.frames_lost));
endtask

// Trains of late-key frames. A dense train has tagged runts of 24 to 26
// bytes five idle bytes apart, so that several frames of the port are in
// the checker at once. They end before the IPv4 protocol byte, so their
// FCS never lands in a key field and each port's key stays the same
task automatic lkey_train(int port, int count, bit dense, ref ets_frame frames[$]);
  lkey_shape_t shapes[3];
  int lengths[3] = '{64, 94, 58};
  lkey_shape_t short_shape = lkey_make_shape(1, 0, 5, 17, 34);
  shapes[0] = lkey_make_shape(2, 1, 5, 6, 31);
  shapes[1] = lkey_make_shape(2, 0, 15, 17, 32);
  shapes[2] = lkey_make_shape(2, 1, 5, 17, 33);
  for (int i = 0; i < count; i++) begin
    if (dense) begin
      frames.push_back(lkey_frame(port, short_shape, 24 + i % 3, i % 8));
      frames[frames.size() - 1].idle_bytes = 5;
    end else begin
      frames.push_back(lkey_frame(port, shapes[i % 3], lengths[i % 3], i % 8));
    end
  end
endtask

task automatic lkey_port_ctrl(int port, logic [31:0] value);
  bit ok;
  host.set(host.port_reg(port, "PORT_CTRL"), value, ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
endtask

// Send trains with their streams inserted first
task automatic lkey_send_train(ets_frame frames[$]);
  bit ok;
  foreach (frames[i]) lkey_ensure_stream(frames[i], ok);
  drain_send(frames);
endtask

// Keep the other ports of the full-size build busy at 10 Gb/s
task automatic lkey_background();
  for (int p = 2; p < NUM_PORTS; p++) begin
    ets_frame frames[$];
    lkey_train(p, 12, p % 2, frames);
    lkey_send_train(frames);
  end
endtask

// Receive resets of port 0 at 10 Gb/s at every rx phase over a frame in
// mid-train and up to the next SFD, each shape and the dense train in
// turn, then port 1 at 1 Gb/s disabled at points spread over the last frame
// of a train. The other ports carry late-key trains meanwhile. Every frame
// is recorded or counted once, and the stream hits show that no key
// reached another frame
task automatic test_late_key_removals();
  bit ok;
  int phases = 16;
  int first = $urandom_range(phases - 1);
  logic [NUM_PORTS-1:0] ports = '1;
  logic [NUM_PORTS-1:0] gigabit = 8'h02;
  if (!stream_table_present()) return;
  bring_up(ports, gigabit, 64, ok);
  if (!ok) return;
  stream_model_start();
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_key_mode(p, 1'b1, ok);
    drain_window_open(p);
  end
  if (!ok) return;

  // Reset the receive side of port 0 at every rx phase of a frame in mid-train
  for (int i = 0; i < phases; i++) begin
    ets_frame frames[$];
    int offset = (first + i) % phases;
    int reset_cycles = 2 + $urandom_range(14);
    bit dense = i % 4 == 3;
    ets_frame target;
    lkey_train(0, 24, dense, frames);
    target = frames[12 + i % 3];
    lkey_background();
    lkey_send_train(frames);
    repeat ($urandom_range(16)) @(posedge core_clk);
    drain_wait_sfd(target, dense ? offset / 2 : offset);
    $display("[%0t] reset %0d: rx reset of port 0 for %0d rx cycles, %0d rx cycles after the SFD of a %0d-byte frame",
             $time, i, reset_cycles, dense ? offset / 2 : offset, target.length());
    pcs[0].drive_through_reset = 1;
    drain_reset_rx(0, reset_cycles);
    review_hold(0);
    while (!pcs[0].idle()) @(posedge core_clk);
    drain_resume(0, 0, $sformatf("reset %0d", i));
  end

  // Disable port 1 inside the last frame of a train, which lasts about 90 rx cycles
  for (int i = 0; i < phases; i++) begin
    ets_frame frames[$];
    bit step_ok;
    int offset = 6 * ((first + i) % phases);
    ets_frame target;
    lkey_train(1, 4 + i % 3, 1'b0, frames);
    target = frames[frames.size() - 1];
    lkey_background();
    lkey_send_train(frames);
    drain_wait_sfd(target, offset);
    $display("[%0t] disable %0d: port 1 disabled %0d rx cycles after the SFD of a %0d-byte frame", $time, i, offset,
             target.length());
    lkey_port_ctrl(1, 32'h2);
    ports_wait_state(1, PORT_DOWN, 100_000, step_ok);
    while (!pcs[1].idle()) @(posedge core_clk);
    lkey_port_ctrl(1, 32'h3);
    wait_locked(1, 200_000, ok);
    ok &= step_ok;
    expect_true(ok, $sformatf("disable %0d: port 1 down and up again", i));
    drain_window_open(1);
  end

  // Send a last train on each port to carry the losses
  for (int p = 0; p < 2; p++) begin
    ets_frame frames[$];
    lkey_train(p, 12, 1'b0, frames);
    lkey_send_train(frames);
  end
  wait_sent(400_000, ok);
  settle("late keys around rx resets and a port going down");
  stream_predictor.report();
  drain_check("late keys around rx resets", 0, DRAIN_UNCHECKED, 0, DRAIN_UNCHECKED, DRAIN_UNCHECKED, 0);
  drain_check("late keys around a port going down", 1, DRAIN_UNCHECKED, 0, 0, DRAIN_UNCHECKED, 0);
endtask

// Run the test called name if this group has it
task automatic run_tests_late_key(string name, inout bit found);
  found = 1'b1;
  case (name)
    "late_key_sweep_1g": test_late_key_sweep(1'b1, 1'b0);
    "late_key_sweep_10g": test_late_key_sweep(1'b0, 1'b0);
    "late_key_sweep_10g_all": test_late_key_sweep(1'b0, 1'b1);
    "late_key_sweep_l2_1g": test_late_key_sweep(1'b1, 1'b0, 1'b0);
    "late_key_streams": test_late_key_streams();
    "late_key_busy": test_late_key_busy();
    "late_key_load": test_late_key_load();
    "late_key_removals": test_late_key_removals();
    "late_key_stream_busy_1g": test_late_key_stream_busy(1'b1);
    "late_key_stream_busy_10g": test_late_key_stream_busy(1'b0);
    "late_key_runts_1g": test_late_key_runts(1'b1);
    "late_key_runts_10g": test_late_key_runts(1'b0);
    "late_key_order": test_late_key_order();
    "late_key_provisional": test_late_key_provisional();
    default: found = 1'b0;
  endcase
endtask
