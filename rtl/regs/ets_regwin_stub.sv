// Empty register window

module ets_regwin_stub (
    input logic              clk,
    input logic              rst_n,
          ets_regwin_if.unit win
);

  assign win.write_hit = 1'b0;
  assign win.read_hit  = 1'b0;
  assign win.irq_event = 1'b0;

  // Read data of an empty window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.read_data <= '0;
    end else begin
      win.read_data <= '0;
    end
  end

endmodule
