// Statistics

module ets_stats
  import ets_pkg::*;
  import ets_stats_pkg::*;
#(
    parameter int unsigned STREAMS       = NUM_STREAMS,
    parameter int unsigned QUEUE_DEPTH   = 16,
    parameter int unsigned CREDIT_MARGIN = 10
) (
    input logic              clk,
    input logic              rst_n,
          ets_stats_if.stats st,
          ets_regwin_if.unit win
);

  localparam int unsigned HIST_ROWS = STREAMS * BIN_GROUPS;
  localparam int unsigned SWEEP_ROWS = (HIST_ROWS > CLASS_ROWS) ? HIST_ROWS : CLASS_ROWS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_ROWS + 1);
  localparam int unsigned PORT_IDX_W = PORT_W;
  localparam int unsigned CLASS_IDX_W = $clog2(CLASS_ROWS);
  localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned HIST_IDX_W = $clog2(HIST_ROWS);
  localparam int unsigned ACC_W = 16;
  localparam int unsigned TAIL = 6;
  localparam int unsigned TAIL_W = 3;
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1;

  // Slot phase: tables read with phase low and write with phase high
  logic phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  // Frame updates
  ets_stats_frame_t              frame_in;
  ets_stats_frame_t              head;
  logic                          head_valid;
  logic                          frame_go;
  logic                          epoch;
  logic             [FILL_W-1:0] queue_used;

  // Queue part of each port's next drops field, and the part cut off by a
  // reset or flush, which is in DROP_RESET already
  logic             [DROP_W-1:0] queue_part [NUM_PORTS];
  logic             [DROP_W-1:0] cut_part   [NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_part[p] <= '0;
        cut_part[p]   <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (st.queue_drops_valid[p]) begin
          queue_part[p] <= st.queue_drops[p];
        end else if (st.update_valid && (st.update_port == PORT_W'(p))) begin
          queue_part[p] <= '0;
        end
        if (st.queue_cut_valid[p]) begin
          cut_part[p] <= st.queue_cut[p];
        end else if (st.update_valid && (st.update_port == PORT_W'(p))) begin
          cut_part[p] <= '0;
        end
      end
    end
  end

  // Keep the queue's part beside the drops field it belongs to
  always_comb begin
    frame_in.epoch       = epoch;
    frame_in.port        = st.update_port;
    frame_in.tclass      = st.update_class;
    frame_in.length      = st.update_length;
    frame_in.errors      = st.update_errors;
    frame_in.kinds       = st.update_kinds;
    frame_in.drops       = st.update_drops - cut_part[st.update_port];
    frame_in.drops_queue = queue_part[st.update_port];
    frame_in.stream      = st.update_stream_hit && (32'(st.update_stream_id) < STREAMS);
    frame_in.stream_id   = st.update_stream_id;
    frame_in.bin         = st.update_bin;
  end

  ets_stats_queue #(
      .DEPTH (QUEUE_DEPTH),
      .MARGIN(CREDIT_MARGIN)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (st.update_valid),
      .push_frame(frame_in),
      .head_valid(head_valid),
      .head      (head),
      .pop       (frame_go),
      .credit    (st.update_credit),
      .used      (queue_used)
  );

  // Events
  logic                 old_pending;
  logic [NUM_PORTS-1:0] old_ports;
  logic                 prefer_valid;
  logic [   PORT_W-1:0] prefer_port;
  logic                 offer_valid;
  logic [   PORT_W-1:0] offer_port;
  logic                 offer_epoch;
  logic [    ACC_W-1:0] offer_count  [NUM_EVENTS];
  logic                 drain_go;
  logic                 urgent;

  logic [  EVENT_W-1:0] event_add    [ NUM_PORTS] [NUM_EVENTS];

  // Add the ring writer's, the queue's and the matcher's losses to the
  // merge's. The sums stay below 2^EVENT_W, since the merge adds at most 2
  // and a ring writer at most RING_LOST_MAX.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < STATS_EVENTS; e++) begin
        event_add[p][e] = st.event_add[p][e];
      end
      event_add[p][EV_STOPPED] = st.event_add[p][EV_STOPPED] + st.ring_lost[RING_CAPTURE][p];
      event_add[p][EV_VIOLATION] = st.event_add[p][EV_VIOLATION] + st.ring_lost[RING_VIOLATION][p];
      event_add[p][EV_RESET] = st.event_add[p][EV_RESET] + EVENT_W'(st.queue_reset_drop[p]);
      event_add[p][EV_XTAP_UNTRACKED] = EVENT_W'(st.xtap_untracked[p]);
    end
  end

  ets_stats_events #(
      .ACC_W(ACC_W)
  ) u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .epoch       (epoch),
      .event_add   (event_add),
      .old_pending (old_pending),
      .old_ports   (old_ports),
      .prefer_valid(prefer_valid),
      .prefer_port (prefer_port),
      .offer_valid (offer_valid),
      .offer_port  (offer_port),
      .offer_epoch (offer_epoch),
      .offer_count (offer_count),
      .urgent      (urgent),
      .offer_take  (drain_go)
  );

  // Sweep state: the clear after reset, then snapshots
  logic                         clearing;
  logic                         sweeping;
  logic        [   SWEEP_W-1:0] pointer;
  logic                         stepping;
  logic                         sweep_go;
  logic        [    TAIL_W-1:0] tail;
  logic                         snapshot_request;
  logic                         snapshot_done;
  logic                         busy;
  ets_status_e                  snapshot_status;
  logic        [          15:0] snapshot_count;
  logic        [HIST_IDX_W-1:0] head_hist_row;
  logic                         head_cleared;

  assign busy = clearing || sweeping;
  assign stepping = busy && (pointer < SWEEP_W'(SWEEP_ROWS));
  assign head_hist_row = {HIST_IDX_W'(head.stream_id) << GROUP_W} | HIST_IDX_W'(head.bin >> 3);

  // While clearing, an update waits until the sweep has passed its rows.
  // The stream row is cleared again with each of its four bin rows, so the
  // update waits for the last of them.
  assign head_cleared = !clearing || ((pointer >= SWEEP_W'(CLASS_ROWS))
                      && (!head.stream || (pointer > SWEEP_W'(head_hist_row | HIST_IDX_W'(3)))));

  // Slot choice: frames, old events, the sweep, then new events. Counts
  // that grow near the top of the accumulators take turns with frames, so
  // a long run of frames cannot make them overflow.
  //
  // After a flip, every update of the old epoch must reach a row before any
  // update of the new one. Frames of the old epoch go at once, and a frame
  // of the new epoch waits only while its own port has counts of the old
  // epoch, which are then drained first. The sweep and new counts wait for
  // every old frame.
  logic drain_turn;
  logic sweep_port;
  logic head_old;
  logic head_waits;
  logic drain_allowed;

  assign head_old = head_valid && (head.epoch != epoch);
  assign head_waits = head_valid && !head_old && old_ports[head.port];
  assign drain_allowed = offer_valid && !clearing && (old_pending || !head_old);
  assign sweep_port = stepping && !old_pending && !head_old && (pointer < SWEEP_W'(NUM_PORTS));
  assign frame_go = !phase && head_valid && !head_waits && head_cleared
                 && !(drain_turn && urgent && drain_allowed);
  assign sweep_go = !phase && !frame_go && stepping && !old_pending && !head_old;
  assign drain_go = !phase && drain_allowed && !frame_go && !sweep_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_turn <= 1'b0;
    end else if (!phase) begin
      drain_turn <= frame_go;
    end
  end

  // Point the drain at the head's port, from flops a cycle before its slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_valid <= 1'b0;
      prefer_port  <= '0;
    end else begin
      prefer_valid <= head_valid && (head.epoch == epoch);
      prefer_port  <= head.port;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing        <= 1'b1;
      sweeping        <= 1'b0;
      pointer         <= '0;
      tail            <= '0;
      epoch           <= 1'b0;
      snapshot_done   <= 1'b0;
      snapshot_status <= ST_OK;
      snapshot_count  <= '0;
    end else begin
      snapshot_done <= 1'b0;
      if (sweep_go) begin
        pointer <= pointer + 1'b1;
      end
      if (busy && !stepping) begin
        tail <= tail + 1'b1;
        if (tail == TAIL_W'(TAIL)) begin
          tail          <= '0;
          clearing      <= 1'b0;
          sweeping      <= 1'b0;
          snapshot_done <= sweeping;
          if (sweeping) begin
            snapshot_count <= snapshot_count + 1'b1;
          end
        end
      end
      if (snapshot_request) begin
        if (busy) begin
          snapshot_status <= ST_BUSY;
        end else begin
          snapshot_status <= ST_OK;
          epoch           <= !epoch;
          sweeping        <= 1'b1;
          pointer         <= '0;
        end
      end
    end
  end

  // Port table steps: a frame, a port's events, or nothing for the sweep
  logic [PORT_FIELDS*INC_W-1:0] port_step;
  logic                         port_valid;
  logic [       PORT_IDX_W-1:0] port_index;
  logic                         port_epoch;

  always_comb begin
    port_step = '0;
    if (frame_go) begin
      port_step[PORT_FRAMES*INC_W+:INC_W]            = INC_W'(1);
      port_step[PORT_BYTES*INC_W+:INC_W]             = INC_W'(head.length);
      port_step[PORT_ERR_CRC*INC_W+:INC_W]           = INC_W'(head.errors.crc);
      port_step[PORT_ERR_RUNT*INC_W+:INC_W]          = INC_W'(head.errors.runt);
      port_step[PORT_ERR_JABBER*INC_W+:INC_W]        = INC_W'(head.errors.jabber);
      port_step[PORT_ERR_CODE*INC_W+:INC_W]          = INC_W'(head.errors.code);
      port_step[PORT_ERR_NO_SFD*INC_W+:INC_W]        = INC_W'(head.errors.no_sfd);
      port_step[PORT_DROP_SFD*INC_W+:INC_W]          = INC_W'(head.drops - head.drops_queue);
      port_step[PORT_DROP_QUEUE*INC_W+:INC_W]        = INC_W'(head.drops_queue);
      port_step[PORT_VIOL_GATE*INC_W+:INC_W]         = INC_W'(head.kinds.gate_closed);
      port_step[PORT_VIOL_GUARD*INC_W+:INC_W]        = INC_W'(head.kinds.guard);
      port_step[PORT_VIOL_EARLY*INC_W+:INC_W]        = INC_W'(head.kinds.stream_early);
      port_step[PORT_VIOL_LATE*INC_W+:INC_W]         = INC_W'(head.kinds.stream_late);
      port_step[PORT_VIOL_XTAP_LATENCY*INC_W+:INC_W] = INC_W'(head.kinds.xtap_latency);
      port_step[PORT_VIOL_FRAME_ERROR*INC_W+:INC_W]  = INC_W'(head.kinds.frame_error);
    end else if (drain_go) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        port_step[event_field(e)*INC_W+:INC_W] = INC_W'(offer_count[e]);
      end
    end
  end

  assign port_valid = frame_go || drain_go || (sweep_go && (pointer < SWEEP_W'(NUM_PORTS)));

  always_comb begin
    if (frame_go) begin
      port_index = head.port;
      port_epoch = head.epoch;
    end else if (drain_go) begin
      port_index = offer_port;
      port_epoch = offer_epoch;
    end else begin
      port_index = PORT_IDX_W'(pointer);
      port_epoch = epoch;
    end
  end

  // Class table steps
  logic [CLASS_FIELDS*INC_W-1:0] class_step;
  logic                          class_valid;
  logic [       CLASS_IDX_W-1:0] class_index;

  always_comb begin
    class_step = '0;
    if (frame_go) begin
      class_step[CLASS_FRAMES*INC_W+:INC_W] = INC_W'(1);
      class_step[CLASS_BYTES*INC_W+:INC_W]  = INC_W'(head.length);
      class_step[CLASS_GATE*INC_W+:INC_W]   = INC_W'(head.kinds.gate_closed);
      class_step[CLASS_GUARD*INC_W+:INC_W]  = INC_W'(head.kinds.guard);
    end
  end

  assign class_valid = frame_go || (sweep_go && (pointer < SWEEP_W'(CLASS_ROWS)));
  assign class_index = frame_go ? {head.port, head.tclass} : CLASS_IDX_W'(pointer);

  // Stream and histogram steps, always in the same slot
  logic [STREAM_FIELDS*INC_W-1:0] stream_step;
  logic                           stream_valid;
  logic [       STREAM_IDX_W-1:0] stream_index;
  logic [            GROUP_W-1:0] stream_group;
  logic [       BINS_PER_ROW-1:0] hist_step;
  logic [         HIST_IDX_W-1:0] hist_index;
  logic                           hist_copy;
  logic                           stream_frame;

  assign stream_frame = frame_go && head.stream;

  always_comb begin
    stream_step = '0;
    hist_step   = '0;
    if (stream_frame) begin
      stream_step[STREAM_FRAMES*INC_W+:INC_W] = INC_W'(1);
      stream_step[STREAM_BYTES*INC_W+:INC_W] = INC_W'(head.length);
      stream_step[STREAM_IN_WINDOW*INC_W+:INC_W] =
          INC_W'(!head.kinds.stream_early && !head.kinds.stream_late);
      stream_step[STREAM_EARLY*INC_W+:INC_W] = INC_W'(head.kinds.stream_early);
      stream_step[STREAM_LATE*INC_W+:INC_W] = INC_W'(head.kinds.stream_late);
      hist_step[head.bin[2:0]] = 1'b1;
    end
  end

  assign stream_valid = stream_frame || (sweep_go && (pointer < SWEEP_W'(HIST_ROWS)));
  assign stream_index = stream_frame ? STREAM_IDX_W'(head.stream_id) : STREAM_IDX_W'(pointer >> GROUP_W);
  assign stream_group = stream_frame ? head.bin[BIN_IDX_W-1-:GROUP_W] : GROUP_W'(pointer);
  assign hist_index = stream_frame ? head_hist_row : HIST_IDX_W'(pointer);

  // Host reads of the snapshot bank
  logic [              TABLE_W-1:0] select_table;
  logic [            BIN_IDX_W-1:0] select_counter;
  logic [          STREAM_ID_W-1:0] select_index;
  logic                             fetch_request;
  logic                             fetch_pending;
  logic                             fetching;
  logic                             fetch_go;
  logic                             fetch_in_range;
  logic                             fetch_1;
  logic                             fetch_2;
  logic                             fetch_3;
  logic                             fetch_valid_1;
  logic                             fetch_valid_2;
  logic                             fetch_valid_3;
  logic [              TABLE_W-1:0] fetch_table_1;
  logic [              TABLE_W-1:0] fetch_table_2;
  logic [              TABLE_W-1:0] fetch_table_3;
  logic [            BIN_IDX_W-1:0] fetch_counter_1;
  logic [            BIN_IDX_W-1:0] fetch_counter_2;
  logic [            BIN_IDX_W-1:0] fetch_counter_3;
  logic [              COUNT_W-1:0] value;

  logic [  PORT_FIELDS*COUNT_W-1:0] port_fetch;
  logic [ CLASS_FIELDS*COUNT_W-1:0] class_fetch;
  logic [STREAM_FIELDS*COUNT_W-1:0] stream_fetch;
  logic [   BINS_PER_ROW*BIN_W-1:0] hist_fetch;

  always_comb begin
    case (select_table)
      TABLE_W'(TABLE_PORT):
      fetch_in_range = (32'(select_index) < NUM_PORTS) && (32'(select_counter) < PORT_FIELDS);
      TABLE_W'(TABLE_CLASS):
      fetch_in_range = (32'(select_index) < CLASS_ROWS) && (32'(select_counter) < CLASS_FIELDS);
      TABLE_W'(TABLE_STREAM):
      fetch_in_range = (32'(select_index) < STREAMS) && (32'(select_counter) < STREAM_FIELDS);
      default: fetch_in_range = (32'(select_index) < STREAMS);
    endcase
  end

  // Read the snapshot bank in the second cycle of a slot, which copies
  // leave free. A select written while a read is on its way starts a read
  // of its own, and the later value lands last.
  assign fetch_go = fetch_pending && phase;
  assign fetching = fetch_pending || fetch_1 || fetch_2 || fetch_3;

  // Pad the rows to a power of two fields for the counter select
  localparam int unsigned PORT_SELECT_FIELDS = 1 << BIN_IDX_W;
  localparam int unsigned STREAM_SELECT_FIELDS = 8;

  logic [  PORT_SELECT_FIELDS*COUNT_W-1:0] port_fields;
  logic [STREAM_SELECT_FIELDS*COUNT_W-1:0] stream_fields;

  assign port_fields   = (PORT_SELECT_FIELDS * COUNT_W)'(port_fetch);
  assign stream_fields = (STREAM_SELECT_FIELDS * COUNT_W)'(stream_fetch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending <= 1'b0;
      fetch_1       <= 1'b0;
      fetch_2       <= 1'b0;
      fetch_3       <= 1'b0;
      value         <= '0;
    end else begin
      fetch_1 <= fetch_go;
      fetch_2 <= fetch_1;
      fetch_3 <= fetch_2;
      if (fetch_request) begin
        fetch_pending <= 1'b1;
      end else if (fetch_go) begin
        fetch_pending <= 1'b0;
      end
      if (fetch_3) begin
        if (!fetch_valid_3 || clearing) begin
          value <= '0;
        end else begin
          case (fetch_table_3)
            TABLE_W'(TABLE_PORT): value <= port_fields[fetch_counter_3*COUNT_W+:COUNT_W];
            TABLE_W'(TABLE_CLASS): value <= class_fetch[fetch_counter_3[1:0]*COUNT_W+:COUNT_W];
            TABLE_W'(TABLE_STREAM): value <= stream_fields[fetch_counter_3[2:0]*COUNT_W+:COUNT_W];
            default: value <= COUNT_W'(hist_fetch[fetch_counter_3[2:0]*BIN_W+:BIN_W]);
          endcase
        end
      end
    end
  end

  // Carry the selection beside the read
  always_ff @(posedge clk) begin
    fetch_valid_1   <= fetch_in_range;
    fetch_table_1   <= select_table;
    fetch_counter_1 <= select_counter;
    fetch_valid_2   <= fetch_valid_1;
    fetch_table_2   <= fetch_table_1;
    fetch_counter_2 <= fetch_counter_1;
    fetch_valid_3   <= fetch_valid_2;
    fetch_table_3   <= fetch_table_2;
    fetch_counter_3 <= fetch_counter_2;
  end

  // Tables
  logic unused_port_group;
  logic unused_class_group;
  logic unused_hist_group;

  ets_stats_rmw #(
      .ROWS   (NUM_PORTS),
      .FIELDS (PORT_FIELDS),
      .FIELD_W(COUNT_W),
      .STEP_W (INC_W),
      .TAGS   (1)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .req_valid  (port_valid),
      .req_index  (port_index),
      .req_epoch  (port_epoch),
      .req_clear  (sweep_go && clearing),
      .req_step   (port_step),
      .req_group  ('0),
      .copy_in    (1'b0),
      .group_copy (unused_port_group),
      .fetch_valid(fetch_go && (select_table == TABLE_W'(TABLE_PORT))),
      .fetch_index(PORT_IDX_W'(select_index)),
      .fetch_data (port_fetch)
  );

  ets_stats_rmw #(
      .ROWS   (CLASS_ROWS),
      .FIELDS (CLASS_FIELDS),
      .FIELD_W(COUNT_W),
      .STEP_W (INC_W),
      .TAGS   (1)
  ) u_class (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .req_valid  (class_valid),
      .req_index  (class_index),
      .req_epoch  (frame_go ? head.epoch : epoch),
      .req_clear  (sweep_go && clearing),
      .req_step   (class_step),
      .req_group  ('0),
      .copy_in    (1'b0),
      .group_copy (unused_class_group),
      .fetch_valid(fetch_go && (select_table == TABLE_W'(TABLE_CLASS))),
      .fetch_index(CLASS_IDX_W'(select_index)),
      .fetch_data (class_fetch)
  );

  ets_stats_rmw #(
      .ROWS   (STREAMS),
      .FIELDS (STREAM_FIELDS),
      .FIELD_W(COUNT_W),
      .STEP_W (INC_W),
      .TAGS   (1 + BIN_GROUPS)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .req_valid  (stream_valid),
      .req_index  (stream_index),
      .req_epoch  (frame_go ? head.epoch : epoch),
      .req_clear  (sweep_go && clearing),
      .req_step   (stream_step),
      .req_group  (stream_group),
      .copy_in    (1'b0),
      .group_copy (hist_copy),
      .fetch_valid(fetch_go && (select_table == TABLE_W'(TABLE_STREAM))),
      .fetch_index(STREAM_IDX_W'(select_index)),
      .fetch_data (stream_fetch)
  );

  ets_stats_rmw #(
      .ROWS    (HIST_ROWS),
      .FIELDS  (BINS_PER_ROW),
      .FIELD_W (BIN_W),
      .STEP_W  (1),
      .TAGS    (0),
      .SATURATE(1'b1)
  ) u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .req_valid  (stream_valid),
      .req_index  (hist_index),
      .req_epoch  (frame_go ? head.epoch : epoch),
      .req_clear  (sweep_go && clearing),
      .req_step   (hist_step),
      .req_group  ('0),
      .copy_in    (hist_copy),
      .group_copy (unused_hist_group),
      .fetch_valid(fetch_go && (select_table == TABLE_W'(TABLE_HIST))),
      .fetch_index(HIST_IDX_W'({select_index, select_counter[BIN_IDX_W-1-:GROUP_W]})),
      .fetch_data (hist_fetch)
  );

  // Register window
  ets_stats_window #(
      .STREAMS(STREAMS)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .win             (win),
      .snapshot_request(snapshot_request),
      .busy            (busy),
      .snapshot_status (snapshot_status),
      .snapshot_count  (snapshot_count),
      .snapshot_done   (snapshot_done),
      .fetch_request   (fetch_request),
      .select_table    (select_table),
      .select_counter  (select_counter),
      .select_index    (select_index),
      .fetching        (fetching),
      .value           (value)
  );

  // The fill level is watched by the bound checker
  logic unused_fill;

  assign unused_fill = ^{queue_used, unused_port_group, unused_class_group, unused_hist_group};

endmodule
