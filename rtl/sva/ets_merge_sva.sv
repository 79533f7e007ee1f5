// Merge checker

module ets_merge_sva
  import ets_pkg::*;
#(
    parameter int unsigned CAPTURE_UNITS = 1024
) (
    input logic clk,
    input logic rst_n,

    // Record writes into the capture FIFO
    input logic              cap_valid,
    input logic [       1:0] cap_units,
    input logic [LINE_W-1:0] cap_data,
    input logic              cap_last,
    input logic              cap_step,

    // Steps and the step record they leave
    input logic step,
    input logic step_waiting,
    input logic step_reading,
    input logic step_record_pending,

    // Pick and pop
    input logic [NUM_PORTS-1:0] busy,
    input logic [NUM_PORTS-1:0] pop,

    // Capture FIFO pointers
    input logic [15:0] write_ptr,
    input logic [15:0] commit_ptr,
    input logic [15:0] fetch_ptr,
    input logic [15:0] consume_ptr,
    input logic [ 2:0] window_count,
    input logic [15:0] cap_space,

    // Trigger window list
    input logic       trig_push,
    input logic [3:0] trig_windows_used,
    input logic       trig_hold,
    input logic       trig_discard,

    // Capture records towards the ring writer
    input logic               out_valid,
    input logic               out_ready,
    input logic [ LINE_W-1:0] out_data,
    input logic               out_first,
    input logic               out_last,
    input logic [UNITS_W-1:0] out_units
);

  localparam int unsigned PTR_W = $clog2(CAPTURE_UNITS) + 1;

  logic             in_record;
  ets_key_t         last_key;
  logic             have_key;
  ets_key_t         key;
  ets_capture_hdr_t header;

  assign header = ets_capture_hdr_t'(cap_data[LINE_W/2-1:0]);
  assign key = {header.word0.epoch, header.sec, header.ns, header.frac};

  // Track the first write of each record and the last key written
  // A step record moves the key to the start of its epoch. Without it, a
  // key kept across eight steps with no capture would compare the wrong way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
      have_key  <= 1'b0;
    end else if (cap_valid) begin
      in_record <= !cap_last;
      if (!in_record && cap_step) begin
        last_key <= '{epoch: header.word0.epoch, ts: '0};
        have_key <= 1'b1;
      end else if (!in_record && header.word0.rec_type == REC_CAPTURE) begin
        last_key <= key;
        have_key <= 1'b1;
      end
    end
  end

  // Records leave in nondecreasing (epoch, timestamp) order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && !in_record && !cap_step && header.word0.rec_type == REC_CAPTURE && have_key
      |-> !key_less(
      key, last_key
  ));

  // One or two units a write
  a_units :
  assert property (@(posedge clk) disable iff (!rst_n) cap_valid |-> cap_units inside {2'd1, 2'd2});

  // A pop only ends a record being read
  a_pop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~busy) == '0);

  // FIFO pointers keep their order and the window its bound
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(write_ptr - consume_ptr) <= PTR_W'(CAPTURE_UNITS));
  a_fetch_behind_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(commit_ptr - fetch_ptr) <= PTR_W'(write_ptr - consume_ptr));
  a_commit_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      PTR_W'(write_ptr - commit_ptr) <= PTR_W'(1 + SNAP_MAX / UNIT_BYTES));
  a_space_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cap_space <= 16'(CAPTURE_UNITS));
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) window_count <= 3'd6);

  // Trigger windows never overflow, and a record is held or discarded, not both
  a_trig_windows :
  assert property (@(posedge clk) disable iff (!rst_n) trig_windows_used <= 4'd8);
  a_trig_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) trig_push |-> trig_windows_used < 4'd8);
  a_trig_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) !(trig_hold && trig_discard));

  // The time base refuses a step while a step record is in the merge
  a_step_alone :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !step_waiting && !step_reading);

  // The pending flag ends with the write of the step record
  a_step_written :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      step_record_pending
  ) |-> $past(
      cap_valid && cap_step
  ));

  // Record handshake: valid held until ready, payload stable
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_data, out_first, out_last, out_units}
  ));

endmodule
