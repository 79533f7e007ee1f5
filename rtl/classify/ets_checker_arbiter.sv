// Checker request arbiter

module ets_checker_arbiter
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port queue offers
    input logic     [NUM_PORTS-1:0] start_valid,
    input logic     [NUM_PORTS-1:0] start_is_tick,
    input ets_key_t                 start_key    [NUM_PORTS],
    input logic     [NUM_PORTS-1:0] end_valid,

    // Context state
    input logic [NUM_PORTS-1:0] context_room,
    input logic [NUM_PORTS-1:0] head_ready,

    // Schedule holds
    input logic     [NUM_PORTS-1:0] hold,
    input ets_key_t                 hold_from[NUM_PORTS],

    // Grant of this cycle
    output logic                 grant,
    output logic                 grant_end,
    output logic [   PORT_W-1:0] grant_port,
    output logic [NUM_PORTS-1:0] start_take,
    output logic [NUM_PORTS-1:0] end_take
);

  logic [NUM_PORTS-1:0] start_seen;
  logic [NUM_PORTS-1:0] tick_seen;
  logic [NUM_PORTS-1:0] end_seen;
  logic [NUM_PORTS-1:0] held;
  logic [NUM_PORTS-1:0] hold_seen;
  logic [NUM_PORTS-1:0] settle;
  logic [NUM_PORTS-1:0] start_request;
  logic [NUM_PORTS-1:0] end_request;
  logic [NUM_PORTS-1:0] port_request;
  logic [   PORT_W-1:0] pointer;
  logic [   PORT_W-1:0] chosen;
  logic                 found;
  logic                 chosen_end;

  // Arbitrate on registered offers and a registered hold compare, so
  // only an AND with the present valid lies between the offer and the
  // take. An offer stays until it is taken, and a port is skipped for one
  // cycle after a take, so a stale copy is never used. A start is dropped
  // in the cycle a hold rises, before its compare is known.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= '0;
      tick_seen  <= '0;
      end_seen   <= '0;
      held       <= '0;
      hold_seen  <= '0;
      settle     <= '0;
    end else begin
      start_seen <= start_valid;
      tick_seen  <= start_is_tick;
      end_seen   <= end_valid;
      for (int p = 0; p < NUM_PORTS; p++) begin
        held[p] <= hold[p] && !key_less(start_key[p], hold_from[p]);
      end
      hold_seen <= hold;
      settle    <= start_take | end_take;
    end
  end

  // Qualify requests
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_request[p] = start_seen[p] && !settle[p]
                       && (tick_seen[p] || context_room[p])
                       && (!hold_seen[p] || !held[p]);
      end_request[p] = end_seen[p] && !settle[p] && head_ready[p];
    end
    port_request = start_request | end_request;
  end

  // Pick the first requesting port at or after the pointer
  always_comb begin
    chosen = pointer;
    found  = 1'b0;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      if (port_request[PORT_W'(pointer+PORT_W'(i))]) begin
        chosen = PORT_W'(pointer + PORT_W'(i));
        found  = 1'b1;
      end
    end
  end

  // Ends go first within a port, because they free contexts. The pick is
  // made from flops, and each take is the pick ANDed with its own present
  // valid, so an offer passes to its take through one gate.
  logic [NUM_PORTS-1:0] start_pick;
  logic [NUM_PORTS-1:0] end_pick;

  assign chosen_end = end_request[chosen];

  always_comb begin
    start_pick = '0;
    end_pick   = '0;
    if (found) begin
      if (chosen_end) begin
        end_pick[chosen] = 1'b1;
      end else begin
        start_pick[chosen] = 1'b1;
      end
    end
    start_take = start_pick & start_valid & ~(hold & ~hold_seen);
    end_take   = end_pick & end_valid;
    grant      = |{start_take, end_take};
    grant_port = chosen;
    grant_end  = chosen_end;
  end

  // Advance the pointer past the granted port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (grant) begin
      pointer <= chosen + 1'b1;
    end
  end

endmodule
