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

  // The merge holds a step record not yet written to the capture FIFO.
  // Unit builds without the time base or the merge leave it unused.
  // verilator lint_off UNUSEDSIGNAL
  logic        step_record_pending;
  // verilator lint_on UNUSEDSIGNAL

  modport timebase(
      output now,
      output step,
      output step_offset,
      output second,
      input step_record_pending
  );
  modport user(input now, input step, input step_offset, input second);
  modport merge(input now, input step, input step_offset, input second, output step_record_pending);

endinterface
