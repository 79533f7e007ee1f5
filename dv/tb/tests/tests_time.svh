// Time base tests

import "DPI-C" function void ets_dpi_master_reset();
import "DPI-C" function void ets_dpi_master_rate(
  input longint at_ps,
  input longint unsigned incr
);
import "DPI-C" function void ets_dpi_master_step(
  input longint at_ps,
  input int negative,
  input longint unsigned sec,
  input int unsigned ns,
  input int unsigned frac
);
import "DPI-C" function void ets_dpi_master_at(
  input longint at_ps,
  output longint unsigned sec,
  output int unsigned ns,
  output int unsigned frac
);
import "DPI-C" function void ets_dpi_time_offset(
  input longint unsigned sec,
  input int unsigned ns,
  input int unsigned frac,
  input int negative,
  input longint unsigned offset_sec,
  input int unsigned offset_ns,
  input int unsigned offset_frac,
  output longint unsigned out_sec,
  output int unsigned out_ns,
  output int unsigned out_frac
);
import "DPI-C" function void ets_dpi_master_arrival(
  input longint edge_ps,
  input int lane,
  input int unsigned byte_time,
  input int unsigned phy_latency,
  output longint unsigned sec,
  output int unsigned ns,
  output int unsigned frac
);

localparam longint CORE_PERIOD_PS = 1876;
localparam int PPS_IN_TOLERANCE_PS = 939;

// Model master time now, as a key without epoch
function automatic ets_time_t time_model_now(longint ahead_ps = 0);
  ets_time_t now;
  longint unsigned sec;
  int unsigned ns;
  int unsigned frac;
  ets_dpi_master_at($time - master_zero_ps + ahead_ps, sec, ns, frac);
  now.sec  = sec[47:0];
  now.ns   = ns[29:0];
  now.frac = frac[15:0];
  return now;
endfunction

// Difference a - b of two times in ps
function automatic longint time_difference_ps(ets_time_t a, ets_time_t b);
  return ets_dpi_time_error_ps(a.sec, a.ns, a.frac, b.sec, b.ns, b.frac);
endfunction

// Offset that carries the model's master time to a target, a margin from now
function automatic ets_time_t time_offset_to(ets_time_t target, longint ahead_ps);
  ets_time_t now = time_model_now(ahead_ps);
  return time_plus(target, now, 1'b1);
endfunction

// Request a step, tell the model, and wait for the time base's answer
task automatic time_step(bit negative, ets_time_t magnitude, output logic [3:0] status,
                         output bit ok);
  longint request_ps = $time - master_zero_ps;
  step_master(negative, magnitude, status, ok);
  if (ok && status == ST_OK)
    ets_dpi_master_step(request_ps, negative, magnitude.sec, magnitude.ns, magnitude.frac);
endtask

// Recompute the arrival of every frame still expected, across rate changes and steps
function automatic void time_rearrive();
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < board.expected[p].size(); i++) begin
      ets_frame frame = board.expected[p][i];
      if (!frame.sfd_sent) continue;
      ets_dpi_master_arrival(frame.sfd_edge_ps, frame.sfd_lane, pcs[p].byte_time,
                             pcs[p].phy_latency, frame.arrival_sec, frame.arrival_ns,
                             frame.arrival_frac);
    end
  end
endfunction

// Read a four-word time register set, fraction first
task automatic time_read_words(string prefix, output ets_key_t value, output bit ok);
  logic [31:0] frac;
  logic [31:0] ns;
  logic [31:0] sec_low;
  logic [31:0] sec_high;
  ok = 1;
  host.read_reg({prefix, "_FRAC"}, frac, ok);
  host.read_reg({prefix, "_NS"}, ns, ok);
  host.read_reg({prefix, "_SEC_LO"}, sec_low, ok);
  host.read_reg({prefix, "_SEC_HI"}, sec_high, ok);
  value.ts.frac = frac[15:0];
  value.ts.ns = ns[29:0];
  value.ts.sec = {sec_high[15:0], sec_low};
  value.epoch = sec_high[31:28];
endtask

