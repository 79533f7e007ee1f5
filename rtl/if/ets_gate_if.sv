// Gate lookups and schedule state

interface ets_gate_if;
  import ets_pkg::*;

  localparam int unsigned TAG_W = 8;

  // First-bit lookups, one per cycle, with priority
  logic                             first_valid;
  logic             [   PORT_W-1:0] first_port;
  logic                             first_bank;
  logic             [  CLASS_W-1:0] first_class;
  logic             [    REM_W-1:0] first_remainder;
  logic             [    TAG_W-1:0] first_tag;

  // Last-bit lookups in the background slot
  logic                             last_valid;
  logic                             last_ready;
  logic             [   PORT_W-1:0] last_port;
  logic                             last_bank;
  logic             [  CLASS_W-1:0] last_class;
  logic             [    REM_W-1:0] last_remainder;
  logic             [    TAG_W-1:0] last_tag;

  // Results, in issue order per slot
  logic                             result_valid;
  logic                             result_last;
  logic             [    TAG_W-1:0] result_tag;
  logic             [GCL_IDX_W-1:0] result_entry;
  logic                             result_gate;
  ets_window_kind_e                 result_kind;
  logic             [ WINDOW_W-1:0] result_open;
  logic             [ WINDOW_W-1:0] result_close;

  // Schedule state of every port
  ets_sched_view_t                  view            [NUM_PORTS];

  modport gate(
      input first_valid,
      input first_port,
      input first_bank,
      input first_class,
      input first_remainder,
      input first_tag,
      input last_valid,
      output last_ready,
      input last_port,
      input last_bank,
      input last_class,
      input last_remainder,
      input last_tag,
      output result_valid,
      output result_last,
      output result_tag,
      output result_entry,
      output result_gate,
      output result_kind,
      output result_open,
      output result_close,
      output view
  );

  modport classifier(
      output first_valid,
      output first_port,
      output first_bank,
      output first_class,
      output first_remainder,
      output first_tag,
      output last_valid,
      input last_ready,
      output last_port,
      output last_bank,
      output last_class,
      output last_remainder,
      output last_tag,
      input result_valid,
      input result_last,
      input result_tag,
      input result_entry,
      input result_gate,
      input result_kind,
      input result_open,
      input result_close,
      input view
  );

endinterface
