// Register block interrupts

module ets_regs_irq
  import ets_pkg::*;
  import ets_regs_map_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event sources
    input logic            [  NUM_RINGS-1:0] ring_event,
    input logic            [  NUM_RINGS-1:0] ring_error_event,
    input logic                              trig_fired,
    input logic            [  NUM_PORTS-1:0] sched_event,
    input logic                              step_done,
    input logic                              pps_in_event,
    input ets_port_state_e                   port_state      [NUM_PORTS],
    input logic            [  NUM_PORTS-1:0] port_locked,
    input logic            [  NUM_PORTS-1:0] alarm_state,
    input logic            [NUM_WINDOWS-1:0] window_irq,

    // Register view
    input  logic [ IRQ_W-1:0] irq_enable,
    input  logic [ IRQ_W-1:0] irq_clear,
    input  logic [WORD_W-1:0] event_clear,
    output logic [ IRQ_W-1:0] irq_raw,
    output logic [WORD_W-1:0] port_events,

    output logic irq
);

  logic                 trig_fired_q;
  logic [NUM_PORTS-1:0] locked_q;
  logic [NUM_PORTS-1:0] port_was_up;
  logic [NUM_PORTS-1:0] port_down_event;
  logic [NUM_PORTS-1:0] alarm_q;
  logic [NUM_PORTS-1:0] down_events;
  logic [NUM_PORTS-1:0] sched_events;
  logic [NUM_PORTS-1:0] lock_events;
  logic [NUM_PORTS-1:0] alarm_events;
  logic [    IRQ_W-1:0] irq_events;

  // Keep the previous levels for edges
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_fired_q <= 1'b0;
      locked_q     <= '0;
      alarm_q      <= '0;
      port_was_up  <= '0;
    end else begin
      trig_fired_q <= trig_fired;
      locked_q     <= port_locked;
      alarm_q      <= alarm_state;
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_was_up[port] <= port_state[port] != PORT_DOWN;
      end
    end
  end

  // Flag ports that went down
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_down_event[port] = port_was_up[port] && (port_state[port] == PORT_DOWN);
    end
  end

  // Gather events
  always_comb begin
    irq_events                    = '0;
    irq_events[IRQ_CAPTURE]       = ring_event[RING_CAPTURE];
    irq_events[IRQ_VIOLATION]     = ring_event[RING_VIOLATION];
    irq_events[IRQ_CAPTURE_ERR]   = ring_error_event[RING_CAPTURE];
    irq_events[IRQ_VIOLATION_ERR] = ring_error_event[RING_VIOLATION];
    irq_events[IRQ_TRIGGER]       = trig_fired && !trig_fired_q;
    irq_events[IRQ_SCHED]         = |sched_event;
    irq_events[IRQ_STEP]          = step_done;
    irq_events[IRQ_PPS_IN]        = pps_in_event;
    irq_events[IRQ_PORT_DOWN]     = |port_down_event;
    irq_events[IRQ_LOCK]          = |(port_locked ^ locked_q);
    irq_events[IRQ_ALARM]         = |(alarm_state & ~alarm_q);
    irq_events[IRQ_STREAM]        = window_irq[WINDOW_STREAM];
    irq_events[IRQ_XTAP]          = window_irq[WINDOW_XTAP];
    irq_events[IRQ_STATS]         = window_irq[WINDOW_STATS];
  end

  // Sticky status, an event wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_raw      <= '0;
      down_events  <= '0;
      sched_events <= '0;
      lock_events  <= '0;
      alarm_events <= '0;
      irq          <= 1'b0;
    end else begin
      irq_raw <= irq_events | (irq_raw & ~irq_clear);
      down_events <= port_down_event | (down_events & ~event_clear[EVENTS_DOWN_LSB+:NUM_PORTS]);
      sched_events <= sched_event | (sched_events & ~event_clear[EVENTS_SCHED_LSB+:NUM_PORTS]);
      lock_events <= (port_locked ^ locked_q)
          | (lock_events & ~event_clear[EVENTS_LOCK_LSB+:NUM_PORTS]);
      alarm_events <= (alarm_state & ~alarm_q)
          | (alarm_events & ~event_clear[EVENTS_ALARM_LSB+:NUM_PORTS]);
      irq <= |(irq_raw & irq_enable);
    end
  end

  // Place each field at its map position, with the bits of absent ports zero
  always_comb begin
    port_events                              = '0;
    port_events[EVENTS_DOWN_LSB+:NUM_PORTS]  = down_events;
    port_events[EVENTS_SCHED_LSB+:NUM_PORTS] = sched_events;
    port_events[EVENTS_LOCK_LSB+:NUM_PORTS]  = lock_events;
    port_events[EVENTS_ALARM_LSB+:NUM_PORTS] = alarm_events;
  end

endmodule
