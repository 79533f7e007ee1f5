// Checker frames in flight per bank

module ets_checker_bank
  import ets_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Frames between the grant and the bank choice
    input logic [NUM_PORTS-1:0] choosing,

    // Bank chosen for a frame's lookups
    input logic              claim_valid,
    input logic [PORT_W-1:0] claim_port,
    input logic              claim_bank,

    // Last result of a frame's last-bit lookup
    input logic              retire_valid,
    input logic [PORT_W-1:0] retire_port,
    input logic              retire_bank,

    // Aborted contexts dropped once their first-bit results are in
    input logic [NUM_PORTS-1:0] drop,
    input logic [NUM_PORTS-1:0] drop_bank,

    output logic [COUNT_W-1:0] count   [NUM_PORTS][NUM_BANKS],
    output logic [NUM_BANKS-1:0] inflight[NUM_PORTS]
);

  // Count per port and bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) count[p][b] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          count[p][b] <= count[p][b]
              + COUNT_W'(claim_valid && claim_port == PORT_W'(p) && claim_bank == b[0])
              - COUNT_W'(retire_valid && retire_port == PORT_W'(p) && retire_bank == b[0])
              - COUNT_W'(drop[p] && drop_bank[p] == b[0]);
        end
      end
    end
  end

  // A frame still choosing may take either bank, so it holds both
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        inflight[p][b] = choosing[p] || count[p][b] != '0;
      end
    end
  end

endmodule
