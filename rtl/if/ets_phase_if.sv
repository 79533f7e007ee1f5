// Cycle-phase queries and reciprocal loads

interface ets_phase_if;
  import ets_pkg::*;

  localparam int unsigned TAG_W = 8;

  // Classifier queries, one per cycle, never stalled
  logic                 query_valid;
  logic [   PORT_W-1:0] query_port;
  logic                 query_bank;
  logic [ELAPSED_W-1:0] query_elapsed;
  logic [    TAG_W-1:0] query_tag;

  logic                 result_valid;
  logic [    TAG_W-1:0] result_tag;
  logic [   QUOT_W-1:0] result_quotient;
  logic [    REM_W-1:0] result_remainder;

  // Control queries from the schedule controller, in free slots
  logic                 ctl_valid;
  logic                 ctl_ready;
  logic [   PORT_W-1:0] ctl_port;
  logic                 ctl_bank;
  logic [ELAPSED_W-1:0] ctl_elapsed;

  logic                 ctl_result_valid;
  logic [   QUOT_W-1:0] ctl_quotient;
  logic [    REM_W-1:0] ctl_remainder;

  // Reciprocal build for a port and bank
  logic                 load_valid;
  logic                 load_ready;
  logic [   PORT_W-1:0] load_port;
  logic                 load_bank;
  logic [  CYCLE_W-1:0] load_cycle;
  logic                 load_done;

  modport phase(
      input query_valid,
      input query_port,
      input query_bank,
      input query_elapsed,
      input query_tag,
      output result_valid,
      output result_tag,
      output result_quotient,
      output result_remainder,
      input ctl_valid,
      output ctl_ready,
      input ctl_port,
      input ctl_bank,
      input ctl_elapsed,
      output ctl_result_valid,
      output ctl_quotient,
      output ctl_remainder,
      input load_valid,
      output load_ready,
      input load_port,
      input load_bank,
      input load_cycle,
      output load_done
  );

  modport classifier(
      output query_valid,
      output query_port,
      output query_bank,
      output query_elapsed,
      output query_tag,
      input result_valid,
      input result_tag,
      input result_quotient,
      input result_remainder
  );

  modport control(
      output ctl_valid,
      input ctl_ready,
      output ctl_port,
      output ctl_bank,
      output ctl_elapsed,
      input ctl_result_valid,
      input ctl_quotient,
      input ctl_remainder,
      output load_valid,
      input load_ready,
      output load_port,
      output load_bank,
      output load_cycle,
      input load_done
  );

endinterface
