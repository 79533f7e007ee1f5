// Asynchronous FIFO proof harness

module ets_async_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned STAGES = 2,
    parameter int unsigned SHOW_BOUND = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 2
) (
    input logic               wr_clk,
    input logic               wr_rst_n,
    input logic               wr_push,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_clk,
    input logic               rd_rst_n,
    input logic               rd_pop,
    input logic [COUNT_W-1:0] tracked_choice
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  logic [  PTR_W-1:0] wr_free;
  logic               wr_ready;
  logic               wr_peer_reset;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic               rd_ready;
  logic               rd_peer_reset;

  // Tracked-entry state
  logic               wr_reset_seen;
  logic               rd_reset_seen;
  logic [COUNT_W-1:0] pushed;
  logic [COUNT_W-1:0] popped;
  logic [COUNT_W-1:0] tracked;
  logic               tracked_in;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] used;
  logic [        3:0] waiting;
  logic               push_taken;
  logic               pop_taken;

  // The FIFO under test clears on every reset and never drains
  /* verilator lint_off UNUSEDSIGNAL */
  logic               rd_draining;
  logic               rd_drain_final;
  /* verilator lint_on UNUSEDSIGNAL */

  ets_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wr_clk          (wr_clk),
      .wr_rst_n        (wr_rst_n),
      .wr_push         (wr_push),
      .wr_data         (wr_data),
      .wr_free         (wr_free),
      .wr_ready        (wr_ready),
      .wr_peer_reset   (wr_peer_reset),
      .rd_clk          (rd_clk),
      .rd_rst_n        (rd_rst_n),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_pop          (rd_pop),
      .rd_ready        (rd_ready),
      .rd_peer_reset   (rd_peer_reset),
      .rd_drain_release(1'b0),
      .rd_draining     (rd_draining),
      .rd_drain_final  (rd_drain_final)
  );

  // Reset each side once at the start
  initial wr_reset_seen = 1'b0;
  initial rd_reset_seen = 1'b0;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) wr_reset_seen <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) rd_reset_seen <= 1'b1;
  end

  always_comb begin
    assume (wr_rst_n == wr_reset_seen);
    assume (rd_rst_n == rd_reset_seen);
  end

  // Push and pop at any time, so a push into a full FIFO must be refused
  assign push_taken = wr_push && (wr_free != '0);
  assign pop_taken  = rd_pop && rd_valid;

  // Count accepted words on each side and keep the tracked one
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      pushed <= '0;
      tracked <= tracked_choice;
      tracked_in <= 1'b0;
    end else if (push_taken) begin
      pushed <= pushed + 1'b1;
      if (pushed == tracked) begin
        tracked_in   <= 1'b1;
        tracked_data <= wr_data;
      end
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      popped  <= '0;
      waiting <= '0;
    end else begin
      if (pop_taken) begin
        popped <= popped + 1'b1;
      end
      if (used != '0 && rd_ready && !rd_valid) begin
        waiting <= waiting + 1'b1;
      end else begin
        waiting <= '0;
      end
    end
  end

  assign used = pushed - popped;

  // Nothing duplicated or reordered, occupancy within depth, and a
  // written word shown within the bound of read clock edges
  always_comb begin
    if (wr_reset_seen && rd_reset_seen) begin
      a_occupancy : assert (used <= COUNT_W'(DEPTH));
      a_free : assert (COUNT_W'(wr_free) <= COUNT_W'(DEPTH) - used);
      a_no_phantom : assert (!rd_valid || used != '0);
      if (rd_valid && tracked_in && popped == tracked) begin
        a_tracked : assert (rd_data == tracked_data);
      end
      a_shown : assert (waiting <= 4'(SHOW_BOUND));
    end
  end

endmodule
