// Port queue checker

module ets_port_queue_sva
  import ets_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input ets_port_state_e                       state_q,
    input logic                                  allocate,
    input logic                                  start_pop,
    input logic                                  start_accept,
    input logic                                  start_is_key,
    input logic                                  start_is_record,
    input logic                                  key_next_q,
    input logic            [                1:0] unsent_records_q,
    input ets_key_t                              start_key,
    input ets_key_t                              watermark_q,
    input logic            [       REC_SLOT_W:0] record_count_q,
    input logic            [       REC_SLOT_W:0] open_count_q,
    input logic            [   REC_BUF_ADDR_W:0] used_lines_q,
    input logic            [                2:0] reserve_q,
    input logic            [     REC_SLOT_W-1:0] head_slot_q,
    input logic            [     REC_SLOT_W-1:0] end_slot_q,
    input logic            [REC_QUEUE_DEPTH-1:0] slot_ready_q,
    input logic                                  header_valid_q,
    input logic                                  hdr_valid_q,
    input logic            [     REC_SLOT_W-1:0] hdr_slot_q,
    input logic            [     REC_SLOT_W-1:0] header_slot_q,
    input logic                                  hdr_write,
    input logic            [     REC_SLOT_W-1:0] hdr_slot,
    input logic                                  abort,
    input logic                                  chan_valid,
    input logic                                  chan_remove,
    input logic                                  chan_ready,
    input logic                                  chan_is_tick,
    input logic                                  chan_is_key,
    input logic                                  chan_key_late,
    input logic                                  chan_key_same,
    input logic            [     REC_SLOT_W-1:0] chan_slot,
    input logic                                  end_chan_valid,
    input logic            [     REC_SLOT_W-1:0] end_chan_slot,
    input logic                                  end_chan_ready,
    input logic                                  remove_done,
    input logic                                  remove_discarded,
    input logic            [       REC_SLOT_W:0] remove_open_q,
    input logic                                  buffer_we,
    input logic                                  read_grant,
    input logic                                  slot_ready_head,
    input logic            [ REC_BUF_ADDR_W-1:0] slot_line_head,
    input logic            [                2:0] slot_lines_head,
    input logic            [ REC_BUF_ADDR_W-1:0] head_line,
    input logic            [                2:0] head_lines,
    input logic                                  force_pop,
    input logic                                  rd_req,
    input logic                                  rd_gnt,
    input logic                                  read_free,
    input logic            [       REC_SLOT_W:0] key_count_q,
    input logic                                  rd_valid,
    input logic                                  merge_pop,
    input logic                                  head_valid,
    input logic                                  head_ready,
    input ets_key_t                              head_key,
    input logic                                  next_valid,
    input ets_key_t                              next_key,
    input logic                                  start_fifo_pop,
    input logic                                  start_fifo_valid,
    input logic                                  data_fifo_pop,
    input logic                                  data_fifo_valid,
    input logic                                  end_fifo_pop,
    input logic                                  end_fifo_valid,
    input logic                                  copy_busy,
    input logic                                  record_copied,
    input logic                                  pop_lines_q,
    input logic            [       REC_SLOT_W:0] copied_q,
    input logic                                  cfg_send,
    input logic                                  cfg_busy
);

  localparam logic [REC_SLOT_W:0] QUEUE_FULL = (REC_SLOT_W + 1)'(REC_QUEUE_DEPTH);
  localparam logic [REC_BUF_ADDR_W:0] BUFFER_FULL = (REC_BUF_ADDR_W + 1)'(REC_BUF_LINES);

  logic [  REC_SLOT_W:0] ended_count;
  logic [REC_SLOT_W-1:0] header_offset;
  logic                  chan_take;
  logic                  allocate_q;
  logic                  chan_token;
  logic                  chan_key;
  logic                  chan_final;
  logic                  provisional_q;
  logic                  key_owed_q;
  logic [REC_SLOT_W-1:0] key_slot_q;

  // Records from the head up to the oldest started one have ended
  assign ended_count   = record_count_q - open_count_q;
  assign header_offset = hdr_slot - head_slot_q;

  // Record queue and buffer never overflow
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) record_count_q <= QUEUE_FULL);
  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> record_count_q < QUEUE_FULL)
  else $error("port %0d: record queue overflow", PORT);
  buffer_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_lines_q <= BUFFER_FULL);
  buffer_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      allocate |-> used_lines_q + (REC_BUF_ADDR_W + 1)'(reserve_q) <= BUFFER_FULL)
  else $error("port %0d: record buffer overflow", PORT);
  open_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_count_q <= record_count_q);

  // Records and ticks enter in key order. A key item carries its token's
  // key, so it can lie below a tick between the two.
  key_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept && !start_is_key |-> !key_less(
      start_key, watermark_q
  ))
  else $error("port %0d: start token below the watermark", PORT);

  // Key items come only behind a key_late token, before the next token
  key_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept && start_is_key |-> key_next_q)
  else $error("port %0d: key item without a key_late token", PORT);
  key_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept && start_is_record |-> !key_next_q)
  else $error("port %0d: start token before the final key item of the last one", PORT);

  // Follow the key owed on the start channel: a key_late token sets it,
  // its final key item or its removal clears it
  assign chan_take  = chan_valid && !chan_remove && chan_ready;
  assign chan_key   = chan_take && chan_is_key;
  assign chan_final = chan_key && !chan_key_late;
  assign chan_token = chan_take && !chan_is_key && !chan_is_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_owed_q    <= 1'b0;
      key_slot_q    <= '0;
      provisional_q <= 1'b0;
    end else if (chan_token) begin
      key_owed_q    <= chan_key_late;
      key_slot_q    <= chan_slot;
      provisional_q <= 1'b0;
    end else if (chan_final || (chan_valid && chan_remove && chan_slot == key_slot_q)) begin
      key_owed_q <= 1'b0;
    end else if (chan_key) begin
      provisional_q <= 1'b1;
    end
  end

  // Every key item, provisional or final, goes only to the slot of its
  // token while the classifier holds it and the final one is owed, so
  // none follows the final item or a removal, and the next token waits
  key_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_key |-> key_owed_q && chan_slot == key_slot_q)
  else $error("port %0d: key item for slot %0d, which owes none", PORT, chan_slot);
  key_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_token |-> !key_owed_q)
  else $error("port %0d: token sent while slot %0d owes its key item", PORT, key_slot_q);
  key_item_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_valid && !chan_remove && chan_is_key |-> !chan_is_tick);
  // A final item that repeats a provisional key follows one on the channel,
  // because the queue drops no provisional item of a slot it still holds
  key_same_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_final && chan_key_same |-> provisional_q)
  else $error("port %0d: final key item of slot %0d repeats no provisional item", PORT, chan_slot);
  // The end descriptor of a slot is offered only once its final key item
  // is in
  key_before_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_chan_valid |-> !(key_owed_q && end_chan_slot == key_slot_q))
  else $error("port %0d: end offer of slot %0d before its key item", PORT, end_chan_slot);
  // Records owing a start item are the youngest open ones, two at most
  unsent_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      unsent_records_q <= 2'd2 && (REC_SLOT_W + 1)'(unsent_records_q) <= open_count_q);
  key_take_c :
  cover property (@(posedge clk) disable iff (!rst_n) chan_final);
  key_provisional_c :
  cover property (@(posedge clk) disable iff (!rst_n) chan_key && chan_key_late && provisional_q);
  key_same_c :
  cover property (@(posedge clk) disable iff (!rst_n) chan_final && chan_key_same);
  key_late_remove_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      chan_valid && chan_remove && key_owed_q && chan_slot == key_slot_q);
  key_after_token_c :
  cover property (@(posedge clk) disable iff (!rst_n) start_accept && start_is_key && allocate_q);
  head_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && next_valid |-> !key_less(
      next_key, head_key
  ));
  always_ff @(posedge clk) begin
    allocate_q <= rst_n && allocate;
  end

  // The line tail moves a cycle after an allocation, and no record is
  // aborted in that cycle
  allocate_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |=> !allocate && !abort);
  allocate_up_a :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> state_q == PORT_UP);

  // One header write per ended record
  header_ended_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_write |-> ((REC_SLOT_W + 1)'(header_offset) < ended_count) &&
      (end_slot_q == head_slot_q + REC_SLOT_W'(ended_count)));
  header_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_write |-> !slot_ready_q[hdr_slot] && !(header_valid_q && header_slot_q == hdr_slot) &&
      !(hdr_valid_q && hdr_slot_q == hdr_slot));
  header_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid_q |-> buffer_we);

  // Aborts only while draining
  abort_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> state_q == PORT_DRAINING);

  // Removals and end descriptors stay on their channel until taken, and
  // every removal sent is reported back once
  remove_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_remove |-> chan_valid);
  remove_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_remove |=> !chan_remove);
  remove_draining_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_remove |-> state_q == PORT_DRAINING);
  end_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_chan_valid && !end_chan_ready |=> end_chan_valid && $stable(
      end_chan_slot
  ));
  remove_report_a :
  assert property (@(posedge clk) disable iff (!rst_n) remove_done |-> remove_open_q != '0);
  remove_report_c :
  cover property (@(posedge clk) disable iff (!rst_n) remove_done);
  remove_discard_c :
  cover property (@(posedge clk) disable iff (!rst_n) remove_done && remove_discarded);

  // Record buffer read handshake
  // A read takes place when a request meets the grant
  grant_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt && rd_req |-> read_grant);
  grant_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> rd_gnt && rd_req);
  // The reset is sampled in the antecedent, because disable iff sees its
  // current value and a grant in the last reset cycle has no data after it.
  read_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt && rd_req && rst_n |=> ##1 rd_valid);
  read_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(
      rd_gnt && rd_req, 2
  ) && $past(
      rst_n, 2
  ));
  // The key window's copy of the record count matches the count
  key_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) key_count_q == record_count_q);

  // The registered grant matches the buffer port as it stands
  grant_registered_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_gnt == read_free);

  // A ready head shows the line and line count of its slot
  head_mirror_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready |-> slot_ready_head && head_line == slot_line_head &&
      head_lines == slot_lines_head);

  // Merge takes only a ready head
  pop_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) merge_pop && head_valid |-> head_ready);

  // Crossing pops are asserted without waiting for valid, and a FIFO
  // ignores a pop while empty. Outside a forced flush, data words are
  // taken only for an end descriptor already popped and held by the copy
  // stage, and an end descriptor is released only once it was at the head.
  data_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fifo_pop && data_fifo_valid && !force_pop |-> copy_busy);

  // A record shows ready only with its payload written, and every record
  // counted as copied is still in the queue
  head_copied_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> copied_q != '0);
  copied_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      copied_q <= record_count_q + (REC_SLOT_W + 1)'(pop_lines_q));
  copied_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_copied |-> copied_q < record_count_q + (REC_SLOT_W + 1)'(pop_lines_q));
  end_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_fifo_pop && !force_pop |-> end_fifo_valid);
  start_pop_c :
  cover property (@(posedge clk) disable iff (!rst_n) start_fifo_pop && start_fifo_valid);
  start_pop_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> start_pop);
  // A send is decided on a free crossing and sent from a flop a cycle
  // later. One that meets a busy crossing is dropped there and undone.
  cfg_send_a :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_send |-> $past(!cfg_busy && !cfg_send));
  cfg_withdrawn_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_send && cfg_busy |=> state_q != PORT_ACTIVATING);
  cfg_withdrawn_c :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_send && cfg_busy);

  // State moves only along the activation cycle
  state_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && state_q != $past(
      state_q
  ) |-> ($past(
      state_q
  ) == PORT_DOWN && state_q == PORT_ACTIVATING) || ($past(
      state_q
  ) == PORT_ACTIVATING && state_q inside {PORT_UP, PORT_DOWN}) || ($past(
      state_q
  ) == PORT_UP && state_q == PORT_DRAINING) || ($past(
      state_q
  ) == PORT_DRAINING && state_q == PORT_DOWN));
  drained_down_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PORT_DOWN |-> record_count_q == '0);

  // Exercise the interesting cases
  abort_c :
  cover property (@(posedge clk) disable iff (!rst_n) abort);
  full_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_count_q == QUEUE_FULL);
  header_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n) hdr_write && rd_req);

endmodule
