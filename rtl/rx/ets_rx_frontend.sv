// Receive front end

module ets_rx_frontend
  import ets_pkg::*;
  import ets_rx_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         rx_valid,
    input logic                      [     XGMII_W-1:0] rx_data,
    input logic                      [XGMII_CTRL_W-1:0] rx_ctrl,
          ets_slave_time_if.frontend                    slave,
          ets_rx_wr_if.frontend                         wr
);

  localparam int unsigned START_PEND_W = $clog2(START_FIFO_DEPTH) + 2;
  localparam int unsigned DATA_PEND_W = $clog2(DATA_FIFO_DEPTH) + 2;
  localparam int unsigned END_PEND_W = $clog2(END_FIFO_DEPTH) + 2;
  localparam int unsigned INFLIGHT_W = 4;

  // Start entries a frame can write: its token and a late key item
  localparam int unsigned FRAME_STARTS = 2;

  // A crossing in flush takes nothing, so everything in flight is dropped
  logic clear;
  assign clear = !wr.ready;

  // Configuration, applied at a frame boundary. Byte time and latency are
  // used from the stamp table, which loads them in the same cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  ets_rx_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_pending_q;
  logic cfg_apply;
  logic [SNAP_W-1:0] snap_len;
  logic [LEN_W-1:0] jabber_limit;
  logic [SNAP_WORDS_W-1:0] snap_words;
  logic decode_busy;
  logic start_seen;
  logic boundary;
  logic end_alone;
  logic code_seen;
  logic realign_settled;
  logic [XGMII_W-1:0] realign_carry;
  logic [COUNT_W-1:0] realign_carry_bytes;
  ets_rx_word_t word_p1;

  always_comb begin
    if (cfg_q.snap_len < SNAP_W'(SNAP_MIN)) snap_len = SNAP_W'(SNAP_MIN);
    else if (cfg_q.snap_len > SNAP_W'(SNAP_MAX)) snap_len = SNAP_W'(SNAP_MAX);
    else snap_len = cfg_q.snap_len;
    if (cfg_q.jabber_limit < LEN_W'(MIN_FRAME)) jabber_limit = LEN_W'(MIN_FRAME);
    else jabber_limit = cfg_q.jabber_limit;
    snap_words = SNAP_WORDS_W'((snap_len + SNAP_W'(LANES - 1)) >> LANE_W);
  end

  assign cfg_apply = cfg_pending_q && boundary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_pending_q <= 1'b0;
    end else begin
      if (cfg_apply) cfg_q <= wr.cfg;
      cfg_pending_q <= wr.cfg_update || (cfg_pending_q && !cfg_apply);
    end
  end

  // Decode lanes
  // A disabled port forgets a start seen before the change
  ets_rx_decode u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear || !cfg_q.enable),
      .valid       (rx_valid && cfg_q.enable),
      .data        (rx_data),
      .ctrl        (rx_ctrl),
      .jabber_limit(jabber_limit),
      .word        (word_p1),
      .busy        (decode_busy),
      .start_seen  (start_seen),
      .boundary    (boundary),
      .end_alone   (end_alone),
      .code_seen   (code_seen)
  );

  logic unlocked_p1_q;

  // Sample the lock state with the word. The stamp takes the slave time
  // one stage later, because the counter holds the time of the edge that
  // sampled the word only after that edge.
  always_ff @(posedge clk) begin
    unlocked_p1_q <= slave.unlocked;
  end

  // Count idle ticks
  logic [TICK_W-1:0] tick_count_q;
  logic tick_request_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] inflight_d;
  logic idle;
  logic retire;

  assign idle = cfg_q.enable && !decode_busy && !start_seen && !word_p1.sfd && (inflight_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tick_count_q   <= '0;
      tick_request_q <= 1'b0;
    end else begin
      tick_request_q <= 1'b0;
      if (!idle || cfg_q.tick_interval == '0) begin
        tick_count_q <= '0;
      end else if (tick_count_q + TICK_W'(1) >= cfg_q.tick_interval) begin
        tick_count_q   <= '0;
        tick_request_q <= 1'b1;
      end else begin
        tick_count_q <= tick_count_q + TICK_W'(1);
      end
    end
  end

  assign inflight_d = inflight_q + INFLIGHT_W'(word_p1.sfd) - INFLIGHT_W'(retire);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  // Report an applied configuration once every frame stamped before it has
  // retired and its last entry has reached the crossing. The pulse waits
  // while a newer update is pending, so it always answers the latest one.
  logic applied_wait_q;
  logic [INFLIGHT_W-1:0] older_q;
  logic applied_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_wait_q <= 1'b0;
      older_q <= '0;
      applied_q <= 1'b0;
    end else begin
      applied_q <= 1'b0;
      if (cfg_apply) begin
        applied_wait_q <= 1'b1;
        older_q <= clear ? '0 : inflight_d;
      end else begin
        if (clear) begin
          older_q <= '0;
        end else if (retire && older_q != '0) begin
          older_q <= older_q - INFLIGHT_W'(1);
        end
        if (applied_wait_q && older_q == '0 && !cfg_pending_q && !wr.cfg_update) begin
          applied_wait_q <= 1'b0;
          applied_q <= 1'b1;
        end
      end
    end
  end

  // Stamp the SFD or tick
  ets_key_t stamp;

  ets_rx_stamp u_stamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (cfg_apply),
      .byte_time  (wr.cfg.byte_time),
      .phy_latency(wr.cfg.phy_latency),
      .tick       (tick_request_q),
      .lane       (word_p1.stamp_lane),
      .now        (slave.now),
      .stamp      (stamp)
  );

  // Admit or drop at the SFD
  logic [START_PEND_W-1:0] start_pending_q;
  logic [DATA_PEND_W-1:0] data_pending_q;
  logic [END_PEND_W-1:0] end_pending_q;
  logic [DROP_W-1:0] drops_q;
  logic below;
  logic room;
  logic accept;
  logic tick_push;
  ets_rx_ctx_t ctx_d;
  ets_start_t tick_token;

  logic item_next;
  ets_start_t item;
  logic spare_next;
  logic optional_next;
  logic optional_room;
  logic start_push_q;
  logic spare_q;
  ets_start_t start_q;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic tick_push_q;
  logic item_push;
  /* verilator lint_on UNUSEDSIGNAL */

  logic data_push;
  logic [XGMII_W-1:0] data;
  logic end_push;
  ets_end_t end_desc;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic end_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame losses: starts cancelled before their SFD and frames dropped at
  // the SFD. The count that a frame stamped now takes is a select among
  // sums registered in the previous cycle, so neither the stamp compare nor
  // an adder lies on the way into the frame context. A start cancelled in
  // the SFD word itself (at most one, by an /S/ in lane 0) is added when
  // the end descriptor leaves.
  logic loss_counted_q;
  logic loss_sfd_q;
  logic loss_room_q;
  logic [COUNT_W-1:0] loss_after_q;
  logic [DROP_W-1:0] sum_cancel_q;
  logic [DROP_W-1:0] sum_drop_q;
  logic [COUNT_W:0] cancels;
  logic [DROP_W:0] sum_cancel_wide;
  logic [DROP_W:0] sum_drop_wide;
  logic [DROP_W-1:0] drops_now;

  // Open the accept-from gate for good at the first stamp that passes it.
  // The epoch compare is only valid within seven steps, so a stamp taken
  // after eight more steps would otherwise read as older than T_en.
  logic from_passed_q;
  logic stamp_due;

  assign stamp_due = word_p1.sfd || tick_request_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_apply) begin
      from_passed_q <= 1'b0;
    end else if (stamp_due && !below) begin
      from_passed_q <= 1'b1;
    end
  end

  always_comb begin
    below = !from_passed_q && key_less(stamp, cfg_q.accept_from);
    room = (START_PEND_W'(wr.start_free) >= start_pending_q + START_PEND_W'(FRAME_STARTS)) &&
        (END_PEND_W'(wr.end_free) > end_pending_q) &&
        (DATA_PEND_W'(wr.data_free) >= data_pending_q + DATA_PEND_W'(snap_words));
    accept = word_p1.sfd && !below && room;
    tick_push = tick_request_q && !below && (START_PEND_W'(wr.start_free) > start_pending_q);

    // Keep a next frame's admission free of provisional key items, so they
    // never cost a drop at the SFD
    optional_room = START_PEND_W'(wr.start_free) > start_pending_q + START_PEND_W'(FRAME_STARTS);

    // Pick the count after the previous word's losses
    if (!loss_counted_q) drops_now = drops_q;
    else if (!loss_sfd_q) drops_now = sum_cancel_q;
    else if (loss_room_q) drops_now = DROP_W'(loss_after_q);
    else drops_now = sum_drop_q;

    // Add this word's losses for the next cycle, saturating
    cancels = (COUNT_W + 1)'(word_p1.cancel_before) + (COUNT_W + 1)'(word_p1.cancel_after);
    sum_cancel_wide = {1'b0, drops_now} + (DROP_W + 1)'(cancels);
    sum_drop_wide = {1'b0, drops_now} + (DROP_W + 1)'(cancels + (COUNT_W + 1)'(1));

    ctx_d = '0;
    ctx_d.accept = accept;
    ctx_d.epoch = stamp.epoch;
    ctx_d.ts = stamp.ts;
    ctx_d.unlocked = unlocked_p1_q;
    ctx_d.no_sfd = word_p1.no_sfd;
    ctx_d.drops = drops_now;
    ctx_d.drops_extra = (word_p1.cancel_before != '0);
    ctx_d.snap = snap_len;
    ctx_d.pcp_class = cfg_q.pcp_class;
    ctx_d.default_pcp = cfg_q.default_pcp;
    ctx_d.key_mode = cfg_q.key_mode;
  end

  // Release the unused data reservation when a frame closes
  // The close in a word belongs to the frame stamped in the same word only
  // when the close comes after that SFD. The decoded length fixes the words
  // the frame will push, ceil(min(length, snap) / 8), so the rest of its
  // reservation is returned here rather than with its end descriptor.
  logic open_accept_q;
  logic [SNAP_WORDS_W-1:0] open_words_q;
  logic close_old;
  logic close_new;
  logic [SNAP_WORDS_W-1:0] close_words;
  logic [WORD_IDX_W-1:0] length_words;
  logic [SNAP_WORDS_W-1:0] used_words;
  logic [SNAP_WORDS_W-1:0] admit_words;
  logic [SNAP_WORDS_W-1:0] data_release;
  logic [DATA_PEND_W-1:0] data_kept;
  logic [DATA_PEND_W-1:0] data_admitted;

  always_comb begin
    close_old = word_p1.close && (word_p1.close_first || !word_p1.sfd);
    close_new = word_p1.close && word_p1.sfd && !word_p1.close_first;
    close_words = close_new ? snap_words : open_words_q;
    length_words = WORD_IDX_W'(({1'b0, word_p1.length} + (LEN_W + 1)'(LANES - 1)) >> LANE_W);
    used_words = (length_words < WORD_IDX_W'(close_words)) ? SNAP_WORDS_W'(length_words) :
        close_words;

    // A frame that closes in its own SFD word reserves only what it uses,
    // and the admission only selects between the two sums
    admit_words = close_new ? used_words : snap_words;
    data_release = (close_old && open_accept_q) ? open_words_q - used_words : '0;
    data_kept = data_pending_q - DATA_PEND_W'(wr.data_push) - DATA_PEND_W'(data_release);
    data_admitted = data_kept + DATA_PEND_W'(admit_words);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_accept_q <= 1'b0;
      open_words_q  <= '0;
    end else if (word_p1.sfd) begin
      open_accept_q <= accept && !close_new;
      open_words_q  <= snap_words;
    end else if (close_old) begin
      open_accept_q <= 1'b0;
    end
  end

  // Reserve at admission, release at each push and at the close
  // Take this cycle's pushes and returned entries off the reservation first,
  // so the late admission decision only selects among sums. A provisional
  // key item holds a reservation for the one cycle until its push, because
  // the free count shows the push only a cycle later.
  logic [START_PEND_W-1:0] start_kept;

  assign start_kept = start_pending_q - START_PEND_W'(wr.start_push) - START_PEND_W'(spare_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      start_pending_q <= '0;
      data_pending_q <= '0;
      end_pending_q <= '0;
      drops_q <= '0;
      loss_counted_q <= 1'b0;
      loss_sfd_q <= 1'b0;
      loss_room_q <= 1'b0;
      loss_after_q <= '0;
      sum_cancel_q <= '0;
      sum_drop_q <= '0;
      tick_push_q <= 1'b0;
    end else begin
      if (accept) start_pending_q <= start_kept + START_PEND_W'(FRAME_STARTS);
      else if (tick_push || optional_next) start_pending_q <= start_kept + START_PEND_W'(1);
      else start_pending_q <= start_kept;
      end_pending_q <= end_pending_q + END_PEND_W'(accept) - END_PEND_W'(wr.end_push);
      data_pending_q <= accept ? data_admitted : data_kept;
      drops_q <= drops_now;
      loss_counted_q <= !below;
      loss_sfd_q <= word_p1.sfd;
      loss_room_q <= room;
      loss_after_q <= word_p1.cancel_after;
      sum_cancel_q <= sum_cancel_wide[DROP_W] ? '1 : sum_cancel_wide[DROP_W-1:0];
      sum_drop_q <= sum_drop_wide[DROP_W] ? '1 : sum_drop_wide[DROP_W-1:0];
      tick_push_q <= tick_push;
    end
  end

  always_comb begin
    tick_token = '0;
    tick_token.is_tick = 1'b1;
    tick_token.epoch = stamp.epoch;
    tick_token.ts = stamp.ts;
    tick_token.unlocked = unlocked_p1_q;
  end

  // Realign, check and parse
  ets_rx_entry_t entry;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic realign_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  ets_rx_realign u_realign (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .word       (word_p1),
      .ctx        (ctx_d),
      .entry      (entry),
      .overflow   (realign_overflow),
      .carry      (realign_carry),
      .carry_bytes(realign_carry_bytes),
      .settled    (realign_settled)
  );

  ets_parse_if parse ();

  ets_parser #(
      .PORT(PORT)
  ) u_parser (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .parse(parse.parser)
  );

  ets_rx_capture u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .entry         (entry),
      .end_alone     (end_alone),
      .settled       (realign_settled && !word_p1.valid),
      .carry         (realign_carry),
      .carry_bytes   (realign_carry_bytes),
      .code_seen     (code_seen),
      .parse         (parse.frontend),
      .data_push     (data_push),
      .data          (data),
      .start_push    (item_next),
      .start         (item),
      .start_spare   (spare_next),
      .start_room    (optional_room),
      .start_optional(optional_next),
      .end_push      (end_push),
      .end_desc      (end_desc),
      .end_word      (end_word),
      .retire        (retire)
  );

  // The slave increment is for the synchronizer, not for stamping
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_incr;
  assign unused_incr = ^slave.incr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register start tokens, key items and ticks into one start flop. A tick
  // never meets the others, because it needs an idle port.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      item_push    <= 1'b0;
      start_push_q <= 1'b0;
      spare_q      <= 1'b0;
    end else begin
      item_push    <= item_next;
      start_push_q <= item_next || tick_push;
      spare_q      <= spare_next;
    end
  end

  always_ff @(posedge clk) begin
    start_q <= tick_push ? tick_token : item;
  end

  // Push from flops alone. The crossing drops a push while it is not ready,
  // and the clear empties the pipeline a cycle after ready falls, so ready
  // need not gate the strobes here.
  assign wr.start_push = start_push_q;
  assign wr.start = start_q;
  assign wr.data_push = data_push;
  assign wr.data = data;
  assign wr.end_push = end_push;
  assign wr.end_desc = end_desc;
  assign wr.cfg_applied = applied_q;

  // Report losses and admissions of each word to the crossing, from flops
  // A word below the accept-from time counts nothing, as in the drop count
  // above. The flops follow the crossing's ready rather than the reset, so
  // the word sampled just before an rx reset is still reported on the
  // reset's first edge, and nothing is reported while the crossing flushes.
  logic [SFD_LOST_W-1:0] sfd_lost_q;
  logic sfd_accept_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      sfd_lost_q   <= '0;
      sfd_accept_q <= 1'b0;
    end else begin
      sfd_lost_q   <= below ? '0 : SFD_LOST_W'(cancels) + SFD_LOST_W'(word_p1.sfd && !room);
      sfd_accept_q <= accept;
    end
  end

  assign wr.sfd_lost   = sfd_lost_q;
  assign wr.sfd_accept = sfd_accept_q;

endmodule
