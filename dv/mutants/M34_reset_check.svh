  // Proof of M34: in the cycle after a reset cycle no slot compares as hit
  logic after_reset = 1'b0;

  always_ff @(posedge clk) after_reset <= !rst_n;

  always_comb begin
    if (after_reset) assert (hit == '0);
  end
