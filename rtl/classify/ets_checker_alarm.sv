// Checker alarm lines

module ets_checker_alarm
  import ets_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NUM_PORTS-1:0] violation,
    input  logic [         31:0] hold,
    input  logic [NUM_PORTS-1:0] clear,
    output logic [NUM_PORTS-1:0] alarm,
    output logic [NUM_PORTS-1:0] state
);

  localparam int unsigned HALF_W = 16;

  logic [HALF_W-1:0]    remaining_high[NUM_PORTS];
  logic [HALF_W-1:0]    remaining_low [NUM_PORTS];
  logic [NUM_PORTS-1:0] high_zero;
  logic [NUM_PORTS-1:0] low_zero;
  logic [NUM_PORTS-1:0] expired;

  // The register block's copy of the alarms is held inverted in flops of
  // its own, so the output is driven by their inverting outputs alone.
  // They are kept, because synthesis would otherwise join them with the
  // alarm flops.
  (* keep *) logic [NUM_PORTS-1:0] state_n;

  assign state = ~state_n;

  // Count the hold down in two halves with their zero flags kept in
  // flops, so no path holds more than a 16-bit decrement. A violation
  // restarts the hold and wins over a clear in the same cycle. A clear
  // only marks the hold expired, because the counters are loaded again by
  // the next violation; this keeps the clear input off the counters.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alarm     <= '0;
      state_n   <= '1;
      high_zero <= '1;
      low_zero  <= '1;
      expired   <= '1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        remaining_high[p] <= '0;
        remaining_low[p]  <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (violation[p]) begin
          alarm[p]          <= 1'b1;
          state_n[p]        <= 1'b0;
          remaining_high[p] <= hold[2*HALF_W-1:HALF_W];
          remaining_low[p]  <= hold[HALF_W-1:0];
          high_zero[p]      <= (hold[2*HALF_W-1:HALF_W] == '0);
          low_zero[p]       <= (hold[HALF_W-1:0] == '0);
          expired[p]        <= (hold == '0);
        end else begin
          if (!expired[p] && low_zero[p]) begin
            remaining_high[p] <= remaining_high[p] - 1'b1;
            remaining_low[p]  <= '1;
            high_zero[p]      <= (remaining_high[p] == HALF_W'(1));
            low_zero[p]       <= 1'b0;
          end else if (!expired[p]) begin
            remaining_low[p] <= remaining_low[p] - 1'b1;
            low_zero[p]      <= (remaining_low[p] == HALF_W'(1));
          end
          if (clear[p]) begin
            alarm[p]   <= 1'b0;
            state_n[p] <= 1'b1;
            expired[p] <= 1'b1;
          end else if (expired[p]) begin
            alarm[p]   <= 1'b0;
            state_n[p] <= 1'b1;
          end else if (!low_zero[p]) begin
            expired[p] <= high_zero[p] && (remaining_low[p] == HALF_W'(1));
          end
        end
      end
    end
  end

endmodule
