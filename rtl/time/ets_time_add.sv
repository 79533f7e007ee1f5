// Pipelined time offset adder

module ets_time_add
  import ets_pkg::*;
#(
    parameter int unsigned A_FRAC_W      = FRAC_W,
    // verilator lint_off UNUSEDPARAM
    // Only synthesis reads it, in the keep attributes of the operand copies.
    parameter bit          KEEP_OPERANDS = 1'b0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [   SEC_W-1:0] a_sec,
    input  logic        [    NS_W-1:0] a_ns,
    input  logic        [A_FRAC_W-1:0] a_frac,
    input  ets_offset_t                offset,
    output logic                       out_valid,
    output logic        [   SEC_W-1:0] out_sec,
    output logic        [    NS_W-1:0] out_ns,
    output logic        [A_FRAC_W-1:0] out_frac,
    output logic                       out_underflow
);

  localparam int unsigned NS_SUM_W = NS_W + 1;
  localparam int unsigned SEC_HALF_W = SEC_W / 2;
  localparam int unsigned FRAC_PAD_W = A_FRAC_W - FRAC_W;
  localparam logic [NS_SUM_W-1:0] NS_WRAP = NS_SUM_W'(NS_PER_SEC);

  // Add the fraction and both ns candidates
  logic                s1_valid;
  logic                s1_negative;
  logic [A_FRAC_W-1:0] s1_frac;
  logic                s1_frac_carry;
  logic [NS_SUM_W-1:0] s1_ns_plain;
  logic [NS_SUM_W-1:0] s1_ns_carried;
  // Keep the operand copies where asked, because the adders of other ports
  // and units that take the same time would otherwise share one far register
  (* keep = KEEP_OPERANDS *)logic [   SEC_W-1:0] s1_a_sec;
  (* keep = KEEP_OPERANDS *)logic [   SEC_W-1:0] s1_b_sec;

  logic [A_FRAC_W-1:0] b_frac;
  logic [  A_FRAC_W:0] frac_sum;
  logic                frac_carry;
  logic [NS_SUM_W-1:0] b_ns;
  logic [NS_SUM_W-1:0] ns_plain;
  logic [NS_SUM_W-1:0] ns_carried;

  // Align the offset fraction to the top of the operand fraction
  if (FRAC_PAD_W > 0) begin : g_pad
    assign b_frac = {offset.magnitude.frac, {FRAC_PAD_W{1'b0}}};
  end else begin : g_nopad
    assign b_frac = offset.magnitude.frac;
  end

  // Subtract as the complement plus one, so the carry reads as no borrow
  always_comb begin
    if (offset.negative) begin
      frac_sum   = {1'b0, a_frac} + {1'b0, ~b_frac} + (A_FRAC_W + 1)'(1);
      frac_carry = ~frac_sum[A_FRAC_W];
      b_ns       = ~{1'b0, offset.magnitude.ns};
      ns_plain   = {1'b0, a_ns} + b_ns + NS_SUM_W'(1);
      ns_carried = {1'b0, a_ns} + b_ns;
    end else begin
      frac_sum   = {1'b0, a_frac} + {1'b0, b_frac};
      frac_carry = frac_sum[A_FRAC_W];
      b_ns       = {1'b0, offset.magnitude.ns};
      ns_plain   = {1'b0, a_ns} + b_ns;
      ns_carried = {1'b0, a_ns} + b_ns + NS_SUM_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  // Register both ns candidates and pick one in the next stage, so the
  // fraction's carry does not join the ns sum into one long chain
  always_ff @(posedge clk) begin
    s1_negative   <= offset.negative;
    s1_frac       <= frac_sum[A_FRAC_W-1:0];
    s1_frac_carry <= frac_carry;
    s1_ns_plain   <= ns_plain;
    s1_ns_carried <= ns_carried;
    s1_a_sec      <= a_sec;
    s1_b_sec      <= offset.magnitude.sec;
  end

  // Fold ns back into one second
  logic                s2_valid;
  logic                s2_negative;
  logic                s2_sec_carry;
  logic [A_FRAC_W-1:0] s2_frac;
  logic [    NS_W-1:0] s2_ns;
  (* keep = KEEP_OPERANDS *)logic [   SEC_W-1:0] s2_a_sec;
  (* keep = KEEP_OPERANDS *)logic [   SEC_W-1:0] s2_b_sec;

  logic [NS_SUM_W-1:0] ns_candidate [2];
  logic [NS_SUM_W-1:0] ns_folded    [2];
  logic [         1:0] ns_fold;
  logic [    NS_W-1:0] ns_result    [2];

  assign ns_candidate[0] = s1_ns_plain;
  assign ns_candidate[1] = s1_ns_carried;

  // Fold each candidate, then take the one the fraction's carry chose
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      if (s1_negative) begin
        ns_folded[i] = ns_candidate[i] + NS_WRAP;
        ns_fold[i]   = ns_candidate[i][NS_W];
      end else begin
        ns_folded[i] = ns_candidate[i] - NS_WRAP;
        ns_fold[i]   = ~ns_folded[i][NS_W];
      end
      ns_result[i] = ns_fold[i] ? ns_folded[i][NS_W-1:0] : ns_candidate[i][NS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_negative  <= s1_negative;
    s2_sec_carry <= s1_frac_carry ? ns_fold[1] : ns_fold[0];
    s2_frac      <= s1_frac;
    s2_ns        <= s1_frac_carry ? ns_result[1] : ns_result[0];
    s2_a_sec     <= s1_a_sec;
    s2_b_sec     <= s1_b_sec;
  end

  // Add seconds in two halves with carry select
  logic [   SEC_W-1:0] b_sec;
  logic [SEC_HALF_W:0] sec_low;
  logic [SEC_HALF_W:0] sec_high_plain;
  logic [SEC_HALF_W:0] sec_high_carried;
  logic                low_carry;
  logic [SEC_HALF_W:0] sec_high;
  logic                sec_out_carry;

  always_comb begin
    b_sec = s2_negative ? ~s2_b_sec : s2_b_sec;
    sec_low          = {1'b0, s2_a_sec[SEC_HALF_W-1:0]} + {1'b0, b_sec[SEC_HALF_W-1:0]}
                     + (SEC_HALF_W + 1)'(s2_negative ^ s2_sec_carry);
    low_carry = sec_low[SEC_HALF_W];
    sec_high_plain = {1'b0, s2_a_sec[SEC_W-1:SEC_HALF_W]} + {1'b0, b_sec[SEC_W-1:SEC_HALF_W]};
    sec_high_carried = sec_high_plain + (SEC_HALF_W + 1)'(1);
    sec_high = low_carry ? sec_high_carried : sec_high_plain;
    sec_out_carry = sec_high[SEC_HALF_W];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sec       <= {sec_high[SEC_HALF_W-1:0], sec_low[SEC_HALF_W-1:0]};
    out_ns        <= s2_ns;
    out_frac      <= s2_frac;
    out_underflow <= s2_negative & ~sec_out_carry;
  end

endmodule
