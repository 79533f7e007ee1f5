// Stream table types

package ets_stream_pkg;
  import ets_pkg::*;

  localparam int unsigned WAYS = 2;
  localparam int unsigned BUCKET_ENTRIES = 4;
  localparam int unsigned SLOTS = WAYS * BUCKET_ENTRIES;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned BIN_SHIFT_W = 5;
  localparam int unsigned STREAM_KEY_W = $bits(ets_stream_key_t);
  localparam int unsigned COUNT_W = 14;

  // Hash masks come from a 32-bit xorshift sequence, one seed per way
  localparam int unsigned MASK_WORDS = (STREAM_KEY_W + 31) / 32;
  localparam logic [31:0] HASH_SEED_0 = 32'h2545_F491;
  localparam logic [31:0] HASH_SEED_1 = 32'h9E37_79B9;

  typedef enum logic [2:0] {
    OP_NONE     = 3'd0,
    OP_INSERT   = 3'd1,
    OP_DELETE   = 3'd2,
    OP_READ_KEY = 3'd3,
    OP_READ_ID  = 3'd4
  } ets_stream_op_e;

  // Fields a lookup returns
  typedef struct packed {
    logic [STREAM_ID_W-1:0] id;
    logic [WINDOW_W-1:0]    offset;
    logic [WINDOW_W-1:0]    length;
    logic [BIN_SHIFT_W-1:0] bin_shift;
  } ets_stream_window_t;

  // One slot of the table
  typedef struct packed {
    logic               valid;
    ets_stream_key_t    key;
    ets_stream_window_t window;
  } ets_stream_entry_t;

  // Mask of one index bit of one way
  function automatic logic [STREAM_KEY_W-1:0] hash_mask(input int unsigned way,
                                                        input int unsigned index_bit);
    logic [31:0] state;
    // The words are whole, the key is not
    // verilator lint_off UNUSEDSIGNAL
    logic [MASK_WORDS*32-1:0] mask;
    // verilator lint_on UNUSEDSIGNAL
    state = (way == 0) ? HASH_SEED_0 : HASH_SEED_1;
    mask  = '0;
    for (int i = 0; i <= int'(index_bit); i++) begin
      for (int j = 0; j < int'(MASK_WORDS); j++) begin
        state = state ^ (state << 13);
        state = state ^ (state >> 17);
        state = state ^ (state << 5);
        mask[32*j+:32] = state;
      end
    end
    return mask[STREAM_KEY_W-1:0];
  endfunction

endpackage
