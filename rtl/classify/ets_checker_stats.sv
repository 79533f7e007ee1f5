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

  // Hold the update inverted, so a flop's inverting output drives each
  // port with no inverter after it. The flops are kept, because synthesis
  // would otherwise join them with the equal write data of the header
  // delay RAM and load the ports with the RAM's pins.
  (* keep *) logic valid_n;
  (* keep *) logic [PORT_W-1:0] port_n;
  (* keep *) logic [CLASS_W-1:0] class_n;
  (* keep *) logic [LEN_W-1:0] length_n;
  (* keep *) ets_rx_errors_t errors_n;
  (* keep *) ets_kinds_t kinds_n;
  (* keep *) logic [DROP_W-1:0] drops_n;
  (* keep *) logic stream_hit_n;
  (* keep *) logic [STREAM_ID_W-1:0] stream_id_n;
  (* keep *) logic [4:0] bin_n;

  // Register the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_n <= 1'b1;
    end else begin
      valid_n <= !written;
    end
  end

  // A frame gets a stream verdict only when it hit a stream and was scheduled
  always_ff @(posedge clk) begin
    port_n       <= ~port;
    class_n      <= ~header.tclass;
    length_n     <= ~header.length;
    errors_n     <= ~header.word0.errors;
    kinds_n      <= ~header.kinds;
    drops_n      <= ~header.drops;
    stream_hit_n <= !(header.stream_hit && !header.unscheduled);
    stream_id_n  <= ~header.stream_id;
    bin_n        <= ~stream_bin;
  end

  assign st.update_valid      = !valid_n;
  assign st.update_port       = ~port_n;
  assign st.update_class      = ~class_n;
  assign st.update_length     = ~length_n;
  assign st.update_errors     = ~errors_n;
  assign st.update_kinds      = ~kinds_n;
  assign st.update_drops      = ~drops_n;
  assign st.update_stream_hit = !stream_hit_n;
  assign st.update_stream_id  = ~stream_id_n;
  assign st.update_bin        = ~bin_n;

endmodule
