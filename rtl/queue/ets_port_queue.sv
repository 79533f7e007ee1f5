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
    input  ets_port_cfg_t          cfg,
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
  localparam int unsigned BALANCE_W = 8;
  localparam int unsigned DROP_HALF_W = DROP_W / 2;
  localparam int unsigned HEAD_COPIES = 3;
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

  // Registered inputs
  // The port configuration is static while the port is up, and the
  // crossing state is only acted on a cycle later, so both enter through
  // flops to keep port-to-port paths out of the unit.
  // The guard bands and rx increment belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  ets_port_cfg_t                         cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  crossing_lost_q;
  logic                                  timeout_q;
  logic                                  idle_clear_q;

  // Configuration sent to the rx domain
  logic                                  cfg_send_q;
  ets_rx_cfg_t                           cfg_out_q;

  // Record queue pointers
  logic            [     REC_SLOT_W-1:0] head_slot_q;
  logic                                  pop_lines_q;
  logic            [REC_QUEUE_DEPTH-1:0] end_onehot_q;
  logic            [     REC_SLOT_W-1:0] tail_slot_q;
  logic            [     REC_SLOT_W-1:0] tail_prev_q;
  logic            [REC_QUEUE_DEPTH-1:0] tail_onehot_q;
  logic            [     REC_SLOT_W-1:0] end_slot_q;
  logic            [        COUNT_W-1:0] record_count_q;
  logic            [        COUNT_W-1:0] open_count_q;
  logic            [ REC_BUF_ADDR_W-1:0] line_tail_q;
  logic                                  allocated_q;
  logic            [        LINES_W-1:0] used_lines_q;
  logic            [          RES_W-1:0] reserve_q;

  // Per-slot record state
  logic            [ REC_BUF_ADDR_W-1:0] slot_line_q       [REC_QUEUE_DEPTH];
  logic            [          RES_W-1:0] slot_lines_q      [REC_QUEUE_DEPTH];
  logic            [REC_QUEUE_DEPTH-1:0] slot_ready_q;

  // Head record as the merge sees it
  logic            [REC_QUEUE_DEPTH-1:0] head_onehot_q;
  logic                                  pop_twice_q;
  logic            [REC_QUEUE_DEPTH-1:0] copy_onehot       [    HEAD_COPIES];
  logic            [ REC_BUF_ADDR_W-1:0] copy_line         [    HEAD_COPIES];
  logic            [          RES_W-1:0] copy_lines        [    HEAD_COPIES];
  logic            [    HEAD_COPIES-1:0] copy_ready;
  logic            [ REC_BUF_ADDR_W-1:0] head_line_q       [    HEAD_COPIES];
  logic            [          RES_W-1:0] head_lines_q      [    HEAD_COPIES];
  logic            [    HEAD_COPIES-1:0] head_ready_q;
  logic            [                1:0] head_offset;
  logic            [ REC_BUF_ADDR_W-1:0] end_line;
  logic            [ REC_BUF_ADDR_W-1:0] end_line_q;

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
  logic signed     [      BALANCE_W-1:0] balance;
  logic                                  popped_record_q;

  // Offer stage
  offer_t                                offer_q           [              2];
  logic            [                1:0] offer_count_q;
  logic            [                1:0] offer_records_q;
  logic                                  offer_read_q;
  logic                                  offer_write_q;
  logic            [                1:0] abort_skip_q;

  // End descriptor stage
  logic                                  end_offer_valid_q;
  ets_end_t                              end_offer_q;
  logic            [     REC_SLOT_W-1:0] end_offer_slot_q;

  // End engine
  logic                                  engine_busy_q;
  logic                                  engine_load_q;
  logic                                  engine_accept_q;
  ets_end_t                              desc_q;
  logic                                  engine_carry_q;
  logic            [      DROP_HALF_W:0] drops_low_q;
  logic            [      DROP_HALF_W:0] drops_low_plus_q;
  logic            [           DROP_W:0] drops_sum_q;
  logic            [           DROP_W:0] drops_plus_q;
  logic            [         DROP_W-1:0] drops_sum;
  logic            [         DROP_W-1:0] drops_plus;
  logic            [          RES_W-1:0] end_lines_q;
  logic            [        WORDS_W-1:0] words_left_q;
  logic            [        WORDS_W-1:0] words_kept_q;
  logic            [ WORDS_PER_LINE-1:0] word_onehot_q;
  logic            [ WORDS_PER_LINE-1:0] word_below_q;
  logic            [ REC_BUF_ADDR_W-1:0] line_addr_q;
  logic            [ REC_BUF_ADDR_W-1:0] line_addr_next_q;
  logic            [         LINE_W-1:0] line_q;
  logic                                  payload_valid_q;
  logic            [ REC_BUF_ADDR_W-1:0] payload_addr_q;
  logic            [         LINE_W-1:0] payload_data_q;

  // Header stages: classifier write registered, then its line looked up
  logic                                  hdr_valid_q;
  logic            [     REC_SLOT_W-1:0] hdr_slot_q;
  logic            [REC_QUEUE_DEPTH-1:0] hdr_onehot;
  logic            [REC_QUEUE_DEPTH-1:0] header_onehot_q;
  logic            [ REC_BUF_ADDR_W-1:0] hdr_line_addr;
  logic            [         LINE_W-1:0] hdr_line_q;
  logic                                  header_valid_q;
  logic            [ REC_BUF_ADDR_W-1:0] header_addr_q;
  logic            [         LINE_W-1:0] header_data_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     REC_SLOT_W-1:0] header_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Record buffer port
  logic                                  buffer_en;
  logic                                  buffer_we;
  logic            [ REC_BUF_ADDR_W-1:0] buffer_addr;
  logic            [         LINE_W-1:0] buffer_wdata;
  logic            [         LINE_W-1:0] buffer_rdata;
  logic                                  read_free;
  logic                                  read_grant;
  logic                                  read_valid_q;

  // Combinational controls
  logic                                  is_up;
  logic                                  discard_mode;
  logic                                  queue_full;
  logic                                  start_room;
  logic                                  start_ready;
  logic                                  start_fifo_pop;
  logic                                  start_popped;
  logic                                  offer_room;
  logic                                  start_accept;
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
  logic                                  word_take;
  logic                                  word_pop;
  logic                                  fetch_more;
  logic                                  fetch_req;
  logic                                  fetched;
  logic                                  fetched_q;
  logic            [        WORDS_W-1:0] fetch_left_q;
  logic                                  hold_valid_q;
  logic            [        XGMII_W-1:0] hold_data_q;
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
  logic            [      DROP_HALF_W:0] drops_low;
  logic            [      DROP_HALF_W:0] drops_low_plus;
  logic            [      DROP_HALF_W:0] drops_high;
  logic            [      DROP_HALF_W:0] drops_high_plus;
  logic            [          RES_W-1:0] end_lines;
  logic            [          RES_W-1:0] end_lines_kept;
  logic            [        LINES_W-1:0] used_lines_delta;
  logic            [        COUNT_W-1:0] count_kept;
  logic            [        COUNT_W-1:0] open_kept;
  logic            [        COUNT_W-1:0] open_count;
  logic                                  open_any;
  logic            [        COUNT_W-1:0] count_allocated;
  logic            [        COUNT_W-1:0] record_count;
  ets_key_t                              start_key;
  ets_key_t                              head_key;
  ets_key_t                              next_key;
  logic                                  head_flag;
  ets_rx_cfg_t                           rx_cfg;

  assign is_up = (state_q == PORT_UP);

  // Register the configuration and the crossing state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q           <= '0;
      crossing_lost_q <= 1'b1;
    end else begin
      cfg_q           <= cfg;
      crossing_lost_q <= rd.rx_reset | ~rd.ready;
    end
  end

  assign crossing_lost = crossing_lost_q;

  // Clamp the snap length to its legal range
  always_comb begin
    snap_clamped = cfg_q.snap_len;
    if (cfg_q.snap_len < SNAP_LOW) begin
      snap_clamped = SNAP_LOW;
    end else if (cfg_q.snap_len > SNAP_HIGH) begin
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
    rx_cfg.byte_time     = cfg_q.byte_time;
    rx_cfg.phy_latency   = cfg_q.phy_latency;
    rx_cfg.snap_len      = snap_clamped;
    rx_cfg.jabber_limit  = cfg_q.jabber_limit;
    rx_cfg.pcp_class     = cfg_q.pcp_class;
    rx_cfg.default_pcp   = cfg_q.default_pcp;
    rx_cfg.key_mode      = cfg_q.key_mode;
    rx_cfg.tick_interval = cfg_q.tick_interval;
  end

  assign fifos_empty = !rd.start_valid && !rd.data_valid && !rd.end_valid;
  assign send_enable = (state_q == PORT_DOWN) && (quiet_q == QUIET_DONE) && cfg_q.enable &&
      sync_acquired && !crossing_lost && !rd.cfg_busy && fifos_empty && !engine_busy_q &&
      (balance == '0);
  assign send_disable = (quiet_q == QUIET_DISABLE) && !is_up && (state_q != PORT_ACTIVATING) &&
      !crossing_lost && !rd.cfg_busy;

  // Send from flops, a cycle after the decision
  // The decision moves the state on at once, so no second send is
  // decided before the crossing shows busy. The value is loaded every
  // cycle, and an enabling send goes out only from QUIET_DONE, so the
  // register holds the value of the deciding cycle when it is sent.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_send_q <= 1'b0;
      cfg_out_q  <= '0;
    end else begin
      cfg_send_q <= send_enable | send_disable;
      cfg_out_q  <= (quiet_q == QUIET_DONE) ? rx_cfg : '0;
    end
  end

  assign rd.cfg_send = cfg_send_q;
  assign rd.cfg = cfg_out_q;

  // Pop start tokens and ticks
  assign start_key = '{epoch: rd.start.epoch, ts: rd.start.ts};
  assign queue_full = (count_allocated == COUNT_W'(REC_QUEUE_DEPTH));
  assign start_room = !queue_full &&
      (used_lines_q + LINES_W'(reserve_q) <= LINES_W'(REC_BUF_LINES));
  assign offer_room = (offer_count_q != 2'd2);
  assign start_is_record = !rd.start.is_tick;
  // The pop does not wait for the FIFO's valid, which keeps the FIFO output
  // off the pop path. A tick waits for record room like a start token does.
  // Nothing is popped in the cycle after an allocation, because the line
  // tail moves a cycle late.
  assign start_ready = is_up && !go_down && offer_room && start_room && !allocated_q;
  assign start_accept = start_ready && rd.start_valid;
  assign discard_mode = (state_q == PORT_DOWN || state_q == PORT_DRAINING) &&
      (quiet_q == QUIET_SETTLE || quiet_q == QUIET_DONE || quiet_q == QUIET_DISABLE ||
       quiet_q == QUIET_WAIT_ACK);
  assign force_pop = (quiet_q == QUIET_FORCE);
  assign start_fifo_pop = start_ready | discard_mode | force_pop;
  assign start_popped = start_fifo_pop && rd.start_valid;
  assign rd.start_pop = start_fifo_pop;
  assign allocate = start_accept && start_is_record;

  // Offer to the classifier
  assign cls.start_valid = (offer_count_q != 2'd0);
  assign cls.start = offer_q[offer_read_q].start;
  assign cls.start_slot = offer_q[offer_read_q].slot;
  assign offer_take = cls.start_valid && cls.start_take;
  assign offer_take_record = offer_take && !offer_q[offer_read_q].start.is_tick;

  // Keep the offers in a two-entry ring, so a take moves only a pointer
  always_ff @(posedge clk) begin
    if (!rst_n || (is_up && go_down)) begin
      offer_count_q   <= 2'd0;
      offer_records_q <= 2'd0;
      offer_read_q    <= 1'b0;
      offer_write_q   <= 1'b0;
    end else begin
      if (start_accept) begin
        offer_write_q <= !offer_write_q;
      end
      if (offer_take) begin
        offer_read_q <= !offer_read_q;
      end
      offer_count_q   <= offer_count_q + 2'(start_accept) - 2'(offer_take);
      offer_records_q <= offer_records_q + 2'(allocate) - 2'(offer_take_record);
    end
  end

  // Load the FIFO head into the free entry whether or not it is popped
  // An entry past the count is never read, so the load needs no valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q[0] <= '0;
      offer_q[1] <= '0;
    end else if (offer_room) begin
      offer_q[offer_write_q] <= '{start: rd.start, slot: tail_slot_q};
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
  assign captured_wide = CAPTURED_W'(desc_q.captured);
  assign engine_words = WORDS_W'((captured_wide + CAPTURED_W'(WORDS_PER_LINE - 1)) >> 3);
  assign reserved_words = WORDS_W'(reserve_q - RES_W'(1)) << 3;
  assign engine_kept = (engine_words > reserved_words) ? reserved_words : engine_words;
  assign engine_begin = !engine_busy_q && rd.end_valid && !crossing_lost && !force_pop &&
      ((is_up && open_any) || discard_mode);

  assign line_full = word_onehot_q[WORDS_PER_LINE-1];
  assign word_last = (words_left_q == WORDS_W'(1));
  assign word_take = engine_busy_q && !engine_load_q && words_left_q != '0 &&
      !(payload_valid_q && (line_full || word_last));
  assign word_pop = word_take && hold_valid_q;

  // Fetch words into a holding register ahead of the packing
  // The FIFO's valid then reaches only the holding register and one flag.
  // A fetch is counted a cycle late, and the request allows for it.
  assign fetch_more = (fetch_left_q != '0) && !(fetch_left_q == WORDS_W'(1) && fetched_q);
  assign fetch_req = engine_busy_q && !engine_load_q && fetch_more && (!hold_valid_q || word_pop);
  assign fetched = fetch_req && rd.data_valid;
  assign rd.data_pop = fetch_req | force_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || crossing_lost || force_pop) begin
      hold_valid_q <= 1'b0;
      fetched_q    <= 1'b0;
      fetch_left_q <= '0;
    end else begin
      hold_valid_q <= fetched || (hold_valid_q && !word_pop);
      fetched_q    <= fetched;
      if (engine_load_q) begin
        fetch_left_q <= engine_words;
      end else if (fetched_q) begin
        fetch_left_q <= fetch_left_q - WORDS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_req) begin
      hold_data_q <= rd.data;
    end
  end
  assign payload_write = payload_valid_q && !header_valid_q;

  // Hold a finished record until the classifier has taken its start token,
  // so an end descriptor never overtakes its own start
  assign start_taken = open_count > COUNT_W'(offer_records_q);
  assign engine_done = engine_busy_q && !engine_load_q && !engine_carry_q && words_left_q == '0 &&
      !payload_valid_q &&
      (!engine_accept_q || !is_up || (!end_offer_valid_q && start_taken));
  assign finish_accept = engine_done && engine_accept_q && is_up;
  assign finish_discard = engine_done && !finish_accept;
  assign rd.end_pop = engine_done | force_pop;

  assign end_lines = RES_W'(1) + RES_W'((captured_wide + CAPTURED_W'(LINE_BYTES - 1)) >> 6);

  assign end_lines_kept = (end_lines > reserve_q) ? reserve_q : end_lines;

  // Add the pending loss to the descriptor, saturating, over two cycles
  // The pending count changes only when a descriptor finishes, so it holds
  // while this one is loaded. The sum plus one is what a discarded record
  // leaves pending.
  assign drops_low = (DROP_HALF_W + 1)'(desc_q.drops[DROP_HALF_W-1:0]) +
      (DROP_HALF_W + 1)'(pending_drops_q[DROP_HALF_W-1:0]);
  assign drops_low_plus = (DROP_HALF_W + 1)'(desc_q.drops[DROP_HALF_W-1:0]) +
      (DROP_HALF_W + 1)'(pending_drops_q[DROP_HALF_W-1:0]) + (DROP_HALF_W + 1)'(1);
  assign drops_high = (DROP_HALF_W + 1)'(desc_q.drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(pending_drops_q[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(drops_low_q[DROP_HALF_W]);
  assign drops_high_plus = (DROP_HALF_W + 1)'(desc_q.drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(pending_drops_q[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(drops_low_plus_q[DROP_HALF_W]);
  assign drops_sum = drops_sum_q[DROP_W] ? '1 : drops_sum_q[DROP_W-1:0];
  assign drops_plus = drops_plus_q[DROP_W] ? '1 : drops_plus_q[DROP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy_q    <= 1'b0;
      engine_load_q    <= 1'b0;
      engine_carry_q   <= 1'b0;
      engine_accept_q  <= 1'b0;
      drops_low_q      <= '0;
      drops_low_plus_q <= '0;
      drops_sum_q      <= '0;
      drops_plus_q     <= '0;
      end_lines_q      <= '0;
      words_left_q     <= '0;
      words_kept_q     <= '0;
      word_onehot_q    <= WORDS_PER_LINE'(1);
      word_below_q     <= '0;
      line_addr_q      <= '0;
      line_addr_next_q <= '0;
      payload_valid_q  <= 1'b0;
    end else if (crossing_lost || force_pop) begin
      engine_busy_q   <= 1'b0;
      engine_load_q   <= 1'b0;
      engine_carry_q  <= 1'b0;
      payload_valid_q <= 1'b0;
    end else begin
      // Take a descriptor
      if (engine_begin) begin
        engine_busy_q   <= 1'b1;
        engine_load_q   <= 1'b1;
        engine_accept_q <= is_up;
        words_left_q    <= '0;
      end

      // Size the record from the held descriptor, and add the low halves
      // of the loss count
      if (engine_load_q) begin
        engine_load_q    <= 1'b0;
        engine_carry_q   <= 1'b1;
        words_left_q     <= engine_words;
        words_kept_q     <= engine_accept_q ? engine_kept : '0;
        word_onehot_q    <= WORDS_PER_LINE'(1);
        word_below_q     <= '0;
        line_addr_q      <= end_line_q + REC_BUF_ADDR_W'(1);
        line_addr_next_q <= end_line_q + REC_BUF_ADDR_W'(2);
        drops_low_q      <= drops_low;
        drops_low_plus_q <= drops_low_plus;
        end_lines_q      <= end_lines_kept;
      end

      // Add the high halves, keeping the carry out for the saturation
      if (engine_carry_q) begin
        engine_carry_q <= 1'b0;
        drops_sum_q    <= {drops_high, drops_low_q[DROP_HALF_W-1:0]};
        drops_plus_q   <= {drops_high_plus, drops_low_plus_q[DROP_HALF_W-1:0]};
      end

      // Count a popped word
      if (word_pop) begin
        words_left_q <= words_left_q - WORDS_W'(1);
        if (words_kept_q != '0) begin
          words_kept_q <= words_kept_q - WORDS_W'(1);
        end
        if (line_full || word_last) begin
          payload_valid_q <= engine_accept_q && is_up && words_kept_q != '0;
          line_addr_q <= line_addr_next_q;
          line_addr_next_q <= line_addr_next_q + REC_BUF_ADDR_W'(1);
          word_onehot_q <= WORDS_PER_LINE'(1);
          word_below_q <= '0;
        end else begin
          word_onehot_q <= word_onehot_q << 1;
          word_below_q  <= {word_below_q[WORDS_PER_LINE-2:0], 1'b1};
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

  // Pack the held word into the line without waiting for its valid
  // The index moves only on a pop, so a word written while the holding
  // register is empty is written over by the real one. Lanes past a
  // frame's last word are cleared in its last line.
  // Hold the descriptor at the FIFO head while the engine is idle, so the
  // one it takes is held from then on
  always_ff @(posedge clk) begin
    if (!engine_busy_q) begin
      desc_q <= rd.end_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) begin
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        if (word_onehot_q[word]) begin
          line_q[word*XGMII_W+:XGMII_W] <= hold_data_q;
        end
      end
      if (line_full || word_last) begin
        payload_addr_q <= line_addr_q;
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          if (word_below_q[word]) begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= line_q[word*XGMII_W+:XGMII_W];
          end else if (word_onehot_q[word]) begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= hold_data_q;
          end else begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= '0;
          end
        end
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
        end_offer_q       <= desc_q;
        end_offer_q.drops <= drops_sum;
        end_offer_slot_q  <= end_slot_q;
      end
    end
  end

  // Take records out
  assign merge_pop = mrg.pop && (record_count != '0);

  // Remove started records from the youngest, one a cycle
  assign abort_step = (state_q == PORT_DRAINING) && open_any;
  assign abort_signal = abort_step && (abort_skip_q == 2'd0);
  assign cls.abort = abort_signal;
  assign cls.abort_slot = tail_prev_q;

  // Decide to go down
  assign timeout = (cfg_q.down_timeout != '0) && (idle_count_q >= cfg_q.down_timeout);
  assign go_down = !cfg_q.enable || crossing_lost || timeout_q;

  // Count idle cycles, stopping at the timeout
  // The count is two 16-bit halves, each with its own incrementer.
  // The count restarts from a registered clear, which the reset also
  // drives, so the reset reaches the count a cycle late while the port is
  // held down.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= is_up && timeout;
    end
    idle_clear_q <= !rst_n || !is_up || rd.start_valid;
  end

  always_ff @(posedge clk) begin
    if (idle_clear_q) begin
      idle_count_q <= '0;
    end else if (!timeout_q) begin
      idle_count_q[15:0] <= idle_count_q[15:0] + 16'd1;
      if (idle_count_q[15:0] == '1) begin
        idle_count_q[31:16] <= idle_count_q[31:16] + 16'd1;
      end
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
          // Follow the master time and the snap while down, so both hold
          // their values of the enabling cycle
          enable_key_q <= master.now;
          reserve_q    <= reserve_next;
          if (send_enable) begin
            state_q <= PORT_ACTIVATING;
          end
        end
        PORT_ACTIVATING: begin
          if (!cfg_q.enable || crossing_lost) begin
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
          if (!open_any && record_count == '0) begin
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
          if ((state_q == PORT_ACTIVATING && !cfg_q.enable) || (is_up && go_down)) begin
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
      (engine_busy_q ? (!engine_load_q && words_left_q != '0 && !hold_valid_q && !rd.data_valid) :
       !rd.end_valid);
  assign settle_clean = !engine_busy_q && !rd.data_valid && (balance == '0);

  // Count frames whose start and end are apart
  // A popped start token is counted a cycle late and added back meanwhile.
  assign balance = balance_q + BALANCE_W'(popped_record_q);

  always_ff @(posedge clk) begin
    if (!rst_n || crossing_lost || force_pop) begin
      balance_q       <= '0;
      popped_record_q <= 1'b0;
    end else begin
      balance_q       <= balance - BALANCE_W'(engine_done);
      popped_record_q <= start_popped && start_is_record;
    end
  end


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
        pending_drops_q <= drops_plus;
      end
    end
  end

  // Count the lines of an allocated record and of a popped one a cycle
  // late, because both come late in the cycle. No allocation is decided
  // in the cycle after one, and a late pop only holds one back.
  // Form the change as a multiple of the reservation, then add it once
  always_comb begin
    unique case ({
      allocated_q, abort_step, pop_lines_q
    })
      3'b100: used_lines_delta = LINES_W'(reserve_q);
      3'b010, 3'b001: used_lines_delta = -LINES_W'(reserve_q);
      3'b011: used_lines_delta = -(LINES_W'(reserve_q) << 1);
      default: used_lines_delta = '0;
    endcase
  end

  // Count an allocation among the open records a cycle late
  assign open_count = open_count_q + COUNT_W'(allocated_q);
  assign open_any = (open_count_q != '0) || allocated_q;
  assign open_kept = open_count - COUNT_W'(finish_accept) - COUNT_W'(abort_step);

  // Count an allocation and a pop a cycle late, because both come late in
  // the cycle. The count is formed from the stored one and the two
  // registered events, and the room check leaves out the pop, which only
  // holds back an allocation.
  assign count_allocated = record_count_q + COUNT_W'(allocated_q);
  assign record_count = count_allocated - COUNT_W'(pop_lines_q);
  assign count_kept = record_count - COUNT_W'(abort_step);

  // Move the record queue pointers
  // The tail and end pointers are also kept one-hot, so a slot write needs
  // no decoder. The tail moves a cycle after an allocation, which is early
  // enough because no allocation follows in that cycle, and the tail slot
  // written again then gets the same values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot_q    <= '0;
      pop_lines_q    <= 1'b0;
      end_onehot_q   <= REC_QUEUE_DEPTH'(1);
      tail_slot_q    <= '0;
      tail_prev_q    <= '1;
      tail_onehot_q  <= REC_QUEUE_DEPTH'(1);
      end_slot_q     <= '0;
      record_count_q <= '0;
      open_count_q   <= '0;
      line_tail_q    <= '0;
      allocated_q    <= 1'b0;
      used_lines_q   <= '0;
    end else begin
      if (merge_pop) begin
        head_slot_q <= head_slot_q + REC_SLOT_W'(1);
      end
      pop_lines_q <= merge_pop;
      allocated_q <= allocate;
      if (allocated_q) begin
        line_tail_q   <= line_tail_q + REC_BUF_ADDR_W'(reserve_q);
        tail_slot_q   <= tail_slot_q + REC_SLOT_W'(1);
        tail_prev_q   <= tail_slot_q;
        tail_onehot_q <= {tail_onehot_q[REC_QUEUE_DEPTH-2:0], tail_onehot_q[REC_QUEUE_DEPTH-1]};
      end else if (abort_step) begin
        line_tail_q   <= line_tail_q - REC_BUF_ADDR_W'(reserve_q);
        tail_slot_q   <= tail_prev_q;
        tail_prev_q   <= tail_prev_q - REC_SLOT_W'(1);
        tail_onehot_q <= {tail_onehot_q[0], tail_onehot_q[REC_QUEUE_DEPTH-1:1]};
      end
      if (finish_accept) begin
        end_slot_q   <= end_slot_q + REC_SLOT_W'(1);
        end_onehot_q <= {end_onehot_q[REC_QUEUE_DEPTH-2:0], end_onehot_q[REC_QUEUE_DEPTH-1]};
      end
      record_count_q <= count_kept;
      open_count_q   <= open_kept;
      used_lines_q   <= used_lines_q + used_lines_delta;
    end
  end

  // Keep per-slot line pointer, line count and ready bit
  // The tail slot is written in every cycle the queue has room. A slot
  // past the last record holds nothing, so it can be written whether or
  // not a record is allocated, which keeps the start FIFO's valid off the
  // write enables. The same write clears a popped slot's ready bit before
  // the slot is used again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready_q <= '0;
    end else begin
      for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
        if (header_valid_q && header_onehot_q[i]) begin
          slot_ready_q[i] <= 1'b1;
        end else if (!queue_full && tail_onehot_q[i]) begin
          slot_ready_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
      if (!queue_full && tail_onehot_q[i]) begin
        slot_line_q[i]  <= line_tail_q;
        slot_lines_q[i] <= reserve_q;
      end
      if (finish_accept && end_onehot_q[i]) begin
        slot_lines_q[i] <= end_lines_q;
      end
    end
  end

  // Copy the three slots from the head through one-hot selects
  // The one-hot pointer follows the head a cycle late, driven by the
  // registered pop, and the copies are a cycle older still, so the merge's
  // pop stays off the selects and the outputs come from flops. The two
  // registered pops pick the copy that is head now. A header write
  // therefore shows as ready two cycles late, and the line and line count,
  // which are final before the header is written, are always right while
  // ready is shown.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_onehot_q <= REC_QUEUE_DEPTH'(1);
      pop_twice_q   <= 1'b0;
    end else begin
      if (pop_lines_q) begin
        head_onehot_q <= {head_onehot_q[REC_QUEUE_DEPTH-2:0], head_onehot_q[REC_QUEUE_DEPTH-1]};
      end
      pop_twice_q <= pop_lines_q;
    end
  end

  always_comb begin
    for (int k = 0; k < HEAD_COPIES; k++) begin
      copy_onehot[k] = (head_onehot_q << k) | (head_onehot_q >> (REC_QUEUE_DEPTH - k));
      copy_line[k]   = '0;
      copy_lines[k]  = '0;
      copy_ready[k]  = 1'b0;
      for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
        copy_line[k]  = copy_line[k] | (copy_onehot[k][i] ? slot_line_q[i] : '0);
        copy_lines[k] = copy_lines[k] | (copy_onehot[k][i] ? slot_lines_q[i] : '0);
        copy_ready[k] = copy_ready[k] | (copy_onehot[k][i] & slot_ready_q[i]);
      end
    end
    end_line = '0;
    hdr_line_addr = '0;
    for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
      hdr_onehot[i] = (hdr_slot_q == REC_SLOT_W'(i));
      end_line = end_line | (end_onehot_q[i] ? slot_line_q[i] : '0);
      hdr_line_addr = hdr_line_addr | (hdr_onehot[i] ? slot_line_q[i] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ready_q <= '0;
    end else begin
      for (int k = 0; k < HEAD_COPIES; k++) begin
        head_ready_q[k] <= copy_ready[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < HEAD_COPIES; k++) begin
      head_line_q[k]  <= copy_line[k];
      head_lines_q[k] <= copy_lines[k];
    end
  end

  assign head_offset = 2'(pop_lines_q) + 2'(pop_twice_q);

  // Copy the end record's first line for the load cycle
  // The end pointer stands still from the descriptor's first engine cycle,
  // and the record was allocated before that, so the copy is current then.
  always_ff @(posedge clk) begin
    end_line_q <= end_line;
  end

  // Keys of the head records
  ets_port_queue_keys u_keys (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (allocate),
      .write_slot(tail_slot_q),
      .write_key (start_key),
      .write_flag(pending_flag_q),
      .count     (record_count),
      .pop       (merge_pop),
      .head_key  (head_key),
      .head_flag (head_flag),
      .next_key  (next_key)
  );

  // Register the header write, then look up its line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid_q     <= 1'b0;
      hdr_slot_q      <= '0;
      header_onehot_q <= '0;
      header_valid_q  <= 1'b0;
      header_addr_q   <= '0;
      header_slot_q   <= '0;
    end else begin
      hdr_valid_q <= cls.hdr_write;
      if (cls.hdr_write) begin
        hdr_slot_q <= cls.hdr_slot;
      end
      header_valid_q <= hdr_valid_q;
      if (hdr_valid_q) begin
        header_addr_q   <= hdr_line_addr;
        header_slot_q   <= hdr_slot_q;
        header_onehot_q <= hdr_onehot;
      end
    end
  end

  // Carry the header line beside its write, without a reset
  always_ff @(posedge clk) begin
    if (cls.hdr_write) begin
      hdr_line_q <= cls.hdr_line;
    end
    if (hdr_valid_q) begin
      header_data_q <= hdr_line_q;
    end
  end

  // Share the record buffer port: header, then payload, then merge reads
  // The grant shows a free port whether or not a read is requested, and a
  // read takes place when the request meets it
  assign read_free = !header_valid_q && !payload_valid_q;
  assign read_grant = mrg.rd_req && read_free;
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
  assign mrg.head_valid = (record_count != '0);
  assign mrg.head_key = head_key;
  assign mrg.head_ready = head_ready_q[head_offset];
  assign mrg.head_line = head_line_q[head_offset];
  assign mrg.head_lines = head_lines_q[head_offset];
  assign mrg.discontinuity = head_flag;
  assign mrg.next_valid = (record_count > COUNT_W'(1));
  assign mrg.next_key = next_key;
  assign mrg.rd_gnt = read_free;
  assign mrg.rd_valid = read_valid_q;
  assign mrg.rd_data = buffer_rdata;

  assign state = state_q;

endmodule
