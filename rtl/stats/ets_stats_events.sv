// Statistics event accumulators

module ets_stats_events
  import ets_pkg::*;
  import ets_stats_pkg::*;
#(
    parameter int unsigned ACC_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic epoch,

    // Events of this cycle
    input logic [EVENT_W-1:0] event_add[NUM_PORTS][NUM_EVENTS],

    // Counts offered for one port table update
    output logic                 old_pending,
    output logic [NUM_PORTS-1:0] old_ports,
    input  logic                 prefer_valid,
    input  logic [   PORT_W-1:0] prefer_port,
    output logic                 offer_valid,
    output logic [   PORT_W-1:0] offer_port,
    output logic                 offer_epoch,
    output logic [    ACC_W-1:0] offer_count [NUM_EVENTS],
    output logic                 urgent,
    input  logic                 offer_take
);

  localparam int unsigned BANKS = 2;

  logic [    ACC_W-1:0] count     [BANKS] [NUM_PORTS][NUM_EVENTS];
  logic [NUM_PORTS-1:0] nonzero   [BANKS];
  logic [    ACC_W-1:0] count_next[BANKS] [NUM_PORTS][NUM_EVENTS];
  logic [NUM_PORTS-1:0] want;
  logic [   PORT_W-1:0] pointer;
  logic                 bank;
  logic [NUM_PORTS-1:0] high;

  // Drain the bank of the previous epoch first
  assign old_ports   = nonzero[!epoch];
  assign old_pending = |old_ports;
  assign bank        = old_pending ? !epoch : epoch;
  assign want        = nonzero[bank];
  assign offer_valid = |want;
  assign offer_epoch = bank;
  assign urgent      = |high;

  // Pick the first port with counts at or after the pointer. A port whose
  // frame waits for its old counts goes first.
  always_comb begin
    offer_port = pointer;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      if (want[PORT_W'(pointer+PORT_W'(i))]) begin
        offer_port = PORT_W'(pointer + PORT_W'(i));
      end
    end
    if (prefer_valid && old_pending && old_ports[prefer_port]) begin
      offer_port = prefer_port;
    end
    for (int e = 0; e < NUM_EVENTS; e++) begin
      offer_count[e] = count[bank][offer_port][e];
    end
  end

  // Add this cycle's events to the current bank, and empty a taken entry
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          count_next[b][p][e] = count[b][p][e];
          if (offer_take && (b == 32'(bank)) && (p == 32'(offer_port))) begin
            count_next[b][p][e] = '0;
          end
          if (b == 32'(epoch)) begin
            count_next[b][p][e] = count_next[b][p][e] + ACC_W'(event_add[p][e]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
      high    <= '0;
      for (int b = 0; b < BANKS; b++) begin
        nonzero[b] <= '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int e = 0; e < NUM_EVENTS; e++) begin
            count[b][p][e] <= '0;
          end
        end
      end
    end else begin
      if (offer_take) begin
        pointer <= offer_port + 1'b1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        high[p] <= 1'b0;
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (count_next[epoch][p][e][ACC_W-1-:2] != 2'b00) begin
            high[p] <= 1'b1;
          end
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          nonzero[b][p] <= 1'b0;
          for (int e = 0; e < NUM_EVENTS; e++) begin
            count[b][p][e] <= count_next[b][p][e];
            if (count_next[b][p][e] != '0) begin
              nonzero[b][p] <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
