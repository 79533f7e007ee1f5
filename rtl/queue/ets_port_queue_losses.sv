// Port queue losses for statistics

module ets_port_queue_losses
  import ets_pkg::*;
#(
    parameter int unsigned CUT_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Queue events
    input logic             allocate,
    input logic             start_discard,
    input logic             finish_accept,
    input logic             finish_discard,
    input logic             flush_close,
    input logic [CUT_W-1:0] flush_cut,

    // Frames cut off by the closing flush, for the pending count
    output logic                  cut_valid,
    output logic [REC_SLOT_W+2:0] cut_count,

    // Counts for the statistics
    output logic              drops_queue_valid,
    output logic [DROP_W-1:0] drops_queue,
    output logic              drops_reset_valid,
    output logic [DROP_W-1:0] drops_reset,
    output logic              drop_reset
);

  localparam int unsigned OWED_W = REC_SLOT_W + 1;
  localparam int unsigned LOST_W = REC_SLOT_W + 3;

  logic [DROP_W-1:0] discarded_q;
  logic [DROP_W-1:0] reset_part_q;
  logic              reset_high_q;
  logic [DROP_W/2:0] reset_low_q;
  logic [DROP_W/2:0] reset_high;
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W-1:0] orphan_q;
  logic [OWED_W-1:0] orphan_count;
  logic              start_discard_q;
  logic [LOST_W-1:0] lost_q;
  logic              close_q;
  logic [LOST_W-1:0] close_open_q;
  logic [ CUT_W-1:0] close_cut_q;
  logic [LOST_W-1:0] cut_sum;
  logic              consumed;
  logic              retired;
  logic              lost_step;

  // Count discarded end descriptors and cut-off frames until a record
  // carries them
  // The cut part is added in two halves, the high one a cycle later with
  // the carry, and saturates
  assign reset_high = {1'b0, reset_part_q[DROP_W-1:DROP_W/2]} +
      (DROP_W / 2 + 1)'(reset_low_q[DROP_W/2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarded_q       <= '0;
      reset_part_q      <= '0;
      drops_queue_valid <= 1'b0;
      drops_queue       <= '0;
      drops_reset_valid <= 1'b0;
      drops_reset       <= '0;
      reset_high_q      <= 1'b0;
      reset_low_q       <= '0;
    end else begin
      reset_high_q      <= cut_valid;
      reset_low_q       <= {1'b0, reset_part_q[DROP_W/2-1:0]} + (DROP_W / 2 + 1)'(cut_count);
      drops_queue_valid <= finish_accept && (discarded_q != '0);
      drops_queue       <= discarded_q;
      drops_reset_valid <= finish_accept && (reset_part_q != '0);
      drops_reset       <= reset_part_q;
      if (finish_accept) begin
        discarded_q <= '0;
      end else if (finish_discard && (discarded_q != '1)) begin
        discarded_q <= discarded_q + 1'b1;
      end
      if (finish_accept) begin
        reset_part_q <= '0;
      end else if (reset_high_q) begin
        reset_part_q <= reset_high[DROP_W/2] ? '1 : {reset_high[DROP_W/2-1:0], reset_low_q[DROP_W/2-1:0]};
      end
    end
  end

  // Match discarded end descriptors to their frames
  // End descriptors come in frame order. Every record whose end is owed
  // started before any start token was discarded, so a discarded descriptor
  // belongs to an owed record while one is left, and otherwise to a frame
  // whose start token was discarded (an orphan). A discarded start token is
  // counted a cycle late, which keeps the crossing's head off the counts;
  // its end descriptor cannot finish that soon.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_discard_q <= 1'b0;
    end else begin
      start_discard_q <= start_discard;
    end
  end

  assign orphan_count = orphan_q + OWED_W'(start_discard_q);
  assign consumed = finish_accept || (finish_discard && (owed_q != '0));
  assign retired = finish_discard && (owed_q == '0) && (orphan_count != '0);
  assign lost_step = lost_q != '0;

  // Move owed records and orphans to the reset count when a drain or a
  // forced flush closes, together with the frames the rx side accepted
  // without writing a start token. Nothing of theirs can arrive after it.
  // The close is taken into flops first and summed a cycle later.
  assign cut_sum = close_open_q + LOST_W'(close_cut_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q       <= '0;
      orphan_q     <= '0;
      lost_q       <= '0;
      drop_reset   <= 1'b0;
      close_q      <= 1'b0;
      close_open_q <= '0;
      close_cut_q  <= '0;
      cut_valid    <= 1'b0;
      cut_count    <= '0;
    end else begin
      drop_reset   <= lost_step;
      close_q      <= flush_close;
      close_open_q <= LOST_W'(owed_q) + LOST_W'(orphan_count);
      close_cut_q  <= flush_cut;
      cut_valid    <= close_q && (cut_sum != '0);
      cut_count    <= cut_sum;
      if (flush_close) begin
        owed_q   <= '0;
        orphan_q <= '0;
      end else begin
        owed_q   <= owed_q + OWED_W'(allocate) - OWED_W'(consumed);
        orphan_q <= orphan_count - OWED_W'(retired);
      end
      lost_q <= lost_q + (close_q ? cut_sum : '0) - LOST_W'(lost_step);
    end
  end

endmodule
