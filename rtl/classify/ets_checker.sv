// Conformance checker

module ets_checker
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9,
    parameter int unsigned GATE_LATENCY  = 14
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           ets_time_if.user                           time_in,
           ets_cfg_if.classifier                      cfg,
           ets_classify_if.classifier                 cls         [NUM_PORTS],
           ets_phase_if.classifier                    ph,
           ets_gate_if.classifier                     gt,
           ets_stream_if.classifier                   st,
           ets_stats_if.classifier                    stats,
           ets_xtap_if.classifier                     xtap,
    input  ets_window_kind_e                          switch_kind [NUM_PORTS][NUM_CLASSES],
    input  logic                      [      REM_W:0] switch_close[NUM_PORTS][NUM_CLASSES],
    output logic                      [NUM_PORTS-1:0] alarm,
    output ets_key_t                                  classified  [NUM_PORTS],
    output logic                      [NUM_BANKS-1:0] inflight    [NUM_PORTS]
);

  // Heads of the input buffers, flattened
  logic             [ NUM_PORTS-1:0] start_valid;
  logic             [ NUM_PORTS-1:0] start_is_tick;
  logic             [ NUM_PORTS-1:0] start_is_late;
  ets_start_t                        start          [NUM_PORTS];
  ets_key_t                          start_key      [NUM_PORTS];
  logic             [REC_SLOT_W-1:0] start_slot     [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] end_valid;
  ets_end_t                          end_desc       [NUM_PORTS];
  ets_end_t                          end_next       [NUM_PORTS];
  // End slots and context counts are read only by the bound assertions
  // verilator lint_off UNUSEDSIGNAL
  logic             [REC_SLOT_W-1:0] end_slot       [NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL
  logic             [ NUM_PORTS-1:0] abort;
  logic             [REC_SLOT_W-1:0] abort_slot     [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] start_take;
  logic             [ NUM_PORTS-1:0] end_take;
  logic             [ NUM_PORTS-1:0] end_accepting;
  logic             [ NUM_PORTS-1:0] hdr_write;
  logic             [REC_SLOT_W-1:0] hdr_slot       [NUM_PORTS];
  ets_header_line_t                  hdr_line       [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] stats_write;
  ets_header_line_t                  stats_line     [NUM_PORTS];
  logic             [           4:0] stats_bin;

  // Late keys waiting for their lookups, and the contexts they belong to
  logic             [ NUM_PORTS-1:0] key_found;
  logic             [ CTX_IDX_W-1:0] key_found_index[NUM_PORTS];
  logic             [ NUM_PORTS-1:0] pending_lookup;
  logic             [ NUM_PORTS-1:0] pending_mark;
  ets_pending_key_t                  pending        [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] pending_issue;
  logic             [ NUM_PORTS-1:0] mark;
  logic             [ CTX_IDX_W-1:0] mark_index     [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] mark_lookup;
  logic             [ NUM_PORTS-1:0] mark_last;
  logic             [           1:0] mark_tags      [NUM_PORTS];
  logic             [ NUM_PORTS-1:0] mark_ptp;
  // Key items with no token or context are read only by the bound assertions
  // verilator lint_off UNUSEDSIGNAL
  logic             [ NUM_PORTS-1:0] key_orphan;
  // verilator lint_on UNUSEDSIGNAL
  logic                              frame_grant_1;
  logic             [    PORT_W-1:0] grant_port_1;
  ets_ctx_start_t                    grant_start_1;
  logic             [ CTX_IDX_W-1:0] alloc_index    [NUM_PORTS];

  // Register both channels of each port queue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_if
    logic start_ready;
    logic end_ready;
    logic remove_done;
    logic remove_discarded;

    ets_checker_inbox u_inbox (
        .clk             (clk),
        .rst_n           (rst_n),
        .start_in_valid  (cls[p].start_valid),
        .start_in        (cls[p].start),
        .start_in_slot   (cls[p].start_slot),
        .start_in_remove (cls[p].start_remove),
        .start_in_ready  (start_ready),
        .end_in_valid    (cls[p].end_valid),
        .end_in          (cls[p].end_desc),
        .end_in_slot     (cls[p].end_slot),
        .end_in_ready    (end_ready),
        .end_accepting   (end_accepting[p]),
        .start_valid     (start_valid[p]),
        .start           (start[p]),
        .start_slot      (start_slot[p]),
        .start_take      (start_take[p]),
        .end_valid       (end_valid[p]),
        .end_desc        (end_desc[p]),
        .end_slot        (end_slot[p]),
        .end_next        (end_next[p]),
        .end_take        (end_take[p]),
        .retire          (abort[p]),
        .retire_slot     (abort_slot[p]),
        .key_found       (key_found[p]),
        .key_found_index (key_found_index[p]),
        .alloc           (frame_grant_1 && grant_port_1 == PORT_W'(p)),
        .alloc_slot      (grant_start_1.slot),
        .alloc_index     (alloc_index[p]),
        .pending_lookup  (pending_lookup[p]),
        .pending_mark    (pending_mark[p]),
        .pending         (pending[p]),
        .pending_issue   (pending_issue[p]),
        .key_orphan      (key_orphan[p]),
        .mark            (mark[p]),
        .mark_index      (mark_index[p]),
        .mark_lookup     (mark_lookup[p]),
        .mark_last       (mark_last[p]),
        .mark_tags       (mark_tags[p]),
        .mark_ptp        (mark_ptp[p]),
        .remove_done     (remove_done),
        .remove_discarded(remove_discarded)
    );

    assign start_is_tick[p]        = start[p].is_tick;
    assign start_is_late[p]        = start[p].key_late;
    assign start_key[p]            = '{epoch: start[p].epoch, ts: start[p].ts};
    assign cls[p].start_ready      = start_ready;
    assign cls[p].end_ready        = end_ready;
    assign cls[p].remove_done      = remove_done;
    assign cls[p].remove_discarded = remove_discarded;
    assign cls[p].hdr_write        = hdr_write[p];
    assign cls[p].hdr_slot         = hdr_slot[p];
    assign cls[p].hdr_line         = hdr_line[p];
  end

  // Schedule views, flattened. The hold and its time are only checked by
  // the bound assertions, because no start token of a locked port can be
  // stamped at or after a hold's time.
  ets_sched_view_t                 view     [NUM_PORTS];
  // verilator lint_off UNUSEDSIGNAL
  logic            [NUM_PORTS-1:0] hold;
  ets_key_t                        hold_from[NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_view
    assign view[p]      = gt.view[p];
    assign hold[p]      = gt.view[p].hold;
    assign hold_from[p] = gt.view[p].hold_from;
  end

  // Arbitration. Ports that share a cross-tap pair with a granted end
  // descriptor wait in the cycle after the grant, from the matcher's masks.
  logic [   PORT_W-1:0] take_port;
  logic [   PORT_W-1:0] pick_port;
  logic [NUM_PORTS-1:0] xtap_block;
  logic                 end_taken;
  logic                 end_taken_copy;
  logic [NUM_PORTS-1:0] context_room;
  logic [NUM_PORTS-1:0] head_ready;

  // Keep every LOOKUP_RUN-th stream lookup free, for the table's commands.
  // The arbiter decides two cycles ahead of its lookup, a late key one
  // cycle.
  localparam int unsigned RUN_W = $clog2(LOOKUP_RUN);

  logic [RUN_W-1:0] lookup_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_count <= '0;
    end else begin
      lookup_count <= lookup_count + 1'b1;
    end
  end

  ets_checker_arbiter u_arbiter (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_is_tick  (start_is_tick),
      .start_is_late  (start_is_late),
      .end_valid      (end_valid),
      .context_room   (context_room),
      .head_ready     (head_ready & {NUM_PORTS{stats.update_credit}} & ~xtap_block),
      .lookup_reserved(lookup_count == RUN_W'(LOOKUP_RUN - 2)),
      .start_take     (start_take),
      .end_take       (end_take),
      .end_taken      (end_taken),
      .end_taken_copy (end_taken_copy),
      .take_port      (take_port),
      .pick_port      (pick_port)
  );


  // Frame contexts
  logic            [  CYCLE_W-1:0] select_cycle;
  logic            [  CYCLE_W-1:0] context_cycle    [NUM_PORTS] [CTX_DEPTH];
  logic            [    REM_W-1:0] context_remainder[NUM_PORTS] [CTX_DEPTH];
  logic                            stream_key;
  logic                            frame_grant;
  ets_ctx_start_t                  grant_start;
  ets_ctx_t                        head             [NUM_PORTS];
  logic                            sched_write;
  logic            [   PORT_W-1:0] sched_port;
  logic            [CTX_IDX_W-1:0] sched_index;
  ets_ctx_sched_t                  sched;
  logic                            phase_write;
  logic            [   PORT_W-1:0] phase_port;
  logic            [CTX_IDX_W-1:0] phase_index;
  ets_ctx_phase_t                  phase;
  logic                            window_write;
  logic            [   PORT_W-1:0] window_port;
  logic            [CTX_IDX_W-1:0] window_index;
  ets_ctx_window_t                 window;
  logic                            stream_write;
  logic            [   PORT_W-1:0] stream_port;
  logic            [CTX_IDX_W-1:0] stream_index;
  ets_ctx_stream_t                 stream;

  // Grant stage. A take pops its buffer, so every take is a grant.
  logic                            start_grant;
  logic                            end_grant;
  logic                            start_grant_1;
  logic                            end_grant_1;
  ets_key_t                        grant_key_1;

  assign start_grant = |start_take;
  assign end_grant   = |end_take;
  assign frame_grant = start_grant && !start_is_tick[take_port];

  always_comb begin
    grant_start.key_late = start[take_port].key_late;
    grant_start.slot     = start_slot[take_port];
    grant_start.epoch    = start[take_port].epoch;
    grant_start.ts       = start[take_port].ts;
    grant_start.unlocked = start[take_port].unlocked;
    grant_start.tclass   = start[take_port].tclass;
    grant_start.pcp      = start[take_port].pcp;
    grant_start.vid      = start[take_port].vid;
    grant_start.tags     = start[take_port].tags;
    grant_start.ptp      = start[take_port].ptp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_grant_1 <= 1'b0;
      frame_grant_1 <= 1'b0;
      end_grant_1   <= 1'b0;
    end else begin
      start_grant_1 <= start_grant;
      frame_grant_1 <= frame_grant;
      end_grant_1   <= end_grant;
    end
  end

  always_ff @(posedge clk) begin
    grant_port_1  <= take_port;
    grant_start_1 <= grant_start;
    grant_key_1   <= start_key[take_port];
  end

  // Classified time of each port, a cycle after the take
  ets_key_t classified_key[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        classified_key[p] <= '0;
      end
    end else if (start_grant_1) begin
      classified_key[grant_port_1] <= grant_key_1;
    end
  end

  // Outputs to other units are held inverted in flops of their own, so
  // each is driven by a flop's inverting output alone. These flops are
  // kept, because synthesis would otherwise join them with the equal flops
  // that this unit reads.
  (* keep *) ets_key_t classified_n[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        classified_n[p] <= '1;
      end
    end else if (start_grant_1) begin
      classified_n[grant_port_1] <= ~grant_key_1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_classified
    assign classified[p] = ~classified_n[p];
  end

  logic           [  CTX_IDX_W:0] context_used      [NUM_PORTS];
  // Busy contexts and pending last-bit paths are read only by the bound
  // assertions
  // verilator lint_off UNUSEDSIGNAL
  logic           [NUM_PORTS-1:0] context_busy;
  logic           [NUM_PORTS-1:0] last_pending;
  // verilator lint_on UNUSEDSIGNAL
  logic           [NUM_PORTS-1:0] context_drop;
  logic           [NUM_PORTS-1:0] context_drop_bank;

  // First bits kept for a commit that shows while frames are in flight
  logic                           first_bit_write;
  logic           [   PORT_W-1:0] first_bit_port;
  logic           [CTX_IDX_W-1:0] first_bit_index;
  ets_ctx_first_t                 first_bit;
  ets_ctx_first_t                 first_records     [NUM_PORTS] [CTX_DEPTH];
  logic           [NUM_PORTS-1:0] switch_mark;
  logic                           latch_write;
  logic           [   PORT_W-1:0] latch_port;
  logic           [CTX_IDX_W-1:0] latch_index;
  logic signed    [  LIMIT_W-1:0] latch_crossing;
  logic signed    [  LIMIT_W-1:0] latch_past;
  // Owed contexts and waiting commits are read only by the bound assertions
  // verilator lint_off UNUSEDSIGNAL
  logic           [CTX_DEPTH-1:0] context_waiting   [NUM_PORTS];
  logic           [NUM_PORTS-1:0] switch_requests;
  logic           [NUM_PORTS-1:0] head_owed;
  ets_ctx_first_t                 head_first        [NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_context

    ets_checker_context u_context (
        .clk              (clk),
        .rst_n            (rst_n),
        .alloc            (frame_grant_1 && grant_port_1 == PORT_W'(p)),
        .alloc_start      (grant_start_1),
        .alloc_index      (alloc_index[p]),
        .has_room         (context_room[p]),
        .sched_write      (sched_write && sched_port == PORT_W'(p)),
        .sched_index      (sched_index),
        .sched            (sched),
        .phase_write      (phase_write && phase_port == PORT_W'(p)),
        .phase_index      (phase_index),
        .phase            (phase),
        .window_write     (window_write && window_port == PORT_W'(p)),
        .window_index     (window_index),
        .window           (window),
        .stream_write     (stream_write && stream_port == PORT_W'(p)),
        .stream_index     (stream_index),
        .stream           (stream),
        .first_write      (first_bit_write && first_bit_port == PORT_W'(p)),
        .first_index      (first_bit_index),
        .first            (first_bit),
        .first_cycle      (select_cycle),
        .stream_key       (stream_key),
        .mark             (mark[p]),
        .mark_index       (mark_index[p]),
        .mark_lookup      (mark_lookup[p]),
        .mark_final       (mark_last[p]),
        .mark_tags        (mark_tags[p]),
        .mark_ptp         (mark_ptp[p]),
        .find_slot        (cls[p].start_slot),
        .find_hit         (key_found[p]),
        .find_index       (key_found_index[p]),
        .context_cycle    (context_cycle[p]),
        .context_remainder(context_remainder[p]),
        .switch_mark      (switch_mark[p]),
        .latch_write      (latch_write && latch_port == PORT_W'(p)),
        .latch_index      (latch_index),
        .latch_crossing   (latch_crossing),
        .latch_past       (latch_past),
        .first_record     (first_records[p]),
        .waiting          (context_waiting[p]),
        .head_owed        (head_owed[p]),
        .head_first       (head_first[p]),
        .head_ready       (head_ready[p]),
        .head             (head[p]),
        .release_head     (end_grant_1 && grant_port_1 == PORT_W'(p)),
        .abort            (abort[p]),
        .abort_slot       (abort_slot[p]),
        .busy             (context_busy[p]),
        .used             (context_used[p]),
        .drop             (context_drop[p]),
        .drop_bank        (context_drop_bank[p])
    );
  end

  // First-bit path
  logic                           start_query_valid;
  logic [             PORT_W-1:0] start_query_port;
  logic                           start_query_bank;
  logic [          ELAPSED_W-1:0] start_query_elapsed;
  logic                           first_valid;
  logic                           first_issue;
  logic [NUM_CLASSES*GUARD_W-1:0] guard_band          [NUM_PORTS];
  logic [          NUM_PORTS-1:0] choosing;
  logic                           claim_valid;
  logic [             PORT_W-1:0] claim_port;
  logic                           claim_bank;
  logic [        BYTE_TIME_W-1:0] byte_time           [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_guard
    assign guard_band[p] = cfg.port[p].guard;
    assign byte_time[p]  = cfg.port[p].byte_time;
  end

  ets_checker_first #(
      .PHASE_LATENCY(PHASE_LATENCY),
      .GATE_LATENCY (GATE_LATENCY)
  ) u_first (
      .clk             (clk),
      .rst_n           (rst_n),
      .take_port       (take_port),
      .start_grant     (frame_grant_1),
      .start_port      (grant_port_1),
      .start_index     (alloc_index[grant_port_1]),
      .start_class     (grant_start_1.tclass),
      .start_key       (grant_key_1),
      .guard_band      (guard_band),
      .byte_time       (byte_time),
      .view            (view),
      .switch_kind     (switch_kind),
      .switch_close    (switch_close),
      .step            (time_in.step),
      .step_offset     (time_in.step_offset),
      .query_valid     (start_query_valid),
      .query_port      (start_query_port),
      .query_bank      (start_query_bank),
      .query_elapsed   (start_query_elapsed),
      .result_quotient (ph.result_quotient),
      .result_remainder(ph.result_remainder),
      .first_valid     (first_valid),
      .first_issue     (first_issue),
      .first_port      (gt.first_port),
      .first_bank      (gt.first_bank),
      .first_class     (gt.first_class),
      .first_remainder (gt.first_remainder),
      .gate_entry      (gt.result_entry),
      .gate_bit        (gt.result_gate),
      .gate_kind       (gt.result_kind),
      .gate_open       (gt.result_open),
      .gate_close      (gt.result_close),
      .sched_write     (sched_write),
      .sched_port      (sched_port),
      .sched_index     (sched_index),
      .sched           (sched),
      .phase_write     (phase_write),
      .phase_port      (phase_port),
      .phase_index     (phase_index),
      .phase           (phase),
      .window_write    (window_write),
      .window_port     (window_port),
      .window_index    (window_index),
      .window          (window),
      .first_bit_write (first_bit_write),
      .first_bit_port  (first_bit_port),
      .first_bit_index (first_bit_index),
      .first_bit       (first_bit),
      .cycle           (select_cycle),
      .choosing        (choosing),
      .claim_valid     (claim_valid),
      .claim_port      (claim_port),
      .claim_bank      (claim_bank)
  );

  // Switch limits of frames taken before their port's commit showed
  ets_checker_switch u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .view          (view),
      .switch_kind   (switch_kind),
      .switch_close  (switch_close),
      .step          (time_in.step),
      .step_offset   (time_in.step_offset),
      .first_record  (first_records),
      .mark          (switch_mark),
      .latch_write   (latch_write),
      .latch_port    (latch_port),
      .latch_index   (latch_index),
      .latch_crossing(latch_crossing),
      .latch_past    (latch_past),
      .waiting_ports (switch_requests)
  );

  // Stream lookups: a start token's in the cycle after its take, unless
  // its key comes late, and a late key's in a cycle that no start token's
  // lookup takes and that is not kept free. A repeated final key needs no
  // lookup and marks its context at once.
  logic [    TAG_W-1:0] stream_tag;
  logic                 start_lookup;
  logic                 start_lookup_next;
  logic                 key_lookup;
  logic                 key_issue;
  logic [   PORT_W-1:0] key_pick;
  logic [   PORT_W-1:0] key_pointer;
  logic [   PORT_W-1:0] key_port;
  logic [CTX_IDX_W-1:0] key_index;

  assign start_lookup_next = frame_grant && !start[take_port].key_late;

  // Pick a waiting key, round robin from the port after the last one
  always_comb begin
    logic found;
    found    = 1'b0;
    key_pick = key_pointer;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!found && pending_lookup[PORT_W'(key_pointer+PORT_W'(i))]) begin
        found    = 1'b1;
        key_pick = PORT_W'(key_pointer + PORT_W'(i));
      end
    end
    key_issue = found && !start_lookup_next && lookup_count != RUN_W'(LOOKUP_RUN - 1);
  end

  always_comb begin
    pending_issue = pending_mark;
    if (key_issue) pending_issue[key_pick] = 1'b1;
  end

  logic lookup_issued;
  logic lookup_next;

  assign lookup_next = start_lookup_next || key_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_lookup  <= 1'b0;
      key_lookup    <= 1'b0;
      lookup_issued <= 1'b0;
      key_pointer   <= '0;
    end else begin
      start_lookup  <= start_lookup_next;
      key_lookup    <= key_issue;
      lookup_issued <= lookup_next;
      if (key_issue) key_pointer <= key_pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    key_port  <= key_pick;
    key_index <= pending[key_pick].index;
  end

  logic [TAG_W-1:0] stream_tag_next;

  assign stream_tag_next = lookup_issued ? stream_tag + 1'b1 : stream_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_tag <= '0;
    end else begin
      stream_tag <= stream_tag_next;
    end
  end

  // Hold the lookup outputs inverted in flops of their own
  (* keep *) logic lookup_valid_n;
  (* keep *) ets_stream_key_t lookup_key_n;
  (* keep *) logic [TAG_W-1:0] stream_tag_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_n <= 1'b1;
      stream_tag_n   <= '1;
    end else begin
      lookup_valid_n <= !lookup_next;
      stream_tag_n   <= ~stream_tag_next;
    end
  end

  always_ff @(posedge clk) begin
    lookup_key_n <= ~(start_lookup_next ? start[take_port].key : pending[key_pick].key);
  end

  assign st.lookup_valid = !lookup_valid_n;
  assign st.lookup_key   = ~lookup_key_n;
  assign st.lookup_tag   = ~stream_tag_n;

  ets_checker_stream #(
      .PHASE_LATENCY(PHASE_LATENCY)
  ) u_stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_grant      (start_lookup),
      .start_port       (grant_port_1),
      .start_index      (alloc_index[grant_port_1]),
      .key_grant        (key_lookup),
      .key_port         (key_port),
      .key_index        (key_index),
      .context_cycle    (context_cycle),
      .context_remainder(context_remainder),
      .lookup_hit       (st.result_hit),
      .lookup_id        (st.result_id),
      .lookup_offset    (st.result_offset),
      .lookup_length    (st.result_length),
      .lookup_bin_shift (st.result_bin_shift),
      .cycle            (select_cycle),
      .remainder        (phase.remainder),
      .stream_write     (stream_write),
      .stream_port      (stream_port),
      .stream_index     (stream_index),
      .stream           (stream),
      .stream_key       (stream_key)
  );

  // End path
  logic [NUM_PORTS-1:0] violation;
  logic                 last_query_valid;
  logic [   PORT_W-1:0] last_query_port;
  logic                 last_query_bank;
  logic [ELAPSED_W-1:0] last_query_elapsed;
  logic                 last_lookup_valid;
  logic                 last_lookup_issue;
  logic                 retire_valid;
  logic [   PORT_W-1:0] retire_port;
  logic                 retire_bank;

  ets_checker_end #(
      .PHASE_LATENCY(PHASE_LATENCY),
      .GATE_LATENCY (GATE_LATENCY)
  ) u_end (
      .clk                  (clk),
      .rst_n                (rst_n),
      .end_grant            (end_grant),
      .end_port             (take_port),
      .end_desc             (end_desc[take_port]),
      .start_context        (head[take_port]),
      .byte_time            (cfg.port[take_port].byte_time),
      .xtap_verdict         (xtap.verdict),
      .xtap_result          (xtap.result),
      .last_query_valid     (last_query_valid),
      .last_query_port      (last_query_port),
      .last_query_bank      (last_query_bank),
      .last_query_elapsed   (last_query_elapsed),
      .last_result_remainder(ph.result_remainder),
      .last_lookup_valid    (last_lookup_valid),
      .last_lookup_issue    (last_lookup_issue),
      .last_lookup_port     (gt.last_port),
      .last_lookup_bank     (gt.last_bank),
      .last_lookup_class    (gt.last_class),
      .last_lookup_remainder(gt.last_remainder),
      .last_result_entry    (gt.result_entry),
      .last_result_kind     (gt.result_kind),
      .last_result_close    (gt.result_close),
      .last_pending         (last_pending),
      .retire_valid         (retire_valid),
      .retire_port          (retire_port),
      .retire_bank          (retire_bank),
      .stats_write          (stats_write),
      .stats_line           (stats_line),
      .stats_bin            (stats_bin),
      .hdr_write            (hdr_write),
      .hdr_slot             (hdr_slot),
      .hdr_line             (hdr_line),
      .violation            (violation)
  );

  // Count frames in flight per port and bank, from the bank choice to the
  // last-bit result, or to the drop of an aborted context
  // verilator lint_off UNUSEDSIGNAL
  logic [5:0] bank_count[NUM_PORTS][NUM_BANKS];
  // verilator lint_on UNUSEDSIGNAL

  ets_checker_bank #(
      .COUNT_W(6)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .choosing    (choosing),
      .claim_valid (claim_valid),
      .claim_port  (claim_port),
      .claim_bank  (claim_bank),
      .retire_valid(retire_valid),
      .retire_port (retire_port),
      .retire_bank (retire_bank),
      .drop        (context_drop),
      .drop_bank   (context_drop_bank),
      .count       (bank_count),
      .inflight    (inflight)
  );

  // First-bit and last-bit queries come at the same distance from their
  // takes, so at most one of each pair is valid in a cycle. Queries and
  // lookups carry a running count as their tag.
  logic [TAG_W-1:0] phase_tag;
  logic [TAG_W-1:0] first_tag;
  logic [TAG_W-1:0] last_tag;

  logic [TAG_W-1:0] phase_tag_next;
  logic [TAG_W-1:0] first_tag_next;
  logic [TAG_W-1:0] last_tag_next;

  assign ph.query_valid   = start_query_valid || last_query_valid;
  assign ph.query_port    = last_query_valid ? last_query_port : start_query_port;
  assign ph.query_bank    = last_query_valid ? last_query_bank : start_query_bank;
  assign ph.query_elapsed = last_query_valid ? last_query_elapsed : start_query_elapsed;
  assign gt.first_valid   = first_valid;
  assign gt.last_valid    = last_lookup_valid;

  assign phase_tag_next   = ph.query_valid ? phase_tag + 1'b1 : phase_tag;
  assign first_tag_next   = first_issue ? first_tag + 1'b1 : first_tag;
  assign last_tag_next    = last_lookup_issue ? last_tag + 1'b1 : last_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_tag <= '0;
      first_tag <= '0;
      last_tag  <= '0;
    end else begin
      phase_tag <= phase_tag_next;
      first_tag <= first_tag_next;
      last_tag  <= last_tag_next;
    end
  end

  // Hold the tags inverted in flops of their own
  (* keep *)logic [TAG_W-1:0] phase_tag_n;
  (* keep *)logic [TAG_W-1:0] first_tag_n;
  (* keep *)logic [TAG_W-1:0] last_tag_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_tag_n <= '1;
      first_tag_n <= '1;
      last_tag_n  <= '1;
    end else begin
      phase_tag_n <= ~phase_tag_next;
      first_tag_n <= ~first_tag_next;
      last_tag_n  <= ~last_tag_next;
    end
  end

  assign ph.query_tag = ~phase_tag_n;
  assign gt.first_tag = ~first_tag_n;
  assign gt.last_tag  = ~last_tag_n;

  // Raise the alarm of an end descriptor with error flags two cycles after
  // its first offer, without its context, because a runt's verdict would
  // otherwise follow the whole first-bit path of a token written with its
  // end. Its verdict writes the alarm again later.
  logic [NUM_PORTS-1:0] end_offer;
  logic [NUM_PORTS-1:0] end_offer_ready;
  logic [NUM_PORTS-1:0] end_offer_error;
  logic [NUM_PORTS-1:0] end_offer_held;
  logic [NUM_PORTS-1:0] early_error;
  logic [NUM_PORTS-1:0] alarm_write;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_early_error
    assign end_offer[p]       = cls[p].end_valid;
    assign end_offer_ready[p] = end_accepting[p];
    assign end_offer_error[p] = |cls[p].end_desc.errors;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_offer_held <= '0;
      early_error    <= '0;
    end else begin
      end_offer_held <= end_offer & ~end_offer_ready;
      early_error    <= end_offer & ~end_offer_held & end_offer_error;
    end
  end

  assign alarm_write = violation | early_error;

  // Alarms
  logic [NUM_PORTS-1:0] alarm_line;
  logic [NUM_PORTS-1:0] alarm_state;

  ets_checker_alarm u_alarm (
      .clk      (clk),
      .rst_n    (rst_n),
      .violation(alarm_write),
      .hold     (cfg.alarm_hold),
      .clear    (cfg.alarm_clear),
      .alarm    (alarm_line),
      .state    (alarm_state)
  );

  // Only the alarm pins are held low through a reset. The other outputs
  // leave their flops directly, because every unit they reach is reset in
  // the same cycle.
  assign alarm           = alarm_line & {NUM_PORTS{rst_n}};
  assign cfg.alarm_state = alarm_state;

  // Hold partner ports of a granted end descriptor. End offers are never
  // withdrawn, so the take flops alone mark a grant, which keeps the offers
  // off this path into the arbiter.
  assign xtap_block      = xtap.end_block | (end_taken ? xtap.partners[take_port] : '0);

  // Register the end fields for the cross-tap matcher at the pick, so
  // they leave flops in the take cycle. The picked port's descriptor and
  // oldest context both stay in place until its take.
  // Reduce each port's error flags ahead of the select, off the pick path
  logic [NUM_PORTS-1:0] end_next_error;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_end_error
    assign end_next_error[p] = |end_next[p].errors;
  end

  // The port copy is loaded in every cycle, unlike take_port, so synthesis
  // keeps it apart from take_port and its large fan-out in this unit. The
  // fields are held inverted, as every output to another unit is.
  (* keep *) logic [PORT_W-1:0] end_port_n;
  (* keep *) logic [SIG_W-1:0] end_signature_n;
  (* keep *) logic [LEN_W-1:0] end_length_n;
  (* keep *) logic end_error_n;
  (* keep *) ets_key_t end_key_n;

  always_ff @(posedge clk) begin
    end_port_n      <= ~pick_port;
    end_signature_n <= ~end_next[pick_port].signature;
    end_length_n    <= ~end_next[pick_port].sig_length;
    end_error_n     <= !end_next_error[pick_port];
    end_key_n       <= ~{head[pick_port].start.epoch, head[pick_port].start.ts};
  end

  assign xtap.end_port      = ~end_port_n;
  assign xtap.end_signature = ~end_signature_n;
  assign xtap.end_length    = ~end_length_n;
  assign xtap.end_error     = !end_error_n;
  assign xtap.end_key       = ~end_key_n;

  // End descriptors to the cross-tap matcher, in the cycle of their grant
  assign xtap.end_valid     = end_taken_copy;

  // Settled time of each port: its oldest frame between start token and
  // end descriptor, or its classified time
  (* keep *) ets_key_t settled_n[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        settled_n[p] <= '1;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (context_used[p] != '0) begin
          settled_n[p] <= ~{head[p].start.epoch, head[p].start.ts};
        end else begin
          settled_n[p] <= ~classified_key[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_settled
    assign xtap.settled[p] = ~settled_n[p];
  end

  // Ports with no frame in a context. A frame's context is released a cycle
  // after its end grant, when its end descriptor is already with the
  // matcher, so a port shows idle only once its last frame has been looked up.
  (* keep *) logic [NUM_PORTS-1:0] idle_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_n <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        idle_n[p] <= (context_used[p] != '0);
      end
    end
  end

  assign xtap.idle = ~idle_n;

  // Statistics update per header line
  ets_checker_stats u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .hdr_write (stats_write),
      .hdr_line  (stats_line),
      .stream_bin(stats_bin),
      .st        (stats)
  );

endmodule
