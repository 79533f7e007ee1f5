// Elapsed-time converter

module ets_elapsed
  import ets_pkg::*;
(
    input  logic                      clk,
    input  ets_time_t                 minuend,
    input  ets_time_t                 subtrahend,
    output logic                      negative,
    output logic                      overflow,
    output logic      [ELAPSED_W-1:0] magnitude
);

  localparam int unsigned TILE_W = 16;
  localparam int unsigned SEC_TILES = SEC_W / TILE_W;
  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam int unsigned ROW_W = TILE_W + 32;
  localparam int unsigned PROD_W = SEC_W + 32;
  localparam int unsigned TOTAL_W = PROD_W + FRAC_W + 2;
  localparam logic [TILE_W-1:0] BILLION_LO = TILE_W'(NS_PER_SEC);
  localparam logic [TILE_W-1:0] BILLION_HI = TILE_W'(NS_PER_SEC >> TILE_W);

  // Stage 1: raw differences
  logic signed [SEC_W:0] sec_diff;
  logic signed [NSF_W:0] nsf_diff;

  always_ff @(posedge clk) begin
    sec_diff <= $signed({1'b0, minuend.sec}) - $signed({1'b0, subtrahend.sec});
    nsf_diff <= $signed(
        {1'b0, minuend.ns, minuend.frac}
    ) - $signed(
        {1'b0, subtrahend.ns, subtrahend.frac}
    );
  end

  // Stage 2: fold the sign into a magnitude
  logic                    neg_2;
  logic        [SEC_W-1:0] sec_2;
  logic signed [  NSF_W:0] nsf_2;
  logic                    sec_negative;
  logic                    sec_zero;

  assign sec_negative = sec_diff[SEC_W];
  assign sec_zero = (sec_diff == '0);

  always_ff @(posedge clk) begin
    neg_2 <= sec_negative || (sec_zero && nsf_diff[NSF_W]);
    if (sec_negative || (sec_zero && nsf_diff[NSF_W])) begin
      sec_2 <= SEC_W'(-sec_diff);
      nsf_2 <= -nsf_diff;
    end else begin
      sec_2 <= SEC_W'(sec_diff);
      nsf_2 <= nsf_diff;
    end
  end

  // Stage 3: seconds tiles times the two halves of 10^9
  logic        [   31:0] tile_lo_3[SEC_TILES];
  logic        [   31:0] tile_hi_3[SEC_TILES];
  logic                  neg_3;
  logic signed [NSF_W:0] nsf_3;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SEC_TILES; i++) begin
      tile_lo_3[i] <= sec_2[i*TILE_W+:TILE_W] * BILLION_LO;
      tile_hi_3[i] <= sec_2[i*TILE_W+:TILE_W] * BILLION_HI;
    end
    neg_3 <= neg_2;
    nsf_3 <= nsf_2;
  end

  // Stage 4: one row per seconds tile
  logic        [ROW_W-1:0] row_4 [SEC_TILES];
  logic                    neg_4;
  logic signed [  NSF_W:0] nsf_4;

  always_ff @(posedge clk) begin
    for (int i = 0; i < SEC_TILES; i++) begin
      row_4[i] <= ROW_W'(tile_lo_3[i]) + (ROW_W'(tile_hi_3[i]) << TILE_W);
    end
    neg_4 <= neg_3;
    nsf_4 <= nsf_3;
  end

  // Stage 5: add the two low rows
  logic        [PROD_W-1:0] low_5;
  logic        [ ROW_W-1:0] row_high_5;
  logic                     neg_5;
  logic signed [   NSF_W:0] nsf_5;

  always_ff @(posedge clk) begin
    low_5 <= PROD_W'(row_4[0]) + (PROD_W'(row_4[1]) << TILE_W);
    row_high_5 <= row_4[2];
    neg_5 <= neg_4;
    nsf_5 <= nsf_4;
  end

  // Stage 6: add the high row
  logic        [PROD_W-1:0] prod_6;
  logic                     neg_6;
  logic signed [   NSF_W:0] nsf_6;

  always_ff @(posedge clk) begin
    prod_6 <= low_5 + (PROD_W'(row_high_5) << (2 * TILE_W));
    neg_6  <= neg_5;
    nsf_6  <= nsf_5;
  end

  // Stage 7: add nanoseconds and fraction, drop to 1/256 ns
  // Bits below 1/256 ns are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic signed [TOTAL_W-1:0] total;
  // verilator lint_on UNUSEDSIGNAL

  assign total = $signed({2'b00, prod_6, {FRAC_W{1'b0}}}) + TOTAL_W'(nsf_6);

  always_ff @(posedge clk) begin
    negative  <= neg_6;
    overflow  <= |total[TOTAL_W-1:ELAPSED_W+FRAC_W-ELAPSED_FRAC_W];
    magnitude <= total[FRAC_W-ELAPSED_FRAC_W+:ELAPSED_W];
  end

endmodule
