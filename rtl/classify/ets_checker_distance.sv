// Distance to the switch time

module ets_checker_distance
  import ets_pkg::*;
#(
    parameter int unsigned NEAR_W = 33
) (
    input  logic                   clk,
    input  ets_time_t              minuend,
    input  ets_time_t              subtrahend,
    output logic                   negative,
    output logic                   near,
    output logic      [NEAR_W-1:0] distance
);

  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam int unsigned PART_W = NSF_W + 2;
  localparam int unsigned WHOLE_W = SEC_W + 2;
  localparam int unsigned ADD_LATENCY = 3;
  localparam logic [PART_W-1:0] SECOND = PART_W'(64'(NS_PER_SEC) << FRAC_W);
  localparam int unsigned NEAR_TOP = NEAR_W + FRAC_W - ELAPSED_FRAC_W;

  // Stages 1 to 3: seconds and parts of a second apart
  logic [ PART_W-1:0] part_difference;
  logic [WHOLE_W-1:0] sec_difference;

  ets_checker_add #(
      .WIDTH (PART_W),
      .STAGES(ADD_LATENCY)
  ) u_part (
      .clk     (clk),
      .a       (PART_W'({minuend.ns, minuend.frac})),
      .b       (~PART_W'({subtrahend.ns, subtrahend.frac})),
      .carry_in(1'b1),
      .sum     (part_difference)
  );

  ets_checker_add #(
      .WIDTH (WHOLE_W),
      .STAGES(ADD_LATENCY)
  ) u_sec (
      .clk     (clk),
      .a       (WHOLE_W'(minuend.sec)),
      .b       (~WHOLE_W'(subtrahend.sec)),
      .carry_in(1'b1),
      .sum     (sec_difference)
  );

  // Stage 4: only 0 and 1 seconds apart can be near. Anything from 2 s
  // on is far and positive, anything below 0 s negative.
  logic [PART_W-1:0] part_4;
  logic              one_4;
  logic              zero_4;
  logic              below_4;
  logic              far_4;

  always_ff @(posedge clk) begin
    part_4 <= part_difference;
    one_4 <= sec_difference == WHOLE_W'(1);
    zero_4 <= sec_difference == '0;
    below_4 <= sec_difference[WHOLE_W-1];
    far_4   <= !sec_difference[WHOLE_W-1] && (sec_difference != WHOLE_W'(1))
             && (sec_difference != '0);
  end

  // Stages 5 to 7: the distance in 1/65536 ns
  logic [PART_W-1:0] total;
  logic              zero_pipe [ADD_LATENCY];
  logic              below_pipe[ADD_LATENCY];
  logic              far_pipe  [ADD_LATENCY];

  ets_checker_add #(
      .WIDTH (PART_W),
      .STAGES(ADD_LATENCY)
  ) u_total (
      .clk     (clk),
      .a       (part_4),
      .b       (one_4 ? SECOND : '0),
      .carry_in(1'b0),
      .sum     (total)
  );

  always_ff @(posedge clk) begin
    zero_pipe[0]  <= zero_4;
    below_pipe[0] <= below_4;
    far_pipe[0]   <= far_4;
    for (int i = 1; i < ADD_LATENCY; i++) begin
      zero_pipe[i]  <= zero_pipe[i-1];
      below_pipe[i] <= below_pipe[i-1];
      far_pipe[i]   <= far_pipe[i-1];
    end
  end

  // Stage 8: sign, range and the distance in 1/256 ns
  logic total_negative;

  assign total_negative = total[PART_W-1];

  always_ff @(posedge clk) begin
    negative <= below_pipe[ADD_LATENCY-1] || (zero_pipe[ADD_LATENCY-1] && total_negative);
    near     <= !below_pipe[ADD_LATENCY-1] && !far_pipe[ADD_LATENCY-1] && !total_negative
              && !(|total[PART_W-1:NEAR_TOP]);
    distance <= total[NEAR_TOP-1:FRAC_W-ELAPSED_FRAC_W];
  end

endmodule
