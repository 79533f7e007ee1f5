// Statistics updates

interface ets_stats_if;
  import ets_pkg::*;

  // One update per classified frame, sent only while credit is high
  logic                               update_valid;
  logic           [       PORT_W-1:0] update_port;
  logic           [      CLASS_W-1:0] update_class;
  logic           [        LEN_W-1:0] update_length;
  ets_rx_errors_t                     update_errors;
  ets_kinds_t                         update_kinds;
  logic           [       DROP_W-1:0] update_drops_sfd;
  logic           [       DROP_W-1:0] update_drops_queue;
  logic                               update_stream_hit;
  logic           [  STREAM_ID_W-1:0] update_stream_id;
  logic           [              4:0] update_bin;
  logic                               update_credit;

  // Losses and timeouts counted where they happen, per port and event
  logic           [STATS_EVENT_W-1:0] event_add          [NUM_PORTS][STATS_EVENTS];

  modport stats(
      input update_valid,
      input update_port,
      input update_class,
      input update_length,
      input update_errors,
      input update_kinds,
      input update_drops_sfd,
      input update_drops_queue,
      input update_stream_hit,
      input update_stream_id,
      input update_bin,
      output update_credit,
      input event_add
  );

  modport classifier(
      output update_valid,
      output update_port,
      output update_class,
      output update_length,
      output update_errors,
      output update_kinds,
      output update_drops_sfd,
      output update_drops_queue,
      output update_stream_hit,
      output update_stream_id,
      output update_bin,
      input update_credit
  );

  modport events(output event_add);

endinterface
