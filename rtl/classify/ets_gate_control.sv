// Schedule controller

module ets_gate_control
  import ets_pkg::*;
#(
    parameter int unsigned PAIR_W = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ets_key_t                          now,
    input  logic                              step,
    input  ets_sched_admin_t                  sched              [NUM_PORTS],
    input  logic              [NUM_PORTS-1:0] sched_commit,
    output ets_sched_status_t                 sched_status       [NUM_PORTS],
    output logic              [NUM_PORTS-1:0] sched_event,
    input  ets_key_t                          watermark          [NUM_PORTS],
    input  ets_port_state_e                   port_state         [NUM_PORTS],
    input  logic              [NUM_BANKS-1:0] inflight           [NUM_PORTS],
    output ets_sched_view_t                   view               [NUM_PORTS],
    output logic              [NUM_PORTS-1:0] admin_bank,
    output ets_window_kind_e                  switch_kind        [NUM_PORTS][NUM_CLASSES],
    output logic              [      REM_W:0] switch_close       [NUM_PORTS][NUM_CLASSES],
    output logic                              prep_start,
    output logic                              prep_abort,
    output logic              [   PAIR_W-1:0] prep_pair,
    output logic              [GCL_LEN_W-1:0] prep_length,
    output logic              [  CYCLE_W-1:0] prep_cycle,
    input  logic                              prep_done,
    output logic                              ctl_valid,
    input  logic                              ctl_ready,
    output logic              [   PORT_W-1:0] ctl_port,
    output logic                              ctl_bank,
    output logic              [ELAPSED_W-1:0] ctl_elapsed,
    input  logic                              ctl_result_valid,
    input  logic              [    REM_W-1:0] ctl_remainder,
    output logic                              load_valid,
    input  logic                              load_ready,
    output logic              [   PORT_W-1:0] load_port,
    output logic                              load_bank,
    output logic              [  CYCLE_W-1:0] load_cycle,
    input  logic                              load_done,
    output logic                              search_valid,
    input  logic                              search_ready,
    output logic              [   PAIR_W-1:0] search_pair,
    output logic              [  CLASS_W-1:0] search_class,
    output logic              [  CYCLE_W-1:0] search_point,
    input  logic                              search_result_valid,
    input  logic              [  CLASS_W-1:0] search_result_class,
    input  ets_window_kind_e                  search_result_kind,
    input  logic              [ WINDOW_W-1:0] search_result_close
);

  localparam int unsigned DIVIDEND_W = 64;
  localparam int unsigned DIVISOR_W = RATIO_W;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned CONVERT_WAIT = 9;
  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam logic [NSF_W:0] SECOND_NSF = (NSF_W + 1)'(NS_PER_SEC) << FRAC_W;
  localparam logic [DIVIDEND_W-1:0] CYCLE_LIMIT = DIVIDEND_W'(CYCLE_MAX);

  typedef enum logic [4:0] {
    IDLE,
    CHECK,
    SCALE,
    DIVIDE,
    VERDICT,
    PREPARE,
    LOAD,
    LOAD_WAIT,
    OLD_PHASE,
    OLD_QUERY,
    OLD_RESULT,
    DISTANCE,
    ADVANCE,
    NORMALIZE,
    CARRY,
    NEW_PHASE,
    NEW_QUERY,
    NEW_RESULT,
    WINDOWS,
    NEW_SETUP,
    SETTLE,
    COMMIT,
    REJECT
  } state_e;

  state_e                            state;
  ets_status_e                       code;

  // Port state
  logic             [ NUM_PORTS-1:0] request;
  logic             [ NUM_PORTS-1:0] past_at_pulse;
  logic             [ NUM_PORTS-1:0] oper_valid;
  logic             [ NUM_PORTS-1:0] oper_bank;
  ets_time_t                         oper_base         [  NUM_PORTS];
  logic             [   CYCLE_W-1:0] oper_cycle        [  NUM_PORTS];
  logic             [ NUM_PORTS-1:0] next_valid;
  ets_key_t                          hold_from         [  NUM_PORTS];
  logic             [ NUM_PORTS-1:0] short_lead;
  logic             [ NUM_PORTS-1:0] running_port;
  logic             [ NUM_PORTS-1:0] release_wait;

  // Sequencer steps that change the port state
  logic                              pick;
  logic                              recheck;
  logic                              flip;
  logic                              settle;
  logic                              commit;
  logic                              reject;

  // Commit under processing
  logic             [    PORT_W-1:0] port;
  ets_sched_admin_t                  admin;
  logic                              bank;
  logic             [   COUNT_W-1:0] count;
  logic             [DIVIDEND_W-1:0] dividend;
  logic             [DIVIDEND_W-1:0] quotient;
  logic             [   DIVISOR_W:0] remainder;
  logic             [   CYCLE_W-1:0] cycle;
  ets_time_t                         boundary;
  logic             [       NSF_W:0] boundary_nsf;
  logic             [     SEC_W-1:0] next_second;
  logic             [     SEC_W-1:0] second_after_next;
  logic             [       NSF_W:0] old_phase;
  logic             [   CYCLE_W-1:0] old_cycle;
  logic             [       NSF_W:0] distance;
  logic                              change_past;
  logic             [     REM_W-1:0] new_phase;
  logic             [     CLASS_W:0] issued;
  logic             [     CLASS_W:0] returned;
  ets_window_kind_e                  kind_result       [NUM_CLASSES];
  logic             [       REM_W:0] close_result      [NUM_CLASSES];

  // Pick the lowest waiting port whose old bank is free and whose lead holds
  logic             [ NUM_PORTS-1:0] eligible;
  logic                              found;
  logic             [    PORT_W-1:0] chosen;

  assign eligible = request & ~release_wait & ~short_lead;

  always_comb begin
    found  = 1'b0;
    chosen = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        found  = 1'b1;
        chosen = PORT_W'(p);
      end
    end
  end

  // Keep the admin values of each commit taken. The register block copies
  // its shadow on every COMMIT write, a refused one included, so the values
  // are read only in the cycle that the schedule state takes the commit.
  ets_sched_admin_t                 taken_admin[NUM_PORTS];
  logic             [NUM_PORTS-1:0] taken;

  // The copy is data with no reset, because a port is picked only after a
  // take has written its copy
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (taken[p]) begin
        taken_admin[p] <= sched[p];
      end
    end
  end

  // Track master steps. The lead check sees the master time five cycles
  // late, so a commit is settled only after five cycles without a step.
  localparam int unsigned LEAD_LAG = 5;

  ets_key_t                prev_now;
  logic     [LEAD_LAG-2:0] step_history;
  logic                    step_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_now     <= '0;
      step_history <= '0;
    end else begin
      prev_now     <= now;
      step_history <= {step_history[LEAD_LAG-3:0], step};
    end
  end

  assign step_recent = step || (step_history != '0);

  // Shared time difference, also used to scale the numerator by 10^9
  ets_time_t                 minuend;
  ets_time_t                 subtrahend;
  logic                      difference_negative;
  logic                      difference_overflow;
  logic      [ELAPSED_W-1:0] difference;

  ets_elapsed u_difference (
      .clk       (clk),
      .minuend   (minuend),
      .subtrahend(subtrahend),
      .negative  (difference_negative),
      .overflow  (difference_overflow),
      .magnitude (difference)
  );

  // Restoring division step
  logic [DIVISOR_W:0] shifted;
  logic [DIVISOR_W:0] reduced;
  logic               fits;

  always_comb begin
    shifted = {remainder[DIVISOR_W-1:0], dividend[DIVIDEND_W-1]};
    reduced = shifted - {1'b0, admin.denominator};
    fits = !reduced[DIVISOR_W];
  end

  // Commit verdict
  ets_status_e verdict;

  always_comb begin
    if (remainder != '0) begin
      verdict = ST_NOT_WHOLE_NS;
    end else if (quotient == '0 || quotient > CYCLE_LIMIT) begin
      verdict = ST_CYCLE_RANGE;
    end else if (admin.length == '0 || admin.length > GCL_LEN_W'(GCL_DEPTH)) begin
      verdict = ST_LENGTH_RANGE;
    end else if (change_past) begin
      verdict = ST_CHANGE_PAST;
    end else if (short_lead[port]) begin
      verdict = ST_CHANGE_NEAR;
    end else begin
      verdict = ST_OK;
    end
  end

  // Phase of the change time in the old cycle, in 2^-16 ns
  logic [ELAPSED_FRAC_W-1:0] low_frac;
  logic [           NSF_W:0] phase_nsf;

  always_comb begin
    low_frac  = admin.change.frac[ELAPSED_FRAC_W-1:0] - oper_base[port].frac[ELAPSED_FRAC_W-1:0];
    phase_nsf = (NSF_W + 1)'({ctl_remainder, low_frac});
  end

  // The change time of a commit that keeps its lead is ahead of the master,
  // so it has been carried into the master's epoch at every step
  ets_key_t switch_candidate;

  assign switch_candidate = '{epoch: hold_from[port].epoch, ts: boundary};

  // A commit whose lead ran out is ended in the first state with nothing
  // outstanding at the preparation, the phase unit or the search
  logic quiet;
  logic lapse;

  always_comb begin
    unique case (state)
      PREPARE, OLD_PHASE, DISTANCE, ADVANCE, NORMALIZE, CARRY, NEW_SETUP, NEW_PHASE, SETTLE, COMMIT:
      quiet = 1'b1;
      default: quiet = 1'b0;
    endcase
  end

  assign lapse = quiet && short_lead[port];

  // Window of the new list at the switch, in 1/256 ns after it
  logic [REM_W:0] close_after;

  assign close_after = ((REM_W + 1)'(search_result_close) << ELAPSED_FRAC_W) -
      (REM_W + 1)'(new_phase);

  // Register each window before it is stored by class, so the subtraction
  // and the class select take a cycle each. The last window is stored in the
  // cycle that the sequencer leaves WINDOWS, before SETTLE can commit it.
  logic                           window_valid;
  logic             [CLASS_W-1:0] window_class;
  ets_window_kind_e               window_kind;
  logic             [    REM_W:0] window_close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
    end else begin
      window_valid <= search_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (search_result_valid) begin
      window_class <= search_result_class;
      window_kind  <= search_result_kind;
      window_close <= (search_result_kind == WIN_OPEN) ? close_after : '0;
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      prep_start <= 1'b0;
      ctl_valid <= 1'b0;
      load_valid <= 1'b0;
      search_valid <= 1'b0;
      count <= '0;
      issued <= '0;
      returned <= '0;
      running_port <= '0;
      code <= ST_OK;
    end else begin
      prep_start <= 1'b0;
      unique case (state)
        IDLE: begin
          count <= '0;
          if (found) begin
            state <= CHECK;
            running_port <= NUM_PORTS'(1) << chosen;
          end
        end
        CHECK: begin
          if (release_wait[port]) begin
            state <= IDLE;
            running_port <= '0;
          end else if (next_valid[port]) begin
            state <= REJECT;
            code  <= ST_PENDING;
          end else if (admin.denominator == '0) begin
            state <= REJECT;
            code  <= ST_ZERO_DENOM;
          end else begin
            state <= SCALE;
          end
        end
        SCALE: begin
          count <= count + 1'b1;
          if (count == COUNT_W'(CONVERT_WAIT)) begin
            state <= DIVIDE;
            count <= '0;
          end
        end
        DIVIDE: begin
          count <= count + 1'b1;
          if (count == COUNT_W'(DIVIDEND_W - 1)) state <= VERDICT;
        end
        VERDICT: begin
          count <= '0;
          code <= verdict;
          state <= (verdict == ST_OK) ? PREPARE : REJECT;
          prep_start <= (verdict == ST_OK);
        end
        PREPARE: begin
          if (prep_done) begin
            state <= LOAD;
            load_valid <= 1'b1;
          end
        end
        LOAD: begin
          if (load_ready) begin
            load_valid <= 1'b0;
            state <= LOAD_WAIT;
          end
        end
        LOAD_WAIT: begin
          if (load_done) state <= oper_valid[port] ? OLD_PHASE : NEW_SETUP;
        end
        OLD_PHASE: begin
          count <= count + 1'b1;
          if (count == COUNT_W'(CONVERT_WAIT)) begin
            count <= '0;
            if (difference_negative || difference_overflow) begin
              state <= NEW_SETUP;
            end else begin
              state <= OLD_QUERY;
              ctl_valid <= 1'b1;
            end
          end
        end
        OLD_QUERY: begin
          if (ctl_ready) begin
            ctl_valid <= 1'b0;
            state <= OLD_RESULT;
          end
        end
        OLD_RESULT: begin
          if (ctl_result_valid) state <= (phase_nsf == '0) ? NEW_SETUP : DISTANCE;
        end
        DISTANCE: state <= ADVANCE;
        ADVANCE: state <= NORMALIZE;
        NORMALIZE: state <= CARRY;
        CARRY: state <= NEW_SETUP;
        NEW_SETUP: state <= NEW_PHASE;
        NEW_PHASE: begin
          count <= count + 1'b1;
          if (count == COUNT_W'(CONVERT_WAIT)) begin
            count <= '0;
            if (difference_negative || difference_overflow) begin
              state <= SETTLE;
            end else begin
              state <= NEW_QUERY;
              ctl_valid <= 1'b1;
            end
          end
        end
        NEW_QUERY: begin
          if (ctl_ready) begin
            ctl_valid <= 1'b0;
            state <= NEW_RESULT;
          end
        end
        NEW_RESULT: begin
          issued   <= '0;
          returned <= '0;
          if (ctl_result_valid) begin
            state <= WINDOWS;
            search_valid <= 1'b1;
          end
        end
        WINDOWS: begin
          if (search_valid && search_ready) begin
            issued <= issued + 1'b1;
            if (issued == (CLASS_W + 1)'(NUM_CLASSES - 1)) search_valid <= 1'b0;
          end
          if (search_result_valid) returned <= returned + 1'b1;
          if (returned == (CLASS_W + 1)'(NUM_CLASSES)) state <= SETTLE;
        end
        SETTLE: begin
          if (!step_recent) state <= COMMIT;
        end
        // A step in this cycle has not been through the lead check yet
        COMMIT: begin
          if (step) begin
            state <= SETTLE;
          end else begin
            state <= IDLE;
            running_port <= '0;
          end
        end
        REJECT: begin
          state <= IDLE;
          running_port <= '0;
        end
        default: state <= IDLE;
      endcase

      // End a commit whose lead ran out, before any request leaves
      if (lapse) begin
        state <= REJECT;
        code <= ST_CHANGE_NEAR;
        running_port <= running_port;
        load_valid <= 1'b0;
        ctl_valid <= 1'b0;
      end
    end
  end

  // Hold the reciprocal load request inverted in flops of its own from the
  // request on, so that each flop's inverting output drives its port alone.
  // Copies that follow port, bank and cycle in every cycle are joined with
  // them by synthesis, and the internal loads then made the ports miss.
  logic [ PORT_W-1:0] load_port_n;
  logic               load_bank_n;
  logic [CYCLE_W-1:0] load_cycle_n;

  assign load_port  = ~load_port_n;
  assign load_bank  = !load_bank_n;
  assign load_cycle = ~load_cycle_n;

  always_ff @(posedge clk) begin
    if (state == PREPARE && prep_done) begin
      load_port_n  <= ~port;
      load_bank_n  <= !bank;
      load_cycle_n <= ~cycle;
    end
  end

  // Datapath of the commit under processing
  always_ff @(posedge clk) begin
    unique case (state)
      IDLE: begin
        port  <= chosen;
        admin <= taken_admin[chosen];
      end
      CHECK: begin
        change_past <= past_at_pulse[port];
        minuend <= '{sec: SEC_W'(admin.numerator), ns: '0, frac: '0};
        subtrahend <= '0;
        bank <= admin_bank[port];
      end
      SCALE: begin
        dividend  <= DIVIDEND_W'(difference >> ELAPSED_FRAC_W);
        quotient  <= '0;
        remainder <= '0;
      end
      DIVIDE: begin
        dividend  <= dividend << 1;
        quotient  <= {quotient[DIVIDEND_W-2:0], fits};
        remainder <= fits ? reduced : shifted;
      end
      VERDICT: begin
        cycle <= CYCLE_W'(quotient);
        boundary <= admin.change;
        minuend <= admin.change;
        subtrahend <= oper_base[port];
      end
      OLD_PHASE: begin
        ctl_port <= port;
        ctl_bank <= oper_bank[port];
        ctl_elapsed <= difference;
      end
      OLD_RESULT: begin
        old_phase <= phase_nsf;
        old_cycle <= oper_cycle[port];
      end
      DISTANCE: begin
        distance <= ((NSF_W + 1)'(old_cycle) << FRAC_W) - old_phase;
      end
      ADVANCE: begin
        boundary_nsf <= {1'b0, admin.change.ns, admin.change.frac} + distance;
        next_second <= boundary.sec + 1'b1;
        second_after_next <= boundary.sec + SEC_W'(2);
      end
      NORMALIZE: begin
        if (boundary_nsf >= SECOND_NSF) begin
          boundary_nsf <= boundary_nsf - SECOND_NSF;
          boundary.sec <= next_second;
          next_second  <= second_after_next;
        end
      end
      CARRY: begin
        if (boundary_nsf >= SECOND_NSF) begin
          {boundary.ns, boundary.frac} <= NSF_W'(boundary_nsf - SECOND_NSF);
          boundary.sec <= next_second;
        end else begin
          {boundary.ns, boundary.frac} <= NSF_W'(boundary_nsf);
        end
      end
      NEW_SETUP: begin
        minuend <= boundary;
        subtrahend <= admin.base;
        new_phase <= '0;
      end
      NEW_PHASE: begin
        ctl_port <= port;
        ctl_bank <= bank;
        ctl_elapsed <= difference;
        if (count == COUNT_W'(CONVERT_WAIT) && (difference_negative || difference_overflow)) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            kind_result[c]  <= WIN_NONE;
            close_result[c] <= '0;
          end
        end
      end
      NEW_RESULT: begin
        if (ctl_result_valid) new_phase <= ctl_remainder;
      end
      WINDOWS: begin
        if (window_valid) begin
          kind_result[window_class]  <= window_kind;
          close_result[window_class] <= window_close;
        end
      end
      default: ;
    endcase
  end

  assign prep_pair = {port, bank};
  assign prep_length = admin.length;
  assign prep_cycle = cycle;
  assign search_pair = {port, bank};
  assign search_class = CLASS_W'(issued);
  assign search_point = CYCLE_W'(new_phase >> ELAPSED_FRAC_W);

  // Per-port schedule state
  assign pick = (state == IDLE) && found;
  assign recheck = (state == CHECK) && release_wait[port];
  assign flip = (state == VERDICT) && (verdict == ST_OK);
  assign settle = (state == SETTLE);
  assign commit = (state == COMMIT) && !step && !short_lead[port];
  assign reject = (state == REJECT);
  assign prep_abort = (state == PREPARE) && short_lead[port];

  ets_gate_schedule u_schedule (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .prev_now        (prev_now),
      .step            (step),
      .sched           (sched),
      .sched_commit    (sched_commit),
      .sched_status    (sched_status),
      .sched_event     (sched_event),
      .watermark       (watermark),
      .port_state      (port_state),
      .inflight        (inflight),
      .view            (view),
      .admin_bank      (admin_bank),
      .switch_kind     (switch_kind),
      .switch_close    (switch_close),
      .pick            (pick),
      .chosen          (chosen),
      .recheck         (recheck),
      .flip            (flip),
      .settle          (settle),
      .commit          (commit),
      .reject          (reject),
      .running_port    (running_port),
      .port            (port),
      .bank            (bank),
      .code            (code),
      .switch_candidate(switch_candidate),
      .admin_base      (admin.base),
      .cycle           (cycle),
      .kind_result     (kind_result),
      .close_result    (close_result),
      .take            (taken),
      .request         (request),
      .release_wait    (release_wait),
      .oper_valid      (oper_valid),
      .oper_bank       (oper_bank),
      .oper_base       (oper_base),
      .oper_cycle      (oper_cycle),
      .next_valid      (next_valid),
      .past_at_pulse   (past_at_pulse),
      .hold_from       (hold_from),
      .short_lead      (short_lead)
  );

endmodule
