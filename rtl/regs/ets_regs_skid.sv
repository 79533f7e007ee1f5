// Two-entry channel buffer

module ets_regs_skid #(
    parameter int unsigned WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // Two entries keep the ready output a flop while still taking one
  // transfer a cycle
  logic [WIDTH-1:0] entry[2];
  logic [1:0] count;
  logic head;
  logic tail;
  logic push;
  logic pop;

  assign in_ready = rst_n && (count != 2'd2);
  assign out_valid = count != 2'd0;
  assign out_data = entry[head];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Track fill level and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= 2'd0;
      head  <= 1'b0;
      tail  <= 1'b0;
    end else begin
      count <= count + 2'(push) - 2'(pop);
      if (push) begin
        tail <= !tail;
      end
      if (pop) begin
        head <= !head;
      end
    end
  end

  // Store. The entries are reset too, so that the address decode behind
  // them never sees an unknown value after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry[0] <= '0;
      entry[1] <= '0;
    end else if (push) begin
      entry[tail] <= in_data;
    end
  end

endmodule