// Check the step records in the capture ring against the steps requested
function automatic void time_check_step_records(ets_time_t offsets[$], bit negatives[$],
                                                ets_time_t earliest[$], ets_time_t latest[$]);
  if (capture_ring == null) begin
    fail("step records: capture ring not enabled");
    return;
  end
  expect_true(capture_ring.step_records.size() == offsets.size(), $sformatf(
              "%0d step records in the capture ring, %0d steps accepted",
              capture_ring.step_records.size(),
              offsets.size()
              ));
  foreach (capture_ring.step_records[i]) begin
    ets_step_rec_t record = capture_ring.step_records[i];
    ets_time_t master;
    if (i >= offsets.size()) break;
    master.sec = record.master_sec;
    master.ns = record.master_ns;
    master.frac = record.master_frac;
    expect_true(record.word0.units == 1 && record.word0.port == 0 &&
                record.word0.epoch == 4'(i + 1) && record.offset_sec == offsets[i].sec &&
                record.offset_ns == offsets[i].ns && record.offset_frac == offsets[i].frac &&
                record.offset_negative == negatives[i], $sformatf(
                "step record %0d: epoch %0d offset %s%0d.%09d+%0d/65536, requested %s%0d.%09d+%0d/65536",
                i,
                record.word0.epoch,
                record.offset_negative ? "-" : "+",
                record.offset_sec,
                record.offset_ns,
                record.offset_frac,
                negatives[i] ? "-" : "+",
                offsets[i].sec,
                offsets[i].ns,
                offsets[i].frac
                ));
    expect_true(time_difference_ps(master, earliest[i]) >= 0 &&
                time_difference_ps(master, latest[i]) <= 0, $sformatf(
                "step record %0d: master time %0d.%09d lies between the model's %0d.%09d and %0d.%09d",
                i,
                master.sec,
                master.ns,
                earliest[i].sec,
                earliest[i].ns,
                latest[i].sec,
                latest[i].ns
                ));
  end
endfunction

