// Statistics checker

module ets_stats_sva
  import ets_pkg::*;
  import ets_stats_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned FILL_W      = 5
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    // Queue
    input logic              push,
    input logic              pop,
    input logic              head_valid,
    input logic [FILL_W-1:0] used,

    // Slots
    input logic frame_go,
    input logic sweep_go,
    input logic drain_go,
    input logic head_old,
    input logic [PORT_W-1:0] head_port,
    input logic old_pending,
    input logic [NUM_PORTS-1:0] old_ports,
    input logic drain_old,
    input logic port_valid,
    input logic class_valid,
    input logic stream_valid,

    // Snapshot
    input logic snapshot_request,
    input logic busy,
    input logic epoch,
    input logic snapshot_done,
    input logic fetch_request,
    input logic fetching,

    // Losses
    input logic [  EVENT_W-1:0] ring_lost        [NUM_RINGS][NUM_PORTS],
    input logic [NUM_PORTS-1:0] queue_drops_valid,
    input logic [   DROP_W-1:0] queue_part       [NUM_PORTS],
    input logic [   DROP_W-1:0] update_drops,
    input logic [   PORT_W-1:0] update_port
);

  // The queue never overflows and pops only an entry it holds
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (used < FILL_W'(QUEUE_DEPTH)) || pop);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // Tables are read only in the first cycle of a slot
  a_slot_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (port_valid || class_valid || stream_valid) |-> !phase);

  // One user per slot
  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) frame_go |-> !sweep_go && !drain_go);

  // Updates of the old epoch reach every row before those of the new one:
  // no sweep step while an old frame or old counts wait, no new frame of a
  // port whose old counts wait, and no new counts ahead of an old frame
  a_sweep_after_old :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_go |-> !head_old && !old_pending);
  a_frame_after_old_counts :
  assert property (@(posedge clk) disable iff (!rst_n) frame_go && !head_old |-> !old_ports[head_port]);
  a_counts_after_old_frame :
  assert property (@(posedge clk) disable iff (!rst_n) drain_go && head_old |-> drain_old);

  // A refused snapshot leaves the epoch alone
  a_refused_keeps_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (snapshot_request && busy) |=> $stable(
      epoch
  ));

  a_accepted_flips_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (snapshot_request && !busy) |=> (epoch != $past(
      epoch
  )) && busy);

  // The end of a sweep is one pulse
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_done |=> !snapshot_done);

  // A selected value is fetched within eight cycles
  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_request |-> ##[1:8] !fetching);

  // A ring writer's losses fit beside the merge's in one event
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      a_ring_lost_bound :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(ring_lost[r][p]) <= RING_LOST_MAX);
    end
  end

  // The queue's part of a drops field is taken by the port's next update
  // before the queue reports another
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue_part
    a_part_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_drops_valid[p] |-> queue_part[p] == '0);
  end

  // The queue's part never exceeds the drops field it belongs to
  a_part_within :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> queue_part[update_port] <= update_drops);

endmodule
