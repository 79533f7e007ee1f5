// Statistics event accumulator checker

module ets_stats_events_sva
  import ets_pkg::*;
  import ets_stats_pkg::*;
#(
    parameter int unsigned ACC_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               epoch,
    input logic               bank,
    input logic [ PORT_W-1:0] offer_port,
    input logic               offer_take,
    input logic [  ACC_W-1:0] count     [        2][ NUM_PORTS][NUM_EVENTS],
    input logic [EVENT_W-1:0] event_add [NUM_PORTS][NUM_EVENTS]
);

  logic           wrapped;
  logic [ACC_W:0] total;

  // The current bank's counts never carry out
  always_comb begin
    wrapped = 1'b0;
    total   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int e = 0; e < NUM_EVENTS; e++) begin
        total = (ACC_W + 1)'(event_add[p][e]);
        if (!(offer_take && (bank == epoch) && (p == 32'(offer_port)))) begin
          total = total + (ACC_W + 1)'(count[epoch][p][e]);
        end
        if (total[ACC_W]) begin
          wrapped = 1'b1;
        end
      end
    end
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !wrapped);

endmodule
