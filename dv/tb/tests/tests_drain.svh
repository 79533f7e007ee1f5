// Crossing drain tests

import "DPI-C" function void ets_dpi_drain_clear(input int port);
import "DPI-C" function int ets_dpi_drain_at_reset(
  input longint sfd_edge,
  input longint close_edge,
  input int start_lane,
  input int close_lane,
  input longint reset_edge
);
import "DPI-C" function void ets_dpi_drain_frame(input int port);
import "DPI-C" function void ets_dpi_drain_record(
  input int port,
  input int unsigned drops,
  input int discontinuity,
  input int generation
);
import "DPI-C" function void ets_dpi_drain_counts(
  input int port,
  output longint received,
  output longint records,
  output longint drops,
  output longint flags_wrong
);
import "DPI-C" function void ets_dpi_drain_stall_start(
  input int port,
  input int snap
);
import "DPI-C" function int ets_dpi_drain_stall_frame(
  input int port,
  input int length,
  input int cut,
  input int key_late,
  input int provisional
);
import "DPI-C" function int ets_dpi_drain_stall_fits(
  input int port,
  input int length,
  input int key_late
);
import "DPI-C" function int ets_dpi_frame_key_late(input int start_lane);
import "DPI-C" function void ets_dpi_drain_stall_cancel(input int port);
import "DPI-C" function void ets_dpi_drain_flush_start(input int port);
import "DPI-C" function void ets_dpi_drain_flush_piece(
  input int port,
  input int start_written,
  input int end_written,
  input int end_drops
);
import "DPI-C" function void ets_dpi_drain_flush_state(
  input int port,
  output int reset,
  output int queue,
  output int carried,
  output int flagged
);
import "DPI-C" function void ets_dpi_drain_stall_state(
  input int port,
  output int records,
  output int queue_drops,
  output int cut,
  output int sfd_drops,
  output int carried
);

localparam int DRAIN_OUTCOME_NONE = 0;
localparam int DRAIN_OUTCOME_COMPLETE = 1;
localparam int DRAIN_OUTCOME_CUT = 2;
localparam int DRAIN_STALL_PORT = 1;
localparam int DRAIN_RESET_CYCLES = 12;
localparam int DRAIN_UNCHECKED = -1;
localparam int DRAIN_SWEEP_PHASES = 11;

// Every frame put on a tap since the core reset, the rx edges at which
// each port was seen up again after being enabled or reset, and those at
// which it was seen up again after the idle check flushed its crossing
ets_frame drain_sent[NUM_PORTS][$];
longint drain_windows[NUM_PORTS][$];
longint drain_flushes[NUM_PORTS][$];

// Forget every frame and window after a core reset
function automatic void drain_restart();
  for (int p = 0; p < NUM_PORTS; p++) begin
    drain_sent[p].delete();
    drain_windows[p].delete();
    drain_flushes[p].delete();
  end
endfunction

// Note that a port is up, so frames from the next rx edge on are received
function automatic void drain_window_open(int port);
  drain_windows[port].push_back(pcs[port].edges + 1);
endfunction

// Whether a frame's start token is followed by a key item, by the model
function automatic int drain_key_late(ets_frame frame);
  ets_dpi_frame_clear();
  foreach (frame.bytes[i]) ets_dpi_frame_push(frame.bytes[i]);
  return ets_dpi_frame_key_late(frame.start_lane);
endfunction

// Offer a frame to a port's stall model. The drain tests run at 10 Gb/s,
// where no provisional key item is written
function automatic int drain_stall_offer(int port, ets_frame frame, bit cut);
  return ets_dpi_drain_stall_frame(port, frame.length(), cut, drain_key_late(frame), 0);
endfunction

// Frames like this one that the stalled crossing still takes
function automatic int drain_stall_fits(int port, ets_frame frame);
  return ets_dpi_drain_stall_fits(port, frame.length(), drain_key_late(frame));
endfunction

// Put frames on their taps and give them to the scoreboard
task automatic drain_send(ets_frame frames[$]);
  foreach (frames[i]) begin
    board.add(frames[i]);
    drain_sent[frames[i].port].push_back(frames[i]);
    pcs[frames[i].port].to_send.put(frames[i]);
  end
endtask

// Copies of line-rate 64-byte frames for one port, with a gap in bytes
function automatic void drain_frames(int port, int count, int gap, ref ets_frame frames[$]);
  ets_frame made[$];
  review_port_frames("line_rate_64.frames", port % 8, port, count, made);
  foreach (made[i]) begin
    made[i].idle_bytes = gap;
    frames.push_back(made[i]);
  end
endfunction

// The model's outcome for a frame on the tap: not received, received and
// complete, or received and cut off by a receive reset
function automatic int drain_outcome(ets_frame frame);
  int port = frame.port;
  longint opened = -1;
  longint reset_after = -1;
  if (frame.sfd_edge < 0) return DRAIN_OUTCOME_NONE;
  foreach (drain_windows[port][i]) if (drain_windows[port][i] <= frame.sfd_edge) opened = drain_windows[port][i];
  if (opened < 0) return DRAIN_OUTCOME_NONE;
  foreach (pcs[port].reset_edges[i]) begin
    longint edge_r = pcs[port].reset_edges[i];
    if (edge_r > opened && edge_r <= frame.sfd_edge) return DRAIN_OUTCOME_NONE;
    if (edge_r > frame.sfd_edge && reset_after < 0) reset_after = edge_r;
  end
  if (frame.error == ERR_CANCEL || reset_after < 0) return DRAIN_OUTCOME_COMPLETE;
  return ets_dpi_drain_at_reset(frame.sfd_edge, frame.close_edge, frame.start_lane, frame.close_lane, reset_after);
