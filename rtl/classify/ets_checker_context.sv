// Checker per-port frame contexts

module ets_checker_context
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at a start-token grant
    input  logic                           alloc,
    input  ets_ctx_start_t                 alloc_start,
    output logic           [CTX_IDX_W-1:0] alloc_index,
    output logic                           has_room,

    // Results, written in allocation order
    input logic                            sched_write,
    input logic            [CTX_IDX_W-1:0] sched_index,
    input ets_ctx_sched_t                  sched,
    input logic                            phase_write,
    input logic            [CTX_IDX_W-1:0] phase_index,
    input ets_ctx_phase_t                  phase,
    input logic                            window_write,
    input logic            [CTX_IDX_W-1:0] window_index,
    input ets_ctx_window_t                 window,
    input logic                            stream_write,
    input logic            [CTX_IDX_W-1:0] stream_index,
    input ets_ctx_stream_t                 stream,
    input logic                            first_write,
    input logic            [CTX_IDX_W-1:0] first_index,
    input ets_ctx_first_t                  first,
    input logic            [  CYCLE_W-1:0] first_cycle,
    input logic                            stream_key,

    // Late key of a context issued, or a repeated final key
    input logic                 mark,
    input logic [CTX_IDX_W-1:0] mark_index,
    input logic                 mark_lookup,
    input logic                 mark_final,
    input logic [          1:0] mark_tags,
    input logic                 mark_ptp,

    // Context of a slot, for an arriving key item, and the cycle time and
    // first-bit remainder of every context, for the lookup of a late key
    input  logic [REC_SLOT_W-1:0] find_slot,
    output logic                  find_hit,
    output logic [ CTX_IDX_W-1:0] find_index,
    output logic [   CYCLE_W-1:0] context_cycle    [CTX_DEPTH],
    output logic [     REM_W-1:0] context_remainder[CTX_DEPTH],

    // Switch limits of frames taken before an accepted commit: mark owes
    // a limit to every context whose first bit is known and not yet
    // pending, and each latch write pays one
    input  logic                           switch_mark,
    input  logic                           latch_write,
    input  logic           [CTX_IDX_W-1:0] latch_index,
    input  logic signed    [  LIMIT_W-1:0] latch_crossing,
    input  logic signed    [  LIMIT_W-1:0] latch_past,
    output ets_ctx_first_t                 first_record  [CTX_DEPTH],
    output logic           [CTX_DEPTH-1:0] waiting,
    output logic                           head_owed,
    output ets_ctx_first_t                 head_first,

    // Oldest context, removed at an end-descriptor grant
    output logic     head_ready,
    output ets_ctx_t head,
    input  logic     release_head,

    // Unfinished record removed by the port queue
    // The name follows the port queue interface
    // verilator lint_off SYMRSVDWORD
    input logic                  abort,
    // verilator lint_on SYMRSVDWORD
    input logic [REC_SLOT_W-1:0] abort_slot,

    output logic               busy,
    output logic [CTX_IDX_W:0] used,

    // Aborted head dropped, with the bank of its lookups
    output logic drop,
    output logic drop_bank
);

  ets_ctx_t                       entries     [CTX_DEPTH];
  ets_ctx_first_t                 firsts      [CTX_DEPTH];
  logic           [CTX_DEPTH-1:0] valid;
  logic           [CTX_DEPTH-1:0] complete;
  logic           [CTX_DEPTH-1:0] first_known;
  logic           [CTX_DEPTH-1:0] latched;
  logic           [CTX_DEPTH-1:0] final_seen;
  logic           [          1:0] key_lookups [CTX_DEPTH];
  logic           [CTX_DEPTH-1:0] key_ready;
  logic           [CTX_DEPTH-1:0] aborted;
  logic           [CTX_IDX_W-1:0] write_ptr;
  logic           [CTX_IDX_W-1:0] read_ptr;
  logic                           head_valid;
  logic                           head_drop;
  logic                           pop;
  logic           [CTX_DEPTH-1:0] abort_hit;
  logic                           abort_alloc;

  assign head_valid = valid[read_ptr];
  assign head_drop = head_valid && complete[read_ptr] && aborted[read_ptr] && key_ready[read_ptr];
  assign head_ready = head_valid && complete[read_ptr] && !aborted[read_ptr]
                    && key_ready[read_ptr] && (final_seen[read_ptr]
                                               || !entries[read_ptr].start.key_late);
  assign head = entries[read_ptr];
  assign pop = release_head || head_drop;
  assign drop = head_drop;
  assign drop_bank = entries[read_ptr].phase.bank;
  assign alloc_index = write_ptr;
  assign has_room = !valid[write_ptr];
  assign busy = |(valid & ~complete);
  assign first_record = firsts;
  assign head_owed = head_valid && waiting[read_ptr];
  assign head_first = firsts[read_ptr];

  // A late key's context waits for the verdict of every lookup it made
  always_comb begin
    find_hit   = 1'b0;
    find_index = '0;
    for (int i = 0; i < CTX_DEPTH; i++) begin
      key_ready[i] = key_lookups[i] == '0;
      context_cycle[i] = entries[i].cycle;
      context_remainder[i] = entries[i].phase.remainder;
      if (valid[i] && entries[i].start.slot == find_slot) begin
        find_hit   = 1'b1;
        find_index = CTX_IDX_W'(i);
      end
    end
  end

  // Match the abort a cycle later against live contexts and the one
  // allocated then, which covers a start token taken in the abort's cycle
  logic                  abort_seen;
  logic [REC_SLOT_W-1:0] abort_seen_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen <= 1'b0;
    end else begin
      abort_seen <= abort;
    end
    abort_seen_slot <= abort_slot;
  end

  always_comb begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      abort_hit[i] = abort_seen && valid[i] && (entries[i].start.slot == abort_seen_slot);
    end
    abort_alloc = abort_seen && alloc && (alloc_start.slot == abort_seen_slot);
  end

  // Control state. A context is complete once its window is in. A limit
  // owed to it does not hold its end take, because such a frame ends
  // before the switch.
  logic [CTX_DEPTH-1:0] valid_next;
  logic [CTX_DEPTH-1:0] complete_next;
  logic [CTX_DEPTH-1:0] waiting_next;
  logic [CTX_DEPTH-1:0] owe;
  logic [CTX_DEPTH-1:0] first_known_next;
  logic [CTX_DEPTH-1:0] latched_next;

  always_comb begin
    valid_next       = valid;
    complete_next    = complete;
    waiting_next     = waiting;
    first_known_next = first_known;
    latched_next     = latched;
    for (int i = 0; i < CTX_DEPTH; i++) begin
      owe[i] = switch_mark && valid[i] && first_known[i] && !latched[i] && !firsts[i].pending;
    end
    waiting_next = waiting_next | owe;
    if (latch_write && waiting[latch_index]) begin
      waiting_next[latch_index] = 1'b0;
      latched_next[latch_index] = 1'b1;
    end
    if (window_write) complete_next[window_index] = 1'b1;
    if (first_write) first_known_next[first_index] = 1'b1;
    if (pop) begin
      valid_next[read_ptr]       = 1'b0;
      waiting_next[read_ptr]     = 1'b0;
      first_known_next[read_ptr] = 1'b0;
    end
    if (alloc) begin
      valid_next[write_ptr]       = 1'b1;
      complete_next[write_ptr]    = 1'b0;
      waiting_next[write_ptr]     = 1'b0;
      first_known_next[write_ptr] = 1'b0;
      latched_next[write_ptr]     = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid       <= '0;
      complete    <= '0;
      waiting     <= '0;
      first_known <= '0;
      latched     <= '0;
      final_seen  <= '0;
      aborted     <= '0;
      for (int i = 0; i < CTX_DEPTH; i++) key_lookups[i] <= '0;
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      valid       <= valid_next;
      complete    <= complete_next;
      waiting     <= waiting_next;
      first_known <= first_known_next;
      latched     <= latched_next;
      aborted     <= (aborted | abort_hit);
      for (int i = 0; i < CTX_DEPTH; i++) begin
        key_lookups[i] <= key_lookups[i] + 2'(mark && mark_lookup && mark_index == CTX_IDX_W'(i))
                        - 2'(stream_write && stream_key && stream_index == CTX_IDX_W'(i));
      end
      if (mark && mark_final) final_seen[mark_index] <= 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      if (alloc) begin
        aborted[write_ptr]    <= abort_alloc;
        final_seen[write_ptr] <= 1'b0;
        write_ptr <= write_ptr + 1'b1;
      end
    end
  end

  // Context fields
  always_ff @(posedge clk) begin
    if (alloc) begin
      entries[write_ptr].start  <= alloc_start;
      entries[write_ptr].stream <= '0;
    end
    if (mark) begin
      entries[mark_index].start.tags <= mark_tags;
      entries[mark_index].start.ptp  <= mark_ptp;
    end
    if (sched_write) begin
      entries[sched_index].sched.unscheduled <= sched.unscheduled;
      if (!latched[sched_index]) begin
        entries[sched_index].sched.crossing <= sched.crossing;
        entries[sched_index].sched.past     <= sched.past;
      end
    end
    if (latch_write && waiting[latch_index]) begin
      entries[latch_index].sched.crossing <= latch_crossing;
      entries[latch_index].sched.past     <= latch_past;
    end
    if (first_write) begin
      firsts[first_index]        <= first;
      entries[first_index].cycle <= first_cycle;
    end
    if (phase_write) begin
      entries[phase_index].phase <= phase;
    end
    if (window_write) begin
      entries[window_index].window <= window;
    end
    if (stream_write) begin
      entries[stream_index].stream <= stream;
    end
  end

  // Count live contexts
  always_comb begin
    used = '0;
    for (int i = 0; i < CTX_DEPTH; i++) begin
      used = used + (CTX_IDX_W + 1)'(valid[i]);
    end
  end

endmodule
