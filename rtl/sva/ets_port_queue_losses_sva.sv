// Port queue loss counter checker

module ets_port_queue_losses_sva
  import ets_pkg::*;
#(
    parameter int unsigned OWED_W = REC_SLOT_W + 1,
    parameter int unsigned LOST_W = REC_SLOT_W + 3,
    parameter int unsigned CUT_W  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              allocate,
    input logic              finish_accept,
    input logic              finish_discard,
    input logic              flush_close,
    input logic [ CUT_W-1:0] flush_cut,
    input logic [OWED_W-1:0] owed_q,
    input logic [OWED_W-1:0] orphan_count,
    input logic              start_discard,
    input logic [LOST_W-1:0] lost_q,
    input logic              drop_reset
);

  // A record is owed only while the record queue could hold it
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owed_q) <= REC_QUEUE_DEPTH);

  // An orphan's end descriptor is in the end FIFO (16), the engine or the
  // frame in progress, so 32 leaves room
  a_orphan_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(orphan_count) <= 32);

  // A start token is discarded only while nothing is allocated
  a_discard_not_allocate :
  assert property (@(posedge clk) disable iff (!rst_n) start_discard |-> !allocate);

  // Nothing starts or finishes when a drain or forced flush closes, nor
  // while its count is added to the pending drops
  a_quiet_when_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |-> !allocate && !finish_accept);
  a_quiet_when_added :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_close |-> (!finish_accept && !finish_discard) [* 6]);

  // A flush closes once, and the next close needs new events
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) flush_close |=> !flush_close);

  // An accepted end descriptor always has its record owed
  a_accept_owed :
  assert property (@(posedge clk) disable iff (!rst_n) finish_accept |-> owed_q != '0);

  // Records cut off never overflow their counter
  a_lost_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_close |-> (33'(lost_q) + 33'(owed_q) + 33'(orphan_count) + 33'(flush_cut)) <
      (33'(1) << LOST_W));

  // Each reset drop comes from a record counted as cut off
  a_drop_from_lost :
  assert property (@(posedge clk) disable iff (!rst_n) drop_reset |-> $past(lost_q != '0));

endmodule
