// Checker first-bit path

module ets_checker_first
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9,
    parameter int unsigned GATE_LATENCY  = 14
) (
    input logic clk,
    input logic rst_n,

    // Port of a take, a cycle ahead of the grant stage, and the start
    // token from the grant stage
    input logic     [   PORT_W-1:0] take_port,
    input logic                     start_grant,
    input logic     [   PORT_W-1:0] start_port,
    input logic     [CTX_IDX_W-1:0] start_index,
    input logic     [  CLASS_W-1:0] start_class,
    input ets_key_t                 start_key,

    // Guard bands, byte times, schedule state of every port, the new
    // windows at each switch, and the last step of the master time
    input logic             [NUM_CLASSES*GUARD_W-1:0] guard_band  [NUM_PORTS],
    input logic             [        BYTE_TIME_W-1:0] byte_time   [NUM_PORTS],
    input ets_sched_view_t                            view        [NUM_PORTS],
    input ets_window_kind_e                           switch_kind [NUM_PORTS][NUM_CLASSES],
    input logic             [                REM_W:0] switch_close[NUM_PORTS][NUM_CLASSES],
    input logic                                       step,
    input ets_offset_t                                step_offset,

    // Phase query
    output logic                 query_valid,
    output logic [   PORT_W-1:0] query_port,
    output logic                 query_bank,
    output logic [ELAPSED_W-1:0] query_elapsed,
    input  logic [   QUOT_W-1:0] result_quotient,
    input  logic [    REM_W-1:0] result_remainder,

    // First-bit gate lookup, from flops, and a copy of its valid for the
    // checker's own logic
    output logic                             first_valid,
    output logic                             first_issue,
    output logic             [   PORT_W-1:0] first_port,
    output logic                             first_bank,
    output logic             [  CLASS_W-1:0] first_class,
    output logic             [    REM_W-1:0] first_remainder,
    input  logic             [GCL_IDX_W-1:0] gate_entry,
    input  logic                             gate_bit,
    input  ets_window_kind_e                 gate_kind,
    input  logic             [ WINDOW_W-1:0] gate_open,
    input  logic             [ WINDOW_W-1:0] gate_close,

    // Context writes
    output logic                            sched_write,
    output logic            [   PORT_W-1:0] sched_port,
    output logic            [CTX_IDX_W-1:0] sched_index,
    output ets_ctx_sched_t                  sched,
    output logic                            phase_write,
    output logic            [   PORT_W-1:0] phase_port,
    output logic            [CTX_IDX_W-1:0] phase_index,
    output ets_ctx_phase_t                  phase,
    output logic                            window_write,
    output logic            [   PORT_W-1:0] window_port,
    output logic            [CTX_IDX_W-1:0] window_index,
    output ets_ctx_window_t                 window,
    output logic                            first_bit_write,
    output logic            [   PORT_W-1:0] first_bit_port,
    output logic            [CTX_IDX_W-1:0] first_bit_index,
    output ets_ctx_first_t                  first_bit,

    // Cycle time of the bank chosen, three cycles after the grant
    output logic [CYCLE_W-1:0] cycle,

    // Frames of each port before their bank is chosen, and the choice
    output logic [NUM_PORTS-1:0] choosing,
    output logic                 claim_valid,
    output logic [   PORT_W-1:0] claim_port,
    output logic                 claim_bank
);

  localparam int unsigned CONVERT_LATENCY = 7;
  localparam int unsigned SHIFT_LATENCY = 5;
  localparam int unsigned ADD_LATENCY = 3;
  localparam int unsigned MEASURE_LATENCY = 8;
  localparam int unsigned DISTANCE_LATENCY = SHIFT_LATENCY + MEASURE_LATENCY;
  localparam int unsigned SCHED_LATENCY = DISTANCE_LATENCY + 2 * ADD_LATENCY;
  localparam int unsigned NEAR_W = 33;
  localparam int unsigned CROSS_W = NEAR_W + 1;
  localparam int unsigned PAST_W = REM_W + 3;
  localparam int unsigned START_W = REM_W + 1;
  localparam int unsigned PLAIN_W = WINDOW_W + ELAPSED_FRAC_W + 1;

  // Lead of the first bit before the SFD stamp: 7 byte times, in ns with
  // FRAC_W fractional bits, split at the whole nanoseconds
  localparam int unsigned LEAD_SHIFT = 3;
  localparam int unsigned LEAD_STAGES = 2;
  localparam int unsigned LEAD_W = BYTE_TIME_W + LEAD_SHIFT;
  localparam int unsigned LEAD_NS_W = LEAD_W - FRAC_W;
  localparam int unsigned NS_HIGH_W = NS_W - LEAD_NS_W;
  localparam int unsigned SEC_PIECE_W = 16;
  localparam int unsigned SEC_PIECES = SEC_W / SEC_PIECE_W;
  localparam logic [NS_W-1:0] WRAP_BASE = NS_W'(NS_PER_SEC - (1 << LEAD_NS_W));
  localparam logic [NS_HIGH_W-1:0] WRAP_HIGH = WRAP_BASE[NS_W-1:LEAD_NS_W];

  // Saturate a signed value into a limit
  function automatic logic signed [LIMIT_W-1:0] saturate(input logic signed [63:0] value);
    if (value > 64'(LIMIT_MAX)) return LIMIT_MAX;
    if (value < 64'(LIMIT_MIN)) return LIMIT_MIN;
    return LIMIT_W'(value);
  endfunction

  // Request fields carried beside the data path
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [CTX_IDX_W-1:0] index;
    logic [CLASS_W-1:0]   tclass;
    logic [GUARD_W-1:0]   guard;
    logic                 bank;
    logic                 pending;
    logic                 no_schedule;
  } ets_first_req_t;

  // Switch facts carried beside the distance converter
  typedef struct packed {
    logic               pending;
    logic [GUARD_W-1:0] guard;
    ets_window_kind_e   kind;
    logic [REM_W:0]     close;
  } ets_first_switch_t;

  // Lead of each port as 8 x b - b, three cycles behind its byte time
  logic [BYTE_TIME_W-1:0] byte_time_q[NUM_PORTS];
  logic [     LEAD_W-1:0] lead_q     [NUM_PORTS];
  logic [     LEAD_W-1:0] lead;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      byte_time_q[p] <= byte_time[p];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lead
    ets_checker_add #(
        .WIDTH (LEAD_W),
        .STAGES(LEAD_STAGES)
    ) u_lead (
        .clk     (clk),
        .a       (LEAD_W'(byte_time_q[p]) << LEAD_SHIFT),
        .b       (~LEAD_W'(byte_time_q[p])),
        .carry_in(1'b1),
        .sum     (lead_q[p])
    );
  end

  // Choose the lead of the port taken in the cycle of the take
  always_ff @(posedge clk) begin
    lead <= lead_q[take_port];
  end

  // Stage 1: capture the grant and its guard band, and subtract the lead
  // from the stamp in short pieces. The nanoseconds above the lead's width
  // only borrow, and a whole second is borrowed only when they are zero.
  // The seconds are decremented in 16-bit pieces, because synthesis builds
  // a decrement as a ripple chain.
  ets_first_req_t                   req_1;
  logic           [    EPOCH_W-1:0] epoch_1;
  logic           [       FRAC_W:0] frac_diff_1;
  logic           [    LEAD_NS_W:0] ns_low_1;
  logic           [    LEAD_NS_W:0] ns_low_less_1;
  logic           [  NS_HIGH_W-1:0] ns_high_1;
  logic           [  NS_HIGH_W-1:0] ns_high_less_1;
  logic                             ns_high_zero_1;
  logic           [SEC_PIECE_W-1:0] sec_1          [SEC_PIECES];
  logic           [SEC_PIECE_W-1:0] sec_less_1     [SEC_PIECES];
  logic           [ SEC_PIECES-1:0] sec_zero_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_1 <= '0;
    end else begin
      req_1.valid <= start_grant;
      req_1.port <= start_port;
      req_1.index <= start_index;
      req_1.tclass <= start_class;
      req_1.guard <= guard_band[start_port][start_class*GUARD_W+:GUARD_W];
      req_1.bank <= 1'b0;
      req_1.pending <= 1'b0;
      req_1.no_schedule <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    epoch_1        <= start_key.epoch;
    frac_diff_1    <= {1'b0, start_key.ts.frac} - {1'b0, lead[FRAC_W-1:0]};
    ns_low_1       <= {1'b0, start_key.ts.ns[LEAD_NS_W-1:0]} - {1'b0, lead[LEAD_W-1:FRAC_W]};
    ns_low_less_1  <= {1'b0, start_key.ts.ns[LEAD_NS_W-1:0]} + {1'b1, ~lead[LEAD_W-1:FRAC_W]};
    ns_high_1      <= start_key.ts.ns[NS_W-1:LEAD_NS_W];
    ns_high_less_1 <= start_key.ts.ns[NS_W-1:LEAD_NS_W] - 1'b1;
    ns_high_zero_1 <= start_key.ts.ns[NS_W-1:LEAD_NS_W] == '0;
    for (int k = 0; k < SEC_PIECES; k++) begin
      sec_1[k]      <= start_key.ts.sec[k*SEC_PIECE_W+:SEC_PIECE_W];
      sec_less_1[k] <= start_key.ts.sec[k*SEC_PIECE_W+:SEC_PIECE_W] - 1'b1;
      sec_zero_1[k] <= start_key.ts.sec[k*SEC_PIECE_W+:SEC_PIECE_W] == '0;
    end
  end

  // Stage 2: finish the first-bit time. A first bit before time zero has
  // no schedule. Sample the port's schedule view and the new window at the
  // switch, which the gate engine shows only until the port switches.
  logic      [LEAD_NS_W:0] ns_low;
  logic      [LEAD_NS_W:0] wrap_low;
  logic      [  SEC_W-1:0] sec_same;
  logic      [  SEC_W-1:0] sec_less;
  ets_time_t               first_time;
  logic                    before_zero;

  assign ns_low   = frac_diff_1[FRAC_W] ? ns_low_less_1 : ns_low_1;
  assign wrap_low = {1'b0, WRAP_BASE[LEAD_NS_W-1:0]} + {1'b0, ns_low[LEAD_NS_W-1:0]};

  // A piece of the seconds borrows when every piece below it is zero
  always_comb begin
    logic borrow;
    borrow = 1'b1;
    for (int k = 0; k < SEC_PIECES; k++) begin
      sec_same[k*SEC_PIECE_W+:SEC_PIECE_W] = sec_1[k];
      sec_less[k*SEC_PIECE_W+:SEC_PIECE_W] = borrow ? sec_less_1[k] : sec_1[k];
      borrow = borrow && sec_zero_1[k];
    end
  end

  always_comb begin
    first_time.frac = frac_diff_1[FRAC_W-1:0];
    first_time.ns   = {ns_high_1, ns_low[LEAD_NS_W-1:0]};
    first_time.sec  = sec_same;
    before_zero     = 1'b0;
    if (ns_low[LEAD_NS_W] && !ns_high_zero_1) begin
      first_time.ns = {ns_high_less_1, ns_low[LEAD_NS_W-1:0]};
    end else if (ns_low[LEAD_NS_W]) begin
      first_time.ns  = {WRAP_HIGH + NS_HIGH_W'(wrap_low[LEAD_NS_W]), wrap_low[LEAD_NS_W-1:0]};
      first_time.sec = sec_less;
      before_zero    = &sec_zero_1;
    end
  end

  ets_first_req_t             req_2;
  ets_key_t                   key_2;
  ets_window_kind_e           switch_kind_2;
  logic             [REM_W:0] switch_close_2;
  // Hold fields of the sampled view are not needed here
  // verilator lint_off UNUSEDSIGNAL
  ets_sched_view_t            view_2;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_2 <= '0;
    end else begin
      req_2 <= req_1;
      req_2.no_schedule <= before_zero;
    end
  end

  always_ff @(posedge clk) begin
    key_2          <= '{epoch: epoch_1, ts: first_time};
    view_2         <= view[req_1.port];
    switch_kind_2  <= switch_kind[req_1.port][req_1.tclass];
    switch_close_2 <= switch_close[req_1.port][req_1.tclass];
  end

  // Stage 3: choose the bank and base. A stamp of an older epoch than the
  // switch time is moved by the last step before its distance is taken.
  logic                            before_switch;
  logic                            select_next;
  ets_first_req_t                  req_3;
  ets_time_t                       time_3;
  logic              [EPOCH_W-1:0] epoch_3;
  ets_time_t                       base_3;
  ets_time_t                       switch_3;
  logic                            shift_3;
  ets_first_switch_t               switch_facts_3;

  assign before_switch = key_less(key_2, view_2.t_switch);
  assign select_next   = view_2.next_valid && (view_2.switched || !before_switch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_3 <= '0;
    end else begin
      req_3 <= req_2;
      req_3.bank <= select_next ? !view_2.oper_bank : view_2.oper_bank;
      req_3.no_schedule <= req_2.no_schedule || (!select_next && !view_2.oper_valid);
      req_3.pending <= view_2.next_valid && !view_2.switched && before_switch;
    end
  end

  always_ff @(posedge clk) begin
    time_3                 <= key_2.ts;
    epoch_3                <= key_2.epoch;
    base_3                 <= select_next ? view_2.next_base : view_2.oper_base;
    switch_3               <= view_2.t_switch.ts;
    shift_3                <= key_2.epoch != view_2.t_switch.epoch;
    switch_facts_3.pending <= view_2.next_valid && !view_2.switched && before_switch;
    switch_facts_3.guard   <= req_2.guard;
    switch_facts_3.kind    <= switch_kind_2;
    switch_facts_3.close   <= switch_close_2;
    cycle                  <= select_next ? view_2.next_cycle : view_2.oper_cycle;
  end

  // Keep the first bit in the context, for a commit that shows later
  assign first_bit_write   = req_3.valid;
  assign first_bit_port    = req_3.port;
  assign first_bit_index   = req_3.index;
  assign first_bit.key     = '{epoch: epoch_3, ts: time_3};
  assign first_bit.guard   = req_3.guard;
  assign first_bit.tclass  = req_3.tclass;
  assign first_bit.pending = req_3.pending;

  // Report the bank choice to the in-flight counts
  assign claim_valid       = req_3.valid;
  assign claim_port        = req_3.port;
  assign claim_bank        = req_3.bank;

  always_comb begin
    choosing = '0;
    if (start_grant) choosing[start_port] = 1'b1;
    if (req_1.valid) choosing[req_1.port] = 1'b1;
    if (req_2.valid) choosing[req_2.port] = 1'b1;
    if (req_3.valid) choosing[req_3.port] = 1'b1;
  end

  // Elapsed time since the base
  logic                 elapsed_negative;
  logic                 elapsed_overflow;
  logic [ELAPSED_W-1:0] elapsed;

  ets_elapsed u_elapsed (
      .clk       (clk),
      .minuend   (time_3),
      .subtrahend(base_3),
      .negative  (elapsed_negative),
      .overflow  (elapsed_overflow),
      .magnitude (elapsed)
  );

  // Distance from the stamp to the switch
  ets_time_t                      shifted;
  ets_time_t                      switch_pipe     [   SHIFT_LATENCY];
  ets_first_switch_t              switch_fact_pipe[DISTANCE_LATENCY];
  logic                           delta_negative;
  logic                           delta_near;
  logic              [NEAR_W-1:0] delta;

  ets_checker_shift u_shift (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .step_offset(step_offset),
      .apply      (shift_3),
      .stamp      (time_3),
      .shifted    (shifted)
  );

  always_ff @(posedge clk) begin
    switch_pipe[0] <= switch_3;
    for (int i = 1; i < SHIFT_LATENCY; i++) switch_pipe[i] <= switch_pipe[i-1];
    switch_fact_pipe[0] <= switch_facts_3;
    for (int i = 1; i < DISTANCE_LATENCY; i++) switch_fact_pipe[i] <= switch_fact_pipe[i-1];
  end

  ets_checker_distance #(
      .NEAR_W(NEAR_W)
  ) u_to_switch (
      .clk       (clk),
      .minuend   (switch_pipe[SHIFT_LATENCY-1]),
      .subtrahend(shifted),
      .negative  (delta_negative),
      .near      (delta_near),
      .distance  (delta)
  );

  // Limits at the switch: crossing = delta - guard, past = crossing + new close.
  // A distance of 2^33 or more, or a negative one, crosses nothing.
  ets_first_switch_t               facts_d;
  logic                            near_d;
  logic              [CROSS_W-1:0] cross_sum;
  logic              [ PAST_W-1:0] past_sum;
  logic                            near_pipe [2*ADD_LATENCY];
  ets_first_switch_t               facts_pipe[2*ADD_LATENCY];

  assign facts_d = switch_fact_pipe[DISTANCE_LATENCY-1];
  assign near_d  = facts_d.pending && !delta_negative && delta_near;

  ets_checker_add #(
      .WIDTH(CROSS_W)
  ) u_cross (
      .clk     (clk),
      .a       (CROSS_W'(delta)),
      .b       (~CROSS_W'({facts_d.guard, {ELAPSED_FRAC_W{1'b0}}})),
      .carry_in(1'b1),
      .sum     (cross_sum)
  );

  ets_checker_add #(
      .WIDTH(PAST_W)
  ) u_past (
      .clk     (clk),
      .a       (PAST_W'($signed(cross_sum))),
      .b       (PAST_W'(facts_pipe[ADD_LATENCY-1].close)),
      .carry_in(1'b0),
      .sum     (past_sum)
  );

  logic signed [CROSS_W-1:0] cross_pipe [ADD_LATENCY];
  logic signed [CROSS_W-1:0] cross_late;

  always_ff @(posedge clk) begin
    near_pipe[0]  <= near_d;
    facts_pipe[0] <= facts_d;
    for (int i = 1; i < 2 * ADD_LATENCY; i++) begin
      near_pipe[i]  <= near_pipe[i-1];
      facts_pipe[i] <= facts_pipe[i-1];
    end
    cross_pipe[0] <= cross_sum;
    for (int i = 1; i < ADD_LATENCY; i++) cross_pipe[i] <= cross_pipe[i-1];
  end

  assign cross_late = cross_pipe[ADD_LATENCY-1];

  // Carry the request beside the converters
  ets_first_req_t convert_pipe[CONVERT_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CONVERT_LATENCY; i++) begin
        convert_pipe[i] <= '0;
      end
    end else begin
      convert_pipe[0] <= req_3;
      for (int i = 1; i < CONVERT_LATENCY; i++) begin
        convert_pipe[i] <= convert_pipe[i-1];
      end
    end
  end

  // Stage 10: schedule facts, phase query
  ets_first_req_t req_q;
  ets_first_req_t req_q_marked;
  logic           unscheduled;

  assign req_q = convert_pipe[CONVERT_LATENCY-1];
  assign unscheduled = req_q.no_schedule || elapsed_negative || elapsed_overflow;

  always_comb begin
    req_q_marked = req_q;
    req_q_marked.no_schedule = unscheduled;
  end

  assign query_valid   = req_q.valid && !unscheduled;
  assign query_port    = req_q.port;
  assign query_bank    = req_q.bank;
  assign query_elapsed = elapsed;

  // Wait for the phase result
  ets_first_req_t phase_pipe[PHASE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PHASE_LATENCY; i++) begin
        phase_pipe[i] <= '0;
      end
    end else begin
      phase_pipe[0] <= req_q_marked;
      for (int i = 1; i < PHASE_LATENCY; i++) begin
        phase_pipe[i] <= phase_pipe[i-1];
      end
    end
  end

  // Switch limits join the request they belong to, in the phase or the
  // gate wait
  localparam int unsigned SCHED_AFTER = SCHED_LATENCY - CONVERT_LATENCY;
  // Only the schedule facts of these are needed here
  // verilator lint_off UNUSEDSIGNAL
  ets_first_req_t req_s;
  ets_first_switch_t facts_s;
  // verilator lint_on UNUSEDSIGNAL
  ets_first_req_t gate_pipe[GATE_LATENCY];
  ets_first_req_t req_r;

  if (SCHED_AFTER <= PHASE_LATENCY) begin : g_sched_phase
    assign req_s = phase_pipe[SCHED_AFTER-1];
  end else if (SCHED_AFTER == PHASE_LATENCY + 1) begin : g_sched_lookup
    assign req_s = req_r;
  end else begin : g_sched_gate
    assign req_s = gate_pipe[SCHED_AFTER-PHASE_LATENCY-2];
  end

  assign facts_s     = facts_pipe[2*ADD_LATENCY-1];
  assign sched_write = req_s.valid;
  assign sched_port  = req_s.port;
  assign sched_index = req_s.index;

  always_comb begin
    sched.unscheduled = req_s.no_schedule;
    if (req_s.no_schedule || !near_pipe[2*ADD_LATENCY-1]) begin
      sched.crossing = LIMIT_MAX;
    end else begin
      sched.crossing = saturate(64'(cross_late));
    end
    case (facts_s.kind)
      WIN_OPEN: sched.past = saturate(64'($signed(past_sum)));
      WIN_CLOSED: sched.past = LIMIT_MIN;
      default: sched.past = LIMIT_MAX;
    endcase
  end

  // Phase result: store it, and look up the gate from flops
  ets_first_req_t req_p;

  assign req_p           = phase_pipe[PHASE_LATENCY-1];
  assign phase_write     = req_p.valid;
  assign phase_port      = req_p.port;
  assign phase_index     = req_p.index;
  assign phase.quotient  = req_p.no_schedule ? '0 : result_quotient;
  assign phase.remainder = req_p.no_schedule ? '0 : result_remainder;
  assign phase.bank      = req_p.bank;

  logic [REM_W-1:0] remainder_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_r       <= '0;
      first_issue <= 1'b0;
    end else begin
      req_r       <= req_p;
      first_issue <= req_p.valid && !req_p.no_schedule;
    end
  end

  always_ff @(posedge clk) begin
    remainder_r <= result_remainder;
  end

  // Hold the lookup's outputs inverted in flops of their own, so each
  // output is driven by a flop's inverting output alone. They are kept,
  // because synthesis would otherwise join them with the equal flops that
  // this unit reads.
  (* keep *) logic valid_n;
  (* keep *) logic [PORT_W-1:0] port_n;
  (* keep *) logic bank_n;
  (* keep *) logic [CLASS_W-1:0] class_n;
  (* keep *) logic [REM_W-1:0] remainder_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_n <= 1'b1;
    end else begin
      valid_n <= !(req_p.valid && !req_p.no_schedule);
    end
  end

  always_ff @(posedge clk) begin
    port_n      <= ~req_p.port;
    bank_n      <= !req_p.bank;
    class_n     <= ~req_p.tclass;
    remainder_n <= ~result_remainder;
  end

  assign first_valid     = !valid_n;
  assign first_port      = ~port_n;
  assign first_bank      = !bank_n;
  assign first_class     = ~class_n;
  assign first_remainder = ~remainder_n;

  // First bit plus guard band, beside the gate lookup
  logic [START_W-1:0] start_guard;
  logic [START_W-1:0] start_guard_pipe[GATE_LATENCY-ADD_LATENCY];

  ets_checker_add #(
      .WIDTH(START_W)
  ) u_start_guard (
      .clk     (clk),
      .a       (START_W'(remainder_r)),
      .b       (START_W'({req_r.guard, {ELAPSED_FRAC_W{1'b0}}})),
      .carry_in(1'b0),
      .sum     (start_guard)
  );

  always_ff @(posedge clk) begin
    start_guard_pipe[0] <= start_guard;
    for (int i = 1; i < GATE_LATENCY - ADD_LATENCY; i++) begin
      start_guard_pipe[i] <= start_guard_pipe[i-1];
    end
  end

  // Wait for the gate result

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GATE_LATENCY; i++) begin
        gate_pipe[i] <= '0;
      end
    end else begin
      gate_pipe[0] <= req_r;
      for (int i = 1; i < GATE_LATENCY; i++) begin
        gate_pipe[i] <= gate_pipe[i-1];
      end
    end
  end

  // Gate result: window, then the plain limit close - first bit - guard
  ets_first_req_t                req_g;
  ets_ctx_window_t               window_g;
  logic            [PLAIN_W-1:0] plain_sum;
  ets_first_req_t                window_req_pipe[ADD_LATENCY];
  ets_ctx_window_t               window_pipe    [ADD_LATENCY];

  assign req_g = gate_pipe[GATE_LATENCY-1];

  always_comb begin
    window_g = '0;
    window_g.guard = req_g.guard;
    window_g.kind = WIN_NONE;
    if (!req_g.no_schedule) begin
      window_g.entry = gate_entry;
      window_g.gate  = gate_bit;
      window_g.kind  = gate_kind;
      window_g.open  = gate_open;
      window_g.close = gate_close;
    end
  end

  ets_checker_add #(
      .WIDTH(PLAIN_W)
  ) u_plain (
      .clk     (clk),
      .a       (PLAIN_W'({gate_close, {ELAPSED_FRAC_W{1'b0}}})),
      .b       (~PLAIN_W'(start_guard_pipe[GATE_LATENCY-ADD_LATENCY-1])),
      .carry_in(1'b1),
      .sum     (plain_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ADD_LATENCY; i++) window_req_pipe[i] <= '0;
    end else begin
      window_req_pipe[0] <= req_g;
      for (int i = 1; i < ADD_LATENCY; i++) window_req_pipe[i] <= window_req_pipe[i-1];
    end
    window_pipe[0] <= window_g;
    for (int i = 1; i < ADD_LATENCY; i++) window_pipe[i] <= window_pipe[i-1];
  end

  // The window completes the context
  // verilator lint_off UNUSEDSIGNAL
  ets_first_req_t req_w;
  // verilator lint_on UNUSEDSIGNAL

  assign req_w        = window_req_pipe[ADD_LATENCY-1];
  assign window_write = req_w.valid;
  assign window_port  = req_w.port;
  assign window_index = req_w.index;

  always_comb begin
    window = window_pipe[ADD_LATENCY-1];
    if (window.kind == WIN_OPEN) begin
      window.plain = saturate(64'($signed(plain_sum)));
    end else begin
      window.plain = LIMIT_MAX;
    end
  end

endmodule
