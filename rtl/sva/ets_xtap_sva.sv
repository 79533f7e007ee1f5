// Cross-tap pair bound assertions

module ets_xtap_sva
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             flush,
    input logic                             insert,
    input logic          [  RING_POS_W-1:0] head_pos,
    input logic          [  RING_POS_W-1:0] tail_pos,
    input logic          [  RING_DEPTH-1:0] live,
    input logic          [  RING_DEPTH-1:0] head_row,
    input logic          [  RING_DEPTH-1:0] tail_row,
    input logic          [  RING_DEPTH-1:0] match_row,
    input logic          [  RING_POS_W-1:0] ring_span,
    input logic                             head_steady,
    input logic          [  RING_IDX_W-1:0] ring_write_pos,
    input logic          [  RING_IDX_W-1:0] index_write_pos,
    input logic          [  RING_POS_W-1:0] pending_count,
    input logic          [BUCKET_SLOTS-1:0] occupied       [NUM_WAYS][NUM_BUCKETS],
    input logic                             match,
    input logic          [  RING_IDX_W-1:0] match_index,
    input ets_xloc_t                        match_loc,
    input logic                             expire,
    input ets_xloc_t                        expire_loc,
    input ets_xloc_t                        insert_loc,
    input ets_xloc_hot_t                    insert_hot,
    input ets_xloc_hot_t                    match_hot,
    input ets_xloc_hot_t                    expire_hot,
    input logic                             commit,
    input logic          [     EPOCH_W-1:0] insert_epoch,
    input ets_time_t                        insert_ts,
    input logic                             emit_overflow,
    input logic                             emit_skipped,
    input logic                             timeout_valid,
    input logic                             timeout_take,
    input logic          [KEPT_COUNT_W-1:0] kept_count,
    input logic                             verdict,
    input logic                             result_valid,
    input logic                             result_kind,
    input logic                             taken,
    input logic          [      PORT_W-1:0] taken_port,
    input logic                             untracked,
    input logic          [      PORT_W-1:0] untracked_port
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count failures, so a testbench can add them to its own result
  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("ets_xtap_sva: %s", name);
  endfunction

  // Count live entries and occupied slots
  int unsigned live_count;
  int unsigned slot_count;

  always_comb begin
    live_count = $countones(live);
    slot_count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        slot_count += $countones(occupied[w][b]);
      end
    end
  end

  // Index and ring agree
  a_live_count :
  assert property (live_count == int'(pending_count))
  else fail("pending count differs from the live ring entries");

  a_slot_count :
  assert property (slot_count == int'(pending_count))
  else fail("occupied index slots differ from the live ring entries");

  a_span :
  assert property (RING_POS_W'(tail_pos - head_pos) <= RING_POS_W'(RING_DEPTH))
  else fail("ring span above its depth");

  // Each one-hot row marks the entry of its position
  a_head_row :
  assert property (head_row == (RING_DEPTH'(1) << head_pos[RING_IDX_W-1:0]))
  else fail("head row differs from the head position");

  a_tail_row :
  assert property (tail_row == (RING_DEPTH'(1) << tail_pos[RING_IDX_W-1:0]))
  else fail("tail row differs from the tail position");

  a_match_row :
  assert property (match |-> match_row == (RING_DEPTH'(1) << match_index))
  else fail("match row differs from the matched entry");

  a_insert_hot :
  assert property (insert |-> insert_hot == loc_hot(insert_loc))
  else fail("one-hot insert slot differs from the free slot");

  a_match_hot :
  assert property (match |-> match_hot == loc_hot(match_loc))
  else fail("one-hot match slot differs from the matched slot");

  a_expire_hot :
  assert property (expire |-> expire_hot == loc_hot(expire_loc))
  else fail("one-hot expiry slot differs from the head entry's slot");

  // Flops that stand in for compares of the positions
  a_ring_span :
  assert property (ring_span == RING_POS_W'(tail_pos - head_pos))
  else fail("ring span flop differs from the positions");

  a_head_steady :
  assert property ($past(rst_n) |-> head_steady == (head_pos == $past(head_pos)))
  else fail("head steady flag differs from the head's move");

  a_write_pos :
  assert property ((ring_write_pos == tail_pos[RING_IDX_W-1:0])
                   && (index_write_pos == tail_pos[RING_IDX_W-1:0]))
  else fail("tail index copy differs from the tail");

  // No entry leaves twice
  a_match_live :
  assert property (match |-> live[match_index] && occupied[match_loc.way][match_loc.bucket][match_loc.slot])
  else fail("match of an entry that has left");

  a_expire_live :
  assert property (expire |-> live[head_pos[RING_IDX_W-1:0]]
                   && occupied[expire_loc.way][expire_loc.bucket][expire_loc.slot])
  else fail("expiry of an entry that has left");

  a_match_expire :
  assert property (!(match && expire))
  else fail("match and expiry in one cycle");

  a_expire_idle :
  assert property (expire |-> !commit)
  else fail("expiry beside a commit");

  // Ring order: within an epoch, entries enter in time order
  logic                    last_valid;
  logic      [EPOCH_W-1:0] last_epoch;
  ets_time_t               last_ts;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid <= 1'b0;
    end else if (insert) begin
      last_valid <= 1'b1;
      last_epoch <= insert_epoch;
      last_ts    <= insert_ts;
    end
  end

  a_ring_order :
  assert property (insert && last_valid && (insert_epoch == last_epoch) |-> !(insert_ts < last_ts))
  else fail("ring entry older than its predecessor");

  // Sequence numbers follow the ring
  a_emit_room :
  assert property (!emit_overflow)
  else fail("emission FIFO overflow");

  a_emit_order :
  assert property (!emit_skipped)
  else fail("ring entry passed without its sequence number");

  // Timeout record handshake
  a_timeout_hold :
  assert property (timeout_valid && !timeout_take |=> timeout_valid)
  else fail("timeout record withdrawn");

  // The early verdict and the result with its latency agree
  localparam int unsigned VERDICT_LEAD = XTAP_LATENCY - XTAP_VERDICT_LATENCY;

  a_verdict_result :
  assert property (verdict |-> ##VERDICT_LEAD result_valid && result_kind)
  else fail("verdict without a violating result");

  a_result_verdict :
  assert property (result_valid && result_kind |-> $past(verdict, VERDICT_LEAD))
  else fail("violating result without its verdict");

  // Every frame the pair takes gives its result and any untracked event a
  // fixed time after the grant, so the matcher can join the pairs' events
  // per port in one cycle
  a_result_latency :
  assert property (taken |-> ##XTAP_LATENCY result_valid)
  else fail("result not at the fixed latency");

  a_result_taken :
  assert property (result_valid |-> $past(taken, XTAP_LATENCY))
  else fail("result without a frame taken");

  a_untracked_taken :
  assert property (untracked |-> $past(
      taken, XTAP_LATENCY
  ) && (untracked_port == $past(
      taken_port, XTAP_LATENCY
  )))
  else fail("untracked event without its frame or on another port");

  a_kept_bound :
  assert property (kept_count <= KEPT_COUNT_W'(KEPT_DEPTH))
  else fail("kept list above its depth");

endmodule
