// Port queue to merge

interface ets_merge_port_if;
  import ets_pkg::*;

  // Port state and watermark
  ets_port_state_e                      state;
  ets_key_t                             watermark;
  logic                                 discontinuity;

  // Oldest and second oldest records; head_ready once the header
  // line is written
  logic                                 head_valid;
  ets_key_t                             head_key;
  logic                                 head_ready;
  logic            [REC_BUF_ADDR_W-1:0] head_line;
  logic            [               2:0] head_lines;
  logic                                 next_valid;
  ets_key_t                             next_key;

  // Remove the head record once its lines are read
  logic                                 pop;

  // Record buffer reads; data follows a grant by a fixed latency
  logic                                 rd_req;
  logic            [REC_BUF_ADDR_W-1:0] rd_addr;
  logic                                 rd_gnt;
  logic                                 rd_valid;
  logic            [        LINE_W-1:0] rd_data;

  modport queue(
      output state,
      output watermark,
      output discontinuity,
      output head_valid,
      output head_key,
      output head_ready,
      output head_line,
      output head_lines,
      output next_valid,
      output next_key,
      input pop,
      input rd_req,
      input rd_addr,
      output rd_gnt,
      output rd_valid,
      output rd_data
  );

  modport merge(
      input state,
      input watermark,
      input discontinuity,
      input head_valid,
      input head_key,
      input head_ready,
      input head_line,
      input head_lines,
      input next_valid,
      input next_key,
      output pop,
      output rd_req,
      output rd_addr,
      input rd_gnt,
      input rd_valid,
      input rd_data
  );

  // Observers: time base and schedule controller
  modport observer(input state, input watermark);

endinterface
