// Port activation control

module ets_port_queue_control
  import ets_pkg::*;
#(
    parameter int unsigned RES_W = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ets_key_t                    now,
    // The guard bands and rx increment belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ets_port_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        sync_acquired,
    // Crossing state
    input  logic                        crossing_lost,
    input  logic                        cfg_busy,
    input  logic                        cfg_ack,
    input  logic                        start_valid,
    input  logic                        data_valid,
    input  logic                        end_valid,
    output logic                        cfg_send,
    output ets_rx_cfg_t                 cfg_out,
    // Queue and payload engine
    input  logic                        start_popped,
    input  logic                        start_is_record,
    input  logic                        start_accept,
    input  ets_key_t                    start_key,
    input  logic            [      1:0] offer_records,
    input  logic                        offer_take_record,
    input  logic                        abort_step,
    input  logic                        open_any,
    input  logic                        removals_pending,
    input  logic                        queue_empty,
    input  logic                        engine_busy,
    input  logic                        engine_stalled,
    input  logic                        engine_done,
    // Port state
    output ets_port_state_e             state,
    output logic                        is_up,
    output logic                        go_down,
    output logic                        discard_mode,
    output logic                        force_pop,
    output logic                        force_close,
    input  logic                        flush_close,
    output logic            [RES_W-1:0] reserve,
    output ets_key_t                    watermark,
    output logic            [      1:0] abort_skip
);

  localparam int unsigned BALANCE_W = 8;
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

  ets_port_state_e                 state_q;
  quiet_state_e                    quiet_q;
  ets_key_t                        watermark_q;
  ets_key_t                        enable_key_q;
  logic            [    RES_W-1:0] reserve_q;
  logic            [          1:0] abort_skip_q;

  // Configuration sent to the rx domain
  logic                            cfg_send_q;
  ets_rx_cfg_t                     cfg_out_q;
  ets_rx_cfg_t                     rx_cfg;
  logic            [   SNAP_W-1:0] snap_clamped;
  logic            [    RES_W-1:0] reserve_next;
  logic                            send_enable;
  logic                            send_disable;
  logic                            cfg_withdrawn;

  // Idle timeout
  logic            [         31:0] idle_count_q;
  logic                            idle_clear_q;
  logic                            timeout_q;
  logic                            timeout;

  // Drain tracking
  logic                            fifos_empty;
  logic                            settle_blocked;
  logic                            settle_clean;
  logic                            force_closed_q;

  // Frames whose start token left the crossing without their end
  logic signed     [BALANCE_W-1:0] balance_q;
  logic signed     [BALANCE_W-1:0] balance;
  logic                            popped_record_q;

  assign is_up = (state_q == PORT_UP);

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
    rx_cfg.accept_from   = now;
    rx_cfg.byte_time     = cfg.byte_time;
    rx_cfg.phy_latency   = cfg.phy_latency;
    rx_cfg.snap_len      = snap_clamped;
    rx_cfg.jabber_limit  = cfg.jabber_limit;
    rx_cfg.pcp_class     = cfg.pcp_class;
    rx_cfg.default_pcp   = cfg.default_pcp;
    rx_cfg.key_mode      = cfg.key_mode;
    rx_cfg.tick_interval = cfg.tick_interval;
  end

  assign fifos_empty = !start_valid && !data_valid && !end_valid;
  assign send_enable = (state_q == PORT_DOWN) && (quiet_q == QUIET_DONE) && cfg.enable &&
      sync_acquired && !crossing_lost && !cfg_busy && fifos_empty && !engine_busy &&
      (balance == '0);
  assign send_disable = (quiet_q == QUIET_DISABLE) && !is_up && (state_q != PORT_ACTIVATING) &&
      !crossing_lost && !cfg_busy;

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

  // Undo a send that met a busy crossing
  // A flush can turn the bus busy in the very cycle of the send, with no
  // warning in the deciding cycle. The crossing then drops the send, and
  // the port returns to down and to the disabling handshake, which the
  // flush needs anyway.
  assign cfg_withdrawn = cfg_send_q && cfg_busy;

  assign discard_mode = (state_q == PORT_DOWN || state_q == PORT_DRAINING) &&
      (quiet_q == QUIET_SETTLE || quiet_q == QUIET_DONE || quiet_q == QUIET_DISABLE ||
       quiet_q == QUIET_WAIT_ACK);
  assign force_pop = (quiet_q == QUIET_FORCE);
  assign force_close = force_pop && fifos_empty && !engine_busy && !force_closed_q;

  // Leave the forced flush a cycle after its close, once the balance has
  // restarted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_closed_q <= 1'b0;
    end else begin
      force_closed_q <= force_close;
    end
  end

  // Decide to go down
  assign timeout = (cfg.down_timeout != '0) && (idle_count_q >= cfg.down_timeout);
  assign go_down = !cfg.enable || crossing_lost || timeout_q;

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
    idle_clear_q <= !rst_n || !is_up || start_valid;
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
          enable_key_q <= now;
          reserve_q    <= reserve_next;
          // Offer T_en while activating. The watermark left from the last
          // time up can be any number of steps old, and the merge and the
          // schedule controller compare it with the epoch rule.
          if (send_enable) begin
            state_q     <= PORT_ACTIVATING;
            watermark_q <= now;
          end
        end
        // Give up an activation whose slave stops following the master,
        // because its receive clock may have stopped before the enable
        // arrived and the acknowledge would wait for it
        PORT_ACTIVATING: begin
          if (!cfg.enable || !sync_acquired || crossing_lost || cfg_withdrawn) begin
            state_q <= PORT_DOWN;
          end else if (cfg_ack) begin
            state_q     <= PORT_UP;
            watermark_q <= enable_key_q;
          end
        end
        PORT_UP: begin
          if (go_down) begin
            state_q      <= PORT_DRAINING;
            abort_skip_q <= offer_records - 2'(offer_take_record);
          end else if (start_accept) begin
            watermark_q <= start_key;
          end
        end
        PORT_DRAINING: begin
          if (abort_step && abort_skip_q != 2'd0) begin
            abort_skip_q <= abort_skip_q - 2'd1;
          end
          if (!open_any && queue_empty && !removals_pending) begin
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
    if (!rst_n || crossing_lost || cfg_withdrawn) begin
      quiet_q <= QUIET_DISABLE;
    end else begin
      unique case (quiet_q)
        QUIET_DISABLE: begin
          if (send_disable) begin
            quiet_q <= QUIET_WAIT_ACK;
          end
        end
        QUIET_WAIT_ACK: begin
          if (cfg_ack) begin
            quiet_q <= QUIET_SETTLE;
          end
        end
        QUIET_SETTLE: begin
          if (settle_blocked) begin
            quiet_q <= settle_clean ? QUIET_DONE : QUIET_FORCE;
          end
        end
        QUIET_FORCE: begin
          if (force_closed_q) begin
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
          if ((state_q == PORT_ACTIVATING && (!cfg.enable || !sync_acquired)) ||
              (is_up && go_down)) begin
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
  assign settle_blocked = !start_valid && (engine_busy ? engine_stalled : !end_valid);
  assign settle_clean = !engine_busy && !data_valid && (balance == '0);

  // Count frames whose start and end are apart
  // A popped start token is counted a cycle late and added back meanwhile.
  // The count survives a lost crossing, because the drain still brings the
  // ends, and restarts when a drain or forced flush closes and counts the
  // frames left open.
  assign balance = balance_q + BALANCE_W'(popped_record_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush_close) begin
      balance_q       <= '0;
      popped_record_q <= 1'b0;
    end else begin
      balance_q       <= balance - BALANCE_W'(engine_done);
      popped_record_q <= start_popped && start_is_record;
    end
  end

  // Show the port state
  assign state = state_q;
  assign watermark = watermark_q;
  assign reserve = reserve_q;
  assign abort_skip = abort_skip_q;
  assign cfg_send = cfg_send_q;
  assign cfg_out = cfg_out_q;

endmodule
