// Port crossing

module ets_port_cdc
  import ets_pkg::*;
(
    input logic            rx_clk,
    input logic            rx_rst_n,
    input logic            rx_rst_n_capture,
    input logic            core_clk,
    input logic            core_rst_n,
          ets_rx_wr_if.cdc wr,
          ets_rx_rd_if.cdc rd
);

  localparam int unsigned START_W = $bits(ets_start_t);
  localparam int unsigned END_W = $bits(ets_end_t);
  localparam int unsigned CFG_W = $bits(ets_rx_cfg_t);

  logic        start_wr_ready;
  logic        data_wr_ready;
  logic        end_wr_ready;
  logic        start_rd_ready;
  logic        data_rd_ready;
  logic        end_rd_ready;
  logic        rx_ready;
  logic        core_ready;

  ets_start_t  start_data;
  ets_end_t    end_data;

  logic        cfg_dst_valid;
  ets_rx_cfg_t cfg_dst_data;
  ets_rx_cfg_t rx_cfg_q;
  logic        rx_cfg_update_q;

  logic        cfg_busy;
  logic        cfg_take;
  logic        cfg_wait_q;
  logic        cfg_src_ready;
  logic        start_wr_peer_reset;
  logic        data_wr_peer_reset;
  logic        end_wr_peer_reset;
  logic        start_rd_peer_reset;
  logic        data_rd_peer_reset;
  logic        end_rd_peer_reset;
  logic        cfg_src_peer_reset;
  logic        cfg_dst_peer_reset;
  logic        core_in_reset;
  logic        rx_in_reset;
  logic        rx_reset_level;
  logic        rx_reset_seen;
  logic        cfg_dst_ready;

  logic        rx_cfg_remote_q;
  logic        apply_wait_q;
  logic        ack_request_q;
  logic        ack_busy;
  logic        ack_send;
  logic        ack_src_ready;
  logic        ack_src_peer_reset;
  logic        ack_dst_valid;
  logic        ack_dst_ready;
  logic        ack_dst_peer_reset;

  // Drain after an rx reset
  localparam int unsigned CUT_W = DRAIN_CUT_W;
  logic              start_draining;
  logic              data_draining;
  logic              end_draining;
  logic              start_drain_final;
  logic              data_drain_final;
  logic              end_drain_final;
  logic              drain_final;
  logic              drain_final_q;
  logic              drain_closed_q;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              core_draining;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              rx_ready_q;
  logic              token_pushed;
  logic              end_pushed;
  logic [DROP_W-1:0] held_sfd_q;
  logic [DROP_W-1:0] held_sfd_base;
  logic [DROP_W-1:0] held_sfd_sub;
  logic [ CUT_W-1:0] held_cut_base;
  logic              held_restart;
  logic              token_pushed_q;
  logic [ CUT_W-1:0] held_cut_q;
  logic [DROP_W-1:0] drain_sfd;
  logic [ CUT_W-1:0] drain_cut;

  // The configuration bus completes before the front end applies the
  // value, and the acknowledge bus carries no data
  /* verilator lint_off UNUSEDSIGNAL */
  logic              cfg_done;
  logic              ack_done;
  logic              ack_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start tokens and ticks
  // The port queue pops without looking at valid, which keeps it off a
  // port to port path, so every push and pop is qualified here.
  ets_async_fifo #(
      .WIDTH(START_W),
      .DEPTH(START_FIFO_DEPTH),
      .DRAIN(1'b1)
  ) u_start_fifo (
      .wr_clk(rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_push(wr.start_push && rx_ready),
      .wr_data(wr.start),
      .wr_free(wr.start_free),
      .wr_ready(start_wr_ready),
      .wr_peer_reset(start_wr_peer_reset),
      .rd_clk(core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rd.start_valid),
      .rd_data(start_data),
      .rd_pop(rd.start_pop && rd.start_valid),
      .rd_ready(start_rd_ready),
      .rd_peer_reset(start_rd_peer_reset),
      .rd_drain_release(drain_closed_q),
      .rd_draining(start_draining),
      .rd_drain_final(start_drain_final)
  );

  assign rd.start = start_data;

  // Realigned data words
  ets_async_fifo #(
      .WIDTH(XGMII_W),
      .DEPTH(DATA_FIFO_DEPTH),
      .DRAIN(1'b1)
  ) u_data_fifo (
      .wr_clk(rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_push(wr.data_push && rx_ready),
      .wr_data(wr.data),
      .wr_free(wr.data_free),
      .wr_ready(data_wr_ready),
      .wr_peer_reset(data_wr_peer_reset),
      .rd_clk(core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rd.data_valid),
      .rd_data(rd.data),
      .rd_pop(rd.data_pop && rd.data_valid),
      .rd_ready(data_rd_ready),
      .rd_peer_reset(data_rd_peer_reset),
      .rd_drain_release(drain_closed_q),
      .rd_draining(data_draining),
      .rd_drain_final(data_drain_final)
  );

  // End descriptors
  ets_async_fifo #(
      .WIDTH(END_W),
      .DEPTH(END_FIFO_DEPTH),
      .DRAIN(1'b1)
  ) u_end_fifo (
      .wr_clk(rx_clk),
      .wr_rst_n(rx_rst_n),
      .wr_push(wr.end_push && rx_ready),
      .wr_data(wr.end_desc),
      .wr_free(wr.end_free),
      .wr_ready(end_wr_ready),
      .wr_peer_reset(end_wr_peer_reset),
      .rd_clk(core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rd.end_valid),
      .rd_data(end_data),
      .rd_pop(rd.end_pop && rd.end_valid),
      .rd_ready(end_rd_ready),
      .rd_peer_reset(end_rd_peer_reset),
      .rd_drain_release(drain_closed_q),
      .rd_draining(end_draining),
      .rd_drain_final(end_drain_final)
  );

  assign rd.end_desc = end_data;

  // Combine ready flags
  assign rx_ready = start_wr_ready & data_wr_ready & end_wr_ready & cfg_dst_ready & ack_src_ready;
  assign core_ready = start_rd_ready & data_rd_ready & end_rd_ready & cfg_src_ready & ack_dst_ready;
  assign wr.ready = rx_ready;
  assign rd.ready = core_ready;

  // Carry the rx reset level into the core
  // The level is taken from the capturing flop of the rx reset synchronizer,
  // which asserts without a clock, so the port goes down even while the rx
  // clock stands still. The drain does not trust it for the final pointers.
  assign rx_reset_level = !rx_rst_n_capture;

  ets_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_rx_reset_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (rx_reset_level),
      .q    (rx_reset_seen)
  );

  // Count what an rx reset would cut off
  // The counts restart when the crossing becomes ready, and are held, not
  // reset, over an rx reset, so the core reads them once the rx side has
  // requested its flush. The front end reports each word a cycle late from
  // flops that follow ready, so its last report lands on the second edge of
  // a reset, and none comes after it.
  // Key items are no frames, so they count nothing
  assign token_pushed = wr.start_push && !wr.start.is_tick && !wr.start.is_key && rx_ready &&
      (wr.start_free != '0);
  assign end_pushed = wr.end_push && rx_ready && (wr.end_free != '0);

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_ready_q <= 1'b0;
    end else begin
      rx_ready_q <= rx_ready;
    end
  end

  // Never count below zero. A conforming front end writes nothing of a frame
  // from before the crossing became ready, but a count that wrapped would
  // add billions of drops to a record.
  always_comb begin
    held_restart  = rx_ready && !rx_ready_q;
    held_sfd_base = (held_restart ? '0 : held_sfd_q) + DROP_W'(wr.sfd_lost);
    held_cut_base = (held_restart ? '0 : held_cut_q) + CUT_W'(wr.sfd_accept);
  end

  // Take each write into a flop first, like the front end's reports, which
  // keeps the crossing's write strobes off the count's adders
  always_ff @(posedge rx_clk) begin
    held_sfd_sub   <= end_pushed ? wr.end_desc.drops : '0;
    token_pushed_q <= token_pushed;
  end

  always_ff @(posedge rx_clk) begin
    held_sfd_q <= (held_sfd_base > held_sfd_sub) ? held_sfd_base - held_sfd_sub : '0;
    held_cut_q <= (token_pushed_q && held_cut_base == '0) ? '0 : held_cut_base - CUT_W'(token_pushed_q);
  end

  // Open the drain once every FIFO has seen the rx side's request, which
  // comes only after its last write has settled. The held counts are
  // sampled from then on, and stand still until the core acknowledges.
  assign drain_final   = start_drain_final & data_drain_final & end_drain_final;
  assign core_draining = start_draining | data_draining | end_draining;

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      drain_final_q  <= 1'b0;
      drain_closed_q <= 1'b0;
    end else begin
      drain_final_q <= drain_final;
      if (core_ready) begin
        drain_closed_q <= 1'b0;
      end else if (rd.drain_close) begin
        drain_closed_q <= 1'b1;
      end
    end
  end

  ets_sync_held #(
      .WIDTH(DROP_W + CUT_W)
  ) u_held_sync (
      .dst_clk   (core_clk),
      .dst_rst_n (core_rst_n),
      .src_data  ({held_sfd_q, held_cut_q}),
      .dst_sample(drain_final),
      .dst_data  ({drain_sfd, drain_cut})
  );

  assign rd.drain_open = drain_final_q && drain_final && !drain_closed_q;
  assign rd.drain_sfd = drain_sfd;
  assign rd.drain_cut = drain_cut;

  // Flag a reset of the other domain
  assign rx_in_reset = start_rd_peer_reset | data_rd_peer_reset | end_rd_peer_reset |
      cfg_src_peer_reset | ack_dst_peer_reset | rx_reset_seen;
  assign core_in_reset = start_wr_peer_reset | data_wr_peer_reset | end_wr_peer_reset |
      cfg_dst_peer_reset | ack_src_peer_reset;
  assign rd.rx_reset = rx_in_reset | ~core_ready;

  // Carry configuration into the rx domain
  // The port queue sends from a flop a cycle after it found the bus free,
  // and a flush can start in between, so a send is passed only while the
  // bus is still free. The port queue undoes a send that is not passed.
  assign cfg_take = rd.cfg_send && !rd.cfg_busy;

  ets_sync_bus #(
      .WIDTH(CFG_W)
  ) u_cfg_bus (
      .src_clk(core_clk),
      .src_rst_n(core_rst_n),
      .src_send(cfg_take),
      .src_data(rd.cfg),
      .src_busy(cfg_busy),
      .src_done(cfg_done),
      .src_ready(cfg_src_ready),
      .src_peer_reset(cfg_src_peer_reset),
      .dst_clk(rx_clk),
      .dst_rst_n(rx_rst_n),
      .dst_valid(cfg_dst_valid),
      .dst_data(cfg_dst_data),
      .dst_ready(cfg_dst_ready),
      .dst_peer_reset(cfg_dst_peer_reset)
  );

  // Stay busy until the acknowledge of the last send has been given, so an
  // acknowledge always answers the most recent send
  always_ff @(posedge core_clk) begin
    if (!core_rst_n || !core_ready) begin
      cfg_wait_q <= 1'b0;
    end else if (cfg_take) begin
      cfg_wait_q <= 1'b1;
    end else if (ack_dst_valid) begin
      cfg_wait_q <= 1'b0;
    end
  end

  assign rd.cfg_busy = cfg_busy | cfg_wait_q;

  // Hold the rx configuration
  // The register falls back to a disabled configuration while the rx side
  // sees a flush, because a core reset takes every port down and the core
  // sends the whole configuration again afterwards.
  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_cfg_q        <= '0;
      rx_cfg_update_q <= 1'b0;
      rx_cfg_remote_q <= 1'b0;
    end else begin
      rx_cfg_update_q <= 1'b0;
      rx_cfg_remote_q <= 1'b0;
      if (!rx_ready || core_in_reset) begin
        rx_cfg_q        <= '0;
        rx_cfg_update_q <= rx_cfg_q.enable;
      end else if (cfg_dst_valid) begin
        rx_cfg_q        <= cfg_dst_data;
        rx_cfg_update_q <= 1'b1;
        rx_cfg_remote_q <= 1'b1;
      end
    end
  end

  assign wr.cfg = rx_cfg_q;
  assign wr.cfg_update = rx_cfg_update_q;

  // Wait for the front end to apply a configuration from the core
  // The wait starts a cycle after the update, so an applied pulse already
  // under way for an earlier update is not taken for this one. A local
  // fallback to disabled starts no wait and gets no acknowledge.
  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n || !rx_ready || core_in_reset) begin
      apply_wait_q  <= 1'b0;
      ack_request_q <= 1'b0;
    end else begin
      if (rx_cfg_remote_q) begin
        apply_wait_q <= 1'b1;
      end else if (apply_wait_q && wr.cfg_applied) begin
        apply_wait_q <= 1'b0;
      end
      if (apply_wait_q && wr.cfg_applied && !rx_cfg_remote_q) begin
        ack_request_q <= 1'b1;
      end else if (ack_send) begin
        ack_request_q <= 1'b0;
      end
    end
  end

  assign ack_send = ack_request_q && !ack_busy;

  // Carry the acknowledge into the core
  ets_sync_bus #(
      .WIDTH(1)
  ) u_ack_bus (
      .src_clk(rx_clk),
      .src_rst_n(rx_rst_n),
      .src_send(ack_send),
      .src_data(1'b1),
      .src_busy(ack_busy),
      .src_done(ack_done),
      .src_ready(ack_src_ready),
      .src_peer_reset(ack_src_peer_reset),
      .dst_clk(core_clk),
      .dst_rst_n(core_rst_n),
      .dst_valid(ack_dst_valid),
      .dst_data(ack_data),
      .dst_ready(ack_dst_ready),
      .dst_peer_reset(ack_dst_peer_reset)
  );

  assign rd.cfg_ack = ack_dst_valid && cfg_wait_q;

endmodule
