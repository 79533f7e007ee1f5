// Slave time in a receive domain

interface ets_slave_time_if;
  import ets_pkg::*;

  // Slave time at this rx edge, and the increment of one rx cycle
  ets_key_t              now;
  logic     [INCR_W-1:0] incr;
  logic                  unlocked;

  modport sync(output now, output incr, output unlocked);
  modport frontend(input now, input incr, input unlocked);

endinterface
