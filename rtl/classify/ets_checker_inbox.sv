// Checker per-port input channels

module ets_checker_inbox
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start channel from the port queue. Removals and key items are
    // accepted in every cycle, tokens and ticks only with ready.
    input  logic                        start_in_valid,
    input  ets_start_t                  start_in,
    input  logic       [REC_SLOT_W-1:0] start_in_slot,
    input  logic                        start_in_remove,
    output logic                        start_in_ready,

    // End channel from the port queue
    input  logic                      end_in_valid,
    input  ets_end_t                  end_in,
    input  logic     [REC_SLOT_W-1:0] end_in_slot,
    output logic                      end_in_ready,

    // Oldest token or tick, for the arbiter, and whether a late key has
    // joined it
    output logic                        start_valid,
    output ets_start_t                  start,
    output logic       [REC_SLOT_W-1:0] start_slot,
    output logic                        start_keyed,
    input  logic                        start_take,

    // Late key arriving now, and the one registered for the contexts
    output logic                             key_now,
    output ets_stream_key_t                  key_arriving,
    output logic                             key_valid,
    output ets_stream_key_t                  key,
    output logic            [REC_SLOT_W-1:0] key_slot,

    // Oldest end descriptor, for the arbiter, and the one a take in the
    // next cycle would get
    output logic                      end_valid,
    output ets_end_t                  end_desc,
    output logic     [REC_SLOT_W-1:0] end_slot,
    output ets_end_t                  end_next,
    input  logic                      end_take,

    // Removal of a taken frame's context
    output logic                  retire,
    output logic [REC_SLOT_W-1:0] retire_slot,

    // Report of each removal to the port queue, from flops
    output logic remove_done,
    output logic remove_discarded
);

  localparam int unsigned END_W = $bits(ets_end_t) + REC_SLOT_W;

  typedef struct packed {
    logic [REC_SLOT_W-1:0] slot;
    logic                  keyed;
    ets_start_t            start;
  } start_item_t;

  // Start buffer
  start_item_t                  entry_q         [2];
  logic        [           1:0] count_q;
  logic        [           1:0] count_next;
  logic        [           1:0] push_at;
  logic                         push;
  logic                         pop_head;
  logic                         drop_second;

  // Removals, registered and then resolved a cycle later
  logic                         remove_1_q;
  logic        [REC_SLOT_W-1:0] remove_1_slot_q;
  logic                         remove_2_q;
  logic        [REC_SLOT_W-1:0] remove_2_slot_q;
  logic                         head_record;
  logic                         second_record;
  logic                         head_hidden;
  logic                         head_removed;
  logic                         second_removed;
  logic                         discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remove_1_q <= 1'b0;
      remove_2_q <= 1'b0;
    end else begin
      remove_1_q <= start_in_valid && start_in_remove;
      remove_2_q <= remove_1_q;
    end
    remove_1_slot_q <= start_in_slot;
    remove_2_slot_q <= remove_1_slot_q;
  end

  // Hide a head whose removal is on its way, so no take of it is decided
  // after the removal came in. A take decided before still goes, and the
  // removal then retires the frame's context.
  assign head_record = (count_q != 2'd0) && !entry_q[0].start.is_tick;
  assign second_record = (count_q == 2'd2) && !entry_q[1].start.is_tick;
  assign head_hidden = head_record && ((remove_1_q && entry_q[0].slot == remove_1_slot_q) ||
                                       (remove_2_q && entry_q[0].slot == remove_2_slot_q));
  assign head_removed = remove_2_q && head_record && (entry_q[0].slot == remove_2_slot_q);
  assign second_removed = remove_2_q && second_record && (entry_q[1].slot == remove_2_slot_q);

  // Resolve a removal: discard a token still held here, or retire the
  // context of one taken
  assign discard = (head_removed && !start_take) || second_removed;
  assign drop_second = second_removed;
  assign retire = remove_2_q && !discard;
  assign retire_slot = remove_2_slot_q;

  // A late key joins its token while the token is still here and not
  // leaving in this cycle. Otherwise it goes to the token's context a
  // cycle later. Its token is the youngest one sent, so it is never
  // behind a token that waits for a context.
  logic       key_in;
  logic [1:0] key_entry;
  logic       key_here;

  assign key_in = start_in_valid && !start_in_remove && start_in.is_key;
  assign key_now = key_in;
  assign key_arriving = start_in.key;

  always_comb begin
    key_entry = 2'd2;
    for (int i = 1; i >= 0; i--) begin
      if (count_q > 2'(i) && entry_q[i].start.key_late && !entry_q[i].keyed
          && entry_q[i].slot == start_in_slot) begin
        key_entry = 2'(i);
      end
    end
    key_here = key_in && key_entry != 2'd2 && !(key_entry == 2'd0 && pop_head)
             && !(key_entry == 2'd1 && drop_second);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else begin
      key_valid <= key_in && !key_here;
    end
    key      <= start_in.key;
    key_slot <= start_in_slot;
  end

  // Move the start buffer
  assign push = start_in_valid && !start_in_remove && !start_in.is_key && start_in_ready;
  assign pop_head = start_take || (head_removed && !start_take);
  assign count_next = count_q + 2'(push) - 2'(pop_head) - 2'(drop_second);
  assign push_at = count_q - 2'(pop_head) - 2'(drop_second);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q        <= 2'd0;
      start_in_ready <= 1'b0;
    end else begin
      count_q        <= count_next;
      start_in_ready <= (count_next != 2'd2);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_head) begin
      entry_q[0] <= entry_q[1];
    end
    if (key_here) begin
      if (key_entry == 2'd1 && !pop_head) begin
        entry_q[1].keyed     <= 1'b1;
        entry_q[1].start.key <= start_in.key;
      end else begin
        entry_q[0].keyed     <= 1'b1;
        entry_q[0].start.key <= start_in.key;
      end
    end
    if (push) begin
      if (push_at == 2'd0) begin
        entry_q[0] <= '{slot: start_in_slot, keyed: 1'b0, start: start_in};
      end else begin
        entry_q[1] <= '{slot: start_in_slot, keyed: 1'b0, start: start_in};
      end
    end
  end

  assign start_valid = (count_q != 2'd0) && !head_hidden;
  assign start = entry_q[0].start;
  assign start_slot = entry_q[0].slot;
  assign start_keyed = entry_q[0].keyed;

  // Buffer the end channel
  logic [END_W-1:0] end_head;
  logic             end_head_valid;

  ets_checker_skid #(
      .WIDTH(END_W)
  ) u_end (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (end_in_valid),
      .in_data   ({end_in_slot, end_in}),
      .in_ready  (end_in_ready),
      .head_valid(end_head_valid),
      .head_data (end_head),
      .pop       (end_take)
  );

  assign end_slot  = end_head[END_W-1-:REC_SLOT_W];
  assign end_desc  = ets_end_t'(end_head[$bits(ets_end_t)-1:0]);

  // Offer an end descriptor to the arbiter in the cycle it comes in, when
  // the buffer is empty. It is written into the buffer in that cycle, so a
  // take in the next cycle finds it at the head. This pays back the cycle
  // the buffer adds on the alarm path. Ready is high whenever the buffer is
  // empty, and the port queue's valid comes from a flop.
  assign end_valid = end_head_valid || end_in_valid;
  assign end_next  = end_head_valid ? end_desc : end_in;

  // Report each removal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remove_done      <= 1'b0;
      remove_discarded <= 1'b0;
    end else begin
      remove_done      <= remove_2_q;
      remove_discarded <= discard;
    end
  end

endmodule
