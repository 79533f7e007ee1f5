// Cross-tap untracked join proof harness

module ets_xtap_untracked_formal
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Classifier side
    input logic                       end_valid,
    input logic     [     PORT_W-1:0] end_port,
    input logic                       end_error,
    input logic     [      SIG_W-1:0] end_signature,
    input logic     [      LEN_W-1:0] end_length,
    input ets_key_t                   end_key,
    input ets_key_t [  NUM_PORTS-1:0] settled,
    input logic     [NUM_PORTS*2-1:0] port_state_bits,

    // Master time
    input ets_key_t    now,
    input logic        step,
    input ets_offset_t step_offset,
    input logic        second,

    // Merge side
    input logic              emit_valid,
    input logic [PORT_W-1:0] emit_port,
    input logic [ SEQ_W-1:0] emit_seq,
    input logic              record_ready,

    // Register window
    input logic                     write,
    input logic [              9:0] write_addr,
    input logic [  AXIL_DATA_W-1:0] write_data,
    input logic [AXIL_DATA_W/8-1:0] write_strb,
    input logic                     read,
    input logic [              9:0] read_addr
);

  ets_time_if time_in ();
  ets_xtap_if xtap ();
  ets_xtap_merge_if mrg ();
  ets_regwin_if win ();

  ets_port_state_e                 port_state[NUM_PORTS];
  logic            [NUM_PORTS-1:0] untracked;

  // Drive every input of the matcher freely
  assign time_in.now         = now;
  assign time_in.step        = step;
  assign time_in.step_offset = step_offset;
  assign time_in.second      = second;

  assign xtap.end_valid      = end_valid;
  assign xtap.end_port       = end_port;
  assign xtap.end_error      = end_error;
  assign xtap.end_signature  = end_signature;
  assign xtap.end_length     = end_length;
  assign xtap.end_key        = end_key;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign xtap.settled[p] = settled[p];
    assign port_state[p]   = ets_port_state_e'(port_state_bits[p*2+:2]);
  end

  assign mrg.emit_valid   = emit_valid;
  assign mrg.emit_port    = emit_port;
  assign mrg.emit_seq     = emit_seq;
  assign mrg.record_ready = record_ready;

  assign win.write        = write;
  assign win.write_addr   = write_addr;
  assign win.write_data   = write_data;
  assign win.write_strb   = write_strb;
  assign win.read         = read;
  assign win.read_addr    = read_addr;

  ets_xtap u_xtap (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_in   (time_in),
      .xtap      (xtap),
      .mrg       (mrg),
      .win       (win),
      .port_state(port_state),
      .untracked (untracked)
  );

endmodule
