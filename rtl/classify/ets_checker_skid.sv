// Checker two-entry skid buffer

module ets_checker_skid #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Sender side, ready from a flop, and a copy of ready for the unit's
    // own logic
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             in_ready,
    output logic             accepting,

    // Oldest entry
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  logic [WIDTH-1:0] entry_q    [2];
  logic [      1:0] count_q;
  logic [      1:0] count_next;
  logic             push;

  assign push = in_valid && accepting;
  assign count_next = count_q + 2'(push) - 2'(pop);
  assign head_valid = (count_q != 2'd0);
  assign head_data = entry_q[0];

  // Count entries and register ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= 2'd0;
      accepting <= 1'b0;
    end else begin
      count_q   <= count_next;
      accepting <= (count_next != 2'd2);
    end
  end

  // Hold the sender's ready inverted in a flop of its own, so the output
  // is driven by the flop's inverting output alone. It is kept, because
  // synthesis would otherwise join it with the copy read here.
  (* keep *) logic ready_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_n <= 1'b1;
    end else begin
      ready_n <= (count_next == 2'd2);
    end
  end

  assign in_ready = !ready_n;

  // Shift on a pop, write behind the entries kept
  always_ff @(posedge clk) begin
    if (pop) begin
      entry_q[0] <= entry_q[1];
    end
    if (push) begin
      if (count_q - 2'(pop) == 2'd0) begin
        entry_q[0] <= in_data;
      end else begin
        entry_q[1] <= in_data;
      end
    end
  end

endmodule
