// Receive front end checks

module ets_rx_frontend_sva
  import ets_pkg::*;
#(
    parameter int unsigned START_FREE_W = 4,
    parameter int unsigned DATA_FREE_W  = 7,
    parameter int unsigned END_FREE_W   = 5,
    parameter int unsigned DATA_PEND_W  = 8,
    parameter int unsigned START_PEND_W = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rx_valid,
    input logic                          ready,
    input logic                          start_push,
    // Only the flags, the key item fields and the captured count are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input ets_start_t                    start,
    input logic       [START_FREE_W-1:0] start_free,
    input logic                          data_push,
    input logic       [ DATA_FREE_W-1:0] data_free,
    input logic                          end_push,
    input ets_end_t                      end_desc,
    input logic                          end_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [  END_FREE_W-1:0] end_free,
    input logic                          accept,
    input logic                          token_push,
    input logic                          tick_push,
    input logic                          realign_overflow,
    input logic       [ DATA_PEND_W-1:0] data_pending,
    input logic       [START_PEND_W-1:0] start_pending,
    input logic                          cfg_update,
    input logic                          cfg_pending,
    input logic                          cfg_applied
);

  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] words_since_end;
  logic [COUNT_W-1:0] tokens_owed;
  logic [COUNT_W-1:0] ends_owed;
  logic [COUNT_W-1:0] ends_before_token;
  logic [COUNT_W-1:0] keys_owed;
  logic token_item;
  logic key_item;
  logic provisional_item;
  logic optional_room;
  logic word_since_provisional;
  logic provisional_seen;
  logic [$bits(start.tags)+$bits(start.ptp)+$bits(start.key)-1:0] provisional_view;

  assign token_item = start_push && !start.is_tick && !start.is_key;
  assign key_item = start_push && start.is_key && !start.key_late;
  assign optional_room = START_PEND_W'(start_free) > start_pending + START_PEND_W'(2);
  assign provisional_item = start_push && start.is_key && start.key_late;

  // Remember the last provisional key of the frame
  always_ff @(posedge clk) begin
    if (!rst_n || !ready) begin
      word_since_provisional <= 1'b0;
      provisional_seen <= 1'b0;
    end else begin
      if (provisional_item) word_since_provisional <= 1'b0;
      else if (rx_valid) word_since_provisional <= 1'b1;
      if (token_item || key_item) provisional_seen <= 1'b0;
      else if (provisional_item) provisional_seen <= 1'b1;
    end
    if (provisional_item) provisional_view <= {start.tags, start.ptp, start.key};
  end

  // Count what each accepted frame still owes
  always_ff @(posedge clk) begin
    if (!rst_n || !ready) begin
      words_since_end <= '0;
      tokens_owed <= '0;
      ends_owed <= '0;
      ends_before_token <= '0;
      keys_owed <= '0;
    end else begin
      keys_owed <= keys_owed + COUNT_W'(token_item && start.key_late) - COUNT_W'(key_item);
      words_since_end <= end_push ? COUNT_W'(data_push && !end_word) :
          words_since_end + COUNT_W'(data_push);
      tokens_owed <= tokens_owed + COUNT_W'(accept) - COUNT_W'(token_push);
      ends_owed <= ends_owed + COUNT_W'(accept) - COUNT_W'(end_push);
      ends_before_token <= ends_before_token + COUNT_W'(token_push) - COUNT_W'(end_push);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !ready);

  // Push only with room
  start_room :
  assert property (start_push |-> start_free != '0);
  data_room :
  assert property (data_push |-> data_free != '0);
  end_room :
  assert property (end_push |-> end_free != '0);

  // Every data word of a frame is pushed before its end descriptor or with
  // it. A word pushed with the descriptor belongs to the next frame unless
  // it is the carried word of a prepared descriptor.
  end_word_count :
  assert property (end_push |-> words_since_end + COUNT_W'(end_word) ==
      COUNT_W'((int'(end_desc.captured) + 7) / 8));
  end_word_pushed :
  assert property (end_word |-> end_push && data_push);

  // One start token and one end descriptor per accepted frame, token first
  token_owed :
  assert property (token_push |-> tokens_owed != '0);
  end_owed :
  assert property (end_push |-> ends_owed != '0);
  token_first :
  assert property (end_push |-> ends_before_token != '0);
  tick_or_token :
  assert property (!(token_push && tick_push));
  start_source :
  assert property (start_push |-> (start.is_tick == tick_push));

  // One key item per key_late token, none otherwise, and never after the
  // frame's end descriptor
  key_after_late :
  assert property (key_item |-> keys_owed == COUNT_W'(1));
  key_before_next :
  assert property (token_item |-> keys_owed == '0);
  key_before_end :
  assert property (end_push |-> keys_owed == COUNT_W'(key_item));
  key_item_form :
  assert property (start_push && start.is_key |-> !start.is_tick && start.tclass == '0 &&
      start.pcp == '0 && start.vid == '0 && !start.unlocked);

  // Provisional key items only while the final one is owed, at most one per
  // valid word, and only with a free entry beyond every reservation and a
  // next frame's admission. The final item says exactly whether it repeats
  // the last provisional key.
  provisional_owed :
  assert property (provisional_item |-> keys_owed == COUNT_W'(1));
  provisional_per_word :
  assert property (provisional_item |-> word_since_provisional);
  provisional_room :
  assert property (provisional_item |-> $past(optional_room));
  provisional_not_same :
  assert property (provisional_item |-> !start.key_same);
  token_not_same :
  assert property (token_item |-> !start.key_same);
  final_same :
  assert property (key_item |-> start.key_same ==
      (provisional_seen && provisional_view == {start.tags, start.ptp, start.key}));
  token_form :
  assert property (start_push && start.is_tick |-> !start.is_key && !start.key_late);

  // Every start entry written was reserved, and every reservation has room
  start_reserved :
  assert property (start_push |-> start_pending != '0);
  start_pending_room :
  assert property (start_pending <= START_PEND_W'(start_free));

  // Data reservations cover every push and never wrap
  data_reserved :
  assert property (data_push |-> data_pending != '0);
  data_pending_bound :
  assert property (data_pending <= DATA_PEND_W'(DATA_FIFO_DEPTH));

  // Report an applied configuration once, and only for the latest update
  applied_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_applied |=> !cfg_applied);
  applied_latest :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_applied |-> !$past(
      cfg_update
  ) && !$past(
      cfg_pending
  ));

  // Never lose a realigned entry
  no_overflow :
  assert property (!realign_overflow);

  // Push nothing after the first cycle of a flush, which the crossing drops
  quiet_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |=> !(start_push || data_push || end_push));

  // Keep pushes known
  known_pushes :
  assert property (!$isunknown({start_push, data_push, end_push}));

  // Cover drop bursts and ticks
  cover_drop_burst :
  cover property (end_push && end_desc.drops > 1);
  cover_tick :
  cover property (tick_push);
  cover_key_late :
  cover property (key_item);
  cover_provisional :
  cover property (provisional_item);
  cover_key_same :
  cover property (key_item && start.key_same);
  cover_key_with_end :
  cover property (key_item && end_push);
  cover_applied :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_applied);

endmodule
