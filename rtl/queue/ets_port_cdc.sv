// Port crossing

module ets_port_cdc
  import ets_pkg::*;
(
    input logic            rx_clk,
    input logic            rx_rst_n,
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
  logic        rx_reset_level_q;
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

  // The configuration bus completes before the front end applies the
  // value, and the acknowledge bus carries no data
  /* verilator lint_off UNUSEDSIGNAL */
  logic        cfg_done;
  logic        ack_done;
  logic        ack_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start tokens and ticks
  // The port queue pops without looking at valid, which keeps it off a
  // port to port path, so every push and pop is qualified here.
  ets_async_fifo #(
      .WIDTH(START_W),
      .DEPTH(START_FIFO_DEPTH)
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
      .rd_peer_reset(start_rd_peer_reset)
  );

  assign rd.start = start_data;

  // Realigned data words
  ets_async_fifo #(
      .WIDTH(XGMII_W),
      .DEPTH(DATA_FIFO_DEPTH)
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
      .rd_peer_reset(data_rd_peer_reset)
  );

  // End descriptors
  ets_async_fifo #(
      .WIDTH(END_W),
      .DEPTH(END_FIFO_DEPTH)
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
      .rd_peer_reset(end_rd_peer_reset)
  );

  assign rd.end_desc = end_data;

  // Combine ready flags
  assign rx_ready = start_wr_ready & data_wr_ready & end_wr_ready & cfg_dst_ready & ack_src_ready;
  assign core_ready = start_rd_ready & data_rd_ready & end_rd_ready & cfg_src_ready & ack_dst_ready;
  assign wr.ready = rx_ready;
  assign rd.ready = core_ready;

  // Carry the rx reset level into the core
  // The flush handshake starts only once the rx reset ends, so the level
  // itself is sent across to take the port down while the reset is held.
  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_reset_level_q <= 1'b1;
    end else begin
      rx_reset_level_q <= 1'b0;
    end
  end

  ets_sync_bit #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_rx_reset_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (rx_reset_level_q),
      .q    (rx_reset_seen)
  );

  // Flag a reset of the other domain
  assign rx_in_reset = start_rd_peer_reset | data_rd_peer_reset | end_rd_peer_reset |
      cfg_src_peer_reset | ack_dst_peer_reset | rx_reset_seen;
  assign core_in_reset = start_wr_peer_reset | data_wr_peer_reset | end_wr_peer_reset |
      cfg_dst_peer_reset | ack_src_peer_reset;
  assign rd.rx_reset = rx_in_reset | ~core_ready;

  // Carry configuration into the rx domain
  ets_sync_bus #(
      .WIDTH(CFG_W)
  ) u_cfg_bus (
      .src_clk(core_clk),
      .src_rst_n(core_rst_n),
      .src_send(rd.cfg_send),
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
    end else if (rd.cfg_send) begin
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
