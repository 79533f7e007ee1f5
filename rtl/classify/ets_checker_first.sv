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

    // Start token from the grant stage
    input logic                     start_grant,
    input logic     [   PORT_W-1:0] start_port,
    input logic     [CTX_IDX_W-1:0] start_index,
    input logic     [  CLASS_W-1:0] start_class,
    input ets_key_t                 start_key,

    // Schedule state of every port, and the new windows at each switch
    input ets_sched_view_t            view        [NUM_PORTS],
    input ets_window_kind_e           switch_kind [NUM_PORTS][NUM_CLASSES],
    input logic             [REM_W:0] switch_close[NUM_PORTS][NUM_CLASSES],

    // Phase query
    output logic                 query_valid,
    output logic [   PORT_W-1:0] query_port,
    output logic                 query_bank,
    output logic [ELAPSED_W-1:0] query_elapsed,
    input  logic [   QUOT_W-1:0] result_quotient,
    input  logic [    REM_W-1:0] result_remainder,

    // First-bit gate lookup
    output logic                             first_valid,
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
    output logic                            switch_write,
    output logic            [   PORT_W-1:0] switch_port,
    output logic            [CTX_IDX_W-1:0] switch_index,
    output ets_ctx_switch_t                 switch_window
);

  localparam int unsigned CONVERT_LATENCY = 7;
  localparam logic [DELTA_W-1:0] DELTA_MAX = '1;

  // Request fields carried beside the data path
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [CTX_IDX_W-1:0] index;
    logic [CLASS_W-1:0]   tclass;
    logic                 bank;
    logic                 pending;
    logic                 no_schedule;
  } ets_first_req_t;

  // Stage 1: capture the grant
  ets_first_req_t req_1;
  ets_key_t       key_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_1 <= '0;
    end else begin
      req_1.valid <= start_grant;
      req_1.port <= start_port;
      req_1.index <= start_index;
      req_1.tclass <= start_class;
      req_1.bank <= 1'b0;
      req_1.pending <= 1'b0;
      req_1.no_schedule <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    key_1 <= start_key;
  end

  // Stage 2: sample the port's schedule view
  ets_first_req_t  req_2;
  ets_key_t        key_2;
  // Cycle times and hold fields of the sampled view are not needed here
  // verilator lint_off UNUSEDSIGNAL
  ets_sched_view_t view_2;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_2 <= '0;
    end else begin
      req_2 <= req_1;
    end
  end

  always_ff @(posedge clk) begin
    key_2 <= key_1;
    view_2 <= view[req_1.port];
    switch_window.kind <= switch_kind[req_1.port][req_1.tclass];
    switch_window.close <= switch_close[req_1.port][req_1.tclass];
  end

  // Keep the new window at the switch, which the gate engine shows only
  // until the port switches
  assign switch_write = req_2.valid;
  assign switch_port  = req_2.port;
  assign switch_index = req_2.index;

  // Stage 3: choose the bank and base
  logic           before_switch;
  logic           select_next;
  ets_first_req_t req_3;
  ets_time_t      time_3;
  ets_time_t      base_3;
  ets_time_t      switch_3;

  assign before_switch = key_less(key_2, view_2.t_switch);
  assign select_next   = view_2.next_valid && (view_2.switched || !before_switch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_3 <= '0;
    end else begin
      req_3 <= req_2;
      req_3.bank <= select_next ? !view_2.oper_bank : view_2.oper_bank;
      req_3.no_schedule <= !select_next && !view_2.oper_valid;
      req_3.pending <= view_2.next_valid && !view_2.switched && before_switch;
    end
  end

  always_ff @(posedge clk) begin
    time_3   <= key_2.ts;
    base_3   <= select_next ? view_2.next_base : view_2.oper_base;
    switch_3 <= view_2.t_switch.ts;
  end

  // Elapsed time and time to the switch
  logic                 elapsed_negative;
  logic                 elapsed_overflow;
  logic [ELAPSED_W-1:0] elapsed;
  logic                 delta_negative;
  logic                 delta_overflow;
  logic [ELAPSED_W-1:0] delta;

  ets_elapsed u_elapsed (
      .clk       (clk),
      .minuend   (time_3),
      .subtrahend(base_3),
      .negative  (elapsed_negative),
      .overflow  (elapsed_overflow),
      .magnitude (elapsed)
  );

  ets_elapsed u_to_switch (
      .clk       (clk),
      .minuend   (switch_3),
      .subtrahend(time_3),
      .negative  (delta_negative),
      .overflow  (delta_overflow),
      .magnitude (delta)
  );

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
  logic           unscheduled;
  logic           pending;

  assign req_q = convert_pipe[CONVERT_LATENCY-1];
  assign unscheduled = req_q.no_schedule || elapsed_negative || elapsed_overflow;

  // A frame past a far switch behaves as an ordinary frame
  assign pending = req_q.pending && !unscheduled && !delta_negative;

  always_comb begin
    sched.unscheduled = unscheduled;
    sched.bank = req_q.bank;
    sched.pending = pending;
    sched.delta = (delta_overflow || |delta[ELAPSED_W-1:DELTA_W]) ? DELTA_MAX : delta[DELTA_W-1:0];
  end

  assign sched_write = req_q.valid;
  assign sched_port  = req_q.port;
  assign sched_index = req_q.index;

  // Phase query
  ets_first_req_t req_q_marked;

  always_comb begin
    req_q_marked = req_q;
    req_q_marked.no_schedule = unscheduled;
    req_q_marked.pending = pending;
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

  // Phase result: store it and look up the gate
  ets_first_req_t req_p;

  assign req_p           = phase_pipe[PHASE_LATENCY-1];

  assign phase_write     = req_p.valid;
  assign phase_port      = req_p.port;
  assign phase_index     = req_p.index;
  assign phase.quotient  = req_p.no_schedule ? '0 : result_quotient;
  assign phase.remainder = req_p.no_schedule ? '0 : result_remainder;

  assign first_valid     = req_p.valid && !req_p.no_schedule;
  assign first_port      = req_p.port;
  assign first_bank      = req_p.bank;
  assign first_class     = req_p.tclass;
  assign first_remainder = result_remainder;

  // Wait for the gate result
  ets_first_req_t gate_pipe[GATE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GATE_LATENCY; i++) begin
        gate_pipe[i] <= '0;
      end
    end else begin
      gate_pipe[0] <= req_p;
      for (int i = 1; i < GATE_LATENCY; i++) begin
        gate_pipe[i] <= gate_pipe[i-1];
      end
    end
  end

  // Gate result completes the context
  // verilator lint_off UNUSEDSIGNAL
  ets_first_req_t req_g;
  // verilator lint_on UNUSEDSIGNAL

  assign req_g        = gate_pipe[GATE_LATENCY-1];

  assign window_write = req_g.valid;
  assign window_port  = req_g.port;
  assign window_index = req_g.index;

  always_comb begin
    if (req_g.no_schedule) begin
      window.entry = '0;
      window.gate  = 1'b0;
      window.kind  = WIN_NONE;
      window.open  = '0;
      window.close = '0;
    end else begin
      window.entry = gate_entry;
      window.gate  = gate_bit;
      window.kind  = gate_kind;
      window.open  = gate_open;
      window.close = gate_close;
    end
  end

endmodule
