// Port crossing checker

module ets_port_cdc_sva
  import ets_pkg::*;
(
    input logic rx_clk,
    input logic rx_rst_n,
    input logic core_clk,
    input logic core_rst_n,
    input logic start_push,
    input logic [$clog2(START_FIFO_DEPTH):0] start_free,
    input logic data_push,
    input logic [$clog2(DATA_FIFO_DEPTH):0] data_free,
    input logic end_push,
    input logic [$clog2(END_FIFO_DEPTH):0] end_free,
    input logic rx_ready,
    input logic cfg_update,
    input logic cfg_applied,
    input logic apply_wait,
    input logic ack_request,
    input logic core_ready,
    input logic rx_reset,
    input logic start_valid,
    input logic data_valid,
    input logic end_valid,
    input logic cfg_send,
    input logic cfg_ack
);

  logic cfg_in_flight;

  // Track an unacknowledged configuration send
  always_ff @(posedge core_clk) begin
    if (!core_rst_n || !core_ready) begin
      cfg_in_flight <= 1'b0;
    end else if (cfg_send) begin
      cfg_in_flight <= 1'b1;
    end else if (cfg_ack) begin
      cfg_in_flight <= 1'b0;
    end
  end

  // Front end pushes only with room. A push in a cycle where the crossing
  // is not ready is dropped by the FIFO and is allowed, because a registered
  // front end sees ready fall one cycle late.
  start_room_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      start_push && rx_ready |-> start_free != '0);
  data_room_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      data_push && rx_ready |-> data_free != '0);
  end_room_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      end_push && rx_ready |-> end_free != '0);
  no_room_in_flush_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      !rx_ready |-> start_free == '0 && data_free == '0 && end_free == '0);

  // Core side shows nothing while the crossing is not ready
  core_empty_in_flush_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !core_ready |-> !start_valid && !data_valid && !end_valid);
  rx_reset_flag_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !core_ready |-> rx_reset);

  // An acknowledge answers exactly one send
  cfg_ack_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) cfg_ack |-> cfg_in_flight);

  // Acknowledge only a value from the core that the front end applied
  ack_request_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $rose(
      ack_request
  ) |-> $past(
      cfg_applied && apply_wait
  ));

  flush_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $rose(core_ready));
  update_c :
  cover property (@(posedge rx_clk) disable iff (!rx_rst_n) cfg_update);
  ack_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) cfg_ack);

endmodule
