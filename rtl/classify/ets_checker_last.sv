// Checker last-bit path

module ets_checker_last
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9,
    parameter int unsigned GATE_LATENCY  = 14,
    parameter int unsigned DURATION_W    = 42
) (
    input logic clk,
    input logic rst_n,

    // End descriptor a cycle after its grant, when its context is
    // released, for the ports in flight
    input logic              grant_valid,
    input logic [PORT_W-1:0] grant_port,

    // The same end descriptor two cycles later: duration rows and the
    // first bit's phase, bank and class
    input logic                  frame_valid,
    input logic                  frame_scheduled,
    input logic [    PORT_W-1:0] frame_port,
    input logic                  frame_bank,
    input logic [   CLASS_W-1:0] frame_class,
    input logic [     REM_W-1:0] frame_remainder,
    input logic [DURATION_W-1:0] duration_sum,
    input logic [DURATION_W-1:0] duration_carry,

    // Header as assembled, with the cross-tap verdict, in the cycle in
    // which this path's own request reaches the same stage
    input logic             [REC_SLOT_W-1:0] line_slot,
    input ets_header_line_t                  line,

    // Last-bit phase query
    output logic                 query_valid,
    output logic [   PORT_W-1:0] query_port,
    output logic                 query_bank,
    output logic [ELAPSED_W-1:0] query_elapsed,
    input  logic [    REM_W-1:0] result_remainder,

    // Last-bit gate lookup, and a copy of its valid for the checker's own
    // logic
    output logic                             lookup_valid,
    output logic                             lookup_issue,
    output logic             [   PORT_W-1:0] lookup_port,
    output logic                             lookup_bank,
    output logic             [  CLASS_W-1:0] lookup_class,
    output logic             [    REM_W-1:0] lookup_remainder,
    input  logic             [GCL_IDX_W-1:0] result_entry,
    input  ets_window_kind_e                 result_kind,
    input  logic             [ WINDOW_W-1:0] result_close,

    // Headers with the last-bit result
    output logic             [ NUM_PORTS-1:0] hdr_write,
    output logic             [REC_SLOT_W-1:0] hdr_slot [NUM_PORTS],
    output ets_header_line_t                  hdr_line [NUM_PORTS],

    // Ports with an end descriptor between grant and last-bit result
    output logic [NUM_PORTS-1:0] pending,

    // Frame whose last-bit result has returned, with its bank
    output logic              retire_valid,
    output logic [PORT_W-1:0] retire_port,
    output logic              retire_bank
);

  localparam int unsigned FRAME_AT = 2;
  localparam int unsigned ADD_STAGES = 4;
  localparam int unsigned QUERY_WAIT = QUERY_AFTER_TAKE - FRAME_AT - ADD_STAGES;
  // The cross-tap join registers the matcher's result, a cycle after
  // XTAP_LATENCY
  localparam int unsigned LINE_WAIT = ets_xtap_pkg::XTAP_LATENCY - FRAME_AT - ADD_STAGES;
  localparam int unsigned ROW_LOW_W = DURATION_W / 2;
  localparam int unsigned ROW_HIGH_W = DURATION_W - ROW_LOW_W;
  localparam int unsigned SUM_W = REM_W + ELAPSED_FRAC_W + 1;
  localparam int unsigned SUM_LOW_W = 24;
  localparam int unsigned SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int unsigned REM_LOW_W = SUM_LOW_W - ELAPSED_FRAC_W;
  localparam int unsigned LAST_W = SUM_W - ELAPSED_FRAC_W;
  localparam int unsigned PHASE_NS_W = REM_W - ELAPSED_FRAC_W;
  localparam int unsigned DIFF_W = WINDOW_W + 1;
  localparam int unsigned HOLD_DEPTH = 32;
  localparam int unsigned HOLD_ADDR_W = $clog2(HOLD_DEPTH);
  localparam int unsigned HOLD_W = REC_SLOT_W + LINE_W;
  localparam int unsigned HOLD_GROUPS = 3;
  localparam int unsigned HOLD_GROUP_W = (HOLD_W + HOLD_GROUPS - 1) / HOLD_GROUPS;
  localparam int unsigned PENDING_W = 6;

  // End descriptor fields carried to the lookup
  typedef struct packed {
    logic               scheduled;
    logic [PORT_W-1:0]  port;
    logic               bank;
    logic [CLASS_W-1:0] tclass;
  } ets_last_req_t;

  // Fields carried beside the lookup
  typedef struct packed {
    logic              scheduled;
    logic [PORT_W-1:0] port;
    logic              bank;
  } ets_last_tail_t;

  // Stage 1: add the low halves of the duration rows
  ets_last_req_t                  req_1;
  logic                           req_1_valid;
  logic          [   ROW_LOW_W:0] row_low_1;
  logic          [ROW_HIGH_W-1:0] row_sum_high_1;
  logic          [ROW_HIGH_W-1:0] row_carry_high_1;
  logic          [     REM_W-1:0] remainder_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_1_valid <= 1'b0;
    end else begin
      req_1_valid <= frame_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_1 <= '{
        scheduled: frame_scheduled,
        port: frame_port,
        bank: frame_bank,
        tclass: frame_class
    };
    row_low_1        <= (ROW_LOW_W + 1)'(duration_sum[ROW_LOW_W-1:0])
                      + (ROW_LOW_W + 1)'(duration_carry[ROW_LOW_W-1:0]);
    row_sum_high_1 <= duration_sum[DURATION_W-1:ROW_LOW_W];
    row_carry_high_1 <= duration_carry[DURATION_W-1:ROW_LOW_W];
    remainder_1 <= frame_remainder;
  end

  // Stage 2: add the high halves, giving P modulo 2^DURATION_W
  ets_last_req_t                  req_2;
  logic                           req_2_valid;
  logic          [DURATION_W-1:0] duration_2;
  logic          [     REM_W-1:0] remainder_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_2_valid <= 1'b0;
    end else begin
      req_2_valid <= req_1_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_2 <= req_1;
    duration_2 <= {
      row_sum_high_1 + row_carry_high_1 + ROW_HIGH_W'(row_low_1[ROW_LOW_W]),
      row_low_1[ROW_LOW_W-1:0]
    };
    remainder_2 <= remainder_1;
  end

  // Stage 3: add the low half of 256 R + P
  ets_last_req_t                            req_3;
  logic                                     req_3_valid;
  logic          [             SUM_LOW_W:0] sum_low_3;
  logic          [DURATION_W-SUM_LOW_W-1:0] duration_high_3;
  logic          [     REM_W-REM_LOW_W-1:0] remainder_high_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_3_valid <= 1'b0;
    end else begin
      req_3_valid <= req_2_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_3 <= req_2;
    sum_low_3       <= (SUM_LOW_W + 1)'(duration_2[SUM_LOW_W-1:0])
                     + (SUM_LOW_W + 1)'({remainder_2[REM_LOW_W-1:0], {ELAPSED_FRAC_W{1'b0}}});
    duration_high_3 <= duration_2[DURATION_W-1:SUM_LOW_W];
    remainder_high_3 <= remainder_2[REM_W-1:REM_LOW_W];
  end

  // Stage 4: add the high half, giving R + D = floor((256 R + P) / 256)
  ets_last_req_t                  req_4;
  logic                           req_4_valid;
  logic          [    LAST_W-1:0] elapsed_4;
  logic          [SUM_HIGH_W-1:0] sum_high;

  assign sum_high = SUM_HIGH_W'(remainder_high_3)
                  + SUM_HIGH_W'(duration_high_3)
                  + SUM_HIGH_W'(sum_low_3[SUM_LOW_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_4_valid <= 1'b0;
    end else begin
      req_4_valid <= req_3_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_4     <= req_3;
    elapsed_4 <= {sum_high, sum_low_3[SUM_LOW_W-1:ELAPSED_FRAC_W]};
  end

  // Wait for the query slot of the take
  ets_last_req_t              wait_req    [QUERY_WAIT];
  logic                       wait_valid  [QUERY_WAIT];
  logic          [LAST_W-1:0] wait_elapsed[QUERY_WAIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QUERY_WAIT; i++) wait_valid[i] <= 1'b0;
    end else begin
      wait_valid[0] <= req_4_valid;
      for (int i = 1; i < QUERY_WAIT; i++) wait_valid[i] <= wait_valid[i-1];
    end
  end

  always_ff @(posedge clk) begin
    wait_req[0]     <= req_4;
    wait_elapsed[0] <= elapsed_4;
    for (int i = 1; i < QUERY_WAIT; i++) begin
      wait_req[i]     <= wait_req[i-1];
      wait_elapsed[i] <= wait_elapsed[i-1];
    end
  end

  // Ask for the phase of R + D, for scheduled frames only
  ets_last_req_t req_q;
  logic req_q_valid;

  assign req_q         = wait_req[QUERY_WAIT-1];
  assign req_q_valid   = wait_valid[QUERY_WAIT-1];
  assign query_valid   = req_q_valid && req_q.scheduled;
  assign query_port    = req_q.port;
  assign query_bank    = req_q.bank;
  assign query_elapsed = ELAPSED_W'(wait_elapsed[QUERY_WAIT-1]);

  // Wait for the phase result
  ets_last_req_t phase_req[PHASE_LATENCY];
  logic phase_valid[PHASE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PHASE_LATENCY; i++) phase_valid[i] <= 1'b0;
    end else begin
      phase_valid[0] <= req_q_valid;
      for (int i = 1; i < PHASE_LATENCY; i++) phase_valid[i] <= phase_valid[i-1];
    end
  end

  always_ff @(posedge clk) begin
    phase_req[0] <= req_q;
    for (int i = 1; i < PHASE_LATENCY; i++) begin
      phase_req[i] <= phase_req[i-1];
    end
  end

  // Look up the last bit's remainder, from flops
  ets_last_req_t                   req_p;
  logic                            req_p_valid;
  ets_last_tail_t                  req_l;
  logic                            req_l_valid;
  logic           [PHASE_NS_W-1:0] phase_ns_l;

  assign req_p       = phase_req[PHASE_LATENCY-1];
  assign req_p_valid = phase_valid[PHASE_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_l_valid  <= 1'b0;
      lookup_issue <= 1'b0;
    end else begin
      req_l_valid  <= req_p_valid;
      lookup_issue <= req_p_valid && req_p.scheduled;
    end
  end

  always_ff @(posedge clk) begin
    req_l      <= '{scheduled: req_p.scheduled, port: req_p.port, bank: req_p.bank};
    phase_ns_l <= result_remainder[REM_W-1:ELAPSED_FRAC_W];
  end

  // Hold the lookup's outputs inverted in flops of their own, so each
  // output is driven by a flop's inverting output alone. They are kept,
  // because synthesis would otherwise join them with the equal flops that
  // this unit reads.
  (* keep *) logic lookup_valid_n;
  (* keep *) logic [PORT_W-1:0] lookup_port_n;
  (* keep *) logic lookup_bank_n;
  (* keep *) logic [CLASS_W-1:0] lookup_class_n;
  (* keep *) logic [REM_W-1:0] lookup_remainder_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_n <= 1'b1;
    end else begin
      lookup_valid_n <= !(req_p_valid && req_p.scheduled);
    end
  end

  always_ff @(posedge clk) begin
    lookup_port_n      <= ~req_p.port;
    lookup_bank_n      <= !req_p.bank;
    lookup_class_n     <= ~req_p.tclass;
    lookup_remainder_n <= ~result_remainder;
  end

  assign lookup_valid     = !lookup_valid_n;
  assign lookup_port      = ~lookup_port_n;
  assign lookup_bank      = !lookup_bank_n;
  assign lookup_class     = ~lookup_class_n;
  assign lookup_remainder = ~lookup_remainder_n;

  // Wait for the gate result
  ets_last_tail_t                  gate_req     [GATE_LATENCY];
  logic                            gate_valid   [GATE_LATENCY];
  logic           [PHASE_NS_W-1:0] gate_phase_ns[GATE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GATE_LATENCY; i++) gate_valid[i] <= 1'b0;
    end else begin
      gate_valid[0] <= req_l_valid;
      for (int i = 1; i < GATE_LATENCY; i++) gate_valid[i] <= gate_valid[i-1];
    end
  end

  always_ff @(posedge clk) begin
    gate_req[0]      <= req_l;
    gate_phase_ns[0] <= phase_ns_l;
    for (int i = 1; i < GATE_LATENCY; i++) begin
      gate_req[i]      <= gate_req[i-1];
      gate_phase_ns[i] <= gate_phase_ns[i-1];
    end
  end

  // Register the gate result, which arrives late in its cycle
  ets_last_tail_t                    req_g;
  logic                              req_g_valid;
  logic                              scheduled_h;
  logic                              req_h_valid;
  logic             [  WINDOW_W-1:0] close_h;
  logic             [ GCL_IDX_W-1:0] entry_h;
  ets_window_kind_e                  kind_h;
  logic             [PHASE_NS_W-1:0] phase_ns_h;

  assign req_g       = gate_req[GATE_LATENCY-1];
  assign req_g_valid = gate_valid[GATE_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_h_valid <= 1'b0;
    end else begin
      req_h_valid <= req_g_valid;
    end
  end

  always_ff @(posedge clk) begin
    scheduled_h <= req_g.scheduled;
    close_h     <= result_close;
    entry_h     <= result_entry;
    kind_h      <= result_kind;
    phase_ns_h  <= gate_phase_ns[GATE_LATENCY-1];
  end

  // Form the last-bit fields, with the close less the phase saturated
  logic             [      DIFF_W-1:0] close_diff;
  logic             [   GCL_IDX_W-1:0] entry_next;
  ets_window_kind_e                    kind_next;
  logic             [LAST_CLOSE_W-1:0] close_next;
  logic                                hdr_valid;

  // Subtract in two halves, the high half chosen by the low half's borrow
  localparam int unsigned DIFF_LOW_W = DIFF_W / 2;
  logic [DIFF_LOW_W:0] diff_low;
  logic [DIFF_W-DIFF_LOW_W-1:0] diff_high_same;
  logic [DIFF_W-DIFF_LOW_W-1:0] diff_high_less;

  always_comb begin
    diff_low = {1'b0, DIFF_LOW_W'(close_h)} - {1'b0, DIFF_LOW_W'(phase_ns_h)};
    diff_high_same = (DIFF_W - DIFF_LOW_W)'(DIFF_W'(close_h) >> DIFF_LOW_W)
                   - (DIFF_W - DIFF_LOW_W)'(DIFF_W'(phase_ns_h) >> DIFF_LOW_W);
    diff_high_less = (DIFF_W - DIFF_LOW_W)'(DIFF_W'(close_h) >> DIFF_LOW_W)
                   + ~(DIFF_W - DIFF_LOW_W)'(DIFF_W'(phase_ns_h) >> DIFF_LOW_W);
  end

  assign close_diff = {
    diff_low[DIFF_LOW_W] ? diff_high_less : diff_high_same, diff_low[DIFF_LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_valid <= 1'b0;
    end else begin
      hdr_valid <= req_h_valid;
    end
  end

  always_comb begin
    entry_next = '0;
    kind_next  = WIN_NONE;
    close_next = '0;
    if (scheduled_h) begin
      entry_next = entry_h;
      kind_next  = kind_h;
      if (kind_h == WIN_OPEN || kind_h == WIN_CLOSED) begin
        if (close_diff[DIFF_W-1:LAST_CLOSE_W] != '0) begin
          close_next = '1;
        end else begin
          close_next = close_diff[LAST_CLOSE_W-1:0];
        end
      end
    end
  end

  // Hold the last-bit fields inverted, one copy for each port's header,
  // so each port is driven by flops of its own through their inverting
  // outputs. They are kept, because synthesis would otherwise join the
  // equal copies.
  localparam int unsigned KIND_W = $bits(ets_window_kind_e);

  (* keep *) logic [GCL_IDX_W-1:0] entry_n[NUM_PORTS];
  (* keep *) logic [KIND_W-1:0] kind_n[NUM_PORTS];
  (* keep *) logic [LAST_CLOSE_W-1:0] close_n[NUM_PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      entry_n[p] <= ~entry_next;
      kind_n[p]  <= ~kind_next;
      close_n[p] <= ~close_next;
    end
  end

  // Hold each assembled header in a delay RAM. Headers are written and
  // read back in order, one per end descriptor, and at most 30 are held.
  // The write is enabled by this path's own request, which reaches the
  // assembled header's stage in the same cycle, so the cross-tap join's
  // valid flop, which also drives the alarms, gets no further load.
  logic                   line_valid;
  logic [HOLD_ADDR_W-1:0] write_pointer;
  logic [HOLD_ADDR_W-1:0] read_pointer;
  logic [     HOLD_W-1:0] held;
  logic [     HOLD_W-1:0] hold_data;

  assign line_valid = wait_valid[LINE_WAIT];
  assign hold_data  = {line_slot, LINE_W'(line)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
    end else begin
      if (line_valid) write_pointer <= write_pointer + 1'b1;
      if (req_g_valid) read_pointer <= read_pointer + 1'b1;
    end
  end

  // Split the RAM into groups of columns, each with its own registered
  // write and read ports, so no flop drives more than a few macros. The
  // write lands a cycle later, long before its read, and the read address
  // is known a cycle ahead, so neither costs latency.
  for (genvar g = 0; g < HOLD_GROUPS; g++) begin : g_hold
    localparam int unsigned LOW = g * HOLD_GROUP_W;
    localparam int unsigned WIDTH = (g == HOLD_GROUPS - 1) ? HOLD_W - LOW : HOLD_GROUP_W;

    logic                   write_enable;
    logic [HOLD_ADDR_W-1:0] write_address;
    logic [      WIDTH-1:0] write_data;
    logic                   read_enable;
    logic [HOLD_ADDR_W-1:0] read_address;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_enable <= 1'b0;
        read_enable  <= 1'b0;
      end else begin
        write_enable <= line_valid;
        read_enable  <= req_g_valid;
      end
    end

    always_ff @(posedge clk) begin
      write_address <= write_pointer;
      write_data    <= hold_data[LOW+:WIDTH];
      read_address  <= read_pointer;
    end

    ets_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(HOLD_DEPTH)
    ) u_hold (
        .clk    (clk),
        .wr_en  (write_enable),
        .wr_addr(write_address),
        .wr_data(write_data),
        .rd_en  (read_enable),
        .rd_addr(read_address),
        .rd_data(held[LOW+:WIDTH])
    );
  end

  // Join the last-bit fields to the header
  ets_header_line_t held_line;

  assign held_line = ets_header_line_t'(held[LINE_W-1:0]);

  always_comb begin
    hdr_write = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_slot[p]                         = held[HOLD_W-1:LINE_W];
      hdr_line[p]                         = held_line;
      hdr_line[p].detail.last_entry       = ~entry_n[p];
      hdr_line[p].detail.last_window_kind = ets_window_kind_e'(~kind_n[p]);
      hdr_line[p].detail.last_close       = ~close_n[p];
    end
    if (hdr_valid) hdr_write[held_line.capture.word0.port] = 1'b1;
  end

  // Retire the frame from its bank
  assign retire_valid = req_g_valid;
  assign retire_port  = req_g.port;
  assign retire_bank  = req_g.bank;

  // Count end descriptors of each port between grant and gate result
  logic [PENDING_W-1:0] pending_count[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) pending_count[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        pending_count[p] <= pending_count[p]
                          + PENDING_W'(grant_valid && grant_port == PORT_W'(p))
                          - PENDING_W'(req_g_valid && req_g.port == PORT_W'(p));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) pending[p] = pending_count[p] != '0;
  end

endmodule
