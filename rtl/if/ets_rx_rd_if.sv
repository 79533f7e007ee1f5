// Core side of a port crossing

interface ets_rx_rd_if;
  import ets_pkg::*;

  // Start FIFO; a pop while the head is not valid is ignored
  logic                          start_valid;
  ets_start_t                    start;
  logic                          start_pop;

  // Data FIFO
  logic                          data_valid;
  logic        [    XGMII_W-1:0] data;
  logic                          data_pop;

  // End FIFO
  logic                          end_valid;
  ets_end_t                      end_desc;
  logic                          end_pop;

  // Configuration to the rx domain, acknowledged once the front end has
  // applied it
  ets_rx_cfg_t                   cfg;
  logic                          cfg_send;
  logic                          cfg_busy;
  logic                          cfg_ack;

  // Crossing state: ready once both domains are out of reset and
  // flushed; rx_reset marks a reset of the rx domain
  logic                          ready;
  logic                          rx_reset;

  // Drain after an rx reset: open once every entry written before the
  // reset is readable, with the rx side's counts of frames dropped at the
  // SFD and of frames accepted without a start token; closed by the queue
  // once it has read everything and taken the counts
  logic                          drain_open;
  logic        [     DROP_W-1:0] drain_sfd;
  logic        [DRAIN_CUT_W-1:0] drain_cut;
  logic                          drain_close;

  modport queue(
      input start_valid,
      input start,
      output start_pop,
      input data_valid,
      input data,
      output data_pop,
      input end_valid,
      input end_desc,
      output end_pop,
      output cfg,
      output cfg_send,
      input cfg_busy,
      input cfg_ack,
      input ready,
      input rx_reset,
      input drain_open,
      input drain_sfd,
      input drain_cut,
      output drain_close
  );

  modport cdc(
      output start_valid,
      output start,
      input start_pop,
      output data_valid,
      output data,
      input data_pop,
      output end_valid,
      output end_desc,
      input end_pop,
      input cfg,
      input cfg_send,
      output cfg_busy,
      output cfg_ack,
      output ready,
      output rx_reset,
      output drain_open,
      output drain_sfd,
      output drain_cut,
      input drain_close
  );

endinterface
