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

  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam int unsigned SEC_LO_W = SEC_W / 2;
  localparam int unsigned SEC_HI_W = SEC_W - SEC_LO_W;
  localparam int unsigned NSF_LO_W = NSF_W / 2;
  localparam int unsigned NSF_HI_W = NSF_W - NSF_LO_W;

  // 10^9 x 2^16 = 5^9 x 2^25, with 5^9 in canonical signed digits
  localparam int unsigned BILLION_TWOS = 9;
  localparam int unsigned LOW_W = FRAC_W + BILLION_TWOS;
  localparam int unsigned BILLION_W = 32;
  localparam int unsigned SIGN_GUARD_W = 2;
  localparam int unsigned TOTAL_W = SEC_W + BILLION_W + FRAC_W + SIGN_GUARD_W;
  localparam int unsigned UPPER_W = TOTAL_W - LOW_W;
  localparam int unsigned PLUS_DIGITS = 4;
  localparam int unsigned MINUS_DIGITS = 5;
  localparam int unsigned PLUS_SHIFT[PLUS_DIGITS] = '{0, 2, 12, 21};
  localparam int unsigned MINUS_SHIFT[MINUS_DIGITS] = '{5, 7, 9, 14, 17};
  localparam int unsigned SIGNED_HIGH_W = NSF_W + 1 - LOW_W;

  // Final add in four tiles, one per stage
  localparam int unsigned ADD_TILE_W = 19;
  localparam int unsigned ADD_1 = ADD_TILE_W;
  localparam int unsigned ADD_2 = 2 * ADD_TILE_W;
  localparam int unsigned ADD_3 = 3 * ADD_TILE_W;
  localparam int unsigned MAGNITUDE_HIGH_W = ELAPSED_W + ELAPSED_FRAC_W - LOW_W;
  localparam int unsigned KEPT_LOW_W = LOW_W - (FRAC_W - ELAPSED_FRAC_W);

  // Sum of the constant parts of the digit rows and of the flipped sign bits
  function automatic logic [UPPER_W-1:0] correction();
    logic [UPPER_W-1:0] sum;
    sum = '0;
    for (int d = 0; d < PLUS_DIGITS; d++) begin
      sum = sum - (UPPER_W'(1) << (SEC_W + PLUS_SHIFT[d]));
    end
    for (int d = 0; d < MINUS_DIGITS; d++) begin
      sum = sum + (UPPER_W'(1) << MINUS_SHIFT[d]) - (UPPER_W'(1) << (SEC_W + MINUS_SHIFT[d]));
    end
    sum = sum - (UPPER_W'(1) << (SIGNED_HIGH_W - 1));
    return sum;
  endfunction

  localparam logic [UPPER_W-1:0] CORRECTION = correction();
  localparam logic [UPPER_W-1:0] CORRECTION_LESS_ONE = CORRECTION - 1'b1;

  // Stage 1: low tiles, equal seconds
  logic [SEC_LO_W:0] sec_lo_1;
  logic [NSF_LO_W:0] nsf_lo_1;
  logic [SEC_HI_W-1:0] sec_hi_a_1;
  logic [SEC_HI_W-1:0] sec_hi_b_1;
  logic [NSF_HI_W-1:0] nsf_hi_a_1;
  logic [NSF_HI_W-1:0] nsf_hi_b_1;
  logic sec_equal_1;
  logic [NSF_W-1:0] nsf_a;
  logic [NSF_W-1:0] nsf_b;

  assign nsf_a = {minuend.ns, minuend.frac};
  assign nsf_b = {subtrahend.ns, subtrahend.frac};

  always_ff @(posedge clk) begin
    sec_lo_1 <= {1'b0, minuend.sec[SEC_LO_W-1:0]} - {1'b0, subtrahend.sec[SEC_LO_W-1:0]};
    nsf_lo_1 <= {1'b0, nsf_a[NSF_LO_W-1:0]} - {1'b0, nsf_b[NSF_LO_W-1:0]};
    sec_hi_a_1 <= minuend.sec[SEC_W-1-:SEC_HI_W];
    sec_hi_b_1 <= subtrahend.sec[SEC_W-1-:SEC_HI_W];
    nsf_hi_a_1 <= nsf_a[NSF_W-1-:NSF_HI_W];
    nsf_hi_b_1 <= nsf_b[NSF_W-1-:NSF_HI_W];
    sec_equal_1 <= (minuend.sec == subtrahend.sec);
  end

  // Stage 2: high tiles with the low borrows
  logic [SEC_HI_W:0] sec_hi;
  logic [NSF_HI_W:0] nsf_hi;

  assign sec_hi = {1'b0, sec_hi_a_1} - {1'b0, sec_hi_b_1} - (SEC_HI_W + 1)'(sec_lo_1[SEC_LO_W]);
  assign nsf_hi = {1'b0, nsf_hi_a_1} - {1'b0, nsf_hi_b_1} - (NSF_HI_W + 1)'(nsf_lo_1[NSF_LO_W]);

  logic [SEC_W:0] sec_2;
  logic [NSF_W:0] nsf_2;
  logic neg_2;

  // The seconds decide the sign, and the fields only when they are equal
  always_ff @(posedge clk) begin
    sec_2 <= {sec_hi, sec_lo_1[SEC_LO_W-1:0]};
    nsf_2 <= {nsf_hi, nsf_lo_1[NSF_LO_W-1:0]};
    neg_2 <= sec_hi[SEC_HI_W] || (sec_equal_1 && nsf_hi[NSF_HI_W]);
  end

  // Stage 3: compress the signed difference times 5^9 and the signed fields
  // into two rows. The sign is applied after the final add, so no select on
  // the sign fans out here. A negative result is the complement of the sum
  // less one when the low fields are zero, which the constant row takes.
  logic [SEC_W:0] sec_flipped;
  logic [SEC_W:0] sec_inverted;
  logic low_zero;
  logic borrow_low;

  assign sec_flipped = {~sec_2[SEC_W], sec_2[SEC_W-1:0]};
  assign sec_inverted = ~sec_flipped;
  assign low_zero = (nsf_2[LOW_W-1:0] == '0);
  assign borrow_low = neg_2 && low_zero;

  localparam int unsigned ROWS = PLUS_DIGITS + MINUS_DIGITS + 2;
  logic [UPPER_W-1:0] row[ROWS];

  always_comb begin
    for (int d = 0; d < PLUS_DIGITS; d++) begin
      row[d] = UPPER_W'(sec_flipped) << PLUS_SHIFT[d];
    end
    for (int d = 0; d < MINUS_DIGITS; d++) begin
      row[PLUS_DIGITS+d] = UPPER_W'(sec_inverted) << MINUS_SHIFT[d];
    end
    row[ROWS-2] = UPPER_W'({~nsf_2[NSF_W], nsf_2[NSF_W-1:LOW_W]});
    row[ROWS-1] = borrow_low ? CORRECTION_LESS_ONE : CORRECTION;
  end

  function automatic logic [2*UPPER_W-1:0] compress(
      input logic [UPPER_W-1:0] a, input logic [UPPER_W-1:0] b, input logic [UPPER_W-1:0] c);
    logic [UPPER_W-1:0] sum;
    logic [UPPER_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {carry, sum};
  endfunction

  // Five levels of 3:2 compressors take the eleven rows down to two
  logic [UPPER_W-1:0] level_1[8];
  logic [UPPER_W-1:0] level_2[6];
  logic [UPPER_W-1:0] level_3[4];
  logic [UPPER_W-1:0] level_4[3];
  logic [UPPER_W-1:0] level_5[2];

  always_comb begin
    {level_1[1], level_1[0]} = compress(row[0], row[1], row[2]);
    {level_1[3], level_1[2]} = compress(row[3], row[4], row[5]);
    {level_1[5], level_1[4]} = compress(row[6], row[7], row[8]);
    level_1[6] = row[9];
    level_1[7] = row[10];
    {level_2[1], level_2[0]} = compress(level_1[0], level_1[1], level_1[2]);
    {level_2[3], level_2[2]} = compress(level_1[3], level_1[4], level_1[5]);
    level_2[4] = level_1[6];
    level_2[5] = level_1[7];
    {level_3[1], level_3[0]} = compress(level_2[0], level_2[1], level_2[2]);
    {level_3[3], level_3[2]} = compress(level_2[3], level_2[4], level_2[5]);
    {level_4[1], level_4[0]} = compress(level_3[0], level_3[1], level_3[2]);
    level_4[2] = level_3[3];
    {level_5[1], level_5[0]} = compress(level_4[0], level_4[1], level_4[2]);
  end

  logic [UPPER_W-1:0] sum_3;
  logic [UPPER_W-1:0] carry_3;
  logic [LOW_W-1:0] low_3;
  logic neg_3;

  always_ff @(posedge clk) begin
    sum_3   <= level_5[0];
    carry_3 <= level_5[1];
    low_3   <= nsf_2[LOW_W-1:0];
    neg_3   <= neg_2;
  end

  // Stage 4: first tile of the final add
  logic [ADD_1:0] tile_1;
  logic [ADD_1-1:0] upper_4;
  logic [UPPER_W-1:ADD_1] sum_4;
  logic [UPPER_W-1:ADD_1] carry_4;
  logic upper_carry_4;
  logic [KEPT_LOW_W-1:0] low_4;
  // Bits below 1/256 ns are dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [LOW_W-1:0] low_negated;
  // verilator lint_on UNUSEDSIGNAL
  logic neg_4;

  assign tile_1 = {1'b0, sum_3[ADD_1-1:0]} + {1'b0, carry_3[ADD_1-1:0]};
  assign low_negated = -low_3;

  // Each tile takes the sign as it is stored
  always_ff @(posedge clk) begin
    upper_4 <= tile_1[ADD_1-1:0] ^ {ADD_1{neg_3}};
    upper_carry_4 <= tile_1[ADD_1];
    sum_4 <= sum_3[UPPER_W-1:ADD_1];
    carry_4 <= carry_3[UPPER_W-1:ADD_1];
    low_4 <= neg_3 ? low_negated[LOW_W-1-:KEPT_LOW_W] : low_3[LOW_W-1-:KEPT_LOW_W];
    neg_4 <= neg_3;
  end

  // Stage 5: second tile
  logic [ADD_2-ADD_1:0] tile_2;
  logic [ADD_2-1:0] upper_5;
  logic [UPPER_W-1:ADD_2] sum_5;
  logic [UPPER_W-1:ADD_2] carry_5;
  logic upper_carry_5;
  logic [KEPT_LOW_W-1:0] low_5;
  logic neg_5;

  assign tile_2 = {1'b0, sum_4[ADD_2-1:ADD_1]} + {1'b0, carry_4[ADD_2-1:ADD_1]} +
      (ADD_2 - ADD_1 + 1)'(upper_carry_4);

  always_ff @(posedge clk) begin
    upper_5 <= {tile_2[ADD_2-ADD_1-1:0] ^ {(ADD_2 - ADD_1) {neg_4}}, upper_4};
    upper_carry_5 <= tile_2[ADD_2-ADD_1];
    sum_5 <= sum_4[UPPER_W-1:ADD_2];
    carry_5 <= carry_4[UPPER_W-1:ADD_2];
    low_5 <= low_4;
    neg_5 <= neg_4;
  end

  // Stage 6: third tile
  logic [ADD_3-ADD_2:0] tile_3;
  logic [ADD_3-1:0] upper_6;
  logic [UPPER_W-1:ADD_3] sum_6;
  logic [UPPER_W-1:ADD_3] carry_6;
  logic upper_carry_6;
  logic [KEPT_LOW_W-1:0] low_6;
  logic neg_6;

  assign tile_3 = {1'b0, sum_5[ADD_3-1:ADD_2]} + {1'b0, carry_5[ADD_3-1:ADD_2]} +
      (ADD_3 - ADD_2 + 1)'(upper_carry_5);

  always_ff @(posedge clk) begin
    upper_6 <= {tile_3[ADD_3-ADD_2-1:0] ^ {(ADD_3 - ADD_2) {neg_5}}, upper_5};
    upper_carry_6 <= tile_3[ADD_3-ADD_2];
    sum_6 <= sum_5[UPPER_W-1:ADD_3];
    carry_6 <= carry_5[UPPER_W-1:ADD_3];
    low_6 <= low_5;
    neg_6 <= neg_5;
  end

  // Stage 7: last tile, range check
  logic [UPPER_W-ADD_3-1:0] tile_4;
  logic [UPPER_W-1:0] upper_7;

  assign tile_4  = sum_6 + carry_6 + (UPPER_W - ADD_3)'(upper_carry_6);
  assign upper_7 = {tile_4 ^ {(UPPER_W - ADD_3) {neg_6}}, upper_6};

  always_ff @(posedge clk) begin
    negative  <= neg_6;
    overflow  <= |upper_7[UPPER_W-1:MAGNITUDE_HIGH_W];
    magnitude <= {upper_7[MAGNITUDE_HIGH_W-1:0], low_6};
  end

endmodule
