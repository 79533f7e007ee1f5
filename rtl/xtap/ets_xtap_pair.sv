// Cross-tap pair

module ets_xtap_pair
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings, taken on apply once no frame is in flight
    input  logic          apply,
    input  ets_xtap_cfg_t apply_cfg,
    output ets_xtap_cfg_t cfg,

    // End descriptor granted this cycle
    input logic                      end_valid,
    input logic      [   PORT_W-1:0] end_port,
    input logic                      end_error,
    input ets_xkey_t                 end_key,
    input ets_key_t                  end_time,
    input logic      [ORDINAL_W-1:0] end_ordinal,

    // Times of the two ports
    input ets_time_t now,
    input ets_time_t source_settled,
    input ets_time_t sink_settled,
    input logic      sink_idle,
    input logic      source_down,
    input logic      sink_down,

    // Capture records emitted by the merge
    input logic                 emit_valid,
    input logic [   PORT_W-1:0] emit_port,
    input logic [ORDINAL_W-1:0] emit_ordinal,
    input logic [    SEQ_W-1:0] emit_seq,

    // Ports of the pair must hold their next end descriptor in the next
    // cycle
    output logic busy_next,
    output logic applied,
    output logic applied_next,

    // Latency verdict, a cycle before it is due XTAP_VERDICT_LATENCY cycles
    // after the grant
    output logic verdict_next,

    // Match result, XTAP_LATENCY cycles after the grant
    output logic                result_valid,
    output logic                result_kind,
    output logic [WINDOW_W-1:0] result_latency,
    output logic                untracked,
    output logic [  PORT_W-1:0] untracked_port,
    output logic                untracked_next,
    output logic [  PORT_W-1:0] untracked_port_next,

    // Timeout record, held until taken
    output logic                    timeout_valid,
    input  logic                    timeout_take,
    output logic      [ PORT_W-1:0] timeout_port,
    output logic      [EPOCH_W-1:0] timeout_epoch,
    output ets_time_t               timeout_ts,
    output logic      [  SEQ_W-1:0] timeout_seq,

    output ets_xtap_status_t status
);

  // Frame handled by the pair
  typedef struct packed {
    logic                 sink;
    ets_xkey_t            key;
    logic [EPOCH_W-1:0]   epoch;
    ets_time_t            ts;
    logic [ORDINAL_W-1:0] ordinal;
  } ets_xop_t;

  // Lookup results carried to the commit
  typedef struct packed {
    logic                  ring_full;
    logic                  cand_found;
    logic [RING_IDX_W-1:0] cand_index;
    ets_xloc_t             cand_loc;
    logic                  free_found;
    ets_xloc_t             free_loc;
  } ets_xfind_t;

  // Settings
  ets_xtap_cfg_t pending_cfg;
  logic          apply_pending;
  logic          apply_now;
  logic          flush;

  logic          active;

  assign active = cfg.enable && (cfg.source != cfg.sink);

  // Order of a stamp and a bound
  function automatic logic stamp_before(input ets_time_t stamp, input ets_xbound_t bound);
    return $signed({2'b00, stamp}) < $signed(bound);
  endfunction

  function automatic logic stamp_after(input ets_time_t stamp, input ets_xbound_t bound);
    return $signed({2'b00, stamp}) > $signed(bound);
  endfunction

  // Ring state
  logic       [RING_POS_W-1:0] head_pos;
  logic       [RING_POS_W-1:0] tail_pos;
  logic       [RING_POS_W-1:0] ring_span;
  logic                        ring_empty;
  logic                        head_advance;
  logic                        head_steady;
  (* keep *)logic       [RING_IDX_W-1:0] ring_write_pos;
  (* keep *)logic       [RING_IDX_W-1:0] index_write_pos;
  logic       [RING_DEPTH-1:0] live;
  logic       [RING_DEPTH-1:0] head_row;
  logic       [RING_DEPTH-1:0] tail_row;
  logic       [RING_DEPTH-1:0] match_row;
  logic       [RING_POS_W-1:0] pending_count;
  logic       [          31:0] untracked_count;
  logic       [          31:0] timeout_count;

  // Stage valids
  logic                        valid_0;
  logic                        valid_1;
  logic                        valid_2;
  logic                        valid_3;
  logic                        valid_4;
  logic                        valid_5;
  logic                        valid_6;
  logic                        in_flight;
  ets_xop_t                    op_0;
  ets_xop_t                    op_1;
  ets_xop_t                    op_2;
  ets_xop_t                    op_3;
  ets_xop_t                    op_4;
  ets_xfind_t                  find_2;
  ets_xfind_t                  find_3;
  // The found flags of stage 4 travel on as the verdict's match flag
  // verilator lint_off UNUSEDSIGNAL
  ets_xfind_t                  find_4;
  // verilator lint_on UNUSEDSIGNAL

  // Take the frames of an active pair that carry no error
  assign valid_0 = end_valid && !end_error && active
                && ((end_port == cfg.source) || (end_port == cfg.sink));
  assign op_0 = '{
          sink: (end_port == cfg.sink),
          key: end_key,
          epoch: end_time.epoch,
          ts: end_time.ts,
          ordinal: end_ordinal
      };
  assign in_flight = valid_1 || valid_2 || valid_3 || valid_4;

  // Busy in the next cycle: a frame in stages 1 to 3, or an apply waiting,
  // so the next frame of the pair looks up after the commit in stage 4.
  // The arbiter covers the grant cycle itself with the partner masks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied <= 1'b0;
    end else begin
      applied <= apply_now;
    end
  end

  assign busy_next = valid_0 || valid_1 || valid_2 || apply || (apply_pending && !apply_now);
  assign applied_next = apply_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
      valid_5 <= 1'b0;
      valid_6 <= 1'b0;
    end else begin
      valid_1 <= valid_0;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
      valid_5 <= valid_4;
      valid_6 <= valid_5;
    end
  end

  always_ff @(posedge clk) begin
    op_1   <= op_0;
    op_2   <= op_1;
    op_3   <= op_2;
    op_4   <= op_3;
    find_3 <= find_2;
    find_4 <= find_3;
  end

  // Advance the sink's expiry time at each sink frame's lookup, in take
  // order, and follow the sink's settled time only while no sink frame is
  // between its take and its lookup. A later frame's start token therefore
  // never expires an entry that an earlier sink frame has still to look up.
  ets_time_t sink_expiry;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sink_expiry <= '0;
    end else if (end_valid && (end_port == cfg.sink)) begin
      sink_expiry <= end_time.ts;
    end else if (sink_idle) begin
      sink_expiry <= sink_settled;
    end
  end

  // Times of the two ports, a cycle old, which only delays a release or an
  // expiry by that cycle
  ets_time_t source_time;
  ets_time_t sink_time;

  always_ff @(posedge clk) begin
    source_time <= source_down ? now : source_settled;
    sink_time   <= sink_down ? now : sink_expiry;
  end

  // Entries written at the commit
  ets_xring_t ring_write;
  ets_xkept_t kept_entry;

  assign ring_write.epoch = op_4.epoch;
  assign ring_write.ts    = op_4.ts;
  assign ring_write.loc   = find_4.free_loc;
  assign kept_entry.key   = op_4.key;
  assign kept_entry.ts    = op_4.ts;

  // Index lookup and kept-list lookup
  logic                             insert;
  logic                             match;
  logic                             expire;
  logic                             kept_push;
  logic                             kept_remove;
  logic                             kept_full;
  // The release pulse and the attach state are for the bound assertions
  // verilator lint_off UNUSEDSIGNAL
  logic                             kept_released;
  // verilator lint_on UNUSEDSIGNAL
  logic          [KEPT_COUNT_W-1:0] kept_count;
  logic                             kept_found_3;
  logic          [  KEPT_IDX_W-1:0] kept_index_3;
  logic          [  KEPT_IDX_W-1:0] kept_index_4;
  ets_time_t                        kept_ts_3;
  // The head entry's encoded slot is read by the bound assertions only
  // verilator lint_off UNUSEDSIGNAL
  ets_xring_t                       head_entry;
  // verilator lint_on UNUSEDSIGNAL
  ets_xloc_hot_t                    insert_hot;
  ets_xloc_hot_t                    match_hot;
  ets_xloc_hot_t                    head_hot;
  // Slot occupancy is read by the bound assertions only
  // verilator lint_off UNUSEDSIGNAL
  logic          [BUCKET_SLOTS-1:0] occupied      [NUM_WAYS][NUM_BUCKETS];
  // verilator lint_on UNUSEDSIGNAL

  // Decode the slots of the commit in stage 3, beside find_4
  always_ff @(posedge clk) begin
    insert_hot <= loc_hot(find_3.free_loc);
    match_hot  <= loc_hot(find_3.cand_loc);
  end

  ets_xtap_index u_index (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(valid_0),
      .lookup_key  (op_0.key),
      .head_index  (head_pos[RING_IDX_W-1:0]),
      .match_found (find_2.cand_found),
      .match_index (find_2.cand_index),
      .match_loc   (find_2.cand_loc),
      .free_found  (find_2.free_found),
      .free_loc    (find_2.free_loc),
      .insert      (insert),
      .insert_loc  (find_4.free_loc),
      .insert_hot  (insert_hot),
      .insert_key  (op_4.key),
      .insert_index(index_write_pos),
      .clear_match (match),
      .match_hot   (match_hot),
      .clear_head  (expire),
      .head_hot    (head_hot),
      .flush       (flush),
      .occupied    (occupied)
  );

  // Look up the kept frames a cycle after the grant, from the stage 1 flops,
  // so the checker's take multiplexer ends at a flop here. The kept list
  // does not change while a frame of the pair is in flight, and its result
  // is first needed in stage 3.
  ets_xtap_kept u_kept (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (valid_1 && !op_1.sink),
      .lookup_key   (op_1.key),
      .lookup_ts    (op_1.ts),
      .match_found  (kept_found_3),
      .match_index  (kept_index_3),
      .match_ts     (kept_ts_3),
      .push         (kept_push),
      .push_entry   (kept_entry),
      .remove       (kept_remove),
      .remove_index (kept_index_4),
      .flush        (flush),
      .full         (kept_full),
      .release_allow(!in_flight && !valid_0),
      .source_time  (source_time),
      .released     (kept_released),
      .count        (kept_count)
  );

  always_ff @(posedge clk) begin
    kept_index_4 <= kept_index_3;
  end

  assign find_2.ring_full = ring_span == RING_POS_W'(RING_DEPTH);

  // Ring entries
  logic                        ring_read;
  logic       [RING_IDX_W-1:0] ring_read_index;
  ets_xring_t                  ring_data;
  logic                        op_read;
  logic                        fetch_read;

  assign op_read         = valid_2 && op_2.sink && find_2.cand_found;
  assign ring_read       = op_read || fetch_read;
  assign ring_read_index = op_read ? find_2.cand_index : head_pos[RING_IDX_W-1:0];

  ets_ram_1r1w #(
      .WIDTH($bits(ets_xring_t)),
      .DEPTH(RING_DEPTH)
  ) u_ring (
      .clk    (clk),
      .wr_en  (insert),
      .wr_addr(ring_write_pos),
      .wr_data(ring_write),
      .rd_en  (ring_read),
      .rd_addr(ring_read_index),
      .rd_data(ring_data)
  );

  // Verdict in stage 3: the matched stamp against bounds made from this
  // frame's own stamp in stages 1 and 2, so only compares follow the ring
  // read
  ets_xbounds_t bounds_3;
  ets_time_t    other_ts;
  logic         other_found;
  logic         in_window;
  logic         outside;

  ets_xtap_bounds u_bounds (
      .clk       (clk),
      .sink      (op_1.sink),
      .stamp     (op_1.ts),
      .min_ns    (cfg.min_ns),
      .max_ns    (cfg.max_ns),
      .timeout_ns(cfg.timeout_ns),
      .bounds    (bounds_3)
  );

  assign other_ts = op_3.sink ? ring_data.ts : kept_ts_3;
  assign other_found = op_3.sink ? find_3.cand_found : kept_found_3;
  assign in_window = !stamp_before(other_ts, bounds_3.low) && !stamp_after(other_ts, bounds_3.high);
  assign outside = stamp_before(other_ts, bounds_3.below) || stamp_after(other_ts, bounds_3.above);

  // Register the verdict. The matcher ORs the pairs' next values into its
  // own output flop.
  logic match_ok_4;
  logic outside_4;
  // The registered verdict is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic verdict;
  // verilator lint_on UNUSEDSIGNAL

  assign verdict_next = valid_3 && other_found && in_window && outside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_ok_4 <= 1'b0;
      verdict    <= 1'b0;
    end else begin
      match_ok_4 <= valid_3 && other_found && in_window;
      verdict    <= verdict_next;
    end
  end

  always_ff @(posedge clk) begin
    outside_4 <= outside;
  end

  // Commit in stage 4
  logic sink_match;
  logic source_match;
  logic op_untracked;

  assign sink_match = valid_4 && op_4.sink && match_ok_4;
  assign source_match = valid_4 && !op_4.sink && match_ok_4;
  assign match = sink_match;
  assign kept_remove = source_match;
  assign kept_push = valid_4 && op_4.sink && !sink_match && !kept_full;
  assign insert = valid_4 && !op_4.sink && !source_match && !find_4.ring_full && find_4.free_found;
  assign op_untracked = valid_4 && !sink_match && !source_match && !kept_push && !insert;

  // Latency value for the record, from registered stamps so the ring read
  // ends at a flop, with the result out in stage 7
  logic      sink_4;
  ets_time_t ring_ts_4;
  ets_time_t kept_ts_4;
  ets_time_t own_ts_4;
  ets_time_t source_ts_5;
  ets_time_t sink_ts_5;

  always_ff @(posedge clk) begin
    sink_4      <= op_3.sink;
    ring_ts_4   <= ring_data.ts;
    kept_ts_4   <= kept_ts_3;
    own_ts_4    <= op_3.ts;
    source_ts_5 <= sink_4 ? ring_ts_4 : own_ts_4;
    sink_ts_5   <= sink_4 ? own_ts_4 : kept_ts_4;
  end

  ets_xtap_value u_value (
      .clk       (clk),
      .later     (sink_ts_5),
      .earlier   (source_ts_5),
      .latency_ns(result_latency)
  );

  // Result and untracked event, three cycles after the commit
  logic              violation_5;
  logic              violation_6;
  logic              untracked_5;
  logic              untracked_6;
  logic [PORT_W-1:0] untracked_port_5;
  logic [PORT_W-1:0] untracked_port_6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      violation_5  <= 1'b0;
      violation_6  <= 1'b0;
      untracked_5  <= 1'b0;
      untracked_6  <= 1'b0;
      result_valid <= 1'b0;
      result_kind  <= 1'b0;
      untracked    <= 1'b0;
    end else begin
      violation_5  <= (sink_match || source_match) && outside_4;
      violation_6  <= violation_5;
      untracked_5  <= op_untracked;
      untracked_6  <= untracked_5;
      result_valid <= valid_6;
      result_kind  <= violation_6;
      untracked    <= untracked_6;
    end
  end

  assign untracked_next      = untracked_6;
  assign untracked_port_next = untracked_port_6;

  // Take the port at the commit, because an apply may change the settings
  // in the cycles after it
  always_ff @(posedge clk) begin
    untracked_port_5 <= op_4.sink ? cfg.sink : cfg.source;
    untracked_port_6 <= untracked_port_5;
    untracked_port   <= untracked_port_6;
  end

  // Head entry, fetched whenever the head moves
  logic             head_loaded;
  logic             fetch_pending;
  logic             head_live;
  logic             head_seq_valid;
  logic [SEQ_W-1:0] head_seq;

  assign head_live  = !ring_empty && (|(live & head_row));
  assign fetch_read = !op_read && !head_loaded && !fetch_pending && !ring_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !head_steady) begin
      head_loaded   <= 1'b0;
      fetch_pending <= 1'b0;
    end else if (fetch_pending) begin
      head_loaded   <= 1'b1;
      fetch_pending <= 1'b0;
    end else if (fetch_read) begin
      fetch_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pending) begin
      head_entry <= ring_data;
      head_hot   <= loc_hot(ring_data.loc);
    end
  end

  // Due check of the head against the sink's time; a result counts only
  // for the head it was started on
  logic                       due_start;
  logic                       due_live;
  logic                 [1:0] due_age;
  logic                       due_past;
  logic                       due;

  // The due check needs only the timeout compare
  // verilator lint_off UNUSEDSIGNAL
  ets_xlatency_unused_t       due_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign due_start = head_loaded && head_live && !due_live && head_steady;

  ets_xtap_latency u_due (
      .clk         (clk),
      .later       (sink_time),
      .earlier     (head_entry.ts),
      .min_ns      ('0),
      .max_ns      ('0),
      .timeout_ns  (cfg.timeout_ns),
      .negative    (due_unused.negative),
      .below_min   (due_unused.below_min),
      .above_max   (due_unused.above_max),
      .past_timeout(due_past),
      .latency_ns  (due_unused.latency_ns)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !head_loaded || !head_steady) begin
      due_live <= 1'b0;
      due_age  <= '0;
    end else if (due_start) begin
      due_live <= 1'b1;
      due_age  <= 2'd1;
    end else if (due_live && (due_age != 2'd2)) begin
      due_age <= due_age + 1'b1;
    end else begin
      due_live <= 1'b0;
    end
  end

  // The head may have moved in this cycle, with the check still running on
  // the entry before it
  assign due = due_live && (due_age == 2'd2) && due_past && head_live && head_loaded && head_steady;
  assign expire = due && head_seq_valid && !timeout_valid && !in_flight && !apply_pending;

  // Sequence numbers from the merge
  // verilator lint_off UNUSEDSIGNAL
  logic emit_overflow;
  logic emit_skipped;
  logic [RING_POS_W-1:0] attach_pos;
  // verilator lint_on UNUSEDSIGNAL

  ets_xtap_attach u_attach (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .head_pos      (head_pos),
      .tail_pos      (tail_pos),
      .write_index   (ring_write_pos),
      .insert        (insert),
      .insert_ordinal(op_4.ordinal),
      .emit_valid    (emit_valid && active && (emit_port == cfg.source)),
      .emit_ordinal  (emit_ordinal),
      .emit_seq      (emit_seq),
      .head_seq_valid(head_seq_valid),
      .head_seq      (head_seq),
      .emit_overflow (emit_overflow),
      .emit_skipped  (emit_skipped),
      .attach_pos    (attach_pos)
  );

  // Decode the matched entry in stage 3, so the commit clears its live bit
  // from one flop per entry
  always_ff @(posedge clk) begin
    match_row <= RING_DEPTH'(1) << find_3.cand_index;
  end

  // Ring pointers and live bits. The head passes entries that have left,
  // one a cycle, and moves at once past an entry that expires. Each pointer
  // also keeps its entry as a one-hot row, so no live bit waits on a decode
  // of a position.
  logic head_skip;

  assign head_skip    = !ring_empty && !(|(live & head_row));
  assign head_advance = head_skip || expire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_pos <= '0;
      tail_pos <= '0;
      head_row <= RING_DEPTH'(1);
      tail_row <= RING_DEPTH'(1);
      live     <= '0;
    end else if (flush) begin
      head_pos <= tail_pos;
      head_row <= tail_row;
      live     <= '0;
    end else begin
      if (head_advance) begin
        head_pos <= head_pos + 1'b1;
        head_row <= {head_row[RING_DEPTH-2:0], head_row[RING_DEPTH-1]};
      end
      if (insert) begin
        tail_pos <= tail_pos + 1'b1;
        tail_row <= {tail_row[RING_DEPTH-2:0], tail_row[RING_DEPTH-1]};
      end
      live <= (live | (insert ? tail_row : '0)) & ~(match ? match_row : '0)
          & ~(expire ? head_row : '0);
    end
  end

  // Keep the distance from head to tail, and whether the head stayed at the
  // last edge, in flops, so no compare of the two positions lies on the
  // path to an expiry
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_span <= '0;
    end else if (insert && !head_advance) begin
      ring_span <= ring_span + 1'b1;
    end else if (head_advance && !insert) begin
      ring_span <= ring_span - 1'b1;
    end
  end

  assign ring_empty = ring_span == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_steady <= 1'b1;
    end else if (flush) begin
      head_steady <= ring_empty;
    end else begin
      head_steady <= !head_advance;
    end
  end

  // Copy the tail index for the RAM ports, whose pins would otherwise load
  // the tail flops that the ring logic reads. Each copy loads the tail's
  // next value, and the keep attribute holds the copies apart from the tail
  // flops, which they equal.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_write_pos  <= '0;
      index_write_pos <= '0;
    end else if (insert) begin
      ring_write_pos  <= RING_IDX_W'(tail_pos + 1'b1);
      index_write_pos <= RING_IDX_W'(tail_pos + 1'b1);
    end
  end

  // Timeout record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_valid <= 1'b0;
    end else if (expire) begin
      timeout_valid <= 1'b1;
    end else if (timeout_take) begin
      timeout_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (expire) begin
      timeout_port  <= cfg.source;
      timeout_epoch <= head_entry.epoch;
      timeout_ts    <= head_entry.ts;
      timeout_seq   <= head_seq;
    end
  end

  // Settings and apply
  assign apply_now = apply_pending && !in_flight && !valid_0;
  assign flush     = apply_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '{enable: 1'b0, source: '0, sink: '0, min_ns: '0, max_ns: '1, timeout_ns: '1};
      pending_cfg <= '{
          enable: 1'b0,
          source: '0,
          sink: '0,
          min_ns: '0,
          max_ns: '1,
          timeout_ns: '1
      };
      apply_pending <= 1'b0;
    end else begin
      if (apply) begin
        pending_cfg   <= apply_cfg;
        apply_pending <= 1'b1;
      end else if (apply_now) begin
        apply_pending <= 1'b0;
      end
      if (apply_now) cfg <= pending_cfg;
    end
  end

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count   <= '0;
      untracked_count <= '0;
      timeout_count   <= '0;
    end else begin
      if (flush) begin
        pending_count <= '0;
      end else if (insert && !(match || expire)) begin
        pending_count <= pending_count + 1'b1;
      end else if ((match || expire) && !insert) begin
        pending_count <= pending_count - 1'b1;
      end
      if (op_untracked) untracked_count <= untracked_count + 1'b1;
      if (expire) timeout_count <= timeout_count + 1'b1;
    end
  end

  assign status = '{
          pending: pending_count,
          kept: kept_count,
          untracked: untracked_count,
          timeouts: timeout_count
      };

endmodule
