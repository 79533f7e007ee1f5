// Pipelined adder

module ets_checker_add #(
    parameter int unsigned WIDTH  = 48,
    parameter int unsigned STAGES = 3
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned CHUNK_W = (WIDTH + STAGES - 1) / STAGES;
  localparam int unsigned PADDED_W = CHUNK_W * STAGES;

  // Operands and the sum so far, one chunk added per stage
  logic [PADDED_W-1:0] a_pipe  [STAGES+1];
  logic [PADDED_W-1:0] b_pipe  [STAGES+1];
  logic [PADDED_W-1:0] sum_pipe[STAGES+1];
  // The carry out of the top chunk is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic                carry   [STAGES+1];
  // verilator lint_on UNUSEDSIGNAL

  assign a_pipe[0]   = PADDED_W'(a);
  assign b_pipe[0]   = PADDED_W'(b);
  assign sum_pipe[0] = '0;
  assign carry[0]    = carry_in;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [CHUNK_W:0] chunk;

    assign chunk = (CHUNK_W + 1)'(a_pipe[s][s*CHUNK_W+:CHUNK_W])
                 + (CHUNK_W + 1)'(b_pipe[s][s*CHUNK_W+:CHUNK_W]) + (CHUNK_W + 1)'(carry[s]);

    always_ff @(posedge clk) begin
      a_pipe[s+1]   <= a_pipe[s];
      b_pipe[s+1]   <= b_pipe[s];
      sum_pipe[s+1] <= sum_pipe[s];
      sum_pipe[s+1][s*CHUNK_W+:CHUNK_W] <= chunk[CHUNK_W-1:0];
      carry[s+1]    <= chunk[CHUNK_W];
    end
  end

  assign sum = sum_pipe[STAGES][WIDTH-1:0];

endmodule