endfunction

// The model's outcome for a frame of a port that was receiving from before
// its SFD until a receive reset with edge R at reset_edge
function automatic int drain_at_reset(ets_frame frame, longint reset_edge);
  if (frame.sfd_edge < 0 || frame.sfd_edge >= reset_edge) return DRAIN_OUTCOME_NONE;
  if (frame.error == ERR_CANCEL) return DRAIN_OUTCOME_COMPLETE;
  return ets_dpi_drain_at_reset(frame.sfd_edge, frame.close_edge, frame.start_lane, frame.close_lane, reset_edge);
endfunction

// Receive resets and forced flushes of a port up to a frame's SFD, from 1
function automatic int drain_generation(ets_frame frame);
  int count = 0;
  foreach (pcs[frame.port].reset_edges[i]) count += pcs[frame.port].reset_edges[i] <= frame.sfd_edge;
  foreach (drain_flushes[frame.port][i]) count += drain_flushes[frame.port][i] <= frame.sfd_edge;
  return count;
endfunction

// Take frames that were never received off the scoreboard
function automatic void drain_forget_unreceived(int port);
  ets_frame unreceived[$];
  foreach (drain_sent[port][i])
  if (drain_sent[port][i].sfd_edge >= 0 && drain_outcome(drain_sent[port][i]) == DRAIN_OUTCOME_NONE)
    unreceived.push_back(drain_sent[port][i]);
  board.withdraw(unreceived);
endfunction

// Capture records of a port in ring order
function automatic void drain_records(int port, ref ets_capture_hdr_t records[$]);
  foreach (board.by_seq[seq]) begin
    if (board.by_seq[seq].word0.rec_type != REC_CAPTURE || board.by_seq[seq].word0.port != port) continue;
    records.push_back(board.by_seq[seq]);
  end
endfunction

// Assert a receive reset between rising edges, so that its first edge is defined
task automatic drain_reset_rx(int port, int cycles);
  @(negedge rx_clk[port]);
  rx_rst_n[port] = 1'b0;
  repeat (cycles) @(negedge rx_clk[port]);
  rx_rst_n[port] = 1'b1;
endtask

// Read a port's state in the first core cycle after its receive reset ends
task automatic drain_read_after_reset(int port, string what);
  logic [31:0] value;
  logic [1:0] response;
  bit ok;
  bus.read(16'(map.address(host.port_reg(port, "PORT_STATUS"))), value, response, ok);
  expect_true(ok && response == 2'b00 && value[1:0] != PORT_UP, $sformatf(
              "%s: PORT_STATUS read in the first core cycle after the rx reset, state %0d", what, value[1:0]));
endtask

