// Checker end path join with the cross-tap result

module ets_checker_xtap
  import ets_pkg::*;
#(
    parameter int unsigned DELAY = 3
) (
    input logic clk,
    input logic rst_n,

    // Header lines from the end path's verdict stage
    input logic             [ NUM_PORTS-1:0] line_write,
    input logic             [REC_SLOT_W-1:0] line_slot [NUM_PORTS],
    input ets_header_line_t                  line      [NUM_PORTS],
    input logic             [           4:0] line_bin,

    // Cross-tap result of the same end descriptor, DELAY - 1 cycles later
    input ets_xtap_result_t result,

    // Header lines with the cross-tap latency
    output logic             [ NUM_PORTS-1:0] hdr_write,
    output logic             [REC_SLOT_W-1:0] hdr_slot [NUM_PORTS],
    output ets_header_line_t                  hdr_line [NUM_PORTS],
    output logic             [           4:0] hdr_bin
);

  // Delay line of one header
  logic                              valid   [DELAY];
  logic             [    PORT_W-1:0] port    [DELAY];
  logic             [REC_SLOT_W-1:0] slot    [DELAY];
  ets_header_line_t                  held    [DELAY];
  logic             [           4:0] bin     [DELAY];
  logic             [    PORT_W-1:0] in_port;

  // Find the port of the header written this cycle
  always_comb begin
    in_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (line_write[p]) in_port = PORT_W'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) valid[i] <= 1'b0;
    end else begin
      valid[0] <= |line_write;
      for (int i = 1; i < DELAY; i++) valid[i] <= valid[i-1];
    end
  end

  always_ff @(posedge clk) begin
    port[0] <= in_port;
    slot[0] <= line_slot[in_port];
    held[0] <= line[in_port];
    bin[0]  <= line_bin;
    for (int i = 1; i < DELAY; i++) begin
      port[i] <= port[i-1];
      slot[i] <= slot[i-1];
      held[i] <= held[i-1];
      bin[i]  <= bin[i-1];
    end
  end

  // Take the matcher's result into a flop first, then add the latency of a
  // cross-tap violation, whose kind the header already carries
  ets_xtap_result_t result_q;
  ets_header_line_t patched;

  always_ff @(posedge clk) begin
    result_q <= result;
  end

  always_comb begin
    patched = held[DELAY-1];
    if (result_q.kind) patched.detail.xtap_latency = result_q.latency;
  end

  assign hdr_bin = bin[DELAY-1];

  always_comb begin
    hdr_write = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_slot[p] = slot[DELAY-1];
      hdr_line[p] = patched;
    end
    if (valid[DELAY-1]) hdr_write[port[DELAY-1]] = 1'b1;
  end

endmodule
