// Port event register testbench

module tb_regs_events;
  import ets_pkg::*;
  import ets_regs_map_pkg::*;

  // Field order of PORT_EVENTS in the register map, 8 bits each
  localparam int unsigned FIELD_W = 8;
  localparam int unsigned FIELD_DOWN = 0;
  localparam int unsigned FIELD_SCHED = 1;
  localparam int unsigned FIELD_LOCK = 2;
  localparam int unsigned FIELD_ALARM = 3;
  localparam int unsigned FIELDS = 4;

  logic                              clk;
  logic                              rst_n;
  logic            [  NUM_RINGS-1:0] ring_event;
  logic            [  NUM_RINGS-1:0] ring_error_event;
  logic                              trig_fired;
  logic            [  NUM_PORTS-1:0] sched_event;
  logic                              step_done;
  logic                              pps_in_event;
  ets_port_state_e                   port_state       [NUM_PORTS];
  logic            [  NUM_PORTS-1:0] port_locked;
  logic            [  NUM_PORTS-1:0] alarm_state;
  logic            [NUM_WINDOWS-1:0] window_irq;
  logic            [      IRQ_W-1:0] irq_enable;
  logic            [      IRQ_W-1:0] irq_clear;
  logic            [     WORD_W-1:0] event_clear;
  logic            [      IRQ_W-1:0] irq_raw;
  logic            [     WORD_W-1:0] port_events;
  logic                              irq;

  ets_regs_irq u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_event      (ring_event),
      .ring_error_event(ring_error_event),
      .trig_fired      (trig_fired),
      .sched_event     (sched_event),
      .step_done       (step_done),
      .pps_in_event    (pps_in_event),
      .port_state      (port_state),
      .port_locked     (port_locked),
      .alarm_state     (alarm_state),
      .window_irq      (window_irq),
      .irq_enable      (irq_enable),
      .irq_clear       (irq_clear),
      .event_clear     (event_clear),
      .irq_raw         (irq_raw),
      .port_events     (port_events),
      .irq             (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned passed;
  int unsigned failed;

  // Report a check
  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  function automatic logic [WORD_W-1:0] bit_of(input int unsigned field, input int unsigned port);
    return WORD_W'(1) << (field * FIELD_W + port);
  endfunction

  // Raise one event of a port: a pulse, or an edge of a level
  task automatic raise(input int unsigned field, input int unsigned port);
    @(negedge clk);
    case (field)
      FIELD_DOWN: begin
        port_state[port] = PORT_UP;
        @(negedge clk);
        port_state[port] = PORT_DOWN;
      end
      FIELD_SCHED: begin
        sched_event[port] = 1'b1;
        @(negedge clk);
        sched_event[port] = 1'b0;
      end
      FIELD_LOCK: port_locked[port] = !port_locked[port];
      default: begin
        alarm_state[port] = 1'b0;
        @(negedge clk);
        alarm_state[port] = 1'b1;
      end
    endcase
    repeat (2) @(negedge clk);
  endtask

  // Write one to clear, as a write of PORT_EVENTS gives it for a cycle
  task automatic clear(input logic [WORD_W-1:0] value);
    @(negedge clk);
    event_clear = value;
    @(negedge clk);
    event_clear = '0;
    @(negedge clk);
  endtask

  task automatic expect_events(input logic [WORD_W-1:0] expected, input string what);
    check(port_events == expected, $sformatf(
          "%s: PORT_EVENTS %08h, expected %08h", what, port_events, expected));
  endtask

  initial begin
    logic [WORD_W-1:0] expected;

    passed = 0;
    failed = 0;
    ring_event = '0;
    ring_error_event = '0;
    trig_fired = 1'b0;
    sched_event = '0;
    step_done = 1'b0;
    pps_in_event = 1'b0;
    port_locked = '0;
    alarm_state = '0;
    window_irq = '0;
    irq_enable = '0;
    irq_clear = '0;
    event_clear = '0;
    for (int p = 0; p < NUM_PORTS; p++) port_state[p] = PORT_DOWN;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("ports: %0d", NUM_PORTS);
    expect_events('0, "after reset");

    $display("case: each event of each port sets its map bit, and its write-back clears it");
    for (int field = 0; field < FIELDS; field++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        raise(field, port);
        expect_events(bit_of(field, port), $sformatf("field %0d port %0d", field, port));
        clear(port_events);
        expect_events('0, $sformatf("field %0d port %0d written back", field, port));
      end
    end

    $display("case: a refused commit on port 0, a down event on port 1, lock events of both");
    raise(FIELD_SCHED, 0);
    expect_events(32'h0000_0100, "commit refused on port 0");
    raise(FIELD_DOWN, 1);
    expect_events(32'h0000_0102, "and port 1 down");
    raise(FIELD_LOCK, 0);
    raise(FIELD_LOCK, 1);
    expect_events(32'h0003_0102, "and both lock events");

    $display("case: a clear of one field leaves the others");
    clear(32'h0000_0100);
    expect_events(32'h0003_0002, "commit bit cleared");
    clear(32'hFFFC_FFFD);
    expect_events(32'h0003_0002, "clears of other bits and absent ports");
    clear(32'h0003_0002);
    expect_events('0, "all cleared");

    $display("case: every event at once, and bits of absent ports stay zero");
    expected = '0;
    for (int field = 0; field < FIELDS; field++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        raise(field, port);
        expected |= bit_of(field, port);
      end
    end
    expect_events(expected, "every event");
    clear('1);
    expect_events('0, "every event cleared");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("port event testbench failed");
    $finish;
  end

endmodule
