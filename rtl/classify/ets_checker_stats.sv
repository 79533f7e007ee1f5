// Checker statistics update

module ets_checker_stats
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Header lines as they are written
    input logic             [NUM_PORTS-1:0] hdr_write,
    input ets_header_line_t                 hdr_line  [NUM_PORTS],
    input logic             [          4:0] stream_bin,

    // One update per header line
    ets_stats_if.classifier st
);

  logic                          written;
  logic             [PORT_W-1:0] port;
  ets_capture_hdr_t              header;

  // Find the written port
  always_comb begin
    written = 1'b0;
    port    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hdr_write[p]) begin
        written = 1'b1;
        port    = PORT_W'(p);
      end
    end
  end

  assign header = hdr_line[port].capture;

  // Timestamps and capture fields are not counted
  logic unused_header;

  assign unused_header = ^{header.sec, header.frac, header.ns, header.captured, header.pcp,
                           header.ptp, header.tags, header.vid, header.word0.seq,
                           header.word0.violation, header.word0.truncated,
                           header.word0.discontinuity, header.word0.unlocked, header.word0.epoch,
                           header.word0.step_lost, header.word0.port, header.word0.units,
                           header.word0.rec_type};

  // Register the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st.update_valid <= 1'b0;
    end else begin
      st.update_valid <= written;
    end
  end

  // A frame gets a stream verdict only when it hit a stream and was scheduled
  always_ff @(posedge clk) begin
    st.update_port       <= port;
    st.update_class      <= header.tclass;
    st.update_length     <= header.length;
    st.update_errors     <= header.word0.errors;
    st.update_kinds      <= header.kinds;
    st.update_drops      <= header.drops;
    st.update_stream_hit <= header.stream_hit && !header.unscheduled;
    st.update_stream_id  <= header.stream_id;
    st.update_bin        <= stream_bin;
  end

endmodule
