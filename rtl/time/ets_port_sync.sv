// Port time synchronizer

module ets_port_sync
  import ets_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The port number only labels the instance.
    parameter int unsigned PORT = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                  core_clk,
    input  logic                  core_rst_n,
    input  logic                  rx_clk,
    input  logic                  rx_rst_n,
    input  logic                  rx_rst_n_capture,
           ets_time_if.user       master,
    // verilator lint_off UNUSEDSIGNAL
    // Only the receive increment of the port settings is used here.
    input  ets_port_cfg_t         cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  ets_sync_cfg_t         sync_cfg,
    output logic                  locked,
    output logic                  synced,
           ets_slave_time_if.sync slave
);

  localparam int unsigned GEN_W = 4;

  typedef struct packed {
    logic               adjust;
    logic [EPOCH_W-1:0] epoch;
    logic [GEN_W-1:0]   gen;
    ets_offset_t        offset;
    logic [INCR_W-1:0]  incr;
  } message_t;

  localparam int unsigned MESSAGE_W = $bits(message_t);

  typedef struct packed {
    ets_key_t         key;
    logic [GEN_W-1:0] gen;
  } sample_t;

  localparam int unsigned SAMPLE_W = $bits(sample_t);

  // Take the settings into flops of this port
  // The register block drives every port from one flop, so the loop would
  // otherwise start its logic at the end of a wire across the die. A
  // setting then takes effect one core cycle later.
  (* keep *)ets_sync_cfg_t              sync_cfg_q;
  (* keep *)logic          [INCR_W-1:0] rx_incr_q;

  always_ff @(posedge core_clk) begin
    sync_cfg_q <= sync_cfg;
    rx_incr_q  <= cfg.rx_incr;
  end

  // Steer the slave from the core
  message_t core_msg;
  logic     core_send;
  logic     core_busy;
  logic     sample_valid;
  sample_t  core_sample;
  logic     link_ready;
  logic     rx_beat;

  ets_sync_loop #(
      .GEN_W(GEN_W)
  ) u_loop (
      .clk             (core_clk),
      .rst_n           (core_rst_n),
      .master          (master),
      .rx_incr         (rx_incr_q),
      .sync_cfg        (sync_cfg_q),
      .rx_rst_n_capture(rx_rst_n_capture),
      .rx_beat         (rx_beat),
      .link_ready      (link_ready),
      .sample_valid    (sample_valid),
      .sample_key      (core_sample.key),
      .sample_gen      (core_sample.gen),
      .msg_send        (core_send),
      .msg_adjust      (core_msg.adjust),
      .msg_epoch       (core_msg.epoch),
      .msg_gen         (core_msg.gen),
      .msg_offset      (core_msg.offset),
      .msg_incr        (core_msg.incr),
      .msg_busy        (core_busy),
      .locked          (locked),
      .synced          (synced)
  );

  // Carry messages into the receive domain
  logic     rx_valid;
  message_t rx_msg;

  // verilator lint_off UNUSEDSIGNAL
  // Completion and the destination's flush view are not needed here.
  logic     link_done;
  logic     link_peer_reset;
  logic     rx_link_ready;
  logic     rx_peer_reset;
  // verilator lint_on UNUSEDSIGNAL

  ets_sync_bus #(
      .WIDTH(MESSAGE_W)
  ) u_bus (
      .src_clk       (core_clk),
      .src_rst_n     (core_rst_n),
      .src_send      (core_send),
      .src_data      (core_msg),
      .src_busy      (core_busy),
      .src_done      (link_done),
      .src_ready     (link_ready),
      .src_peer_reset(link_peer_reset),
      .dst_clk       (rx_clk),
      .dst_rst_n     (rx_rst_n),
      .dst_valid     (rx_valid),
      .dst_data      (rx_msg),
      .dst_ready     (rx_link_ready),
      .dst_peer_reset(rx_peer_reset)
  );

  // Carry slave time samples into the core
  logic    sample_send;
  logic    sample_busy;
  sample_t rx_sample;

  // verilator lint_off UNUSEDSIGNAL
  // The loop arms itself after a reset, so the flush views are not needed.
  logic    sample_done;
  logic    sample_ready;
  logic    sample_peer_reset;
  logic    core_sample_ready;
  logic    core_sample_peer_reset;
  // verilator lint_on UNUSEDSIGNAL

  ets_sync_bus #(
      .WIDTH(SAMPLE_W)
  ) u_sample_bus (
      .src_clk       (rx_clk),
      .src_rst_n     (rx_rst_n),
      .src_send      (sample_send),
      .src_data      (rx_sample),
      .src_busy      (sample_busy),
      .src_done      (sample_done),
      .src_ready     (sample_ready),
      .src_peer_reset(sample_peer_reset),
      .dst_clk       (core_clk),
      .dst_rst_n     (core_rst_n),
      .dst_valid     (sample_valid),
      .dst_data      (core_sample),
      .dst_ready     (core_sample_ready),
      .dst_peer_reset(core_sample_peer_reset)
  );

  // Count slave time
  ets_sync_slave #(
      .GEN_W(GEN_W)
  ) u_slave (
      .clk        (rx_clk),
      .rst_n      (rx_rst_n),
      .msg_valid  (rx_valid),
      .msg_adjust (rx_msg.adjust),
      .msg_epoch  (rx_msg.epoch),
      .msg_gen    (rx_msg.gen),
      .msg_offset (rx_msg.offset),
      .msg_incr   (rx_msg.incr),
      .locked     (locked),
      .sample_send(sample_send),
      .sample_busy(sample_busy),
      .sample_key (rx_sample.key),
      .sample_gen (rx_sample.gen),
      .beat       (rx_beat),
      .slave      (slave)
  );

endmodule
