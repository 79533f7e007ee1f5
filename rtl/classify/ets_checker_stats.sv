// Checker statistics update

module ets_checker_stats
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Header lines as they are assembled, and whether each waits for a
    // late stream key
    input logic             [NUM_PORTS-1:0] hdr_write,
    input ets_header_line_t                 hdr_line  [NUM_PORTS],
    input logic             [          4:0] stream_bin,
    input logic                             hdr_late,

    // Header lines of late keys as they are written, with their bin
    input  logic                          late_write,
    input  logic             [PORT_W-1:0] late_port,
    input  ets_header_line_t              late_line,
    input  logic             [       4:0] late_bin,
    output logic                          late_pop,

    // One update per header line
    ets_stats_if.classifier st
);

  localparam int unsigned SLOT_W = $clog2(LATE_SLOTS);

  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [CLASS_W-1:0]     tclass;
    logic [LEN_W-1:0]       length;
    ets_rx_errors_t         errors;
    ets_kinds_t             kinds;
    logic [DROP_W-1:0]      drops;
    logic                   stream_hit;
    logic [STREAM_ID_W-1:0] stream_id;
    logic [4:0]             bin;
  } ets_stats_update_t;

  // A frame gets a stream verdict only when it hit a stream and was
  // scheduled. Timestamps and capture fields are not counted.
  // verilator lint_off UNUSEDSIGNAL
  function automatic ets_stats_update_t update_of(
      input logic [PORT_W-1:0] port, input ets_capture_hdr_t header, input logic [4:0] bin);
    ets_stats_update_t update;
    update.port       = port;
    update.tclass     = header.tclass;
    update.length     = header.length;
    update.errors     = header.word0.errors;
    update.kinds      = header.kinds;
    update.drops      = header.drops;
    update.stream_hit = header.stream_hit && !header.unscheduled;
    update.stream_id  = header.stream_id;
    update.bin        = bin;
    return update;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic                          written;
  logic             [PORT_W-1:0] port;
  ets_capture_hdr_t              header;

  // Find the written port. A late key's header is counted when it is
  // written with its stream fields.
  always_comb begin
    written = 1'b0;
    port    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hdr_write[p]) begin
        written = !hdr_late;
        port    = PORT_W'(p);
      end
    end
  end

  assign header = hdr_line[port].capture;

  // Timestamps, capture fields and details are not counted
  logic unused_header;

  assign unused_header = ^{header.sec, header.frac, header.ns, header.captured, header.pcp,
                           header.ptp, header.tags, header.vid, header.word0.seq,
                           header.word0.violation, header.word0.truncated,
                           header.word0.discontinuity, header.word0.unlocked, header.word0.epoch,
                           header.word0.step_lost, header.word0.port, header.word0.units,
                           header.word0.rec_type, late_line.detail};

  // Queue the updates of late keys. They leave in cycles without an
  // update from the end path and only with credit, so the statistics
  // unit sees no more updates in a row than before. The arbiter keeps
  // fewer than LATE_SLOTS of them between end take and queue.
  ets_stats_update_t              queue    [LATE_SLOTS];
  logic              [SLOT_W-1:0] head_ptr;
  logic              [SLOT_W-1:0] tail_ptr;
  logic              [  SLOT_W:0] queued;

  assign late_pop = !written && st.update_credit && queued != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      queued   <= '0;
    end else begin
      if (late_write) tail_ptr <= tail_ptr + 1'b1;
      if (late_pop) head_ptr <= head_ptr + 1'b1;
      queued <= queued + (SLOT_W + 1)'(late_write) - (SLOT_W + 1)'(late_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (late_write) queue[tail_ptr] <= update_of(late_port, late_line.capture, late_bin);
  end

  // Register the update
  ets_stats_update_t update;

  assign update = written ? update_of(port, header, stream_bin) : queue[head_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.update_valid <= 1'b0;
    end else begin
      st.update_valid <= written || late_pop;
    end
  end

  always_ff @(posedge clk) begin
    st.update_port       <= update.port;
    st.update_class      <= update.tclass;
    st.update_length     <= update.length;
    st.update_errors     <= update.errors;
    st.update_kinds      <= update.kinds;
    st.update_drops      <= update.drops;
    st.update_stream_hit <= update.stream_hit;
    st.update_stream_id  <= update.stream_id;
    st.update_bin        <= update.bin;
  end

endmodule
