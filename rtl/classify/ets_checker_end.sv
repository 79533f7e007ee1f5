// Checker end path

module ets_checker_end
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // End descriptor from the grant stage, with its frame's context
    input logic                               end_grant,
    input logic     [             PORT_W-1:0] end_port,
    // The signature fields are for the cross-tap matcher
    // verilator lint_off UNUSEDSIGNAL
    input ets_end_t                           end_desc,
    // verilator lint_on UNUSEDSIGNAL
    input ets_ctx_t                           start_context,
    input logic     [        BYTE_TIME_W-1:0] byte_time,
    input logic     [NUM_CLASSES*GUARD_W-1:0] guard,

    // Header lines and violations
    output logic             [ NUM_PORTS-1:0] hdr_write,
    output logic             [REC_SLOT_W-1:0] hdr_slot [NUM_PORTS],
    output ets_header_line_t                  hdr_line [NUM_PORTS],
    output logic             [ NUM_PORTS-1:0] violation
);

  localparam int unsigned PRODUCT_W = LEN_W + BYTE_TIME_W + 1;
  localparam logic [DELTA_W-1:0] DELTA_MAX = '1;

  // Frame facts carried to the header
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    ets_ctx_t           start_context;
    logic [LEN_W-1:0]   length;
    logic [SNAP_W-1:0]  captured;
    ets_rx_errors_t     errors;
    logic [DROP_W-1:0]  drops;
    logic [GUARD_W-1:0] guard;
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
    line.detail.cycle            = frame.start_context.phase.quotient;
    line.detail.remainder        = frame.start_context.phase.remainder;
    line.detail.window_kind      = frame.start_context.window.kind;
    line.detail.window_open      = frame.start_context.window.open;
    line.detail.window_close     = frame.start_context.window.close;
    line.detail.entry            = frame.start_context.window.entry;
    line.detail.guard            = frame.guard;
    return line;
  endfunction

  // Stage 1: capture the grant
  logic                                     valid_1;
  ets_end_frame_t                           frame_1;
  logic           [        BYTE_TIME_W-1:0] byte_time_1;
  logic           [NUM_CLASSES*GUARD_W-1:0] guard_1;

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
    frame_1.guard         <= '0;
    byte_time_1           <= byte_time;
    guard_1               <= guard;
  end

  // Stage 2: length times byte time in 4-bit tiles, pick the guard band
  localparam int unsigned TILE_W = 4;
  localparam int unsigned BYTE_TILES = BYTE_TIME_W / TILE_W;

  logic                              valid_2;
  ets_end_frame_t                    frame_2;
  logic           [ BYTE_TIME_W-1:0] byte_time_2;
  logic           [LEN_W+TILE_W-1:0] product_tile_2[BYTE_TILES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    frame_2       <= frame_1;
    frame_2.guard <= guard_1[frame_1.start_context.start.tclass*GUARD_W+:GUARD_W];
    byte_time_2   <= byte_time_1;
    for (int i = 0; i < BYTE_TILES; i++) begin
      product_tile_2[i] <= frame_1.length * byte_time_1[i*TILE_W+:TILE_W];
    end
  end

  // Stage 3: duration of 1 + length bytes in 1/256 ns
  logic                            valid_3;
  ets_end_frame_t                  frame_3;
  logic           [ PRODUCT_W-1:0] product;
  logic           [DURATION_W-1:0] duration_3;
  logic           [    SPAN_W-1:0] guard_3;

  always_comb begin
    product = PRODUCT_W'(byte_time_2);
    for (int i = 0; i < BYTE_TILES; i++) begin
      product = product + (PRODUCT_W'(product_tile_2[i]) << (TILE_W * i));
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
    frame_3    <= frame_2;
    duration_3 <= DURATION_W'(product >> (FRAC_W - ELAPSED_FRAC_W));
    guard_3    <= SPAN_W'(frame_2.guard) << ELAPSED_FRAC_W;
  end

  // Stage 4: span end, duration plus guard, the switch from the first bit
  logic                        valid_4;
  ets_end_frame_t              frame_4;
  logic           [SPAN_W-1:0] span_end_4;
  logic           [SPAN_W-1:0] guarded_4;
  logic           [SPAN_W-1:0] reach_4;
  logic           [SPAN_W-1:0] guard_4;
  logic           [SPAN_W-1:0] delta_3;

  assign delta_3 = SPAN_W'(frame_3.start_context.sched.delta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
    end else begin
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    frame_4 <= frame_3;
    span_end_4 <= SPAN_W'(frame_3.start_context.phase.remainder) + SPAN_W'(duration_3);
    guarded_4 <= SPAN_W'(duration_3) + guard_3;
    reach_4 <= SPAN_W'(frame_3.start_context.phase.remainder) + delta_3;
    guard_4 <= guard_3;
  end

  // Stage 5: guard end from the first bit and from the switch
  logic                        valid_5;
  ets_end_frame_t              frame_5;
  logic           [SPAN_W-1:0] guard_end_5;
  logic           [SPAN_W-1:0] reach_5;
  logic                        crosses_5;
  logic signed    [SPAN_W+1:0] past_switch_5;
  logic           [SPAN_W-1:0] delta_4;

  assign delta_4 = SPAN_W'(frame_4.start_context.sched.delta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_5 <= 1'b0;
    end else begin
      valid_5 <= valid_4;
    end
  end

  always_ff @(posedge clk) begin
    frame_5 <= frame_4;
    guard_end_5 <= span_end_4 + guard_4;
    reach_5 <= reach_4;
    crosses_5    <= frame_4.start_context.sched.pending && (guarded_4 > delta_4)
                  && (frame_4.start_context.sched.delta != DELTA_MAX);
    past_switch_5 <= $signed((SPAN_W + 2)'(guarded_4)) - $signed((SPAN_W + 2)'(delta_4));
  end

  // Stage 6: verdicts. A frame whose span or guard band runs past the
  // switch, in an old window that reaches it, is held to the new window
  // open at the switch instead of the old close.
  logic                         valid_6;
  ets_end_frame_t               frame_6;
  ets_kinds_t                   kinds_6;
  logic signed     [  SPAN_W:0] close_scaled;
  logic signed     [SPAN_W+1:0] switch_close_5;
  logic                         scheduled_5;
  logic                         window_open_5;
  logic                         guard_miss;
  logic                         reaches_switch;
  logic                         switch_miss;
  ets_ctx_switch_t              switch_5;

  assign switch_5 = frame_5.start_context.switch_window;
  assign scheduled_5 = !frame_5.start_context.sched.unscheduled;
  assign window_open_5 = (frame_5.start_context.window.kind == WIN_OPEN);
  assign close_scaled = (SPAN_W + 1)'($signed(
      frame_5.start_context.window.close
  )) <<< ELAPSED_FRAC_W;
  assign switch_close_5 = $signed((SPAN_W + 2)'(switch_5.close));
  assign guard_miss = window_open_5 && ($signed({1'b0, guard_end_5}) > close_scaled);
  assign reaches_switch = (frame_5.start_context.window.kind == WIN_ALWAYS_OPEN)
                        || (window_open_5 && (close_scaled >= $signed(
      {1'b0, reach_5}
  )));

  // A new schedule that begins after the switch (WIN_NONE) leaves
  // nothing to meet
  always_comb begin
    case (switch_5.kind)
      WIN_OPEN: switch_miss = past_switch_5 > switch_close_5;
      WIN_CLOSED: switch_miss = 1'b1;
      default: switch_miss = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_6 <= 1'b0;
    end else begin
      valid_6 <= valid_5;
    end
  end

  always_ff @(posedge clk) begin
    frame_6 <= frame_5;
    kinds_6 <= '0;
    kinds_6.frame_error <= |frame_5.errors;
    kinds_6.gate_closed <= scheduled_5 && (frame_5.start_context.window.kind == WIN_CLOSED);
    kinds_6.guard <= scheduled_5 && ((crosses_5 && reaches_switch) ? switch_miss : guard_miss);
  end

  // Header lines, one per end descriptor, six cycles after it enters
  ets_header_line_t line_6;

  assign line_6 = header_of(frame_6, kinds_6);

  always_comb begin
    hdr_write = '0;
    violation = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_slot[p] = frame_6.start_context.start.slot;
      hdr_line[p] = line_6;
    end
    if (valid_6) begin
      hdr_write[frame_6.port] = 1'b1;
      violation[frame_6.port] = |kinds_6;
    end
  end

endmodule
