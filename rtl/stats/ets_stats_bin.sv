// Histogram bin of an arrival offset

module ets_stats_bin
  import ets_stats_pkg::*;
#(
    parameter int unsigned OFFSET_W = 40
) (
    input  logic signed [ OFFSET_W-1:0] offset,
    input  logic        [BIN_IDX_W-1:0] shift,
    output logic        [BIN_IDX_W-1:0] bin
);

  localparam int unsigned FRAC_SHIFT = 8;
  localparam int signed HALF = NUM_BINS / 2;

  logic signed [OFFSET_W-1:0] quotient;

  // Arithmetic shift floors towards minus infinity
  assign quotient = offset >>> (FRAC_SHIFT + 32'(shift));

  // Clamp to the end bins
  always_comb begin
    if (quotient < OFFSET_W'(-HALF)) begin
      bin = '0;
    end else if (quotient >= OFFSET_W'(HALF)) begin
      bin = BIN_IDX_W'(NUM_BINS - 1);
    end else begin
      bin = BIN_IDX_W'(quotient + OFFSET_W'(HALF));
    end
  end

endmodule
