// Statistics tests

// Statistics model
import "DPI-C" function void ets_dpi_stats_reset(input int streams);
import "DPI-C" function void ets_dpi_stats_frame(
  input int port,
  input int tclass,
  input int length,
  input int unsigned errors,
  input int unsigned kinds,
  input int stream_hit,
  input int stream_id,
  input int scheduled,
  input longint unsigned remainder,
  input int unsigned cycle_ns,
  input int unsigned window_offset_ns,
  input int unsigned window_length_ns,
  input int bin_shift
);
import "DPI-C" function void ets_dpi_stats_drop(
  input int port,
  input int counter,
  input longint unsigned count
);
import "DPI-C" function void ets_dpi_stats_xtap_untracked(
  input int port,
  input longint unsigned count
);
import "DPI-C" function void ets_dpi_stats_snapshot();
import "DPI-C" function int ets_dpi_stats_stream_kinds(
  input longint unsigned remainder,
  input int unsigned cycle_ns,
  input int unsigned offset_ns,
  input int unsigned length_ns
);
import "DPI-C" function int ets_dpi_stats_bin(
  input longint unsigned remainder,
  input int unsigned cycle_ns,
  input int unsigned offset_ns,
  input int unsigned length_ns,
  input int shift
);
import "DPI-C" function longint unsigned ets_dpi_stats_read(
  input int table_code,
  input int index,
  input int counter
);

localparam int STATS_PORT = 0;
localparam int STATS_CLASS = 1;
localparam int STATS_STREAM = 2;
localparam int STATS_HIST = 3;
localparam int STATS_FRAMES = 0;
localparam int STATS_DROP_SFD = 7;
localparam int STATS_DROP_QUEUE = 8;
localparam int STATS_DROP_TRIGGER = 9;
localparam int STATS_DROP_CAPTURE_FULL = 10;
localparam int STATS_DROP_VIOLATION = 11;
localparam int STATS_DROP_STOPPED = 12;
localparam int STATS_DROP_RESET = 13;
localparam int STATS_XTAP_UNTRACKED = 21;
localparam int STATS_PORT_COUNTERS = 22;
localparam int STATS_IRQ = 13;
localparam int STATS_SWEEP_LIMIT = 200_000;
localparam logic [7:0] STATS_KIND_GATE = 8'h01;
localparam logic [7:0] STATS_KIND_ERROR = 8'h40;
localparam int STATS_PATTERN_SHORT = 3;

string stats_port_names[STATS_PORT_COUNTERS] = '{
    "FRAMES",
    "BYTES",
    "ERR_CRC",
    "ERR_RUNT",
    "ERR_JABBER",
    "ERR_CODE",
    "ERR_NO_SFD",
    "DROP_SFD",
    "DROP_QUEUE",
    "DROP_TRIGGER",
    "DROP_CAPTURE_FULL",
    "DROP_VIOLATION",
    "DROP_STOPPED",
    "DROP_RESET",
    "VIOL_GATE",
    "VIOL_GUARD",
    "VIOL_EARLY",
    "VIOL_LATE",
    "VIOL_XTAP_LATENCY",
    "VIOL_XTAP_TIMEOUT",
    "VIOL_FRAME_ERROR",
    "XTAP_UNTRACKED"
};

int stats_streams = 4096;
int stats_sent[NUM_PORTS];
int stats_violating[NUM_PORTS];
bit stats_closed[NUM_PORTS];
int unsigned stats_position;
int stats_seq;
int stats_seq_port[int];
int stats_seq_units[int];
bit stats_discarded[int];

// Count a classified frame in the model and return its record's units
function automatic void stats_count(ets_frame frame);
  int pcp = frame.tags == 0 ? board.default_pcp[frame.port] : frame.pcp;
  int tclass = (board.pcp_class[frame.port] >> (3 * pcp)) & 7;
  logic [7:0] errors = frame.error == ERR_BAD_CRC ? 8'h01 : 8'h00;
  logic [7:0] kinds = '0;
  if (frame.error != ERR_NONE) kinds |= STATS_KIND_ERROR;
  if (stats_closed[frame.port] && tclass == 0) kinds |= STATS_KIND_GATE;
  ets_dpi_stats_frame(frame.port, tclass, frame.expected_length, errors, kinds, 0, 0, 0, 0, 0, 0, 0, 0);
  stats_sent[frame.port]++;
  if (kinds != 0) stats_violating[frame.port]++;
endfunction

// Offer a record to the capture ring model; a record that does not fit is counted as lost
function automatic void stats_ring_offer(int seq, int port, int units);
  int unsigned mask = (1 << capture_ring.size_log2) - 1;
  if (32 * units <= ets_dpi_ring_free_bytes(stats_position, capture_ring.tail, capture_ring.size_log2)) begin
    stats_position = (stats_position + 32 * units) & mask;
  end else begin
    ets_dpi_stats_drop(port, STATS_DROP_CAPTURE_FULL, 1);
    stats_discarded[seq] = 1;
  end
