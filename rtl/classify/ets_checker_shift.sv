// Step offset applied to a timestamp

module ets_checker_shift
  import ets_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        step,
    input  ets_offset_t step_offset,
    input  logic        apply,
    input  ets_time_t   stamp,
    output ets_time_t   shifted
);

  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam int unsigned PART_W = NSF_W + 2;
  localparam int unsigned WHOLE_W = SEC_W + 2;
  localparam logic [PART_W-1:0] SECOND = PART_W'(64'(NS_PER_SEC) << FRAC_W);
  localparam logic [NS_W-1:0] NS_LAST = NS_W'(NS_PER_SEC - 1);

  // Keep the operands of the last step. The stamp t + offset is
  // t.nsf + first_part with first_sec seconds when that part is not
  // negative, else t.nsf + second_part with second_sec seconds.
  logic               forward;
  logic [ PART_W-1:0] part_operand;
  logic [WHOLE_W-1:0] sec_operand;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward      <= 1'b1;
      part_operand <= '0;
      sec_operand  <= '0;
    end else if (step) begin
      forward <= !step_offset.negative;
      if (step_offset.negative) begin
        part_operand <= ~PART_W'({step_offset.magnitude.ns, step_offset.magnitude.frac});
        sec_operand  <= ~WHOLE_W'(step_offset.magnitude.sec);
      end else begin
        part_operand <= PART_W'({step_offset.magnitude.ns, step_offset.magnitude.frac});
        sec_operand  <= WHOLE_W'(step_offset.magnitude.sec);
      end
    end
  end

  // Derive the four addends, ready four cycles after the step. A stamp
  // of the old epoch meets them no earlier, because the gate engine shows
  // a carried switch time from the cycle after the step, and the stamp
  // reaches the adders three cycles after its view was sampled.
  logic [ PART_W-1:0] first_part;
  logic [ PART_W-1:0] second_part;
  logic [WHOLE_W-1:0] first_sec;
  logic [WHOLE_W-1:0] second_sec;

  ets_checker_add #(
      .WIDTH(PART_W)
  ) u_first_part (
      .clk     (clk),
      .a       (part_operand),
      .b       (forward ? -SECOND : '0),
      .carry_in(!forward),
      .sum     (first_part)
  );

  ets_checker_add #(
      .WIDTH(PART_W)
  ) u_second_part (
      .clk     (clk),
      .a       (part_operand),
      .b       (forward ? '0 : SECOND),
      .carry_in(!forward),
      .sum     (second_part)
  );

  ets_checker_add #(
      .WIDTH(WHOLE_W)
  ) u_first_sec (
      .clk     (clk),
      .a       (sec_operand),
      .b       ('0),
      .carry_in(1'b1),
      .sum     (first_sec)
  );

  // Match the adders' latency
  logic [WHOLE_W-1:0] second_sec_pipe[3];

  always_ff @(posedge clk) begin
    second_sec_pipe[0] <= sec_operand;
    second_sec_pipe[1] <= second_sec_pipe[0];
    second_sec_pipe[2] <= second_sec_pipe[1];
  end

  assign second_sec = second_sec_pipe[2];

  // Stage 1: register the stamp
  ets_time_t stamp_1;
  logic      apply_1;

  always_ff @(posedge clk) begin
    stamp_1 <= stamp;
    apply_1 <= apply;
  end

  // Stages 2 to 4: both candidate sums, or the stamp itself
  logic [ PART_W-1:0] part_sum_1;
  logic [ PART_W-1:0] part_sum_2;
  logic [WHOLE_W-1:0] sec_sum_1;
  logic [WHOLE_W-1:0] sec_sum_2;

  ets_checker_add #(
      .WIDTH(PART_W)
  ) u_stamp_first_part (
      .clk     (clk),
      .a       (PART_W'({stamp_1.ns, stamp_1.frac})),
      .b       (apply_1 ? first_part : '0),
      .carry_in(1'b0),
      .sum     (part_sum_1)
  );

  ets_checker_add #(
      .WIDTH(PART_W)
  ) u_stamp_second_part (
      .clk     (clk),
      .a       (PART_W'({stamp_1.ns, stamp_1.frac})),
      .b       (second_part),
      .carry_in(1'b0),
      .sum     (part_sum_2)
  );

  ets_checker_add #(
      .WIDTH(WHOLE_W)
  ) u_stamp_first_sec (
      .clk     (clk),
      .a       (WHOLE_W'(stamp_1.sec)),
      .b       (apply_1 ? first_sec : '0),
      .carry_in(1'b0),
      .sum     (sec_sum_1)
  );

  ets_checker_add #(
      .WIDTH(WHOLE_W)
  ) u_stamp_second_sec (
      .clk     (clk),
      .a       (WHOLE_W'(stamp_1.sec)),
      .b       (second_sec),
      .carry_in(1'b0),
      .sum     (sec_sum_2)
  );

  // Stage 5: pick the sum whose part is in range, and saturate a stamp
  // moved outside the time format
  logic               use_first;
  // The top bits of the picked part are zero
  // verilator lint_off UNUSEDSIGNAL
  logic [ PART_W-1:0] part;
  // verilator lint_on UNUSEDSIGNAL
  logic [WHOLE_W-1:0] whole;

  assign use_first = !part_sum_1[PART_W-1];
  assign part      = use_first ? part_sum_1 : part_sum_2;
  assign whole     = use_first ? sec_sum_1 : sec_sum_2;

  always_ff @(posedge clk) begin
    if (whole[WHOLE_W-1]) begin
      shifted <= '0;
    end else if (whole[WHOLE_W-2]) begin
      shifted <= '{sec: '1, ns: NS_LAST, frac: '1};
    end else begin
      shifted <= '{sec: whole[SEC_W-1:0], ns: part[NSF_W-1:FRAC_W], frac: part[FRAC_W-1:0]};
    end
  end

endmodule
