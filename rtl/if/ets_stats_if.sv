// Statistics updates

interface ets_stats_if;
  import ets_pkg::*;

  // One update per classified frame. While credit is low the checker takes
  // no end descriptor, and the updates already under way still arrive.
  logic                               update_valid;
  logic           [       PORT_W-1:0] update_port;
  logic           [      CLASS_W-1:0] update_class;
  logic           [        LEN_W-1:0] update_length;
  ets_rx_errors_t                     update_errors;
  ets_kinds_t                         update_kinds;
  logic           [       DROP_W-1:0] update_drops;
  logic                               update_stream_hit;
  logic           [  STREAM_ID_W-1:0] update_stream_id;
  logic           [              4:0] update_bin;
  logic                               update_credit;

  // Losses and timeouts counted where they happen, per port and event
  logic           [STATS_EVENT_W-1:0] event_add         [NUM_PORTS] [STATS_EVENTS];

  // Records lost inside the ring writer, per ring and port
  logic           [STATS_EVENT_W-1:0] ring_lost         [NUM_RINGS] [   NUM_PORTS];

  // Port queue losses: the queue's part of the next drops field, and
  // removed records whose end descriptor can no longer arrive
  logic           [    NUM_PORTS-1:0] queue_drops_valid;
  logic           [       DROP_W-1:0] queue_drops       [NUM_PORTS];
  logic           [    NUM_PORTS-1:0] queue_reset_drop;

  // Port queue: the part of the next drops field cut off by a reset or flush
  logic           [    NUM_PORTS-1:0] queue_cut_valid;
  logic           [       DROP_W-1:0] queue_cut         [NUM_PORTS];

  // Frames the cross-tap matcher left untracked
  logic           [    NUM_PORTS-1:0] xtap_untracked;

  modport stats(
      input update_valid,
      input update_port,
      input update_class,
      input update_length,
      input update_errors,
      input update_kinds,
      input update_drops,
      input update_stream_hit,
      input update_stream_id,
      input update_bin,
      output update_credit,
      input event_add,
      input ring_lost,
      input queue_drops_valid,
      input queue_drops,
      input queue_reset_drop,
      input queue_cut_valid,
      input queue_cut,
      input xtap_untracked
  );

  modport classifier(
      output update_valid,
      output update_port,
      output update_class,
      output update_length,
      output update_errors,
      output update_kinds,
      output update_drops,
      output update_stream_hit,
      output update_stream_id,
      output update_bin,
      input update_credit
  );

  modport events(output event_add);

endinterface
