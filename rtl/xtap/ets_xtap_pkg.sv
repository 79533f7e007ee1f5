// Cross-tap matcher definitions

package ets_xtap_pkg;
  import ets_pkg::*;

  // Pairs
`ifdef ETS_REDUCED
  localparam int unsigned NUM_PAIRS = 2;
  localparam int unsigned PAIR_W = 1;
`else
  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned PAIR_W = 2;
`endif
  localparam int unsigned LIMIT_NS_W = 31;

  // Pending ring; positions carry one bit more than an index
  localparam int unsigned RING_DEPTH = 512;
  localparam int unsigned RING_IDX_W = 9;
  localparam int unsigned RING_POS_W = RING_IDX_W + 1;
  localparam int unsigned ORDINAL_W = 16;

  // Index
  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned NUM_BUCKETS = 128;
  localparam int unsigned BUCKET_W = 7;
  localparam int unsigned BUCKET_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned NUM_CANDIDATES = NUM_WAYS * BUCKET_SLOTS;

  // Kept sink frames
  localparam int unsigned KEPT_DEPTH = 16;
  localparam int unsigned KEPT_IDX_W = 4;
  localparam int unsigned KEPT_COUNT_W = 5;

  // Latency in ns, wide enough for a few seconds either way
  localparam int unsigned LAT_NS_W = 36;
  localparam int unsigned SEC_SPAN_W = 3;

  // Cycles from the end-descriptor grant to the verdict and to the latency
  localparam int unsigned XTAP_VERDICT_LATENCY = 4;
  localparam int unsigned XTAP_LATENCY = 7;

  // Signed seconds of a bound, which may lie before 0 or past the counter
  localparam int unsigned BOUND_SEC_W = SEC_W + 2;
  localparam int unsigned SHIFTED_NS_W = LIMIT_NS_W + 2;

  // Frame key
  typedef struct packed {
    logic [LEN_W-1:0] length;
    logic [SIG_W-1:0] signature;
  } ets_xkey_t;

  localparam int unsigned XKEY_W = LEN_W + SIG_W;

  // Settings of one pair
  typedef struct packed {
    logic                  enable;
    logic [PORT_W-1:0]     source;
    logic [PORT_W-1:0]     sink;
    logic [LIMIT_NS_W-1:0] min_ns;
    logic [LIMIT_NS_W-1:0] max_ns;
    logic [LIMIT_NS_W-1:0] timeout_ns;
  } ets_xtap_cfg_t;

  // Status of one pair
  typedef struct packed {
    logic [RING_POS_W-1:0]   pending;
    logic [KEPT_COUNT_W-1:0] kept;
    logic [31:0]             untracked;
    logic [31:0]             timeouts;
  } ets_xtap_status_t;

  // Index slot of a ring entry
  typedef struct packed {
    logic                way;
    logic [BUCKET_W-1:0] bucket;
    logic [SLOT_W-1:0]   slot;
  } ets_xloc_t;

  // Index slot as a one-hot bucket and a one-hot candidate (way and slot)
  typedef struct packed {
    logic [NUM_BUCKETS-1:0]    bucket;
    logic [NUM_CANDIDATES-1:0] candidate;
  } ets_xloc_hot_t;

  function automatic ets_xloc_hot_t loc_hot(input ets_xloc_t loc);
    ets_xloc_hot_t hot;
    hot.bucket = NUM_BUCKETS'(1) << loc.bucket;
    hot.candidate = NUM_CANDIDATES'(1) << {loc.way, loc.slot};
    return hot;
  endfunction

  // Index slot contents
  typedef struct packed {
    ets_xkey_t             key;
    logic [RING_IDX_W-1:0] index;
  } ets_xslot_t;

  // Ring entry
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    ets_time_t          ts;
    ets_xloc_t          loc;
  } ets_xring_t;

  // Kept sink frame
  typedef struct packed {
    ets_xkey_t key;
    ets_time_t ts;
  } ets_xkept_t;

  // Timestamp moved by a whole number of ns, compared as one signed value
  typedef struct packed {
    logic signed [BOUND_SEC_W-1:0] sec;
    logic [NS_W-1:0]               ns;
    logic [FRAC_W-1:0]             frac;
  } ets_xbound_t;

  // Bounds of the stamp a frame is matched with
  typedef struct packed {
    ets_xbound_t low;
    ets_xbound_t high;
    ets_xbound_t below;
    ets_xbound_t above;
  } ets_xbounds_t;

  // Latency results a time compare leaves unread
  typedef struct packed {
    logic                negative;
    logic                below_min;
    logic                above_max;
    logic [WINDOW_W-1:0] latency_ns;
  } ets_xlatency_unused_t;

  // Bucket of a key: the XOR of its 7-bit pieces, in way 1 with piece j
  // rotated left by j bits, so the two ways spread a key set apart
  function automatic logic [BUCKET_W-1:0] bucket_of(input ets_xkey_t key, input logic way);
    logic [  XKEY_W-1:0] word;
    logic [BUCKET_W-1:0] bucket;
    logic [BUCKET_W-1:0] piece;
    word   = key;
    bucket = '0;
    for (int j = 0; j * BUCKET_W < XKEY_W; j++) begin
      piece = '0;
      for (int b = 0; b < BUCKET_W; b++) begin
        if (j * BUCKET_W + b < XKEY_W) piece[b] = word[j*BUCKET_W+b];
      end
      if (way)
        piece = (piece << (j % BUCKET_W)) | (piece >> ((BUCKET_W - j % BUCKET_W) % BUCKET_W));
      bucket ^= piece;
    end
    return bucket;
  endfunction

endpackage
