// Checker per-port input channels

module ets_checker_inbox
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start channel from the port queue. Removals are accepted in every
    // cycle, tokens, ticks and key items only with ready.
    input  logic                        start_in_valid,
    input  ets_start_t                  start_in,
    input  logic       [REC_SLOT_W-1:0] start_in_slot,
    input  logic                        start_in_remove,
    output logic                        start_in_ready,

    // End channel from the port queue, and a copy of its ready for the
    // checker's own logic
    input  logic                      end_in_valid,
    input  ets_end_t                  end_in,
    input  logic     [REC_SLOT_W-1:0] end_in_slot,
    output logic                      end_in_ready,
    output logic                      end_accepting,

    // Oldest token or tick, for the arbiter
    output logic                        start_valid,
    output ets_start_t                  start,
    output logic       [REC_SLOT_W-1:0] start_slot,
    input  logic                        start_take,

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

    // Context of an arriving key item's slot, and the context allocated
    input logic                  key_found,
    input logic [ CTX_IDX_W-1:0] key_found_index,
    input logic                  alloc,
    input logic [REC_SLOT_W-1:0] alloc_slot,
    input logic [ CTX_IDX_W-1:0] alloc_index,

    // Key waiting for its stream lookup, or a repeated final key waiting
    // to mark its context, and its issue
    output logic             pending_lookup,
    output logic             pending_mark,
    output ets_pending_key_t pending,
    input  logic             pending_issue,

    // Key item with neither a token here nor a context, dropped
    output logic key_orphan,

    // Key issued to its context, or a repeated final key marking it
    output logic                 mark,
    output logic [CTX_IDX_W-1:0] mark_index,
    output logic                 mark_lookup,
    output logic                 mark_last,
    output logic [          1:0] mark_tags,
    output logic                 mark_ptp,

    // Report of each removal to the port queue, from flops
    output logic remove_done,
    output logic remove_discarded
);

  localparam int unsigned END_W = $bits(ets_end_t) + REC_SLOT_W;

  typedef struct packed {
    logic [REC_SLOT_W-1:0] slot;
    ets_start_t            start;
  } start_item_t;

  // Start buffer
  logic                         start_ready_q;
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

  // Keep the latest key item of the port's youngest frame until its
  // lookup is issued. Its token is in a context, or still waits here and
  // brings it a context at its take. A later key item of the same frame
  // takes its place, and a repeated final key only marks it final. Ready
  // stays low while a key waits, so no key item of a later frame comes.
  logic key_in;
  logic key_token_here;
  logic pending_valid;
  logic pending_ctx;
  logic pending_drop;

  assign key_in = start_in_valid && !start_in_remove && start_in.is_key && start_ready_q;
  assign key_token_here = (count_q != 2'd0 && entry_q[0].slot == start_in_slot
                           && !entry_q[0].start.is_tick)
                        || (count_q == 2'd2 && entry_q[1].slot == start_in_slot
                           && !entry_q[1].start.is_tick);
  assign key_orphan = key_in && !key_found && !(alloc && alloc_slot == start_in_slot)
                    && !key_token_here && !(pending_valid && pending.slot == start_in_slot);

  // A repeated final key whose context is known and has no key waiting
  // marks the context at once, so it costs its end no cycle
  logic key_direct;

  assign key_direct = key_in && !start_in.key_late && start_in.key_same && key_found
                    && !(pending_valid && pending.slot == start_in_slot);
  assign pending_drop = remove_2_q && pending_valid && pending.slot == remove_2_slot_q;
  assign mark = pending_issue || key_direct;
  assign mark_index = key_direct ? key_found_index : pending.index;
  assign mark_lookup = !key_direct && pending.lookup;
  assign mark_last = key_direct || pending.last;
  assign mark_tags = key_direct ? start_in.tags : pending.tags;
  assign mark_ptp = key_direct ? start_in.ptp : pending.ptp;
  assign pending_lookup = pending_valid && pending_ctx && pending.lookup;
  assign pending_mark = pending_valid && pending_ctx && !pending.lookup;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_ctx   <= 1'b0;
    end else if (key_in && !key_orphan && !key_direct) begin
      pending_valid <= 1'b1;
      if (!(pending_valid && pending.slot == start_in_slot)) begin
        pending_ctx <= key_found || (alloc && alloc_slot == start_in_slot);
      end else if (alloc && alloc_slot == pending.slot) begin
        pending_ctx <= 1'b1;
      end
    end else if (pending_drop || pending_issue) begin
      pending_valid <= 1'b0;
    end else if (pending_valid && !pending_ctx && alloc && alloc_slot == pending.slot) begin
      pending_ctx <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (key_in && !key_orphan && !key_direct) begin
      pending.slot <= start_in_slot;
      pending.last <= !start_in.key_late;
      pending.tags <= start_in.tags;
      pending.ptp  <= start_in.ptp;
      if (start_in.key_late || !start_in.key_same) begin
        pending.key    <= start_in.key;
        pending.lookup <= 1'b1;
      end else if (!(pending_valid && pending.slot == start_in_slot)) begin
        pending.lookup <= 1'b0;
      end
      if (!(pending_valid && pending.slot == start_in_slot)) begin
        pending.index <= alloc && alloc_slot == start_in_slot ? alloc_index : key_found_index;
      end else if (alloc && alloc_slot == pending.slot) begin
        pending.index <= alloc_index;
      end
    end else if (pending_valid && !pending_ctx && alloc && alloc_slot == pending.slot) begin
      pending.index <= alloc_index;
    end
  end

  // Move the start buffer
  assign push = start_in_valid && !start_in_remove && !start_in.is_key && start_ready_q;
  assign pop_head = start_take || (head_removed && !start_take);
  assign count_next = count_q + 2'(push) - 2'(pop_head) - 2'(drop_second);
  assign push_at = count_q - 2'(pop_head) - 2'(drop_second);

  logic start_ready_next;

  assign start_ready_next = (count_next != 2'd2) && !(key_in && !key_orphan && !key_direct)
                          && !(pending_valid && !pending_drop && !pending_issue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q       <= 2'd0;
      start_ready_q <= 1'b0;
    end else begin
      count_q       <= count_next;
      start_ready_q <= start_ready_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_head) begin
      entry_q[0] <= entry_q[1];
    end
    if (push) begin
      if (push_at == 2'd0) begin
        entry_q[0] <= '{slot: start_in_slot, start: start_in};
      end else begin
        entry_q[1] <= '{slot: start_in_slot, start: start_in};
      end
    end
  end

  assign start_valid = (count_q != 2'd0) && !head_hidden;
  assign start = entry_q[0].start;
  assign start_slot = entry_q[0].slot;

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
      .accepting (end_accepting),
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

  // Hold the outputs to the port queue inverted in flops of their own, so
  // each output is driven by a flop's inverting output alone. They are
  // kept, because synthesis would otherwise join the ready with the copy
  // read here.
  (* keep *)logic start_ready_n;
  (* keep *)logic remove_done_n;
  (* keep *)logic remove_discarded_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ready_n      <= 1'b1;
      remove_done_n      <= 1'b1;
      remove_discarded_n <= 1'b1;
    end else begin
      start_ready_n      <= !start_ready_next;
      remove_done_n      <= !remove_2_q;
      remove_discarded_n <= !discard;
    end
  end

  assign start_in_ready   = !start_ready_n;
  assign remove_done      = !remove_done_n;
  assign remove_discarded = !remove_discarded_n;

endmodule
