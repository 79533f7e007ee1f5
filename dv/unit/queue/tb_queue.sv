// Port crossing and port queue testbench

`timescale 1ps / 1fs

// Testbench processes mix blocking scoreboard updates into clocked blocks
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
// The reset path model catches the raw rx reset without a clock, as the top's
// reset synchronizer does, while the front-end model takes it on its clock
/* verilator lint_off SYNCASYNCNET */
module tb_queue;
  import ets_pkg::*;

  localparam int unsigned CORE_HALF_PS = 938;
  localparam realtime RX_HALF_PS = 3200.32;
  localparam int unsigned MAX_FRAMES = 16384;
  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;
  localparam int unsigned HDR_DELAY_MAX = 48;

  // Clocks and resets
  logic core_clk = 1'b0;
  logic rx_clk = 1'b0;
  logic core_rst_n;
  logic rx_rst_n;

  // The rx clock can be stopped, low, to model a tap that loses its clock
  bit   rx_clock_run = 1'b1;

  always #(CORE_HALF_PS) core_clk = ~core_clk;
  always #(RX_HALF_PS) rx_clk = rx_clock_run ? ~rx_clk : 1'b0;

  // Interfaces and design
  ets_rx_wr_if wr ();
  ets_rx_rd_if rd ();
  ets_classify_if cls ();
  ets_merge_port_if mrg ();
  ets_time_if master ();

  ets_port_cfg_t cfg;
  logic sync_acquired;
  ets_port_state_e state;

  // Model the top's rx reset path where a case needs it: the core reads the
  // capturing flop, and the rx domain takes the reset three edges later
  bit   rx_reset_late = 1'b0;
  logic rx_rst_n_sync;
  logic rx_rst_n_capture;
  logic cdc_rx_rst_n;
  logic cdc_rx_rst_n_capture;

  ets_reset_sync #(
      .STAGES(3)
  ) u_rx_reset_model (
      .clk          (rx_clk),
      .rst_n_in     (rx_rst_n),
      .rst_n        (rx_rst_n_sync),
      .rst_n_capture(rx_rst_n_capture)
  );

  assign cdc_rx_rst_n = rx_reset_late ? rx_rst_n_sync : rx_rst_n;
  assign cdc_rx_rst_n_capture = rx_reset_late ? rx_rst_n_capture : rx_rst_n;

  ets_port_cdc u_cdc (
      .rx_clk          (rx_clk),
      .rx_rst_n        (cdc_rx_rst_n),
      .rx_rst_n_capture(cdc_rx_rst_n_capture),
      .core_clk        (core_clk),
      .core_rst_n      (core_rst_n),
      .wr              (wr),
      .rd              (rd)
  );

  ets_port_queue #(
      .PORT(0)
  ) u_queue (
      .clk              (core_clk),
      .rst_n            (core_rst_n),
      .master           (master),
      .cfg              (cfg),
      .sync_acquired    (sync_acquired),
      .rd               (rd),
      .cls              (cls),
      .mrg              (mrg),
      .state            (state),
      .drops_queue_valid(drops_queue_valid),
      .drops_queue      (drops_queue),
      .drops_reset_valid(drops_reset_valid),
      .drops_reset      (drops_reset),
      .drop_reset       (drop_reset)
  );

  // Internal state that checks read. The netlist keeps no internal names, so
  // its build reads the nearest equivalent at the ports instead.
`ifdef ETS_GLS
  int gls_records = 0;
  bit gls_drain_closed = 1'b0;

  // Count records from start tokens taken while the port is up, less merge
  // pops and aborts, and from zero whenever the port is down and empty. Take
  // the closed drain from the queue's close pulse until the crossing is ready.
  always @(posedge core_clk) begin
    if (!core_rst_n || (state == PORT_DOWN && !mrg.head_valid)) begin
      gls_records <= 0;
    end else begin
      gls_records <= gls_records + int'(rd.start_valid && rd.start_pop && !rd.start.is_tick &&
          !rd.start.is_key &&
          state == PORT_UP && !rd.rx_reset) -
          int'(cls.start_valid && cls.start_remove) - int'(mrg.pop);
    end
    if (!core_rst_n) begin
      gls_drain_closed <= 1'b0;
    end else if (rd.drain_close) begin
      gls_drain_closed <= 1'b1;
    end else if (rd.ready) begin
      gls_drain_closed <= 1'b0;
    end
  end

