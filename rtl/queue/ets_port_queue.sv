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
    output ets_port_state_e        state,

    // Losses for the statistics
    output logic              drops_queue_valid,
    output logic [DROP_W-1:0] drops_queue,
    output logic              drops_reset_valid,
    output logic [DROP_W-1:0] drops_reset,
    output logic              drop_reset
);

  localparam int unsigned COUNT_W = REC_SLOT_W + 1;
  localparam int unsigned LINES_W = REC_BUF_ADDR_W + 1;
  localparam int unsigned RES_W = 3;
  localparam int unsigned HEAD_COPIES = 3;
  localparam int unsigned CUT_W = DRAIN_CUT_W;
  localparam int unsigned CUT_COUNT_W = REC_SLOT_W + 3;

  // Offer stage toward the classifier
  typedef struct packed {
    ets_start_t            start;
    logic [REC_SLOT_W-1:0] slot;
  } offer_t;

  // Registered inputs
  // The port configuration is static while the port is up, and the
  // crossing state is only acted on a cycle later, so both enter through
  // flops to keep port-to-port paths out of the unit.
  ets_port_cfg_t                       cfg_q;
  logic                                crossing_lost_q;

  // Record queue pointers
  logic          [     REC_SLOT_W-1:0] head_slot_q;
  logic                                pop_lines_q;
  logic          [REC_QUEUE_DEPTH-1:0] end_onehot_q;
  logic          [     REC_SLOT_W-1:0] tail_slot_q;
  logic          [     REC_SLOT_W-1:0] tail_prev_q;
  logic          [REC_QUEUE_DEPTH-1:0] tail_onehot_q;
  logic          [     REC_SLOT_W-1:0] end_slot_q;
  logic          [        COUNT_W-1:0] record_count_q;
  logic          [        COUNT_W-1:0] open_count_q;
  logic          [ REC_BUF_ADDR_W-1:0] line_tail_q;
  logic                                allocated_q;
  logic          [        LINES_W-1:0] used_lines_q;

  // Per-slot record state
  logic          [ REC_BUF_ADDR_W-1:0] slot_line_q         [REC_QUEUE_DEPTH];
  logic          [          RES_W-1:0] slot_lines_q        [REC_QUEUE_DEPTH];
  logic          [REC_QUEUE_DEPTH-1:0] slot_ready_q;

  // Head record as the merge sees it
  logic          [REC_QUEUE_DEPTH-1:0] head_onehot_q;
  logic          [REC_QUEUE_DEPTH-1:0] copy_onehot         [    HEAD_COPIES];
  logic          [ REC_BUF_ADDR_W-1:0] copy_line           [    HEAD_COPIES];
  logic          [          RES_W-1:0] copy_lines          [    HEAD_COPIES];
  logic          [    HEAD_COPIES-1:0] copy_ready;
  logic          [                1:0] head_offset_next;
  logic          [ REC_BUF_ADDR_W-1:0] head_line_q;
  logic          [          RES_W-1:0] head_lines_q;
  logic                                head_ready_q;
  logic          [        COUNT_W-1:0] count_less;
  logic          [        COUNT_W-1:0] count_more;
  logic          [        COUNT_W-1:0] record_count_next;
  logic                                head_valid_next;
  logic                                next_valid_next;
  logic                                head_valid_q;
  logic                                next_valid_q;
  logic          [        COUNT_W-1:0] key_count_q;
  logic          [ REC_BUF_ADDR_W-1:0] end_line;
  logic          [ REC_BUF_ADDR_W-1:0] end_line_q;

  // Port activation
  ets_key_t                            watermark;
  logic          [          RES_W-1:0] reserve;
  logic          [                1:0] abort_skip;
  logic                                queue_empty;

  // Loss carried into the next record
  logic                                pending_flag_q;
  logic          [         DROP_W-1:0] pending_drops_q;

  // Drain of the crossing and closing of a flush
  logic                                drain_ready;
  logic                                drain_close;
  logic                                drain_closed_q;
  logic                                drain_close_q;
  logic                                drain_pop;
  logic                                force_close;
  logic                                flush_close;
  logic          [          CUT_W-1:0] flush_cut;
  logic          [         DROP_W-1:0] flush_sfd_q;
  logic                                cut_valid;
  logic          [    CUT_COUNT_W-1:0] cut_count;
  logic                                pending_add_q;
  logic          [         DROP_W-1:0] pending_add_value_q;
  logic                                pending_high_q;
  logic          [         DROP_W/2:0] pending_low_q;
  logic          [       DROP_W/2-1:0] pending_add_high_q;
  logic          [         DROP_W/2:0] pending_high;
  logic          [         DROP_W-1:0] cut_add;

  // Offer stage
  offer_t                              offer_q             [              2];
  offer_t                              offer_head_q;
  offer_t                              offer_entry;
  logic                                offer_read_next;
  logic          [                1:0] offer_count_q;
  logic          [                1:0] offer_count_next;
  logic                                start_out_valid_q;
  logic                                remove_valid_q;
  logic                                remove_issue;
  logic                                remove_sent;
  logic          [        COUNT_W-1:0] remove_open_q;
  logic                                removals_pending;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                remove_discarded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [                1:0] offer_records_q;
  logic          [                1:0] unsent_records_q;
  logic                                offer_take_sent;
  logic                                key_next_q;
  logic                                start_is_key;
  logic                                watermark_accept;
  logic          [     REC_SLOT_W-1:0] offer_slot;
  logic                                offer_read_q;
  logic                                offer_write_q;

  // End descriptor stage
  logic                                end_offer_valid_q;
  ets_end_t                            end_offer_q;
  ets_end_t                            finish_desc;
  logic          [     REC_SLOT_W-1:0] end_offer_slot_q;

  // Payload engine
  logic                                engine_busy;
  logic                                engine_stalled;
  logic                                engine_done;
  logic                                finish_accept;
  logic                                finish_discard;
  ets_end_t                            desc;
  logic          [         DROP_W-1:0] drops_sum;
  logic          [         DROP_W-1:0] drops_plus;
  logic          [          RES_W-1:0] end_lines;
  logic                                data_pop;
  logic                                payload_valid;
  logic                                payload_valid_next;
  logic                                payload_write;
  logic          [ REC_BUF_ADDR_W-1:0] payload_addr;
  logic          [         LINE_W-1:0] payload_data;
  logic                                record_copied;
  logic          [        COUNT_W-1:0] copied_q;

  // Header stages: classifier write registered, then its line looked up
  logic                                hdr_valid_q;
  logic          [     REC_SLOT_W-1:0] hdr_slot_q;
  logic          [REC_QUEUE_DEPTH-1:0] hdr_onehot;
  logic          [REC_QUEUE_DEPTH-1:0] header_onehot_q;
  logic          [ REC_BUF_ADDR_W-1:0] hdr_line_addr;
  logic          [         LINE_W-1:0] hdr_line_q;
  logic                                header_valid_q;
  logic          [ REC_BUF_ADDR_W-1:0] header_addr_q;
  logic          [         LINE_W-1:0] header_data_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     REC_SLOT_W-1:0] header_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Record buffer port
  logic                                buffer_en;
  logic                                buffer_we;
  logic          [ REC_BUF_ADDR_W-1:0] buffer_addr;
  logic          [         LINE_W-1:0] buffer_wdata;
  logic          [         LINE_W-1:0] buffer_rdata;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                read_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                read_free_q;
  logic                                read_grant;
  logic          [                1:0] read_valid_q;

  // Combinational controls
  logic                                is_up;
  logic                                discard_mode;
  logic                                queue_full;
  logic                                start_room;
  logic                                start_ready;
  logic                                start_fifo_pop;
  logic                                start_popped;
  logic                                offer_room;
  logic                                start_accept;
  logic                                start_is_record;
  logic                                allocate;
  logic                                start_discard;
  logic                                offer_take;
  logic                                offer_take_record;
  logic                                merge_pop;
  logic                                abort_step;
  logic                                start_taken;
  logic                                end_offer_take;
  logic                                force_pop;
  logic                                crossing_lost;
  logic                                go_down;
  logic          [        LINES_W-1:0] used_lines_delta;
  logic          [        COUNT_W-1:0] count_kept;
  logic          [        COUNT_W-1:0] open_kept;
  logic          [        COUNT_W-1:0] open_count;
  logic                                open_any;
  logic          [        COUNT_W-1:0] count_allocated;
  logic          [        COUNT_W-1:0] record_count;
  ets_key_t                            start_key;
  ets_key_t                            head_key;
  ets_key_t                            next_key;
  logic                                head_flag;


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

  // Activate the port and drain the crossing
  assign queue_empty   = (record_count == '0);

  ets_port_queue_control #(
      .RES_W(RES_W)
  ) u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (master.now),
      .cfg              (cfg_q),
      .sync_acquired    (sync_acquired),
      .crossing_lost    (crossing_lost),
      .cfg_busy         (rd.cfg_busy),
      .cfg_ack          (rd.cfg_ack),
      .start_valid      (rd.start_valid),
      .data_valid       (rd.data_valid),
      .end_valid        (rd.end_valid),
      .cfg_send         (rd.cfg_send),
      .cfg_out          (rd.cfg),
      .start_popped     (start_popped),
      .start_is_record  (start_is_record),
      .start_accept     (watermark_accept),
      .start_key        (start_key),
      .offer_records    (offer_records_q),
      .offer_take_record(offer_take_record),
      .abort_step       (abort_step),
      .open_any         (open_any),
      .removals_pending (removals_pending),
      .queue_empty      (queue_empty),
      .engine_busy      (engine_busy),
      .engine_stalled   (engine_stalled),
      .engine_done      (engine_done),
      .state            (state),
      .is_up            (is_up),
      .go_down          (go_down),
      .discard_mode     (discard_mode),
      .force_pop        (force_pop),
      .force_close      (force_close),
      .flush_close      (flush_close),
      .reserve          (reserve),
      .watermark        (watermark),
      .abort_skip       (abort_skip)
  );


  // Pop start tokens and ticks
  assign start_key = '{epoch: rd.start.epoch, ts: rd.start.ts};
  assign queue_full = (count_allocated == COUNT_W'(REC_QUEUE_DEPTH));
  assign start_room = !queue_full && (used_lines_q + LINES_W'(reserve) <= LINES_W'(REC_BUF_LINES));
  assign offer_room = (offer_count_q != 2'd2);
  assign start_is_key = rd.start.is_key;
  assign start_is_record = !rd.start.is_tick && !start_is_key;
  // The pop does not wait for the FIFO's valid, which keeps the FIFO output
  // off the pop path. A tick waits for record room like a start token does.
  // Nothing is popped in the cycle after an allocation, because the line
  // tail moves a cycle late.
  // Behind a key_late token only ticks and its key items can come, and
  // none needs room, so a key item can leave in the cycle after the item
  // ahead of it and never waits for the merge.
  assign start_ready = is_up && !go_down && offer_room && (key_next_q || (start_room && !allocated_q));
  assign start_accept = start_ready && rd.start_valid;
  assign watermark_accept = start_accept && !start_is_key;
  assign start_fifo_pop = start_ready | discard_mode | force_pop;
  assign start_popped = start_fifo_pop && rd.start_valid;
  assign rd.start_pop = start_fifo_pop;
  assign allocate = start_accept && start_is_record;
  assign start_discard = start_popped && start_is_record && !start_accept;

  // Send offers and removals on the start channel
  // Valid and item leave flops. Offers are withdrawn when the port goes
  // down, and removals are sent only while it drains, so the two never
  // share a cycle.
  assign cls.start_valid = start_out_valid_q;
  assign cls.start = offer_head_q.start;
  assign cls.start_slot = offer_head_q.slot;
  assign cls.start_remove = remove_valid_q;
  assign offer_take = (offer_count_q != 2'd0) && cls.start_ready;
  assign offer_take_record = offer_take && !offer_head_q.start.is_tick &&
      !offer_head_q.start.is_key;
  // A record has sent all it owes the start channel with its token, or
  // with its final key item where the token has key_late set. A
  // provisional key item keeps key_late set, so it finishes nothing.
  assign offer_take_sent = offer_take && !offer_head_q.start.is_tick &&
      !offer_head_q.start.key_late;
  assign offer_count_next = (is_up && go_down) ? 2'd0 :
      offer_count_q + 2'(start_accept) - 2'(offer_take);

  // Keep the offers in a two-entry ring, so a take moves only a pointer
  always_ff @(posedge clk) begin
    if (!rst_n || (is_up && go_down)) begin
      offer_count_q    <= 2'd0;
      offer_records_q  <= 2'd0;
      unsent_records_q <= 2'd0;
      key_next_q       <= 1'b0;
      offer_read_q     <= 1'b0;
      offer_write_q    <= 1'b0;
    end else begin
      if (start_accept) begin
        offer_write_q <= !offer_write_q;
      end
      if (offer_take) begin
        offer_read_q <= !offer_read_q;
      end
      offer_count_q    <= offer_count_next;
      offer_records_q  <= offer_records_q + 2'(allocate) - 2'(offer_take_record);
      unsent_records_q <= unsent_records_q + 2'(allocate) - 2'(offer_take_sent);
      if (allocate) begin
        key_next_q <= rd.start.key_late;
      end else if (start_accept && start_is_key && !rd.start.key_late) begin
        key_next_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_out_valid_q <= 1'b0;
      remove_valid_q    <= 1'b0;
    end else begin
      remove_valid_q    <= remove_issue;
      start_out_valid_q <= (offer_count_next != 2'd0) || remove_issue;
    end
  end

  // Count removals sent until the classifier reports them done. The
  // classifier accepts a removal in every cycle.
  assign remove_sent = remove_valid_q;
  assign removals_pending = remove_valid_q || (remove_open_q != '0);
  assign remove_discarded = cls.remove_discarded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remove_open_q <= '0;
    end else begin
      remove_open_q <= remove_open_q + COUNT_W'(remove_sent) - COUNT_W'(cls.remove_done);
    end
  end

  // Load the FIFO head into the free entry whether or not it is popped
  // An entry past the count is never read, so the load needs no valid.
  // A key item takes the slot of its token, the youngest record, whose
  // tail step is still under way in the cycle after its allocation.
  assign offer_slot  = (start_is_key && !allocated_q) ? tail_prev_q : tail_slot_q;
  assign offer_entry = '{start: rd.start, slot: offer_slot};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q[0] <= '0;
      offer_q[1] <= '0;
    end else if (offer_room) begin
      offer_q[offer_write_q] <= offer_entry;
    end
  end

  // Keep a copy of the entry read next, so the classifier's start offer
  // comes straight from flops. The read pointer would otherwise select a
  // hundred bits on the way into the checker's hold compare.
  assign offer_read_next = (is_up && go_down) ? 1'b0 : offer_read_q ^ offer_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_head_q <= '0;
    end else if (remove_issue) begin
      offer_head_q.slot <= tail_prev_q;
    end else if (offer_room && offer_write_q == offer_read_next) begin
      offer_head_q <= offer_entry;
    end else begin
      offer_head_q <= offer_q[offer_read_next];
    end
  end

  // Offer end descriptors ahead of their payload copy
  // A finishing descriptor is offered in its own cycle and held from then on
  always_comb begin
    finish_desc       = desc;
    finish_desc.drops = drops_sum;
  end

  assign cls.end_valid = end_offer_valid_q;
  assign cls.end_desc = end_offer_q;
  assign cls.end_slot = end_offer_slot_q;
  assign end_offer_take = end_offer_valid_q && cls.end_ready;

  // Hold a finished record until its start token, and its final key item
  // if it has one, have been sent, so an end descriptor never overtakes
  // them. A record that goes down owing its final key item is then removed
  // rather than left to wait for a key that is discarded.
  assign start_taken = open_count > COUNT_W'(unsent_records_q);

  // Pack payload words and finish end descriptors
  ets_port_queue_payload #(
      .RES_W(RES_W)
  ) u_payload (
      .clk               (clk),
      .rst_n             (rst_n),
      .force_words       (force_pop),
      .is_up             (is_up),
      .open_any          (open_any),
      .discard_mode      (discard_mode),
      .reserve           (reserve),
      .pending_drops     (pending_drops_q),
      .end_line          (end_line_q),
      .end_valid         (rd.end_valid),
      .end_desc          (rd.end_desc),
      .data_valid        (rd.data_valid),
      .data              (rd.data),
      .data_pop          (data_pop),
      .engine_busy       (engine_busy),
      .engine_stalled    (engine_stalled),
      .engine_done       (engine_done),
      .finish_accept     (finish_accept),
      .finish_discard    (finish_discard),
      .desc              (desc),
      .drops_sum         (drops_sum),
      .drops_plus        (drops_plus),
      .end_lines         (end_lines),
      .offer_full        (end_offer_valid_q),
      .start_taken       (start_taken),
      .header_write      (header_valid_q),
      .payload_valid     (payload_valid),
      .payload_valid_next(payload_valid_next),
      .payload_write     (payload_write),
      .payload_addr      (payload_addr),
      .payload_data      (payload_data),
      .record_copied     (record_copied)
  );

  assign rd.data_pop = data_pop | force_pop | drain_pop;
  assign rd.end_pop  = engine_done;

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
        end_offer_q       <= finish_desc;
        end_offer_slot_q  <= end_slot_q;
      end
    end
  end

  // Take records out
  assign merge_pop = mrg.pop && (record_count != '0);

  // Remove started records from the youngest
  // A record whose token was withdrawn goes in one cycle. One whose token
  // was sent is removed by an item on the start channel behind that token,
  // one every other cycle.
  assign abort_step = (state == PORT_DRAINING) && open_any && ((abort_skip != 2'd0) || !remove_valid_q);
  assign remove_issue = abort_step && (abort_skip == 2'd0);


  // Close the drain after an rx reset
  // Once the rx side has stopped for good, the start and end FIFOs are read
  // to their end and no descriptor is in work, nothing more can arrive, and
  // the data words left belong to the frame the reset cut off. They are
  // popped from a flop, which keeps the FIFO heads off the pop, and the
  // drain closes when the crossing shows nothing more.
  assign drain_ready = crossing_lost && rd.drain_open && discard_mode && !drain_closed_q &&
      !rd.start_valid && !rd.end_valid && !engine_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_pop <= 1'b0;
    end else begin
      drain_pop <= drain_ready && !drain_close;
    end
  end

  assign drain_close = drain_pop && drain_ready && !rd.data_valid;
  // Register the close, so the counts and the balance wait a cycle rather
  // than depend on the crossing's heads. Nothing arrives in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_close <= 1'b0;
      flush_cut   <= '0;
    end else begin
      flush_close <= drain_close || force_close;
      flush_cut   <= drain_close ? rd.drain_cut : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !crossing_lost) begin
      drain_closed_q <= 1'b0;
    end else if (drain_close) begin
      drain_closed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_close_q <= 1'b0;
      flush_sfd_q   <= '0;
    end else begin
      drain_close_q <= drain_close;
      flush_sfd_q   <= drain_close ? rd.drain_sfd : '0;
    end
  end

  assign rd.drain_close = drain_close_q;

  // Add a closed flush to the pending count, saturating
  // The rx side's SFD drops and the cut-off frames are added in turn, two
  // cycles apart. No descriptor can finish meanwhile, because the crossing
  // is empty and its rx side stopped or disabled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_add_q       <= 1'b0;
      pending_add_value_q <= '0;
    end else begin
      pending_add_q       <= drain_close_q || cut_valid;
      pending_add_value_q <= drain_close_q ? flush_sfd_q : cut_add;
    end
  end

  assign cut_add = DROP_W'(cut_count);
  // Add the low halves, then the high halves with the carry a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_high_q     <= 1'b0;
      pending_low_q      <= '0;
      pending_add_high_q <= '0;
    end else begin
      pending_high_q <= pending_add_q;
      pending_low_q      <= {1'b0, pending_drops_q[DROP_W/2-1:0]} +
          {1'b0, pending_add_value_q[DROP_W/2-1:0]};
      pending_add_high_q <= pending_add_value_q[DROP_W-1:DROP_W/2];
    end
  end

  assign pending_high = {1'b0, pending_drops_q[DROP_W-1:DROP_W/2]} + {1'b0, pending_add_high_q} +
      (DROP_W / 2 + 1)'(pending_low_q[DROP_W/2]);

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
      // A reset or a forced flush marks a gap in which the port did not
      // receive, though every frame lost around it is counted
      if (crossing_lost || force_pop) begin
        pending_flag_q <= 1'b1;
      end
      if (finish_discard) begin
        pending_drops_q <= drops_plus;
      end
      if (pending_high_q) begin
        pending_drops_q <= pending_high[DROP_W/2] ? '1 :
            {pending_high[DROP_W/2-1:0], pending_low_q[DROP_W/2-1:0]};
      end
    end
  end

  // Report the queue's own losses
  ets_port_queue_losses #(
      .CUT_W(CUT_W)
  ) u_losses (
      .clk              (clk),
      .rst_n            (rst_n),
      .allocate         (allocate),
      .start_discard    (start_discard),
      .finish_accept    (finish_accept),
      .finish_discard   (finish_discard),
      .flush_close      (flush_close),
      .flush_cut        (flush_cut),
      .cut_valid        (cut_valid),
      .cut_count        (cut_count),
      .drops_queue_valid(drops_queue_valid),
      .drops_queue      (drops_queue),
      .drops_reset_valid(drops_reset_valid),
      .drops_reset      (drops_reset),
      .drop_reset       (drop_reset)
  );

  // Count the lines of an allocated record and of a popped one a cycle
  // late, because both come late in the cycle. No allocation is decided
  // in the cycle after one, and a late pop only holds one back.
  // Form the change as a multiple of the reservation, then add it once
  always_comb begin
    unique case ({
      allocated_q, abort_step, pop_lines_q
    })
      3'b100: used_lines_delta = LINES_W'(reserve);
      3'b010, 3'b001: used_lines_delta = -LINES_W'(reserve);
      3'b011: used_lines_delta = -(LINES_W'(reserve) << 1);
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
        line_tail_q   <= line_tail_q + REC_BUF_ADDR_W'(reserve);
        tail_slot_q   <= tail_slot_q + REC_SLOT_W'(1);
        tail_prev_q   <= tail_slot_q;
        tail_onehot_q <= {tail_onehot_q[REC_QUEUE_DEPTH-2:0], tail_onehot_q[REC_QUEUE_DEPTH-1]};
      end else if (abort_step) begin
        line_tail_q   <= line_tail_q - REC_BUF_ADDR_W'(reserve);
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
        slot_lines_q[i] <= reserve;
      end
      if (finish_accept && end_onehot_q[i]) begin
        slot_lines_q[i] <= end_lines;
      end
    end
  end

  // Count the records from the head whose payload is written
  // Payload copies finish in end order, which is slot order, and a record
  // leaves only by a merge pop once ready, so the records from the head
  // whose copy has finished are always the first ones. The count follows
  // the head's one-hot pointer, through the registered pop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied_q <= '0;
    end else begin
      copied_q <= copied_q + COUNT_W'(record_copied) - COUNT_W'(pop_lines_q);
    end
  end

  // Copy the three slots from the head through one-hot selects
  // The one-hot pointer follows the head a cycle late, driven by the
  // registered pop, and the output flops take the copy that is head after
  // the edge. A header write therefore shows as ready two cycles late, and
  // the line and line count, which are final before the header is written,
  // are always right while ready is shown. A record is ready once both its
  // header line and its payload are written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_onehot_q <= REC_QUEUE_DEPTH'(1);
    end else if (pop_lines_q) begin
      head_onehot_q <= {head_onehot_q[REC_QUEUE_DEPTH-2:0], head_onehot_q[REC_QUEUE_DEPTH-1]};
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
      copy_ready[k] = copy_ready[k] && (copied_q > COUNT_W'(k));
    end
    end_line = '0;
    hdr_line_addr = '0;
    for (int i = 0; i < REC_QUEUE_DEPTH; i++) begin
      hdr_onehot[i] = (hdr_slot_q == REC_SLOT_W'(i));
      end_line = end_line | (end_onehot_q[i] ? slot_line_q[i] : '0);
      hdr_line_addr = hdr_line_addr | (hdr_onehot[i] ? slot_line_q[i] : '0);
    end
  end

  // Register the copy that will be head in the next cycle
  // The pops of this cycle and the last pick the copy ahead of the flops,
  // so the merge sees the head from flops and no select after them.
  assign head_offset_next = 2'(merge_pop) + 2'(pop_lines_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ready_q <= 1'b0;
    end else begin
      head_ready_q <= copy_ready[head_offset_next];
    end
  end

  always_ff @(posedge clk) begin
    head_line_q  <= copy_line[head_offset_next];
    head_lines_q <= copy_lines[head_offset_next];
  end

  // Register the record count as the merge will see it
  // The allocation and the pop come late, from the crossing and the merge,
  // so the three possible counts and their compares are formed first and
  // the two late bits only select among them.
  assign count_less = count_kept - COUNT_W'(1);
  assign count_more = count_kept + COUNT_W'(1);

  always_comb begin
    unique case ({
      allocate, merge_pop
    })
      2'b10: begin
        record_count_next = count_more;
        head_valid_next   = (count_more != '0);
        next_valid_next   = (count_more > COUNT_W'(1));
      end
      2'b01: begin
        record_count_next = count_less;
        head_valid_next   = (count_less != '0);
        next_valid_next   = (count_less > COUNT_W'(1));
      end
      default: begin
        record_count_next = count_kept;
        head_valid_next   = (count_kept != '0);
        next_valid_next   = (count_kept > COUNT_W'(1));
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      key_count_q  <= '0;
    end else begin
      head_valid_q <= head_valid_next;
      next_valid_q <= next_valid_next;
      key_count_q  <= record_count_next;
    end
  end

  // Copy the end record's first line for the load cycle
  // The end pointer stands still from the descriptor's first engine cycle,
  // and the record was allocated before that, so the copy is current then.
  always_ff @(posedge clk) begin
    end_line_q <= end_line;
  end

  // Keys of the head records
  // The key window takes the record count from a flop copy, because the
  // count formed from the registered allocation comes too late for the
  // window and head selects in one cycle.
  ets_port_queue_keys u_keys (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (allocate),
      .write_slot(tail_slot_q),
      .write_key (start_key),
      .write_flag(pending_flag_q),
      .count     (key_count_q),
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
      hdr_slot_q <= cls.hdr_slot;
      header_valid_q <= hdr_valid_q;
      if (hdr_valid_q) begin
        header_addr_q   <= hdr_line_addr;
        header_slot_q   <= hdr_slot_q;
        header_onehot_q <= hdr_onehot;
      end
    end
  end

  // Carry the header line beside its write, without a reset. The slot and
  // line are taken in every cycle, so the classifier's outputs meet no
  // logic ahead of these flops.
  always_ff @(posedge clk) begin
    hdr_line_q <= cls.hdr_line;
    if (hdr_valid_q) begin
      header_data_q <= hdr_line_q;
    end
  end

  // Share the record buffer port: header, then payload, then merge reads
  // The grant shows a free port whether or not a read is requested, and a
  // read takes place when the request meets it
  assign read_free = !header_valid_q && !payload_valid;
  assign read_grant = mrg.rd_req && read_free_q;
  assign buffer_we = header_valid_q || payload_write;
  assign buffer_en = buffer_we || read_grant;
  assign buffer_addr = header_valid_q ? header_addr_q : payload_write ? payload_addr : mrg.rd_addr;
  assign buffer_wdata = header_valid_q ? header_data_q : payload_data;

  // Register the read data, so the merge's packing starts from flops
  ets_ram_sp #(
      .WIDTH       (LINE_W),
      .DEPTH       (REC_BUF_LINES),
      .OUTPUT_STAGE(1'b1)
  ) u_buffer (
      .clk  (clk),
      .en   (buffer_en),
      .we   (buffer_we),
      .addr (buffer_addr),
      .wdata(buffer_wdata),
      .rdata(buffer_rdata)
  );

  // Grant from a flop, formed from the writes of the next cycle
  // A header write follows its registered request by a cycle, and the
  // payload engine gives its next line write a cycle ahead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_free_q <= 1'b1;
    end else begin
      read_free_q <= !hdr_valid_q && !payload_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[0], read_grant};
    end
  end

  // Present the port to the merge
  assign mrg.state = state;
  assign mrg.watermark = watermark;
  assign mrg.head_valid = head_valid_q;
  assign mrg.head_key = head_key;
  assign mrg.head_ready = head_ready_q;
  assign mrg.head_line = head_line_q;
  assign mrg.head_lines = head_lines_q;
  assign mrg.discontinuity = head_flag;
  assign mrg.next_valid = next_valid_q;
  assign mrg.next_key = next_key;
  assign mrg.rd_gnt = read_free_q;
  assign mrg.rd_valid = read_valid_q[1];
  assign mrg.rd_data = buffer_rdata;


endmodule
