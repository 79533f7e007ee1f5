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
    input logic cfg_enable,
    input logic apply_wait,
    input logic cfg_remote,
    input logic ack_request,
    input logic core_ready,
    input logic rx_reset,
    input logic start_valid,
    input logic data_valid,
    input logic end_valid,
    input logic cfg_send,
    input logic cfg_ack,
    input logic core_draining,
    input logic drain_final,
    input logic drain_open,
    input logic drain_close,
    input logic drain_closed,
    input logic [DROP_W-1:0] held_sfd,
    input logic [3:0] held_cut
);

  logic cfg_in_flight;
  logic rx_ready_q;
  // The reset trackers start cleared, so a random start state before the
  // first reset edge is not taken for a reset seen
  /* verilator lint_off PROCASSINIT */
  logic rx_rst_q = 1'b0;
  logic rx_rst_q2 = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [DROP_W-1:0] held_sfd_q;
  logic [3:0] held_cut_q;

  always_ff @(posedge rx_clk) begin
    rx_ready_q <= rx_ready;
    rx_rst_q   <= !rx_rst_n;
    rx_rst_q2  <= rx_rst_q;
    held_sfd_q <= held_sfd;
    held_cut_q <= held_cut;
  end

  // Track the rx side from its reset to the acknowledge of an enabling value.
  // An applied pulse in the cycle after a new value arrives belongs to the
  // value before it, so it does not count as the activation.
  logic rx_quiet;
  logic rx_activated;

  assign rx_activated = cfg_applied && apply_wait && !cfg_remote && cfg_enable;

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_quiet <= 1'b1;
    end else if (rx_activated) begin
      rx_quiet <= 1'b0;
    end
  end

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

  // Nothing is written from an rx reset until the port is activated again.
  // A core reset soon after an rx reset clears the crossing instead of
  // draining it, which loses no count only because of this.
  quiet_after_rx_reset_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rx_quiet && !rx_activated |-> !start_push && !data_push && !end_push);

  // Core side shows nothing while the crossing is not ready, except the
  // words of a drain
  core_empty_in_flush_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      !core_ready && !core_draining |-> !start_valid && !data_valid && !end_valid);

  // The drain closes once per rx reset, after the rx side has stopped for
  // good and with every FIFO read to its end, so no entry is skipped and
  // none is counted twice
  drain_close_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      drain_close |-> drain_final && !drain_closed && !start_valid && !data_valid && !end_valid);
  drain_open_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      drain_open |-> drain_final && core_draining);
  drain_quiet_a :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      drain_closed && !core_ready |-> !start_valid && !data_valid && !end_valid);

  // The counts held for a drain stand still from the second edge of an rx
  // reset on, once the front end's last report is in
  held_still_a :
  assert property (@(posedge rx_clk) !rx_rst_n && rx_rst_q && rx_rst_q2 |=> $isunknown(
      {held_sfd_q, held_cut_q}
  ) || (held_sfd == held_sfd_q && held_cut == held_cut_q));
  held_cut_bound_a :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_ready && rx_ready_q |-> held_cut <= 4'd8);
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

  drain_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) drain_close);
  drain_cut_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) drain_close && held_cut != '0);
  flush_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $rose(core_ready));
  update_c :
  cover property (@(posedge rx_clk) disable iff (!rx_rst_n) cfg_update);
  ack_c :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) cfg_ack);

endmodule
