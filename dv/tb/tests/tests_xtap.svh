// Cross-tap matching tests

  // Cross-tap model calls; the frame bytes go in through model_frame of the stream tests
  import "DPI-C" function void ets_dpi_xtap_clear();
  import "DPI-C" function void ets_dpi_xtap_pair(
    input int index,
    input int enable,
    input int source,
    input int sink,
    input int unsigned min_ns,
    input int unsigned max_ns,
    input int unsigned timeout_ns
  );
  import "DPI-C" function void ets_dpi_xtap_check(
    input int port,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac,
    input int errors,
    input int claimed,
    output int unsigned kinds,
    output int matched,
    output int unsigned latency_ns,
    output int problem
  );
  import "DPI-C" function int ets_dpi_xtap_timeout(
    input int port,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac,
    input int pair
  );
  import "DPI-C" function int ets_dpi_xtap_finish();
  import "DPI-C" function int ets_dpi_xtap_count(input int which);
  import "DPI-C" function int ets_dpi_xtap_missing(
    input int index,
    output int source,
    output longint unsigned sec,
    output int unsigned ns,
    output int unsigned frac
  );

  // Ring, index and kept list occupancy of the model, in end descriptor order
  import "DPI-C" function void ets_dpi_xtap_track_clear();
  import "DPI-C" function void ets_dpi_xtap_track_pair(
    input int index,
    input int enable,
    input int source,
    input int sink,
    input int unsigned min_ns,
    input int unsigned max_ns,
    input int unsigned timeout_ns
  );
  import "DPI-C" function void ets_dpi_xtap_track_settle(
    input int port,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac
  );
  import "DPI-C" function int ets_dpi_xtap_track_frame(
    input int port,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac,
    input int errors
  );
  import "DPI-C" function int ets_dpi_xtap_track_pair_count(
    input int index,
    input int which
  );
  import "DPI-C" function longint unsigned ets_dpi_xtap_track_untracked(input int port);
  import "DPI-C" function int ets_dpi_xtap_track_bucket(input int way);

  localparam int XTAP_NO_COPY = -1;
  localparam int XTAP_IRQ = 12;
  localparam int unsigned XTAP_LATENCY_CLAIMED = 32'hFFFF_FFFF;

  // Cross-tap kinds, latencies and timeout records against the model
  class ets_xtap_predictor extends ets_predictor;
    int unsigned latency_by_seq[longint unsigned];
    int timeout_records;
    int claims;
    int unsigned shortest = 32'hFFFF_FFFF;
    int unsigned longest;

    virtual function string capture(ets_frame frame, ets_capture_hdr_t header, inout int unsigned kinds);
      int unsigned xtap_kinds;
      int matched;
      int unsigned latency;
      int problem;
      model_frame(frame);
      ets_dpi_xtap_check(header.word0.port, header.sec, header.ns, header.frac, header.word0.errors != 0,
                         header.kinds.xtap_latency, xtap_kinds, matched, latency, problem);
      kinds |= xtap_kinds;
      if (matched && latency < shortest) shortest = latency;
      if (matched && latency > longest) longest = latency;

      // A source record that took the verdict has a latency the model learns only later
      if (xtap_kinds[4] && !matched) begin
        latency_by_seq[header.word0.seq] = XTAP_LATENCY_CLAIMED;
        claims++;
      end else if (xtap_kinds[4]) begin
        latency_by_seq[header.word0.seq] = latency;
      end
      case (problem)
        1: return "matched within its timeout after a timeout record named its source frame";
        2: return "its source record carried a latency kind that this match does not give";
        default: return "";
      endcase
    endfunction

    virtual function string violation(ets_header_line_t line);
      longint unsigned seq = line.capture.word0.seq;
      if (!line.capture.kinds.xtap_latency || !latency_by_seq.exists(seq)) return "";
      if (latency_by_seq[seq] == XTAP_LATENCY_CLAIMED) return "";
      if (line.detail.xtap_latency != latency_by_seq[seq])
        return $sformatf("cross-tap latency %0d ns, model %0d", line.detail.xtap_latency, latency_by_seq[seq]);
      return "";
    endfunction

    virtual function string timeout(ets_header_line_t line, ets_capture_hdr_t source);
      int status;
      timeout_records++;
      if (line.capture.word0.units != 2 || line.capture.kinds != 8'h20 || line.detail.window_kind != WIN_NONE ||
          line.detail.xtap_latency != 0 || !line.capture.word0.violation)
        return $sformatf("fields: units %0d kinds %02h window %0d latency %0d violation %0b",
                         line.capture.word0.units, line.capture.kinds, line.detail.window_kind,
                         line.detail.xtap_latency, line.capture.word0.violation);
      if (line.capture.word0.port != source.word0.port || line.capture.word0.epoch != source.word0.epoch ||
          line.capture.sec != source.sec || line.capture.ns != source.ns || line.capture.frac != source.frac)
        return $sformatf("port %0d at %0d.%09d does not name its capture record (port %0d at %0d.%09d)",
                         line.capture.word0.port, line.capture.sec, line.capture.ns, source.word0.port,
                         source.sec, source.ns);
      status = ets_dpi_xtap_timeout(line.capture.word0.port, line.capture.sec, line.capture.ns, line.capture.frac,
                                    line.detail.entry);
      case (status)
        0: return "";
        -1: return $sformatf("false timeout in pair %0d: the model matched this frame within the timeout",
                             line.detail.entry);
        -2: return $sformatf("a second timeout record for this frame in pair %0d", line.detail.entry);
        default: return $sformatf("pair %0d has no source frame at this time", line.detail.entry);
      endcase
    endfunction

    virtual function string finish();
      int problems = ets_dpi_xtap_finish();
      string text = "";
      if (problems == 0) return "";
      for (int i = 0; i < 5; i++) begin
        int source;
        longint unsigned sec;
        int unsigned ns;
        int unsigned frac;
        if (ets_dpi_xtap_missing(i, source, sec, ns, frac) != 0) break;
        text = {text, $sformatf(" port %0d at %0d.%09d;", source, sec, ns)};
      end
      return $sformatf("%0d cross-tap timeouts or claimed verdicts the design did not give:%s", problems, text);
    endfunction

    function void report();
      $display(
          "cross-tap model: %0d matched, %0d late, %0d early, %0d expired, %0d timeout records, %0d claimed by a source record",
          ets_dpi_xtap_count(0), ets_dpi_xtap_count(1), ets_dpi_xtap_count(2), ets_dpi_xtap_count(3),
          timeout_records, claims);
      if (ets_dpi_xtap_count(0) > 0) $display("cross-tap latency of the matches: %0d to %0d ns", shortest, longest);
    endfunction
  endclass

  ets_xtap_predictor xtap_predictor;
  bit forwarding;
  int copies_in_flight;

  // Fail at once when the register map has no cross-tap pairs
  function automatic bit xtap_present();
    if (map.has("XTAP_CTRL[0]")) return 1;
    fail("the register map has no XTAP group, so the block has no cross-tap matcher");
    return 0;
  endfunction

  function automatic void xtap_model_start();
    ets_dpi_xtap_clear();
    xtap_predictor = new();
    board.predictors.push_back(xtap_predictor);
  endfunction

  // Set a pair in the block and in the model
  task automatic set_pair(int index, bit enable, int source, int sink, int unsigned min_ns, int unsigned max_ns,
                          int unsigned timeout_ns, output bit ok);
    ok = 1;
    host.set(host.port_reg(index, "XTAP_CTRL"), 32'(enable) | (32'(source) << 4) | (32'(sink) << 8), ok);
    host.set(host.port_reg(index, "XTAP_MIN"), min_ns, ok);
    host.set(host.port_reg(index, "XTAP_MAX"), max_ns, ok);
    host.set(host.port_reg(index, "XTAP_TIMEOUT"), timeout_ns, ok);
    host.set(host.port_reg(index, "XTAP_CMD"), 32'h1, ok);
    ets_dpi_xtap_pair(index, enable, source, sink, min_ns, max_ns, timeout_ns);
    $display("[%0t] pair %0d: port %0d to port %0d, latency [%0d, %0d] ns, timeout %0d ns%s", $time, index, source,
             sink, min_ns, max_ns, timeout_ns, enable ? "" : ", disabled");
  endtask

  // Read a traffic file into a queue
  function automatic void load_case(string name, ref ets_frame frames[$]);
    frames.delete();
    void'(read_frames({cases, "/", name}, frames));
  endfunction

  // Queue frames on their ports and in the scoreboard
  task automatic queue_frames(ets_frame frames[$]);
    foreach (frames[i]) begin
      board.add(frames[i]);
      pcs[frames[i].port].to_send.put(frames[i]);
    end
  endtask

  // Release one copy on its port at a master-time distance from its source frame's SFD
  task automatic release_copy(ets_frame source, ets_frame copy, int latency_ns);
    longint release_ps = source.sfd_edge_ps + pcs[source.port].zero_ps + longint'(latency_ns) * 1000;
    if (release_ps > $time) #(release_ps - $time);
    copy.idle_bytes = 12;
    board.add(copy);
    pcs[copy.port].to_send.put(copy);
  endtask

  // Forward each copy a given latency after its source frame's SFD, or
  // none for XTAP_NO_COPY. In order, a copy also waits for the one before it,
  // as in a device with one queue per port
  task automatic forward_copies(ets_frame sources[$], ets_frame copies[$], int latency_ns[$], bit in_order);
    forwarding = 1;
    foreach (sources[i]) begin
      automatic ets_frame source = sources[i];
      automatic ets_frame copy = copies[i];
      automatic int latency = latency_ns[i];
      while (!source.sfd_sent && !source.cut) @(posedge core_clk);
      if (latency == XTAP_NO_COPY || source.cut) continue;
      if (in_order) begin
        release_copy(source, copy, latency);
      end else begin
        copies_in_flight++;
        fork
          begin
            release_copy(source, copy, latency);
            copies_in_flight--;
          end
        join_none
      end
    end
    forwarding = 0;
  endtask

  task automatic wait_forwarded();
    while (forwarding || copies_in_flight > 0) @(posedge core_clk);
  endtask

  // Wait out a timeout on the sink's own time, which ticks keep moving
  task automatic wait_timeout(int unsigned timeout_ns);
    repeat (int'((longint'(timeout_ns) * 1000) / 1876) + 4000) @(posedge core_clk);
  endtask

  // Compare a pair's counters with the model
  task automatic check_pair_counters(int index, int timeouts);
    bit ok;
    logic [31:0] value;
    host.read_reg(host.port_reg(index, "XTAP_TIMEOUTS"), value, ok);
    expect_true(ok && value == timeouts, $sformatf("pair %0d: %0d timeout records counted, model %0d", index, value,
                                                   timeouts));
    host.read_reg(host.port_reg(index, "XTAP_UNTRACKED"), value, ok);
    expect_true(ok && value == 0, $sformatf("pair %0d: %0d frames untracked", index, value));
    host.read_reg(host.port_reg(index, "XTAP_STATUS"), value, ok);
    expect_true(ok && value[9:0] == 0 && value[20:16] == 0, $sformatf(
                "pair %0d: %0d pending and %0d kept at the end", index, value[9:0], value[20:16]));
  endtask

  // A device between ports 0 and 1 forwards every frame in order with a
  // latency that drifts inside the window
  task automatic test_xtap_forward();
    bit ok;
    ets_frame sources[$];
    ets_frame copies[$];
    int latency[$];
    int drift = 4000;
    if (!xtap_present()) return;
    bring_up(8'h03, 8'h00, 128, ok);
    if (!ok) return;
    xtap_model_start();
    set_pair(0, 1, 0, 1, 1000, 12_000, 30_000, ok);
    set_pair(3, 1, 5, 5, 0, 0, 100, ok);
    load_case("xtap_forward_source.frames", sources);
    load_case("xtap_forward_sink.frames", copies);
    foreach (sources[i]) begin
      drift += int'($urandom_range(400)) - 200;
      drift = drift < 2000 ? 2000 : (drift > 8000 ? 8000 : drift);
      latency.push_back(drift);
    end
    $display("[%0t] %0d frames at line rate on port 0, copies on port 1 after 2 to 8 us, half of them retagged",
             $time, sources.size());
    queue_frames(sources);
    fork
      forward_copies(sources, copies, latency, 1);
    join_none
    #1;
    wait_forwarded();
    wait_sent(2_000_000, ok);
    wait_timeout(30_000);
    settle("cross-tap forwarding at line rate with no false verdict");
    xtap_predictor.report();
    expect_true(ets_dpi_xtap_count(0) == sources.size() && ets_dpi_xtap_count(1) == 0 &&
                ets_dpi_xtap_count(2) == 0 && ets_dpi_xtap_count(3) == 0, $sformatf(
                "every source frame matched inside the window (%0d of %0d)", ets_dpi_xtap_count(0), sources.size()));
    check_pair_counters(0, 0);
  endtask

  // Check that every copy left on its release time, or that a copy the sink
  // port held back still lands on the side of the window it was meant for
  task automatic xtap_check_release(ets_frame sources[$], ets_frame copies[$], int latency_ns[$], int min_ns,
                                    int max_ns);
    int held = 0;
    int crossed = 0;
    foreach (sources[i]) begin
      longint actual_ns;
      bit meant_in_window = latency_ns[i] >= min_ns && latency_ns[i] <= max_ns;
      bit in_window;
      if (latency_ns[i] == XTAP_NO_COPY || !copies[i].sfd_sent) continue;
      actual_ns = (copies[i].sfd_edge_ps - sources[i].sfd_edge_ps) / 1000;
      in_window = actual_ns >= min_ns && actual_ns <= max_ns;
      if (actual_ns > latency_ns[i] + 50) held++;
      if (in_window != meant_in_window) begin
        crossed++;
        fail($sformatf("copy %0d released %0d ns after its source went out %0d ns after it", i, latency_ns[i],
                       actual_ns));
      end
    end
    $display("[%0t] %0d copies held back behind another copy on the sink port, %0d of them across the window",
             $time, held, crossed);
  endtask

  // Late, early and lost copies among frames forwarded from port 2 to port 3
  task automatic test_xtap_inject();
    bit ok;
    ets_frame sources[$];
    ets_frame copies[$];
    int latency[$];
    if (!xtap_present()) return;
    bring_up(8'h0C, 8'h00, 128, ok);
    if (!ok) return;
    xtap_model_start();
    set_pair(1, 1, 2, 3, 2000, 6000, 40_000, ok);
    load_case("xtap_inject_source.frames", sources);
    load_case("xtap_inject_sink.frames", copies);
    // Keep the regular copies 1 us apart at most, so that a copy held back
    // behind another on the sink port (a 1,000-byte frame takes 0.8 us) still
    // lands inside the window
    foreach (sources[i]) latency.push_back(3000 + int'($urandom_range(1000)));
    latency[5] = 9000;
    latency[11] = 800;
    latency[17] = XTAP_NO_COPY;
    latency[23] = 6300;
    latency[29] = XTAP_NO_COPY;
    latency[35] = 1500;

    // Frame 40 fails its FCS on the source tap, so neither copy takes part
    sources[40].error = ERR_BAD_CRC;
    $display("[%0t] %0d frames on port 2: copies 9,000 and 6,300 ns late, 800 and 1,500 ns early, two lost", $time,
             sources.size());
    queue_frames(sources);
    fork
      forward_copies(sources, copies, latency, 0);
    join_none
    #1;
    wait_forwarded();
    wait_sent(2_000_000, ok);
    xtap_check_release(sources, copies, latency, 2000, 6000);
    wait_timeout(40_000);
    settle("injected late, early and lost copies");
    xtap_predictor.report();
    expect_true(ets_dpi_xtap_count(1) == 2 && ets_dpi_xtap_count(2) == 2 && ets_dpi_xtap_count(3) == 2,
                $sformatf("model: %0d late, %0d early, %0d lost", ets_dpi_xtap_count(1), ets_dpi_xtap_count(2),
                          ets_dpi_xtap_count(3)));
    expect_true(xtap_predictor.timeout_records == 2, $sformatf(
                "%0d timeout records for the two lost copies", xtap_predictor.timeout_records));
    check_pair_counters(1, 2);
  endtask

  // SR-5: a 3,000-byte frame at 1 Gb/s on port 4 holds the merge for 24 us.
  // Port 0's 200 line-rate frames fill its record buffer after about 170, the
  // next few wait unclassified in its crossing and the rest are dropped at the
  // SFD. Every third frame from 160 on is copied to port 1 500 ns later (frame
  // 174 3,000 ns later), so the copies of the waiting frames are classified
  // first. The 5 us timeout has passed on the sink by the time they are
  task automatic test_xtap_sr5();
    bit ok;
    ets_frame jumbo[$];
    ets_frame sources[$];
    ets_frame copies[$];
    int latency[$];
    ets_frame tail[$];
    int kept_peak = 0;
    if (!xtap_present()) return;
    bring_up(8'h13, 8'h10, 128, ok);
    if (!ok) return;
    xtap_model_start();
    set_pair(0, 1, 0, 1, 100, 2000, 5000, ok);
    load_case("xtap_jumbo.frames", jumbo);
    load_case("xtap_burst_source.frames", sources);
    load_case("xtap_burst_sink.frames", copies);
    tail.push_back(sources[399]);
    while (sources.size() > 200) void'(sources.pop_back());
    foreach (sources[i]) latency.push_back(i >= 160 && i % 3 == 0 ? 500 : XTAP_NO_COPY);
    latency[174] = 3000;
    queue_frames(jumbo);
    while (!jumbo[0].sfd_sent) @(posedge core_clk);
    $display("[%0t] SR-5: port 4 is in a 3,000-byte frame at 1 Gb/s; 200 frames on port 0, 14 copies on port 1",
             $time);
    queue_frames(sources);
    fork
      forward_copies(sources, copies, latency, 0);
    join_none

    // Watch the kept list while the source port is held back
    while (!jumbo[0].done || !pcs[0].idle()) begin
      logic [31:0] value;
      host.read_reg(host.port_reg(0, "XTAP_STATUS"), value, ok);
      if (value[20:16] > kept_peak) kept_peak = value[20:16];
      repeat (100) @(posedge core_clk);
    end
    wait_forwarded();
    wait_sent(2_000_000, ok);

    // Once port 0's backlog has drained, send one more frame to carry the count
    // of the frames dropped at the SFD
    repeat (10_000) @(posedge core_clk);
    queue_frames(tail);
    wait_sent(100_000, ok);
    wait_timeout(5000);
    settle("SR-5: source port held back by the merge, sink copies classified first");
    xtap_predictor.report();
    $display("port 0: %0d frames counted lost at the SFD; kept list peak %0d", board.frames_lost, kept_peak);
    expect_true(kept_peak > 0, $sformatf("sink copies were kept while the source port was held back (peak %0d)",
                                         kept_peak));
    expect_true(ets_dpi_xtap_count(4) == 0, "no false timeout");
  endtask

  // DR-4: 1,500-byte copies whose latency is just under or just over a 5 us timeout
  task automatic test_xtap_long_frame();
    bit ok;
    ets_frame sources[$];
    ets_frame copies[$];
    int latency[$] = '{4900, 4900, 5100, 4900, 5100, 4900};
    if (!xtap_present()) return;
    bring_up(8'h03, 8'h00, 128, ok);
    if (!ok) return;
    xtap_model_start();
    set_pair(0, 1, 0, 1, 0, 5000, 5000, ok);
    load_case("xtap_long_source.frames", sources);
    load_case("xtap_long_sink.frames", copies);
    $display("[%0t] DR-4: six 1,500-byte frames, copies 4,900 or 5,100 ns after the source", $time);
    queue_frames(sources);
    fork
      forward_copies(sources, copies, latency, 0);
    join_none
    #1;
    wait_forwarded();
    wait_sent(400_000, ok);
    wait_timeout(5000);
    settle("DR-4: long sink frames just inside the timeout match, those past it time out");
    xtap_predictor.report();
    expect_true(ets_dpi_xtap_count(0) == 4 && ets_dpi_xtap_count(3) == 2 && xtap_predictor.timeout_records == 2,
                $sformatf("4 matched and 2 timed out: model %0d and %0d, %0d timeout records",
                          ets_dpi_xtap_count(0), ets_dpi_xtap_count(3), xtap_predictor.timeout_records));
    check_pair_counters(0, 2);
  endtask

  // Wait for a frame's last byte and measure its alarm against target 4
  task automatic measure_alarm(ets_frame frame, inout longint worst[NUM_PORTS], inout int late);
    int port = frame.port;
    longint rise_before = alarm_rise_ps[port];
    longint latency_ps;
    bit ok;
    while (!frame.done) @(posedge core_clk);
    repeat (ALARM_LIMIT_CYCLES + 8) @(posedge core_clk);
    latency_ps = alarm_latency_ps(port, rise_before, frame.last_sim_ps);
    if (alarm_late(latency_ps)) begin
      late++;
      fail($sformatf("port %0d: %s after the last byte in lane %0d", port, alarm_text(latency_ps), frame.last_lane));
    end
    if (latency_ps > worst[port]) worst[port] = latency_ps;
    host.write_reg("ALARM_CLEAR", 32'(1 << port), ok);
  endtask

  // Target 4 with four pairs active: sources violate their closed gates,
  // and every copy violates the 50 ns latency maximum on an unscheduled sink
  task automatic test_xtap_alarm(bit gigabit);
    bit ok;
    longint worst[NUM_PORTS];
    int late = 0;
    ets_frame frames[$];
    if (!xtap_present()) return;
    bring_up(8'hFF, gigabit ? 8'hFF : 8'h00, 64, ok);
    if (!ok) return;
    xtap_model_start();
    for (int p = 0; p < NUM_PORTS; p += 2) begin
      load_closed_schedule(p, ok, 0);
      set_pair(p / 2, 1, p, p + 1, 0, 50, 1_000_000, ok);
    end
    wait_switched(8'h55);
    load_case("last_lane.frames", frames);
    foreach (frames[i]) begin
      ets_frame copy;
      if (frames[i].port % 2 != 0) continue;
      board.add(frames[i]);
      pcs[frames[i].port].to_send.put(frames[i]);
      measure_alarm(frames[i], worst, late);
      copy = frames[i].copy();
      copy.port = frames[i].port + 1;
      board.add(copy);
      pcs[copy.port].to_send.put(copy);
      measure_alarm(copy, worst, late);
    end
    foreach (worst[p]) $display("port %0d: worst alarm latency %.1f core cycles", p, alarm_cycles(worst[p]));
    settle("gate verdicts on sources and cross-tap verdicts on sinks");
    xtap_predictor.report();
    expect_true(ets_dpi_xtap_count(1) == 32, $sformatf("every copy late by the model (%0d of 32)",
                                                       ets_dpi_xtap_count(1)));
    expect_true(late == 0, $sformatf(
                "target 4 at %s with pairs active: alarm within 64 cycles, last byte in every lane",
                gigabit ? "1 Gb/s" : "10 Gb/s"));
  endtask

  // Settle a port in the occupancy model at the master time now
  function automatic void xtap_track_settle_now(int port);
    longint unsigned ns = longint'($time - master_zero_ps) / 1000;
    ets_dpi_xtap_track_settle(port, ns / 1_000_000_000, int'(ns % 1_000_000_000), 0);
  endfunction

  // Hand a frame that has gone out whole to the occupancy and statistics models
  function automatic int xtap_track_frame(ets_frame frame);
    int lost;
    model_frame(frame);
    lost = ets_dpi_xtap_track_frame(frame.port, frame.arrival_sec, frame.arrival_ns, frame.arrival_frac,
                                    frame.error != ERR_NONE);
    stats_count(frame);
    if (lost > 0) ets_dpi_stats_xtap_untracked(frame.port, 1);
    return lost;
  endfunction

  // Compare a pair's occupancy and untracked count with the model
  task automatic xtap_track_compare(int index, string what);
    logic [31:0] status;
    logic [31:0] untracked;
    bit ok;
    int pending = ets_dpi_xtap_track_pair_count(index, 0);
    int kept = ets_dpi_xtap_track_pair_count(index, 1);
    int lost = ets_dpi_xtap_track_pair_count(index, 2);
    host.read_reg(host.port_reg(index, "XTAP_STATUS"), status, ok);
    host.read_reg(host.port_reg(index, "XTAP_UNTRACKED"), untracked, ok);
    expect_true(ok && status[9:0] == pending && status[20:16] == kept && untracked == lost, $sformatf(
                "%s: pair %0d holds %0d pending and %0d kept with %0d untracked, model %0d, %0d and %0d", what,
                index, status[9:0], status[20:16], untracked, pending, kept, lost));
  endtask

  // Fill pair 0's index with ten frames of one key and its kept list with 20
  // sink frames while a 1,500-byte source frame at 1 Gb/s holds the source
  // port's settled time. The untracked frames are counted per pair and per port
  task automatic test_xtap_untracked();
    bit ok;
    ets_frame patterns[$];
    ets_frame same[$];
    ets_frame sinks[$];
    ets_frame long_frame;
    logic [31:0] value;
    int lost = 0;
    int wrong = 0;
    int compared = 0;
    if (!xtap_present()) return;
    if (!map.has("STATS_CMD")) begin
      fail("the register map has no STATS group");
      return;
    end
    bring_up(8'h03, 8'h01, 128, ok);
    if (!ok) return;
    host.read_reg("STATS_INFO", value, ok);
    ets_dpi_stats_reset(ok && value[15:0] != 0 ? value[15:0] : 4096);
    ets_dpi_xtap_track_clear();
    set_pair(0, 1, 0, 1, 0, 100_000, 2_000_000_000, ok);
    ets_dpi_xtap_track_pair(0, 1, 0, 1, 0, 100_000, 2_000_000_000);
    host.set("IRQ_STATUS", 32'(1 << XTAP_IRQ), ok);
    load_case("xtap_burst_source.frames", patterns);

    // Ten source frames of one key: a key has at most 4 slots in each way
    model_frame(patterns[0]);
    $display("[%0t] ten frames of one key on port 0 at 1 Gb/s, buckets %0d and %0d", $time,
             ets_dpi_xtap_track_bucket(0), ets_dpi_xtap_track_bucket(1));
    for (int i = 0; i < 10; i++) begin
      ets_frame frame = patterns[0].copy();
      same.push_back(frame);
    end
    queue_frames(same);
    foreach (same[i]) begin
      while (!same[i].done) @(posedge core_clk);
      xtap_track_settle_now(1);
      lost += xtap_track_frame(same[i]);
    end
    repeat (200) @(posedge core_clk);
    xtap_track_compare(0, "index full");

    // Hold port 0's settled time with a long frame, then send 20 distinct sink frames
    begin
      ets_frame frames[$];
      load_case("xtap_long_source.frames", frames);
      long_frame = frames[0];
      long_frame.port = 0;
    end
    board.add(long_frame);
    pcs[0].to_send.put(long_frame);
    while (!long_frame.sfd_sent) @(posedge core_clk);
    repeat (100) @(posedge core_clk);
    ets_dpi_xtap_track_settle(0, long_frame.arrival_sec, long_frame.arrival_ns, long_frame.arrival_frac);
    $display("[%0t] port 0 in a 1,500-byte frame at 1 Gb/s; 20 distinct frames on port 1", $time);
    for (int i = 1; i <= 20; i++) begin
      ets_frame frame = patterns[i].copy();
      frame.port = 1;
      sinks.push_back(frame);
    end
    queue_frames(sinks);
    foreach (sinks[i]) begin
      while (!sinks[i].done) @(posedge core_clk);
      lost += xtap_track_frame(sinks[i]);
    end
    repeat (200) @(posedge core_clk);
    expect_true(!long_frame.done, "the sink frames were handled while the long source frame was on the wire");
    xtap_track_compare(0, "kept list full");

    // The long frame ends, and the kept frames leave once port 0 has passed them
    while (!long_frame.done) @(posedge core_clk);
    lost += xtap_track_frame(long_frame);
    repeat (500) @(posedge core_clk);
    xtap_track_settle_now(0);
    xtap_track_settle_now(1);
    xtap_track_compare(0, "after the long frame");
    expect_true(ets_dpi_xtap_track_untracked(0) > 0 && ets_dpi_xtap_track_untracked(1) > 0, $sformatf(
                "model: %0d untracked on the source port (full index), %0d on the sink port (full kept list)",
                ets_dpi_xtap_track_untracked(0), ets_dpi_xtap_track_untracked(1)));
    host.read_reg("IRQ_RAW", value, ok);
    expect_true(ok && value[XTAP_IRQ], $sformatf("XTAP interrupt raised by the untracked frames (raw %04h)", value));

    // Every port counter against the model, counter 21 included
    stats_snapshot("after untracked frames", ok);
    if (!ok) return;
    for (int p = 0; p < 2; p++)
    for (int c = 0; c < STATS_PORT_COUNTERS; c++)
    stats_compare(STATS_PORT, p, c, $sformatf("port %0d %s", p, stats_port_names[c]), wrong, compared);
    expect_true(wrong == 0, $sformatf("%0d port counters as the model, XTAP_UNTRACKED %0d and %0d", compared,
                                      ets_dpi_stats_read(STATS_PORT, 0, STATS_XTAP_UNTRACKED),
                                      ets_dpi_stats_read(STATS_PORT, 1, STATS_XTAP_UNTRACKED)));

    // Empty the pair before the ring is read, so no entry falls due
    set_pair(0, 0, 0, 1, 0, 100_000, 2_000_000_000, ok);
    settle("untracked frames are still captured");
  endtask

  // Run the test called name if this group has it
  task automatic run_tests_xtap(string name, inout bit found);
    case (name)
      "xtap_forward": begin
        found = 1'b1;
        test_xtap_forward();
      end
      "xtap_inject": begin
        found = 1'b1;
        test_xtap_inject();
      end
      "xtap_sr5": begin
        found = 1'b1;
        test_xtap_sr5();
      end
      "xtap_long_frame": begin
        found = 1'b1;
        test_xtap_long_frame();
      end
      "xtap_alarm_10g": begin
        found = 1'b1;
        test_xtap_alarm(1'b0);
      end
      "xtap_untracked": begin
        found = 1'b1;
        test_xtap_untracked();
      end
      "xtap_alarm_1g": begin
        found = 1'b1;
        test_xtap_alarm(1'b1);
      end
      default: ;
    endcase
  endtask
