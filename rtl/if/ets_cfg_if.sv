// Register block to every unit

interface ets_cfg_if;
  import ets_pkg::*;

  // Time base
  logic              [    INCR_W-1:0] tb_incr;
  logic                               tb_step;
  ets_offset_t                        tb_step_offset;
  ets_status_e                        tb_step_status;
  logic                               tb_step_done;
  logic                               tb_capture;
  ets_key_t                           tb_captured;
  ets_key_t                           tb_pps_in;
  logic                               tb_pps_in_event;
  logic              [      NS_W-1:0] tb_pps_width;

  // Ports
  ets_port_cfg_t                      port             [NUM_PORTS];
  ets_sync_cfg_t                      sync;
  ets_port_state_e                    port_state       [NUM_PORTS];
  logic              [ NUM_PORTS-1:0] port_locked;

  // Alarms
  logic              [          31:0] alarm_hold;
  logic              [ NUM_PORTS-1:0] alarm_clear;
  logic              [ NUM_PORTS-1:0] alarm_state;

  // Gate control lists, admin bank only
  logic                               gcl_write;
  logic              [    PORT_W-1:0] gcl_port;
  logic              [ GCL_IDX_W-1:0] gcl_index;
  logic              [    GATE_W-1:0] gcl_gates;
  logic              [INTERVAL_W-1:0] gcl_interval;

  // Schedules
  ets_sched_admin_t                   sched            [NUM_PORTS];
  logic              [ NUM_PORTS-1:0] sched_commit;
  ets_sched_status_t                  sched_status     [NUM_PORTS];
  logic              [ NUM_PORTS-1:0] sched_event;

  // Trigger
  ets_trig_cfg_t                      trig;
  logic                               trig_force;
  logic                               trig_arm;
  logic                               trig_armed;
  logic                               trig_fired;

  // Rings
  ets_ring_cfg_t                      ring             [NUM_RINGS];
  logic              [ NUM_RINGS-1:0] ring_restart;
  ets_ring_status_t                   ring_status      [NUM_RINGS];
  logic              [ NUM_RINGS-1:0] ring_event;
  logic              [ NUM_RINGS-1:0] ring_error_event;

  modport regs(
      output tb_incr,
      output tb_step,
      output tb_step_offset,
      input tb_step_status,
      input tb_step_done,
      output tb_capture,
      input tb_captured,
      input tb_pps_in,
      input tb_pps_in_event,
      output tb_pps_width,
      output port,
      output sync,
      input port_state,
      input port_locked,
      output alarm_hold,
      output alarm_clear,
      input alarm_state,
      output gcl_write,
      output gcl_port,
      output gcl_index,
      output gcl_gates,
      output gcl_interval,
      output sched,
      output sched_commit,
      input sched_status,
      input sched_event,
      output trig,
      output trig_force,
      output trig_arm,
      input trig_armed,
      input trig_fired,
      output ring,
      output ring_restart,
      input ring_status,
      input ring_event,
      input ring_error_event
  );

  modport timebase(
      input tb_incr,
      input tb_step,
      input tb_step_offset,
      output tb_step_status,
      output tb_step_done,
      input tb_capture,
      output tb_captured,
      output tb_pps_in,
      output tb_pps_in_event,
      input tb_pps_width
  );

  modport ports(input port, input sync, output port_state, output port_locked);

  modport classifier(input port, input alarm_hold, input alarm_clear, output alarm_state);

  modport gate(
      input gcl_write,
      input gcl_port,
      input gcl_index,
      input gcl_gates,
      input gcl_interval,
      input sched,
      input sched_commit,
      output sched_status,
      output sched_event
  );

  modport merge(input trig, input trig_force, input trig_arm, output trig_armed, output trig_fired);

  modport dma(
      input ring,
      input ring_restart,
      output ring_status,
      output ring_event,
      output ring_error_event
  );

endinterface
