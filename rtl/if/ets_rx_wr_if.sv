// Receive side of a port crossing

interface ets_rx_wr_if;
  import ets_pkg::*;

  localparam int unsigned START_FREE_W = $clog2(START_FIFO_DEPTH) + 1;
  localparam int unsigned DATA_FREE_W = $clog2(DATA_FIFO_DEPTH) + 1;
  localparam int unsigned END_FREE_W = $clog2(END_FIFO_DEPTH) + 1;

  // Start FIFO
  logic                           start_push;
  ets_start_t                     start;
  logic        [START_FREE_W-1:0] start_free;

  // Data FIFO, realigned words
  logic                           data_push;
  logic        [     XGMII_W-1:0] data;
  logic        [ DATA_FREE_W-1:0] data_free;

  // End FIFO
  logic                           end_push;
  ets_end_t                       end_desc;
  logic        [  END_FREE_W-1:0] end_free;

  // Configuration from the core, and a pulse once the front end has
  // applied it and written everything of the frames before it
  ets_rx_cfg_t                    cfg;
  logic                           cfg_update;
  logic                           cfg_applied;

  // Frames lost at the SFD or by a cancelled start in this cycle, and a
  // frame accepted at its SFD, for the count a reset hands to the core
  logic        [  SFD_LOST_W-1:0] sfd_lost;
  logic                           sfd_accept;

  // Crossing usable: both domains out of reset and flushed. A push while
  // it is low is dropped.
  logic                           ready;

  modport frontend(
      output start_push,
      output start,
      output data_push,
      output data,
      output end_push,
      output end_desc,
      input start_free,
      input data_free,
      input end_free,
      input cfg,
      input cfg_update,
      output cfg_applied,
      output sfd_lost,
      output sfd_accept,
      input ready
  );

  modport cdc(
      input start_push,
      input start,
      input data_push,
      input data,
      input end_push,
      input end_desc,
      output start_free,
      output data_free,
      output end_free,
      output cfg,
      output cfg_update,
      input cfg_applied,
      input sfd_lost,
      input sfd_accept,
      output ready
  );

endinterface
