// Multi-bit toggle handshake with two-sided reset flush

module ets_sync_bus #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STAGES = 2
) (
    // Source side
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_send,
    input  logic [WIDTH-1:0] src_data,
    output logic             src_busy,
    output logic             src_done,
    output logic             src_ready,
    output logic             src_peer_reset,

    // Destination side
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data,
    output logic             dst_ready,
    output logic             dst_peer_reset
);

  logic             src_req;
  logic             src_ack;
  logic             src_alive;
  logic             src_clear;
  logic             src_toggle;
  logic             src_peer_toggle;
  logic             src_pending;
  logic             src_accept;
  logic [WIDTH-1:0] src_hold;

  logic             dst_req;
  logic             dst_ack;
  logic             dst_alive;
  logic             dst_clear;
  logic             dst_toggle;
  logic             dst_peer_toggle;
  logic             dst_capture;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  // Neither side drains, because a flush loses the transfer in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic             src_draining;
  logic             src_drain_final;
  logic             dst_draining;
  logic             dst_drain_final;
  /* verilator lint_on UNUSEDSIGNAL */

  // Source side flush
  ets_cdc_flush #(
      .PTR_W (1),
      .STAGES(STAGES)
  ) u_src_flush (
      .clk          (src_clk),
      .rst_n        (src_rst_n),
      .req          (src_req),
      .ack          (src_ack),
      .alive        (src_alive),
      .peer_req     (dst_req),
      .peer_ack     (dst_ack),
      .peer_alive   (dst_alive),
      .peer_ptr     (dst_toggle),
      .peer_ptr_sync(src_peer_toggle),
      .ready        (src_ready),
      .clear        (src_clear),
      .peer_reset   (src_peer_reset),
      .drain_release(1'b0),
      .draining     (src_draining),
      .drain_final  (src_drain_final)
  );

  // Destination side flush
  ets_cdc_flush #(
      .PTR_W (1),
      .STAGES(STAGES)
  ) u_dst_flush (
      .clk          (dst_clk),
      .rst_n        (dst_rst_n),
      .req          (dst_req),
      .ack          (dst_ack),
      .alive        (dst_alive),
      .peer_req     (src_req),
      .peer_ack     (src_ack),
      .peer_alive   (src_alive),
      .peer_ptr     (src_toggle),
      .peer_ptr_sync(dst_peer_toggle),
      .ready        (dst_ready),
      .clear        (dst_clear),
      .peer_reset   (dst_peer_reset),
      .drain_release(1'b0),
      .draining     (dst_draining),
      .drain_final  (dst_drain_final)
  );

  // Send when idle
  assign src_busy   = !src_ready || (src_toggle != src_peer_toggle);
  assign src_accept = src_send && !src_busy;

  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      src_toggle <= 1'b0;
    end else if (src_accept) begin
      src_toggle <= !src_toggle;
    end
  end

  // Hold the value for the destination. It changes only while no transfer
  // is outstanding, so the destination samples it without a synchronizer.
  always_ff @(posedge src_clk) begin
    if (src_accept) begin
      src_hold <= src_data;
    end
  end

  // Report completion
  always_ff @(posedge src_clk) begin
    if (!src_rst_n || !src_ready) begin
      src_pending <= 1'b0;
      src_done    <= 1'b0;
    end else begin
      src_done <= src_pending && (src_toggle == src_peer_toggle);
      if (src_accept) begin
        src_pending <= 1'b1;
      end else if (src_toggle == src_peer_toggle) begin
        src_pending <= 1'b0;
      end
    end
  end

  // Take a new value
  assign dst_capture = dst_ready && (dst_toggle != dst_peer_toggle);

  always_ff @(posedge dst_clk) begin
    if (dst_clear) begin
      dst_toggle <= 1'b0;
    end else if (dst_capture) begin
      dst_toggle <= !dst_toggle;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= dst_capture;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_hold;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
