// Bit synchronizer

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

  // A WIDTH above one is only for Gray-coded or otherwise one-bit-at-a-time
  // vectors, because every bit resolves on its own.
  logic [WIDTH-1:0] stage[STAGES];

  // Sample and shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
    end else begin
      stage[0] <= d;
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign q = stage[STAGES-1];

  // Check parameters
  if (STAGES < 2) begin : g_stages_check
    $error("ets_sync_bit needs at least two stages");
  end

endmodule
