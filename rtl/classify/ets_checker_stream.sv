// Checker stream verdict

module ets_checker_stream
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9
) (
    input logic clk,
    input logic rst_n,

    // Start-token grant, in the cycle its lookup is issued
    input logic                 start_grant,
    input logic [   PORT_W-1:0] start_port,
    input logic [CTX_IDX_W-1:0] start_index,

    // Lookup of a late key, with its context, whose cycle time and
    // first-bit remainder are read there
    input logic                 key_grant,
    input logic [   PORT_W-1:0] key_port,
    input logic [CTX_IDX_W-1:0] key_index,
    input logic [  CYCLE_W-1:0] context_cycle    [NUM_PORTS][CTX_DEPTH],
    input logic [    REM_W-1:0] context_remainder[NUM_PORTS][CTX_DEPTH],

    // Lookup result, five cycles after the grant
    input logic                   lookup_hit,
    input logic [STREAM_ID_W-1:0] lookup_id,
    input logic [   WINDOW_W-1:0] lookup_offset,
    input logic [   WINDOW_W-1:0] lookup_length,
    input logic [            4:0] lookup_bin_shift,

    // Cycle time of the bank chosen, three cycles after the grant
    input logic [CYCLE_W-1:0] cycle,

    // First-bit remainder, with the phase result's context write
    input logic [REM_W-1:0] remainder,

    // Context write
    output logic                            stream_write,
    output logic            [   PORT_W-1:0] stream_port,
    output logic            [CTX_IDX_W-1:0] stream_index,
    output ets_ctx_stream_t                 stream,
    output logic                            stream_key
);

  localparam int unsigned CYCLE_STAGE = 3;
  localparam int unsigned LOOKUP_STAGE = 5;
  localparam int unsigned DIVIDE_STEPS = WINDOW_W / 2;
  localparam int unsigned MOD_STAGE = LOOKUP_STAGE + DIVIDE_STEPS;
  localparam int unsigned REM_STAGE = 10 + PHASE_LATENCY;
  localparam int unsigned JOIN_STAGE = (REM_STAGE > MOD_STAGE) ? REM_STAGE : MOD_STAGE;
  localparam int unsigned VERDICT_STEPS = 7;
  localparam int unsigned STAGES = JOIN_STAGE + VERDICT_STEPS + 1;
  localparam int unsigned STEP_W = CYCLE_W + 2;
  localparam int unsigned HALF_W = STEP_W / 2;
  localparam int unsigned SPAN_W = REM_W + 2;
  localparam int unsigned BOUND_W = WINDOW_W + ELAPSED_FRAC_W + 2;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned SPLIT_W = (SPAN_W + 1) / 2;
  localparam int unsigned HIGH_W = SPAN_W + 1 - SPLIT_W;

  // One frame on its way to the verdict
  typedef struct packed {
    logic                   from_key;
    logic [PORT_W-1:0]      port;
    logic [CTX_IDX_W-1:0]   index;
    logic                   hit;
    logic [STREAM_ID_W-1:0] id;
    logic [WINDOW_W-1:0]    length;
    logic [4:0]             bin_shift;
    logic [CYCLE_W-1:0]     cycle;
    logic [STEP_W-1:0]      triple;
    logic [WINDOW_W-1:0]    dividend;
    logic [CYCLE_W-1:0]     part;
    logic [REM_W-1:0]       remainder;
    logic signed [SPAN_W:0] distance;
    logic                   always_in;
    logic                   in_window;
    logic                   late_half;
    logic signed [SPAN_W:0] early_distance;
    logic                   early;
    logic                   late;
    logic signed [SPAN_W:0] shifted;
    logic [WINDOW_W:0]      span;
    logic [SPLIT_W-1:0]     low;
    logic                   carry;
    logic [HIGH_W-1:0]      high_a;
    logic [HIGH_W-1:0]      high_b;
  } ets_stream_req_t;

  // Difference a - b with its borrow on top, the high half chosen by the
  // low half's borrow, so the step below holds only a 16-bit subtraction
  function automatic logic [STEP_W:0] difference(input logic [STEP_W-1:0] a,
                                                 input logic [STEP_W-1:0] b);
    logic [HALF_W:0] low;
    logic [HALF_W:0] high_same;
    logic [HALF_W:0] high_less;
    low = {1'b0, a[HALF_W-1:0]} - {1'b0, b[HALF_W-1:0]};
    high_same = {1'b0, a[STEP_W-1:HALF_W]} - {1'b0, b[STEP_W-1:HALF_W]};
    high_less = {1'b0, a[STEP_W-1:HALF_W]} + {1'b1, ~b[STEP_W-1:HALF_W]};
    return low[HALF_W] ? {high_less, low[HALF_W-1:0]} : {high_same, low[HALF_W-1:0]};
  endfunction

  // Low half of a + b + carry, with its carry out on top. Wide sums are
  // taken in two stages, the low half first, because synthesis builds
  // adders as ripple chains.
  function automatic logic [SPLIT_W:0] low_sum(input logic [SPLIT_W-1:0] a,
                                               input logic [SPLIT_W-1:0] b, input logic carry);
    return {1'b0, a} + {1'b0, b} + (SPLIT_W + 1)'(carry);
  endfunction

  // One radix-4 step of offset mod C: bring in two dividend bits and take
  // off the largest of C, 2C and 3C that fits
  function automatic logic [CYCLE_W-1:0] divide_step(
      input logic [CYCLE_W-1:0] part, input logic [1:0] bits, input logic [CYCLE_W-1:0] divisor,
      input logic [STEP_W-1:0] triple);
    logic [STEP_W-1:0] value;
    logic [  STEP_W:0] less_one;
    logic [  STEP_W:0] less_two;
    logic [  STEP_W:0] less_three;
    value = {part, bits};
    less_one = difference(value, STEP_W'(divisor));
    less_two = difference(value, STEP_W'(divisor) << 1);
    less_three = difference(value, STEP_W'(triple));
    if (!less_three[STEP_W]) return CYCLE_W'(less_three);
    if (!less_two[STEP_W]) return CYCLE_W'(less_two);
    if (!less_one[STEP_W]) return CYCLE_W'(less_one);
    return CYCLE_W'(value);
  endfunction

  // Bin 16 + floor(s / 2^shift ns), clamped to 0 to 31
  function automatic logic [4:0] clamp_bin(input logic signed [SPAN_W:0] shifted);
    if ($signed(shifted) < -16) return 5'd0;
    if ($signed(shifted) > 15) return 5'd31;
    return 5'(shifted + 16);
  endfunction

  logic            [STAGES-1:0] pipe_valid;
  ets_stream_req_t              pipe       [STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[STAGES-2:0], start_grant || key_grant};
    end
  end

  // Stage 0 holds only the grant; its other fields are filled further on
  always_ff @(posedge clk) begin
    pipe[0].from_key       <= key_grant;
    pipe[0].port           <= key_grant ? key_port : start_port;
    pipe[0].index          <= key_grant ? key_index : start_index;
    pipe[0].hit            <= 1'b0;
    pipe[0].id             <= '0;
    pipe[0].length         <= '0;
    pipe[0].bin_shift      <= '0;
    pipe[0].cycle          <= '0;
    pipe[0].triple         <= '0;
    pipe[0].dividend       <= '0;
    pipe[0].part           <= '0;
    pipe[0].remainder      <= '0;
    pipe[0].distance       <= '0;
    pipe[0].always_in      <= 1'b0;
    pipe[0].in_window      <= 1'b0;
    pipe[0].late_half      <= 1'b0;
    pipe[0].early_distance <= '0;
    pipe[0].early          <= 1'b0;
    pipe[0].late           <= 1'b0;
    pipe[0].shifted        <= '0;
    pipe[0].span           <= '0;
    pipe[0].low            <= '0;
    pipe[0].carry          <= 1'b0;
    pipe[0].high_a         <= '0;
    pipe[0].high_b         <= '0;

    for (int k = 1; k < STAGES; k++) begin
      pipe[k].from_key       <= pipe[k-1].from_key;
      pipe[k].port           <= pipe[k-1].port;
      pipe[k].index          <= pipe[k-1].index;
      pipe[k].hit            <= pipe[k-1].hit;
      pipe[k].id             <= pipe[k-1].id;
      pipe[k].length         <= pipe[k-1].length;
      pipe[k].bin_shift      <= pipe[k-1].bin_shift;
      pipe[k].cycle          <= pipe[k-1].cycle;
      pipe[k].triple         <= pipe[k-1].triple;
      pipe[k].dividend       <= pipe[k-1].dividend;
      pipe[k].part           <= pipe[k-1].part;
      pipe[k].remainder      <= pipe[k-1].remainder;
      pipe[k].distance       <= pipe[k-1].distance;
      pipe[k].always_in      <= pipe[k-1].always_in;
      pipe[k].in_window      <= pipe[k-1].in_window;
      pipe[k].late_half      <= pipe[k-1].late_half;
      pipe[k].early_distance <= pipe[k-1].early_distance;
      pipe[k].early          <= pipe[k-1].early;
      pipe[k].late           <= pipe[k-1].late;
      pipe[k].shifted        <= pipe[k-1].shifted;
      pipe[k].span           <= pipe[k-1].span;
      pipe[k].low            <= pipe[k-1].low;
      pipe[k].carry          <= pipe[k-1].carry;
      pipe[k].high_a         <= pipe[k-1].high_a;
      pipe[k].high_b         <= pipe[k-1].high_b;

      // Take the cycle time, then 3C in two halves before the lookup result
      // A late key's frame has its cycle time and remainder in its context
      if (k == CYCLE_STAGE) begin
        pipe[k].cycle <= pipe[k-1].from_key ? context_cycle[pipe[k-1].port][pipe[k-1].index] : cycle;
      end
      if (k == CYCLE_STAGE + 1) begin
        {pipe[k].carry, pipe[k].low} <= low_sum(
            SPLIT_W'(pipe[k-1].cycle), SPLIT_W'((SPAN_W + 1)'(pipe[k-1].cycle) << 1), 1'b0
        );
        pipe[k].high_a <= HIGH_W'((SPAN_W + 1)'(pipe[k-1].cycle) >> SPLIT_W);
        pipe[k].high_b <= HIGH_W'(((SPAN_W + 1)'(pipe[k-1].cycle) << 1) >> SPLIT_W);
      end
      if (k == LOOKUP_STAGE) begin
        pipe[k].triple <= STEP_W'({
          pipe[k-1].high_a + pipe[k-1].high_b + HIGH_W'(pipe[k-1].carry), pipe[k-1].low
        });
      end
      if (k == LOOKUP_STAGE) begin
        pipe[k].hit       <= lookup_hit;
        pipe[k].id        <= lookup_id;
        pipe[k].length    <= lookup_length;
        pipe[k].bin_shift <= lookup_bin_shift;
        pipe[k].dividend  <= lookup_offset;
        pipe[k].part      <= '0;
      end

      // Offset mod C, two bits a stage
      if (k > LOOKUP_STAGE && k <= MOD_STAGE) begin
        pipe[k].part <= divide_step(
            pipe[k-1].part, pipe[k-1].dividend[WINDOW_W-1-:2], pipe[k-1].cycle, pipe[k-1].triple
        );
        pipe[k].dividend <= pipe[k-1].dividend << 2;
      end

      if (k == REM_STAGE) begin
        pipe[k].remainder <= pipe[k-1].from_key ?
            context_remainder[pipe[k-1].port][pipe[k-1].index] : remainder;
      end

      // d0 = R - 256 (offset mod C) in two halves, and the window facts
      if (k == JOIN_STAGE + 1) begin
        {pipe[k].carry, pipe[k].low} <= low_sum(
            SPLIT_W'(pipe[k-1].remainder), ~SPLIT_W'({pipe[k-1].part, {ELAPSED_FRAC_W{1'b0}}}), 1'b1
        );
        pipe[k].high_a <= HIGH_W'((SPAN_W + 1)'({2'b00, pipe[k-1].remainder}) >> SPLIT_W);
        pipe[k].high_b <= HIGH_W'(~(SPAN_W + 1)'({pipe[k-1].part, {ELAPSED_FRAC_W{1'b0}}})
                                  >> SPLIT_W);
        pipe[k].always_in <= pipe[k-1].length >= WINDOW_W'(pipe[k-1].cycle);
        pipe[k].span <= (WINDOW_W + 1)'(pipe[k-1].cycle) + (WINDOW_W + 1)'(pipe[k-1].length);
      end
      if (k == JOIN_STAGE + 2) begin
        pipe[k].distance <= {
          pipe[k-1].high_a + pipe[k-1].high_b + HIGH_W'(pipe[k-1].carry), pipe[k-1].low
        };
      end

      // d = d0 mod 256 C, and d - 256 C for an early frame: d0 + 256 C or
      // d0 - 256 C by the sign of d0, in two halves. The sign picks the low
      // half and the high half's operand in the first stage, so the second
      // holds one sum and the sign's fan-out lies beside it.
      if (k == JOIN_STAGE + 3) begin
        logic [ SPLIT_W:0] plus_low;
        logic [ SPLIT_W:0] minus_low;
        logic [HIGH_W-1:0] cycle_high;
        plus_low = low_sum(SPLIT_W'(pipe[k-1].distance),
                           SPLIT_W'({pipe[k-1].cycle, {ELAPSED_FRAC_W{1'b0}}}), 1'b0);
        minus_low = low_sum(SPLIT_W'(pipe[k-1].distance),
                            ~SPLIT_W'({pipe[k-1].cycle, {ELAPSED_FRAC_W{1'b0}}}), 1'b1);
        cycle_high = HIGH_W'((SPAN_W + 1)'({pipe[k-1].cycle, {ELAPSED_FRAC_W{1'b0}}}) >> SPLIT_W);
        if ($signed(pipe[k-1].distance) < 0) begin
          {pipe[k].carry, pipe[k].low} <= plus_low;
          pipe[k].high_b <= cycle_high;
        end else begin
          {pipe[k].carry, pipe[k].low} <= minus_low;
          pipe[k].high_b <= ~cycle_high;
        end
      end
      if (k == JOIN_STAGE + 4) begin
        logic [SPAN_W:0] moved;
        moved = {
          pipe[k-1].distance[SPAN_W:SPLIT_W] + pipe[k-1].high_b + HIGH_W'(pipe[k-1].carry),
          pipe[k-1].low
        };
        if ($signed(pipe[k-1].distance) < 0) begin
          pipe[k].distance <= moved;
          pipe[k].early_distance <= pipe[k-1].distance;
        end else begin
          pipe[k].early_distance <= moved;
        end
      end
      if (k == JOIN_STAGE + 5) begin
        pipe[k].in_window <= pipe[k-1].always_in
            || (BOUND_W'(pipe[k-1].distance) < BOUND_W'({pipe[k-1].length, {ELAPSED_FRAC_W{1'b0}}}));
        pipe[k].late_half <= (BOUND_W'(pipe[k-1].distance) << 1)
            < (BOUND_W'(pipe[k-1].span) << ELAPSED_FRAC_W);
      end

      // Signed arrival offset s in bins of 2^shift ns
      if (k == JOIN_STAGE + 6) begin
        pipe[k].early <= pipe[k-1].hit && !pipe[k-1].in_window && !pipe[k-1].late_half;
        pipe[k].late  <= pipe[k-1].hit && !pipe[k-1].in_window && pipe[k-1].late_half;
        if (!pipe[k-1].in_window && !pipe[k-1].late_half) begin
          pipe[k].shifted <= $signed(pipe[k-1].early_distance) >>>
              (SHIFT_W'(pipe[k-1].bin_shift) + SHIFT_W'(ELAPSED_FRAC_W));
        end else begin
          pipe[k].shifted <= $signed(pipe[k-1].distance) >>>
              (SHIFT_W'(pipe[k-1].bin_shift) + SHIFT_W'(ELAPSED_FRAC_W));
        end
      end
    end
  end

  // Context write; only the verdict fields of the last stage are read
  // verilator lint_off UNUSEDSIGNAL
  ets_stream_req_t last;
  // verilator lint_on UNUSEDSIGNAL

  assign last         = pipe[STAGES-2];
  assign stream_write = pipe_valid[STAGES-1];
  assign stream_port  = pipe[STAGES-1].port;
  assign stream_index = pipe[STAGES-1].index;
  assign stream_key   = pipe[STAGES-1].from_key;

  always_ff @(posedge clk) begin
    stream.hit   <= last.hit;
    stream.id    <= last.hit ? last.id : '0;
    stream.early <= last.early;
    stream.late  <= last.late;
    stream.bin   <= last.hit ? clamp_bin(last.shifted) : '0;
  end

endmodule
