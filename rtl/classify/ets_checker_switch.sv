// Checker switch limits at a commit

module ets_checker_switch
  import ets_pkg::*;
  import ets_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule view and new windows at the switch of every port, and the
    // last step of the master time
    input ets_sched_view_t            view        [NUM_PORTS],
    input ets_window_kind_e           switch_kind [NUM_PORTS][NUM_CLASSES],
    input logic             [REM_W:0] switch_close[NUM_PORTS][NUM_CLASSES],
    input logic                       step,
    input ets_offset_t                step_offset,

    // First bits of the frames in every context
    input ets_ctx_first_t first_record[NUM_PORTS][CTX_DEPTH],

    // Contexts owed a limit, and the limits
    output logic        [NUM_PORTS-1:0] mark,
    output logic                        latch_write,
    output logic        [   PORT_W-1:0] latch_port,
    output logic        [CTX_IDX_W-1:0] latch_index,
    output logic signed [  LIMIT_W-1:0] latch_crossing,
    output logic signed [  LIMIT_W-1:0] latch_past,
    output logic        [NUM_PORTS-1:0] waiting_ports
);

  localparam int unsigned SHIFT_LATENCY = 5;
  localparam int unsigned MEASURE_LATENCY = 8;
  localparam int unsigned ADD_LATENCY = 3;
  localparam int unsigned DISTANCE_LATENCY = SHIFT_LATENCY + MEASURE_LATENCY;
  localparam int unsigned SERVICE_CYCLES = CTX_DEPTH + 2 + DISTANCE_LATENCY + 2 * ADD_LATENCY;
  localparam int unsigned COUNT_W = $clog2(SERVICE_CYCLES + 1);
  localparam int unsigned NEAR_W = 33;
  localparam int unsigned CROSS_W = NEAR_W + 1;
  localparam int unsigned PAST_W = REM_W + 3;

  // Saturate a signed value into a limit
  function automatic logic signed [LIMIT_W-1:0] saturate(input logic signed [63:0] value);
    if (value > 64'(LIMIT_MAX)) return LIMIT_MAX;
    if (value < 64'(LIMIT_MIN)) return LIMIT_MIN;
    return LIMIT_W'(value);
  endfunction

  // One context on its way to the limits
  typedef struct packed {
    logic                 valid;
    logic [CTX_IDX_W-1:0] index;
    logic                 pending;
    logic [GUARD_W-1:0]   guard;
    logic [CLASS_W-1:0]   tclass;
  } ets_switch_item_t;

  // Note each accepted commit, seen as next_valid rising
  logic [NUM_PORTS-1:0] next_valid_q;
  logic [NUM_PORTS-1:0] accepted;
  logic [NUM_PORTS-1:0] accepted_q;
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] serve;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      accepted[p] = view[p].next_valid && !next_valid_q[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q <= '0;
      accepted_q   <= '0;
      mark         <= '0;
      request      <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) next_valid_q[p] <= view[p].next_valid;
      accepted_q <= accepted;
      mark       <= accepted_q;
      request    <= (request & ~serve) | accepted;
    end
  end

  assign waiting_ports = request;

  // Serve one commit at a time, lowest port first. Its switch time and
  // windows are taken when it is served, at most 212 cycles after the
  // commit shows and so long before the port can switch. A port served
  // after it switched pays its contexts with no switch limit.
  logic                           idle;
  logic             [COUNT_W-1:0] service_left;
  logic             [ PORT_W-1:0] pick;
  logic             [ PORT_W-1:0] port_q;
  logic                           live_q;
  ets_key_t                       switch_q;
  ets_window_kind_e               kind_q       [NUM_CLASSES];
  logic             [    REM_W:0] close_q      [NUM_CLASSES];
  logic             [CTX_IDX_W:0] feed_count;

  assign idle = service_left == '0;

  always_comb begin
    pick  = '0;
    serve = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (request[p]) pick = PORT_W'(p);
    end
    if (idle && request != '0) serve[pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      service_left <= '0;
      feed_count   <= '0;
      live_q       <= 1'b0;
    end else begin
      if (serve != '0) begin
        service_left <= COUNT_W'(SERVICE_CYCLES);
        feed_count   <= '0;
        live_q       <= view[pick].next_valid && !view[pick].switched;
      end else begin
        if (!idle) service_left <= service_left - 1'b1;
        if (feed_count != (CTX_IDX_W + 1)'(CTX_DEPTH)) feed_count <= feed_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (serve != '0) begin
      port_q   <= pick;
      switch_q <= view[pick].t_switch;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        kind_q[c]  <= switch_kind[pick][c];
        close_q[c] <= switch_close[pick][c];
      end
    end
  end

  // Read each context of the port once
  logic                           feeding;
  logic                           valid_1;
  logic           [CTX_IDX_W-1:0] index_1;
  ets_ctx_first_t                 record_1;

  assign feeding = !idle && feed_count != (CTX_IDX_W + 1)'(CTX_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= feeding;
    end
    index_1  <= feed_count[CTX_IDX_W-1:0];
    record_1 <= first_record[port_q][feed_count[CTX_IDX_W-1:0]];
  end

  // Is the first bit before the switch, and in an older epoch
  ets_switch_item_t item_2;
  ets_time_t        time_2;
  logic             shift_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_2.valid <= 1'b0;
    end else begin
      item_2.valid <= valid_1;
    end
    item_2.index   <= index_1;
    item_2.pending <= live_q && key_less(record_1.key, switch_q) && !record_1.pending;
    item_2.guard   <= record_1.guard;
    item_2.tclass  <= record_1.tclass;
    time_2         <= record_1.key.ts;
    shift_2        <= record_1.key.epoch != switch_q.epoch;
  end

  // Distance from the first bit to the switch
  ets_time_t                     shifted;
  ets_switch_item_t              item_pipe      [DISTANCE_LATENCY];
  logic                          delta_negative;
  logic                          delta_near;
  logic             [NEAR_W-1:0] delta;

  ets_checker_shift u_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .step_offset(step_offset),
      .apply      (shift_2),
      .stamp      (time_2),
      .shifted    (shifted)
  );

  ets_checker_distance #(
      .NEAR_W(NEAR_W)
  ) u_to_switch (
      .clk       (clk),
      .minuend   (switch_q.ts),
      .subtrahend(shifted),
      .negative  (delta_negative),
      .near      (delta_near),
      .distance  (delta)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DISTANCE_LATENCY; i++) item_pipe[i].valid <= 1'b0;
    end else begin
      item_pipe[0].valid <= item_2.valid;
      for (int i = 1; i < DISTANCE_LATENCY; i++) item_pipe[i].valid <= item_pipe[i-1].valid;
    end
    item_pipe[0].index   <= item_2.index;
    item_pipe[0].pending <= item_2.pending;
    item_pipe[0].guard   <= item_2.guard;
    item_pipe[0].tclass  <= item_2.tclass;
    for (int i = 1; i < DISTANCE_LATENCY; i++) begin
      item_pipe[i].index   <= item_pipe[i-1].index;
      item_pipe[i].pending <= item_pipe[i-1].pending;
      item_pipe[i].guard   <= item_pipe[i-1].guard;
      item_pipe[i].tclass  <= item_pipe[i-1].tclass;
    end
  end

  // Limits at the switch, as the first-bit path forms them:
  // crossing = delta - guard, past = crossing + new close
  ets_switch_item_t                 item_d;
  logic                             near_d;
  logic             [  CROSS_W-1:0] cross_sum;
  logic             [   PAST_W-1:0] past_sum;
  logic                             near_pipe [2*ADD_LATENCY];
  logic                             add_valid [2*ADD_LATENCY];
  logic             [CTX_IDX_W-1:0] add_index [2*ADD_LATENCY];
  logic             [  CLASS_W-1:0] add_class [2*ADD_LATENCY];
  logic signed      [  CROSS_W-1:0] cross_pipe[  ADD_LATENCY];

  assign item_d = item_pipe[DISTANCE_LATENCY-1];
  assign near_d = item_d.pending && !delta_negative && delta_near;

  ets_checker_add #(
      .WIDTH(CROSS_W)
  ) u_cross (
      .clk     (clk),
      .a       (CROSS_W'(delta)),
      .b       (~CROSS_W'({item_d.guard, {ELAPSED_FRAC_W{1'b0}}})),
      .carry_in(1'b1),
      .sum     (cross_sum)
  );

  ets_checker_add #(
      .WIDTH(PAST_W)
  ) u_past (
      .clk     (clk),
      .a       (PAST_W'($signed(cross_sum))),
      .b       (PAST_W'(close_q[add_class[ADD_LATENCY-1]])),
      .carry_in(1'b0),
      .sum     (past_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 * ADD_LATENCY; i++) add_valid[i] <= 1'b0;
    end else begin
      add_valid[0] <= item_d.valid;
      for (int i = 1; i < 2 * ADD_LATENCY; i++) add_valid[i] <= add_valid[i-1];
    end
    near_pipe[0] <= near_d;
    add_index[0] <= item_d.index;
    add_class[0] <= item_d.tclass;
    for (int i = 1; i < 2 * ADD_LATENCY; i++) begin
      near_pipe[i] <= near_pipe[i-1];
      add_index[i] <= add_index[i-1];
      add_class[i] <= add_class[i-1];
    end
    cross_pipe[0] <= cross_sum;
    for (int i = 1; i < ADD_LATENCY; i++) cross_pipe[i] <= cross_pipe[i-1];
  end

  // Write the limits back into the context
  assign latch_write = add_valid[2*ADD_LATENCY-1];
  assign latch_port  = port_q;
  assign latch_index = add_index[2*ADD_LATENCY-1];

  always_comb begin
    if (!near_pipe[2*ADD_LATENCY-1]) begin
      latch_crossing = LIMIT_MAX;
    end else begin
      latch_crossing = saturate(64'(cross_pipe[ADD_LATENCY-1]));
    end
    case (kind_q[add_class[2*ADD_LATENCY-1]])
      WIN_OPEN: latch_past = saturate(64'($signed(past_sum)));
      WIN_CLOSED: latch_past = LIMIT_MIN;
      default: latch_past = LIMIT_MAX;
    endcase
  end

endmodule
