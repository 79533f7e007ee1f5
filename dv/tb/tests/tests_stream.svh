// Stream table tests

  // Stream model calls
  import "DPI-C" function void ets_dpi_stream_frame_clear();
  import "DPI-C" function void ets_dpi_frame_byte(input int value);
  import "DPI-C" function void ets_dpi_stream_clear();
  import "DPI-C" function void ets_dpi_stream_port(
    input int port,
    input int ip_mode,
    input int default_pcp,
    input int unsigned byte_time
  );
  import "DPI-C" function int ets_dpi_stream_key(input int port);
  import "DPI-C" function int unsigned ets_dpi_stream_key_word(input int index);
  import "DPI-C" function int ets_dpi_stream_insert(
    input int id,
    input int unsigned offset_ns,
    input int unsigned length_ns,
    input int shift,
    input longint unsigned from_sec,
    input int unsigned from_ns,
    input longint unsigned to_sec,
    input int unsigned to_ns
  );
  import "DPI-C" function int ets_dpi_stream_delete(
    input longint unsigned from_sec,
    input int unsigned from_ns,
    input longint unsigned to_sec,
    input int unsigned to_ns
  );
  import "DPI-C" function int ets_dpi_stream_count();
  import "DPI-C" function int ets_dpi_stream_solve(
    input int bucket0,
    input int bucket1,
    input int seed
  );
  import "DPI-C" function int ets_dpi_frame_byte_at(input int index);
  import "DPI-C" function int ets_dpi_stream_bucket(input int way);
  import "DPI-C" function int ets_dpi_stream_moves();
  import "DPI-C" function void ets_dpi_stream_l2_key(
    input int port,
    input longint unsigned mac,
    input int vid,
    input int pcp
  );
  import "DPI-C" function int ets_dpi_stream_check(
    input int port,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac,
    input int length,
    input int tclass,
    output int hit,
    output int unsigned id,
    output int unsigned kinds,
    output int either,
    output int other_hit,
    output int unsigned other_id,
    output int unsigned other_kinds,
    output int serial
  );

  localparam int STREAM_INSERT = 1;
  localparam int STREAM_DELETE = 2;
  localparam int STREAM_READ_KEY = 3;
  localparam int STREAM_READ_ID = 4;

  // Hand a frame's bytes to the models
  function automatic void model_frame(ets_frame frame);
    ets_dpi_stream_frame_clear();
    foreach (frame.bytes[i]) ets_dpi_frame_byte(frame.bytes[i]);
  endfunction

  // Stream hit, id and window kinds of every capture record
  class ets_stream_predictor extends ets_predictor;
    int hits[NUM_PORTS];
    int hits_by_id[int];
    int early;
    int late;
    int in_doubt;
    bit took_new[longint];

    // Remainders of one port's hit frames, for the edge counts
    int edge_port = -1;
    longint unsigned remainders[$];

    virtual function string capture(ets_frame frame, ets_capture_hdr_t header, inout int unsigned kinds);
      int port = header.word0.port;
      int hit;
      int unsigned id;
      int unsigned stream_kinds;
      int either;
      int other_hit;
      int unsigned other_id;
      int unsigned other_kinds;
      int serial;
      model_frame(frame);
      if (ets_dpi_stream_check(
              port,
              header.sec,
              header.ns,
              header.frac,
              header.length,
              header.tclass,
              hit,
              id,
              stream_kinds,
              either,
              other_hit,
              other_id,
              other_kinds,
              serial
          ) != 0)
        return "the stream model has no verdict";

      // Take the old table where the record shows it, but never after the new one on this port
      if (either) begin
        longint slot = (longint'(port) << 32) | longint'(serial);
        bit shows_old = header.stream_hit == other_hit[0] && (other_hit == 0 || header.stream_id == other_id[11:0]);
        in_doubt++;
        if (shows_old) begin
          if (took_new.exists(slot))
            return $sformatf("stream hit %0b id %0d: the table before a change, after a frame saw it changed",
                             header.stream_hit, header.stream_id);
          hit = other_hit;
          id = other_id;
          stream_kinds = other_kinds;
        end else begin
          took_new[slot] = 1;
        end
      end

      kinds |= stream_kinds;
      hits[port] += hit;
      if (hit != 0) hits_by_id[id] = hits_by_id.exists(id) ? hits_by_id[id] + 1 : 1;
      early += (stream_kinds & 4) != 0;
      late += (stream_kinds & 8) != 0;
      if (hit != 0 && port == edge_port) begin
        int unsigned base_kinds;
        int unscheduled;
        longint unsigned quotient;
        longint unsigned remainder;
        int entry;
        int window_kind;
        int unsigned window_open;
        int unsigned window_close;
        void'(ets_dpi_check(
            port,
            header.sec,
            header.ns,
            header.frac,
            header.length,
            header.tclass,
            base_kinds,
            unscheduled,
            quotient,
            remainder,
            entry,
            window_kind,
            window_open,
            window_close
        ));
        if (!unscheduled) remainders.push_back(remainder);
      end
      if (header.stream_hit != hit[0] || header.stream_id != id[11:0])
        return $sformatf("stream hit %0b id %0d, model %0b %0d", header.stream_hit, header.stream_id, hit[0], id);
      return "";
    endfunction

    function void report();
      string per_port = "";
      foreach (hits[p]) per_port = {per_port, $sformatf(" %0d", hits[p])};
      $display("stream predictor: hits per port%s; %0d early, %0d late, %0d lookups around a table change",
               per_port, early, late, in_doubt);
    endfunction
  endclass

  ets_stream_predictor stream_predictor;

  // Fail at once when the register map has no stream table
  function automatic bit stream_table_present();
    if (map.has("STREAM_CMD")) return 1;
    fail("the register map has no STREAM group, so the block has no stream table");
    return 0;
  endfunction

  // Add the stream predictor to the scoreboard and empty the model's table
  function automatic void stream_model_start();
    ets_dpi_stream_clear();
    stream_predictor = new();
    board.predictors.push_back(stream_predictor);
  endfunction

  // Set a port's key mode in the block and in the model. The receive side
  // takes the fields it is sent only at activation, so an up port is taken
  // down and enabled again with the new mode
  task automatic set_key_mode(int port, bit ip_mode, output bit ok);
    logic [31:0] value;
    bit step_ok;
    int polls = 0;
    ok = 1;
    ets_dpi_stream_port(port, ip_mode, 0, pcs[port].byte_time);
    if (!ip_mode) return;
    host.set(host.port_reg(port, "PORT_CTRL"), 32'h0, ok);
    host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
    do begin
      repeat (100) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "PORT_STATUS"), value, step_ok);
      polls++;
    end while (step_ok && value[1:0] != PORT_DOWN && polls < 200);
    host.set(host.port_reg(port, "PORT_CTRL"), 32'h3, ok);
    host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
    wait_locked(port, 200_000, step_ok);
    ok &= step_ok;
    expect_true(ok, $sformatf("port %0d up again, keyed by five-tuple", port));
  endtask

  // Let every class through the whole cycle, so only stream and cross-tap kinds remain
  task automatic load_open_schedule(int port, int unsigned cycle_ns, output bit ok, input bit wait_switch = 1);
    logic [7:0] gates[$] = '{8'hFF};
    int unsigned intervals[$];
    ets_time_t zero = '0;
    intervals.push_back(cycle_ns);
    load_schedule(port, gates, intervals, cycle_ns, 1_000_000_000, zero, zero, ok, wait_switch);
  endtask

  // Wait for the stream command in progress to finish
  task automatic stream_wait(output logic [31:0] value, output bit ok);
    int polls = 0;
    do begin
      host.read_reg("STREAM_STATUS", value, ok);
      polls++;
    end while (ok && value[4] && polls < 200);
    if (ok && value[4]) fail("stream command still busy after 200 polls");
    ok &= !value[4];
  endtask

  // Load a frame's key as the given port's parser builds it, and the entry words
  task automatic stream_operands(int port, ets_frame frame, int id, int unsigned offset_ns, int unsigned length_ns,
                                 int shift, output int kind, output bit ok);
    ok = 1;
    model_frame(frame);
    kind = ets_dpi_stream_key(port);
    for (int i = 0; i < 10; i++) host.set($sformatf("STREAM_KEY_%0d", i), ets_dpi_stream_key_word(i), ok);
    host.set("STREAM_KEY_CTRL", 32'(kind) | (32'(port) << 4), ok);
    host.set("STREAM_ID", 32'(id), ok);
    host.set("STREAM_OFFSET", offset_ns, ok);
    host.set("STREAM_LENGTH", length_ns, ok);
    host.set("STREAM_BIN_SHIFT", 32'(shift), ok);
  endtask

  // Insert or delete a frame's stream and check the status against the model.
  // The master times around the command tell the model which frames may see it
  task automatic stream_change(int op, int port, ets_frame frame, int id, int unsigned offset_ns,
                               int unsigned length_ns, output bit ok);
    int kind;
    int expected;
    ets_key_t issued;
    ets_key_t finished;
    logic [31:0] value;
    bit step_ok;
    stream_operands(port, frame, id, offset_ns, length_ns, 3, kind, ok);
    read_master_time(issued, step_ok);
    ok &= step_ok;
    host.set("STREAM_CMD", 32'(op), ok);
    stream_wait(value, step_ok);
    ok &= step_ok;
    read_master_time(finished, step_ok);
    ok &= step_ok;
    if (op == STREAM_INSERT)
      expected = ets_dpi_stream_insert(id, offset_ns, length_ns, 3, issued.ts.sec, issued.ts.ns, finished.ts.sec,
                                       finished.ts.ns);
    else
      expected = ets_dpi_stream_delete(issued.ts.sec, issued.ts.ns, finished.ts.sec, finished.ts.ns);
    expect_true(ok && value[3:0] == expected[3:0], $sformatf(
                "stream %s, port %0d kind %0d id %0d window [%0d, +%0d): status %0d, model %0d",
                op == STREAM_INSERT ? "insert" : "delete",
                port,
                kind,
                id,
                offset_ns,
                length_ns,
                value[3:0],
                expected
                ));
  endtask

  // Read a stream back by key or by id and compare every word
  task automatic stream_read_back(int op, int port, ets_frame frame, int id, int unsigned offset_ns,
                                  int unsigned length_ns, int expected_status);
    int kind;
    bit ok;
    logic [31:0] value;
    logic [31:0] word;
    bit same = 1;
    stream_operands(port, frame, id, offset_ns, length_ns, 3, kind, ok);
    host.set("STREAM_CMD", 32'(op), ok);
    stream_wait(value, ok);
    if (ok && value[3:0] == ST_OK) begin
      for (int i = 0; i < 10; i++) begin
        host.read_reg($sformatf("STREAM_RD_KEY_%0d", i), word, ok);
        same &= word == ets_dpi_stream_key_word(i);
      end
      host.read_reg("STREAM_RD_KEY_CTRL", word, ok);
      same &= word[1:0] == kind[1:0] && word[6:4] == port[2:0];
      host.read_reg("STREAM_RD_ID", word, ok);
      same &= word[11:0] == id[11:0];
      host.read_reg("STREAM_RD_OFFSET", word, ok);
      same &= word == offset_ns;
      host.read_reg("STREAM_RD_LENGTH", word, ok);
      same &= word == length_ns;
      host.read_reg("STREAM_RD_BIN_SHIFT", word, ok);
      same &= word[4:0] == 5'd3;
    end
    expect_true(ok && value[3:0] == expected_status[3:0] && same, $sformatf(
                "stream read by %s, port %0d id %0d: status %0d (expected %0d), read-back %s",
                op == STREAM_READ_KEY ? "key" : "id",
                port,
                id,
                value[3:0],
                expected_status,
                same ? "matches" : "differs"
                ));
  endtask

  // First frame of a traffic file on a port
  function automatic ets_frame case_frame(string name, int port, int index);
    ets_frame frames[$];
    ets_frame picked[$];
    void'(read_frames({cases, "/", name}, frames));
    picked = frames.find(f) with (f.port == port);
    if (picked.size() <= index) begin
      fail($sformatf("%s has no frame %0d on port %0d", name, index, port));
      return null;
    end
    return picked[index];
  endfunction

  // Count hit frames within one byte time (205/256 ns) of each window edge
  function automatic void stream_edge_report(int unsigned cycle_ns, int unsigned offset_ns, int unsigned length_ns);
    longint unsigned cycle = longint'(cycle_ns) * 256;
    longint unsigned start = (longint'(offset_ns) * 256) % cycle;
    longint unsigned length = longint'(length_ns) * 256;
    int counts[4];
    foreach (stream_predictor.remainders[i]) begin
      longint unsigned into = (stream_predictor.remainders[i] + cycle - start) % cycle;
      if (into >= cycle - 205) counts[0]++;
      if (into < 205) counts[1]++;
      if (into < length && into + 205 >= length) counts[2]++;
      if (into >= length && into < length + 205) counts[3]++;
    end
    $display(
        "stream window edges: %0d early by up to a byte time, %0d in at the start, %0d in at the end, %0d late by up to a byte time",
        counts[0], counts[1], counts[2], counts[3]);
    expect_true(counts[0] > 0 && counts[1] > 0 && counts[2] > 0 && counts[3] > 0,
                "frames within one byte time on both sides of both window edges");
  endfunction

  // Sweep one key's first bits over a 100 ns cycle past the window edges
  task automatic stream_sweep(int port, int unsigned offset_ns, int unsigned length_ns, string what);
    bit ok;
    ets_frame key_frame;
    if (!stream_table_present()) return;
    bring_up(8'(1 << port), 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    set_key_mode(port, 0, ok);
    load_open_schedule(port, 100, ok);
    key_frame = case_frame("stream_sweep.frames", port, 0);
    if (key_frame == null) return;
    stream_change(STREAM_INSERT, port, key_frame, 100 + port, offset_ns, length_ns, ok);
    stream_predictor.edge_port = port;
    $display("[%0t] %s: 240 frames of one stream on port %0d, window [%0d, +%0d) in a 100 ns cycle", $time, what,
             port, offset_ns, length_ns);
    send_case("stream_sweep.frames", 8'(1 << port));
    wait_sent(400_000, ok);
    settle(what);
    stream_predictor.report();
    expect_true(stream_predictor.hits[port] == 240 && stream_predictor.early > 0 && stream_predictor.late > 0,
                $sformatf("%s: %0d hits, %0d early, %0d late", what, stream_predictor.hits[port],
                          stream_predictor.early, stream_predictor.late));
    stream_edge_report(100, offset_ns, length_ns);
  endtask

  task automatic test_stream_window();
    stream_sweep(0, 30, 25, "stream window edges, early, in window and late");
  endtask

  // A window from 85 ns into the next cycle, given as offset 285 in a 100 ns cycle
  task automatic test_stream_wrap();
    stream_sweep(1, 285, 30, "stream window wrapping the cycle");
  endtask

  // One key on two taps with windows of their own, an unscheduled port and an IP-mode port
  task automatic test_stream_two_taps();
    bit ok;
    int ip_flows[$] = '{0, 1, 3, 4, 5, 7};
    if (!stream_table_present()) return;
    bring_up(8'h3C, 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    for (int p = 2; p <= 4; p++) set_key_mode(p, 0, ok);
    set_key_mode(5, 1, ok);
    load_open_schedule(2, 1000, ok);
    load_open_schedule(3, 1000, ok);
    load_open_schedule(5, 1000, ok);

    // Give the shared key a window of its own on each tap
    stream_change(STREAM_INSERT, 2, case_frame("stream_taps.frames", 2, 0), 20, 0, 500, ok);
    stream_change(STREAM_INSERT, 3, case_frame("stream_taps.frames", 3, 0), 21, 500, 500, ok);
    stream_change(STREAM_INSERT, 4, case_frame("stream_taps.frames", 4, 0), 22, 0, 10, ok);

    // Insert port 5's six IP flows; its PTP frames have no IP key and never hit
    foreach (ip_flows[i])
    stream_change(STREAM_INSERT, 5, case_frame("stream_taps.frames", 5, ip_flows[i]), 50 + i, 100, 200, ok);

    $display("[%0t] DR-1: one key on ports 2 and 3 with their own windows, port 4 unscheduled, port 5 by five-tuple",
             $time);
    send_case("stream_taps.frames", 8'h3C);
    wait_sent(1_000_000, ok);
    settle("DR-1: stream key per receive port, every header against the model");
    stream_predictor.report();
    expect_true(stream_predictor.hits[2] == 160 && stream_predictor.hits[3] == 160,
                "every frame of the shared key hits on both taps");
    expect_true(stream_predictor.hits[4] == 40, "unscheduled port: every frame hits");
    expect_true(stream_predictor.hits[5] == 90, "IP-mode port: the three inserted flows hit, nothing else");
  endtask

  // Insert and delete streams while all eight ports carry line-rate traffic
  task automatic test_stream_churn();
    bit ok;
    int repeats = 36;
    if (!stream_table_present()) return;
    bring_up(8'hFF, 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    for (int p = 0; p < NUM_PORTS; p++) begin
      set_key_mode(p, p >= 4, ok);
      load_open_schedule(p, 1000 + 7 * p, ok, 0);
    end
    wait_switched(8'hFF);

    // Insert four of each port's sixteen templates
    for (int p = 0; p < NUM_PORTS; p++)
    for (int t = 0; t < 4; t++)
    stream_change(STREAM_INSERT, p, case_frame("line_rate_64.frames", p, t), 16 * p + t, 97 * t, 300 + 50 * t, ok);

    $display("[%0t] %0d rounds of 64-byte frames at line rate on every port, streams changing under it", $time,
             repeats);
    for (int r = 0; r < repeats; r++) send_case("line_rate_64.frames", 8'hFF);
    repeat (8000) @(posedge core_clk);
    stream_change(STREAM_INSERT, 0, case_frame("line_rate_64.frames", 0, 5), 1000, 10, 400, ok);
    stream_change(STREAM_DELETE, 7, case_frame("line_rate_64.frames", 7, 0), 0, 0, 0, ok);
    repeat (4000) @(posedge core_clk);
    stream_change(STREAM_DELETE, 3, case_frame("line_rate_64.frames", 3, 2), 0, 0, 0, ok);
    stream_change(STREAM_INSERT, 4, case_frame("line_rate_64.frames", 4, 9), 1001, 900, 200, ok);
    stream_change(STREAM_INSERT, 3, case_frame("line_rate_64.frames", 3, 6), 1002, 0, 1003, ok);
    wait_sent(400_000, ok);
    settle("streams inserted and deleted under line-rate traffic on all eight ports");
    stream_predictor.report();
    begin
      logic [31:0] count;
      host.read_reg("STREAM_COUNT", count, ok);
      expect_true(ok && count == ets_dpi_stream_count(), $sformatf(
                  "stream count %0d, model %0d", count, ets_dpi_stream_count()));
    end
  endtask

  // Command outcomes and read-back through the registers
  task automatic test_stream_commands();
    bit ok;
    ets_frame first;
    ets_frame second;
    logic [31:0] count;
    if (!stream_table_present()) return;
    bring_up(8'h03, 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    set_key_mode(0, 0, ok);
    set_key_mode(1, 1, ok);
    first = case_frame("all_ports.frames", 0, 0);
    second = case_frame("all_ports.frames", 1, 0);
    $display("[%0t] stream commands: insert, duplicates, delete, read by key and by id", $time);
    stream_change(STREAM_INSERT, 0, first, 7, 1234, 56, ok);
    stream_change(STREAM_INSERT, 0, first, 8, 0, 10, ok);
    stream_change(STREAM_INSERT, 1, second, 7, 0, 10, ok);
    stream_change(STREAM_INSERT, 1, second, 4095, 999_999, 1, ok);
    stream_change(STREAM_INSERT, 1, first, 9, 5, 5, ok);
    stream_change(STREAM_DELETE, 2, first, 0, 0, 0, ok);
    stream_read_back(STREAM_READ_KEY, 0, first, 7, 1234, 56, ST_OK);
    stream_read_back(STREAM_READ_ID, 1, second, 4095, 999_999, 1, ST_OK);
    stream_read_back(STREAM_READ_ID, 1, second, 77, 0, 0, ST_NOT_FOUND);
    host.read_reg("STREAM_COUNT", count, ok);
    expect_true(ok && count == ets_dpi_stream_count(), $sformatf(
                "stream count %0d, model %0d", count, ets_dpi_stream_count()));
    stream_change(STREAM_DELETE, 0, first, 0, 0, 0, ok);
    stream_change(STREAM_DELETE, 0, first, 0, 0, 0, ok);
    stream_read_back(STREAM_READ_KEY, 0, first, 7, 1234, 56, ST_NOT_FOUND);
    stream_change(STREAM_INSERT, 2, first, 7, 1, 2, ok);
    host.read_reg("STREAM_COUNT", count, ok);
    expect_true(ok && count == ets_dpi_stream_count(), $sformatf(
                "stream count %0d after deletes, model %0d", count, ets_dpi_stream_count()));
  endtask

  // A copy of an untagged frame whose destination MAC puts its L2 key in two given buckets
  function automatic ets_frame bucket_frame(ets_frame template, int port, int bucket0, int bucket1, int seed);
    ets_frame frame = template.copy();
    model_frame(template);
    void'(ets_dpi_stream_key(port));
    if (ets_dpi_stream_solve(bucket0, bucket1, seed) != 0) begin
      fail($sformatf("no key of port %0d found for buckets %0d and %0d", port, bucket0, bucket1));
      return frame;
    end
    foreach (frame.bytes[i]) frame.bytes[i] = 8'(ets_dpi_frame_byte_at(i));
    frame.port = port;
    frame.idle_bytes = 12;
    return frame;
  endfunction

  // Full buckets: TABLE_FULL, then a move under traffic that must stay hitless
  task automatic test_stream_full();
    bit ok;
    ets_frame template;
    ets_frame same[$];
    ets_frame first[$];
    ets_frame second[$];
    ets_frame mover;
    ets_frame traffic[$];
    logic [31:0] count;
    if (!stream_table_present()) return;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    set_key_mode(0, 0, ok);
    load_open_schedule(0, 1000, ok);
    template = case_frame("stream_sweep.frames", 0, 0);
    if (template == null) return;

    // Fill both candidate buckets of one key and refuse a ninth
    $display("[%0t] nine keys whose buckets are 100 in way 0 and 200 in way 1", $time);
    for (int i = 0; i < 9; i++) same.push_back(bucket_frame(template, 0, 100, 200, i + 1));
    for (int i = 0; i < 8; i++) stream_change(STREAM_INSERT, 0, same[i], 200 + i, 0, 1000, ok);
    stream_change(STREAM_INSERT, 0, same[8], 208, 0, 1000, ok);
    stream_read_back(STREAM_READ_KEY, 0, same[8], 208, 0, 1000, ST_NOT_FOUND);
    host.read_reg("STREAM_COUNT", count, ok);
    expect_true(ok && count == 8 && ets_dpi_stream_count() == 8, $sformatf(
                "stream count %0d after TABLE_FULL, model %0d", count, ets_dpi_stream_count()));

    // Put four keys in way 0's bucket 300 and four behind them in way 1's bucket 500
    for (int i = 0; i < 4; i++) begin
      first.push_back(bucket_frame(template, 0, 300, 400, 20 + i));
      second.push_back(bucket_frame(template, 0, 300, 500, 30 + i));
      stream_change(STREAM_INSERT, 0, first[i], 300 + i, 0, 1000, ok);
    end
    foreach (second[i]) stream_change(STREAM_INSERT, 0, second[i], 310 + i, 0, 1000, ok);
    mover = bucket_frame(template, 0, 300, 500, 40);

    // Send the stream in slot 0 back to back while an insert moves it to way 1's bucket 400
    for (int r = 0; r < 300; r++) traffic.push_back(r % 2 == 0 ? first[0].copy() : second[0].copy());
    foreach (traffic[i]) traffic[i].port = 0;
    $display("[%0t] 300 frames of two streams at line rate while an insert moves one of them", $time);
    foreach (traffic[i]) begin
      board.add(traffic[i]);
      pcs[0].to_send.put(traffic[i]);
    end
    repeat (1500) @(posedge core_clk);
    stream_change(STREAM_INSERT, 0, mover, 320, 0, 1000, ok);
    expect_true(ets_dpi_stream_moves() == 1, $sformatf("the model moved %0d streams for that insert",
                                                       ets_dpi_stream_moves()));
    stream_read_back(STREAM_READ_KEY, 0, first[0], 300, 0, 1000, ST_OK);
    stream_read_back(STREAM_READ_KEY, 0, mover, 320, 0, 1000, ST_OK);

    // Delete the other stream while its frames arrive every 140 ns, so some meet the command
    stream_change(STREAM_DELETE, 0, second[0], 0, 0, 0, ok);

    // A delete frees a slot for the refused key
    stream_change(STREAM_DELETE, 0, same[3], 0, 0, 0, ok);
    stream_change(STREAM_INSERT, 0, same[8], 208, 0, 1000, ok);
    wait_sent(400_000, ok);
    settle("stream moved between ways under traffic");
    stream_predictor.report();
    expect_true(stream_predictor.hits_by_id.exists(300) && stream_predictor.hits_by_id[300] == 150, $sformatf(
                "every frame of the moved stream hits (%0d of 150)",
                stream_predictor.hits_by_id.exists(300) ? stream_predictor.hits_by_id[300] : 0));
    expect_true(stream_predictor.in_doubt > 0, $sformatf(
                "%0d frames of the deleted stream met its delete", stream_predictor.in_doubt));
    host.read_reg("STREAM_COUNT", count, ok);
    expect_true(ok && count == ets_dpi_stream_count(), $sformatf(
                "stream count %0d, model %0d", count, ets_dpi_stream_count()));
  endtask

  // DR-13: 4,096 random L2 keys over the eight ports, each status from the model's placement
  task automatic test_stream_fill();
    bit ok;
    int refused = 0;
    int differ = 0;
    logic [31:0] value;
    logic [31:0] count;
    if (!stream_table_present()) return;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    stream_model_start();
    for (int i = 2; i < 10; i++) host.set($sformatf("STREAM_KEY_%0d", i), 0, ok);
    host.set("STREAM_OFFSET", 0, ok);
    host.set("STREAM_LENGTH", 100, ok);
    host.set("STREAM_BIN_SHIFT", 0, ok);
    $display("[%0t] DR-13: 4,096 inserts of random L2 keys", $time);
    for (int i = 0; i < 4096; i++) begin
      longint unsigned mac = {$urandom(), $urandom()};
      int expected;
      ets_dpi_stream_l2_key(i % 8, mac[47:0], $urandom_range(4095), $urandom_range(7));
      host.set("STREAM_KEY_0", ets_dpi_stream_key_word(0), ok);
      host.set("STREAM_KEY_1", ets_dpi_stream_key_word(1), ok);
      host.set("STREAM_KEY_CTRL", 32'h1 | (32'(i % 8) << 4), ok);
      host.set("STREAM_ID", 32'(i), ok);
      host.set("STREAM_CMD", STREAM_INSERT, ok);
      stream_wait(value, ok);
      expected = ets_dpi_stream_insert(i, 0, 100, 0, 0, 0, 0, 0);
      refused += expected != 0;
      if (!ok || value[3:0] != expected[3:0]) begin
        differ++;
        if (differ <= 5)
          fail($sformatf("insert %0d (buckets %0d and %0d): status %0d, model %0d", i, ets_dpi_stream_bucket(0),
                         ets_dpi_stream_bucket(1), value[3:0], expected));
      end
      if (i % 512 == 511)
        $display("[%0t] %0d inserts, %0d refused by the model, %0d moves, %0d statuses differ", $time, i + 1,
                 refused, ets_dpi_stream_moves(), differ);
    end
    expect_true(differ == 0, $sformatf("4,096 insert statuses agree with the model (%0d differ)", differ));
    host.read_reg("STREAM_COUNT", count, ok);
    expect_true(ok && count == ets_dpi_stream_count(), $sformatf(
                "stream count %0d, model %0d", count, ets_dpi_stream_count()));
    expect_true(refused == 0, $sformatf("DR-13: the placement refused %0d of 4,096 random keys", refused));
  endtask

  // Run the test called name if this group has it
  task automatic run_tests_stream(string name, inout bit found);
    case (name)
      "stream_window": begin
        found = 1'b1;
        test_stream_window();
      end
      "stream_wrap": begin
        found = 1'b1;
        test_stream_wrap();
      end
      "stream_two_taps": begin
        found = 1'b1;
        test_stream_two_taps();
      end
      "stream_churn": begin
        found = 1'b1;
        test_stream_churn();
      end
      "stream_commands": begin
        found = 1'b1;
        test_stream_commands();
      end
      "stream_full": begin
        found = 1'b1;
        test_stream_full();
      end
      "stream_fill": begin
        found = 1'b1;
        test_stream_fill();
      end
      default: ;
    endcase
  endtask