endfunction

// Take the pad that a flush writes behind a record ending in mid-beat
function automatic void stats_ring_flush();
  if ((stats_position % 64) != 0)
    stats_position = (stats_position + 32) & ((1 << capture_ring.size_log2) - 1);
endfunction

// Send one frame; in continuous mode its record goes straight to the ring model
task automatic stats_send(ets_frame frame, bit continuous = 1);
  ring_send(frame, 600);
  stats_count(frame);
  stats_seq_port[stats_seq] = frame.port;
  stats_seq_units[stats_seq] = trig_units(frame);
  trig_model_record(frame);
  if (continuous) begin
    stats_ring_offer(stats_seq, frame.port, trig_units(frame));
    stats_ring_flush();
  end
  stats_seq++;
endtask

// The host reads to the head, which must be where the model put it
task automatic stats_read_all();
  ring_read_all();
  if (capture_ring.tail != stats_position)
    fail($sformatf("capture head %0d, model %0d", capture_ring.tail, stats_position));
endtask

// Read one value of the snapshot bank
task automatic stats_value(int table_code, int index, int counter, output longint unsigned value,
                           output bit ok);
  logic [31:0] low;
  logic [31:0] high;
  ok = 1;
  host.set("STATS_SELECT", 32'(table_code) | (32'(counter) << 8) | (32'(index) << 16), ok);
  repeat (8) @(posedge core_clk);
  host.read_reg("STATS_VALUE_LO", low, ok);
  host.read_reg("STATS_VALUE_HI", high, ok);
  value = {high, low};
endtask

// Take a snapshot and wait for its sweep
task automatic stats_snapshot(string what, output bit ok);
  logic [31:0] status;
  logic [31:0] raw;
  longint start = core_cycles;
  ok = 1;
  host.set("IRQ_STATUS", 32'(1 << STATS_IRQ), ok);
  host.set("STATS_CMD", 32'h1, ok);
  ets_dpi_stats_snapshot();
  do begin
    repeat (500) @(posedge core_clk);
    host.read_reg("STATS_STATUS", status, ok);
  end while (ok && status[0] && core_cycles - start < STATS_SWEEP_LIMIT);
  host.read_reg("IRQ_RAW", raw, ok);
  expect_true(ok && !status[0] && status[7:4] == ST_OK && raw[STATS_IRQ], $sformatf(
              "%s: snapshot done after %0d cycles, STATS_STATUS %08h, IRQ_RAW.STATS %0b",
              what,
              core_cycles - start,
              status,
              raw[STATS_IRQ]
              ));
  ok &= !status[0];
endtask

// Compare one value with the model
task automatic stats_compare(int table_code, int index, int counter, string name, ref int wrong,
                             ref int compared);
  longint unsigned value;
  longint unsigned expected = ets_dpi_stats_read(table_code, index, counter);
  bit ok;
  stats_value(table_code, index, counter, value, ok);
  compared++;
  if (!ok || value != expected) begin
    wrong++;
    if (wrong <= 12) fail($sformatf("%s: %0d, model %0d", name, value, expected));
  end
endtask

// Compare every port and class counter, every stream's counters and the histograms of a sample
task automatic stats_compare_all(string what, int stream_step = 1);
  int wrong = 0;
  int compared = 0;
  for (int p = 0; p < NUM_PORTS; p++)
  for (int c = 0; c < STATS_PORT_COUNTERS; c++)
  stats_compare(STATS_PORT, p, c, $sformatf("port %0d %s", p, stats_port_names[c]), wrong, compared);
  for (int i = 0; i < 64; i++)
  for (int c = 0; c < 4; c++)
  stats_compare(STATS_CLASS, i, c, $sformatf("port %0d class %0d counter %0d", i / 8, i % 8, c), wrong,
                compared);
  expect_true(wrong == 0, $sformatf("%s: %0d port and class counters as the model", what, compared));

  $display("[%0t] reading the FRAMES counter of every %0d of %0d streams", $time, stream_step, stats_streams);
  wrong = 0;
  compared = 0;
  for (int s = 0; s < stats_streams; s += stream_step)
  stats_compare(STATS_STREAM, s, STATS_FRAMES, $sformatf("stream %0d FRAMES", s), wrong, compared);
  for (int s = 0; s < stats_streams; s += (s < 8 ? 1 : 509)) begin
    for (int c = 1; c < 5; c++)
    stats_compare(STATS_STREAM, s, c, $sformatf("stream %0d counter %0d", s, c), wrong, compared);
    for (int b = 0; b < 32; b++)
    stats_compare(STATS_HIST, s, b, $sformatf("stream %0d bin %0d", s, b), wrong, compared);
  end
  expect_true(wrong == 0, $sformatf("%s: %0d stream counters and bins as the model", what, compared));
endtask

// Hold the trigger for N = 2 over eight records on four ports, then force it
task automatic stats_trigger_phase();
  bit ok;
  int first = stats_seq;
  $display("[%0t] trigger discards", $time);
  trig_configure(1, 0, 8'h00, 2, 0, ok);
  for (int i = 0; i < 8; i++) stats_send(trig_frame(i % 9, i % 4), 0);
  trig_command("force");
  trig_configure(0, 0, 0, 0, 0, ok);
  for (int seq = first; seq < stats_seq; seq++) begin
    int unsigned drops;
    int outcome = ets_dpi_trig_outcome(seq, drops);
    if (outcome == 1) begin
      stats_ring_offer(seq, stats_seq_port[seq], stats_seq_units[seq]);
    end else begin
      ets_dpi_stats_drop(stats_seq_port[seq], STATS_DROP_TRIGGER, 1);
      stats_discarded[seq] = 1;
    end
  end
  stats_ring_flush();
endtask

// Check the two identities of the drop counters on every port
task automatic stats_identities(string what);
  int written[NUM_PORTS];
  int violations[NUM_PORTS];
  bit ok;
  foreach (board.by_seq[seq]) written[board.by_seq[seq].word0.port]++;
  for (int p = 0; p < NUM_PORTS; p++) violations[p] = ring_violation_count(p);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned value[STATS_PORT_COUNTERS];
    longint unsigned dropped;
    foreach (value[c]) stats_value(STATS_PORT, p, c, value[c], ok);
    expect_true(ok && stats_sent[p] == value[STATS_FRAMES] + value[STATS_DROP_SFD] + value[STATS_DROP_QUEUE] +
                value[STATS_DROP_RESET], $sformatf(
                "%s: port %0d received %0d = FRAMES %0d + DROP_SFD %0d + DROP_QUEUE %0d + DROP_RESET %0d",
                what,
                p,
                stats_sent[p],
                value[STATS_FRAMES],
                value[STATS_DROP_SFD],
                value[STATS_DROP_QUEUE],
                value[STATS_DROP_RESET]
                ));
    expect_true(ok && value[STATS_FRAMES] == written[p] + value[STATS_DROP_TRIGGER] +
                value[STATS_DROP_CAPTURE_FULL] + value[STATS_DROP_STOPPED], $sformatf(
                "%s: port %0d FRAMES %0d = %0d written + DROP_TRIGGER %0d + DROP_CAPTURE_FULL %0d + DROP_STOPPED %0d",
                what,
                p,
                value[STATS_FRAMES],
                written[p],
                value[STATS_DROP_TRIGGER],
                value[STATS_DROP_CAPTURE_FULL],
                value[STATS_DROP_STOPPED]
                ));
    dropped = value[STATS_DROP_SFD] + value[STATS_DROP_QUEUE] + value[STATS_DROP_RESET] + value[STATS_DROP_TRIGGER] +
        value[STATS_DROP_CAPTURE_FULL] + value[STATS_DROP_STOPPED];
    expect_true(ok && stats_sent[p] == written[p] + dropped, $sformatf(
                "%s: port %0d received %0d = %0d written + %0d in the drop counters", what, p, stats_sent[p],
                written[p], dropped));
    expect_true(ok && violations[p] + value[STATS_DROP_VIOLATION] == stats_violating[p], $sformatf(
                "%s: port %0d %0d violation records + DROP_VIOLATION %0d = %0d violating frames",
                what,
                p,
                violations[p],
                value[STATS_DROP_VIOLATION],
                stats_violating[p]
                ));
  end
endtask

task automatic stats_start(logic [NUM_PORTS-1:0] ports, output bit ok, input int ring_log2 = 12);
  logic [31:0] info;
  trig_model_reset(128);
  stats_seq = 0;
  if (!map.has("STATS_CMD")) begin
    fail("the register map has no STATS group");
    ok = 0;
    return;
  end
  capture_size_log2 = ring_log2;
  bring_up(ports, 8'h00, 128, ok);
  if (!ok) return;
  host.read_reg("STATS_INFO", info, ok);
  expect_true(ok && info[23:16] == STATS_PORT_COUNTERS && info[15:0] != 0, $sformatf(
              "STATS_INFO: %0d streams, %0d port counters", info[15:0], info[23:16]));
  if (ok && info[15:0] != 0) stats_streams = info[15:0];
  ets_dpi_stats_reset(stats_streams);
  ring_setup(64, 53_300, 64, ok);
  stats_position = 0;
endtask

// Mixed traffic with errors, violations, trigger discards and a full ring
task automatic test_stats_mixed();
  bit ok;
  logic [31:0] head;
  stats_start(8'h0F, ok);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  stats_closed[1] = 1;

  $display("[%0t] mixed traffic on four ports, CRC errors on every fifth frame", $time);
  for (int i = 0; i < 32; i++) begin
    stats_send(trig_frame(i % 9, i % 4, (i % 5) == 4 ? ERR_BAD_CRC : ERR_NONE));
    if ((i % 8) == 7) stats_read_all();
  end
  stats_trigger_phase();
  repeat (3000) @(posedge core_clk);
  stats_read_all();

  $display("[%0t] 4 KB capture ring with its tail held", $time);
  for (int i = 0; i < 40; i++) stats_send(trig_frame(i % 2 == 0 ? STATS_PATTERN_SHORT : 2, 2 + i % 2));
  repeat (2000) @(posedge core_clk);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == stats_position, $sformatf("full ring: head %0d, model %0d", head,
                                                       stats_position));
  stats_read_all();
  for (int p = 0; p < 4; p++) stats_send(trig_frame(STATS_PATTERN_SHORT, p));
  repeat (3000) @(posedge core_clk);
  stats_read_all();
  repeat (2000) @(posedge core_clk);
  stats_read_all();

  stats_snapshot("after mixed traffic", ok);
  if (!ok) return;
  stats_compare_all("mixed traffic");
  stats_identities("mixed traffic");
  stats_records("mixed traffic");
endtask

// Every frame is in the ring or counted, and violation records of discarded captures are the model's
task automatic stats_records(string what);
  ets_header_line_t keep[$];
  int orphans = 0;
  foreach (board.waiting[i]) begin
    if (stats_discarded.exists(board.waiting[i].capture.word0.seq)) orphans++;
    else keep.push_back(board.waiting[i]);
  end
  board.waiting = keep;
  board.finish();
  expect_true(board.mismatches == 0 && board.outstanding() == 0 && board.records_seen > 0, $sformatf(
              "%s: %0d records match the frames, %0d frames unaccounted, %0d mismatches, %0d violation records of discarded captures",
              what,
              board.records_seen,
              board.outstanding(),
              board.mismatches,
              orphans
              ));
endtask

// Snapshot isolation, refusal while busy, an idle entry across snapshots, zero past a table
task automatic test_stats_snapshot_rules();
  bit ok;
  logic [31:0] status;
  longint unsigned value;
  stats_start(8'h03, ok);
  if (!ok) return;
  for (int i = 0; i < 4; i++) stats_send(trig_frame(STATS_PATTERN_SHORT, 0));

  // A second command during the sweep is refused
  host.set("STATS_CMD", 32'h1, ok);
  ets_dpi_stats_snapshot();
  host.set("STATS_CMD", 32'h1, ok);
  host.read_reg("STATS_STATUS", status, ok);
  expect_true(ok && status[0] && status[7:4] == ST_BUSY, $sformatf(
              "SNAPSHOT during a sweep refused: STATS_STATUS %08h", status));
  do begin
    repeat (500) @(posedge core_clk);
    host.read_reg("STATS_STATUS", status, ok);
  end while (ok && status[0]);
  expect_true(ok && status[31:16] == 1, $sformatf("one snapshot completed: STATS_STATUS %08h",
                                                   status));
  stats_value(STATS_PORT, 0, STATS_FRAMES, value, ok);
  expect_true(ok && value == 4, $sformatf("port 0 FRAMES %0d after four frames", value));

  // Frames after the flip stay out of the bank until the next snapshot
  for (int i = 0; i < 6; i++) stats_send(trig_frame(STATS_PATTERN_SHORT, 0));
  stats_value(STATS_PORT, 0, STATS_FRAMES, value, ok);
  expect_true(ok && value == 4, $sformatf("port 0 FRAMES still %0d in the old snapshot", value));

  // Port 0 stays idle across two snapshots and must read its current count
  for (int i = 0; i < 3; i++) stats_send(trig_frame(STATS_PATTERN_SHORT, 1));
  stats_snapshot("second snapshot", ok);
  stats_snapshot("third snapshot", ok);
  stats_value(STATS_PORT, 0, STATS_FRAMES, value, ok);
  expect_true(ok && value == ets_dpi_stats_read(STATS_PORT, 0, STATS_FRAMES), $sformatf(
              "idle port 0 FRAMES %0d two snapshots later, model %0d", value, ets_dpi_stats_read(
              STATS_PORT, 0, STATS_FRAMES)));

  // Values past a table read zero
  begin
    int wrong = 0;
    int compared = 0;
    stats_compare(STATS_PORT, 8, 0, "port 8", wrong, compared);
    stats_compare(STATS_PORT, 0, STATS_PORT_COUNTERS, $sformatf("port 0 counter %0d", STATS_PORT_COUNTERS), wrong,
                  compared);
    stats_compare(STATS_CLASS, 0, 4, "class 0 counter 4", wrong, compared);
    stats_compare(STATS_STREAM, 0, 5, "stream 0 counter 5", wrong, compared);
    expect_true(wrong == 0, "selections past a table read zero");
  end
  stats_compare_all("snapshot rules");
endtask

// Insert an L2 stream for a frame's destination address, VID and PCP
task automatic stats_insert_stream(ets_frame frame, int id, int unsigned offset_ns,
                                   int unsigned length_ns, int shift, output bit ok);
  logic [295:0] data = '0;
  logic [31:0] status;
  int polls = 0;
  ok = 1;
  for (int b = 0; b < 6; b++) data[62-8*b-:8] = frame.bytes[b];
  data[14:3] = frame.tags == 0 ? 12'd0 : 12'(frame.vid);
  data[2:0] = frame.tags == 0 ? 3'(board.default_pcp[frame.port]) : 3'(frame.pcp);
  for (int w = 0; w < 10; w++) host.set($sformatf("STREAM_KEY_%0d", w), data[32*w+:32], ok);
  host.set("STREAM_KEY_CTRL", 32'd1 | (32'(frame.port) << 4), ok);
  host.set("STREAM_ID", id, ok);
  host.set("STREAM_OFFSET", offset_ns, ok);
  host.set("STREAM_LENGTH", length_ns, ok);
  host.set("STREAM_BIN_SHIFT", shift, ok);
  host.set("STREAM_CMD", 32'd1, ok);
  do begin
    repeat (50) @(posedge core_clk);
    host.read_reg("STREAM_STATUS", status, ok);
    polls++;
  end while (ok && status[4] && polls < 100);
  expect_true(ok && !status[4] && status[3:0] == ST_OK, $sformatf(
              "stream %0d inserted (offset %0d ns, length %0d ns, shift %0d): status %0d",
              id,
              offset_ns,
              length_ns,
              shift,
              status[3:0]
              ));
endtask

// Take the remainder of every violation record from the reader's tail on, by
// capture sequence number. The ring is fresh, so the first empty unit ends it
function automatic void stats_violation_remainders(ref longint unsigned remainders[int]);
  int unsigned mask = (1 << violation_ring.size_log2) - 1;
  int unsigned offset = violation_ring.tail;
  for (int taken = 0; taken < 4096; taken++) begin
    ets_capture_hdr_t header = ring_unit(violation_ring, offset);
    ets_violation_detail_t detail;
    if (header.word0.units == 0) break;
    if (header.word0.rec_type == REC_VIOLATION) begin
      detail = ring_unit(violation_ring, offset + 32);
      remainders[int'(header.word0.seq)] = detail.remainder;
    end
    offset = (offset + header.word0.units * UNIT_BYTES) & mask;
  end
endfunction

// Two streams on port 0 under a 10 us schedule, every stream counter and bin against the model
task automatic test_stats_streams();
  bit ok;
  logic [7:0] gates[$] = '{8'hFF};
  int unsigned intervals[$] = '{10_000};
  ets_time_t zero = '0;
  int ids[2] = '{5, 4000};
  int unsigned offsets[2] = '{2_000, 7_500};
  int unsigned lengths[2] = '{3_000, 0};
  int shifts[2] = '{8, 10};
  int patterns[2] = '{STATS_PATTERN_SHORT, 1};
  int wrong = 0;
  int compared = 0;
  longint unsigned block_remainder[int];

  // Take a 16 KB ring, because the 70 records of about 7 KB are read only at the end
  stats_start(8'h01, ok, 14);
  if (!ok) return;
  if (!map.has("STREAM_CMD")) begin
    fail("the register map has no STREAM group");
    return;
  end
  load_schedule(0, gates, intervals, 1, 100_000, zero, zero, ok);
  if (!ok) return;
  foreach (ids[i]) stats_insert_stream(trig_frame(patterns[i], 0), ids[i], offsets[i], lengths[i], shifts[i], ok);

  // Spread the first bits over the cycle with idle gaps of random length
  $display("[%0t] 60 frames of two streams and 10 of no stream", $time);
  board.check_verdict[0] = 0;
  for (int i = 0; i < 70; i++) begin
    ets_frame frame = trig_frame(i < 40 ? patterns[0] : (i < 60 ? patterns[1] : 2), 0);
    ring_send(frame, $urandom_range(300, 3000));
    stats_ring_offer(i, 0, trig_units(frame));
    stats_ring_flush();
  end
  repeat (3000) @(posedge core_clk);
  stats_violation_remainders(block_remainder);
  stats_read_all();

  // Count record i as frame i, with the remainder the model gives for its timestamp
  for (int seq = 0; seq < 70; seq++) begin
    ets_capture_hdr_t header;
    int stream = seq < 40 ? 0 : (seq < 60 ? 1 : -1);
    int unsigned kinds;
    int unscheduled;
    longint unsigned quotient;
    longint unsigned remainder;
    int entry;
    int window_kind;
    int unsigned window_open;
    int unsigned window_close;
    int stream_kinds = 0;
    if (!board.by_seq.exists(seq)) begin
      wrong++;
      fail($sformatf("record %0d missing", seq));
      continue;
    end
    header = board.by_seq[seq];
    void'(ets_dpi_check(0, header.sec, header.ns, header.frac, header.length, header.tclass, kinds,
                        unscheduled, quotient, remainder, entry, window_kind, window_open,
                        window_close));
    if (stream >= 0 && !unscheduled)
      stream_kinds = ets_dpi_stats_stream_kinds(remainder, 10_000, offsets[stream], lengths[stream]);
    if (header.stream_hit != (stream >= 0) || (stream >= 0 && header.stream_id != ids[stream]) ||
        (header.kinds & 8'h0C) != stream_kinds || unscheduled) begin
      wrong++;
      fail($sformatf(
           "record %0d: stream hit %0b id %0d kinds %02h, expected stream %0d, stream kinds %02h, scheduled %0b",
           seq,
           header.stream_hit,
           header.stream_id,
           header.kinds,
           stream >= 0 ? ids[stream] : -1,
           stream_kinds,
           !unscheduled
           ));
    end
    if (stream >= 0 && !unscheduled)
      $display("record %0d: stream %0d, R %0d, kinds %02h, model bin %0d%s", seq, ids[stream], remainder,
               stream_kinds, ets_dpi_stats_bin(remainder, 10_000, offsets[stream], lengths[stream], shifts[stream]),
               block_remainder.exists(seq) ? $sformatf(", violation record R %0d", block_remainder[seq]) : "");
    if (block_remainder.exists(seq) && block_remainder[seq] != remainder) begin
      wrong++;
      fail($sformatf("record %0d: violation record R %0d, model %0d", seq, block_remainder[seq], remainder));
    end
    ets_dpi_stats_frame(0, header.tclass, header.length, 0, kinds, stream >= 0, stream >= 0 ? ids[stream] : 0,
                        !unscheduled, remainder, 10_000, stream >= 0 ? offsets[stream] : 0,
                        stream >= 0 ? lengths[stream] : 0, stream >= 0 ? shifts[stream] : 0);
  end
  expect_true(wrong == 0, "stream hit, id and stream kinds of every record as the model");
  stats_snapshot("after stream traffic", ok);
  if (!ok) return;
  wrong = 0;
  foreach (ids[i]) begin
    for (int c = 0; c < 5; c++)
    stats_compare(STATS_STREAM, ids[i], c, $sformatf("stream %0d counter %0d", ids[i], c), wrong,
                  compared);
    for (int b = 0; b < 32; b++)
    stats_compare(STATS_HIST, ids[i], b, $sformatf("stream %0d bin %0d", ids[i], b), wrong, compared);
  end
  foreach (ids[i]) begin
    string design_bins = "";
    string model_bins = "";
    for (int b = 0; b < 32; b++) begin
      longint unsigned value;
      stats_value(STATS_HIST, ids[i], b, value, ok);
      design_bins = {design_bins, $sformatf(" %0d", value)};
      model_bins = {model_bins, $sformatf(" %0d", ets_dpi_stats_read(STATS_HIST, ids[i], b))};
    end
    $display("stream %0d bins 0 to 31, block:%s", ids[i], design_bins);
    $display("stream %0d bins 0 to 31, model:%s", ids[i], model_bins);
  end
  expect_true(wrong == 0 && ets_dpi_stats_read(STATS_STREAM, ids[0], STATS_FRAMES) == 40,
              $sformatf("%0d stream counters and bins as the model, 40 frames of stream %0d", compared,
                        ids[0]));
  stats_compare_all("stream traffic");
endtask

// A frame that the core never classifies: it is received and lands in one drop counter
task automatic stats_send_unclassified(ets_frame frame, int counter);
  board.add(frame);
  pcs[frame.port].to_send.put(frame);
  stats_sent[frame.port]++;
  ets_dpi_stats_drop(frame.port, counter, 1);
endtask

// A classified frame whose capture record a stopped ring loses
task automatic stats_send_stopped(ets_frame frame);
  ring_send(frame, 600);
  stats_count(frame);
  trig_model_record(frame);
  ets_dpi_stats_drop(frame.port, STATS_DROP_STOPPED, 1);
  stats_discarded[stats_seq] = 1;
  stats_seq_port[stats_seq] = frame.port;
  stats_seq_units[stats_seq] = trig_units(frame);
  stats_seq++;
endtask

// A 1,500-byte frame for a port, long enough to act on it in mid-frame
function automatic ets_frame stats_long_frame(int port);
  ets_frame frames[$];
  void'(read_frames({cases, "/xtap_long_source.frames"}, frames));
  frames[0].port = port;
  frames[0].idle_bytes = 12;
  return frames[0];
endfunction

task automatic stats_wait_sfd(ets_frame frame, int extra_cycles);
  while (!frame.sfd_sent && !frame.cut) @(posedge core_clk);
  repeat (extra_cycles) @(posedge core_clk);
endtask

// Make the first write burst into a ring answer SLVERR, wait for the ring to stop
task automatic stats_arm_write_error(int ring);
  longint unsigned base = ring == 0 ? CAPTURE_BASE : VIOLATION_BASE;
  int size_log2 = ring == 0 ? capture_size_log2 : violation_size_log2;
  memory.error_response = 2'b10;
  memory.error_base = base;
  memory.error_limit = base + (64'd1 << size_log2);
  memory.errors_sent = 0;
endtask

task automatic stats_expect_stopped(int ring, logic [31:0] head_before);
  logic [31:0] status;
  logic [31:0] head;
  bit ok;
  host.read_reg({ring_names[ring], ".RING_STATUS"}, status, ok);
  host.read_reg({ring_names[ring], ".RING_HEAD"}, head, ok);
  expect_true(ok && memory.errors_sent == 1 && status[4] && status[3:0] == ST_SLVERR && head == head_before,
              $sformatf("%s ring stopped on SLVERR: %0d errors sent, status %02h, head %0d (before %0d)",
                        ring_names[ring], memory.errors_sent, status[4:0], head, head_before));
  memory.error_limit = memory.error_base;
  host.set({ring_names[ring], ".RING_CMD"}, 32'h2, ok);
  repeat (200) @(posedge core_clk);
  host.read_reg({ring_names[ring], ".RING_STATUS"}, status, ok);
  expect_true(ok && !status[4], $sformatf("%s ring runs again after its restart: status %02h", ring_names[ring],
                                          status[4:0]));
endtask

// Every loss cause on four ports, then both identities per port and every counter against the model
task automatic test_stats_losses();
  bit ok;
  logic [31:0] head;
  ets_frame long_frame;
  stats_start(8'h0F, ok);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  stats_closed[1] = 1;

  $display("[%0t] traffic on four ports, CRC errors on every fifth frame", $time);
  for (int i = 0; i < 16; i++) begin
    stats_send(trig_frame(i % 9, i % 4, (i % 5) == 4 ? ERR_BAD_CRC : ERR_NONE));
    if ((i % 8) == 7) stats_read_all();
  end
  stats_trigger_phase();
  repeat (3000) @(posedge core_clk);
  stats_read_all();

  // Disable port 3 while a long frame is on the wire: the queue discards it
  $display("[%0t] port 3 disabled in the middle of a 1,500-byte frame", $time);
  long_frame = stats_long_frame(3);
  stats_send_unclassified(long_frame, STATS_DROP_QUEUE);
  stats_wait_sfd(long_frame, 100);
  ports_enable(3, 0);
  ports_wait_state(3, PORT_DOWN, 40_000, ok);
  expect_true(ok, "port 3 goes down after its disable");
  ports_enable(3, 1);
  wait_locked(3, 200_000, ok);
  expect_true(ok, "port 3 up and locked after its enable");
  stats_send(trig_frame(STATS_PATTERN_SHORT, 3));

  // Reset port 2's receive side in mid-frame: the started record is removed
  $display("[%0t] receive reset of port 2 in the middle of a 1,500-byte frame", $time);
  long_frame = stats_long_frame(2);
  stats_send_unclassified(long_frame, STATS_DROP_RESET);
  stats_wait_sfd(long_frame, 300);
  reset_rx(2, 12);
  expect_true(long_frame.cut, "the long frame on port 2 was cut by the reset");

  // The cut frame was received, so port 2's next record must count it
  long_frame.cut = 0;
  wait_locked(2, 200_000, ok);
  expect_true(ok, "port 2 locks again after its receive reset");
  stats_send(trig_frame(STATS_PATTERN_SHORT, 2));
  repeat (3000) @(posedge core_clk);
  stats_read_all();

  // Stop the capture ring with an error response: its records are lost in the ring writer and after
  $display("[%0t] SLVERR on the next capture burst", $time);
  stats_arm_write_error(0);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  for (int i = 0; i < 8; i++) stats_send_stopped(trig_frame(i % 9, i % 4));
  repeat (2000) @(posedge core_clk);
  stats_expect_stopped(0, head);
  for (int p = 0; p < 4; p++) stats_send(trig_frame(STATS_PATTERN_SHORT, p));
  repeat (3000) @(posedge core_clk);
  stats_read_all();

  // Stop the violation ring the same way: port 1's violation records are lost
  $display("[%0t] SLVERR on the next violation burst", $time);
  stats_arm_write_error(1);
  host.read_reg("VIOLATION.RING_HEAD", head, ok);
  for (int i = 0; i < 4; i++) begin
    stats_send(trig_frame(STATS_PATTERN_SHORT, 1));
    ets_dpi_stats_drop(1, STATS_DROP_VIOLATION, 1);
  end
  repeat (2000) @(posedge core_clk);
  stats_expect_stopped(1, head);
  stats_send(trig_frame(STATS_PATTERN_SHORT, 1));
  repeat (3000) @(posedge core_clk);
  stats_read_all();

  $display("[%0t] 4 KB capture ring with its tail held", $time);
  for (int i = 0; i < 40; i++) stats_send(trig_frame(i % 2 == 0 ? STATS_PATTERN_SHORT : 2, i % 4));
  repeat (2000) @(posedge core_clk);
  host.read_reg("CAPTURE.RING_HEAD", head, ok);
  expect_true(ok && head == stats_position, $sformatf("full ring: head %0d, model %0d", head,
                                                       stats_position));
  stats_read_all();

  // Send one more frame per port to carry the counts that ride in drops fields
  for (int p = 0; p < 4; p++) stats_send(trig_frame(STATS_PATTERN_SHORT, p));
  repeat (3000) @(posedge core_clk);
  stats_read_all();
  repeat (2000) @(posedge core_clk);
  stats_read_all();

  stats_snapshot("after every loss cause", ok);
  if (!ok) return;
  stats_compare_all("every loss cause");
  stats_identities("every loss cause");
  begin
    longint unsigned value;
    int causes = 0;
    int wanted[4] = '{STATS_DROP_QUEUE, STATS_DROP_RESET, STATS_DROP_STOPPED, STATS_DROP_VIOLATION};
    int on_port[4] = '{3, 2, 0, 1};
    foreach (wanted[i]) begin
      stats_value(STATS_PORT, on_port[i], wanted[i], value, ok);
      causes += ok && value > 0;
    end
    expect_true(causes == 4, $sformatf("queue, reset, stopped and violation losses all seen (%0d of 4)", causes));
  end
  stats_records("every loss cause");
endtask

// SLVERR on the capture ring and DECERR on the violation ring: the records
// the ring writer loses keep both identities, and the frame counters stay the model's
task automatic test_stats_ring_stop();
  bit ok;
  int wrong = 0;
  int compared = 0;
  longint unsigned value;
  longint unsigned stopped = 0;
  longint unsigned violation_lost = 0;
  stats_start(8'h03, ok);
  if (!ok) return;
  load_closed_schedule(1, ok);
  if (!ok) return;
  stats_closed[1] = 1;
  host.set("IRQ_ENABLE", 32'(3 << IRQ_CAPTURE_ERR), ok);

  $display("[%0t] SLVERR on the first capture burst", $time);
  memory.error_base = CAPTURE_BASE;
  memory.error_limit = CAPTURE_BASE + (64'd1 << capture_size_log2);
  memory.error_response = 2'b10;
  memory.errors_sent = 0;
  for (int i = 0; i < 16; i++) begin
    ets_frame frame = trig_frame(i % 9, i % 2);
    ring_send(frame, 100);
    stats_count(frame);
    if (i == 7) begin
      repeat (3000) @(posedge core_clk);
      ring_expect_stopped(0, ST_SLVERR, "after SLVERR");
    end
  end
  ring_settle_quiet();

  $display("[%0t] DECERR on the next violation burst", $time);
  memory.error_base = VIOLATION_BASE;
  memory.error_limit = VIOLATION_BASE + (64'd1 << violation_size_log2);
  memory.error_response = 2'b11;
  memory.errors_sent = 0;
  for (int i = 0; i < 12; i++) begin
    ets_frame frame = trig_frame(STATS_PATTERN_SHORT, 1);
    ring_send(frame, 100);
    stats_count(frame);
    if (i == 5) begin
      repeat (3000) @(posedge core_clk);
      ring_expect_stopped(1, ST_DECERR, "after DECERR");
    end
  end
  ring_settle("capture ring restarted after SLVERR, violation ring after DECERR");

  stats_snapshot("after both ring stops", ok);
  if (!ok) return;
  stats_identities("ring stops");

  // Counters of classified frames are the model's; the drop counters are
  // checked by the identities, because the model does not know the bursts
  for (int p = 0; p < 2; p++) begin
    foreach (stats_port_names[c]) begin
      if (c >= STATS_DROP_SFD && c <= STATS_DROP_RESET) continue;
      stats_compare(STATS_PORT, p, c, $sformatf("port %0d %s", p, stats_port_names[c]), wrong,
                    compared);
    end
    stats_value(STATS_PORT, p, STATS_DROP_STOPPED, value, ok);
    stopped += value;
    stats_value(STATS_PORT, p, STATS_DROP_VIOLATION, value, ok);
    violation_lost += value;
  end
  expect_true(wrong == 0, $sformatf("ring stops: %0d frame counters as the model", compared));
  expect_true(ok && stopped > 0 && violation_lost > 0, $sformatf(
              "ring stops: %0d capture records in DROP_STOPPED, %0d violation records in DROP_VIOLATION",
              stopped,
              violation_lost
              ));
endtask

// Run the test called name if this group has it
task automatic run_tests_stats(string name, inout bit found);
  found = 1'b1;
  case (name)
    "stats_mixed": test_stats_mixed();
    "stats_snapshot_rules": test_stats_snapshot_rules();
    "stats_streams": test_stats_streams();
    "stats_losses": test_stats_losses();
    "stats_ring_stop": test_stats_ring_stop();
    default: found = 1'b0;
  endcase
endtask
