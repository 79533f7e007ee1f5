// Reset synchronizer

module ets_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n
);

  logic [STAGES-1:0] stage;

  // This is the only asynchronous reset in the design. Assertion must reach
  // the domain even while its clock is stopped, and release is taken on a
  // clock edge so that every synchronous-reset flop behind it leaves reset
  // in the same cycle.
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = stage[STAGES-1];

  // Check parameters
  if (STAGES < 2) begin : g_stages_check
    $error("ets_reset_sync needs at least two stages");
  end

endmodule
