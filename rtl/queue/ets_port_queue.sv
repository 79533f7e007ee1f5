// Port queue

module ets_port_queue
  import ets_pkg::*;
#(
    // PORT only names the instance for its bound checker
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                   clk,
    input  logic                   rst_n,
           ets_time_if.user        master,
    // The guard bands and rx increment in cfg belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ets_port_cfg_t          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   sync_acquired,
           ets_rx_rd_if.queue      rd,
           ets_classify_if.queue   cls,
           ets_merge_port_if.queue mrg,
    output ets_port_state_e        state
);

  localparam int unsigned COUNT_W = REC_SLOT_W + 1;
  localparam int unsigned LINES_W = REC_BUF_ADDR_W + 1;
  localparam int unsigned RES_W = 3;
  localparam int unsigned WORDS_W = 7;
  localparam int unsigned CAPTURED_W = SNAP_W + 1;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned BALANCE_W = 8;
  localparam int unsigned WORDS_PER_LINE = LINE_W / XGMII_W;
  localparam logic [SNAP_W-1:0] SNAP_LOW = SNAP_W'(SNAP_MIN);
  localparam logic [SNAP_W-1:0] SNAP_HIGH = SNAP_W'(SNAP_MAX);

  // Rx side quiet tracking
  typedef enum logic [2:0] {
    QUIET_DISABLE,
    QUIET_WAIT_ACK,
    QUIET_SETTLE,
    QUIET_FORCE,
    QUIET_DONE,
    QUIET_LIVE
  } quiet_state_e;

  // Offer stage toward the classifier
  typedef struct packed {
    ets_start_t            start;
    logic [REC_SLOT_W-1:0] slot;
  } offer_t;

  ets_port_state_e                       state_q;
  quiet_state_e                          quiet_q;

  // Record queue pointers
  logic            [     REC_SLOT_W-1:0] head_slot_q;
  logic            [     REC_SLOT_W-1:0] tail_slot_q;
  logic            [     REC_SLOT_W-1:0] end_slot_q;
  logic            [        COUNT_W-1:0] record_count_q;
  logic            [        COUNT_W-1:0] open_count_q;
  logic            [ REC_BUF_ADDR_W-1:0] line_tail_q;
  logic            [        LINES_W-1:0] used_lines_q;
  logic            [          RES_W-1:0] reserve_q;

  // Per-slot record state
  logic            [ REC_BUF_ADDR_W-1:0] slot_line_q       [REC_QUEUE_DEPTH];
  logic            [          RES_W-1:0] slot_lines_q      [REC_QUEUE_DEPTH];
  logic            [REC_QUEUE_DEPTH-1:0] slot_ready_q;

  // Watermark and activation
  ets_key_t                              watermark_q;
  ets_key_t                              enable_key_q;
  logic            [               31:0] idle_count_q;
  logic                                  timeout;

  // Loss carried into the next record
  logic                                  pending_flag_q;
  logic            [         DROP_W-1:0] pending_drops_q;

  // Frames whose start token left the crossing without their end
  logic signed     [      BALANCE_W-1:0] balance_q;

  // Offer stage
  offer_t                                offer_q           [              2];
  logic            [                1:0] offer_count_q;
  logic            [                1:0] offer_records_q;
  logic            [                1:0] abort_skip_q;

  // End descriptor stage
  logic                                  end_offer_valid_q;
  ets_end_t                              end_offer_q;
  logic            [     REC_SLOT_W-1:0] end_offer_slot_q;

  // End engine
  logic                                  engine_busy_q;
  logic                                  engine_accept_q;
  logic            [        WORDS_W-1:0] words_left_q;
  logic            [        WORDS_W-1:0] words_kept_q;
  logic            [     WORD_IDX_W-1:0] word_index_q;
  logic            [ REC_BUF_ADDR_W-1:0] line_addr_q;
  logic            [         LINE_W-1:0] line_q;
  logic                                  payload_valid_q;
  logic            [ REC_BUF_ADDR_W-1:0] payload_addr_q;
  logic            [         LINE_W-1:0] payload_data_q;

  // Header stage
  logic                                  header_valid_q;
  logic            [ REC_BUF_ADDR_W-1:0] header_addr_q;
  logic            [         LINE_W-1:0] header_data_q;
  logic            [     REC_SLOT_W-1:0] header_slot_q;

  // Record buffer port
  logic                                  buffer_en;
  logic                                  buffer_we;
  logic            [ REC_BUF_ADDR_W-1:0] buffer_addr;
  logic            [         LINE_W-1:0] buffer_wdata;
  logic            [         LINE_W-1:0] buffer_rdata;
  logic                                  read_grant;
  logic                                  read_valid_q;

  // Combinational controls
  logic                                  is_up;
  logic                                  discard_mode;
  logic                                  start_room;
  logic                                  offer_room;
  logic                                  start_accept;
  logic                                  start_discard;
  logic                                  start_pop;
  logic                                  start_is_record;
  logic                                  allocate;
  logic                                  offer_take;
  logic                                  offer_take_record;
  logic                                  merge_pop;
  logic                                  abort_step;
  logic                                  abort_signal;
  logic                                  engine_begin;
  logic            [        WORDS_W-1:0] engine_words;
  logic            [        WORDS_W-1:0] engine_kept;
  logic            [        WORDS_W-1:0] reserved_words;
  logic            [     CAPTURED_W-1:0] captured_wide;
  logic                                  fifos_empty;
  logic                                  settle_blocked;
  logic                                  settle_clean;
  logic            [         DROP_W-1:0] pending_base;
  logic            [           DROP_W:0] pending_wide;
  logic                                  word_pop;
  logic                                  word_last;
  logic                                  line_full;
  logic                                  payload_write;
  logic                                  engine_done;
  logic                                  start_taken;
  logic                                  finish_accept;
  logic                                  finish_discard;
  logic                                  end_offer_take;
  logic                                  force_pop;
  logic                                  crossing_lost;
  logic                                  go_down;
  logic                                  send_disable;
  logic                                  send_enable;
  logic            [          RES_W-1:0] reserve_next;
  logic            [         SNAP_W-1:0] snap_clamped;
  logic            [         DROP_W-1:0] drops_sum;
  logic            [           DROP_W:0] drops_wide;
  logic            [          RES_W-1:0] end_lines;
  ets_key_t                              start_key;
  ets_key_t                              head_key;
  ets_key_t                              next_key;
  logic                                  head_flag;
  ets_rx_cfg_t                           rx_cfg;

  assign is_up = (state_q == PORT_UP);
  assign crossing_lost = rd.rx_reset | ~rd.ready;

  // Clamp the snap length to its legal range
  always_comb begin
    snap_clamped = cfg.snap_len;
    if (cfg.snap_len < SNAP_LOW) begin
      snap_clamped = SNAP_LOW;
    end else if (cfg.snap_len > SNAP_HIGH) begin
      snap_clamped = SNAP_HIGH;
    end
  end

  // Reserve a header line and the payload lines of a full snap
  assign reserve_next = RES_W'(1) + RES_W'((snap_clamped + SNAP_W'(LINE_BYTES - 1)) >> 6);

  // Build the rx configuration
  always_comb begin
    rx_cfg               = '0;
    rx_cfg.enable        = 1'b1;
    rx_cfg.accept_from   = master.now;
    rx_cfg.byte_time     = cfg.byte_time;
    rx_cfg.phy_latency   = cfg.phy_latency;
    rx_cfg.snap_len      = snap_clamped;
    rx_cfg.jabber_limit  = cfg.jabber_limit;
    rx_cfg.pcp_class     = cfg.pcp_class;
    rx_cfg.default_pcp   = cfg.default_pcp;
    rx_cfg.key_mode      = cfg.key_mode;
    rx_cfg.tick_interval = cfg.tick_interval;
  end

  assign fifos_empty = !rd.start_valid && !rd.data_valid && !rd.end_valid;
  assign send_enable = (state_q == PORT_DOWN) && (quiet_q == QUIET_DONE) && cfg.enable &&
      sync_acquired && !crossing_lost && !rd.cfg_busy && fifos_empty && !engine_busy_q &&
      (balance_q == '0);
  assign send_disable = (quiet_q == QUIET_DISABLE) && !is_up && (state_q != PORT_ACTIVATING) &&
      !crossing_lost && !rd.cfg_busy;

  assign rd.cfg_send = send_enable | send_disable;
  assign rd.cfg = send_enable ? rx_cfg : '0;

  // Pop start tokens and ticks
  assign start_key = '{epoch: rd.start.epoch, ts: rd.start.ts};
  assign start_room = (record_count_q != COUNT_W'(REC_QUEUE_DEPTH)) &&
      (used_lines_q + LINES_W'(reserve_q) <= LINES_W'(REC_BUF_LINES));
  assign offer_room = (offer_count_q != 2'd2);
  assign start_is_record = !rd.start.is_tick;
  assign start_accept = is_up && !go_down && rd.start_valid && offer_room &&
      (rd.start.is_tick || start_room);
  assign discard_mode = (state_q == PORT_DOWN || state_q == PORT_DRAINING) &&
      (quiet_q == QUIET_SETTLE || quiet_q == QUIET_DONE || quiet_q == QUIET_DISABLE ||
       quiet_q == QUIET_WAIT_ACK);
  assign start_discard = discard_mode && rd.start_valid;
  assign force_pop = (quiet_q == QUIET_FORCE);
  assign start_pop = start_accept | start_discard | (force_pop & rd.start_valid);
  assign rd.start_pop = start_pop;
  assign allocate = start_accept && start_is_record;

  // Offer to the classifier
  assign cls.start_valid = (offer_count_q != 2'd0);
  assign cls.start = offer_q[0].start;
  assign cls.start_slot = offer_q[0].slot;
  assign offer_take = cls.start_valid && cls.start_take;
  assign offer_take_record = offer_take && !offer_q[0].start.is_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_count_q   <= 2'd0;
      offer_records_q <= 2'd0;
      offer_q[0]      <= '0;
      offer_q[1]      <= '0;
    end else if (is_up && go_down) begin
      offer_count_q   <= 2'd0;
      offer_records_q <= 2'd0;
    end else begin
      // Shift out a taken entry
      if (offer_take) begin
        offer_q[0] <= offer_q[1];
      end

      // Append a popped entry
      if (start_accept) begin
        if (offer_count_q == 2'd0 || (offer_count_q == 2'd1 && offer_take)) begin
          offer_q[0] <= '{start: rd.start, slot: tail_slot_q};
        end else begin
          offer_q[1] <= '{start: rd.start, slot: tail_slot_q};
        end
      end
      offer_count_q   <= offer_count_q + 2'(start_accept) - 2'(offer_take);
      offer_records_q <= offer_records_q + 2'(allocate) - 2'(offer_take_record);
    end
  end

  // Offer end descriptors once their data is stored
  assign cls.end_valid = end_offer_valid_q;
  assign cls.end_desc = end_offer_q;
  assign cls.end_slot = end_offer_slot_q;
  assign end_offer_take = end_offer_valid_q && cls.end_take;

  // Start the end engine on the descriptor at the head
  // Words are taken only for the descriptor at the head of the end FIFO,
  // because the data FIFO carries no frame boundaries and the next frame
  // can already be there.
  assign captured_wide = CAPTURED_W'(rd.end_desc.captured);
  assign engine_words = WORDS_W'((captured_wide + CAPTURED_W'(WORDS_PER_LINE - 1)) >> 3);
  assign reserved_words = WORDS_W'(reserve_q - RES_W'(1)) << 3;
  assign engine_kept = (engine_words > reserved_words) ? reserved_words : engine_words;
  assign engine_begin = !engine_busy_q && rd.end_valid && !crossing_lost &&
      ((is_up && open_count_q != '0) || discard_mode);

  assign line_full = (word_index_q == WORD_IDX_W'(WORDS_PER_LINE - 1));
  assign word_last = (words_left_q == WORDS_W'(1));
  assign word_pop = engine_busy_q && words_left_q != '0 && rd.data_valid &&
      !(payload_valid_q && (line_full || word_last));
  assign rd.data_pop = word_pop | (force_pop & rd.data_valid);
  assign payload_write = payload_valid_q && !header_valid_q;

  // Hold a finished record until the classifier has taken its start token,
  // so an end descriptor never overtakes its own start
  assign start_taken = open_count_q > COUNT_W'(offer_records_q);
  assign engine_done = engine_busy_q && words_left_q == '0 && !payload_valid_q &&
      (!engine_accept_q || !is_up || (!end_offer_valid_q && start_taken));
  assign finish_accept = engine_done && engine_accept_q && is_up;
  assign finish_discard = engine_done && !finish_accept;
  assign rd.end_pop = engine_done | (force_pop & rd.end_valid);

  assign end_lines = RES_W'(1) + RES_W'((captured_wide + CAPTURED_W'(LINE_BYTES - 1)) >> 6);

  // Add the pending loss to the descriptor, saturating
  assign drops_wide = {1'b0, rd.end_desc.drops} + {1'b0, pending_drops_q};
  assign drops_sum = drops_wide[DROP_W] ? '1 : drops_wide[DROP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy_q   <= 1'b0;
      engine_accept_q <= 1'b0;
      words_left_q    <= '0;
      words_kept_q    <= '0;
      word_index_q    <= '0;
      line_addr_q     <= '0;
      line_q          <= '0;
      payload_valid_q <= 1'b0;
      payload_addr_q  <= '0;
      payload_data_q  <= '0;
    end else if (crossing_lost || force_pop) begin
      engine_busy_q   <= 1'b0;
      payload_valid_q <= 1'b0;
    end else begin
      // Take a descriptor
      if (engine_begin) begin
        engine_busy_q   <= 1'b1;
        engine_accept_q <= is_up;
        words_left_q    <= engine_words;
        words_kept_q    <= is_up ? engine_kept : '0;
        word_index_q    <= '0;
        line_addr_q     <= slot_line_q[end_slot_q] + REC_BUF_ADDR_W'(1);
        line_q          <= '0;
      end

      // Pack a word into the line
      if (word_pop) begin
        words_left_q <= words_left_q - WORDS_W'(1);
        line_q[word_index_q*XGMII_W+:XGMII_W] <= rd.data;
        if (words_kept_q != '0) begin
          words_kept_q <= words_kept_q - WORDS_W'(1);
        end
        if (line_full || word_last) begin
          payload_valid_q <= engine_accept_q && is_up && words_kept_q != '0;
          payload_addr_q <= line_addr_q;
          payload_data_q <= line_q;
          payload_data_q[word_index_q*XGMII_W+:XGMII_W] <= rd.data;
          line_q <= '0;
          line_addr_q <= line_addr_q + REC_BUF_ADDR_W'(1);
          word_index_q <= '0;
        end else begin
          word_index_q <= word_index_q + WORD_IDX_W'(1);
        end
      end

      // Retire the line write
      if (payload_write || (payload_valid_q && !is_up)) begin
        payload_valid_q <= 1'b0;
      end

      // Release the descriptor
      if (engine_done) begin
        engine_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_offer_valid_q <= 1'b0;
      end_offer_q       <= '0;
      end_offer_slot_q  <= '0;
    end else begin
      if (end_offer_take) begin
        end_offer_valid_q <= 1'b0;
      end
      if (finish_accept) begin
        end_offer_valid_q <= 1'b1;
        end_offer_q       <= rd.end_desc;
        end_offer_q.drops <= drops_sum;
        end_offer_slot_q  <= end_slot_q;
      end
    end
  end

  // Take records out
  assign merge_pop = mrg.pop && (record_count_q != '0);

  // Remove started records from the youngest, one a cycle
  assign abort_step = (state_q == PORT_DRAINING) && (open_count_q != '0);
  assign abort_signal = abort_step && (abort_skip_q == 2'd0);
  assign cls.abort = abort_signal;
  assign cls.abort_slot = tail_slot_q - REC_SLOT_W'(1);

  // Decide to go down
  assign timeout = (cfg.down_timeout != '0) && (idle_count_q >= cfg.down_timeout);
  assign go_down = !cfg.enable || crossing_lost || timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (!is_up || rd.start_valid) begin
      idle_count_q <= '0;
    end else if (idle_count_q != '1) begin
      idle_count_q <= idle_count_q + 32'd1;
    end
  end

  // Step the port state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= PORT_DOWN;
      watermark_q  <= '0;
      enable_key_q <= '0;
      reserve_q    <= RES_W'(3);
      abort_skip_q <= 2'd0;
    end else begin
      unique case (state_q)
        PORT_DOWN: begin
          if (send_enable) begin
            state_q      <= PORT_ACTIVATING;
            enable_key_q <= master.now;
            reserve_q    <= reserve_next;
          end
        end
        PORT_ACTIVATING: begin
          if (!cfg.enable || crossing_lost) begin
            state_q <= PORT_DOWN;
          end else if (rd.cfg_ack) begin
            state_q     <= PORT_UP;
            watermark_q <= enable_key_q;
          end
        end
        PORT_UP: begin
          if (go_down) begin
            state_q      <= PORT_DRAINING;
            abort_skip_q <= offer_records_q - 2'(offer_take_record);
          end else if (start_accept) begin
            watermark_q <= start_key;
          end
        end
        PORT_DRAINING: begin
          if (abort_step && abort_skip_q != 2'd0) begin
            abort_skip_q <= abort_skip_q - 2'd1;
          end
          if (open_count_q == '0 && record_count_q == '0) begin
            state_q <= PORT_DOWN;
          end
        end
        default: state_q <= PORT_DOWN;
      endcase
    end
  end

  // Track the rx side until it is known to be disabled and idle
  // The acknowledge of the disabling configuration comes only after the
  // front end has applied it and everything written before is visible here,
  // so once the crossing is drained nothing more arrives.
  always_ff @(posedge clk) begin
    if (!rst_n || crossing_lost) begin
      quiet_q <= QUIET_DISABLE;
    end else begin
      unique case (quiet_q)
        QUIET_DISABLE: begin
          if (send_disable) begin
            quiet_q <= QUIET_WAIT_ACK;
          end
        end
        QUIET_WAIT_ACK: begin
          if (rd.cfg_ack) begin
            quiet_q <= QUIET_SETTLE;
          end
        end
        QUIET_SETTLE: begin
          if (settle_blocked) begin
            quiet_q <= settle_clean ? QUIET_DONE : QUIET_FORCE;
          end
        end
        QUIET_FORCE: begin
          if (fifos_empty) begin
            quiet_q <= QUIET_SETTLE;
          end
        end
        QUIET_DONE: begin
          if (send_enable) begin
            quiet_q <= QUIET_LIVE;
          end else if (!fifos_empty) begin
            quiet_q <= QUIET_SETTLE;
          end
        end
        QUIET_LIVE: begin
          if ((state_q == PORT_ACTIVATING && !cfg.enable) || (is_up && go_down)) begin
            quiet_q <= QUIET_DISABLE;
          end
        end
        default: quiet_q <= QUIET_DISABLE;
      endcase
    end
  end

  // Decide when draining can go no further
  // Start tokens always drain, and an end descriptor drains once its data
  // words are there. Pieces left after that belong to no complete frame
  // (an end descriptor short of data words, data words with no descriptor,
  // or a start token or end descriptor without its partner), and a forced
  // flush removes them.
  assign settle_blocked = !rd.start_valid &&
      (engine_busy_q ? (words_left_q != '0 && !rd.data_valid) : !rd.end_valid);
  assign settle_clean = !engine_busy_q && !rd.data_valid && (balance_q == '0);

  // Count frames whose start and end are apart
  always_ff @(posedge clk) begin
    if (!rst_n || crossing_lost || force_pop) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + BALANCE_W'(start_pop && start_is_record) - BALANCE_W'(engine_done);
    end
  end

  // Keep the loss that the next record reports
  assign pending_base = finish_discard ? drops_sum : pending_drops_q;
  assign pending_wide = (DROP_W + 1)'(pending_base) + (DROP_W + 1)'(finish_discard);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_flag_q  <= 1'b1;
      pending_drops_q <= '0;
    end else begin
      if (allocate) begin
        pending_flag_q <= 1'b0;
      end
      if (finish_accept) begin
        pending_drops_q <= '0;
      end
      // Counted losses go into the drop field, and only a reset or a forced
      // flush leaves a loss that no count covers
      if (crossing_lost || force_pop) begin
        pending_flag_q <= 1'b1;
      end
      // An aborted record is counted once, when its end descriptor is
      // discarded, and a reset that loses that descriptor sets the flag
      if (finish_discard) begin
        pending_drops_q <= pending_wide[DROP_W] ? '1 : pending_wide[DROP_W-1:0];
      end
    end
  end

  // Move the record queue pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot_q    <= '0;
      tail_slot_q    <= '0;
      end_slot_q     <= '0;
      record_count_q <= '0;
      open_count_q   <= '0;
      line_tail_q    <= '0;
      used_lines_q   <= '0;
    end else begin
      if (merge_pop) begin
        head_slot_q <= head_slot_q + REC_SLOT_W'(1);
      end
      if (allocate) begin
        tail_slot_q <= tail_slot_q + REC_SLOT_W'(1);
        line_tail_q <= line_tail_q + REC_BUF_ADDR_W'(reserve_q);
      end else if (abort_step) begin
        tail_slot_q <= tail_slot_q - REC_SLOT_W'(1);
        line_tail_q <= line_tail_q - REC_BUF_ADDR_W'(reserve_q);
      end
      if (finish_accept) begin
        end_slot_q <= end_slot_q + REC_SLOT_W'(1);
      end
      record_count_q <= record_count_q + COUNT_W'(allocate) - COUNT_W'(merge_pop) -
          COUNT_W'(abort_step);
      open_count_q <= open_count_q + COUNT_W'(allocate) - COUNT_W'(finish_accept) -
          COUNT_W'(abort_step);
      used_lines_q <= used_lines_q + (allocate ? LINES_W'(reserve_q) : '0) -
          (merge_pop ? LINES_W'(reserve_q) : '0) - (abort_step ? LINES_W'(reserve_q) : '0);
    end
  end

  // Keep per-slot line pointer, line count and ready bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready_q <= '0;
      for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
        slot_line_q[i]  <= '0;
        slot_lines_q[i] <= '0;
      end
    end else begin
      if (allocate) begin
        slot_line_q[tail_slot_q]  <= line_tail_q;
        slot_lines_q[tail_slot_q] <= reserve_q;
        slot_ready_q[tail_slot_q] <= 1'b0;
      end
      if (finish_accept) begin
        slot_lines_q[end_slot_q] <= (end_lines > reserve_q) ? reserve_q : end_lines;
      end
      if (header_valid_q) begin
        slot_ready_q[header_slot_q] <= 1'b1;
      end
      if (merge_pop) begin
        slot_ready_q[head_slot_q] <= 1'b0;
      end
    end
  end

  // Keys of the head records
  ets_port_queue_keys u_keys (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (allocate),
      .write_slot(tail_slot_q),
      .write_key (start_key),
      .write_flag(pending_flag_q),
      .head_slot (head_slot_q),
      .pop       (merge_pop),
      .head_key  (head_key),
      .head_flag (head_flag),
      .next_key  (next_key)
  );

  // Register the header write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
      header_addr_q  <= '0;
      header_data_q  <= '0;
      header_slot_q  <= '0;
    end else begin
      header_valid_q <= cls.hdr_write;
      if (cls.hdr_write) begin
        header_addr_q <= slot_line_q[cls.hdr_slot];
        header_data_q <= cls.hdr_line;
        header_slot_q <= cls.hdr_slot;
      end
    end
  end

  // Share the record buffer port: header, then payload, then merge reads
  assign read_grant = mrg.rd_req && !header_valid_q && !payload_valid_q;
  assign buffer_we = header_valid_q || payload_write;
  assign buffer_en = buffer_we || read_grant;
  assign buffer_addr = header_valid_q ? header_addr_q :
      payload_write ? payload_addr_q : mrg.rd_addr;
  assign buffer_wdata = header_valid_q ? header_data_q : payload_data_q;

  ets_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(REC_BUF_LINES)
  ) u_buffer (
      .clk  (clk),
      .en   (buffer_en),
      .we   (buffer_we),
      .addr (buffer_addr),
      .wdata(buffer_wdata),
      .rdata(buffer_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_grant;
    end
  end

  // Present the port to the merge
  assign mrg.state = state_q;
  assign mrg.watermark = watermark_q;
  assign mrg.head_valid = (record_count_q != '0);
  assign mrg.head_key = head_key;
  assign mrg.head_ready = slot_ready_q[head_slot_q];
  assign mrg.head_line = slot_line_q[head_slot_q];
  assign mrg.head_lines = slot_lines_q[head_slot_q];
  assign mrg.discontinuity = head_flag;
  assign mrg.next_valid = (record_count_q > COUNT_W'(1));
  assign mrg.next_key = next_key;
  assign mrg.rd_gnt = read_grant;
  assign mrg.rd_valid = read_valid_q;
  assign mrg.rd_data = buffer_rdata;

  assign state = state_q;

endmodule