`define QUEUE_RECORDS gls_records
`define QUEUE_OFFERS_FULL (cls.start_valid && rd.start_valid && !rd.start_pop)
`define QUEUE_OFFERS_RECORD mrg.head_valid
`define QUEUE_OWES_RECORDS mrg.head_valid
`define QUEUE_START_ORPHANED (!rd.start_valid && !mrg.head_valid)
`define QUEUE_PAYLOAD_IDLE 1'b1
`define QUEUE_CROSSING_LOST rd.rx_reset
`define CDC_DRAIN_CLOSED gls_drain_closed
`else
`define QUEUE_RECORDS u_queue.record_count_q
`define QUEUE_OFFERS_FULL (u_queue.offer_count_q == 2'd2)
`define QUEUE_OFFERS_RECORD (u_queue.offer_records_q != 0)
`define QUEUE_OWES_RECORDS (u_queue.u_losses.owed_q != 0)
`define QUEUE_START_ORPHANED (u_queue.u_losses.orphan_q == 1 && u_queue.u_losses.owed_q == 0)
`define QUEUE_PAYLOAD_IDLE !u_queue.u_payload.engine_busy_q
`define QUEUE_CROSSING_LOST u_queue.crossing_lost
`define CDC_DRAIN_CLOSED u_cdc.drain_closed_q
`endif

  // Losses reported for the statistics
  logic                     drops_queue_valid;
  logic        [DROP_W-1:0] drops_queue;
  logic                     drops_reset_valid;
  logic        [DROP_W-1:0] drops_reset;
  logic                     drop_reset;
  int unsigned              queue_parts = 0;
  int unsigned              cut_parts = 0;
  int unsigned              reset_drops = 0;
  int unsigned              skipped_total = 0;
  int unsigned              record_drops_total = 0;
  int unsigned              record_sfd_total = 0;

  always @(posedge core_clk) begin
    if (core_rst_n) begin
      if (drops_queue_valid) queue_parts <= queue_parts + 32'(drops_queue);
      if (drops_reset_valid) cut_parts <= cut_parts + 32'(drops_reset);
      if (drop_reset) reset_drops <= reset_drops + 1;
    end
  end

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s at %0t", what, $time);
    end
  endtask

  // Deterministic random numbers
  logic [31:0] seed_state = 32'h1234_5678;

  function automatic logic [31:0] rnd();
    seed_state = seed_state ^ (seed_state << 13);
    seed_state = seed_state ^ (seed_state >> 17);
    seed_state = seed_state ^ (seed_state << 5);
    return seed_state;
  endfunction

  // Convert simulation time to a key
  function automatic ets_key_t key_at(input longint unsigned ps);
    ets_key_t key;
    key = '0;
    key.ts.ns = NS_W'(ps / 1000);
    key.ts.frac = FRAC_W'(((ps % 1000) << 16) / 1000);
    return key;
  endfunction

  // Master time
  always_ff @(posedge core_clk) begin
    master.now <= key_at($time);
  end
  assign master.step = 1'b0;
  assign master.step_offset = '0;
  assign master.second = 1'b0;

  // Scoreboard of frames that the rx side wrote
  ets_key_t frame_key[MAX_FRAMES];
  ets_start_t frame_start[MAX_FRAMES];
  ets_start_t frame_key_item[MAX_FRAMES];
  int unsigned frame_keys_taken[MAX_FRAMES];
  int unsigned frame_provisional_target[MAX_FRAMES];
  int unsigned frame_provisional_written[MAX_FRAMES];
  int unsigned frame_provisional_taken[MAX_FRAMES];
  bit frame_same_wanted[MAX_FRAMES];
  int unsigned start_match_index = 0;
  int unsigned frame_length[MAX_FRAMES];
  int unsigned frame_captured[MAX_FRAMES];
  int unsigned frame_sfd_drops[MAX_FRAMES];
  int unsigned frame_count = 0;
  int unsigned sfd_drops_since = 0;
  int unsigned total_sfd_drops = 0;
  int unsigned matched_index = 0;
  int unsigned records_by_provisional[4] = '{default: 0};
  int unsigned emitted = 0;
  int unsigned emitted_flagged = 0;

  function automatic logic [63:0] word_of(input int unsigned frame, input int unsigned word);
    return {16'hDA7A, 16'(frame), 8'(word), 8'(frame >> 16), 8'h5A ^ 8'(word), 8'h3C};
  endfunction

  // Provisional key item of a frame, distinct for each index
  function automatic ets_start_t provisional_item(input int unsigned frame,
                                                  input int unsigned index);
    ets_start_t item = '0;
    item.is_key = 1'b1;
    item.key_late = 1'b1;
    item.epoch = frame_key[frame].epoch;
    item.ts = frame_key[frame].ts;
    item.tags = 2'(index);
    item.ptp = index[0];
    item.key.data = KEY_DATA_W'({16'hC0DE, 8'(index), 32'(frame)});
    return item;
  endfunction

  // Write the next provisional item of a frame
  function automatic ets_start_t next_provisional(input int unsigned frame);
    ets_start_t item = provisional_item(frame, frame_provisional_written[frame]);
    frame_provisional_written[frame]++;
    return item;
  endfunction

  // Settle the final key item of a frame as it is written: it repeats the
  // last provisional key, with key_same set, on a random choice
  function automatic ets_start_t final_item(input int unsigned frame);
    if (frame_provisional_written[frame] != 0 && frame_same_wanted[frame]) begin
      frame_key_item[frame].key = provisional_item(frame, frame_provisional_written[frame] - 1).key;
      frame_key_item[frame].key_same = 1'b1;
    end
    return frame_key_item[frame];
  endfunction

  // Rx side model: front end writing the three FIFOs
  typedef enum int {
    RX_IDLE,
    RX_FRAME
  } rx_state_e;

  int unsigned rx_traffic = 0;
  int unsigned rx_min_len = 64;
  int unsigned rx_max_len = 64;
  int unsigned rx_gap_extra = 0;
  bit rx_slow = 1'b0;
  bit rx_abandon = 1'b1;
  bit rx_start_early = 1'b0;

  // Late stream keys: the share of frames whose token has key_late set,
  // and where the key item goes (random, before, with or after the end
  // descriptor). A conforming front end never writes it after the end,
  // but the queue must hold the end offer until the key item has moved.
  typedef enum int {
    KEY_ANY,
    KEY_BEFORE,
    KEY_WITH,
    KEY_AFTER
  } key_place_e;

  int unsigned rx_key_percent = 0;
  key_place_e rx_key_place = KEY_ANY;
  bit rx_key_pending;
  key_place_e rx_key_at;
  int unsigned rx_key_cycle;
  int unsigned rx_keys_written = 0;
  // Provisional key items: up to this many for each key_late frame, each
  // written only with room beyond the final item's reservation
  int unsigned rx_provisional_max = 0;
  int unsigned rx_provisional_left;
  int unsigned rx_provisional_cycle;
  int unsigned rx_provisional_written = 0;
  bit rx_cut_on_cfg = 1'b0;
  int unsigned rx_frame_limit = 0;

  ets_rx_cfg_t rx_active;
  ets_rx_cfg_t rx_pending;
  bit rx_pending_valid;
  rx_state_e rx_state;
  int unsigned rx_cycle;
  longint unsigned rx_next_byte;
  int unsigned rx_tick_count;
  int unsigned rx_id;
  int unsigned rx_words;
  int unsigned rx_pushed;
  int unsigned rx_end_cycle;
  int unsigned rx_start_word;
  bit rx_start_done;
  int unsigned rx_drop_counter;
  int unsigned rx_frames_started = 0;
  ets_start_t rx_start;
  logic rx_start_push;
  logic rx_data_push;
  logic rx_end_push;
  logic rx_cfg_applied;
  logic rx_sfd_lost;
  logic rx_sfd_accept;
  longint unsigned frame_end_time[MAX_FRAMES];

  // Gate pushes with ready, as the front end does
  assign wr.start_push = rx_start_push & wr.ready;
  assign wr.data_push = rx_data_push & wr.ready;
  assign wr.end_push = rx_end_push & wr.ready;
  assign wr.cfg_applied = rx_cfg_applied;
  assign wr.sfd_lost = SFD_LOST_W'(rx_sfd_lost);
  assign wr.sfd_accept = rx_sfd_accept;

  // Count start FIFO room less a push still on its way in
  function automatic int unsigned rx_start_spare();
    return (rx_start_push && wr.ready) ? int'(wr.start_free) - 1 : int'(wr.start_free);
  endfunction

  function automatic int unsigned rx_snap_words();
    return (int'(rx_active.snap_len) + 7) / 8;
  endfunction

  always @(posedge rx_clk) begin
    rx_start_push <= 1'b0;
    rx_data_push <= 1'b0;
    rx_end_push <= 1'b0;
    rx_cfg_applied <= 1'b0;
    rx_sfd_lost <= 1'b0;
    rx_sfd_accept <= 1'b0;
    if (!rx_rst_n) begin
      rx_active        <= '0;
      rx_pending_valid <= 1'b0;
      rx_state         <= RX_IDLE;
      rx_next_byte     <= 0;
      rx_tick_count    <= 0;
      rx_drop_counter  <= 0;
      rx_cycle         <= 0;
      rx_key_pending   <= 1'b0;
      rx_provisional_left <= 0;
    end else begin
      rx_cycle <= rx_cycle + 1;
      if (wr.cfg_update) begin
        rx_pending       <= wr.cfg;
        rx_pending_valid <= 1'b1;
      end
      if (!wr.ready && (rx_abandon || rx_state == RX_IDLE)) begin
        // Abandon a frame while the crossing flushes
        rx_state <= RX_IDLE;
        rx_key_pending <= 1'b0;
      end else if (rx_state == RX_IDLE) begin
        if (rx_key_pending && rx_cycle >= rx_key_cycle) begin
          // Write a final key item after its end descriptor
          rx_start_push <= 1'b1;
          wr.start <= final_item(rx_id);
          rx_key_pending <= 1'b0;
          rx_provisional_left <= 0;
          rx_keys_written <= rx_keys_written + 1;
        end else if (rx_key_pending && rx_provisional_left != 0 &&
                     rx_cycle >= rx_provisional_cycle && rx_start_spare() > 1) begin
          // Write a provisional key item after the end descriptor
          rx_start_push <= 1'b1;
          wr.start <= next_provisional(rx_id);
          rx_provisional_left <= rx_provisional_left - 1;
          rx_provisional_cycle <= rx_cycle + 1 + rnd() % 12;
          rx_provisional_written <= rx_provisional_written + 1;
        end else if (rx_key_pending) begin
          // Only ticks go ahead of a key item still to come
          if (rx_active.enable && rx_active.tick_interval != 0) begin
            if (rx_tick_count + 1 >= rx_active.tick_interval) begin
              automatic ets_key_t key = key_at($time);
              rx_tick_count <= 0;
              if (rx_start_spare() > 1 && !key_less(key, rx_active.accept_from)) begin
                rx_start_push <= 1'b1;
                wr.start <= '0;
                wr.start.is_tick <= 1'b1;
                wr.start.epoch <= key.epoch;
                wr.start.ts <= key.ts;
              end
            end else begin
              rx_tick_count <= rx_tick_count + 1;
            end
          end
        end else if (rx_pending_valid && !wr.cfg_update) begin
          // Apply between frames and report it after the last push
          rx_active        <= rx_pending;
          rx_pending_valid <= 1'b0;
          rx_cfg_applied   <= 1'b1;
        end else if (rx_traffic != 0 && rx_active.enable &&
                     longint'(rx_cycle) * 8 >= rx_next_byte &&
                     (rx_frame_limit == 0 || rx_frames_started < rx_frame_limit)) begin
          automatic ets_key_t key = key_at($time);
          automatic int unsigned length = rx_min_len + rnd() % (rx_max_len - rx_min_len + 1);
          automatic
          int unsigned
          captured = (length < rx_active.snap_len) ? length : rx_active.snap_len;
          automatic bit late = (rx_key_percent != 0) && ((rnd() % 100) < rx_key_percent);
          rx_frames_started <= rx_frames_started + 1;
          rx_next_byte <= ((longint'(rx_cycle) * 8 > rx_next_byte + 64) ? longint'(rx_cycle) * 8 :
              rx_next_byte) + longint'((length + 20) * (rx_slow ? 10 : 1) + rx_gap_extra * 8);
          if (!key_less(key, rx_active.accept_from)) begin
            // Reserve a second start FIFO entry for a key item
            if (rx_start_spare() < (late ? 2 : 1) || wr.end_free == 0 ||
                wr.data_free < rx_snap_words()) begin
              rx_drop_counter <= rx_drop_counter + 1;
              rx_sfd_lost <= 1'b1;
              sfd_drops_since <= sfd_drops_since + 1;
              total_sfd_drops <= total_sfd_drops + 1;
            end else begin
              rx_id = frame_count;
              rx_sfd_accept <= 1'b1;
              frame_key[rx_id] = key;
              frame_length[rx_id] = length;
              frame_captured[rx_id] = captured;
              frame_sfd_drops[rx_id] = sfd_drops_since;
              frame_count = frame_count + 1;
              sfd_drops_since <= 0;
              rx_words <= (captured + 7) / 8;
              rx_pushed <= 0;
              rx_end_cycle <= rx_cycle + ((length + 7) / 8) * (rx_slow ? 10 : 1) + 1;
              rx_start_word <= (rx_start_early || late) ? 0 : (rnd() % 4 == 0) ? 99 : rnd() % 3;
              rx_start_done <= 1'b0;
              rx_start <= '0;
              rx_start.epoch <= key.epoch;
              rx_start.ts <= key.ts;
              rx_start.tclass <= CLASS_W'(rx_id);
              rx_start.vid <= VID_W'(rx_id);
              rx_start.key.data <= KEY_DATA_W'({rx_id, key});
              frame_start[rx_id] = '0;
              frame_start[rx_id].epoch = key.epoch;
              frame_start[rx_id].ts = key.ts;
              frame_start[rx_id].tclass = CLASS_W'(rx_id);
              frame_start[rx_id].vid = VID_W'(rx_id);
              frame_start[rx_id].key.data = KEY_DATA_W'({rx_id, key});
              frame_start[rx_id].key_late = late;
              rx_start.key_late <= late;
              frame_key_item[rx_id] = '0;
              frame_keys_taken[rx_id] = 0;
              frame_provisional_target[rx_id] = 0;
              frame_provisional_written[rx_id] = 0;
              frame_provisional_taken[rx_id] = 0;
              frame_same_wanted[rx_id] = rnd() % 2 == 0;
              rx_provisional_left <= 0;
              if (late) begin
                automatic key_place_e place = rx_key_place;
                automatic int unsigned span = ((length + 7) / 8) * (rx_slow ? 10 : 1);
                if (place == KEY_ANY) begin
                  place = key_place_e'(1 + rnd() % 3);
                end
                frame_key_item[rx_id].is_key = 1'b1;
                frame_key_item[rx_id].epoch = key.epoch;
                frame_key_item[rx_id].ts = key.ts;
                frame_key_item[rx_id].tags = 2'(rx_id);
                frame_key_item[rx_id].ptp = rx_id[2];
                frame_key_item[rx_id].key.data = ~KEY_DATA_W'({rx_id, key});
                frame_provisional_target[rx_id] = rnd() % (rx_provisional_max + 1);
                rx_provisional_left <= frame_provisional_target[rx_id];
                rx_provisional_cycle <= rx_cycle + 1 + rnd() % 4;
                rx_key_pending <= 1'b1;
                rx_key_at <= place;
                // Before the end: a few cycles after the token, or late in
                // the frame. After it: soon, or after a tick.
                rx_key_cycle <= (place == KEY_BEFORE) ?
                    rx_cycle + 3 + rnd() % (span > 4 ? span - 3 : 1) :
                    (rnd() % 2 == 0) ? 1 + rnd() % 3 : 18 + rnd() % 8;
              end
              rx_state <= RX_FRAME;
            end
          end
        end else if (rx_active.enable && rx_active.tick_interval != 0) begin
          if (rx_tick_count + 1 >= rx_active.tick_interval) begin
            automatic ets_key_t key = key_at($time);
            rx_tick_count <= 0;
            if (rx_start_spare() != 0 && !key_less(key, rx_active.accept_from)) begin
              rx_start_push <= 1'b1;
              wr.start <= '0;
              wr.start.is_tick <= 1'b1;
              wr.start.epoch <= key.epoch;
              wr.start.ts <= key.ts;
            end
          end else begin
            rx_tick_count <= rx_tick_count + 1;
          end
        end
      end else if (rx_cut_on_cfg && rx_pending_valid && !wr.cfg_update) begin
        // Abandon the frame for a new configuration, which a conforming
        // front end never does, to leave a start token without its end
        rx_active        <= rx_pending;
        rx_pending_valid <= 1'b0;
        rx_cfg_applied   <= 1'b1;
        rx_state         <= RX_IDLE;
        rx_key_pending   <= 1'b0;
      end else begin
        // Push data words, one per valid word
        if (rx_pushed < rx_words && (!rx_slow || (rx_cycle % 10) == 0)) begin
          rx_data_push <= 1'b1;
          wr.data <= word_of(rx_id, rx_pushed);
          rx_pushed <= rx_pushed + 1;
          if (wr.ready && wr.data_free == 0) begin
            $error("rx model pushed into a full data FIFO");
          end
        end
        if (!rx_start_done && (rx_pushed > rx_start_word || rx_cycle >= rx_end_cycle)) begin
          rx_start_push <= 1'b1;
          wr.start <= rx_start;
          rx_start_done <= 1'b1;
        end else if (rx_start_done && rx_key_pending && rx_key_at != KEY_AFTER &&
                     ((rx_key_at == KEY_BEFORE && rx_cycle >= rx_key_cycle) ||
                      (rx_cycle >= rx_end_cycle && rx_pushed == rx_words))) begin
          // Write the final key item before the end descriptor or with it
          rx_start_push <= 1'b1;
          wr.start <= final_item(rx_id);
          rx_key_pending <= 1'b0;
          rx_provisional_left <= 0;
          rx_keys_written <= rx_keys_written + 1;
        end else if (rx_start_done && rx_key_pending && rx_provisional_left != 0 &&
                     rx_cycle >= rx_provisional_cycle && rx_start_spare() > 1) begin
          // Write a provisional key item within the frame
          rx_start_push <= 1'b1;
          wr.start <= next_provisional(rx_id);
          rx_provisional_left <= rx_provisional_left - 1;
          rx_provisional_cycle <= rx_cycle + 1 + rnd() % (rx_slow ? 24 : 4);
          rx_provisional_written <= rx_provisional_written + 1;
        end else if (rx_start_done && rx_key_pending && rx_active.tick_interval != 0) begin
          // Tick within a frame that still owes its key items
          if (rx_tick_count + 1 >= rx_active.tick_interval) begin
            automatic ets_key_t key = key_at($time);
            rx_tick_count <= 0;
            if (rx_start_spare() > 1) begin
              rx_start_push <= 1'b1;
              wr.start <= '0;
              wr.start.is_tick <= 1'b1;
              wr.start.epoch <= key.epoch;
              wr.start.ts <= key.ts;
            end
          end else begin
            rx_tick_count <= rx_tick_count + 1;
          end
        end
        if (rx_cycle >= rx_end_cycle && rx_pushed == rx_words &&
            (rx_start_done || !rx_start.key_late)) begin
          rx_end_push <= 1'b1;
          wr.end_desc <= '0;
          wr.end_desc.length <= LEN_W'(frame_length[rx_id]);
          wr.end_desc.captured <= SNAP_W'(frame_captured[rx_id]);
          wr.end_desc.drops <= DROP_W'(rx_drop_counter);
          wr.end_desc.signature <= 32'(rx_id);
          rx_drop_counter <= 0;
          frame_end_time[rx_id] = $time;
          rx_state <= RX_IDLE;
          rx_tick_count <= 0;
          if (rx_key_pending && rx_key_at == KEY_AFTER) begin
            rx_key_cycle <= rx_cycle + rx_key_cycle;
          end
        end
      end
    end
  end

  // Classifier model
  logic [REC_SLOT_W-1:0] context_slot[$];
  ets_key_t slot_key[REC_QUEUE_DEPTH];
  ets_end_t slot_end[REC_QUEUE_DEPTH];
  int unsigned slot_frame[REC_QUEUE_DEPTH];
  bit slot_key_late[REC_QUEUE_DEPTH];
  bit slot_key_in[REC_QUEUE_DEPTH];
  bit slot_provisional_in[REC_QUEUE_DEPTH];
  int unsigned keys_taken = 0;
  int unsigned provisional_taken = 0;
  int unsigned ticks_between_keys = 0;
  int unsigned key_late_ends = 0;
  logic [REC_SLOT_W-1:0] header_queue_slot[$];
  int unsigned header_queue_due[$];
  int unsigned core_cycle = 0;
  int unsigned take_percent = 75;
  int unsigned end_take_percent = 75;
  ets_key_t last_start_key;
  bit last_start_valid;
  int unsigned starts_taken = 0;
  int unsigned ticks_taken = 0;
  int unsigned ends_taken = 0;
  int unsigned aborts_seen = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
  end

  always @(posedge core_clk) begin
    cls.start_ready <= 1'b0;
    cls.end_ready   <= 1'b0;
    cls.hdr_write   <= 1'b0;
    cls.remove_done <= 1'b0;
    cls.remove_discarded <= 1'b0;
    if (!core_rst_n) begin
      context_slot.delete();
      header_queue_slot.delete();
      header_queue_due.delete();
      last_start_valid <= 1'b0;
      cls.start_ready <= 1'b1;
      cls.end_ready <= 1'b1;
    end else begin
      // Take a key item into the context of its slot
      if (cls.start_valid && cls.start_ready && !cls.start_remove && cls.start.is_key) begin
        automatic bit held = 1'b0;
        foreach (context_slot[i]) begin
          if (context_slot[i] == cls.start_slot) held = 1'b1;
        end
        check(held, "key item for a slot the classifier holds");
        if (held) begin
          automatic int unsigned frame = slot_frame[cls.start_slot];
          check(slot_key_late[cls.start_slot] && !slot_key_in[cls.start_slot],
                "key items only up to the final one of a key_late context");
          if (cls.start.key_late) begin
            check(cls.start == provisional_item(frame, frame_provisional_taken[frame]),
                  "provisional key item passes unchanged and in order");
            frame_provisional_taken[frame]++;
            slot_provisional_in[cls.start_slot] = 1'b1;
          end else begin
            check(frame_provisional_taken[frame] == frame_provisional_written[frame],
                  "every provisional item passes before the final one");
            check(cls.start == frame_key_item[frame], "final key item passes unchanged");
            frame_keys_taken[frame]++;
            slot_key_in[cls.start_slot] = 1'b1;
          end
        end
        if (cls.start.key_late) begin
          provisional_taken <= provisional_taken + 1;
        end else begin
          keys_taken <= keys_taken + 1;
        end
      end

      // Take a start token or tick
      if (cls.start_valid && cls.start_ready && !cls.start_remove && !cls.start.is_key) begin
        if (last_start_valid) begin
          check(!key_less({cls.start.epoch, cls.start.ts}, last_start_key), "start keys in order");
        end
        last_start_key   <= {cls.start.epoch, cls.start.ts};
        last_start_valid <= 1'b1;
        if (cls.start.is_tick) begin
          ticks_taken <= ticks_taken + 1;
          if (context_slot.size() != 0 && slot_provisional_in[context_slot[$]] &&
              !slot_key_in[context_slot[$]] && slot_key_late[context_slot[$]]) begin
            ticks_between_keys <= ticks_between_keys + 1;
          end
        end else begin
          automatic int found = -1;
          for (int unsigned i = start_match_index; i < frame_count; i++) begin
            if (frame_key[i] == {cls.start.epoch, cls.start.ts}) begin
              found = int'(i);
              break;
            end
          end
          check(found >= 0 && cls.start == frame_start[found], "start token passes unchanged");
          if (found >= 0) begin
            start_match_index = unsigned'(found) + 1;
            slot_frame[cls.start_slot] = unsigned'(found);
          end
          slot_key_late[cls.start_slot] = cls.start.key_late;
          slot_key_in[cls.start_slot] = 1'b0;
          slot_provisional_in[cls.start_slot] = 1'b0;
          context_slot.push_back(cls.start_slot);
          slot_key[cls.start_slot] = {cls.start.epoch, cls.start.ts};
          starts_taken <= starts_taken + 1;
        end
      end

      // An end descriptor is offered only once its key item is in
      if (cls.end_valid) begin
        check(!slot_key_late[cls.end_slot] || slot_key_in[cls.end_slot],
              "end offered after its key item");
      end

      // Take an end descriptor
      if (cls.end_valid && cls.end_ready) begin
        if (slot_key_late[cls.end_slot]) begin
          key_late_ends <= key_late_ends + 1;
        end
        ends_taken <= ends_taken + 1;
        if (context_slot.size() == 0) begin
          check(1'b0, "end descriptor with no open context");
        end else begin
          check(cls.end_slot == context_slot[0], "end slot is the oldest open context");
          void'(context_slot.pop_front());
          slot_end[cls.end_slot] = cls.end_desc;
          header_queue_slot.push_back(cls.end_slot);
          header_queue_due.push_back(
              core_cycle + ((rnd() % 2 == 0) ? rnd() % 3 : rnd() % HDR_DELAY_MAX));
        end
      end

      // Drop a removed context and report it
      if (cls.start_valid && cls.start_remove) begin
        aborts_seen <= aborts_seen + 1;
        cls.remove_done <= 1'b1;
        if (context_slot.size() == 0) begin
          check(1'b0, "removal with no open context");
        end else begin
          check(cls.start_slot == context_slot[$], "removal of the youngest context");
          void'(context_slot.pop_back());
          slot_key_late[cls.start_slot] = 1'b0;
        end
      end

      // Write a header line
      if (header_queue_slot.size() != 0 && core_cycle >= header_queue_due[0]) begin
        automatic logic [REC_SLOT_W-1:0] slot = header_queue_slot.pop_front();
        automatic ets_header_line_t line = '0;
        void'(header_queue_due.pop_front());
        line.capture.word0.rec_type = REC_CAPTURE;
        line.capture.word0.epoch = slot_key[slot].epoch;
        line.capture.sec = slot_key[slot].ts.sec;
        line.capture.ns = slot_key[slot].ts.ns;
        line.capture.frac = slot_key[slot].ts.frac;
        line.capture.length = slot_end[slot].length;
        line.capture.captured = slot_end[slot].captured;
        line.capture.drops = slot_end[slot].drops;
        line.detail.xtap_latency = slot_end[slot].signature;
        cls.hdr_write <= 1'b1;
        cls.hdr_slot  <= slot;
        cls.hdr_line  <= line;
      end

      // Decide the next takes
      cls.start_ready <= (rnd() % 100) < take_percent;
      cls.end_ready   <= (rnd() % 100) < end_take_percent;
    end
  end

  // Merge model
  typedef enum int {
    MERGE_IDLE,
    MERGE_READ,
    MERGE_POP
  } merge_state_e;

  merge_state_e merge_state;
  bit merge_stall = 1'b0;
  int unsigned merge_percent = 80;
  ets_key_t merge_key;
  logic merge_flag;
  logic [REC_BUF_ADDR_W-1:0] merge_line;
  int unsigned merge_lines;
  int unsigned merge_issued;
  int unsigned merge_received;
  logic [LINE_W-1:0] merge_data[8];
  ets_key_t expect_next_key;
  bit expect_next_valid;
  ets_key_t last_emitted_key;
  bit last_emitted_valid;
  bit core_gap = 1'b0;
  bit down_since_pop = 1'b0;

  always @(posedge core_clk) begin
    if (mrg.pop) begin
      down_since_pop <= 1'b0;
    end else if (state != PORT_UP) begin
      down_since_pop <= 1'b1;
    end
  end

  task automatic check_record();
    automatic ets_header_line_t line = ets_header_line_t'(merge_data[0]);
    automatic int found = -1;
    automatic int unsigned skipped = 0;
    automatic int unsigned sfd = 0;
    automatic int unsigned words;
    automatic bit payload_ok = 1'b1;
    emitted++;
    if (merge_flag) begin
      emitted_flagged++;
    end
    check(
        line.capture.sec == merge_key.ts.sec && line.capture.ns == merge_key.ts.ns &&
          line.capture.frac == merge_key.ts.frac,
        "header line belongs to the head key");
    if (last_emitted_valid) begin
      check(!key_less(merge_key, last_emitted_key), "records leave in key order");
    end
    last_emitted_key   = merge_key;
    last_emitted_valid = 1'b1;

    // Find the frame
    for (int unsigned i = matched_index; i < frame_count; i++) begin
      if (frame_key[i] == merge_key) begin
        found = int'(i);
        break;
      end
    end
    if (found < 0) begin
      check(1'b0, "record matches a frame that the rx side wrote");
      return;
    end
    for (int unsigned i = matched_index; i <= unsigned'(found); i++) begin
      sfd += frame_sfd_drops[i];
      if (i != unsigned'(found)) begin
        skipped++;
      end
    end
    matched_index = unsigned'(found) + 1;
    skipped_total += skipped;

    // Check fields and payload
    check(line.capture.length == LEN_W'(frame_length[found]), "record length");
    check(line.capture.captured == SNAP_W'(frame_captured[found]), "record captured bytes");
    check(line.detail.xtap_latency == 32'(found), "descriptor paired with its frame");
    check(frame_keys_taken[found] == (frame_start[found].key_late ? 1 : 0),
          "one final key item for each key_late record");
    check(frame_provisional_taken[found] == frame_provisional_written[found],
          "every provisional item of a record passes");
    if (frame_start[found].key_late) begin
      records_by_provisional[(frame_provisional_taken[found] < 3) ?
                             frame_provisional_taken[found] : 3]++;
    end
    check(merge_lines == 1 + (frame_captured[found] + 63) / 64, "record line count");
    words = (frame_captured[found] + 7) / 8;
    for (int unsigned w = 0; w < words; w++) begin
      if (merge_data[1+w/8][(w%8)*64+:64] != word_of(unsigned'(found), w)) begin
        payload_ok = 1'b0;
      end
    end
    for (int unsigned w = words; w < (merge_lines - 1) * 8; w++) begin
      if (merge_data[1+w/8][(w%8)*64+:64] != '0) begin
        payload_ok = 1'b0;
      end
    end
    check(payload_ok, "payload lines hold the frame words");

    // Every frame lost since the previous record is in the drops field,
    // across rx resets and flushes. Only a core reset restarts the count.
    if (core_gap) begin
      check(merge_flag, "first record after a core reset flagged");
      // A model front end that finishes its frame over a core reset leaves
      // an end descriptor that the idle check's flush counts as one frame
      check(line.capture.drops <= DROP_W'(skipped + sfd + (rx_abandon ? 0 : 1)),
            "drop count after a core reset");
      $display("[queue]   first record after a core reset: drops %0d, %0d skipped, %0d at the SFD",
               line.capture.drops, skipped, sfd);
      core_gap = 1'b0;
    end else begin
      check(line.capture.drops == DROP_W'(skipped + sfd), "drop count equals loss");
      if (line.capture.drops != DROP_W'(skipped + sfd)) begin
        $display("[queue]   record %0d: drops %0d, expected %0d (%0d skipped, %0d at the SFD)",
                 found, line.capture.drops, skipped + sfd, skipped, sfd);
      end
      record_drops_total += line.capture.drops;
      record_sfd_total += sfd;
    end
  endtask

  always @(posedge core_clk) begin
    mrg.pop    <= 1'b0;
    mrg.rd_req <= 1'b0;
    if (!core_rst_n) begin
      merge_state <= MERGE_IDLE;
      expect_next_valid <= 1'b0;
      mrg.pop <= 1'b1;
      mrg.rd_req <= 1'b1;
      mrg.rd_addr <= '0;
    end else begin
      unique case (merge_state)
        MERGE_IDLE: begin
          if (mrg.head_valid && mrg.head_ready && !merge_stall &&
              (rnd() % 100) < merge_percent) begin
            // A port that left up may have removed the next record
            if (expect_next_valid && !down_since_pop) begin
              check(mrg.head_key == expect_next_key, "next key becomes the head key");
            end
            merge_key <= mrg.head_key;
            merge_flag <= mrg.discontinuity;
            merge_line <= mrg.head_line;
            merge_lines <= mrg.head_lines;
            merge_issued <= 0;
            merge_received <= 0;
            mrg.rd_req <= 1'b1;
            mrg.rd_addr <= mrg.head_line;
            merge_state <= MERGE_READ;
          end
        end
        MERGE_READ: begin
          automatic int unsigned issued = merge_issued;
          if (mrg.rd_req && mrg.rd_gnt) begin
            issued++;
          end
          merge_issued <= issued;
          if (issued < merge_lines) begin
            mrg.rd_req  <= 1'b1;
            mrg.rd_addr <= merge_line + REC_BUF_ADDR_W'(issued);
          end
          if (mrg.rd_valid) begin
            merge_data[merge_received] = mrg.rd_data;
            merge_received <= merge_received + 1;
            if (merge_received + 1 == merge_lines) begin
              expect_next_valid <= mrg.next_valid;
              expect_next_key <= mrg.next_key;
              mrg.pop <= 1'b1;
              merge_state <= MERGE_POP;
            end
          end
        end
        default: begin
          check(mrg.head_valid && mrg.head_ready && mrg.head_key == merge_key,
                "head unchanged while its lines are read");
          check_record();
          merge_state <= MERGE_IDLE;
        end
      endcase
    end
  end

  // Interface signals that this testbench drives but the queue ignores
  logic unused_inputs;
  assign unused_inputs = ^{master.step, master.step_offset, master.second};

  // Watermark and state observation
  ets_key_t last_watermark;
  int unsigned drain_seen = 0;
  int unsigned up_seen = 0;
  longint unsigned up_time = 0;
  longint unsigned ack_times[$];
  ets_port_state_e last_state;

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      last_state <= PORT_DOWN;
      last_watermark <= '0;
    end else begin
      last_state <= state;
      if (mrg.state != state) begin
        check(1'b0, "merge sees the port state");
      end
      last_watermark <= mrg.watermark;
      if (state == PORT_DRAINING && last_state != PORT_DRAINING) begin
        drain_seen <= drain_seen + 1;
      end
      if (state == PORT_UP && last_state != PORT_UP) begin
        up_seen <= up_seen + 1;
        up_time <= $time;
      end
      if (rd.cfg_ack) begin
        ack_times.push_back($time);
      end
      if (state == PORT_UP && last_state == PORT_UP && key_less(
              mrg.watermark, last_watermark
          )) begin
        check(1'b0, "watermark never moves back while up");
      end
    end
  end

  // First ready cycle after a flush: full room and nothing stale
  logic wr_ready_q;
  logic rd_ready_q;
  int unsigned rx_flushes = 0;
  int unsigned core_flushes = 0;

  always @(posedge rx_clk) begin
    wr_ready_q <= wr.ready;
    if (rx_rst_n && wr.ready && !wr_ready_q) begin
      rx_flushes <= rx_flushes + 1;
      check(
          wr.start_free == START_FIFO_DEPTH && wr.data_free == DATA_FIFO_DEPTH &&
            wr.end_free == END_FIFO_DEPTH,
          "rx side has full room in its first ready cycle");
    end
  end

  always @(posedge core_clk) begin
    rd_ready_q <= rd.ready;
    if (core_rst_n && rd.ready && !rd_ready_q) begin
      core_flushes <= core_flushes + 1;
`ifndef ETS_GLS
      check(!u_queue.u_payload.engine_busy_q && u_queue.open_count_q == 0,
            "queue holds no started record when the crossing returns");
`endif
    end
  end

  // Count header writes that meet a pending payload line, and those that
  // come while a record's payload copy still runs after its end offer
  int unsigned port_collisions = 0;
  int unsigned early_headers = 0;

`ifndef ETS_GLS
  always @(posedge core_clk) begin
    if (core_rst_n && u_queue.header_valid_q && u_queue.u_payload.payload_valid_q) begin
      port_collisions <= port_collisions + 1;
    end
    if (core_rst_n && u_queue.header_valid_q && u_queue.u_payload.copy_busy_q &&
        u_queue.u_payload.copy_accept_q) begin
      early_headers <= early_headers + 1;
    end
  end
`endif

  // Count removals of key_late contexts before and after their key item
  int unsigned removals_owing = 0;
  int unsigned removals_provisional = 0;
  int unsigned removals_keyed = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && cls.start_valid && cls.start_remove && slot_key_late[cls.start_slot]) begin
      if (slot_key_in[cls.start_slot]) removals_keyed <= removals_keyed + 1;
      else if (slot_provisional_in[cls.start_slot]) removals_provisional <= removals_provisional + 1;
      else removals_owing <= removals_owing + 1;
    end
  end

  // Measure the end offer from the end FIFO head, and the key item offer
  // against it, for frames taken one at a time
  logic rd_end_valid_q = 1'b0;
  logic rd_end_popped_q = 1'b0;
  logic cls_end_taken_q = 1'b0;
  bit measure_delays = 1'b0;
  logic cls_end_valid_q = 1'b0;
  logic key_offered;
  logic key_offered_q = 1'b0;
  int unsigned end_head_cycle = 0;
  int unsigned key_offer_cycle = 0;
  int unsigned plain_delay_max = 0;
  int unsigned late_delay_max = 0;
  int unsigned late_delay_min = '1;
  int unsigned late_lead_min = '1;
  int unsigned delays_seen = 0;

  assign key_offered = cls.start_valid && !cls.start_remove && cls.start.is_key &&
      !cls.start.key_late;

  always @(posedge core_clk) begin
    rd_end_valid_q  <= core_rst_n && rd.end_valid;
    rd_end_popped_q <= core_rst_n && rd.end_valid && rd.end_pop;
    cls_end_taken_q <= core_rst_n && cls.end_valid && cls.end_ready;
    cls_end_valid_q <= core_rst_n && cls.end_valid;
    key_offered_q   <= core_rst_n && key_offered;
    if (core_rst_n && measure_delays) begin
      if (rd.end_valid && (!rd_end_valid_q || rd_end_popped_q)) end_head_cycle = core_cycle;
      if (key_offered && !key_offered_q) key_offer_cycle = core_cycle;
      if (cls.end_valid && (!cls_end_valid_q || cls_end_taken_q)) begin
        automatic int unsigned delay = core_cycle - end_head_cycle;
        delays_seen++;
        if (slot_key_late[cls.end_slot]) begin
          if (delay > late_delay_max) late_delay_max = delay;
          if (delay < late_delay_min) late_delay_min = delay;
          if (core_cycle - key_offer_cycle < late_lead_min) begin
            late_lead_min = core_cycle - key_offer_cycle;
          end
        end else if (delay > plain_delay_max) begin
          plain_delay_max = delay;
        end
      end
    end
  end

  // Count key items that leave the crossing right behind their token
  // and key items that leave it with no record room
  int unsigned keys_behind_token = 0;
  int unsigned keys_without_room = 0;

`ifndef ETS_GLS
  always @(posedge core_clk) begin
    if (core_rst_n && u_queue.start_accept && rd.start.is_key && u_queue.allocated_q) begin
      keys_behind_token <= keys_behind_token + 1;
    end
    if (core_rst_n && u_queue.start_accept && rd.start.is_key && !u_queue.start_room) begin
      keys_without_room <= keys_without_room + 1;
    end
  end
`endif

  // Count configuration sends that reach a busy bus
  int unsigned busy_sends = 0;

`ifndef ETS_GLS
  always @(posedge core_clk) begin
    if (core_rst_n && u_cdc.u_cfg_bus.src_send && u_cdc.u_cfg_bus.src_busy) begin
      busy_sends <= busy_sends + 1;
    end
  end
`endif

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge core_clk);
    $fatal(1, "watchdog: %0d core cycles", WATCHDOG_CYCLES);
  end

  // Helpers
  task automatic core_cycles(input int unsigned n);
    repeat (n) @(posedge core_clk);
  endtask

  task automatic wait_state(input ets_port_state_e want, input int unsigned limit,
                            input string what);
    int unsigned n = 0;
    while (state != want && n < limit) begin
      @(posedge core_clk);
      n++;
    end
    check(state == want, what);
`ifndef ETS_GLS
    if (state != want) begin
      $display(
          "[queue]   state %0d quiet %0d ready %0d busy %0d balance %0d fifo %0d%0d%0d engine %0d",
          state, u_queue.u_control.quiet_q, rd.ready, rd.cfg_busy, u_queue.u_control.balance_q,
          rd.start_valid, rd.data_valid, rd.end_valid, u_queue.u_payload.engine_busy_q);
    end
`endif
  endtask

  task automatic wait_drained(input int unsigned limit, input string what);
    int unsigned n = 0;
    while ((mrg.head_valid || merge_state != MERGE_IDLE || rd.start_valid || rd.end_valid) &&
           n < limit) begin
      @(posedge core_clk);
      n++;
    end
    check(!mrg.head_valid && merge_state == MERGE_IDLE, what);
  endtask

  task automatic stop_traffic();
    rx_traffic = 0;
    repeat (3000) @(posedge rx_clk);
  endtask

  task automatic reconfigure(input int unsigned snap);
    cfg.enable = 1'b0;
    wait_state(PORT_DOWN, 20000, "port down after disable");
    cfg.snap_len = SNAP_W'(snap);
    cfg.enable   = 1'b1;
    wait_state(PORT_UP, 20000, "port up after enable");
  endtask

  task automatic account_all(input string what);
    check(matched_index == frame_count, what);
  endtask

  // Without a reset, every skipped frame is a discarded end descriptor that
  // the queue reports as its part of a drops field
  task automatic check_queue_part(input int unsigned parts_before,
                                  input int unsigned skipped_before,
                                  input int unsigned resets_before, input string what);
    $display("[queue]   %s: queue part %0d, skipped frames %0d, reset drops %0d", what,
             queue_parts - parts_before, skipped_total - skipped_before,
             reset_drops - resets_before);
    check(
        queue_parts - parts_before == skipped_total - skipped_before && reset_drops == resets_before,
        $sformatf("%s: queue part equals the skipped frames, no reset drop", what));
  endtask

  // Every frame lost around a reset or flush is in exactly one count: a
  // skipped frame is a discarded end descriptor or a frame cut off, the cut
  // part of the drops fields equals the reset drops, and the rest of the
  // drops fields are the frames dropped at the SFD
  typedef struct {
    int unsigned parts;
    int unsigned cuts;
    int unsigned resets;
    int unsigned skipped;
    int unsigned drops;
    int unsigned sfd;
    int unsigned emitted;
    int unsigned flagged;
  } loss_mark_t;

  function automatic loss_mark_t loss_mark();
    loss_mark_t mark;
    mark.parts = queue_parts;
    mark.cuts = cut_parts;
    mark.resets = reset_drops;
    mark.skipped = skipped_total;
    mark.drops = record_drops_total;
    mark.sfd = record_sfd_total;
    mark.emitted = emitted;
    mark.flagged = emitted_flagged;
    return mark;
  endfunction

  task automatic check_losses(input loss_mark_t mark, input string what);
    automatic int unsigned parts = queue_parts - mark.parts;
    automatic int unsigned cuts = cut_parts - mark.cuts;
    automatic int unsigned resets = reset_drops - mark.resets;
    automatic int unsigned skipped = skipped_total - mark.skipped;
    automatic int unsigned drops = record_drops_total - mark.drops;
    automatic int unsigned sfd = record_sfd_total - mark.sfd;
    $display(
        "[queue]   %s: %0d skipped, queue part %0d, reset drops %0d, cut part %0d, %0d at the SFD",
        what, skipped, parts, resets, cuts, sfd);
    check(parts + resets == skipped, $sformatf(
          "%s: skipped frames in the queue part or reset drops", what));
    check(cuts == resets, $sformatf("%s: cut part of the drops fields equals the reset drops", what
          ));
    check(drops - parts - cuts == sfd, $sformatf(
          "%s: rest of the drops fields dropped at the SFD", what));
  endtask

  // Back the crossing up behind a classifier that takes no start token, so
  // the start FIFO fills and frames are dropped at the SFD
  task automatic fill_start_fifo();
    automatic int unsigned n = 0;
    automatic int unsigned drops_before = total_sfd_drops;
    take_percent = 0;
    rx_min_len   = 64;
    rx_max_len   = 64;
    rx_traffic   = 1;
    while (!(wr.start_free == 0 && total_sfd_drops > drops_before + 2) && n < 20000) begin
      @(posedge rx_clk);
      n++;
    end
    check(wr.start_free == 0 && `QUEUE_OFFERS_FULL,
          "start FIFO full behind the classifier");
  endtask

  // Pulse the rx reset between rx edges and come back
  task automatic rx_reset_pulse(input int unsigned cycles);
    @(posedge rx_clk);
    #(1000);
    rx_rst_n = 1'b0;
    repeat (cycles) @(posedge rx_clk);
    #(1000);
    rx_rst_n = 1'b1;
  endtask

  task automatic recover(input string what);
    take_percent = 75;
    end_take_percent = 75;
    merge_stall = 1'b0;
    rx_clock_run = 1'b1;
    wait_state(PORT_UP, 60000, $sformatf("port up after %s", what));
    rx_min_len = 64;
    rx_max_len = 300;
    rx_traffic = 1;
    repeat (800) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, $sformatf("queue drains after %s", what));
    account_all($sformatf("frames around %s emitted or counted", what));
  endtask

  // Test sequence
  initial begin
    int unsigned frames_before;
    int unsigned emitted_before;
    int unsigned flagged_before;
    int unsigned contexts_before;
    int unsigned aborts_before;
    int unsigned parts_before;
    int unsigned skipped_before;
    int unsigned resets_before;
    int unsigned cuts_before;
    loss_mark_t  mark;
    if ($value$plusargs("seed=%d", seed_state)) begin
      seed_state = seed_state ^ 32'h9E37_79B9;
    end
    if (seed_state == 0) begin
      seed_state = 32'h1;
    end
    cfg = '0;
    cfg.byte_time = BYTE_TIME_10G;
    cfg.snap_len = SNAP_W'(128);
    cfg.jabber_limit = LEN_W'(9600);
    cfg.tick_interval = TICK_W'(16);
    cfg.down_timeout = 32'd0;
    sync_acquired = 1'b1;
    core_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    core_cycles(20);
    core_rst_n <= 1'b1;
    @(posedge rx_clk);
    rx_rst_n <= 1'b1;

    // Activation waits for the synchronizer
    $display("[queue] activation");
    sync_acquired = 1'b0;
    cfg.enable = 1'b1;
    core_cycles(2000);
    check(state == PORT_DOWN, "no activation mark_before the slave is acquired");
    sync_acquired = 1'b1;
    wait_state(PORT_UP, 5000, "port up after enable");
    check(!key_less(mrg.watermark, key_at(0)) && mrg.watermark != '0, "watermark starts at T_en");

    // Line-rate 64-byte frames
    $display("[queue] line-rate 64-byte frames, snap 128");
    rx_min_len = 64;
    rx_max_len = 64;
    rx_traffic = 1;
    repeat (2000) @(posedge rx_clk);
    take_percent = 10;
    end_take_percent = 100;
    repeat (2000) @(posedge rx_clk);
    take_percent = 75;
    end_take_percent = 75;
    stop_traffic();
    wait_drained(20000, "queue drains after line-rate traffic");
    account_all("every line-rate frame emitted or counted");
    check(total_sfd_drops == 0, "no frame dropped at line rate");
    $display("[queue]   %0d frames, %0d records", frame_count, emitted);

    // Backpressure from the merge
    $display("[queue] merge backpressure");
    frames_before = frame_count;
    merge_stall = 1'b1;
    rx_traffic = 1;
    repeat (3000) @(posedge rx_clk);
    check(mrg.head_valid && `QUEUE_RECORDS > 100, "record queue fills under backpressure");
    check(rd.start_valid, "start FIFO backs up");
    merge_stall = 1'b0;
    repeat (2000) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after backpressure");
    account_all("every frame emitted or counted after backpressure");
    $display("[queue]   %0d frames, %0d dropped at the SFD and counted",
             frame_count - frames_before, total_sfd_drops);

    // Record queue full at the shortest snap
    $display("[queue] record queue full at snap 64");
    reconfigure(64);
    rx_min_len  = 64;
    rx_max_len  = 64;
    merge_stall = 1'b1;
    rx_traffic  = 1;
    begin
      automatic int unsigned n = 0;
      while (`QUEUE_RECORDS != REC_QUEUE_DEPTH && n < 8000) begin
        @(posedge rx_clk);
        n++;
      end
      check(`QUEUE_RECORDS == REC_QUEUE_DEPTH, "record queue reaches 256 entries");
      repeat (200) @(posedge rx_clk);
      check(`QUEUE_RECORDS == REC_QUEUE_DEPTH && rd.start_valid,
            "full record queue backs up the start FIFO");
    end
    merge_stall = 1'b0;
    repeat (1000) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after filling");
    account_all("every frame emitted or counted after the queue filled");

    // Long frames and snap lengths
    for (int i = 0; i < 3; i++) begin
      automatic int unsigned snap = (i == 0) ? 32 : (i == 1) ? 300 : 128;
      $display("[queue] snap %0d (clamped to 64..256) with 1518-byte and mixed frames", snap);
      reconfigure(snap);
      rx_min_len = 1518;
      rx_max_len = 1518;
      rx_slow = (i == 2);
      rx_traffic = 1;
      repeat (rx_slow ? 8000 : 1500) @(posedge rx_clk);
      rx_min_len = 60;
      rx_max_len = 1518;
      repeat (3000) @(posedge rx_clk);
      stop_traffic();
      wait_drained(50000, "queue drains after long frames");
      account_all("long frames emitted or counted");
      rx_slow = 1'b0;
    end

    // Disable under traffic and during activation
    $display("[queue] disable under traffic");
    flagged_before = emitted_flagged;
    parts_before = queue_parts;
    skipped_before = skipped_total;
    resets_before = reset_drops;
    rx_min_len = 64;
    rx_max_len = 400;
    merge_stall = 1'b1;
    rx_traffic = 1;
    repeat (600) @(posedge rx_clk);
    take_percent = 3;
    while (!(`QUEUE_OFFERS_RECORD && context_slot.size() != 0)) @(posedge core_clk);
    cfg.enable = 1'b0;
    wait_state(PORT_DRAINING, 100, "disable starts draining");
    take_percent = 75;
    merge_stall  = 1'b0;
    wait_state(PORT_DOWN, 20000, "port down after disable");
    check(context_slot.size() == 0, "classifier holds no context after the disable");
    repeat (500) @(posedge rx_clk);
    cfg.enable = 1'b1;
    wait_state(PORT_ACTIVATING, 20000, "port activating after enable");

    // Clear the enable away from the clock edge, so the netlist and the RTL
    // take it at the same edge
    @(negedge core_clk);
    cfg.enable = 1'b0;
    wait_state(PORT_DOWN, 4, "disable during activation returns to down");
    repeat (500) @(posedge rx_clk);
    cfg.enable = 1'b1;
    wait_state(PORT_UP, 20000, "port up after enable");
    repeat (800) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after disable under traffic");
    account_all("frames around the disable emitted or counted");
    check(emitted_flagged == flagged_before, "disable alone sets no discontinuity flag");
    check_queue_part(parts_before, skipped_before, resets_before, "disable");

    // Ticks move the watermark
    $display("[queue] idle ticks");
    begin
      automatic ets_key_t mark_before = mrg.watermark;
      repeat (500) @(posedge rx_clk);
      check(key_less(mark_before, mrg.watermark), "ticks move the watermark");
      check(key_less(mrg.watermark, master.now), "watermark stays below master time");
      check(!mrg.head_valid, "ticks add no records");
    end

    // Timeout takes the port down
    $display("[queue] timeout");
    cfg.down_timeout  = 32'd3000;
    cfg.tick_interval = '0;
    reconfigure(128);
    begin
      automatic int unsigned drains = drain_seen;
      wait_state(PORT_DRAINING, 10000, "timeout starts draining");
      wait_state(PORT_DOWN, 10000, "timeout takes the port down");
      check(drain_seen == drains + 1, "one drain per timeout");
    end
    cfg.tick_interval = TICK_W'(16);
    wait_state(PORT_UP, 20000, "port returns after timeout");
    cfg.down_timeout = 32'd3000;
    core_cycles(6000);
    check(state == PORT_UP, "ticks keep the port up");
    cfg.down_timeout = 32'd0;

    // Rx reset in mid-traffic
    $display("[queue] rx reset in mid-traffic");
    frames_before = frame_count;
    flagged_before = emitted_flagged;
    rx_min_len = 64;
    rx_max_len = 300;
    merge_stall = 1'b1;
    rx_traffic = 1;
    repeat (400) @(posedge rx_clk);
    end_take_percent = 0;
    begin
      automatic int unsigned n = 0;
      while (context_slot.size() < 3 && n < 4000) begin
        @(posedge core_clk);
        n++;
      end
    end
    contexts_before = context_slot.size();
    aborts_before   = aborts_seen;
    parts_before    = queue_parts;
    skipped_before  = skipped_total;
    resets_before   = reset_drops;
    check(contexts_before >= 3, "several unfinished records are open at the rx reset");
    mark = loss_mark();
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    wait_state(PORT_DRAINING, 200, "rx reset starts draining");
    end_take_percent = 75;
    repeat (10) @(posedge rx_clk);
    merge_stall = 1'b0;
    rx_rst_n <= 1'b1;
    wait_state(PORT_DOWN, 20000, "port down after rx reset");
    check(aborts_seen >= aborts_before + contexts_before - 1,
          "unfinished records removed with aborts");
    check(context_slot.size() == 0, "classifier holds no context after the drain");
    wait_state(PORT_UP, 20000, "port up again after rx reset");
    repeat (1500) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after rx reset");
    check(emitted_flagged > flagged_before, "discontinuity flag after rx reset");
    account_all("frames after rx reset emitted or counted");
    check_losses(mark, "rx reset in mid-traffic");

    // Core reset in mid-traffic
    $display("[queue] core reset in mid-traffic");
    flagged_before = emitted_flagged;
    emitted_before = emitted;
    rx_traffic = 1;
    merge_stall = 1'b1;
    repeat (400) @(posedge rx_clk);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    core_cycles(30);
    matched_index = frame_count;
    start_match_index = frame_count;
    last_emitted_valid = 1'b0;
    core_gap = 1'b1;
    core_rst_n <= 1'b1;
    merge_stall = 1'b0;
    @(posedge core_clk);
    check(state == PORT_DOWN && !mrg.head_valid && !cls.start_valid && !cls.end_valid,
          "queue empty in the first cycle after core reset");
    cfg.enable = 1'b1;
    wait_state(PORT_UP, 20000, "port up again after core reset");
    repeat (1500) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after core reset");
    check(emitted > emitted_before, "records flow after core reset");
    check(emitted_flagged > flagged_before, "discontinuity flag after core reset");
    account_all("frames after core reset emitted or counted");

    // Core reset while the front end finishes its frame
    $display("[queue] core reset with the front end finishing its frame");
    flagged_before = emitted_flagged;
    emitted_before = emitted;
    rx_abandon = 1'b0;
    rx_min_len = 200;
    rx_max_len = 400;
    rx_traffic = 1;
    repeat (300) @(posedge rx_clk);
    while (!(rx_state == RX_FRAME && rx_pushed > 2)) @(posedge rx_clk);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    core_cycles(30);
    matched_index = frame_count;
    start_match_index = frame_count;
    last_emitted_valid = 1'b0;
    core_gap = 1'b1;
    core_rst_n <= 1'b1;
    wait_state(PORT_UP, 20000, "port up after core reset with a partial frame");
    repeat (1500) @(posedge rx_clk);
    stop_traffic();
    wait_drained(50000, "queue drains after the partial frame");
    check(emitted > emitted_before, "records flow after the partial frame");
    account_all("frames after the partial frame emitted or counted");
    rx_abandon = 1'b1;

    // Disable in the middle of a long frame at 1 Gb/s: the acknowledge, and
    // with it the next activation, waits for the frame to end
    $display("[queue] disable in the middle of a 1518-byte frame at 1 Gb/s");
    begin
      automatic int unsigned long_id;
      automatic longint unsigned disable_time;
      automatic longint unsigned first_ack = 0;
      emitted_before = emitted;
      parts_before = queue_parts;
      skipped_before = skipped_total;
      resets_before = reset_drops;
      rx_slow = 1'b1;
      rx_min_len = 1518;
      rx_max_len = 1518;
      rx_traffic = 1;
      while (!(rx_state == RX_FRAME && rx_pushed == rx_words && rx_cycle + 1000 < rx_end_cycle)) begin
        @(posedge rx_clk);
      end
      long_id = rx_id;
      rx_traffic = 0;
      @(posedge core_clk);
      disable_time = $time;
      cfg.enable   = 1'b0;
      wait_state(PORT_DOWN, 20000, "port down in the middle of a long frame");
      cfg.enable = 1'b1;
      wait_state(PORT_UP, 40000, "port up after the long frame");
      core_cycles(2);
      foreach (ack_times[i]) begin
        if (first_ack == 0 && ack_times[i] > disable_time) first_ack = ack_times[i];
      end
      check(frame_end_time[long_id] != 0 && first_ack > frame_end_time[long_id],
            "disable acknowledged after the frame in progress ended");
      check(up_time > frame_end_time[long_id], "port up only after the frame in progress ended");
      $display("[queue]   frame end at %0d ns, acknowledge at %0d ns, up at %0d ns",
               frame_end_time[long_id] / 1000, first_ack / 1000, up_time / 1000);
      rx_slow = 1'b0;
      rx_min_len = 64;
      rx_max_len = 300;
      rx_traffic = 1;
      repeat (800) @(posedge rx_clk);
      stop_traffic();
      wait_drained(50000, "queue drains after the long frame");
      check(emitted > emitted_before, "records flow after the long frame");
      account_all("the long frame is counted in the next record");
      check_queue_part(parts_before, skipped_before, resets_before, "long frame");
    end

    // A start token discarded while draining, and its end descriptor lost to
    // an rx reset, then to a forced flush of the crossing
    for (int unsigned flush_case = 0; flush_case < 2; flush_case++) begin
      automatic int unsigned long_id;
      automatic int unsigned n = 0;
      $display("[queue] %s between a start token discard and its end descriptor",
               (flush_case == 0) ? "rx reset" : "forced flush");
      emitted_before = emitted;
      flagged_before = emitted_flagged;
      parts_before = queue_parts;
      skipped_before = skipped_total;
      resets_before = reset_drops;
      cuts_before = cut_parts;

      // Back the start FIFO up behind a classifier that takes nothing
      take_percent = 0;
      rx_min_len = 64;
      rx_max_len = 64;
      rx_traffic = 1;
      while (!`QUEUE_OFFERS_FULL && n < 4000) begin
        @(posedge core_clk);
        n++;
      end
      check(`QUEUE_OFFERS_FULL, "start offers fill");

      // Start a long frame whose start token waits in the crossing
      rx_slow = 1'b1;
      rx_start_early = 1'b1;
      rx_min_len = 1518;
      rx_max_len = 1518;
      while (!(rx_state == RX_FRAME && rx_start_done && frame_length[rx_id] == 1518 &&
               rx_cycle + 1000 < rx_end_cycle)) begin
        @(posedge rx_clk);
      end
      long_id = rx_id;
      rx_traffic = 0;
      core_cycles(20);
      check(rd.start_valid, "long frame's start token waits in the crossing");

      // Disable, so the queue discards the start token
      rx_cut_on_cfg = (flush_case == 1);
      cfg.enable = 1'b0;
      take_percent = 75;
      n = 0;
      while (!(`QUEUE_START_ORPHANED && !rd.end_valid && `QUEUE_PAYLOAD_IDLE) && n < 4000) begin
        @(posedge core_clk);
        n++;
      end
      check(`QUEUE_START_ORPHANED, "long frame's start token discarded with its end still to come");
      if (flush_case == 0) begin
        check(rx_state == RX_FRAME && rx_id == long_id, "long frame still in progress");
      end

      // Lose its end descriptor
      if (flush_case == 0) begin
        @(posedge rx_clk);
        rx_rst_n <= 1'b0;
        repeat (10) @(posedge rx_clk);
        rx_rst_n <= 1'b1;
      end
      wait_state(PORT_DOWN, 20000, "port down after the lost end descriptor");
      n = 0;
      while (reset_drops == resets_before && n < 40000) begin
        @(posedge core_clk);
        n++;
      end
      core_cycles(20);
      check(reset_drops - resets_before == 1, "orphaned frame counted as one reset drop");
      rx_cut_on_cfg = 1'b0;

      // Come back and check the next record
      rx_slow = 1'b0;
      rx_start_early = 1'b0;
      rx_min_len = 64;
      rx_max_len = 300;
      cfg.enable = 1'b1;
      wait_state(PORT_UP, 40000, "port up after the lost end descriptor");
      rx_traffic = 1;
      repeat (3000) @(posedge rx_clk);
      stop_traffic();
      wait_drained(50000, "queue drains after the lost end descriptor");
      check(emitted > emitted_before, "records flow after the lost end descriptor");
      check(emitted_flagged > flagged_before, "next record carries the discontinuity flag");
      account_all("frames around the lost end descriptor emitted or counted");
      $display("[queue]   queue part %0d, reset drops %0d, skipped frames %0d",
               queue_parts - parts_before, reset_drops - resets_before,
               skipped_total - skipped_before);
      check(
          queue_parts - parts_before + reset_drops - resets_before ==
            skipped_total - skipped_before,
          "every lost frame in the queue part or the reset drops");
      check(cut_parts - cuts_before == reset_drops - resets_before,
            "cut part of the drops fields equals the reset drops");
    end

    // Drain with the crossing full of start tokens behind a classifier that
    // takes none, and frames dropped at the SFD
    $display("[queue] drain: rx reset with the start FIFO full");
    mark = loss_mark();
    fill_start_fifo();
    rx_reset_pulse(10);
    begin
      automatic int unsigned n = 0;
      while (!`CDC_DRAIN_CLOSED && n < 40000) begin
        @(posedge core_clk);
        n++;
      end
    end
    check(`CDC_DRAIN_CLOSED && !rd.start_valid && !rd.end_valid && !rd.data_valid,
          "crossing drained before the flush ends");
    recover("a drain of a full start FIFO");
    check(emitted_flagged > mark.flagged, "record after the drain flagged");
    check_losses(mark, "drain of a full start FIFO");

    // SFD drops waiting for an end descriptor, and records started whose
    // end descriptors wait in the crossing
    $display("[queue] drain: SFD drops and end descriptors waiting at an rx reset");
    mark = loss_mark();
    begin
      automatic int unsigned n = 0;
      end_take_percent = 0;
      rx_min_len = 64;
      rx_max_len = 64;
      rx_traffic = 1;
      while (!(rx_drop_counter != 0 && `QUEUE_OWES_RECORDS && rd.end_valid &&
               wr.end_free == 0) && n < 20000) begin
        @(posedge rx_clk);
        n++;
      end
      check(rx_drop_counter != 0, "SFD drops wait for an end descriptor at the reset");
      check(`QUEUE_OWES_RECORDS && rd.end_valid,
            "started records have their end descriptors in the crossing");
`ifndef ETS_GLS
      $display("[queue]   %0d SFD drops waiting, %0d records owed", rx_drop_counter,
               u_queue.u_losses.owed_q);
`endif
      @(posedge rx_clk);
      #(1000);
      rx_rst_n = 1'b0;
      repeat (3) @(posedge rx_clk);
`ifndef ETS_GLS
      check(u_cdc.held_sfd_q != 0, "rx side holds its SFD drops over the reset");
`endif
      end_take_percent = 75;
      repeat (7) @(posedge rx_clk);
      #(1000);
      rx_rst_n = 1'b1;
      wait_state(PORT_DOWN, 40000, "port down after the drain");
    end
    recover("a drain with SFD drops waiting");
    check_losses(mark, "drain with SFD drops waiting");

    // A second rx reset before the drain ends: just after the first one,
    // and once the queue has closed the drain but before the flush is done
    $display("[queue] drain: second rx reset before the drain ends");
    mark = loss_mark();
    fill_start_fifo();
    take_percent = 75;
    rx_reset_pulse(10);
    repeat (2) @(posedge rx_clk);
    rx_reset_pulse(6);
    begin
      automatic int unsigned n = 0;
      while (!`CDC_DRAIN_CLOSED && n < 20000) begin
        @(posedge core_clk);
        n++;
      end
      check(`CDC_DRAIN_CLOSED && !rd.ready, "drain closed before the flush is done");
      #(700);
      rx_rst_n = 1'b0;
      repeat (8) @(posedge rx_clk);
      #(1000);
      rx_rst_n = 1'b1;
    end
    recover("three rx resets");
    check_losses(mark, "second rx reset before the drain ends");

    // Core reset with start tokens in the crossing, and during a drain: it
    // clears the crossing and counts nothing
    for (int unsigned core_case = 0; core_case < 2; core_case++) begin
      automatic int unsigned resets_at_core;
      $display("[queue] drain: core reset %s",
               (core_case == 0) ? "with start tokens in the crossing" : "during a drain");
      fill_start_fifo();
      if (core_case == 1) begin
        take_percent = 75;
        @(posedge rx_clk);
        #(1000);
        rx_rst_n = 1'b0;
        while (!(`QUEUE_CROSSING_LOST && rd.start_valid == 0 && !`CDC_DRAIN_CLOSED)) begin
          @(posedge core_clk);
        end
      end
      @(posedge core_clk);
      core_rst_n <= 1'b0;
      core_cycles(30);
      matched_index = frame_count;
      start_match_index = frame_count;
      last_emitted_valid = 1'b0;
      core_gap = 1'b1;
      core_rst_n <= 1'b1;
      if (core_case == 1) begin
        repeat (5) @(posedge rx_clk);
        #(1000);
        rx_rst_n = 1'b1;
      end
      resets_at_core = reset_drops;
      recover((core_case == 0) ? "a core reset with start tokens" : "a core reset in a drain");
      check(reset_drops == resets_at_core, "a core reset counts nothing");
    end

    // Rx clock stops with start tokens in the crossing: without its reset
    // the tokens are taken as usual, and with its reset the core drains them
    // while the clock stands still and closes once it runs again
    for (int unsigned stop_case = 0; stop_case < 2; stop_case++) begin
      $display("[queue] drain: rx clock stops with start tokens in the crossing, %s",
               (stop_case == 0) ? "no reset" : "reset asserted");
      mark = loss_mark();
      fill_start_fifo();
      @(negedge rx_clk);
      rx_clock_run = 1'b0;
      if (stop_case == 1) begin
        #(2000);
        rx_rst_n = 1'b0;
      end
      take_percent = 75;
      core_cycles(3000);
      check(!rd.start_valid, "start tokens read while the rx clock stands still");
      if (stop_case == 0) begin
        check(state == PORT_UP, "port stays up while the rx clock stands still");
      end else begin
        check(state == PORT_DOWN && `QUEUE_CROSSING_LOST,
              "port down while the clock stands still");
        check(!`CDC_DRAIN_CLOSED && rd.drain_open == 1'b0, "drain waits for the rx clock");
      end
      rx_clock_run = 1'b1;
      if (stop_case == 1) begin
        repeat (5) @(posedge rx_clk);
        #(1000);
        rx_rst_n = 1'b1;
      end
      recover("a stopped rx clock");
      check_losses(mark, (stop_case == 0) ? "stopped rx clock" : "stopped rx clock with its reset");
    end

    // Rx resets swept over rx phases against the last write: the reset
    // asserts between rx edges after a push is set up, so that push lands
    // on the first edge of the reset while the core may see the reset first
    $display("[queue] drain: rx resets swept against the last write");
    mark = loss_mark();
    for (int unsigned phase = 0; phase < 16; phase++) begin
      automatic int unsigned n = 0;
      rx_min_len   = 64;
      rx_max_len   = 64 + (phase % 4) * 100;
      take_percent = (phase % 2 == 0) ? 75 : 10;
      rx_traffic   = 1;
      repeat (150 + phase * 7) @(posedge rx_clk);
      do begin
        @(posedge rx_clk);
        #(100);
        n++;
      end while (!((phase % 3 == 0) ?
                   rx_end_push : (phase % 3 == 1) ? rx_start_push : rx_data_push) && n < 2000);
      check(n < 2000, "a push to reset against");
      #(200);
      repeat (phase % 8) #(780);
      rx_rst_n = 1'b0;
      repeat (4) @(posedge rx_clk);
      #(1000);
      rx_rst_n = 1'b1;
      take_percent = 75;
      wait_state(PORT_UP, 60000, "port up after a swept rx reset");
    end
    recover("swept rx resets");
    check_losses(mark, "rx resets swept against the last write");

    // Short rx resets swept over the cycles around an enable or a disable,
    // with the top's reset path, so that a flush can turn the configuration
    // bus busy between the port queue's decision to send and the send
    rx_reset_late = 1'b1;
    for (int unsigned send_case = 0; send_case < 2; send_case++) begin
      $display("[queue] configuration %s against short rx resets swept over 48 cycles",
               (send_case == 0) ? "enable" : "disable under traffic");
      mark = loss_mark();
      take_percent = 75;
      end_take_percent = 75;
      rx_min_len = 64;
      rx_max_len = 300;
      for (int unsigned point = 0; point < 96; point++) begin
        if (send_case == 0) begin
          cfg.enable = 1'b0;
          wait_state(PORT_DOWN, 20000, "port down before a swept enable");
          core_cycles(300);
        end else begin
          rx_traffic = 1;
          repeat (100) @(posedge rx_clk);
        end
        @(posedge core_clk);
        fork
          begin
            core_cycles(24);
            cfg.enable = (send_case == 0);
          end
          begin
            core_cycles(point / 2);
            #(300);
            repeat (point % 5) #(290);
            rx_rst_n = 1'b0;
            #(6400);
            if (point % 2 == 1) #(6400);
            rx_rst_n = 1'b1;
          end
        join
        rx_traffic = 0;
        cfg.enable = 1'b1;
        wait_state(PORT_UP, 60000, "port up after a reset against a configuration send");
      end
      recover((send_case == 0) ? "resets against an enable" : "resets against a disable");
      check_losses(mark, (send_case == 0) ? "resets against an enable" : "resets against a disable");
    end
    rx_reset_late = 1'b0;

`ifndef ETS_GLS
    // Make the configuration bus busy in exactly the cycle of an enabling
    // and of a disabling send, as the first cycle of a flush does, so it
    // turns busy between the decision and the send. The rest of the crossing
    // stays ready, which keeps its own checks quiet.
    for (int unsigned withdraw_case = 0; withdraw_case < 2; withdraw_case++) begin
      automatic int unsigned n = 0;
      $display("[queue] %s send meets a configuration bus that has just turned busy",
               (withdraw_case == 0) ? "enabling" : "disabling");
      mark = loss_mark();
      if (withdraw_case == 0) begin
        cfg.enable = 1'b0;
        wait_state(PORT_DOWN, 20000, "port down before the enabling send");
        core_cycles(300);
        cfg.enable = 1'b1;
      end else begin
        rx_traffic = 1;
        repeat (200) @(posedge rx_clk);
        cfg.enable = 1'b0;
      end
      do begin
        @(negedge core_clk);
        n++;
      end while (!(u_queue.u_control.send_enable || u_queue.u_control.send_disable) && n < 20000);
      check(n < 20000, "a configuration send is decided");
      @(posedge core_clk);
      #(100);
      force u_cdc.u_cfg_bus.src_busy = 1'b1;
      @(posedge core_clk);
      #(100);
      release u_cdc.u_cfg_bus.src_busy;
      rx_traffic = 0;
      cfg.enable = 1'b1;
      recover((withdraw_case == 0) ? "an enabling send withdrawn" : "a disabling send withdrawn");
      check_losses(mark, (withdraw_case == 0) ? "enabling send withdrawn" :
                   "disabling send withdrawn");
    end
`endif

    // The rx clock stops while the port is activating, and the synchronizer
    // drops sync_acquired as its loop does for a stopped slave. The port must
    // return to down, so its T_en holds no other port back, and come up
    // again once the clock runs and the slave is acquired.
    $display("[queue] rx clock stops while the port is activating");
    mark = loss_mark();
    cfg.enable = 1'b0;
    wait_state(PORT_DOWN, 20000, "port down before an activation");
    core_cycles(300);
    cfg.enable = 1'b1;
    wait_state(PORT_ACTIVATING, 20000, "port activating");
    @(negedge rx_clk);
    rx_clock_run = 1'b0;
    core_cycles(20);
    sync_acquired = 1'b0;
    wait_state(PORT_DOWN, 4, "activation given up when the slave is lost");
    core_cycles(3000);
    check(state == PORT_DOWN, "port stays down while its rx clock stands still");
    rx_clock_run = 1'b1;
    core_cycles(1000);
    check(state == PORT_DOWN, "no activation before the slave is acquired again");
    sync_acquired = 1'b1;
    recover("an activation given up");
    check_losses(mark, "activation given up");
    check(busy_sends == 0, $sformatf("no configuration sent into a busy bus (%0d sent)", busy_sends));

    // Late stream keys: up to three provisional key items and a final one
    // follow each key_late token, the final one before, with or after the
    // end descriptor, among ticks, under a classifier that takes start
    // items slowly and a merge that stalls
    $display("[queue] late stream keys under traffic");
    mark = loss_mark();
    begin
      automatic int unsigned keys_before = keys_taken;
      automatic int unsigned provisional_before = provisional_taken;
      automatic int unsigned ticks_before = ticks_between_keys;
      automatic int unsigned ends_before = key_late_ends;
      automatic int unsigned by_provisional_before[4] = records_by_provisional;
      rx_key_percent = 60;
      rx_key_place = KEY_ANY;
      rx_provisional_max = 3;
      rx_min_len = 60;
      rx_max_len = 300;
      rx_traffic = 1;
      repeat (4000) @(posedge rx_clk);
      take_percent = 5;
      repeat (3000) @(posedge rx_clk);
      take_percent = 75;
      merge_stall = 1'b1;
      begin
        automatic int unsigned n = 0;
        while (wr.start_free != 0 && n < 30000) begin
          @(posedge rx_clk);
          n++;
        end
        check(wr.start_free == 0, "start FIFO full behind a full record buffer");
      end
      repeat (500) @(posedge rx_clk);
      merge_stall = 1'b0;
      rx_slow = 1'b1;
      rx_min_len = 60;
      rx_max_len = 1518;
      repeat (6000) @(posedge rx_clk);
      rx_slow = 1'b0;
      rx_max_len = 300;

      // Stall the classifier, so key_late tokens wait in the start FIFO with
      // their key items right behind, then take everything at once
      rx_key_percent = 100;
      rx_key_place = KEY_BEFORE;
      take_percent = 0;
      repeat (300) @(posedge rx_clk);
      take_percent = 100;
      repeat (300) @(posedge rx_clk);

      // Stall the merge until the start FIFO is full, so the key items of
      // the last token allocated leave with the record buffer full
      merge_stall = 1'b1;
      begin
        automatic int unsigned n = 0;
        while (wr.start_free != 0 && n < 30000) begin
          @(posedge rx_clk);
          n++;
        end
      end
      merge_stall = 1'b0;
      rx_key_percent = 60;
      rx_key_place = KEY_ANY;
      take_percent = 75;
      stop_traffic();
      wait_drained(50000, "queue drains after late keys");
      account_all("frames with late keys emitted or counted");
      check_losses(mark, "late stream keys");
      $display("[queue]   %0d final and %0d provisional key items taken, %0d key_late ends",
               keys_taken - keys_before, provisional_taken - provisional_before,
               key_late_ends - ends_before);
      check(key_late_ends - ends_before > 150, "key_late frames reach the classifier");
      for (int unsigned n = 0; n < 4; n++) begin
        $display("[queue]   %0d key_late records with %0d%s provisional items",
                 records_by_provisional[n] - by_provisional_before[n], n, (n == 3) ? " or more" : "");
        check(records_by_provisional[n] > by_provisional_before[n],
              $sformatf("key_late records with %0d provisional items", n));
      end
      $display("[queue]   %0d ticks taken between provisional and final key items",
               ticks_between_keys - ticks_before);
      check(ticks_between_keys > ticks_before, "ticks between key items of a frame");
    end

    // The key item written with the end descriptor reaches the classifier
    // ahead of the end offer, which comes as soon as for a frame without one
    $display("[queue] late key latency against the end offer");
    begin
      rx_start_early = 1'b1;
      rx_gap_extra = 40;
      take_percent = 100;
      end_take_percent = 100;
      rx_min_len = 60;
      rx_max_len = 300;
      measure_delays = 1'b1;
      for (int unsigned phase = 0; phase < 3; phase++) begin
        rx_key_percent = (phase == 0) ? 0 : 100;
        rx_key_place = (phase == 1) ? KEY_WITH : KEY_BEFORE;
        rx_provisional_max = (phase == 0) ? 0 : 3;
        rx_traffic = 1;
        repeat (3000) @(posedge rx_clk);
        stop_traffic();
        wait_drained(20000, "queue drains after the latency frames");
      end
      account_all("latency frames emitted");
      measure_delays = 1'b0;
      $display("[queue]   end offer %0d cycles after the end FIFO head without a key item,",
               plain_delay_max);
      $display("[queue]   %0d to %0d with key items, final item offered at least %0d cycles earlier",
               late_delay_min, late_delay_max, late_lead_min);
      check(late_delay_max != 0 && late_delay_max <= plain_delay_max,
            "key items add no cycle to the end offer");
      check(late_lead_min >= 1 && late_lead_min != '1, "final key item offered before the end offer");
      rx_start_early = 1'b0;
      rx_gap_extra = 0;
      take_percent = 75;
      end_take_percent = 75;
    end

    // Removals in every order against the key item: the port is taken down
    // by an rx reset, a disable or a forced flush while key_late frames are
    // in every stage, and the classifier must never see a key item for a
    // slot it no longer holds
    $display("[queue] late keys against rx resets, disables and flushes");
    begin
      automatic int unsigned owing_before = removals_owing;
      automatic int unsigned provisional_before = removals_provisional;
      automatic int unsigned keyed_before = removals_keyed;
      mark = loss_mark();
      rx_key_percent = 100;
      rx_provisional_max = 3;
      for (int unsigned step = 0; step < 24; step++) begin
        automatic int unsigned event_kind = step % 3;
        rx_key_place = key_place_e'(1 + (step / 3) % 3);
        rx_slow = (step % 4) >= 2;
        rx_min_len = 60;
        rx_max_len = rx_slow ? 200 : 400;
        take_percent = (step % 2 == 0) ? 20 : 90;
        rx_traffic = 1;
        repeat (100 + rnd() % (rx_slow ? 2000 : 400)) @(posedge rx_clk);
        if (event_kind == 0) begin
          rx_reset_pulse(3 + rnd() % 8);
        end else begin
          rx_cut_on_cfg = (event_kind == 2);
          @(negedge core_clk);
          cfg.enable = 1'b0;
          wait_state(PORT_DOWN, 40000, "port down under late keys");
          rx_cut_on_cfg = 1'b0;
          @(negedge core_clk);
          cfg.enable = 1'b1;
        end
        wait_state(PORT_UP, 60000, "port up again under late keys");
      end
      rx_slow = 1'b0;
      recover("late keys against removals");
      check_losses(mark, "late keys against removals");
      $display("[queue]   %0d removals before any key item, %0d after a provisional one,",
               removals_owing - owing_before, removals_provisional - provisional_before);
      $display("[queue]   %0d after the final one", removals_keyed - keyed_before);
      check(removals_owing > owing_before && removals_provisional > provisional_before &&
            removals_keyed > keyed_before,
            "removals met key_late contexts before, among and after their key items");
      rx_key_percent = 0;
      rx_key_place = KEY_ANY;
      rx_provisional_max = 0;
    end

    check(rx_flushes >= 4 && core_flushes >= 4, "every reset ends in a checked first cycle");
`ifndef ETS_GLS
    $display("[queue] %0d key items left the crossing in the cycle after their token,",
             keys_behind_token);
    $display("[queue] %0d with no record room", keys_without_room);
    check(keys_behind_token != 0, "key item leaves right behind its token");
    check(keys_without_room != 0, "key items leave without record room");
`endif
`ifndef ETS_GLS
    check(port_collisions > 0, "header writes met pending payload lines");
    $display("[queue] %0d header writes met a pending payload line", port_collisions);
    check(early_headers > 0, "header lines written while a payload copy runs");
    $display("[queue] %0d header writes came during a payload copy", early_headers);
`endif
    $display("[queue] %0d frames written, %0d records emitted, %0d flagged, %0d aborts",
             frame_count, emitted, emitted_flagged, aborts_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "queue tests failed");
    end
    $finish;
  end

`undef QUEUE_RECORDS
`undef QUEUE_OFFERS_FULL
`undef QUEUE_OFFERS_RECORD
`undef QUEUE_OWES_RECORDS
`undef QUEUE_START_ORPHANED
`undef QUEUE_PAYLOAD_IDLE
`undef QUEUE_CROSSING_LOST
`undef CDC_DRAIN_CLOSED

endmodule
