// Bit synchronizer with random capture of late changes

module ets_sync_bit #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  timeunit 1ps; timeprecision 1ps;

  // Stands in for the RTL synchronizer in the crossing tests. A bit that
  // changed less than WINDOW before the edge is taken with its old or new
  // value at random, as a metastable first stage would resolve, so bits of
  // one vector can arrive a cycle apart. The window stays below the fastest
  // clock period, so a Gray-coded vector still shows one of two neighbours.
  localparam time WINDOW = 400;

  logic [WIDTH-1:0] stage      [STAGES];
  logic [WIDTH-1:0] d_now;
  logic [WIDTH-1:0] d_before;
  logic [WIDTH-1:0] pick;
  time              changed_at;
  bit               changed;

  // Remember the value before the latest change and when it happened
  initial begin
    changed    = 1'b0;
    changed_at = 0;
    d_now      = d;
    d_before   = d;
  end

  always @(d) begin
    d_before   = d_now;
    d_now      = d;
    changed_at = $time;
    changed    = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        pick[b] = !changed || (($time - changed_at) >= WINDOW) || ($urandom_range(1) == 0);
      end
      stage[0] <= (d & pick) | (d_before & ~pick);
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign q = stage[STAGES-1];

endmodule
