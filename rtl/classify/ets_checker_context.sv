// Checker per-port frame contexts

module ets_checker_context
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at a start-token grant, with a late key that joined the
    // token before its take
    input  logic                            alloc,
    input  ets_ctx_start_t                  alloc_start,
    input  logic                            alloc_keyed,
    input  ets_stream_key_t                 alloc_key,
    output logic            [CTX_IDX_W-1:0] alloc_index,
    output logic                            has_room,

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

    // Late key arriving at the inbox now, and registered a cycle later
    input logic                             key_now,
    input ets_stream_key_t                  key_arriving,
    input logic                             key_valid,
    input ets_stream_key_t                  key,
    input logic            [REC_SLOT_W-1:0] key_slot,

    // Switch limits of frames taken before an accepted commit: mark owes
    // a limit to every context whose first bit is known and not yet
    // pending, and each latch write pays one
    input  logic                           mark,
    input  logic                           latch_write,
    input  logic           [CTX_IDX_W-1:0] latch_index,
    input  logic signed    [  LIMIT_W-1:0] latch_crossing,
    input  logic signed    [  LIMIT_W-1:0] latch_past,
    output ets_ctx_first_t                 first_record  [CTX_DEPTH],
    output logic           [CTX_DEPTH-1:0] waiting,
    output logic                           head_owed,
    output ets_ctx_first_t                 head_first,

    // Oldest context, removed at an end-descriptor grant, and its late key
    output logic            head_ready,
    output ets_ctx_t        head,
    output logic            head_late,
    output ets_stream_key_t head_key,
    input  logic            release_head,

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

  ets_ctx_t                        entries     [CTX_DEPTH];
  ets_ctx_first_t                  firsts      [CTX_DEPTH];
  ets_stream_key_t                 keys        [CTX_DEPTH];
  logic            [CTX_DEPTH-1:0] key_in;
  logic            [CTX_DEPTH-1:0] key_ok;
  logic            [CTX_DEPTH-1:0] key_hit;
  logic                            key_alloc;
  logic            [CTX_DEPTH-1:0] valid;
  logic            [CTX_DEPTH-1:0] complete;
  logic            [CTX_DEPTH-1:0] first_known;
  logic            [CTX_DEPTH-1:0] latched;
  logic            [CTX_DEPTH-1:0] aborted;
  logic            [CTX_IDX_W-1:0] write_ptr;
  logic            [CTX_IDX_W-1:0] read_ptr;
  logic                            head_valid;
  logic                            head_drop;
  logic                            pop;
  logic            [CTX_DEPTH-1:0] abort_hit;
  logic                            abort_alloc;

  assign head_valid = valid[read_ptr];
  assign head_drop = head_valid && complete[read_ptr] && aborted[read_ptr];
  assign head_ready = head_valid && complete[read_ptr] && !aborted[read_ptr] && key_ok[read_ptr];
  assign head = entries[read_ptr];
  assign head_late = entries[read_ptr].start.key_late;

  // Register the head's key for a lookup after its end take. The head
  // does not change between the decision and the take, and a key that
  // arrives while the head waits for one is the head's key.
  always_ff @(posedge clk) begin
    if (!entries[read_ptr].start.key_late || key_in[read_ptr]) begin
      head_key <= keys[read_ptr];
    end else if (key_valid) begin
      head_key <= key;
    end else begin
      head_key <= key_arriving;
    end
  end
  assign pop = release_head || head_drop;
  assign drop = head_drop;
  assign drop_bank = entries[read_ptr].phase.bank;
  assign alloc_index = write_ptr;
  assign has_room = !valid[write_ptr];
  assign busy = |(valid & ~complete);
  assign first_record = firsts;
  assign head_owed = head_valid && waiting[read_ptr];
  assign head_first = firsts[read_ptr];

  // A late key is in, or arrives now or in the registered stage. Keys
  // come in the order of their tokens, so only the youngest late context
  // can still wait for one, and an arriving key is its key. The key
  // arriving now is an input that reaches the arbiter through logic, so
  // that a key and an end offer of the same cycle cost no cycle.
  always_comb begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      key_ok[i] = !entries[i].start.key_late || key_in[i] || key_now || key_valid;
      key_hit[i] = key_valid && valid[i] && entries[i].start.key_late && !key_in[i]
                 && entries[i].start.slot == key_slot;
    end
    key_alloc = key_valid && alloc_start.slot == key_slot;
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
      owe[i] = mark && valid[i] && first_known[i] && !latched[i] && !firsts[i].pending;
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
      key_in      <= '0;
      aborted     <= '0;
      write_ptr   <= '0;
      read_ptr    <= '0;
    end else begin
      valid       <= valid_next;
      complete    <= complete_next;
      waiting     <= waiting_next;
      first_known <= first_known_next;
      latched     <= latched_next;
      key_in      <= key_in | key_hit;
      aborted     <= (aborted | abort_hit);
      if (pop) read_ptr <= read_ptr + 1'b1;
      if (alloc) begin
        aborted[write_ptr] <= abort_alloc;
        key_in[write_ptr] <= alloc_keyed || key_alloc;
        write_ptr <= write_ptr + 1'b1;
      end
    end
  end

  // Context fields
  always_ff @(posedge clk) begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      if (key_hit[i]) keys[i] <= key;
    end
    if (alloc) begin
      entries[write_ptr].start  <= alloc_start;
      entries[write_ptr].stream <= '0;
      keys[write_ptr]           <= key_alloc ? key : alloc_key;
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
