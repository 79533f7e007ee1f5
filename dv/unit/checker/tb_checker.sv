// Checker unit testbench

module tb_checker;
  import ets_pkg::*;

  localparam int PHASE_LATENCY = 9;
  localparam int GATE_LATENCY = 14;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int ALARM_TARGET = 64;
  localparam int EARLY_STAGE = 2;
  localparam int MAX_FRAMES = 8192;
  localparam int KEY_ITEMS = 4;

  // Reference model
  import "DPI-C" function void ets_ref_gcl_entry(
    input int port,
    input int bank,
    input int index,
    input int gates,
    input int unsigned interval
  );
  import "DPI-C" function void ets_ref_gcl_config(
    input int port,
    input int bank,
    input int length,
    input int unsigned cycle
  );
  import "DPI-C" function void ets_ref_phase(
    input int port,
    input int bank,
    input longint unsigned elapsed_high,
    input longint unsigned elapsed_low,
    output longint unsigned quotient,
    output longint unsigned remainder
  );
  import "DPI-C" function void ets_ref_gate(
    input int port,
    input int bank,
    input int tclass,
    input longint unsigned remainder,
    output int entry,
    output int gate,
    output int kind,
    output int open,
    output int close
  );
  import "DPI-C" function void ets_ref_switch(
    input int port,
    input int tclass,
    input int oper_bank,
    input longint unsigned next_sec,
    input int next_ns,
    input int next_frac,
    input longint unsigned switch_sec,
    input int switch_ns,
    input int switch_frac,
    output int kind,
    output longint close
  );
  import "DPI-C" function void ets_ref_step(
    input int negative,
    input longint unsigned sec,
    input int ns,
    input int frac
  );
  import "DPI-C" function void ets_ref_check(
    input int port,
    input int tclass,
    input int epoch,
    input longint unsigned sec,
    input int ns,
    input int frac,
    input int oper_valid,
    input int oper_bank,
    input longint unsigned oper_sec,
    input int oper_ns,
    input int oper_frac,
    input int next_valid,
    input longint unsigned next_sec,
    input int next_ns,
    input int next_frac,
    input int switch_epoch,
    input longint unsigned switch_sec,
    input int switch_ns,
    input int switch_frac,
    input int switched,
    input int length,
    input int byte_time,
    input int guard_ns,
    output int unscheduled,
    output longint unsigned quotient,
    output longint unsigned remainder,
    output int entry,
    output int gate,
    output int kind,
    output int open,
    output int close,
    output int gate_closed,
    output int guard,
    output int last_kind,
    output int last_entry,
    output int last_close
  );

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = ~clk;

  // Watchdog: a header line at least every WATCHDOG_CYCLES cycles
  longint progress = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - progress > WATCHDOG_CYCLES) begin
      $display("watchdog: no header line for %0d cycles at cycle %0d", WATCHDOG_CYCLES, cycle);
      $fatal(1, "cycle watchdog expired");
    end
  end

  // Interfaces and the unit
  ets_time_if time_if ();
  ets_cfg_if cfg_if ();
  ets_classify_if cls_if[NUM_PORTS] ();
  ets_phase_if ph_if ();
  ets_gate_if gt_if ();
  ets_stream_if st_if ();
  ets_xtap_if xtap_if ();

  // No cross-tap pairs in this testbench
  assign xtap_if.end_block = '0;
  assign xtap_if.partners  = '{default: '0};
  assign xtap_if.verdict   = 1'b0;
  assign xtap_if.result    = '0;

  logic             [NUM_PORTS-1:0] alarm;
  ets_key_t                         classified  [NUM_PORTS];
  logic             [NUM_BANKS-1:0] inflight    [NUM_PORTS];
  ets_window_kind_e                 switch_kind [NUM_PORTS] [NUM_CLASSES];
  logic             [      REM_W:0] switch_close[NUM_PORTS] [NUM_CLASSES];

  // Statistics always have room here
  ets_stats_if stats_if ();

  assign stats_if.update_credit = 1'b1;

  ets_checker #(
      .PHASE_LATENCY(PHASE_LATENCY),
      .GATE_LATENCY (GATE_LATENCY)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_in     (time_if.user),
      .cfg         (cfg_if.classifier),
      .cls         (cls_if),
      .ph          (ph_if.classifier),
      .gt          (gt_if.classifier),
      .st          (st_if.classifier),
      .stats       (stats_if.classifier),
      .xtap        (xtap_if.classifier),
      .switch_kind (switch_kind),
      .switch_close(switch_close),
      .alarm       (alarm),
      .classified  (classified),
      .inflight    (inflight)
  );

  // Stream table stand-in, 5 cycles after the lookup. A key carries its
  // own result: the stream id in its low bits, then the bin shift, a hit
  // flag, and the window's length and offset in ns, so frames with a zero
  // key miss. A length of zero stands for a window over the whole cycle
  // at offset 0.
  localparam int STREAM_SHIFT_AT = STREAM_ID_W;
  localparam int STREAM_HIT_AT = STREAM_ID_W + 5;
  localparam int STREAM_LENGTH_AT = STREAM_HIT_AT + 1;
  localparam int STREAM_OFFSET_AT = STREAM_LENGTH_AT + 24;

  logic            [4:0] stream_pipe;
  logic            [7:0] stream_tag_pipe[5];
  ets_stream_key_t       stream_key_pipe[5];

  always @(posedge clk) begin
    stream_pipe <= rst_n ? {stream_pipe[3:0], st_if.lookup_valid} : '0;
    stream_tag_pipe[0] <= st_if.lookup_tag;
    stream_key_pipe[0] <= st_if.lookup_key;
    for (int stage = 1; stage < 5; stage++) begin
      stream_tag_pipe[stage] <= stream_tag_pipe[stage-1];
      stream_key_pipe[stage] <= stream_key_pipe[stage-1];
    end
  end

  assign st_if.result_valid = stream_pipe[4];
  assign st_if.result_tag = stream_tag_pipe[4];
  assign st_if.result_hit = stream_key_pipe[4].data[STREAM_HIT_AT];
  assign st_if.result_id = stream_key_pipe[4].data[STREAM_ID_W-1:0];
  assign st_if.result_offset = stream_key_pipe[4].data[STREAM_LENGTH_AT+:24] == '0 ? '0 :
      WINDOW_W'(stream_key_pipe[4].data[STREAM_OFFSET_AT+:32]);
  assign st_if.result_length = stream_key_pipe[4].data[STREAM_LENGTH_AT+:24] == '0 ? '1 :
      WINDOW_W'(stream_key_pipe[4].data[STREAM_LENGTH_AT+:24]);
  assign st_if.result_bin_shift = stream_key_pipe[4].data[STREAM_SHIFT_AT+:5];

  logic        step_pulse = 1'b0;
  ets_offset_t step_value = '0;
  ets_key_t    now_value = '0;

  assign time_if.now = now_value;
  assign time_if.step = step_pulse;
  assign time_if.step_offset = step_value;
  assign time_if.second = 1'b0;

  // Port queue model signals
  logic                              start_valid     [NUM_PORTS];
  ets_start_t                        start_item      [NUM_PORTS];
  logic             [REC_SLOT_W-1:0] start_slot      [NUM_PORTS];
  logic                              end_valid       [NUM_PORTS];
  ets_end_t                          end_item        [NUM_PORTS];
  logic             [REC_SLOT_W-1:0] end_slot        [NUM_PORTS];
  logic                              start_remove    [NUM_PORTS];
  logic                              start_ready     [NUM_PORTS];
  logic                              end_ready       [NUM_PORTS];
  int                                end_offer_id    [NUM_PORTS];
  logic                              remove_done     [NUM_PORTS];
  logic                              remove_discarded[NUM_PORTS];
  logic                              hdr_write       [NUM_PORTS];
  logic             [REC_SLOT_W-1:0] hdr_slot        [NUM_PORTS];
  ets_header_line_t                  hdr_line        [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign cls_if[p].start_valid = start_valid[p];
    assign cls_if[p].start = start_item[p];
    assign cls_if[p].start_slot = start_slot[p];
    assign cls_if[p].end_valid = end_valid[p];
    assign cls_if[p].end_desc = end_item[p];
    assign cls_if[p].end_slot = end_slot[p];
    assign cls_if[p].start_remove = start_remove[p];
    assign start_ready[p] = cls_if[p].start_ready;
    assign end_ready[p] = cls_if[p].end_ready;
    assign remove_done[p] = cls_if[p].remove_done;
    assign remove_discarded[p] = cls_if[p].remove_discarded;
    assign hdr_write[p] = cls_if[p].hdr_write;
    assign hdr_slot[p] = cls_if[p].hdr_slot;
    assign hdr_line[p] = cls_if[p].hdr_line;
  end

  // Frames under test
  typedef struct {
    int               port;
    int               slot;
    ets_start_t       start;
    ets_end_t         desc;
    ets_header_line_t expected;
    int               bin;
    bit               violation;
    bit               aborted;
    bit               sent;
    bit               started;
    longint           taken;
    bit               done;
    bit               withdraw;
    int               end_delay;
    longint           end_due;
    longint           end_offered;
    longint           start_due;
    bit               key_late;
    ets_start_t       key_items[KEY_ITEMS];
    int               key_count;
    int               key_offset;
    longint           key_sent;
    longint           end_taken;
  } frame_t;

  frame_t                          frames                [MAX_FRAMES];
  int                              frame_count = 0;
  int                              start_queue           [ NUM_PORTS] [$];
  int                              end_queue             [ NUM_PORTS] [$];
  int                              next_slot             [ NUM_PORTS];
  int                              by_slot               [ NUM_PORTS] [int];
  int                              errors = 0;
  int                              headers = 0;
  int                              max_latency = 0;
  int                              min_latency = 1 << 30;
  longint                          latency_sum = 0;
  int                              latency_count = 0;
  int                              early_alarms = 0;
  int                              held_error_offers = 0;

  // Items of the start queue from MAX_FRAMES are ticks, and from KEY_BASE
  // the late key items, KEY_ITEMS per frame: provisional ones 50 cycles
  // apart, then the final one
  localparam int KEY_BASE = 4 * MAX_FRAMES;
  localparam int KEY_GAP = 50;
  ets_start_t                      ticks                 [         $];

  // Schedule state seen by the unit and the model
  ets_sched_view_t                 view                  [ NUM_PORTS];
  logic            [NUM_PORTS-1:0] last_ready_enable;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_view
    assign gt_if.view[p] = view[p];
  end

  // Build the expected header line from the model's verdict
  function automatic ets_header_line_t expect_header(
      int port, ets_start_t start, ets_end_t desc, int unscheduled, longint unsigned quotient,
      longint unsigned remainder, int entry, int kind, int open, int close, int gate_closed,
      int guard, int guard_ns, int last_kind, int last_entry, int last_close);
    ets_header_line_t line = '0;
    line.capture.word0.rec_type = REC_CAPTURE;
    line.capture.word0.units = UNITS_W'(1 + (int'(desc.captured) + 31) / 32);
    line.capture.word0.port = PORT_W'(port);
    line.capture.word0.epoch = start.epoch;
    line.capture.word0.unlocked = start.unlocked;
    line.capture.word0.truncated = int'(desc.captured) < int'(desc.length);
    line.capture.word0.errors = desc.errors;
    line.capture.sec = start.ts.sec;
    line.capture.ns = start.ts.ns;
    line.capture.frac = start.ts.frac;
    line.capture.unscheduled = unscheduled[0];
    line.capture.length = desc.length;
    line.capture.captured = desc.captured;
    line.capture.tclass = start.tclass;
    line.capture.pcp = start.pcp;
    line.capture.ptp = start.ptp;
    line.capture.tags = start.tags;
    line.capture.drops = desc.drops;
    line.capture.vid = start.vid;
    line.capture.kinds.frame_error = desc.errors != '0;
    line.capture.kinds.gate_closed = gate_closed[0];
    line.capture.kinds.guard = guard[0];
    line.capture.word0.violation = line.capture.kinds != '0;
    line.detail.cycle = quotient;
    line.detail.remainder = REM_W'(remainder);
    line.detail.window_kind = ets_window_kind_e'(kind[1:0]);
    line.detail.window_open = WINDOW_W'(open);
    line.detail.window_close = WINDOW_W'(close);
    line.detail.entry = GCL_IDX_W'(entry);
    line.detail.guard = GUARD_W'(guard_ns);
    line.detail.last_window_kind = ets_window_kind_e'(last_kind[1:0]);
    line.detail.last_entry = GCL_IDX_W'(last_entry);
    line.detail.last_close = LAST_CLOSE_W'(last_close);
    return line;
  endfunction

  // Add a frame to a port's queues, with its expected header
  function automatic int add_frame(int port, int epoch, ets_time_t ts, int tclass, int length,
                                   int end_delay, ets_rx_errors_t rx_errors = '0,
                                   int stream_id = -1, int bin_shift = 0);
    int id = frame_count;
    frame_t frame;
    int unscheduled, entry, gate, kind, open, close, gate_closed, guard;
    int last_kind, last_entry, last_close;
    longint unsigned quotient, remainder;
    int guard_ns;
    ets_port_cfg_t port_cfg = cfg_if.port[port];

    frame_count++;
    frame.aborted = 1'b0;
    frame.sent = 1'b0;
    frame.started = 1'b0;
    frame.taken = 0;
    frame.done = 1'b0;
    frame.withdraw = 1'b0;
    frame.end_due = 0;
    frame.end_offered = 0;
    frame.start_due = 0;
    frame.key_late = 1'b0;
    frame.key_items = '{default: '0};
    frame.key_count = 0;
    frame.key_offset = 0;
    frame.key_sent = 0;
    frame.end_taken = 0;
    frame.port = port;
    frame.slot = next_slot[port];
    next_slot[port] = (next_slot[port] + 1) % REC_QUEUE_DEPTH;
    frame.start = '0;
    frame.start.epoch = EPOCH_W'(epoch);
    frame.start.ts = ts;
    frame.start.unlocked = $urandom_range(0, 1);
    frame.start.tclass = CLASS_W'(tclass);
    frame.start.pcp = PCP_W'($urandom_range(0, 7));
    frame.start.vid = VID_W'($urandom);
    frame.start.tags = 2'($urandom_range(0, 2));
    frame.start.ptp = $urandom_range(0, 1);
    frame.start.key.kind = KEY_L2;
    frame.start.key.port = PORT_W'(port);
    frame.desc = '0;
    frame.desc.length = LEN_W'(length);
    frame.desc.captured = SNAP_W'(length < 128 ? length : 128);
    frame.desc.errors = rx_errors;
    frame.desc.drops = DROP_W'($urandom_range(0, 3));
    frame.desc.signature = $urandom;
    frame.end_delay = end_delay;
    guard_ns = int'(port_cfg.guard[tclass*GUARD_W+:GUARD_W]);

    ets_ref_check(port, tclass, epoch, ts.sec, ts.ns, ts.frac, view[port].oper_valid,
                  view[port].oper_bank, view[port].oper_base.sec, view[port].oper_base.ns,
                  view[port].oper_base.frac, view[port].next_valid, view[port].next_base.sec,
                  view[port].next_base.ns, view[port].next_base.frac, view[port].t_switch.epoch,
                  view[port].t_switch.ts.sec, view[port].t_switch.ts.ns,
                  view[port].t_switch.ts.frac, view[port].switched, length,
                  int'(port_cfg.byte_time), guard_ns, unscheduled, quotient, remainder, entry, gate,
                  kind, open, close, gate_closed, guard, last_kind, last_entry, last_close);
    frame.expected = expect_header(
        port,
        frame.start,
        frame.desc,
        unscheduled,
        quotient,
        remainder,
        entry,
        kind,
        open,
        close,
        gate_closed,
        guard,
        guard_ns,
        last_kind,
        last_entry,
        last_close
    );
    frame.violation = frame.expected.capture.word0.violation;

    // Add the stream hit, and the bin of its window starting at the cycle start
    frame.bin = -1;
    if (stream_id >= 0) begin
      frame.start.key.data[STREAM_ID_W-1:0] = STREAM_ID_W'(stream_id);
      frame.start.key.data[STREAM_SHIFT_AT+:5] = 5'(bin_shift);
      frame.start.key.data[STREAM_HIT_AT] = 1'b1;
      frame.expected.capture.stream_hit = 1'b1;
      frame.expected.capture.stream_id = STREAM_ID_W'(stream_id);
      if (unscheduled == 0) begin
        frame.bin = 16 + int'(remainder >> (8 + bin_shift));
        if (frame.bin > 31) frame.bin = 31;
      end
    end
    frames[id] = frame;
    by_slot[port][frame.slot] = id;
    start_queue[port].push_back(id);
    end_queue[port].push_back(id);
    return id;
  endfunction

  // Add a watermark tick
  function automatic void add_tick(int port, int epoch, ets_time_t ts);
    ets_start_t tick = '0;
    tick.is_tick = 1'b1;
    tick.epoch = EPOCH_W'(epoch);
    tick.ts = ts;
    ticks.push_back(tick);
    start_queue[port].push_back(MAX_FRAMES + ticks.size() - 1);
  endfunction

  // Turn the frame just added into one whose stream key comes in key
  // items behind its token: provisional ones, the last key_offset cycles
  // before its end offer, and the final one. A provisional key other than
  // the last is another stream's, which the unit must replace. With same
  // set, the last provisional key is the true one and the final item says
  // so. The token carries a scrambled key, tags and PTP flag, which the
  // unit must not use.
  function automatic void make_late(int id, int key_offset, int provisional = 0, bit same = 0);
    int port = frames[id].port;
    ets_start_t item = '0;
    item.is_key = 1'b1;
    item.epoch = frames[id].start.epoch;
    item.ts = frames[id].start.ts;
    frames[id].key_late = 1'b1;
    frames[id].key_offset = key_offset;
    frames[id].key_count = provisional + 1;
    for (int n = 0; n < provisional; n++) begin
      frames[id].key_items[n] = item;
      frames[id].key_items[n].key_late = 1'b1;
      frames[id].key_items[n].key = frames[id].start.key;
      if (!same || n < provisional - 1) begin
        frames[id].key_items[n].key.data[STREAM_ID_W-1:0] = STREAM_ID_W'($urandom);
        frames[id].key_items[n].key.data[STREAM_HIT_AT] = 1'b1;
      end
      frames[id].key_items[n].tags = 2'($urandom);
      frames[id].key_items[n].ptp = 1'($urandom);
    end
    frames[id].key_items[provisional] = item;
    frames[id].key_items[provisional].key = frames[id].start.key;
    frames[id].key_items[provisional].key_same = same && provisional > 0;
    frames[id].key_items[provisional].tags = frames[id].start.tags;
    frames[id].key_items[provisional].ptp = frames[id].start.ptp;
    frames[id].start.key_late = 1'b1;
    frames[id].start.key.data = {($bits(frames[id].start.key.data) / 32 + 1) {$urandom}};
    frames[id].start.key.data[STREAM_HIT_AT] = 1'b1;
    frames[id].start.tags = 2'($urandom);
    frames[id].start.ptp = 1'($urandom);
    for (int n = 0; n <= provisional; n++) start_queue[port].push_back(KEY_BASE + KEY_ITEMS * id + n);
  endfunction

  // Offers withdrawn before they were sent, and removals reported
  int offer_age[NUM_PORTS];
  int withdrawn_offers = 0;
  int removals_sent[NUM_PORTS];
  int removals_done[NUM_PORTS];
  int removals_discarded[NUM_PORTS];

  // Ready falls at the first clock edge of a reset
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  // Tokens and ticks sent and not yet taken or discarded by the unit. A
  // frame counts as started at the unit's own take, which the model reads
  // inside the unit.
  int sent_queue[NUM_PORTS][$];

  // End takes, for the wait of a late key's end for its verdict
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && u_dut.end_take[p] && by_slot[p].exists(int'(u_dut.end_slot[p]))) begin
        frames[by_slot[p][int'(u_dut.end_slot[p])]].end_taken = cycle;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int id;
      if (!rst_n) begin
        sent_queue[p].delete();
      end else if (u_dut.start_take[p] || (remove_done[p] && remove_discarded[p])) begin
        if (sent_queue[p].size() == 0) begin
          errors++;
          $error("port %0d: take or discard with nothing sent", p);
        end else begin
          id = sent_queue[p].pop_front();
          if (id < MAX_FRAMES && u_dut.start_take[p]) begin
            frames[id].started = 1'b1;
            frames[id].taken = cycle;
          end
        end
      end
    end
  end

  // A start token waits for its arrival, and a key item for its place
  // against the end offer of its frame
  function automatic bit item_due(int id);
    if (id < 0 || (id >= MAX_FRAMES && id < KEY_BASE)) return 1'b1;
    if (id >= KEY_BASE) begin
      int frame = (id - KEY_BASE) / KEY_ITEMS;
      int n = (id - KEY_BASE) % KEY_ITEMS;
      return frames[frame].sent && cycle >= frames[frame].end_due + frames[frame].key_offset
          - KEY_GAP * (frames[frame].key_count - 1 - n);
    end
    return cycle >= frames[id].start_due;
  endfunction

  // Port queue model: send items in order on valid and ready. Items of the
  // start queue below zero are removals of the slot -1 - item. Offers stay
  // up during a reset of the unit, which must not show ready.
  always @(posedge clk) begin
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int id;
        if (!rst_n && reset_seen && (start_ready[p] || end_ready[p])) begin
          errors++;
          $error("port %0d: ready during reset", p);
        end
        if (!rst_n) begin
          removals_sent[p] = 0;
          removals_done[p] = 0;
          removals_discarded[p] = 0;
        end
        if (rst_n && remove_done[p]) begin
          removals_done[p]++;
          if (remove_discarded[p]) removals_discarded[p]++;
        end
        // Nothing moves in a reset, as the port queue is reset with the unit.
        // Removals and key items are accepted in every cycle.
        if (rst_n && start_valid[p] && (start_ready[p] || start_remove[p])) begin
          id = start_queue[p].pop_front();
          offer_age[p] = 0;
          if (id < 0) begin
            removals_sent[p]++;
          end else if (id >= KEY_BASE) begin
            if ((id - KEY_BASE) % KEY_ITEMS == frames[(id-KEY_BASE)/KEY_ITEMS].key_count - 1)
              frames[(id-KEY_BASE)/KEY_ITEMS].key_sent = cycle;
          end else begin
            sent_queue[p].push_back(id);
            if (id < MAX_FRAMES) begin
              frames[id].sent = 1'b1;
              frames[id].end_due = cycle + frames[id].end_delay;
            end
          end
        end else if (rst_n && start_valid[p] && start_queue[p][0] >= 0 && start_queue[p][0] < MAX_FRAMES
                     && frames[start_queue[p][0]].withdraw && offer_age[p] == 1) begin
          // Withdraw an offer not sent yet, as a port going down does
          id = start_queue[p].pop_front();
          frames[id].aborted = 1'b1;
          offer_age[p] = 0;
          withdrawn_offers++;
        end else if (start_valid[p]) begin
          offer_age[p]++;
        end
        if (rst_n && end_valid[p] && end_ready[p]) begin
          void'(end_queue[p].pop_front());
        end
        if (start_queue[p].size() > 0 && item_due(start_queue[p][0])) begin
          id = start_queue[p][0];
          start_valid[p]  <= 1'b1;
          start_remove[p] <= id < 0;
          start_item[p]   <= id < 0 ? '0 :
                             id >= KEY_BASE ? frames[(id-KEY_BASE)/KEY_ITEMS].key_items[(id-KEY_BASE)%KEY_ITEMS] :
                             id < MAX_FRAMES ? frames[id].start : ticks[id-MAX_FRAMES];
          start_slot[p]   <= id < 0 ? REC_SLOT_W'(-1 - id) :
                             id >= KEY_BASE ? REC_SLOT_W'(frames[(id-KEY_BASE)/KEY_ITEMS].slot) :
                             id < MAX_FRAMES ? REC_SLOT_W'(frames[id].slot) : '0;
        end else begin
          start_valid[p]  <= 1'b0;
          start_remove[p] <= 1'b0;
          start_item[p]   <= '0;
        end
        while (end_queue[p].size() > 0 && frames[end_queue[p][0]].aborted) begin
          void'(end_queue[p].pop_front());
        end
        if (end_queue[p].size() > 0 && frames[end_queue[p][0]].sent
            && cycle >= frames[end_queue[p][0]].end_due
            && (!frames[end_queue[p][0]].key_late || frames[end_queue[p][0]].key_sent != 0)) begin
          id = end_queue[p][0];
          end_valid[p] <= 1'b1;
          end_item[p]  <= frames[id].desc;
          end_slot[p]  <= REC_SLOT_W'(frames[id].slot);
          end_offer_id[p] <= id;
          if (frames[id].end_offered == 0) frames[id].end_offered = cycle;
        end else begin
          end_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Phase unit model: exact quotient and remainder, fixed latency
  typedef struct packed {
    logic              valid;
    logic [7:0]        tag;
    logic [QUOT_W-1:0] quotient;
    logic [REM_W-1:0]  remainder;
  } phase_result_t;

  phase_result_t phase_pipe[PHASE_LATENCY];

  always @(posedge clk) begin
    phase_result_t result;
    longint unsigned quotient, remainder;
    result = '0;
    if (rst_n && ph_if.query_valid) begin
      ets_ref_phase(int'(ph_if.query_port), int'(ph_if.query_bank),
                    64'(ph_if.query_elapsed[ELAPSED_W-1:64]), ph_if.query_elapsed[63:0], quotient,
                    remainder);
      result.valid = 1'b1;
      result.tag = ph_if.query_tag;
      result.quotient = quotient;
      result.remainder = REM_W'(remainder);
    end
    phase_pipe[0] <= result;
    for (int i = 1; i < PHASE_LATENCY; i++) phase_pipe[i] <= rst_n ? phase_pipe[i-1] : '0;
  end

  assign ph_if.result_valid = phase_pipe[PHASE_LATENCY-1].valid;
  assign ph_if.result_tag = phase_pipe[PHASE_LATENCY-1].tag;
  assign ph_if.result_quotient = phase_pipe[PHASE_LATENCY-1].quotient;
  assign ph_if.result_remainder = phase_pipe[PHASE_LATENCY-1].remainder;

  // Gate engine model: first-bit and last-bit lookups at fixed latency.
  // A last-bit lookup beside a first-bit one would wait in the gate
  // engine, which the checker must never cause.
  typedef struct packed {
    logic                 valid;
    logic                 last;
    logic [7:0]           tag;
    logic [GCL_IDX_W-1:0] entry;
    logic                 gate;
    logic [1:0]           kind;
    logic [WINDOW_W-1:0]  open;
    logic [WINDOW_W-1:0]  close;
  } gate_result_t;

  gate_result_t gate_pipe        [GATE_LATENCY];
  gate_result_t gate_out;
  logic         last_ready;
  int           last_lookups = 0;

  function automatic gate_result_t gate_lookup(
      int port, int bank, int tclass, longint unsigned remainder, logic [7:0] tag, logic last);
    gate_result_t result;
    int entry, gate, kind, open, close;
    ets_ref_gate(port, bank, tclass, remainder, entry, gate, kind, open, close);
    result.valid = 1'b1;
    result.last  = last;
    result.tag   = tag;
    result.entry = GCL_IDX_W'(entry);
    result.gate  = gate[0];
    result.kind  = kind[1:0];
    result.open  = WINDOW_W'(open);
    result.close = WINDOW_W'(close);
    return result;
  endfunction

  always @(posedge clk) begin
    gate_result_t first;
    first = '0;
    if (rst_n && gt_if.first_valid) begin
      first = gate_lookup(
        int'(gt_if.first_port),
        int'(gt_if.first_bank),
        int'(gt_if.first_class),
        longint'(gt_if.first_remainder),
        gt_if.first_tag,
        1'b0
      );
    end
    if (rst_n && gt_if.last_valid) begin
      if (gt_if.first_valid || !last_ready) begin
        errors++;
        $error("last-bit lookup beside a first-bit lookup or while not ready at cycle %0d", cycle);
      end
      first = gate_lookup(
        int'(gt_if.last_port),
        int'(gt_if.last_bank),
        int'(gt_if.last_class),
        longint'(gt_if.last_remainder),
        gt_if.last_tag,
        1'b1
      );
      last_lookups++;
    end
    last_ready   <= rst_n;
    gate_pipe[0] <= first;
    for (int i = 1; i < GATE_LATENCY; i++) gate_pipe[i] <= rst_n ? gate_pipe[i-1] : '0;
    gate_out <= rst_n ? gate_pipe[GATE_LATENCY-2] : '0;
  end

  assign gt_if.last_ready   = last_ready;
  assign gt_if.result_valid = gate_out.valid;
  assign gt_if.result_last  = gate_out.last;
  assign gt_if.result_tag   = gate_out.tag;
  assign gt_if.result_entry = gate_out.entry;
  assign gt_if.result_gate  = gate_out.gate;
  assign gt_if.result_kind  = ets_window_kind_e'(gate_out.kind);
  assign gt_if.result_open  = gate_out.open;
  assign gt_if.result_close = gate_out.close;

  // Scoreboard: header lines against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((hdr_write[p] && reset_seen) || alarm[p]) begin
          errors++;
          $error("port %0d: header write or alarm during reset", p);
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hdr_write[p]) begin
          int slot;
          int id;
          slot = int'(hdr_slot[p]);
          headers++;
          progress = cycle;
          if (!by_slot[p].exists(slot)) begin
            errors++;
            $error("port %0d: header for slot %0d with no frame waiting", p, slot);
          end else begin
            id = by_slot[p][slot];
            by_slot[p].delete(slot);
            frames[id].done = 1'b1;
            if (frames[id].aborted) begin
              errors++;
              $error("port %0d slot %0d: header for an aborted frame", p, slot);
            end
            if (hdr_line[p] !== frames[id].expected) begin
              errors++;
              $error("port %0d slot %0d: header mismatch", p, slot);
              $display("  seen     %x", hdr_line[p]);
              $display("  expected %x", frames[id].expected);
              $display("  seen kinds %b kind %0d open %0d close %0d R %0d Q %0d",
                       hdr_line[p].capture.kinds, hdr_line[p].detail.window_kind,
                       hdr_line[p].detail.window_open, hdr_line[p].detail.window_close,
                       hdr_line[p].detail.remainder, hdr_line[p].detail.cycle);
              $display("  want kinds %b kind %0d open %0d close %0d R %0d Q %0d",
                       frames[id].expected.capture.kinds, frames[id].expected.detail.window_kind,
                       frames[id].expected.detail.window_open,
                       frames[id].expected.detail.window_close,
                       frames[id].expected.detail.remainder, frames[id].expected.detail.cycle);
            end
          end
        end
      end
    end
  end

  // Statistics updates: the bin of each stream frame against its own frame.
  // Stream ids are unique within a case, which maps them to frames.
  int stream_frame[int];
  int bins_checked = 0;

  always @(posedge clk) begin
    if (rst_n && stats_if.update_valid && stats_if.update_stream_hit) begin
      int stream_id;
      int id;
      stream_id = int'(stats_if.update_stream_id);
      if (!stream_frame.exists(stream_id)) begin
        errors++;
        $error("statistics update for stream %0d with no frame", stream_id);
      end else begin
        id = stream_frame[stream_id];
        stream_frame.delete(stream_id);
        bins_checked++;
        if (int'(stats_if.update_bin) != frames[id].bin
            || int'(stats_if.update_port) != frames[id].port) begin
          errors++;
          $error("stream %0d: statistics update port %0d bin %0d, expected port %0d bin %0d",
                 stream_id, stats_if.update_port, stats_if.update_bin, frames[id].port,
                 frames[id].bin);
        end
      end
    end
  end

  // The header waits HEADER_DELAY cycles more than the alarm, for the
  // cross-tap match and the last-bit result (registered once more before its
  // close is formed), so the alarm and the clears are compared that much
  // later
  localparam int HEADER_DELAY = 3 + 11 + PHASE_LATENCY + 1 + GATE_LATENCY + 2 - 7;
  logic [NUM_PORTS-1:0] alarm_line[HEADER_DELAY];
  logic [NUM_PORTS-1:0] clear_line[HEADER_DELAY];
  logic [NUM_PORTS-1:0] alarm_seen;
  logic [NUM_PORTS-1:0] clear_seen;
  logic [HEADER_DELAY-1:0] running_line = '0;

  always @(posedge clk) begin
    alarm_line[0] <= alarm;
    clear_line[0] <= cfg_if.alarm_clear;
    running_line  <= {running_line[HEADER_DELAY-2:0], rst_n};
    for (int i = 1; i < HEADER_DELAY; i++) begin
      alarm_line[i] <= alarm_line[i-1];
      clear_line[i] <= clear_line[i-1];
    end
  end

  assign alarm_seen = alarm_line[HEADER_DELAY-1];
  assign clear_seen = clear_line[HEADER_DELAY-1];

  // Early writes: the first offer of each end descriptor with error flags,
  // written two cycles later, delayed like the alarm
  logic [NUM_PORTS-1:0] offer_held = '0;
  logic [NUM_PORTS-1:0] early_line[HEADER_DELAY+1] = '{default: '0};
  int                   early_id_line[HEADER_DELAY+1][NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer_held[p] <= rst_n && end_valid[p] && !end_ready[p];
      early_line[0][p] <= rst_n && end_valid[p] && !offer_held[p] && end_item[p].errors != '0;
      early_id_line[0][p] <= end_offer_id[p];
      if (rst_n && end_valid[p] && offer_held[p] && end_item[p].errors != '0) held_error_offers++;
    end
    for (int i = 1; i <= HEADER_DELAY; i++) begin
      early_line[i] <= early_line[i-1];
      early_id_line[i] <= early_id_line[i-1];
    end
  end

  task automatic count_latency(int port, int latency);
    latency_sum += latency;
    latency_count++;
    if (latency > max_latency) max_latency = latency;
    if (latency < min_latency) min_latency = latency;
    if (latency > ALARM_TARGET) begin
      errors++;
      $error("port %0d: alarm %0d cycles after the end descriptor", port, latency);
    end
  endtask

  // Alarm model: high from the cycle after a violating header without error
  // flags or an early write for alarm_hold more cycles, dropped early by a
  // clear. A frame with error flags writes only its early alarm.
  logic            [NUM_PORTS-1:0] alarm_expected;
  longint unsigned                 alarm_remaining[NUM_PORTS];
  longint                          pending_alarm  [NUM_PORTS] [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_expected <= '0;
      for (int p = 0; p < NUM_PORTS; p++) alarm_remaining[p] = 0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Compare only alarms sampled out of reset
        if (running_line[HEADER_DELAY-1] && alarm_seen[p] !== alarm_expected[p]) begin
          errors++;
          $error("port %0d: alarm %b, expected %b at cycle %0d", p, alarm_seen[p],
                 alarm_expected[p], cycle - HEADER_DELAY);
        end
        if (early_line[HEADER_DELAY][p] || (hdr_write[p] && hdr_line[p].capture.word0.violation
                                              && !hdr_line[p].capture.kinds.frame_error)) begin
          alarm_expected[p] <= 1'b1;
          alarm_remaining[p] = longint'(cfg_if.alarm_hold);
          // An early write needs no context, so it counts from the offer
          if (early_line[HEADER_DELAY][p]) begin
            int id;
            int latency;
            id = early_id_line[HEADER_DELAY][p];
            early_alarms++;
            latency = int'(cycle - HEADER_DELAY - frames[id].end_offered);
            count_latency(p, latency);
            if (latency != EARLY_STAGE) begin
              errors++;
              $error("port %0d: early alarm %0d cycles after the end offer, expected %0d", p,
                     latency, EARLY_STAGE);
            end
          end
          if (hdr_write[p] && hdr_line[p].capture.word0.violation
              && !hdr_line[p].capture.kinds.frame_error) begin
            int id;
            id = -1;
            for (int i = frame_count - 1; i >= 0 && id < 0; i--) begin
              if (frames[i].port == p && frames[i].slot == int'(hdr_slot[p])
                  && frames[i].end_offered != 0)
                id = i;
            end
            // Count from the later of the end offer and the take of the
            // start token, because an end may wait in the unit for its
            // start. An error frame's alarm rose at its early write.
            if (id >= 0 && frames[id].desc.errors == '0) begin
              count_latency(p, int'(cycle - HEADER_DELAY - ((frames[id].taken > frames[id].end_offered) ?
                                                            frames[id].taken : frames[id].end_offered)));
            end
          end
        end else if (clear_seen[p]) begin
          alarm_expected[p] <= 1'b0;
          alarm_remaining[p] = 0;
        end else if (alarm_remaining[p] != 0) begin
          alarm_remaining[p]--;
        end else begin
          alarm_expected[p] <= 1'b0;
        end
      end
    end
  end

  // Helpers
  function automatic ets_time_t make_time(longint unsigned sec, longint unsigned ns, int frac = 0);
    ets_time_t value;
    value.sec  = SEC_W'(sec);
    value.ns   = NS_W'(ns);
    value.frac = FRAC_W'(frac);
    return value;
  endfunction

  // Time plus a signed count of 1/65536 ns
  function automatic ets_time_t add_time(ets_time_t value, longint delta);
    logic signed [127:0] total;
    logic signed [127:0] whole;
    ets_time_t result;
    total = ((128'(value.sec) * 1_000_000_000 + 128'(value.ns)) <<< 16) + 128'(value.frac)
          + 128'(delta);
    whole = total >>> 16;
    result.frac = FRAC_W'(total);
    result.ns = NS_W'(whole % 1_000_000_000);
    result.sec = SEC_W'(whole / 1_000_000_000);
    return result;
  endfunction

  // Load a gate list into the model
  task automatic load_list(int port, int bank, int unsigned cycle_ns, int length, int gates[],
                           int unsigned intervals[]);
    for (int i = 0; i < length; i++) ets_ref_gcl_entry(port, bank, i, gates[i], intervals[i]);
    ets_ref_gcl_config(port, bank, length, cycle_ns);
  endtask

  task automatic set_view(int port, logic oper_valid, ets_time_t oper_base,
                          int unsigned oper_cycle);
    view[port] = '0;
    view[port].oper_valid = oper_valid;
    view[port].oper_bank = 1'b0;
    view[port].oper_base = oper_base;
    view[port].oper_cycle = CYCLE_W'(oper_cycle);
    update_switch(port);
  endtask

  task automatic set_guard(int port, int tclass, int guard_ns);
    ets_port_cfg_t port_cfg = cfg_if.port[port];
    port_cfg.guard[tclass*GUARD_W+:GUARD_W] = GUARD_W'(guard_ns);
    cfg_if.port[port] = port_cfg;
  endtask

  task automatic set_byte_time(int port, logic [BYTE_TIME_W-1:0] byte_time);
    ets_port_cfg_t port_cfg = cfg_if.port[port];
    port_cfg.byte_time = byte_time;
    cfg_if.port[port]  = port_cfg;
  endtask

  // Gate engine model: the new window of every class at the switch
  task automatic update_switch(int port);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int kind = WIN_NONE;
      longint close = 0;
      if (view[port].next_valid)
        ets_ref_switch(port, c, int'(view[port].oper_bank), view[port].next_base.sec,
                       int'(view[port].next_base.ns), int'(view[port].next_base.frac),
                       view[port].t_switch.ts.sec, int'(view[port].t_switch.ts.ns),
                       int'(view[port].t_switch.ts.frac), kind, close);
      switch_kind[port][c]  = view[port].next_valid ? ets_window_kind_e'(kind[1:0]) : WIN_NONE;
      switch_close[port][c] = view[port].next_valid ? (REM_W + 1)'(close) : '0;
    end
  endtask

  // Wait until every queued frame has its header
  task automatic drain(string name);
    int busy = 1;
    while (busy) begin
      @(posedge clk);
      busy = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (start_queue[p].size() != 0 || end_queue[p].size() != 0) busy = 1;
      end
      for (int i = 0; i < frame_count; i++) begin
        if (!frames[i].done && !frames[i].aborted) busy = 1;
      end
    end
    repeat (40) @(posedge clk);
    expect_banks_free(name);
  endtask

  // Every bank count returns to zero once the frames are gone, aborted ones
  // included, within the first-bit path of a frame aborted last
  task automatic expect_banks_free(string name);
    int waited = 0;
    while (waited < 100 && !banks_free()) begin
      @(posedge clk);
      waited++;
    end
    if (!banks_free()) begin
      errors++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        $error("%s: port %0d still counts %0d frames in bank 0 and %0d in bank 1", name, p,
               u_dut.bank_count[p][0], u_dut.bank_count[p][1]);
      end
    end
  endtask

  function automatic bit banks_free();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.bank_count[p][0] != '0 || u_dut.bank_count[p][1] != '0 || inflight[p] != '0) return 0;
    end
    return 1;
  endfunction

  // Count the verdicts of frames from a given one on
  task automatic report_verdicts(int first_id);
    int counts[4] = '{0, 0, 0, 0};
    for (int i = first_id; i < frame_count; i++) begin
      if (frames[i].expected.capture.unscheduled) counts[0]++;
      if (frames[i].expected.capture.kinds.gate_closed) counts[1]++;
      if (frames[i].expected.capture.kinds.guard) counts[2]++;
      if (!frames[i].violation) counts[3]++;
    end
    $display("  frames: %0d unscheduled, %0d gate closed, %0d guard, %0d without violation",
             counts[0], counts[1], counts[2], counts[3]);
  endtask

  int passed = 0;
  int failed = 0;

  // Bound assertion failures count as errors of the running case
  int assertion_failures = 0;

  always @(posedge clk) begin
    if (int'(u_dut.u_checker_sva.failures + u_dut.u_checker_last_sva.failures)
        != assertion_failures) begin
      errors += int'(u_dut.u_checker_sva.failures + u_dut.u_checker_last_sva.failures)
              - assertion_failures;
      assertion_failures = int'(u_dut.u_checker_sva.failures + u_dut.u_checker_last_sva.failures);
    end
  end

  task automatic finish_case(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Test cases
  `include "checker_cases.svh"

  initial begin
    rst_n = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_remove[p] = 1'b0;
      next_slot[p] = 0;
      offer_age[p] = 0;
      view[p] = '0;
      cfg_if.port[p] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        switch_kind[p][c]  = WIN_NONE;
        switch_close[p][c] = '0;
      end
    end
    cfg_if.alarm_hold  = 32'd20;
    cfg_if.alarm_clear = '0;
    repeat (PHASE_LATENCY + GATE_LATENCY) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    run_cases();
    $display("alarm latency from end descriptor: min %0d, max %0d, mean %0d cycles (%0d alarms)",
             min_latency, max_latency, latency_count != 0 ? int'(latency_sum / latency_count) : 0,
             latency_count);
    $display("early alarms of error frames: %0d", early_alarms);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "checker unit test failed");
    $finish;
  end

endmodule
