// Receive front end testbench

`timescale 1ns / 1ps

// Case file fields are read into ints of which only the low bits matter
/* verilator lint_off UNUSEDSIGNAL */
module tb_rx;
  import ets_pkg::*;

`ifdef ETS_GLS
  // The netlist is built for port 0, and its drop counter cannot be preset
  localparam int unsigned PORT = 0;
  localparam bit PRESET_DROPS = 1'b0;
`else
  localparam int unsigned PORT = 5;
  localparam bit PRESET_DROPS = 1'b1;
`endif
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam logic [127:0] UNITS_PER_SEC = 128'd1_000_000_000 << 16;
  localparam int unsigned MAX_RECORD = 2048;

  logic clk;
  logic rst_n = 1'b0;
  logic rx_valid = 1'b0;
  logic [XGMII_W-1:0] rx_data = '0;
  logic [XGMII_CTRL_W-1:0] rx_ctrl = '0;

  initial clk = 1'b0;
  always #3.2 clk = ~clk;

  ets_slave_time_if slave ();
  ets_rx_wr_if wr ();

  ets_rx_frontend #(
      .PORT(PORT)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .rx_valid(rx_valid),
      .rx_data (rx_data),
      .rx_ctrl (rx_ctrl),
      .slave   (slave.frontend),
      .wr      (wr.frontend)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endfunction

  // Slave time, kept in 2^-32 ns
  logic [127:0] time_fine = '0;
  logic [EPOCH_W-1:0] epoch = '0;
  longint unsigned cycle;
  initial cycle = 0;

  function automatic ets_key_t units_to_key(input logic [127:0] amount,
                                            input logic [EPOCH_W-1:0] ep);
    ets_key_t key;
    logic [127:0] remainder;
    key.epoch   = ep;
    key.ts.sec  = SEC_W'(amount / UNITS_PER_SEC);
    remainder   = amount % UNITS_PER_SEC;
    key.ts.ns   = NS_W'(remainder >> 16);
    key.ts.frac = remainder[15:0];
    return key;
  endfunction

  function automatic logic [127:0] key_to_units(input ets_key_t key);
    return 128'(key.ts.sec) * UNITS_PER_SEC + (128'(key.ts.ns) << 16) + 128'(key.ts.frac);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Crossing model: free counts cover every push up to the previous cycle
  localparam int unsigned START_FREE_W = $clog2(START_FIFO_DEPTH) + 1;
  localparam int unsigned DATA_FREE_W = $clog2(DATA_FIFO_DEPTH) + 1;
  localparam int unsigned END_FREE_W = $clog2(END_FIFO_DEPTH) + 1;
  ets_start_t start_fifo[$];
  longint unsigned start_cycle[$];
  logic [XGMII_W-1:0] data_fifo[$];
  ets_end_t end_fifo[$];
  longint unsigned end_cycle[$];
  int end_latency[$];
  longint unsigned last_close;
  initial last_close = 0;
  bit stall = 0;
  bit pop_enable = 1;

  ets_start_t start_seen[$];
  longint unsigned start_seen_cycle[$];
  logic [XGMII_W-1:0] data_seen[$];

  // Configuration updates and their applied pulses, and for each end
  // descriptor the update answered by the latest pulse before it
  int updates_seen;
  int applied_seen;
  longint unsigned last_update_cycle;
  longint unsigned applied_update_cycle;
  longint unsigned end_after_update[$];
  longint unsigned last_end_cycle;
  longint unsigned last_close_cycle;

  initial begin
    updates_seen = 0;
    applied_seen = 0;
    last_update_cycle = 0;
    applied_update_cycle = 0;
    last_end_cycle = 0;
    last_close_cycle = 0;
  end

  task automatic note_end();
    last_end_cycle = cycle;
  endtask

  task automatic note_close();
    last_close_cycle = cycle;
  endtask

  task automatic note_config();
    if (rst_n && wr.cfg_update) begin
      updates_seen++;
      last_update_cycle = cycle;
    end
    if (rst_n && wr.cfg_applied) begin
      applied_seen++;
      check(applied_seen <= updates_seen, "applied pulse answers an update");
      applied_update_cycle = last_update_cycle;
      // Report the pulse against the frame that held the update back
      if (last_close_cycle > last_update_cycle) begin
        check(cycle > last_end_cycle, "applied pulse after the last end descriptor");
        $display("  applied %0d rx cycles after the closing word, %0d after the end descriptor",
                 cycle - last_close_cycle, cycle - last_end_cycle);
      end
    end
  endtask

  // Reports for the crossing's drain counts: every start token written was
  // reported as accepted, and a frame cut by a flush is reported with no
  // token. The losses are only shown, because a case here saturates the
  // drop count of an end descriptor.
  longint unsigned reported_accepts;
  longint unsigned reported_losses;
  longint unsigned tokens_written;
  longint unsigned losses_carried;

  initial begin
    reported_accepts = 0;
    reported_losses  = 0;
    tokens_written   = 0;
    losses_carried   = 0;
  end

  always @(posedge clk) begin
    reported_accepts <= reported_accepts + 64'(wr.sfd_accept);
    reported_losses <= reported_losses + 64'(wr.sfd_lost);
    if (wr.start_push && wr.ready && !wr.start.is_tick && !wr.start.is_key)
      tokens_written <= tokens_written + 1;
    if (wr.end_push && wr.ready) losses_carried <= losses_carried + 64'(wr.end_desc.drops);
  end

  // Take pushes as the crossing does, only while it is ready
  always @(posedge clk) begin
    note_config();
    if (wr.start_push && wr.ready) begin
      check(start_fifo.size() < START_FIFO_DEPTH, "start push with room");
      start_fifo.push_back(wr.start);
      start_cycle.push_back(cycle);
    end
    if (wr.data_push && wr.ready) begin
      check(data_fifo.size() < DATA_FIFO_DEPTH, "data push with room");
      data_fifo.push_back(wr.data);
    end
    if (wr.end_push && wr.ready) begin
      check(end_fifo.size() < END_FIFO_DEPTH, "end push with room");
      end_fifo.push_back(wr.end_desc);
      end_cycle.push_back(cycle);
      end_latency.push_back(int'(cycle - last_close));
      end_after_update.push_back(applied_update_cycle);
      note_end();
    end
    if (rx_valid) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (rx_ctrl[lane] && rx_data[8*lane+:8] == 8'hFD) begin
          last_close <= cycle;
          note_close();
        end
      end
    end
    if (!stall && pop_enable) begin
      if (start_fifo.size() > 0) begin
        start_seen.push_back(start_fifo.pop_front());
        start_seen_cycle.push_back(start_cycle.pop_front());
      end
      if (data_fifo.size() > 0) data_seen.push_back(data_fifo.pop_front());
    end
    wr.start_free <= START_FREE_W'(START_FIFO_DEPTH - start_fifo.size());
    wr.data_free  <= DATA_FREE_W'(DATA_FIFO_DEPTH - data_fifo.size());
    wr.end_free   <= END_FREE_W'(END_FIFO_DEPTH - end_fifo.size());
  end

  // Phase state shared by the driver and the scoreboard
  string phase_name;
  int words_driven = 0;
  int ignored_frames = 0;
  bit driven_now[logic [127:0]];

  // Expected frames
  typedef struct {
    int phase;
    ets_key_t ts;
    bit unlocked;
    bit ignored;
    int record_length;
    logic [7:0] record[MAX_RECORD];
    int length;
    int captured;
    ets_rx_errors_t errors;
    int tags;
    int vid;
    int pcp;
    int tclass;
    int ptp;
    int kind;
    logic [KEY_DATA_W-1:0] key;
    logic [SIG_W-1:0] signature;
    int sig_length;
    int drops;
    int cancels;
    longint unsigned sfd_cycle;
    int start_lane;
    int end_lane;
    int rate;
    bit key_late;
    int key_word;
    longint unsigned token_cycle;
    longint unsigned key_cycle;
    int view_first;
    int view_count;
    int view_next;
    bit provisional_seen;
    int provisional_tags;
    int provisional_ptp;
    logic [KEY_DATA_W-1:0] provisional_key;
  } frame_t;

  // Key so far after a word, as a provisional key item carries it
  typedef struct {
    int so_far;
    int tags;
    int ptp;
    int kind;
    logic [KEY_DATA_W-1:0] key;
  } view_t;

  view_t views[$];
  int provisional_items = 0;
  int provisional_skipped = 0;
  int keys_same = 0;
  int provisional_delay[int];

  frame_t expected[$];
  int next_frame = 0;
  frame_t awaiting_end[$];
  int skipped = 0;
  int early_ends = 0;
  int early_ends_unaligned = 0;
  int cancels_carried = 0;
  int cancels_pending = 0;
  int drops_reported = 0;
  int drops_phase = 0;
  int ticks_seen = 0;
  int late_tokens = 0;
  int key_items = 0;
  int keys_with_end = 0;
  int keys_with_prepared = 0;
  int late_by_lane[2][8];
  logic [EPOCH_W-1:0] last_tick_epoch = '0;
  ets_key_t last_start;
  bit last_start_valid = 0;
  ets_key_t accept_from;
  bit accept_set = 0;
  logic [BYTE_TIME_W-1:0] byte_time;
  logic [LATENCY_W-1:0] latency;

  function automatic bit key_below(input ets_key_t a, input ets_key_t b);
    return key_less(a, b);
  endfunction

  // Scoreboard: start tokens, then end descriptors with their data
  // A key item carries the final key, tag count and PTP flag of the frame
  // whose key_late token came last, and nothing else
  // A provisional key item carries the key so far after a word at 1 Gb/s,
  // in the order of the frame's words, and only where it differs from the
  // last one. A stalled start FIFO may skip some of them.
  task automatic score_provisional(input ets_start_t item, input longint unsigned pushed,
                                   input int last);
    frame_t frame;
    int found;
    int word;
    frame = awaiting_end[last];
    provisional_items++;
    check(frame.rate == 1, "provisional key item at 10 Gb/s");
    check(!item.key_same, "provisional key item with key_same");
    found = -1;
    for (int index = frame.view_next; index < frame.view_count; index++) begin
      view_t view;
      view = views[frame.view_first+index];
      if (item.tags == 2'(view.tags) && item.ptp == view.ptp[0] &&
          item.key.kind == ets_key_kind_e'(view.kind) && item.key.data == view.key) begin
        found = index;
        break;
      end
      if (drops_phase == 0) break;
    end
    if (found < 0) begin
      check(0, $sformatf(
            "provisional key item %0d of length %0d, start lane %0d: tags %0d ptp %0d key %h",
            frame.view_next, frame.length, frame.start_lane, item.tags, item.ptp, item.key.data));
      return;
    end
    provisional_skipped += found - frame.view_next;
    awaiting_end[last].view_next = found + 1;
    awaiting_end[last].provisional_seen = 1;
    awaiting_end[last].provisional_tags = int'(item.tags);
    awaiting_end[last].provisional_ptp = int'(item.ptp);
    awaiting_end[last].provisional_key = item.key.data;

    // Count rx cycles from the word that ended with these bytes
    word = (views[frame.view_first+found].so_far + frame.start_lane) / 8 -
        (frame.start_lane + 7) / 8;
    provisional_delay[int'(pushed - frame.sfd_cycle) - 10 * word]++;
  endtask

  task automatic score_key(input ets_start_t item, input longint unsigned pushed);
    int last;
    frame_t frame;
    last = awaiting_end.size() - 1;
    if (last < 0 || !awaiting_end[last].key_late || awaiting_end[last].key_cycle != 0) begin
      check(0, "key item with no key_late token before it");
      return;
    end
    frame = awaiting_end[last];
    check(!item.is_tick, "key item flags");
    check({item.epoch, item.ts} == frame.ts, "key item carries the token's stamp");
    check(item.unlocked == 1'b0 && item.tclass == '0 && item.pcp == '0 && item.vid == '0,
          "key item fields other than the key are zero");
    if (item.key_late) begin
      score_provisional(item, pushed, last);
      return;
    end
    key_items++;
    awaiting_end[last].key_cycle = pushed;
    check(item.key_same == (frame.provisional_seen && item.tags == 2'(frame.provisional_tags) &&
                            item.ptp == frame.provisional_ptp[0] &&
                            item.key.data == frame.provisional_key), $sformatf(
          "final key item key_same %0d, provisional item seen %0d", item.key_same,
          frame.provisional_seen));
    if (item.key_same) keys_same++;
    provisional_skipped += frame.view_count - frame.view_next;
    if (drops_phase == 0) begin
      check(frame.view_next == frame.view_count, $sformatf(
            "%0d of %0d provisional key items before the final one, length %0d, start lane %0d",
            frame.view_next, frame.view_count, frame.length, frame.start_lane));
    end
    check(item.tags == 2'(frame.tags), $sformatf("key item tags %0d expected %0d", item.tags,
                                                 frame.tags));
    check(item.ptp == frame.ptp[0], $sformatf("key item ptp %0d expected %0d", item.ptp, frame.ptp));
    check(item.key.kind == ets_key_kind_e'(frame.kind), "key item kind");
    check(item.key.port == PORT_W'(PORT), "key item port");
    check(item.key.data == frame.key, $sformatf("key item key %h expected %h", item.key.data,
                                                frame.key));
  endtask

  // A key item follows the word that completes its last realigned word by
  // two rx cycles. One that goes with the end is written a cycle before the
  // end descriptor, or beside a prepared one.
  task automatic check_key_latency(input frame_t frame, input longint unsigned ended,
                                   input bit prepared);
    int words;
    longint unsigned expected_cycle;
    if (drops_phase != 0) return;
    if (frame.key_word >= 0) begin
      words = (frame.start_lane + 15 + 8 * frame.key_word) / 8 - (frame.start_lane + 7) / 8;
      expected_cycle = frame.sfd_cycle + 2 + longint'(words) * ((frame.rate == 1) ? 10 : 1);
      check(frame.key_cycle == expected_cycle, $sformatf(
            "key item %0d rx cycles after the SFD word, expected %0d (word %0d, start lane %0d)",
            frame.key_cycle - frame.sfd_cycle, expected_cycle - frame.sfd_cycle, frame.key_word,
            frame.start_lane));
    end else begin
      check(prepared ? frame.key_cycle == ended : frame.key_cycle + 1 == ended,
            $sformatf("key item at the end %0d rx cycles before the end descriptor",
                      ended - frame.key_cycle));
    end
  endtask

  task automatic score_starts();
    ets_start_t token;
    longint unsigned pushed;
    frame_t frame;
    while (start_seen.size() > 0) begin
      token = start_seen.pop_front();
      pushed = start_seen_cycle.pop_front();
      if (token.is_key) begin
        score_key(token, pushed);
        continue;
      end
      if (last_start_valid) begin
        check(!key_below({token.epoch, token.ts}, last_start), "start FIFO in time order");
      end
      last_start = {token.epoch, token.ts};
      last_start_valid = 1;
      if (token.is_tick) begin
        ticks_seen++;
        last_tick_epoch = token.epoch;
        if (accept_set)
          check(!key_below({token.epoch, token.ts}, accept_from), "tick at or after accept-from");
        check(driven_now.exists(
              key_to_units({token.epoch, token.ts}) + 128'(latency) + 7 * 128'(byte_time)),
              "tick value is slave time less latency and 7 byte times");
        continue;
      end
      forever begin
        if (next_frame >= expected.size()) begin
          check(0, "start token with no frame expected");
          break;
        end
        frame = expected[next_frame];
        next_frame++;
        if (frame.ignored) continue;
        if (drops_phase != 0 && frame.ts != {token.epoch, token.ts}) begin
          skipped++;
          cancels_carried += frame.cancels;
          continue;
        end
        check(frame.ts == {token.epoch, token.ts}, $sformatf(
              "timestamp %0d.%09d+%0d, expected %0d.%09d+%0d",
              token.ts.sec,
              token.ts.ns,
              token.ts.frac,
              frame.ts.ts.sec,
              frame.ts.ts.ns,
              frame.ts.ts.frac
              ));
        check(token.unlocked == frame.unlocked, "unlocked flag");
        check(!token.is_key, "token flags");
        check(token.key_late == frame.key_late, $sformatf(
              "key_late %0d expected %0d, length %0d, tags %0d, start lane %0d", token.key_late,
              frame.key_late, frame.length, frame.tags, frame.start_lane));
        check(token.vid == VID_W'(frame.vid), "vid");
        check(token.pcp == PCP_W'(frame.pcp), "pcp");
        check(token.tclass == CLASS_W'(frame.tclass), "class");
        // The key, tag count and PTP flag of a key_late token are not final
        if (!token.key_late) begin
          check(token.tags == 2'(frame.tags), $sformatf(
                "tags %0d expected %0d", token.tags, frame.tags));
          check(token.ptp == frame.ptp[0], $sformatf(
                "ptp %0d expected %0d", token.ptp, frame.ptp));
          check(token.key.kind == ets_key_kind_e'(frame.kind), "key kind");
          check(token.key.port == PORT_W'(PORT), "key port");
          check(token.key.data == frame.key, $sformatf(
                "key %h expected %h", token.key.data, frame.key));
        end else begin
          late_tokens++;
          late_by_lane[frame.rate == 1][frame.start_lane]++;
        end
        frame.token_cycle = pushed;
        // Byte 15 is two words after the SFD word for every start lane, and
        // the token follows the word holding it by two rx cycles
        if (frame.length >= 16 && frame.rate == 10) begin
          check(pushed - frame.sfd_cycle == 4, $sformatf(
                "start token %0d rx cycles after the SFD word", pushed - frame.sfd_cycle));
        end else if (frame.length >= 16) begin
          check(pushed - frame.sfd_cycle == 22, $sformatf(
                "1 Gb/s start token %0d rx cycles after the SFD word", pushed - frame.sfd_cycle));
        end
        frame.key_cycle = 0;
        frame.drops = skipped + cancels_carried + frame.cancels;
        skipped = 0;
        cancels_carried = 0;
        awaiting_end.push_back(frame);
        break;
      end
    end
  endtask

  task automatic score_end();
    ets_end_t desc;
    frame_t frame;
    int words;
    int close_cycles;
    bit spill;
    logic [XGMII_W-1:0] want;
    if (end_fifo.size() == 0 || awaiting_end.size() == 0) return;
    words = (int'(end_fifo[0].captured) + 7) / 8;
    if (data_seen.size() < words) return;
    if (awaiting_end[0].key_late && awaiting_end[0].key_cycle == 0) begin
      // Wait for the key item, which was written no later than this end
      // descriptor unless it is missing
      if (start_seen.size() == 0 && start_fifo.size() == 0 && !stall && pop_enable) begin
        check(0, "key_late frame ended with no key item");
        void'(awaiting_end.pop_front());
      end
      return;
    end
    if (awaiting_end[0].key_late) begin
      check(awaiting_end[0].key_cycle <= end_cycle[0], $sformatf(
            "key item %0d rx cycles after its end descriptor",
            awaiting_end[0].key_cycle - end_cycle[0]));
      if (awaiting_end[0].key_cycle == end_cycle[0]) keys_with_end++;
      check_key_latency(awaiting_end[0], end_cycle[0], awaiting_end[0].rate == 1 &&
                        awaiting_end[0].end_lane == 0 && !awaiting_end[0].errors.code &&
                        !awaiting_end[0].errors.jabber);
      if (awaiting_end[0].key_cycle == end_cycle[0] && awaiting_end[0].rate == 1) begin
        keys_with_prepared++;
      end
    end
    void'(end_cycle.pop_front());
    desc = end_fifo.pop_front();
    close_cycles = end_latency.pop_front();
    frame = awaiting_end.pop_front();
    check(frame.sfd_cycle > end_after_update.pop_front(),
          "frame stamped before an applied update ended before its pulse");
    if (phase_name == "latency") begin
      spill = frame.start_lane > 0 && frame.end_lane > frame.start_lane;
      check(close_cycles == (spill ? 4 : 3), $sformatf(
            "end descriptor %0d rx cycles after /T/, start lane %0d, /T/ lane %0d",
            close_cycles,
            frame.start_lane,
            frame.end_lane
            ));
    end

    // At 1 Gb/s a /T/ alone in lane 0 sends the prepared descriptor in the
    // next rx cycle, whatever the start lane and length
    if (frame.rate == 1 && frame.end_lane == 0 && !frame.errors.jabber
        && !frame.errors.code
        && frame.length >= 64) begin
      check(close_cycles == 1, $sformatf(
            "1 Gb/s end descriptor %0d rx cycles after a /T/ alone, length %0d", close_cycles,
            frame.length));
      if (close_cycles == 1) early_ends++;
      if (close_cycles == 1 && frame.start_lane != 0) early_ends_unaligned++;
    end
    check(desc.length == LEN_W'(frame.length), $sformatf(
          "length %0d expected %0d", desc.length, frame.length));
    check(desc.captured == SNAP_W'(frame.captured), "captured");
    check(desc.errors == frame.errors, $sformatf(
          "errors %b expected %b (length %0d)", desc.errors, frame.errors, frame.length));
    check(desc.signature == frame.signature, "signature");
    check(desc.sig_length == LEN_W'(frame.sig_length), "untagged length");
    if (phase_name == "saturate" && PRESET_DROPS && frame.drops != 0) begin
      check(desc.drops == '1, $sformatf("drops %0d saturated", desc.drops));
      drops_reported += frame.drops;
    end else begin
      check(desc.drops == DROP_W'(frame.drops), $sformatf(
            "drops %0d expected %0d", desc.drops, frame.drops));
      drops_reported += int'(desc.drops);
    end
    for (int index = 0; index < words; index++) begin
      want = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * index + lane < frame.captured) want[8*lane+:8] = frame.record[8*index+lane];
      end
      check(data_seen.pop_front() == want, $sformatf("data word %0d", index));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      score_starts();
      score_end();
    end
  end

  // Word driver
  logic [8:0] lanes[$];
  int rate = 10;
  int rate_phase = 0;
  bit unlocked = 0;

  task automatic drive_lanes(input int sfd_index[$], input int frame_first);
    int words;
    int word_of_sfd;
    logic [127:0] word_time;
    words = (lanes.size() + 7) / 8;
    for (int word = 0; word < words; word++) begin
      // Idle cycles between valid words at 1 Gb/s
      while (rate == 1 && rate_phase != 0) begin
        @(posedge clk);
        rx_valid <= 1'b0;
        rx_data  <= '1;
        rx_ctrl  <= '1;
        advance_time();
        rate_phase = (rate_phase + 1) % 10;
      end
      rate_phase = (rate_phase + 1) % 10;
      @(posedge clk);
      rx_valid <= 1'b1;
      for (int lane = 0; lane < 8; lane++) begin
        logic [8:0] value;
        value = (8 * word + lane < lanes.size()) ? lanes[8*word+lane] : 9'h107;
        rx_data[8*lane+:8] <= value[7:0];
        rx_ctrl[lane] <= value[8];
      end
      // Stamp the first SFD of this phase exactly on a second boundary and
      // the second one just after it
      if (phase_name == "carry" && (word == sfd_index[0] / 8 || word == sfd_index[1] / 8)) begin
        time_fine = ((time_fine >> 32) / 128'd1_000_000_000 + 1) * 128'd1_000_000_000 << 32;
        time_fine = time_fine - ((7 * 128'(byte_time) - ((word == sfd_index[0] / 8) ? 0 : 128'd3)) << 16)
            - 128'(RX_INCR_NOMINAL);
      end
      // The word is sampled at the next edge, whose slave time is one
      // increment later than the time driven with it
      word_time = (time_fine + 128'(RX_INCR_NOMINAL)) >> 16;
      words_driven++;
      for (int frame = 0; frame < sfd_index.size(); frame++) begin
        word_of_sfd = sfd_index[frame] / 8;
        if (word_of_sfd == word) begin
          expected[frame_first+frame].ts = units_to_key(
              word_time + 128'(sfd_index[frame] % 8) * 128'(byte_time) - 128'(latency), epoch);
          expected[frame_first+frame].unlocked = unlocked;
          expected[frame_first+frame].sfd_cycle = cycle + 1;
          expected[frame_first+frame].ignored =
              (accept_set && key_below(expected[frame_first+frame].ts, accept_from)) ||
              phase_name == "disabled" || (phase_name == "flush" && frame == 0) ||
              (phase_name == "reset" && frame < 2);
          if (expected[frame_first+frame].ignored) ignored_frames++;
        end
      end
      advance_time();
    end
  endtask


  task automatic advance_time();
    driven_now[time_fine>>16] = 1'b1;
    slave.now <= units_to_key(time_fine >> 16, epoch);
    slave.unlocked <= unlocked;
    time_fine = time_fine + 128'(RX_INCR_NOMINAL);
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      rx_valid <= 1'b1;
      rx_data  <= {8{8'h07}};
      rx_ctrl  <= '1;
      advance_time();
    end
  endtask

  // Step the slave epoch past the wrap of the accept-from compare
  // Enable with T_en just ahead of the slave, then take twelve forward steps
  // of 1 us and expect idle ticks in every new epoch. The testbench's own
  // accept-from check is off here, because it compares with the epoch rule.
  task automatic run_step_wrap(input int steps);
    ets_key_t enable_from;
    phase_name = "step_wrap";
    accept_set = 0;
    byte_time = BYTE_TIME_10G;
    latency = '0;
    unlocked = 0;
    rate = 10;
    enable_from = units_to_key((time_fine >> 16) + (128'(100) << 16), epoch);
    $display("step wrap: enable in epoch %0d, cycle %0d", epoch, cycle);

    // Enable with ticks every 16 cycles
    wr.cfg <= '0;
    idle_cycles(1);
    wr.cfg.enable <= 1'b1;
    wr.cfg.accept_from <= enable_from;
    wr.cfg.byte_time <= BYTE_TIME_10G;
    wr.cfg.phy_latency <= '0;
    wr.cfg.snap_len <= SNAP_W'(64);
    wr.cfg.jabber_limit <= LEN_W'(1518);
    wr.cfg.tick_interval <= TICK_W'(16);
    wr.cfg_update <= 1'b1;
    idle_cycles(1);
    wr.cfg_update <= 1'b0;
    last_start_valid = 0;
    ticks_seen = 0;
    idle_cycles(200);
    check(ticks_seen > 0 && last_tick_epoch == epoch, "ticks in the enabling epoch");

    // Step forward and look for ticks of the new epoch
    for (int step = 1; step <= steps; step++) begin
      epoch = epoch + EPOCH_W'(1);
      time_fine = time_fine + ((128'(1000) << 16) << 16);
      ticks_seen = 0;
      idle_cycles(100);
      check(ticks_seen > 0 && last_tick_epoch == epoch, $sformatf(
            "step %0d: %0d ticks, last in epoch %0d, slave in epoch %0d", step, ticks_seen,
            last_tick_epoch, epoch));
      $display("step wrap: step %0d, %0d ticks; %0d passed, %0d failed so far", step, ticks_seen,
               passed, failed);
    end
  endtask

  // Case file
  int fd;
  string tag;
  string name;
  int status;

  initial begin
    int phase;
    int key_mode, snap, jabber, default_pcp, tick, stall_flag, accept;
    int sec, ns;
    logic [23:0] pcp_map;
    logic [23:0] bt_value, lat_value;
    int lane, gap, count;
    int frame_first;
    int sfd_index[$];
    int total_frames;
    int frame_start_lane;
    int frame_end_lane;
    logic [11:0] lane_value;
    logic [7:0] byte_value;
    frame_t frame;
    int exp_crc, exp_runt, exp_jabber, exp_code, exp_no_sfd, exp_key_late;
    logic [KEY_DATA_W-1:0] key_value;
    logic [SIG_W-1:0] sig_value;
    string path;
    string line;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/rx/rx_cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    status = $fgets(line, fd);

    wr.ready = 1'b0;
    wr.cfg = '0;
    wr.cfg_update = 1'b0;
    wr.start_free = '0;
    wr.data_free = '0;
    wr.end_free = '0;
    slave.incr = RX_INCR_NOMINAL;
    slave.unlocked = 1'b0;
    time_fine = 128'(64'd1000 * 64'd1_000_000_000) << 32;
    advance_time();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    wr.ready <= 1'b1;

    phase = -1;
    total_frames = 0;
    status = $fscanf(fd, "%s", tag);
    while (status == 1) begin
      if (tag == "P") begin
        status = $fscanf(
            fd,
            "%d %d %d %d %d %d %h %d %d %d %h %h %d %d %s",
            phase,
            rate,
            key_mode,
            snap,
            jabber,
            default_pcp,
            pcp_map,
            tick,
            stall_flag,
            accept,
            bt_value,
            lat_value,
            sec,
            ns,
            name
        );
        $display("phase %0d %s: rate %0d Gb/s, snap %0d, jabber %0d, cycle %0d", phase, name, rate,
                 snap, jabber, cycle);
        lanes.delete();
        sfd_index.delete();
        frame_first = expected.size();
        byte_time = bt_value;
        latency = lat_value;
        stall = (stall_flag == 1);
        drops_phase = stall_flag;
        unlocked = (phase % 3 == 2);
        epoch = EPOCH_W'(phase);
        time_fine = 128'(64'(sec) * 64'd1_000_000_000 + 64'(ns)) << 32;
        accept_set = (accept != 0);
        accept_from = units_to_key((time_fine >> 16) + 128'(accept) * (128'(10) << 16), epoch);

        wr.cfg <= '0;
        idle_cycles(1);
        wr.cfg.enable <= 1'b1;
        wr.cfg.accept_from <= accept_set ? accept_from : '{epoch: epoch, ts: '0};
        wr.cfg.byte_time <= bt_value;
        wr.cfg.phy_latency <= lat_value;
        wr.cfg.snap_len <= SNAP_W'(snap);
        wr.cfg.jabber_limit <= LEN_W'(jabber);
        wr.cfg.pcp_class <= pcp_map;
        wr.cfg.default_pcp <= PCP_W'(default_pcp);
        wr.cfg.key_mode <= ets_key_mode_e'(key_mode);
        wr.cfg.tick_interval <= TICK_W'(tick);
        if (name == "disabled") wr.cfg.enable <= 1'b0;
        wr.cfg_update <= 1'b1;
        idle_cycles(1);
        wr.cfg_update <= 1'b0;
        idle_cycles(8);
        phase_name = name;
        last_start_valid = 0;
      end else if (tag == "F") begin
        status = $fscanf(fd, "%d %d %d %d", phase, lane, gap, count);
        if (lane == 9) begin
          gap = 0;
        end else begin
          repeat (gap) lanes.push_back(9'h107);
          while (lanes.size() % 8 != lane) lanes.push_back(9'h107);
        end
        sfd_index.push_back(lanes.size() + 7);
        frame_start_lane = lanes.size() % 8;
        frame_end_lane   = (lanes.size() + count - 1) % 8;
        for (int index = 0; index < count; index++) begin
          status = $fscanf(fd, "%h", lane_value);
          lanes.push_back(lane_value[8:0]);
        end
      end else if (tag == "G") begin
        status = $fscanf(fd, "%d", count);
        for (int index = 0; index < count; index++) begin
          status = $fscanf(fd, "%h", lane_value);
          lanes.push_back(lane_value[8:0]);
        end
      end else if (tag == "V") begin
        status = $fscanf(fd, "%d", count);
        expected[$].view_first = views.size();
        expected[$].view_count = count;
        for (int index = 0; index < count; index++) begin
          view_t view;
          status = $fscanf(fd, "%d %d %d %d %h", view.so_far, view.tags, view.ptp, view.kind,
                           key_value);
          view.key = key_value;
          views.push_back(view);
        end
      end else if (tag == "C") begin
        status = $fscanf(fd, "%d", count);
        cancels_pending += count;
      end else if (tag == "R") begin
        frame = '{default: 0};
        frame.phase = phase;
        status = $fscanf(fd, "%d", frame.record_length);
        for (int index = 0; index < frame.record_length; index++) begin
          status = $fscanf(fd, "%h", byte_value);
          if (index < MAX_RECORD) frame.record[index] = byte_value;
        end
      end else if (tag == "X") begin
        status = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d",
            frame.length,
            frame.captured,
            exp_crc,
            exp_runt,
            exp_jabber,
            exp_code,
            exp_no_sfd,
            frame.tags,
            frame.vid,
            frame.pcp,
            frame.tclass,
            frame.ptp,
            frame.kind,
            key_value,
            sig_value,
            frame.sig_length,
            exp_key_late,
            frame.key_word
        );
        frame.key_late = exp_key_late[0];
        frame.key = key_value;
        frame.cancels = cancels_pending;
        cancels_pending = 0;
        frame.start_lane = frame_start_lane;
        frame.end_lane = frame_end_lane;
        frame.rate = rate;
        frame.signature = sig_value;
        frame.errors = '0;
        frame.errors.crc = exp_crc[0];
        frame.errors.runt = exp_runt[0];
        frame.errors.jabber = exp_jabber[0];
        frame.errors.code = exp_code[0];
        frame.errors.no_sfd = exp_no_sfd[0];
        expected.push_back(frame);
        total_frames++;
      end

      // Send the phase once its last frame is read
      status = $fscanf(fd, "%s", tag);
      if (status != 1 || tag == "P") begin
        repeat (64) lanes.push_back(9'h107);
        if (stall) begin
          fork
            begin
              repeat (600) @(posedge clk);
              stall = 0;
            end
          join_none
        end
        words_driven = 0;
        if (phase_name == "midcfg" || phase_name == "midcfg1g" || phase_name == "tsword") begin
          fork
            begin
              wait (words_driven == 40);
              wr.cfg.snap_len <= SNAP_W'(64);
              wr.cfg_update   <= 1'b1;
              @(posedge clk);
              wr.cfg_update <= 1'b0;
            end
          join_none
        end
        if (phase_name == "flush") begin
          pop_enable = 0;
          fork
            begin
              wait (words_driven == 40);
              wr.ready <= 1'b0;
              repeat (4) @(posedge clk);
              start_fifo.delete();
              start_cycle.delete();
              data_fifo.delete();
              end_fifo.delete();
              end_cycle.delete();
              end_latency.delete();
              wr.ready <= 1'b1;
              repeat (4) @(posedge clk);
              pop_enable = 1;
            end
          join_none
        end
`ifndef ETS_GLS
        // Preset the drop counter at the first drop, a few below its top
        if (phase_name == "saturate") begin
          fork
            begin
              wait (dut.word_p1.sfd && !dut.below && !dut.room);
              @(posedge clk);
              force dut.drops_now = '1 - DROP_W'(4);
              @(posedge clk);
              release dut.drops_now;
            end
          join_none
        end
`endif
        if (phase_name == "reset") begin
          pop_enable = 0;
          fork
            begin
              wait (words_driven == (sfd_index[1] - 7) / 8 - 3);
              rst_n <= 1'b0;
              wr.ready <= 1'b0;
              repeat (4) @(posedge clk);
              start_fifo.delete();
              start_cycle.delete();
              data_fifo.delete();
              end_fifo.delete();
              end_cycle.delete();
              end_latency.delete();
              rst_n <= 1'b1;
              wr.ready <= 1'b1;
              repeat (2) @(posedge clk);
              wr.cfg_update <= 1'b1;
              @(posedge clk);
              wr.cfg_update <= 1'b0;
              pop_enable = 1;
            end
          join_none
        end
        drive_lanes(sfd_index, frame_first);
        idle_cycles(tick != 0 ? 400 : 200);
        stall = 0;
        if (drops_phase == 1) begin
          check(drops_reported > 0, "frames dropped while stalled");
        end
        // Short frames return their unused reservation at their close, so a
        // crossing drained every cycle never runs out of data words
        if (phase_name == "tiny") begin
          check(drops_reported == 0, $sformatf("%0d short frames dropped", drops_reported));
        end
        while (next_frame < expected.size() && expected[next_frame].ignored) next_frame++;
        check(next_frame == expected.size(), $sformatf(
              "phase %0d: %0d frames left unmatched", phase, expected.size() - next_frame));
        check(awaiting_end.size() == 0, "every matched frame ended");
        if (tick != 0) check(ticks_seen > 0, "idle ticks written");
        check(applied_seen == updates_seen, $sformatf(
              "%0d configuration updates, %0d applied pulses", updates_seen, applied_seen));
        if (accept_set)
          check(ignored_frames > 0 && ignored_frames < expected.size(), $sformatf(
                "accept-from ignored %0d frames", ignored_frames));
        $display(
            "phase %0d done: %0d frames, %0d ignored, %0d dropped, %0d ticks; %0d passed, %0d failed so far",
            phase, expected.size(), ignored_frames, drops_reported, ticks_seen, passed, failed);
        expected.delete();
        ignored_frames = 0;
        next_frame = 0;
        drops_reported = 0;
        ticks_seen = 0;
        skipped = 0;
        cancels_carried = 0;
      end
    end

    run_step_wrap(12);

    $display("drain reports: %0d accepts for %0d start tokens, %0d losses for %0d carried",
             reported_accepts, tokens_written, reported_losses, losses_carried);
    check(reported_accepts >= tokens_written && reported_accepts <= tokens_written + 64,
          "every start token reported as accepted");
    $display("%0d frames from %s", total_frames, path);
    $display("%0d end descriptors sent early at 1 Gb/s", early_ends);
    check(early_ends > 0, "prepared end descriptors used at 1 Gb/s");
    $display("%0d of them after a start lane other than 0", early_ends_unaligned);
    check(early_ends_unaligned > 0, "prepared end descriptors used after every start lane");
    $display("%0d key_late tokens, %0d key items, %0d of them with their end descriptor",
             late_tokens, key_items, keys_with_end);
    check(late_tokens == key_items, "one key item per key_late token");
    $display("%0d key items with the prepared end descriptor at 1 Gb/s", keys_with_prepared);
    check(keys_with_prepared > 0, "key items written with the prepared end descriptor");
    $display("%0d provisional key items, %0d skipped for a full start FIFO, %0d final items repeat one",
             provisional_items, provisional_skipped, keys_same);
    foreach (provisional_delay[delay]) begin
      $display("  %0d provisional items %0d rx cycles after their word", provisional_delay[delay],
               delay);
    end
    check(provisional_items > 0 && keys_same > 0, "provisional key items written at 1 Gb/s");
    check(provisional_skipped > 0, "provisional key items skipped for a full start FIFO");
    foreach (provisional_delay[delay]) begin
      check(delay == 3, "provisional key items 3 rx cycles after their word");
    end
    for (int slow = 0; slow < 2; slow++) begin
      for (int start_lane = 0; start_lane < 8; start_lane++) begin
        check(late_by_lane[slow][start_lane] > 0, $sformatf(
              "key_late frames at %0d Gb/s after start lane %0d", (slow != 0) ? 1 : 10,
              start_lane));
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rx failed");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
