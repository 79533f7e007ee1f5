// Statistics frame update queue

module ets_stats_queue
  import ets_stats_pkg::*;
#(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned MARGIN = 10,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned FILL_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Frame updates in
    input logic             push,
    input ets_stats_frame_t push_frame,

    // Head out
    output logic             head_valid,
    output ets_stats_frame_t head,
    input  logic             pop,

    // Room for every update the classifier may still have in flight
    output logic              credit,
    output logic [FILL_W-1:0] used
);

  ets_stats_frame_t             entries   [DEPTH];
  logic             [PTR_W-1:0] write_ptr;
  logic             [PTR_W-1:0] read_ptr;

  assign head_valid = (used != '0);
  assign head       = entries[read_ptr];

  // Store
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_frame;
    end
  end

  // Pointers and fill level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      used      <= '0;
      credit    <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      used   <= used + FILL_W'(push) - FILL_W'(pop);
      credit <= (used + FILL_W'(push) - FILL_W'(pop)) <= FILL_W'(DEPTH - MARGIN);
    end
  end

endmodule
