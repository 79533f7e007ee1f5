// Port synchronizer checker

module ets_port_sync_sva
  import ets_pkg::*;
(
    input logic                          core_clk,
    input logic                          core_rst_n,
    input logic                          rx_clk,
    input logic                          rx_rst_n,
    input logic                          core_send,
    input logic                          core_adjust,
    input logic                          core_busy,
    input logic                          locked,
    input logic                          synced,
    input logic                          tracking_lost,
    input logic                          track,
    input logic signed [           39:0] integral,
    input logic signed [           39:0] integral_step,
    input logic                          rx_valid,
    input logic                          rx_adjust,
    input logic                          adjust_busy,
    input logic        [    EPOCH_W-1:0] slave_epoch,
    input logic        [      SEC_W-1:0] slave_sec,
    input logic        [       NS_W-1:0] slave_ns,
    input logic        [INCR_FRAC_W-1:0] slave_frac,
    input logic                          slave_load,
    input logic        [      SEC_W-1:0] slave_load_sec
);

  // The receive side needs about 15 rx cycles per adjust, under 64 core cycles
  localparam int unsigned MIN_ADJUST_GAP = 64;

  // Integrator clamp, 2^-6 ns per receive cycle with 40 fraction bits
  localparam logic signed [39:0] INTEGRAL_LIMIT = 40'sd1 <<< 34;

  logic [SEC_W+NS_W+INCR_FRAC_W-1:0] slave_count;
  logic                              rx_run;

  assign slave_count = {slave_sec, slave_ns, slave_frac};

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_run <= 1'b0;
    end else begin
      rx_run <= 1'b1;
    end
  end

  // Load value settled for the slave counter's split increment, which
  // forms the next second from the value of the cycle before the load
  a_slave_load_held :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_run && slave_load |-> $stable(
      slave_load_sec
  ));

  // Check the core side handshake
  a_send_when_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) core_send |-> !core_busy);

  a_adjust_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   core_send && core_adjust |=> !(core_send && core_adjust) [* MIN_ADJUST_GAP]);

  // The integrator adds its halves in two cycles, so tracked pairs must not
  // follow each other in consecutive cycles
  a_track_spacing :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) track |=> !track);

  // Follow the integrator as one saturating add in the cycle of a tracked
  // pair, which the split add must match a cycle later
  logic signed [41:0] reference_sum;
  logic signed [39:0] reference;
  logic signed [39:0] reference_q;

  assign reference_sum = {{2{reference[39]}}, reference} + {{2{integral_step[39]}}, integral_step};

  always_ff @(posedge core_clk) begin
    if (!core_rst_n) begin
      reference   <= '0;
      reference_q <= '0;
    end else begin
      if (track) begin
        if (reference_sum > 42'(INTEGRAL_LIMIT)) begin
          reference <= INTEGRAL_LIMIT;
        end else if (reference_sum < -42'(INTEGRAL_LIMIT)) begin
          reference <= -INTEGRAL_LIMIT;
        end else begin
          reference <= 40'(reference_sum);
        end
      end
      reference_q <= reference;
    end
  end

  a_integral :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) integral == reference_q);

  a_integral_bound :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   (integral <= INTEGRAL_LIMIT) && (integral >= -INTEGRAL_LIMIT));

  a_lock_needs_sync :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) locked |-> synced);

  // A slave that stopped is not taken as following the master
  a_stopped_unsynced :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   tracking_lost |=> !synced && !locked);

  // Check the receive side
  a_adjust_not_overlapping :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_valid && rx_adjust |-> !adjust_busy);

  a_slave_ns_range :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) slave_ns < NS_W'(NS_PER_SEC));

  a_slave_forward :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
                   rx_run && !adjust_busy |-> slave_count >= $past(
      slave_count
  ));

  a_slave_epoch_with_adjust :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
                   rx_run && !adjust_busy |-> slave_epoch == $past(
      slave_epoch
  ));

  c_locked :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) $rose(locked));

  c_tracking_lost :
  cover property (@(posedge core_clk) disable iff (!core_rst_n) synced && tracking_lost);

  c_integral_clamped :
  cover property (@(posedge core_clk) disable iff (!core_rst_n)
                  (integral == INTEGRAL_LIMIT) || (integral == -INTEGRAL_LIMIT));

  c_adjust :
  cover property (@(posedge rx_clk) disable iff (!rx_rst_n) rx_valid && rx_adjust);

endmodule
