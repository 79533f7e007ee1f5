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
    output ets_ctx_stream_t                 stream
);

  localparam int unsigned CYCLE_STAGE = 3;
  localparam int unsigned LOOKUP_STAGE = 5;
  localparam int unsigned DIVIDE_STEPS = WINDOW_W / 2;
  localparam int unsigned MOD_STAGE = LOOKUP_STAGE + DIVIDE_STEPS;
  localparam int unsigned REM_STAGE = 10 + PHASE_LATENCY;
  localparam int unsigned JOIN_STAGE = (REM_STAGE > MOD_STAGE) ? REM_STAGE : MOD_STAGE;
  localparam int unsigned VERDICT_STEPS = 5;
  localparam int unsigned STAGES = JOIN_STAGE + VERDICT_STEPS + 1;
  localparam int unsigned PART_W = CYCLE_W + 3;
  localparam int unsigned SPAN_W = REM_W + 2;
  localparam int unsigned BOUND_W = WINDOW_W + ELAPSED_FRAC_W + 2;
  localparam int unsigned SHIFT_W = 6;

  // One frame on its way to the verdict
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [CTX_IDX_W-1:0]   index;
    logic                   hit;
    logic [STREAM_ID_W-1:0] id;
    logic [WINDOW_W-1:0]    length;
    logic [4:0]             bin_shift;
    logic [CYCLE_W-1:0]     cycle;
    logic [PART_W-1:0]      triple;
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
  } ets_stream_req_t;

  // One radix-4 step of offset mod C: bring in two dividend bits and take
  // off the largest of C, 2C and 3C that fits
  function automatic logic [CYCLE_W-1:0] divide_step(
      input logic [CYCLE_W-1:0] part, input logic [1:0] bits, input logic [CYCLE_W-1:0] divisor,
      input logic [PART_W-1:0] triple);
    logic [PART_W-1:0] value;
    logic [  PART_W:0] less_one;
    logic [  PART_W:0] less_two;
    logic [  PART_W:0] less_three;
    value = {1'b0, part, bits};
    less_one = {1'b0, value} - {1'b0, PART_W'(divisor)};
    less_two = {1'b0, value} - {1'b0, PART_W'(divisor) << 1};
    less_three = {1'b0, value} - {1'b0, triple};
    if (!less_three[PART_W]) return CYCLE_W'(less_three);
    if (!less_two[PART_W]) return CYCLE_W'(less_two);
    if (!less_one[PART_W]) return CYCLE_W'(less_one);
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
      pipe_valid <= {pipe_valid[STAGES-2:0], start_grant};
    end
  end

  // Stage 0 holds only the grant; its other fields are filled further on
  always_ff @(posedge clk) begin
    pipe[0].port           <= start_port;
    pipe[0].index          <= start_index;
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

    for (int k = 1; k < STAGES; k++) begin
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

      // Take the cycle time, then 3C beside the lookup result
      if (k == CYCLE_STAGE) pipe[k].cycle <= cycle;
      if (k == LOOKUP_STAGE) begin
        pipe[k].hit       <= lookup_hit;
        pipe[k].id        <= lookup_id;
        pipe[k].length    <= lookup_length;
        pipe[k].bin_shift <= lookup_bin_shift;
        pipe[k].dividend  <= lookup_offset;
        pipe[k].part      <= '0;
        pipe[k].triple    <= PART_W'(pipe[k-1].cycle) + (PART_W'(pipe[k-1].cycle) << 1);
      end

      // Offset mod C, two bits a stage
      if (k > LOOKUP_STAGE && k <= MOD_STAGE) begin
        pipe[k].part <= divide_step(
            pipe[k-1].part, pipe[k-1].dividend[WINDOW_W-1-:2], pipe[k-1].cycle, pipe[k-1].triple
        );
        pipe[k].dividend <= pipe[k-1].dividend << 2;
      end

      if (k == REM_STAGE) pipe[k].remainder <= remainder;

      // d = (R - 256 (offset mod C)) mod 256 C, and the window facts
      if (k == JOIN_STAGE + 1) begin
        pipe[k].distance <= (SPAN_W + 1)'({2'b00, pipe[k-1].remainder})
            - (SPAN_W + 1)'({pipe[k-1].part, {ELAPSED_FRAC_W{1'b0}}});
        pipe[k].always_in <= pipe[k-1].length >= WINDOW_W'(pipe[k-1].cycle);
      end
      if (k == JOIN_STAGE + 2) begin
        if ($signed(pipe[k-1].distance) < 0) begin
          pipe[k].distance <= pipe[k-1].distance
              + (SPAN_W + 1)'({pipe[k-1].cycle, {ELAPSED_FRAC_W{1'b0}}});
        end
      end
      if (k == JOIN_STAGE + 3) begin
        pipe[k].in_window <= pipe[k-1].always_in
            || (BOUND_W'(pipe[k-1].distance) < BOUND_W'({pipe[k-1].length, {ELAPSED_FRAC_W{1'b0}}}));
        pipe[k].late_half <= (BOUND_W'(pipe[k-1].distance) << 1)
            < ((BOUND_W'(pipe[k-1].cycle) + BOUND_W'(pipe[k-1].length)) << ELAPSED_FRAC_W);
        pipe[k].early_distance <= pipe[k-1].distance
            - (SPAN_W + 1)'({pipe[k-1].cycle, {ELAPSED_FRAC_W{1'b0}}});
      end

      // Signed arrival offset s in bins of 2^shift ns
      if (k == JOIN_STAGE + 4) begin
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

  always_ff @(posedge clk) begin
    stream.hit   <= last.hit;
    stream.id    <= last.hit ? last.id : '0;
    stream.early <= last.early;
    stream.late  <= last.late;
    stream.bin   <= last.hit ? clamp_bin(last.shifted) : '0;
  end

endmodule