// Turn a port's ticks and down timeout off and cycle it, because the
// receive side takes the tick setting at activation
task automatic drain_quiet_port(int port, output bit ok);
  bit step_ok;
  ok = 1;
  host.set(host.port_reg(port, "PORT_TICK"), 0, ok);
  host.set(host.port_reg(port, "PORT_DOWN_TIMEOUT"), 0, ok);
  host.set(host.port_reg(port, "PORT_CTRL"), 32'h0, ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  ports_wait_state(port, PORT_DOWN, 100_000, step_ok);
  ok &= step_ok;
  host.set(host.port_reg(port, "PORT_CTRL"), 32'h1, ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  wait_locked(port, 200_000, step_ok);
  ok &= step_ok;
  drain_window_open(port);
  expect_true(ok, $sformatf("port %0d up again without ticks or down timeout", port));
endtask

// Hold the merge: the stall port comes up first and then offers its
// enable time forever, so no record of a later port can leave
task automatic drain_stall(int port, output bit ok);
  bit step_ok;
  drain_quiet_port(DRAIN_STALL_PORT, ok);
  drain_quiet_port(port, step_ok);
  ok &= step_ok;
endtask

task automatic drain_unstall();
  ports_enable(DRAIN_STALL_PORT, 0);
endtask

task automatic drain_restall(output bit ok);
  ports_enable(DRAIN_STALL_PORT, 1);
  wait_locked(DRAIN_STALL_PORT, 200_000, ok);
  drain_window_open(DRAIN_STALL_PORT);
  expect_true(ok, "stall port up again");
endtask

// Fill a stalled port: each frame is offered to the model first, so the
// model says where it ends up, and the frames go out with a gap that lets
// the crossing's free counts settle
task automatic drain_fill(int port, ets_frame frames[$], output bit ok);
  foreach (frames[i]) begin
    if (frames[i].error == ERR_CANCEL) ets_dpi_drain_stall_cancel(port);
    else void'(drain_stall_offer(port, frames[i], 0));
  end
  drain_send(frames);
  ok = 0;
  for (int i = 0; i < 100_000 && !ok; i++) begin
    @(posedge core_clk);
    ok = pcs[port].idle();
  end
  repeat (2000) @(posedge core_clk);
  expect_true(ok, $sformatf("port %0d sent %0d frames into the stalled crossing", port, frames.size()));
endtask

// Wait until a port has a number of capture records in the ring
task automatic drain_wait_records(int port, int count, int timeout_cycles, output bit ok);
  longint start = core_cycles;
  ets_capture_hdr_t records[$];
  ok = 0;
  while (!ok && core_cycles - start < timeout_cycles) begin
    drain_rings(2_000);
    records.delete();
    drain_records(port, records);
    ok = records.size() >= count;
  end
endtask

// Bring a reset port back, forget what it did not receive, and send more
task automatic drain_resume(int port, int count, string what);
  bit ok;
  ets_frame more[$];
  wait_locked(port, 300_000, ok);
  expect_true(ok, $sformatf("%s: port %0d up and locked again", what, port));
  drain_window_open(port);
  pcs[port].drive_through_reset = 0;
  pcs[port].hold = 0;
  drain_forget_unreceived(port);
  drain_frames(port, count, 12, more);
  drain_send(more);
endtask

// Check the frame identity of a port against the model, its first record
// after a reset, and the drop counters. A figure of DRAIN_UNCHECKED is not compared
task automatic drain_check(string what, int port, int first_index, int first_drops, int expect_reset,
                           int expect_queue, int expect_sfd);
  ets_frame received[$];
  ets_capture_hdr_t records[$];
  longint counts[4];
  longint unsigned value[4];
  int counters[4] = '{STATS_FRAMES, STATS_DROP_SFD, STATS_DROP_QUEUE, STATS_DROP_RESET};
  int cut = 0;
  int index = 0;
  bit ok;

  // Frames the port received, by the rule at the tap
  ets_dpi_drain_clear(port);
  foreach (drain_sent[port][i]) begin
    int outcome = drain_outcome(drain_sent[port][i]);
    if (outcome == DRAIN_OUTCOME_NONE) continue;
    ets_dpi_drain_frame(port);
    received.push_back(drain_sent[port][i]);
    cut += outcome == DRAIN_OUTCOME_CUT;
  end

  // Records in ring order, each after the frames its drops field counts
  drain_records(port, records);
  foreach (records[i]) begin
    index += records[i].drops;
    ets_dpi_drain_record(port, records[i].drops, records[i].word0.discontinuity,
                         index < received.size() ? drain_generation(received[index]) : 0);
    index++;
  end
  ets_dpi_drain_counts(port, counts[0], counts[1], counts[2], counts[3]);
  $display("[%0t] %s: port %0d received %0d, %0d records, drops fields %0d, %0d cut by resets", $time, what, port,
           counts[0], counts[1], counts[2], cut);
  expect_true(counts[0] == counts[1] + counts[2] && counts[0] > 0, $sformatf(
              "%s: port %0d received %0d = %0d records + %0d in drops fields", what, port, counts[0], counts[1],
              counts[2]));
  expect_true(counts[3] == 0, $sformatf("%s: port %0d, %0d records with the discontinuity flag wrong", what, port,
                                        counts[3]));
  if (first_index >= 0)
    expect_true(first_index < records.size() && records[first_index].drops == first_drops &&
                records[first_index].word0.discontinuity, $sformatf(
                "%s: port %0d record %0d after the reset carries %0d drops and the flag, model %0d", what, port,
                first_index, first_index < records.size() ? records[first_index].drops : -1, first_drops));

  // Statistics: every received frame in exactly one counter
  stats_snapshot(what, ok);
  foreach (counters[i]) stats_value(STATS_PORT, port, counters[i], value[i], ok);
  $display("[%0t] %s: port %0d FRAMES %0d, DROP_SFD %0d, DROP_QUEUE %0d, DROP_RESET %0d", $time, what, port, value[0],
           value[1], value[2], value[3]);
  expect_true(ok && value[0] + value[1] + value[2] + value[3] == counts[0] && value[0] == counts[1], $sformatf(
              "%s: port %0d received %0d = FRAMES %0d + DROP_SFD %0d + DROP_QUEUE %0d + DROP_RESET %0d, %0d records",
              what, port, counts[0], value[0], value[1], value[2], value[3], counts[1]));
  if (expect_reset == DRAIN_UNCHECKED) expect_reset = cut;
  expect_true(ok && value[3] == expect_reset, $sformatf("%s: port %0d DROP_RESET %0d, model %0d", what, port,
                                                        value[3], expect_reset));
  if (expect_queue != DRAIN_UNCHECKED)
    expect_true(ok && value[2] == expect_queue, $sformatf("%s: port %0d DROP_QUEUE %0d, model %0d", what, port,
                                                          value[2], expect_queue));
  if (expect_sfd != DRAIN_UNCHECKED)
    expect_true(ok && value[1] == expect_sfd, $sformatf("%s: port %0d DROP_SFD %0d, model %0d", what, port,
                                                        value[1], expect_sfd));
endtask

// Whether the first receive reset after a frame's SFD word cut it off, by
// the drain model's rule at that reset's edge R
function automatic bit identity_cut_off(ets_frame frame);
  foreach (pcs[frame.port].reset_edges[i]) begin
    longint edge_r = pcs[frame.port].reset_edges[i];
    if (edge_r > frame.sfd_edge) return drain_at_reset(frame, edge_r) == DRAIN_OUTCOME_CUT;
  end
  return 0;
endfunction

// Check the frame identity of every port in the mask once the test has
// settled, from the scoreboard's count of the frames received by the rule at
// the tap. In the ring the records and drops fields must add up to them, and
// in the counters FRAMES and the three drop counters of the tap side must add
// up to them, with FRAMES equal to the records plus the losses at the rings.
// DROP_RESET is the drain rule's count of frames cut off. DROP_QUEUE is
// compared where the test gives a figure: around a receive reset the
// specification leaves the split between a record and DROP_QUEUE open, and
// those ports pass DRAIN_UNCHECKED
task automatic identity_check(string what, logic [NUM_PORTS-1:0] ports, int queue_expected[NUM_PORTS]);
  int counters[7] = '{
      STATS_FRAMES,
      STATS_DROP_SFD,
      STATS_DROP_QUEUE,
      STATS_DROP_RESET,
      STATS_DROP_TRIGGER,
      STATS_DROP_CAPTURE_FULL,
      STATS_DROP_STOPPED
  };
  bit ok;
  stats_snapshot(what, ok);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned value[7];
    longint unsigned late;
    int received = board.matched_by_port[p] + board.lost_by_port[p];
    int records = board.matched_by_port[p];
    int cut = 0;
    bit read_ok = ok;
    if (!ports[p]) continue;

    // Count the cut frames among those received, and read the counters
    foreach (board.accounted[p][i]) cut += identity_cut_off(board.accounted[p][i]);
    foreach (counters[c]) begin
      bit value_ok;
      stats_value(STATS_PORT, p, counters[c], value[c], value_ok);
      read_ok &= value_ok;
    end
    late = value[4] + value[5] + value[6];
    $display("[%0t] %s: port %0d received %0d, %0d records, drops fields %0d, %0d cut off, %0d not received", $time,
             what, p, received, records, board.drops_by_port[p], cut, board.unreceived_by_port[p]);
    $display("[%0t] %s: port %0d FRAMES %0d, DROP_SFD %0d, DROP_QUEUE %0d, DROP_RESET %0d, DROP_TRIGGER %0d, %s %0d, %s %0d",
             $time, what, p, value[0], value[1], value[2], value[3], value[4], "DROP_CAPTURE_FULL", value[5],
             "DROP_STOPPED", value[6]);

    // Check the identity in the ring and in the counters
    expect_true(received > 0 && board.expected[p].size() == 0 && received == records + board.drops_by_port[p],
                $sformatf("%s: port %0d received %0d = %0d records + %0d in drops fields, %0d unaccounted", what, p,
                          received, records, board.drops_by_port[p], board.expected[p].size()));
    expect_true(read_ok && received == value[0] + value[1] + value[2] + value[3], $sformatf(
                "%s: port %0d received %0d = FRAMES %0d + DROP_SFD %0d + DROP_QUEUE %0d + DROP_RESET %0d", what, p,
                received, value[0], value[1], value[2], value[3]));
    expect_true(read_ok && value[0] == records + late, $sformatf(
                "%s: port %0d FRAMES %0d = %0d records + DROP_TRIGGER %0d + DROP_CAPTURE_FULL %0d + DROP_STOPPED %0d",
                what, p, value[0], records, value[4], value[5], value[6]));

    // Compare the drop counters the rule at the tap predicts
    expect_true(read_ok && value[3] == cut, $sformatf("%s: port %0d DROP_RESET %0d, drain rule %0d", what, p,
                                                      value[3], cut));
    if (board.sequence_gaps == 0)
      expect_true(read_ok && late == 0, $sformatf(
                  "%s: port %0d DROP_TRIGGER %0d, DROP_CAPTURE_FULL %0d, DROP_STOPPED %0d with no record skipped",
                  what, p, value[4], value[5], value[6]));
    if (queue_expected[p] != DRAIN_UNCHECKED)
      expect_true(read_ok && value[2] == queue_expected[p], $sformatf("%s: port %0d DROP_QUEUE %0d, model %0d", what,
                                                                      p, value[2], queue_expected[p]));
  end
endtask

// A frame of 1,518 bytes for a port, with a gap before it
function automatic ets_frame drain_long_frame(int port);
  ets_frame frame = review_long_frame(port, 1518);
  if (frame != null) frame.idle_bytes = 64;
  return frame;
endfunction

// Wait until a frame's SFD word has been sampled, then a number of rx cycles more
// The edge is picked by a plain port number, because Verilator evaluates the
// event expression outside the task, where the frame handle is null
task automatic drain_wait_sfd(ets_frame frame, int cycles);
  int port = frame.port;
  longint start = core_cycles;
  while (frame.sfd_edge < 0 && core_cycles - start < 200_000) @(posedge core_clk);
  while (pcs[port].edges < frame.sfd_edge + cycles) @(negedge rx_clk[port]);
endtask

// Records of the stalled fill, frames held in the crossing, and what the
// port's next record must carry
task automatic drain_report_stall(int port, output int records, output int queue_drops, output int cut,
                                  output int sfd_drops, output int carried);
  ets_dpi_drain_stall_state(port, records, queue_drops, cut, sfd_drops, carried);
  $display("[%0t] port %0d stalled: model %0d records, %0d frames in the crossing, %0d cut, %0d dropped at the SFD",
           $time, port, records, queue_drops, cut, sfd_drops);
endtask

// Reset a stalled port full of frames, then release the merge and check that
// the next record carries every frame the crossing and the front end held
task automatic drain_stalled_reset(string what, int cancels, int after_drops, bit cut_long, int cut_at,
                                   int second_gap);
  bit ok;
  ets_frame frames[$];
  ets_frame long_frame;
  int records;
  int queue_drops;
  int cut;
  int sfd_drops;
  int carried;
  int crossing;
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  drain_stall(0, ok);
  if (!ok) return;

  // Fill the record queue and the crossing, with cancelled starts among the
  // frames the crossing holds, then drop frames at the SFD behind them
  ets_dpi_drain_stall_start(0, 64);
  drain_frames(0, 256, 64, frames);
  crossing = drain_stall_fits(0, frames[0]);
  $display("[%0t] %s: model takes %0d frames into the crossing behind 256 records", $time, what, crossing);
  for (int i = 0; i < (cut_long ? crossing - 1 : crossing); i++) begin
    ets_frame more[$];
    if (i < cancels) begin
      ets_frame cancel = frames[0].copy();
      cancel.error = ERR_CANCEL;
      cancel.idle_bytes = 64;
      frames.push_back(cancel);
    end
    drain_frames(0, 1, 64, more);
    frames.push_back(more[0]);
  end
  if (!cut_long) begin
    ets_frame more[$];
    drain_frames(0, after_drops, 64, more);
    foreach (more[i]) frames.push_back(more[i]);
  end
  drain_fill(0, frames, ok);

  // The long frame goes out last and is still on the tap when the reset ends,
  // so the first word after the reset carries traffic
  long_frame = drain_long_frame(0);
  if (long_frame == null) return;
  void'(drain_stall_offer(0, long_frame, 1));
  drain_report_stall(0, records, queue_drops, cut, sfd_drops, carried);
  pcs[0].drive_through_reset = 1;
  begin
    ets_frame one[$] = '{long_frame};
    drain_send(one);
  end
  drain_wait_sfd(long_frame, cut_at);
  $display("[%0t] %s: rx reset of port 0, %0d rx cycles after the SFD of a 1,518-byte frame", $time, what, cut_at);
  drain_reset_rx(0, DRAIN_RESET_CYCLES);
  drain_read_after_reset(0, what);
  if (second_gap > 0) begin
    repeat (second_gap) @(negedge rx_clk[0]);
    $display("[%0t] %s: second rx reset of port 0, %0d rx cycles after the first ended", $time, what, second_gap);
    drain_reset_rx(0, DRAIN_RESET_CYCLES);
    drain_read_after_reset(0, {what, ", second reset"});
  end
  review_hold(0);

  // The complete records leave once the merge runs again
  repeat (3000) @(posedge core_clk);
  drain_unstall();
  drain_wait_records(0, records, 200_000, ok);
  expect_true(ok, $sformatf("%s: the %0d records from before the reset reach the ring", what, records));
  drain_resume(0, 16, what);
  wait_sent(400_000, ok);
  settle(what);
  drain_check(what, 0, records, carried, cut, queue_drops, sfd_drops);
endtask

// An rx reset with the crossing full of start tokens behind a held merge (CR-5)
task automatic test_drain_full_tokens();
  drain_stalled_reset("a full crossing at an rx reset", 0, 6, 0, 40, 0);
endtask

// SFD drops carried by end descriptors in the crossing and pending in the
// front end when the rx reset asserts (CR-4)
task automatic test_drain_sfd_pending();
  drain_stalled_reset("cancelled starts in the crossing's end descriptors and drops pending", 8, 5, 0, 40, 0);
endtask

// The start token of a frame in the crossing whose end descriptor was never
// written, behind the whole frames that fill the rest of the crossing
task automatic test_drain_split_fifos();
  drain_stalled_reset("a start token without its end descriptor in a full crossing", 3, 0, 1, 40, 0);
endtask

// A second rx reset before the drain of the first ends, the first one two
// rx cycles after an SFD, before the start token is written
task automatic test_drain_second_reset();
  drain_stalled_reset("a second rx reset during the drain", 0, 0, 1, 2, 2);
endtask

// Core reset with frames in the crossing, and during an rx reset's drain (CR-6)
task automatic test_drain_core_reset();
  bit ok;
  logic [31:0] value;
  logic [1:0] response;
  for (int phase = 0; phase < 2; phase++) begin
    ets_frame frames[$];
    string what = phase == 0 ? "core reset with a full crossing" : "core reset during an rx reset's drain";
    bring_up(8'h03, 8'h00, 64, ok);
    if (!ok) return;
    drain_stall(0, ok);
    if (!ok) return;
    ets_dpi_drain_stall_start(0, 64);
    drain_frames(0, 256, 64, frames);
    drain_frames(0, drain_stall_fits(0, frames[0]) + 3, 64, frames);
    drain_fill(0, frames, ok);

    // Reset the core, in the second phase 20 core cycles into an rx reset
    if (phase == 1) begin
      fork
        drain_reset_rx(0, DRAIN_RESET_CYCLES);
      join_none
      repeat (20) @(posedge core_clk);
    end
    $display("[%0t] %s", $time, what);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (16) @(posedge core_clk);
    core_rst_n <= 1'b1;
    bus.read(16'(map.address("ID")), value, response, ok, 1'b1);
    expect_true(ok && response == 2'b00 && value == 32'h4554_534E, $sformatf(
                "%s: ID read in the first cycle after the core reset", what));
    master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
    foreach (pcs[p]) pcs[p].zero_ps = master_zero_ps;
    capture_ring = null;
    violation_ring = null;
    wait (rx_rst_n[0] === 1'b1);

    // Start over: nothing from before the reset may appear or be counted
    board = new();
    drain_restart();
    bring_up(8'h03, 8'h00, 64, ok);
    if (!ok) return;
    for (int p = 0; p < 2; p++) drain_window_open(p);
    frames.delete();
    drain_frames(0, 24, 12, frames);
    drain_frames(1, 24, 12, frames);
    drain_send(frames);
    wait_sent(400_000, ok);
    settle(what);
    for (int p = 0; p < 2; p++) drain_check(what, p, 0, 0, 0, 0, 0);
  end
endtask

// An rx clock that stops with frames in the crossing, first with its reset
// asserted while stopped, then without a reset (CR-8)
task automatic test_drain_clock_stop();
  bit ok;
  ets_frame frames[$];
  int records[2];
  int queue_drops[2];
  int cut[2];
  int sfd_drops[2];
  int carried[2];
  logic [31:0] value;
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  drain_stall(0, ok);
  if (!ok) return;

  // Stop the clock between frames and assert the reset while it stands
  ets_dpi_drain_stall_start(0, 64);
  drain_frames(0, 256, 64, frames);
  drain_frames(0, drain_stall_fits(0, frames[0]) + 2, 64, frames);
  drain_fill(0, frames, ok);
  drain_report_stall(0, records[0], queue_drops[0], cut[0], sfd_drops[0], carried[0]);
  $display("[%0t] port 0 rx clock stopped, then its rx reset asserted", $time);
  rx_clock_stopped[0] = 1;
  repeat (100) @(posedge core_clk);
  rx_rst_n[0] = 1'b0;
  repeat (4000) @(posedge core_clk);
  host.read_reg(host.port_reg(0, "PORT_STATUS"), value, ok);
  expect_true(ok && value[1:0] != PORT_UP, $sformatf("port 0 leaves up with its clock stopped in reset (state %0d)",
                                                     value[1:0]));

  // Complete records still leave while the clock stands
  drain_unstall();
  drain_wait_records(0, records[0], 200_000, ok);
  expect_true(ok, $sformatf("the %0d complete records leave with port 0's clock stopped", records[0]));
  host.read_reg(host.port_reg(0, "PORT_STATUS"), value, ok);
  expect_true(ok && value[1:0] == PORT_DOWN, $sformatf("port 0 down while its clock is stopped (state %0d)",
                                                       value[1:0]));

  // Run the clock again, then end the reset between edges
  rx_clock_stopped[0] = 0;
  repeat (4) @(negedge rx_clk[0]);
  rx_rst_n[0] = 1'b1;
  drain_read_after_reset(0, "rx reset ended after the clock ran again");
  drain_resume(0, 16, "clock stopped in reset");
  wait_sent(400_000, ok);
  settle("rx clock stopped in reset with frames in the crossing");
  drain_check("rx clock stopped in reset", 0, records[0], carried[0], 0, queue_drops[0], sfd_drops[0]);

  // Fill again and stop the clock with no reset: every frame in the crossing
  // still becomes a record, and the pending drops ride on the next frame
  drain_restall(ok);
  if (!ok) return;
  frames.delete();
  ets_dpi_drain_stall_start(0, 64);
  drain_frames(0, 256, 64, frames);
  drain_frames(0, drain_stall_fits(0, frames[0]) + 2, 64, frames);
  drain_fill(0, frames, ok);
  drain_report_stall(0, records[1], queue_drops[1], cut[1], sfd_drops[1], carried[1]);
  begin
    ets_capture_hdr_t earlier[$];
    drain_rings(2_000);
    drain_records(0, earlier);
    $display("[%0t] port 0 rx clock stopped with no reset", $time);
    rx_clock_stopped[0] = 1;
    repeat (100) @(posedge core_clk);
    drain_unstall();
    drain_wait_records(0, earlier.size() + records[1] + queue_drops[1], 200_000, ok);
    expect_true(ok, $sformatf("the %0d records and %0d frames in the crossing leave with the clock stopped",
                              records[1], queue_drops[1]));
    rx_clock_stopped[0] = 0;
    frames.delete();
    drain_frames(0, 16, 12, frames);
    drain_send(frames);
    wait_sent(400_000, ok);
    settle("rx clock stopped with no reset");
    drain_check("rx clock stopped with no reset", 0, DRAIN_UNCHECKED, 0, 0, queue_drops[0],
                sfd_drops[0] + sfd_drops[1]);

    // The first frame after the stop carries the drops the front end kept
    begin
      ets_capture_hdr_t later[$];
      int first = earlier.size() + records[1] + queue_drops[1];
      drain_records(0, later);
      expect_true(first < later.size() && later[first].drops == sfd_drops[1] && !later[first].word0.discontinuity,
                  $sformatf("record %0d after the stop carries %0d drops without the flag, model %0d", first,
                            first < later.size() ? later[first].drops : -1, sfd_drops[1]));
    end
  end
endtask

// Receive resets at every rx phase of a line-rate frame, 11 rx cycles,
// against its writes. The seed picks the first phase, the reset lengths and
// the core clock's phase at each reset
task automatic test_drain_phase_sweep();
  bit ok;
  int first = $urandom_range(DRAIN_SWEEP_PHASES - 1);
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  drain_window_open(0);
  for (int i = 0; i < DRAIN_SWEEP_PHASES; i++) begin
    ets_frame frames[$];
    int offset = (first + i) % DRAIN_SWEEP_PHASES;
    int reset_cycles = 2 + $urandom_range(14);
    drain_frames(0, 40, 12, frames);
    drain_send(frames);
    repeat ($urandom_range(16)) @(posedge core_clk);
    drain_wait_sfd(frames[20], offset);
    $display("[%0t] sweep %0d: rx reset of port 0 for %0d rx cycles, %0d rx cycles after an SFD", $time, i,
             reset_cycles, offset);
    pcs[0].drive_through_reset = 1;
    drain_reset_rx(0, reset_cycles);
    drain_read_after_reset(0, $sformatf("sweep %0d", i));
    review_hold(0);
    while (!pcs[0].idle()) @(posedge core_clk);
    drain_resume(0, 0, $sformatf("sweep %0d", i));
  end
  begin
    ets_frame frames[$];
    drain_frames(0, 16, 12, frames);
    drain_send(frames);
  end
  wait_sent(400_000, ok);
  settle("rx resets swept over the rx phases");
  drain_check("rx resets swept over the rx phases", 0, DRAIN_UNCHECKED, 0, DRAIN_UNCHECKED, DRAIN_UNCHECKED, 0);
endtask

// Receive resets whose first edge falls 2 to 5 rx cycles after a frame's
// closing word, with the closing bytes in one realigned word (64 bytes from
// lane 4) and split over two (65 bytes from lane 4), so that the end
// descriptor is written before, on or after the reset's first edge
task automatic test_drain_end_write();
  bit ok;
  int lengths[2] = '{64, 65};
  bring_up(8'h01, 8'h00, 64, ok);
  if (!ok) return;
  drain_window_open(0);
  foreach (lengths[k]) begin
    for (int delay = 2; delay <= 5; delay++) begin
      ets_frame probe[$];
      ets_frame target[$];
      longint span;
      longint reset_edge;
      string what = $sformatf("%0d-byte frame, reset edge %0d rx cycles after its closing word", lengths[k], delay);

      // Measure the SFD to closing word distance on a copy, then reset the next one
      probe.push_back(review_long_frame(0, lengths[k]));
      target.push_back(review_long_frame(0, lengths[k]));
      if (probe[0] == null || target[0] == null) return;
      probe[0].start_lane = 4;
      target[0].start_lane = 4;
      target[0].idle_bytes = 40;
      drain_send(probe);
      while (probe[0].close_edge < 0) @(posedge core_clk);
      span = probe[0].close_edge - probe[0].sfd_edge;
      drain_send(target);
      pcs[0].drive_through_reset = 1;
      drain_wait_sfd(target[0], int'(span) + delay - 2 - (rx_reset_take_edge - 1));
      drain_reset_rx(0, 6);
      drain_read_after_reset(0, what);
      reset_edge = pcs[0].reset_edges[pcs[0].reset_edges.size() - 1];
      $display("[%0t] %s: SFD edge %0d, closing edge %0d (lane %0d), reset edge %0d, model outcome %0d", $time,
               what, target[0].sfd_edge, target[0].close_edge, target[0].close_lane, reset_edge,
               drain_outcome(target[0]));
      expect_true(reset_edge == target[0].close_edge + delay, $sformatf("%s: reset edge placed", what));
      review_hold(0);
      while (!pcs[0].idle()) @(posedge core_clk);
      drain_resume(0, 0, what);
    end
  end
  begin
    ets_frame frames[$];
    drain_frames(0, 16, 12, frames);
    drain_send(frames);
  end
  wait_sent(400_000, ok);
  settle("rx resets around the end descriptor's write");
  foreach (board.expected[0][i])
  if (!board.expected[0][i].cut)
    $display("port 0 frame %0d unaccounted: SFD edge %0d, closing edge %0d, lane %0d, length %0d",
             board.expected[0][i].index, board.expected[0][i].sfd_edge, board.expected[0][i].close_edge,
             board.expected[0][i].close_lane, board.expected[0][i].length());
  drain_check("rx resets around the end descriptor's write", 0, DRAIN_UNCHECKED, 0, DRAIN_UNCHECKED,
              DRAIN_UNCHECKED, 0);
endtask

// Send one frame on a port whose front end abandons it at the crossing,
// then take the port down and up so that the idle check finds the piece
// left behind and flushes it
task automatic drain_abandon(int port, bit start_written, string what, output bit ok);
  ets_frame frames[$];
  bit step_ok;
  int dropped_before;
  if (start_written) dropped_before = u_crossing_fault.ends_dropped[port];
  else dropped_before = u_crossing_fault.starts_dropped[port];
  u_crossing_fault.drop_end[port] = start_written;
  u_crossing_fault.drop_start[port] = !start_written;
  drain_frames(port, 1, 64, frames);
  drain_send(frames);
  wait_sent(100_000, ok);
  repeat (500) @(posedge core_clk);
  if (start_written) ok &= u_crossing_fault.ends_dropped[port] == dropped_before + 1;
  else ok &= u_crossing_fault.starts_dropped[port] == dropped_before + 1;
  expect_true(ok, $sformatf("%s: port %0d's front end abandoned the frame", what, port));

  // The front end's own drops field of the lost end descriptor is zero,
  // because no frame was dropped at the SFD on this quiet port
  ets_dpi_drain_flush_piece(port, start_written, !start_written, 0);

  $display("[%0t] %s: port %0d disabled and enabled, so the idle check runs", $time, what, port);
  ports_enable(port, 0);
  ports_wait_state(port, PORT_DOWN, 100_000, step_ok);
  ok &= step_ok;
  ports_enable(port, 1);
  wait_locked(port, 200_000, step_ok);
  ok &= step_ok;
  expect_true(ok, $sformatf("%s: port %0d down and up again", what, port));
  drain_window_open(port);
  drain_flushes[port].push_back(pcs[port].edges + 1);
  board.note_flush(port, pcs[port].edges + 1);
endtask

// The idle check's forced flush reached through the ports: a frame whose
// end descriptor the front end never writes, one whose start token it never
// writes, and a start token that the port queue discards while the port is
// going down and whose end descriptor never comes (RV-2). Each is counted
// once by the specification's rule, and the next record carries it with
// the discontinuity flag
task automatic test_drain_idle_flush();
  bit ok;
  int reset_drops;
  int queue_drops;
  int carried;
  int flagged;
  int first[3];
  int expected[3];
  int records = 0;
  int held_records;
  int held_queue;
  int held_cut;
  int held_sfd;
  int held_carried;
  string cases[3] = '{"end descriptor never written", "start token never written",
                      "start token discarded going down, end descriptor never written"};
  bring_up(8'h03, 8'h00, 64, ok);
  if (!ok) return;
  drain_window_open(0);
  ets_dpi_drain_flush_start(0);

  // Abandoned frames on a port that is up
  for (int c = 0; c < 2; c++) begin
    ets_frame frames[$];
    int carried_before;
    ets_dpi_drain_flush_state(0, reset_drops, queue_drops, carried_before, flagged);
    drain_frames(0, 8, 12, frames);
    drain_send(frames);
    wait_sent(100_000, ok);
    records += 8;
    drain_abandon(0, c == 0, cases[c], ok);
    if (!ok) return;
    ets_dpi_drain_flush_state(0, reset_drops, queue_drops, carried, flagged);
    first[c] = records;
    expected[c] = carried - carried_before;
  end
  begin
    ets_frame frames[$];
    drain_frames(0, 8, 12, frames);
    drain_send(frames);
  end
  wait_sent(100_000, ok);
  records += 8;
  drain_wait_records(0, records, 200_000, ok);
  expect_true(ok, $sformatf("the %0d records of the first two cases reach the ring", records));

  // Hold the merge and fill port 0: 256 records, then the frames whose start
  // tokens fill the crossing, the last of them without its end descriptor
  drain_stall(0, ok);
  if (!ok) return;
  begin
    ets_frame frames[$];
    int count;
    ets_dpi_drain_stall_start(0, 64);
    drain_frames(0, 256, 64, frames);
    count = 256 + drain_stall_fits(0, frames[0]);
    frames.delete();
    drain_frames(0, count, 64, frames);
    foreach (frames[i]) void'(drain_stall_offer(0, frames[i], i == count - 1));
    drain_report_stall(0, held_records, held_queue, held_cut, held_sfd, held_carried);
    u_crossing_fault.ends_to_pass[0] = count - 1;
    u_crossing_fault.drop_end[0] = 1;
    drain_send(frames);
    wait_sent(200_000, ok);
    repeat (2000) @(posedge core_clk);
    expect_true(ok && !u_crossing_fault.drop_end[0], $sformatf(
                "%s: port 0 sent %0d frames into the held crossing, the last end descriptor kept out", cases[2],
                count));
  end
  ets_dpi_drain_flush_piece(0, 1, 0, 0);

  // Take the port down: the queue discards the tokens and end descriptors in
  // the crossing while its records wait, then the merge runs again
  $display("[%0t] %s: port 0 disabled with %0d frames in the crossing", $time, cases[2], held_queue + held_cut);
  ports_enable(0, 0);
  repeat (3000) @(posedge core_clk);
  drain_unstall();
  drain_wait_records(0, records + held_records, 200_000, ok);
  expect_true(ok, $sformatf("%s: the %0d records held reach the ring", cases[2], held_records));
  records += held_records;
  ports_wait_state(0, PORT_DOWN, 100_000, ok);
  ports_enable(0, 1);
  wait_locked(0, 200_000, ok);
  expect_true(ok, $sformatf("%s: port 0 down and up again", cases[2]));
  drain_window_open(0);
  drain_flushes[0].push_back(pcs[0].edges + 1);
  board.note_flush(0, pcs[0].edges + 1);
  first[2] = records;
  expected[2] = held_carried;
  begin
    ets_frame frames[$];
    drain_frames(0, 8, 12, frames);
    drain_send(frames);
  end
  wait_sent(100_000, ok);
  settle("idle check flushes");

  // The record after each flush carries the flushed frames and the flag
  begin
    ets_capture_hdr_t found[$];
    drain_records(0, found);
    for (int c = 0; c < 3; c++)
    expect_true(first[c] < found.size() && found[first[c]].drops == expected[c] &&
                found[first[c]].word0.discontinuity, $sformatf(
                "%s: record %0d carries %0d drops with the flag, model %0d", cases[c], first[c],
                first[c] < found.size() ? found[first[c]].drops : -1, expected[c]));
  end
  ets_dpi_drain_flush_state(0, reset_drops, queue_drops, carried, flagged);
  $display("[%0t] idle check flushes: model DROP_RESET %0d, DROP_QUEUE %0d + %0d", $time, reset_drops,
           queue_drops, held_queue);
  drain_check("idle check flushes", 0, DRAIN_UNCHECKED, 0, reset_drops, queue_drops + held_queue, held_sfd);
endtask

// Run the test called name if this group has it
task automatic run_tests_drain(string name, inout bit found);
  found = 1'b1;
  case (name)
    "drain_full_tokens": test_drain_full_tokens();
    "drain_sfd_pending": test_drain_sfd_pending();
    "drain_split_fifos": test_drain_split_fifos();
    "drain_second_reset": test_drain_second_reset();
    "drain_core_reset": test_drain_core_reset();
    "drain_clock_stop": test_drain_clock_stop();
    "drain_phase_sweep": test_drain_phase_sweep();
    "drain_end_write": test_drain_end_write();
    "drain_idle_flush": test_drain_idle_flush();
    default: found = 1'b0;
  endcase
endtask
