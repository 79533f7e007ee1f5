// Master time in the core

interface ets_time_if;
  import ets_pkg::*;

  // Master time, one core cycle old
  ets_key_t    now;

  // Step applied this cycle, with its offset and new epoch
  logic        step;
  ets_offset_t step_offset;

  // Seconds count changed
  logic        second;

  modport timebase(output now, output step, output step_offset, output second);
  modport user(input now, input step, input step_offset, input second);

endinterface