// 1PPS-in edges at every phase of the core clock, stamped through the registers
task automatic test_pps_in();
  bit ok;
  logic [31:0] raw;
  ets_time_t offset = '0;
  logic [3:0] status;
  ets_dpi_master_reset();
  host.set("IRQ_ENABLE", 32'(1 << IRQ_PPS_IN), ok);
  for (int edge_index = 0; edge_index < 12; edge_index++) begin
    ets_key_t stamp;
    ets_time_t truth;
    longint edge_ps;
    longint error_ps;

    // Step forward once halfway, so the stamps also cover a new epoch
    if (edge_index == 6) begin
      offset.sec = 48'd3;
      offset.ns  = 30'd123_456_789;
      time_step(1'b0, offset, status, ok);
      expect_true(ok && status == ST_OK, $sformatf("forward step of 3.123 s, status %0d", status));
    end

    // Raise the input at a phase that sweeps the core period
    repeat (400 + 37 * edge_index) @(posedge core_clk);
    #(edge_index * 163 + 17);
    edge_ps = $time - master_zero_ps;
    pps_in = 1'b1;
    repeat (100) @(posedge core_clk);
    pps_in = 1'b0;

    time_read_words("TB_PPS", stamp, ok);
    begin
      longint unsigned sec;
      int unsigned ns;
      int unsigned frac;
      ets_dpi_master_at(edge_ps, sec, ns, frac);
      truth.sec = sec[47:0];
      truth.ns = ns[29:0];
      truth.frac = frac[15:0];
    end
    error_ps = time_difference_ps(stamp.ts, truth);
    expect_true(ok && stamp.epoch == (edge_index < 6 ? 0 : 1) &&
                (error_ps < 0 ? -error_ps : error_ps) <= PPS_IN_TOLERANCE_PS, $sformatf(
                "1PPS-in edge %0d: stamp %0d.%09d+%0d/65536 epoch %0d, model %0d.%09d+%0d/65536, error %0d ps",
                edge_index,
                stamp.ts.sec,
                stamp.ts.ns,
                stamp.ts.frac,
                stamp.epoch,
                truth.sec,
                truth.ns,
                truth.frac,
                error_ps
                ));
    host.read_reg("IRQ_RAW", raw, ok);
    expect_true(ok && raw[IRQ_PPS_IN] && irq === 1'b1, $sformatf(
                "1PPS-in edge %0d raised its interrupt (raw %03h)", edge_index, raw));
    host.write_reg("IRQ_STATUS", 32'(1 << IRQ_PPS_IN), ok);
    repeat (4) @(posedge core_clk);
    expect_true(irq === 1'b0, "interrupt cleared");
  end
endtask

// 1PPS out on the second boundary after steps to just before it
task automatic test_pps_out();
  bit ok;
  logic [3:0] status;
  int widths[2] = '{2_000, 150};
  ets_dpi_master_reset();
  foreach (widths[w]) begin
    ets_time_t target = '0;
    ets_time_t offset;
    longint rise_ps[$];
    longint fall_ps[$];
    ets_time_t boundary = '0;
    ets_time_t at_rise;
    longint late_ps;
    int high_cycles;
    int expected_cycles = int'((longint'(widths[w]) * 1_000_000_000 + 1_876_172_607) / 1_876_172_608);
    host.set("TB_PPS_WIDTH", widths[w], ok);

    // Step to 30 us before a whole second
    target.sec = 48'(4 + 3 * w);
    target.ns = 30'd999_970_000;
    offset = time_offset_to(target, 400_000);
    $display("[%0t] 1PPS out: step to %0d.%09d, width %0d ns", $time, target.sec, target.ns,
             widths[w]);
    fork
      begin
        time_step(1'b0, offset, status, ok);
      end
      begin
        // The value seen at an edge was set by the edge before it
        longint previous_edge_ps = $time;
        repeat (40_000) begin
          @(posedge core_clk);
          if (pps_out === 1'b1 && rise_ps.size() == fall_ps.size()) rise_ps.push_back(previous_edge_ps);
          if (pps_out !== 1'b1 && rise_ps.size() > fall_ps.size()) fall_ps.push_back(previous_edge_ps);
          previous_edge_ps = $time;
        end
      end
    join
    expect_true(ok && status == ST_OK, $sformatf("step to %0d.%09d accepted, status %0d",
                                                 target.sec, target.ns, status));

    // Expect a pulse for the step into a new second, then one on the boundary
    expect_true(rise_ps.size() == 2 && fall_ps.size() == 2, $sformatf(
                "1PPS out: %0d pulses, expected one for the step and one for the second",
                rise_ps.size()));
    if (rise_ps.size() != 2 || fall_ps.size() != 2) continue;
    boundary.sec = target.sec + 1;
    at_rise = time_model_now(rise_ps[1] - $time);
    late_ps = time_difference_ps(at_rise, boundary);
    high_cycles = int'((fall_ps[1] - rise_ps[1] + CORE_PERIOD_PS / 2) / CORE_PERIOD_PS);
    expect_true(late_ps >= CORE_PERIOD_PS - 500 && late_ps <= 2 * CORE_PERIOD_PS + 500,
                $sformatf(
                "1PPS out rose %0d ps after second %0d (one to two core cycles)",
                late_ps,
                boundary.sec
                ));
    expect_true(high_cycles >= expected_cycles - 1 && high_cycles <= expected_cycles + 1,
                $sformatf(
                "1PPS out high for %0d cycles, width %0d ns is %0d cycles",
                high_cycles,
                widths[w],
                expected_cycles
                ));
  end
endtask

// Rate adjust under traffic, then timestamps within target 1 once the loops settle
task automatic test_rate_adjust();
  bit ok;
  longint unsigned incr = 64'h1_E04C_D918;
  longint unsigned faster = incr + incr / 100_000;
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h30, 64, ok);
  if (!ok) return;
  send_case("all_ports.frames", 8'hFF);
  repeat (3000) @(posedge core_clk);

  // Speed the master up by 10 ppm in mid-traffic
  $display("[%0t] master increment raised by 10 ppm under traffic", $time);
  host.set("TB_INCR_LO", faster[31:0], ok);
  host.set("TB_INCR_HI", 32'(faster[39:32]), ok);
  host.set("TB_CMD", 32'h1, ok);
  ets_dpi_master_rate($time - master_zero_ps, faster);
  wait_sent(2_000_000, ok);
  settle("traffic across a 10 ppm rate change");

  // Wait for every loop to settle, then measure
  for (int p = 0; p < NUM_PORTS; p++) begin
    wait_locked(p, 200_000, ok);
    expect_true(ok, $sformatf("port %0d locked at the new rate", p));
  end
  $display("[%0t] waiting 50 us before measuring", $time);
  repeat (26_650) @(posedge core_clk);
  foreach (board.check_time[p]) board.check_time[p] = 1;
  send_case("sfd_lanes.frames", 8'hFF);
  wait_sent(2_000_000, ok);
  time_rearrive();
  settle("timestamps within 1.6 ns of the model's arrival at +10 ppm");
endtask

// Forward step under traffic: step record, epochs and timestamps after it
task automatic test_step_forward();
  bit ok;
  logic [3:0] status;
  ets_time_t offset = '0;
  ets_time_t offsets[$];
  bit negatives[$];
  ets_time_t earliest[$];
  ets_time_t latest[$];
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h0C, 64, ok);
  if (!ok) return;
  send_case("all_ports.frames", 8'hFF);
  repeat (5000) @(posedge core_clk);

  // Step 1.234567890 s and a fraction forward in mid-traffic
  offset.sec = 48'd1;
  offset.ns = 30'd234_567_890;
  offset.frac = 16'h1234;
  $display("[%0t] master time stepped forward 1.234567890 s under traffic", $time);
  earliest.push_back(time_model_now());
  time_step(1'b0, offset, status, ok);
  latest.push_back(time_model_now());
  expect_true(ok && status == ST_OK, $sformatf("forward step accepted, status %0d", status));
  earliest[0] = time_plus(earliest[0], offset);
  offsets.push_back(offset);
  negatives.push_back(1'b0);
  wait_sent(2_000_000, ok);
  settle("traffic across a forward step");

  // Measure timestamps in the new epoch once the loops have had 50 us
  for (int p = 0; p < NUM_PORTS; p++) begin
    wait_locked(p, 200_000, ok);
    expect_true(ok, $sformatf("port %0d locked after the step", p));
  end
  repeat (26_650) @(posedge core_clk);
  foreach (board.check_time[p]) board.check_time[p] = 1;
  send_case("sfd_lanes.frames", 8'hFF);
  wait_sent(2_000_000, ok);
  time_rearrive();
  settle("timestamps after the step within 1.6 ns of the model");
  time_check_step_records(offsets, negatives, earliest, latest);
endtask

// A time plus or minus an offset, through the model's time arithmetic
function automatic ets_time_t time_plus(ets_time_t base, ets_time_t offset, bit negative = 0);
  longint unsigned sec;
  int unsigned ns;
  int unsigned frac;
  ets_time_t result;
  ets_dpi_time_offset(base.sec, base.ns, base.frac, negative, offset.sec, offset.ns, offset.frac,
                      sec, ns, frac);
  result.sec = sec[47:0];
  result.ns = ns[29:0];
  result.frac = frac[15:0];
  return result;
endfunction

// Steps refused busy: one already in flight, and ports not yet in the new epoch
task automatic test_step_busy();
  bit ok;
  logic [3:0] status;
  logic [31:0] value;
  ets_key_t master_before;
  ets_key_t master_after;
  ets_time_t offset = '0;
  ets_time_t offsets[$];
  bit negatives[$];
  ets_time_t earliest[$];
  ets_time_t latest[$];
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  send_case("all_ports.frames", 8'hFF);
  repeat (3000) @(posedge core_clk);

  // Send two step commands back to back, so the second finds the first in flight
  offset.ns = 30'd40_000;
  host.set("TB_STEP_FRAC", 0, ok);
  host.set("TB_STEP_NS", 32'(offset.ns), ok);
  host.set("TB_STEP_SEC_LO", 0, ok);
  host.set("TB_STEP_SEC_HI", 0, ok);
  read_master_time(master_before, ok);
  $display("[%0t] two step commands back to back", $time);
  earliest.push_back(time_model_now());
  ets_dpi_master_step($time - master_zero_ps, 0, 0, offset.ns, 0);
  host.set("TB_CMD", 32'h2, ok);
  host.set("TB_CMD", 32'h2, ok);
  do host.read_reg("TB_STATUS", value, ok); while (ok && value[4]);
  latest.push_back(time_model_now());
  offsets.push_back(offset);
  negatives.push_back(1'b0);
  repeat (2000) @(posedge core_clk);
  read_master_time(master_after, ok);
  begin
    longint error_ps = time_difference_ps(master_after.ts, time_model_now());
    expect_true(ok && master_after.epoch == master_before.epoch + 4'd1, $sformatf(
                "one step taken of two: epoch %0d to %0d", master_before.epoch, master_after.epoch));
    expect_true(error_ps > -200_000 && error_ps < 200_000, $sformatf(
                "master time moved by one offset: %0d ps from the model", error_ps));
  end

  // Step again, then at once once more: the ports cannot have the new epoch yet
  earliest.push_back(time_model_now());
  time_step(1'b0, offset, status, ok);
  latest.push_back(time_model_now());
  expect_true(ok && status == ST_OK, $sformatf("second step accepted, status %0d", status));
  offsets.push_back(offset);
  negatives.push_back(1'b0);
  host.set("TB_CMD", 32'h2, ok);
  do host.read_reg("TB_STATUS", value, ok); while (ok && value[4]);
  expect_true(ok && value[3:0] == ST_BUSY, $sformatf(
              "step right after a step, before the ports reach its epoch: status %0d", value[3:0]));

  // Once the ports have the epoch a step goes through
  repeat (5000) @(posedge core_clk);
  earliest.push_back(time_model_now());
  time_step(1'b1, offset, status, ok);
  latest.push_back(time_model_now());
  expect_true(ok && status == ST_OK, $sformatf("step 10 us later accepted, status %0d", status));
  offsets.push_back(offset);
  negatives.push_back(1'b1);
  foreach (earliest[i]) earliest[i] = time_plus(earliest[i], offsets[i], negatives[i]);
  wait_sent(2_000_000, ok);
  send_case("smoke.frames", 8'hFF);
  wait_sent(400_000, ok);
  settle("traffic across three steps and two refusals");
  time_check_step_records(offsets, negatives, earliest, latest);
endtask

// A step refused until the record of the step before it has left the merge
task automatic test_step_record_wait();
  bit ok;
  logic [3:0] status;
  ets_time_t offset = '0;
  ets_time_t offsets[$];
  bit negatives[$];
  ets_time_t earliest[$];
  ets_time_t latest[$];
  ets_dpi_master_reset();
  bring_up(8'h03, 8'h00, 256, ok);
  if (!ok) return;

  // Hold every write address, so the capture FIFO fills and the merge stops
  memory.aw_ready_percent = 0;
  for (int r = 0; r < 5; r++) send_case("one_port.frames", 8'h01);
  wait_sent(2_000_000, ok);
  repeat (2000) @(posedge core_clk);
  $display("[%0t] capture FIFO held full; first step", $time);
  offset.ns = 30'd1_000;
  earliest.push_back(time_plus(time_model_now(), offset));
  time_step(1'b0, offset, status, ok);
  latest.push_back(time_model_now());
  expect_true(ok && status == ST_OK, $sformatf("first step accepted, status %0d", status));
  offsets.push_back(offset);
  negatives.push_back(1'b0);

  // Give the ports time to reach the new epoch, then step again
  repeat (10_000) @(posedge core_clk);
  step_master(1'b0, offset, status, ok);
  expect_true(ok && status == ST_BUSY, $sformatf(
              "second step while the first step record waits in the merge: status %0d", status));

  // Release the writes; once the step record is out a step goes through
  memory.aw_ready_percent = 100;
  drain_rings(400_000);
  repeat (10_000) @(posedge core_clk);
  offset.ns = 30'd2_000;
  earliest.push_back(time_plus(time_model_now(), offset));
  time_step(1'b0, offset, status, ok);
  latest.push_back(time_model_now());
  expect_true(ok && status == ST_OK, $sformatf("step after the record left, status %0d", status));
  offsets.push_back(offset);
  negatives.push_back(1'b0);
  send_case("smoke.frames", 8'h01);
  wait_sent(400_000, ok);
  settle("every frame across a held step record");
  time_check_step_records(offsets, negatives, earliest, latest);
endtask

// A step record discarded at a disabled capture ring counts in TRIG_STEPS_LOST and flags the next record
task automatic test_step_record_discard();
  bit ok;
  logic [3:0] status;
  ets_time_t offset = '0;
  logic [31:0] ring_control = 32'(capture_size_log2) << 8;
  logic [31:0] steps_lost;
  longint unsigned first_after;
  int first_seen = -1;
  int flagged = 0;
  ets_dpi_master_reset();
  bring_up(8'h03, 8'h00, 128, ok);
  if (!ok) return;
  send_case("smoke.frames", 8'h01);
  send_case("all_ports.frames", 8'h02);
  wait_sent(2_000_000, ok);
  settle("traffic before the capture ring is disabled");

  // Disable the capture ring, send three frames on port 0, then step
  $display("[%0t] capture ring disabled; three frames and a step", $time);
  host.set("CAPTURE.RING_CTRL", ring_control, ok);
  host.set("CAPTURE.RING_CMD", 32'h1, ok);
  repeat (1000) @(posedge core_clk);
  begin
    ets_frame frames[$];
    void'(read_frames({cases, "/smoke.frames"}, frames));
    for (int i = 0; i < 3; i++) begin
      board.add(frames[i]);
      pcs[0].to_send.put(frames[i]);
    end
  end
  wait_sent(400_000, ok);
  repeat (3000) @(posedge core_clk);
  offset.ns = 30'd500;
  time_step(1'b0, offset, status, ok);
  expect_true(ok && status == ST_OK, $sformatf("step with the ring disabled, status %0d", status));

  repeat (5000) @(posedge core_clk);

  // Enable the ring again from offset 0 and send on both ports
  first_after = board.next_seq;
  capture_ring.tail = 0;
  host.set("CAPTURE.RING_TAIL", 0, ok);
  host.set("CAPTURE.RING_CTRL", ring_control | 32'h1, ok);
  host.set("CAPTURE.RING_CMD", 32'h1, ok);
  send_case("smoke.frames", 8'h01);
  send_case("all_ports.frames", 8'h02);
  wait_sent(2_000_000, ok);

  // The lost step record leaves a sequence gap that no drop field counts
  drain_rings(400_000);
  board.sequence_gaps -= 1;
  settle("three frames lost at the disabled ring in port 0's next record, the step record in TRIG_STEPS_LOST");
  expect_true(board.frames_lost == 3 && capture_ring.steps == 0, $sformatf(
              "%0d frames counted lost, %0d step records in the ring", board.frames_lost, capture_ring.steps));
  host.read_reg("TRIG_STEPS_LOST", steps_lost, ok);
  expect_true(ok && steps_lost == 1, $sformatf("TRIG_STEPS_LOST %0d", steps_lost));
  foreach (board.by_seq[seq]) begin
    logic [63:0] word0 = board.by_seq[seq].word0;
    if (seq < first_after) continue;
    if (first_seen < 0) first_seen = int'(seq);
    flagged += word0[15];
  end
  expect_true(first_seen >= 0 && flagged == 1 && board.by_seq[first_seen].word0[15], $sformatf(
              "step lost set in the first record after the enable only (%0d records flagged)", flagged));
endtask

// Seventeen steps under traffic with no schedule, so the epoch wraps
task automatic test_step_wrap();
  bit ok;
  ets_time_t offset = '0;
  int steps = 0;
  int refusals = 0;
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h00, 64, ok);
  if (!ok) return;
  for (int r = 0; r < 4; r++) send_case("all_ports.frames", 8'hFF);
  offset.ns = 30'd1_000;
  while (steps < 17 && refusals < 400) begin
    logic [3:0] status;
    time_step(1'b0, offset, status, ok);
    if (ok && status == ST_OK) begin
      steps++;
      $display("[%0t] step %0d accepted after %0d refusals", $time, steps, refusals);
    end else begin
      refusals++;
    end
    repeat (1000) @(posedge core_clk);
  end
  expect_true(steps == 17, $sformatf("%0d steps accepted, %0d refused as busy", steps, refusals));
  send_case("all_ports.frames", 8'hFF);
  wait_sent(4_000_000, ok);
  settle("every frame across 17 steps");
endtask

// Run the test called name if this group has it
task automatic run_tests_time(string name, inout bit found);
  found = 1'b1;
  case (name)
    "pps_in": test_pps_in();
    "pps_out": test_pps_out();
    "rate_adjust": test_rate_adjust();
    "step_forward": test_step_forward();
    "step_busy": test_step_busy();
    "step_record_wait": test_step_record_wait();
    "step_record_discard": test_step_record_discard();
    "step_wrap": test_step_wrap();
    default: found = 1'b0;
  endcase
endtask
