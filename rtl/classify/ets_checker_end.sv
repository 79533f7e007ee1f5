// Checker end path

module ets_checker_end
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9,
    parameter int unsigned GATE_LATENCY  = 14
) (
    input logic clk,
    input logic rst_n,

    // End descriptor from the grant stage, with its frame's context
    input logic                       end_grant,
    input logic     [     PORT_W-1:0] end_port,
    // The checker passes the signature fields to the cross-tap matcher
    // verilator lint_off UNUSEDSIGNAL
    input ets_end_t                   end_desc,
    // verilator lint_on UNUSEDSIGNAL
    input ets_ctx_t                   start_context,
    input logic     [BYTE_TIME_W-1:0] byte_time,

    // Cross-tap verdict of the end descriptor granted END_LATENCY cycles
    // earlier, and its latency XTAP_LATENCY cycles after the grant
    input logic             xtap_verdict,
    input ets_xtap_result_t xtap_result,

    // Last-bit phase query and gate lookup
    output logic                             last_query_valid,
    output logic             [   PORT_W-1:0] last_query_port,
    output logic                             last_query_bank,
    output logic             [ELAPSED_W-1:0] last_query_elapsed,
    input  logic             [    REM_W-1:0] last_result_remainder,
    output logic                             last_lookup_valid,
    output logic                             last_lookup_issue,
    output logic             [   PORT_W-1:0] last_lookup_port,
    output logic                             last_lookup_bank,
    output logic             [  CLASS_W-1:0] last_lookup_class,
    output logic             [    REM_W-1:0] last_lookup_remainder,
    input  logic             [GCL_IDX_W-1:0] last_result_entry,
    input  ets_window_kind_e                 last_result_kind,
    input  logic             [ WINDOW_W-1:0] last_result_close,
    output logic             [NUM_PORTS-1:0] last_pending,
    output logic                             retire_valid,
    output logic             [   PORT_W-1:0] retire_port,
    output logic                             retire_bank,

    // Headers as assembled, for the statistics, and as written with the
    // last-bit result
    output logic             [ NUM_PORTS-1:0] stats_write,
    output ets_header_line_t                  stats_line [NUM_PORTS],
    output logic             [           4:0] stats_bin,
    output logic             [ NUM_PORTS-1:0] hdr_write,
    output logic             [REC_SLOT_W-1:0] hdr_slot   [NUM_PORTS],
    output ets_header_line_t                  hdr_line   [NUM_PORTS],
    output logic             [ NUM_PORTS-1:0] violation
);

  localparam int unsigned ROWS = LEN_W + 1;
  localparam int unsigned HEAD_SHIFT = 3;
  localparam int unsigned SUM_W = LIMIT_W + ELAPSED_FRAC_W + 2;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned HALF_LIMIT_W = LIMIT_W / 2;
  localparam int unsigned NUM_LIMITS = 3;
  localparam int unsigned LIMIT_PLAIN = 0;
  localparam int unsigned LIMIT_CROSSING = 1;
  localparam int unsigned LIMIT_PAST = 2;

  // Three rows to two, in carry-save form
  typedef struct packed {
    logic [SUM_W-1:0] row_sum;
    logic [SUM_W-1:0] row_carry;
  } ets_end_pair_t;

  function automatic ets_end_pair_t compress(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                             input logic [SUM_W-1:0] c);
    ets_end_pair_t pair;
    pair.row_sum   = a ^ b ^ c;
    pair.row_carry = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  // Duration (8 + length) x byte time, from the first preamble byte to the
  // end of the FCS, as two carry-save rows, reduced
  // three rows at a time, oldest first, which gives a tree six full adders
  // deep
  function automatic ets_end_pair_t duration_rows(input logic [LEN_W-1:0] length,
                                                  input logic [BYTE_TIME_W-1:0] rate);
    logic [SUM_W-1:0] rows[3*ROWS-4];
    ets_end_pair_t pair;
    for (int i = 0; i < LEN_W; i++) begin
      rows[i] = length[i] ? (SUM_W'(rate) << i) : '0;
    end
    rows[LEN_W] = SUM_W'(rate) << HEAD_SHIFT;
    for (int i = 0; i < ROWS - 2; i++) begin
      pair = compress(rows[3*i], rows[3*i+1], rows[3*i+2]);
      rows[ROWS+2*i] = pair.row_sum;
      rows[ROWS+2*i+1] = pair.row_carry;
    end
    pair.row_sum   = rows[3*ROWS-6];
    pair.row_carry = rows[3*ROWS-5];
    return pair;
  endfunction

  // Frame facts carried to the header
  typedef struct packed {
    logic [PORT_W-1:0] port;
    ets_ctx_t          start_context;
    logic [LEN_W-1:0]  length;
    logic [SNAP_W-1:0] captured;
    ets_rx_errors_t    errors;
    logic [DROP_W-1:0] drops;
  } ets_end_frame_t;

  // Build the header line
  function automatic ets_header_line_t header_of(input ets_end_frame_t frame,
                                                 input ets_kinds_t kinds);
    ets_header_line_t line;
    line                         = '0;
    line.capture.word0.rec_type  = REC_CAPTURE;
    line.capture.word0.units     = UNITS_W'(1 + ((32'(frame.captured) + 31) >> 5));
    line.capture.word0.port      = frame.port;
    line.capture.word0.epoch     = frame.start_context.start.epoch;
    line.capture.word0.unlocked  = frame.start_context.start.unlocked;
    line.capture.word0.truncated = (LEN_W'(frame.captured) < frame.length);
    line.capture.word0.violation = |kinds;
    line.capture.word0.errors    = frame.errors;
    line.capture.sec             = frame.start_context.start.ts.sec;
    line.capture.ns              = frame.start_context.start.ts.ns;
    line.capture.frac            = frame.start_context.start.ts.frac;
    line.capture.unscheduled     = frame.start_context.sched.unscheduled;
    line.capture.length          = frame.length;
    line.capture.captured        = frame.captured;
    line.capture.tclass          = frame.start_context.start.tclass;
    line.capture.pcp             = frame.start_context.start.pcp;
    line.capture.ptp             = frame.start_context.start.ptp;
    line.capture.tags            = frame.start_context.start.tags;
    line.capture.drops           = frame.drops;
    line.capture.vid             = frame.start_context.start.vid;
    line.capture.kinds           = kinds;
    line.capture.stream_hit      = frame.start_context.stream.hit;
    line.capture.stream_id       = frame.start_context.stream.id;
    line.detail.cycle            = frame.start_context.phase.quotient;
    line.detail.remainder        = frame.start_context.phase.remainder;
    line.detail.window_kind      = frame.start_context.window.kind;
    line.detail.window_open      = frame.start_context.window.open;
    line.detail.window_close     = frame.start_context.window.close;
    line.detail.entry            = frame.start_context.window.entry;
    line.detail.guard            = frame.start_context.window.guard;
    return line;
  endfunction

  // Stage 1: capture the grant
  logic                             valid_1;
  ets_end_frame_t                   frame_1;
  logic           [BYTE_TIME_W-1:0] byte_time_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= end_grant;
    end
  end

  always_ff @(posedge clk) begin
    frame_1.port          <= end_port;
    frame_1.start_context <= start_context;
    frame_1.length        <= end_desc.length;
    frame_1.captured      <= end_desc.captured;
    frame_1.errors        <= end_desc.errors;
    frame_1.drops         <= end_desc.drops;
    byte_time_1           <= byte_time;
  end

  // Stage 2: the product P = (8 + length) x byte time in carry-save form.
  // The duration D = P / 256 exceeds a limit L exactly when
  // P - 256 (L + 1) >= 0, and -256 (L + 1) is ~L shifted up by 8 bits,
  // so each limit is a third row. Also compare the low halves of the
  // plain and crossing limits: the first window reaches the switch when
  // close - R >= delta, which is plain >= crossing.
  logic                         valid_2;
  ets_end_frame_t               frame_2;
  ets_end_pair_t                product_2;
  logic signed    [LIMIT_W-1:0] limits_1  [NUM_LIMITS];
  logic           [  SUM_W-1:0] minus_2   [NUM_LIMITS];
  logic                         low_ge_2;

  assign limits_1[LIMIT_PLAIN]    = frame_1.start_context.window.plain;
  assign limits_1[LIMIT_CROSSING] = frame_1.start_context.sched.crossing;
  assign limits_1[LIMIT_PAST]     = frame_1.start_context.sched.past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    frame_2   <= frame_1;
    product_2 <= duration_rows(frame_1.length, byte_time_1);
    for (int i = 0; i < NUM_LIMITS; i++) begin
      minus_2[i] <= SUM_W'({~limits_1[i], {ELAPSED_FRAC_W{1'b0}}});
      minus_2[i][SUM_W-1:LIMIT_W+ELAPSED_FRAC_W] <= {(SUM_W-LIMIT_W-ELAPSED_FRAC_W){~limits_1[i][LIMIT_W-1]}};
    end
    low_ge_2 <= limits_1[LIMIT_PLAIN][HALF_LIMIT_W-1:0]
             >= limits_1[LIMIT_CROSSING][HALF_LIMIT_W-1:0];
  end

  // Stage 3: add the limit row, then the low halves
  logic                              valid_3;
  ets_end_frame_t                    frame_3;
  logic           [      HIGH_W-1:0] high_sum_3    [NUM_LIMITS];
  logic           [      HIGH_W-1:0] high_carry_3  [NUM_LIMITS];
  logic           [  NUM_LIMITS-1:0] low_carry_3;
  logic                              reaches_3;
  ets_end_pair_t                     with_limit    [NUM_LIMITS];
  logic           [         LOW_W:0] low_total     [NUM_LIMITS];
  logic signed    [HALF_LIMIT_W-1:0] plain_high;
  logic signed    [HALF_LIMIT_W-1:0] crossing_high;

  assign plain_high    = frame_2.start_context.window.plain[LIMIT_W-1:HALF_LIMIT_W];
  assign crossing_high = frame_2.start_context.sched.crossing[LIMIT_W-1:HALF_LIMIT_W];

  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      with_limit[i] = compress(product_2.row_sum, product_2.row_carry, minus_2[i]);
      low_total[i] = (LOW_W + 1)'(with_limit[i].row_sum[LOW_W-1:0])
                   + (LOW_W + 1)'(with_limit[i].row_carry[LOW_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    frame_3 <= frame_2;
    for (int i = 0; i < NUM_LIMITS; i++) begin
      high_sum_3[i]   <= with_limit[i].row_sum[SUM_W-1:LOW_W];
      high_carry_3[i] <= with_limit[i].row_carry[SUM_W-1:LOW_W];
      low_carry_3[i]  <= low_total[i][LOW_W];
    end
    reaches_3 <= (frame_2.start_context.window.kind == WIN_ALWAYS_OPEN)
              || ((frame_2.start_context.window.kind == WIN_OPEN)
                  && ((plain_high > crossing_high) || ((plain_high == crossing_high) && low_ge_2)));
  end

  // Stage 4: the high halves give the sign of each difference, and the
  // verdicts. A frame whose span and guard band run past the switch, in
  // an old window that reaches it, is held to the new window open at the
  // switch instead of the old close.
  logic                            valid_4;
  ets_end_frame_t                  frame_4;
  ets_kinds_t                      kinds_4;
  logic                            scheduled_3;
  logic           [NUM_LIMITS-1:0] exceeds;
  logic           [    HIGH_W-1:0] high_total  [NUM_LIMITS];

  assign scheduled_3 = !frame_3.start_context.sched.unscheduled;

  always_comb begin
    for (int i = 0; i < NUM_LIMITS; i++) begin
      high_total[i] = high_sum_3[i] + high_carry_3[i] + HIGH_W'(low_carry_3[i]);
      exceeds[i] = !high_total[i][HIGH_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
    end else begin
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    frame_4 <= frame_3;
    kinds_4 <= '0;
    kinds_4.frame_error <= |frame_3.errors;
    kinds_4.gate_closed <= scheduled_3 && (frame_3.start_context.window.kind == WIN_CLOSED);
    kinds_4.guard <= scheduled_3 && ((exceeds[LIMIT_CROSSING] && reaches_3)
                                     ? exceeds[LIMIT_PAST] : exceeds[LIMIT_PLAIN]);
    kinds_4.stream_early <= scheduled_3 && frame_3.start_context.stream.early;
    kinds_4.stream_late <= scheduled_3 && frame_3.start_context.stream.late;
  end

  // Header lines, one per end descriptor, four cycles after its take,
  // with the cross-tap verdict of the same cycle
  logic             [ NUM_PORTS-1:0] port_4;
  ets_kinds_t                        kinds_all_4;
  ets_header_line_t                  line_4;
  logic             [ NUM_PORTS-1:0] line_write;
  logic             [REC_SLOT_W-1:0] line_slot   [NUM_PORTS];
  ets_header_line_t                  line        [NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_4 <= '0;
    end else begin
      port_4 <= valid_3 ? NUM_PORTS'(1) << frame_3.port : '0;
    end
  end

  always_comb begin
    kinds_all_4              = kinds_4;
    kinds_all_4.xtap_latency = xtap_verdict;
  end

  assign line_4 = header_of(frame_4, kinds_all_4);

  // The alarm of a port is decoded from a flop, so the verdict input only
  // passes one OR gate and the port's enable on its way to the alarm flops.
  // A frame with error flags raised its alarm at its first offer, so its
  // verdict writes no second pulse.
  always_comb begin
    line_write = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_slot[p] = frame_4.start_context.start.slot;
      line[p]      = line_4;
      violation[p] = port_4[p] && !kinds_4.frame_error && (|kinds_4 || xtap_verdict);
    end
    if (valid_4) line_write[frame_4.port] = 1'b1;
  end

  // The cross-tap verdict must join the others in stage 4
  if (ets_xtap_pkg::XTAP_VERDICT_LATENCY != END_LATENCY) begin : g_verdict_stage
    $error("cross-tap verdict latency differs from the end path latency");
  end

  // The header waits for the cross-tap latency value, and the alarms do
  // not. The histogram bin is not part of the header line, so it travels
  // beside it to stay with its own frame.
  logic [REC_SLOT_W-1:0] stats_slot[NUM_PORTS];

  ets_checker_xtap #(
      .DELAY(ets_xtap_pkg::XTAP_LATENCY + 1 - END_LATENCY)
  ) u_xtap_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_write(line_write),
      .line_slot (line_slot),
      .line      (line),
      .line_bin  (frame_4.start_context.stream.bin),
      .result    (xtap_result),
      .hdr_write (stats_write),
      .hdr_slot  (stats_slot),
      .hdr_line  (stats_line),
      .hdr_bin   (stats_bin)
  );

  // The header then waits for the last-bit result, and nothing else does.
  // The cross-tap join gives every port the same line and slot.
  ets_checker_last #(
      .PHASE_LATENCY(PHASE_LATENCY),
      .GATE_LATENCY (GATE_LATENCY),
      .DURATION_W   (SUM_W)
  ) u_last (
      .clk             (clk),
      .rst_n           (rst_n),
      .grant_valid     (valid_1),
      .grant_port      (frame_1.port),
      .frame_valid     (valid_2),
      .frame_scheduled (!frame_2.start_context.sched.unscheduled),
      .frame_port      (frame_2.port),
      .frame_bank      (frame_2.start_context.phase.bank),
      .frame_class     (frame_2.start_context.start.tclass),
      .frame_remainder (frame_2.start_context.phase.remainder),
      .duration_sum    (product_2.row_sum),
      .duration_carry  (product_2.row_carry),
      .line_slot       (stats_slot[0]),
      .line            (stats_line[0]),
      .query_valid     (last_query_valid),
      .query_port      (last_query_port),
      .query_bank      (last_query_bank),
      .query_elapsed   (last_query_elapsed),
      .result_remainder(last_result_remainder),
      .lookup_valid    (last_lookup_valid),
      .lookup_issue    (last_lookup_issue),
      .lookup_port     (last_lookup_port),
      .lookup_bank     (last_lookup_bank),
      .lookup_class    (last_lookup_class),
      .lookup_remainder(last_lookup_remainder),
      .result_entry    (last_result_entry),
      .result_kind     (last_result_kind),
      .result_close    (last_result_close),
      .hdr_write       (hdr_write),
      .hdr_slot        (hdr_slot),
      .hdr_line        (hdr_line),
      .pending         (last_pending),
      .retire_valid    (retire_valid),
      .retire_port     (retire_port),
      .retire_bank     (retire_bank)
  );

endmodule
