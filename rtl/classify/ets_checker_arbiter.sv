// Checker request arbiter

module ets_checker_arbiter
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Heads of the input buffers
    input logic [NUM_PORTS-1:0] start_valid,
    input logic [NUM_PORTS-1:0] start_is_tick,
    input logic [NUM_PORTS-1:0] start_is_late,
    input logic [NUM_PORTS-1:0] end_valid,

    // Context state
    input logic [NUM_PORTS-1:0] context_room,
    input logic [NUM_PORTS-1:0] head_ready,

    // The stream lookup two cycles after this decision is kept free
    input logic lookup_reserved,

    // Takes, straight from flops, and the port they name. The cross-tap
    // matcher gets its own copy of end_taken.
    output logic [NUM_PORTS-1:0] start_take,
    output logic [NUM_PORTS-1:0] end_take,
    output logic                 end_taken,
    output logic                 end_taken_copy,
    output logic [   PORT_W-1:0] take_port,

    // Port of the take in the next cycle, ahead of its flops
    output logic [PORT_W-1:0] pick_port
);

  logic [NUM_PORTS-1:0] start_seen;
  logic [NUM_PORTS-1:0] tick_seen;
  logic [NUM_PORTS-1:0] late_seen;
  logic [NUM_PORTS-1:0] start_settle;
  logic [NUM_PORTS-1:0] end_settle;
  logic [NUM_PORTS-1:0] start_request;
  logic [NUM_PORTS-1:0] end_request;
  logic [NUM_PORTS-1:0] port_request;
  logic [   PORT_W-1:0] pointer;
  logic [   PORT_W-1:0] chosen;
  logic                 found;
  logic                 chosen_end;

  // Register offers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= '0;
      tick_seen  <= '0;
      late_seen  <= '0;
    end else begin
      start_seen <= start_valid;
      tick_seen  <= start_is_tick;
      late_seen  <= start_is_late;
    end
  end

  // Qualify requests. A start take leaves the decision one cycle after the
  // head was registered, so a head seen in the cycle of its take and in the
  // cycle after is already gone: both cycles are skipped. An end head is
  // read directly, because it is a flop of the buffer, but the context it
  // frees stays at the head for a cycle after the take, so both cycles are
  // skipped there too.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_request[p] = start_seen[p] && !start_take[p] && !start_settle[p]
                       && (tick_seen[p] || context_room[p])
                       && !(lookup_reserved && !tick_seen[p] && !late_seen[p]);
      end_request[p] = end_valid[p] && !end_take[p] && !end_settle[p] && head_ready[p];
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

  // Ends go first within a port, because they free contexts
  assign chosen_end = end_request[chosen];
  assign pick_port  = chosen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_take   <= '0;
      end_take     <= '0;
      end_taken    <= 1'b0;
      start_settle <= '0;
      end_settle   <= '0;
      take_port    <= '0;
      pointer      <= '0;
    end else begin
      start_take   <= '0;
      end_take     <= '0;
      end_taken    <= 1'b0;
      start_settle <= start_take;
      end_settle   <= end_take;
      if (found) begin
        if (chosen_end) begin
          end_take[chosen] <= 1'b1;
          end_taken        <= 1'b1;
        end else begin
          start_take[chosen] <= 1'b1;
        end
        take_port <= chosen;
        pointer   <= chosen + 1'b1;
      end
    end
  end

  // Hold the matcher's copy inverted in a flop of its own, so the output
  // is driven by the flop's inverting output alone. It is kept, because
  // synthesis would otherwise join it with end_taken.
  (* keep *) logic end_taken_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_taken_n <= 1'b1;
    end else begin
      end_taken_n <= !(found && chosen_end);
    end
  end

  assign end_taken_copy = !end_taken_n;

endmodule
