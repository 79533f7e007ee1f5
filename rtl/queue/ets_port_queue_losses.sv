// Port queue losses for statistics

module ets_port_queue_losses
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue events
    input logic allocate,
    input logic finish_accept,
    input logic finish_discard,
    input logic crossing_lost,
    input logic force_pop,

    // Counts for the statistics
    output logic              drops_queue_valid,
    output logic [DROP_W-1:0] drops_queue,
    output logic              drop_reset
);

  localparam int unsigned OWED_W = REC_SLOT_W + 1;
  localparam int unsigned LOST_W = REC_SLOT_W + 2;

  logic [DROP_W-1:0] discarded_q;
  logic [OWED_W-1:0] owed_q;
  logic [LOST_W-1:0] lost_q;
  logic              consumed;
  logic              flushed;
  logic              lost_step;

  // Count discarded end descriptors until a record carries them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarded_q       <= '0;
      drops_queue_valid <= 1'b0;
      drops_queue       <= '0;
    end else begin
      drops_queue_valid <= finish_accept && (discarded_q != '0);
      drops_queue       <= discarded_q;
      if (finish_accept) begin
        discarded_q <= '0;
      end else if (finish_discard && (discarded_q != '1)) begin
        discarded_q <= discarded_q + 1'b1;
      end
    end
  end

  // Records whose end descriptor is still owed. End descriptors come in
  // frame order, and every record started before any start token was
  // discarded, so a discarded descriptor belongs to a record while one is
  // owed.
  assign consumed  = finish_accept || (finish_discard && (owed_q != '0));
  assign flushed   = crossing_lost || force_pop;
  assign lost_step = lost_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q     <= '0;
      lost_q     <= '0;
      drop_reset <= 1'b0;
    end else begin
      drop_reset <= lost_step;
      if (flushed) begin
        owed_q <= '0;
        lost_q <= lost_q + LOST_W'(owed_q) - LOST_W'(lost_step);
      end else begin
        owed_q <= owed_q + OWED_W'(allocate) - OWED_W'(consumed);
        lost_q <= lost_q - LOST_W'(lost_step);
      end
    end
  end

endmodule
