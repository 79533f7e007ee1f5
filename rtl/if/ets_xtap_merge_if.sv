// Merge to cross-tap matcher

interface ets_xtap_merge_if;
  import ets_pkg::*;

  // Capture record emitted by the merge, with its sequence number
  logic              emit_valid;
  logic [PORT_W-1:0] emit_port;
  logic [ SEQ_W-1:0] emit_seq;

  // Timeout record into the violation FIFO
  logic              record_valid;
  logic              record_ready;
  logic [LINE_W-1:0] record_line;
  logic [PORT_W-1:0] record_port;

  modport merge(
      output emit_valid,
      output emit_port,
      output emit_seq,
      input record_valid,
      output record_ready,
      input record_line,
      input record_port
  );

  modport matcher(
      input emit_valid,
      input emit_port,
      input emit_seq,
      output record_valid,
      input record_ready,
      output record_line,
      output record_port
  );

endinterface
