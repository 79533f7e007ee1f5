// Fractional time counter

module ets_time_counter
  import ets_pkg::*;
#(
    parameter int unsigned              LEAD_LOG2  = 3,
    parameter logic        [INCR_W-1:0] RESET_INCR = CORE_INCR_NOMINAL
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [     INCR_W-1:0] incr,
    input  logic                   load,
    input  logic [      SEC_W-1:0] load_sec,
    input  logic [       NS_W-1:0] load_ns,
    input  logic [INCR_FRAC_W-1:0] load_frac,
    output logic [      SEC_W-1:0] sec,
    output logic [       NS_W-1:0] ns,
    output logic [INCR_FRAC_W-1:0] frac,
    output logic                   sec_changed
);

  localparam int unsigned NS_SUM_W = NS_W + 1;
  localparam logic [NS_SUM_W-1:0] NS_WRAP = NS_SUM_W'(NS_PER_SEC);

  // Register the increment terms so the loop sees flops only
  logic [INCR_FRAC_W-1:0] step_frac;
  logic [NS_SUM_W-1:0]    step_int;
  logic [NS_SUM_W-1:0]    step_wrap;
  logic [INCR_FRAC_W-1:0] lead_frac;
  logic [NS_SUM_W-1:0]    lead_int;
  logic [NS_SUM_W-1:0]    lead_wrap;
  logic [INCR_W+LEAD_LOG2-1:0] lead_incr;

  assign lead_incr = {incr, {LEAD_LOG2{1'b0}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_frac <= RESET_INCR[INCR_FRAC_W-1:0];
      step_int  <= NS_SUM_W'(RESET_INCR[INCR_W-1:INCR_FRAC_W]);
      step_wrap <= NS_SUM_W'(RESET_INCR[INCR_W-1:INCR_FRAC_W]) - NS_WRAP;
      lead_frac <= '0;
      lead_int  <= '0;
      lead_wrap <= '0;
    end else begin
      step_frac <= incr[INCR_FRAC_W-1:0];
      step_int  <= NS_SUM_W'(incr[INCR_W-1:INCR_FRAC_W]);
      step_wrap <= NS_SUM_W'(incr[INCR_W-1:INCR_FRAC_W]) - NS_WRAP;
      lead_frac <= lead_incr[INCR_FRAC_W-1:0];
      lead_int  <= NS_SUM_W'(lead_incr[INCR_W+LEAD_LOG2-1:INCR_FRAC_W]);
      lead_wrap <= NS_SUM_W'(lead_incr[INCR_W+LEAD_LOG2-1:INCR_FRAC_W]) - NS_WRAP;
    end
  end

  // Register the load value one cycle ahead of use, and its next second in two
  // halves over two cycles. The caller presents the load value from the cycle
  // before the load on, so both are settled when the load lands. A load
  // lands with 2^LEAD_LOG2 increments added, because the caller formed the value
  // from the time that many cycles before the counter takes it.
  localparam int unsigned SEC_LOW_W = SEC_W / 2;
  localparam int unsigned SEC_HIGH_W = SEC_W - SEC_LOW_W;

  logic                   load_q;
  logic [      SEC_W-1:0] load_sec_q;
  logic [      SEC_W-1:0] load_sec_next_q;
  logic [  SEC_LOW_W-1:0] load_low_next_q;
  logic                   load_low_carry_q;
  logic [ SEC_HIGH_W-1:0] load_high_q;
  logic [       NS_W-1:0] load_ns_q;
  logic [INCR_FRAC_W-1:0] load_frac_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= load;
    end
  end

  always_ff @(posedge clk) begin
    load_sec_q       <= load_sec;
    load_low_next_q  <= load_sec[SEC_LOW_W-1:0] + SEC_LOW_W'(1);
    load_low_carry_q <= &load_sec[SEC_LOW_W-1:0];
    load_high_q      <= load_sec[SEC_W-1:SEC_LOW_W];
    load_sec_next_q  <= {load_high_q + SEC_HIGH_W'(load_low_carry_q), load_low_next_q};
    load_ns_q        <= load_ns;
    load_frac_q      <= load_frac;
  end

  // Pick the base and the step for this cycle
  logic [      SEC_W-1:0] sec_next;
  logic [      SEC_W-1:0] base_sec;
  logic [      SEC_W-1:0] base_sec_next;
  logic [       NS_W-1:0] base_ns;
  logic [INCR_FRAC_W-1:0] base_frac;
  logic [INCR_FRAC_W-1:0] add_frac;
  logic [   NS_SUM_W-1:0] add_int;
  logic [   NS_SUM_W-1:0] add_wrap;

  always_comb begin
    if (load_q) begin
      base_sec      = load_sec_q;
      base_sec_next = load_sec_next_q;
      base_ns       = load_ns_q;
      base_frac     = load_frac_q;
      add_frac      = lead_frac;
      add_int       = lead_int;
      add_wrap      = lead_wrap;
    end else begin
      base_sec      = sec;
      base_sec_next = sec_next;
      base_ns       = ns;
      base_frac     = frac;
      add_frac      = step_frac;
      add_int       = step_int;
      add_wrap      = step_wrap;
    end
  end

  // Add with carry select on the fraction carry and the ns wrap
  logic [INCR_FRAC_W:0] frac_sum;
  logic [ NS_SUM_W-1:0] ns_plain;
  logic [ NS_SUM_W-1:0] ns_plain_carry;
  logic [ NS_SUM_W-1:0] ns_wrapped;
  logic [ NS_SUM_W-1:0] ns_wrapped_carry;
  // verilator lint_off UNUSEDSIGNAL
  // Without a wrap the sum stays below one second, so its top bit is zero.
  logic [ NS_SUM_W-1:0] ns_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [ NS_SUM_W-1:0] ns_wrap_sum;
  logic                 wrap;
  logic                 changed_if_wrap;
  logic                 changed_if_not;

  always_comb begin
    frac_sum         = {1'b0, base_frac} + {1'b0, add_frac};
    ns_plain         = {1'b0, base_ns} + add_int;
    ns_plain_carry   = {1'b0, base_ns} + add_int + NS_SUM_W'(1);
    ns_wrapped       = {1'b0, base_ns} + add_wrap;
    ns_wrapped_carry = {1'b0, base_ns} + add_wrap + NS_SUM_W'(1);
    ns_sum           = frac_sum[INCR_FRAC_W] ? ns_plain_carry : ns_plain;
    ns_wrap_sum      = frac_sum[INCR_FRAC_W] ? ns_wrapped_carry : ns_wrapped;
    wrap             = ~ns_wrap_sum[NS_W];
    changed_if_wrap  = ~load_q | (load_sec_next_q != sec);
    changed_if_not   = load_q & (load_sec_q != sec);
  end

  // Count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec         <= '0;
      sec_next    <= SEC_W'(1);
      ns          <= '0;
      frac        <= '0;
      sec_changed <= 1'b0;
    end else begin
      frac        <= frac_sum[INCR_FRAC_W-1:0];
      ns          <= wrap ? ns_wrap_sum[NS_W-1:0] : ns_sum[NS_W-1:0];
      sec         <= wrap ? base_sec_next : base_sec;
      sec_next    <= wrap ? base_sec_next + SEC_W'(1) : base_sec_next;
      sec_changed <= wrap ? changed_if_wrap : changed_if_not;
    end
  end

endmodule
