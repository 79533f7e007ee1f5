// Time base testbench

`timescale 1ps / 1fs

module tb_timebase;
  import ets_pkg::*;

  localparam realtime CORE_PERIOD = 1876.172;
  localparam int unsigned STEP_LATENCY = 10;
  localparam int unsigned LEAD = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  import "DPI-C" function void tm_reset();
  import "DPI-C" function void tm_advance(input longint unsigned incr);
  import "DPI-C" function void tm_step(
    input int negative,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac16,
    input longint unsigned lead
  );
  import "DPI-C" function longint unsigned tm_sec();
  import "DPI-C" function int unsigned tm_ns();
  import "DPI-C" function int unsigned tm_frac16();
  import "DPI-C" function real tm_between(
    input longint unsigned sec_a,
    input int unsigned ns_a,
    input int unsigned frac16_a,
    input longint unsigned sec_b,
    input int unsigned ns_b,
    input int unsigned frac16_b
  );

  logic clk;
  logic rst_n;
  logic pps_in;
  logic pps_out;

  ets_cfg_if cfg ();
  ets_time_if master ();
  ets_merge_port_if port_if[NUM_PORTS] ();

  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2) clk = ~clk;
  end

  ets_timebase dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .pps_in  (pps_in),
      .pps_out (pps_out),
      .cfg     (cfg),
      .master  (master),
      .port_obs(port_if)
  );

  // Stand in for the merge: the step record flag is held by the stimulus,
  // or rises with every applied step while record_follow is set until the
  // stimulus releases it
  logic record_latched;
  bit   record_hold;
  bit   record_follow;
  bit   record_release;

  assign master.step_record_pending = record_hold || record_latched;

  always @(posedge clk) begin
    if (!rst_n || record_release) begin
      record_latched <= 1'b0;
    end else if (record_follow && master.step) begin
      record_latched <= 1'b1;
    end
  end

  // Drive the port observers
  ets_port_state_e state_drive[NUM_PORTS];
  logic [EPOCH_W-1:0] wm_epoch_drive[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_if[p].state           = state_drive[p];
    assign port_if[p].watermark.epoch = wm_epoch_drive[p];
    assign port_if[p].watermark.ts    = '0;
    logic unused_watermark;
    assign unused_watermark = ^port_if[p].watermark.ts;
  end

  // Count checks
  int passed;
  int failed;
  longint unsigned cycle;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Advance the reference at every falling edge, for the cycle that began at the rising edge
  logic            [ INCR_W-1:0] tb_incr_prev;
  logic                          frozen_prev;
  logic            [ INCR_W-1:0] incr_reg_model;
  logic            [ INCR_W-1:0] incr_used_model;
  logic            [EPOCH_W-1:0] epoch_model;
  logic                          rst_prev;
  longint unsigned               sec_prev;
  bit                            pps_model;
  int                            step_at;
  int                            busy_until;
  int                            refuse_at;
  ets_offset_t                   step_offset_model;
  logic            [ INCR_W-1:0] step_lead_incr;
  bit                            check_enable;
  bit                            pps_checks;
  event                          cycle_done;

  // Check every cycle at the falling edge, then let the stimulus drive
  initial
    forever begin
      bit rst_seen;
      bit sec_change;
      longint unsigned sec_now;
      int unsigned ns_now;
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $error("watchdog: %0d cycles", cycle);
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
      rst_seen = !rst_n;

      // Model the increment pipeline
      if (rst_seen) begin
        tm_reset();
        incr_used_model = CORE_INCR_NOMINAL;
        incr_reg_model  = CORE_INCR_NOMINAL;
        epoch_model     = '0;
        step_at         = -1;
        busy_until      = -1;
      end else begin
        tm_advance(longint'(incr_used_model));
        incr_used_model = incr_reg_model;
        if (!frozen_prev) begin
          incr_reg_model = tb_incr_prev;
        end
        if (step_at == int'(cycle)) begin
          tm_step(int'(step_offset_model.negative), 64'(step_offset_model.magnitude.sec),
                  32'(step_offset_model.magnitude.ns), 32'(step_offset_model.magnitude.frac),
                  64'(step_lead_incr) * LEAD);
          epoch_model = epoch_model + 1'b1;
        end
      end
      sec_now = tm_sec();
      ns_now = tm_ns();
      sec_change = !rst_seen && !rst_prev && (sec_now != sec_prev);

      // Compare every cycle
      if (check_enable && !rst_seen) begin
        check(
            64'(master.now.ts.sec) == sec_now && 32'(master.now.ts.ns) == ns_now
            && 32'(master.now.ts.frac) == tm_frac16(),
            $sformatf(
            "master %0d.%09d+%0d expected %0d.%09d+%0d",
            master.now.ts.sec,
            master.now.ts.ns,
            master.now.ts.frac,
            sec_now,
            ns_now,
            tm_frac16()
            ));
        check(master.now.epoch == epoch_model, $sformatf(
              "epoch %0d expected %0d", master.now.epoch, epoch_model));
        check(master.second == sec_change, "second pulse");
        check(master.step == (step_at == int'(cycle)), "step pulse");
        if (step_at == int'(cycle)) begin
          check(cfg.tb_step_done && cfg.tb_step_status == ST_OK, "step done with OK");
          check(master.step_offset == step_offset_model, "step offset");
        end else if (refuse_at == int'(cycle)) begin
          check(cfg.tb_step_done && cfg.tb_step_status == ST_BUSY, "step refused busy");
        end else begin
          check(!cfg.tb_step_done, "no step done");
        end
        if (pps_checks) begin
          check(pps_out == pps_model, $sformatf("pps_out %0b expected %0b", pps_out, pps_model));
        end
      end

      // Predict the next pps level
      pps_model = !rst_seen && (sec_change || (pps_model && (ns_now < 32'(cfg.tb_pps_width))));
      sec_prev  = sec_now;
      rst_prev  = rst_seen;
      ->cycle_done;
    end

  // Record what the design samples at the next rising edge
  always @(posedge clk) begin
    tb_incr_prev <= cfg.tb_incr;
    frozen_prev  <= cfg.tb_step || (int'(cycle) <= busy_until);
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(cycle_done);
  endtask

  // Request a step in the coming cycle and expect it taken or refused
  task automatic request_step(input bit negative, input logic [SEC_W-1:0] sec,
                              input logic [NS_W-1:0] ns, input logic [FRAC_W-1:0] frac16,
                              input bit expect_busy, input int refuse_latency = 1);
    ets_offset_t offset;
    offset.negative       = negative;
    offset.magnitude.sec  = sec;
    offset.magnitude.ns   = ns;
    offset.magnitude.frac = frac16;
    @(cycle_done);
    cfg.tb_step_offset <= offset;
    cfg.tb_step        <= 1'b1;
    if (expect_busy) begin
      refuse_at = int'(cycle) + refuse_latency;
    end else begin
      step_at           = int'(cycle) + STEP_LATENCY;
      busy_until        = int'(cycle) + STEP_LATENCY;
      step_offset_model = offset;
      step_lead_incr    = incr_reg_model;
    end
    @(cycle_done);
    cfg.tb_step <= 1'b0;
  endtask

  task automatic finish_step();
    wait_cycles(STEP_LATENCY + 2);
  endtask

  // Pulse pps_in at a random phase and check the stamp within half a period
  task automatic pps_in_pulse(input int delay_fs);
    longint unsigned ref_sec;
    int unsigned ref_ns;
    int unsigned ref_frac;
    realtime ref_edge;
    realtime pulse_time;
    real fraction;
    real error_ns;
    @(cycle_done);
    ref_sec  = tm_sec();
    ref_ns   = tm_ns();
    ref_frac = tm_frac16();
    ref_edge = $realtime - CORE_PERIOD / 2;
    #(delay_fs * 1.0e-3);
    pulse_time = $realtime;
    pps_in = 1'b1;
    fraction = (pulse_time - ref_edge) / CORE_PERIOD;
    @(posedge cfg.tb_pps_in_event);
    #1;
    error_ns = tm_between(
        64'(cfg.tb_pps_in.ts.sec),
        32'(cfg.tb_pps_in.ts.ns),
        32'(cfg.tb_pps_in.ts.frac),
        ref_sec,
        ref_ns,
        ref_frac
    ) - fraction * (real'(CORE_INCR_NOMINAL) / 4294967296.0);
    check(error_ns <= CORE_PERIOD / 2000.0 + 0.001 && error_ns >= -CORE_PERIOD / 2000.0 - 0.001,
          $sformatf("pps_in stamp error %f ns", error_ns));
    check(cfg.tb_pps_in.epoch == epoch_model, "pps_in epoch");
    wait_cycles(4);
    pps_in = 1'b0;
    wait_cycles(4);
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    step_at = -1;
    busy_until = -1;
    refuse_at = -1;
    check_enable = 1'b0;
    pps_checks = 1'b0;
    rst_n = 1'b0;
    pps_in = 1'b0;
    pps_model = 1'b0;
    sec_prev = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg.tb_incr        = CORE_INCR_NOMINAL;
    cfg.tb_step        = 1'b0;
    cfg.tb_step_offset = '0;
    cfg.tb_capture     = 1'b0;
    cfg.tb_pps_width   = NS_W'(40);
    record_hold    = 1'b0;
    record_follow  = 1'b0;
    record_release = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      state_drive[p]    = PORT_DOWN;
      wm_epoch_drive[p] = '0;
    end
    rst_prev = 1'b1;
    frozen_prev = 1'b0;
    tb_incr_prev = CORE_INCR_NOMINAL;

    $display("reset");
    wait_cycles(5);
    @(cycle_done);
    rst_n <= 1'b1;
    check_enable = 1'b1;
    wait_cycles(200);

    $display("capture");
    begin
      longint unsigned cap_sec;
      int unsigned cap_ns;
      int unsigned cap_frac;
      @(cycle_done);
      cfg.tb_capture <= 1'b1;
      cap_sec  = tm_sec();
      cap_ns   = tm_ns();
      cap_frac = tm_frac16();
      @(cycle_done);
      cfg.tb_capture <= 1'b0;
      @(cycle_done);
      check(
          64'(cfg.tb_captured.ts.sec) == cap_sec && 32'(cfg.tb_captured.ts.ns) == cap_ns
            && 32'(cfg.tb_captured.ts.frac) == cap_frac,
          "captured time");
    end

    $display("rate changes");
    for (int i = 0; i < 6; i++) begin
      logic [INCR_W-1:0] incr;
      incr = {8'($urandom_range(1, 250)), 32'($urandom())};
      @(cycle_done);
      cfg.tb_incr <= incr;
      wait_cycles(40);
    end
    @(cycle_done);
    cfg.tb_incr <= CORE_INCR_NOMINAL;
    wait_cycles(20);

    $display("step forward to just before a second, pps out");
    pps_checks = 1'b1;
    request_step(1'b0, 48'd3, 30'd999_999_800, 16'h8000, 1'b0);
    finish_step();
    wait_cycles(150);

    $display("step back 20 ns");
    request_step(1'b1, 48'd0, 30'd20, 16'd0, 1'b0);
    finish_step();
    wait_cycles(10);

    $display("step back across a second");
    request_step(1'b1, 48'd0, 30'd400, 16'h1234, 1'b0);
    finish_step();
    wait_cycles(10);

    $display("step forward by whole seconds and a fraction");
    request_step(1'b0, 48'h12_3456_789A, 30'd123_456_789, 16'hFFFF, 1'b0);
    finish_step();
    wait_cycles(10);

    $display("step below zero clamps");
    request_step(1'b1, 48'hFFFF_FFFF_FFFF, 30'd999_999_999, 16'hFFFF, 1'b0);
    finish_step();
    wait_cycles(10);

    $display("random steps both ways");
    for (int i = 0; i < 40; i++) begin
      request_step(1'($urandom()), SEC_W'($urandom_range(0, 1 << 20)), NS_W'($urandom_range(
                   0, 999_999_999)), FRAC_W'($urandom()), 1'b0);
      finish_step();
    end

    $display("step during a step is refused");
    fork
      request_step(1'b0, 48'd0, 30'd1000, 16'd0, 1'b0);
      begin
        wait_cycles(4);
        request_step(1'b0, 48'd0, 30'd5, 16'd0, 1'b1);
      end
    join
    finish_step();

    $display("step refused in the cycle its predecessor completes");
    fork
      request_step(1'b0, 48'd0, 30'd3, 16'd0, 1'b0);
      begin
        wait_cycles(9);
        request_step(1'b1, 48'd0, 30'd3, 16'd0, 1'b1, 2);
      end
    join
    finish_step();

    $display("rate change during a step waits for it");
    fork
      request_step(1'b0, 48'd0, 30'd77, 16'd3, 1'b0);
      begin
        wait_cycles(2);
        cfg.tb_incr <= {8'd3, 32'h1234_5678};
      end
    join
    finish_step();
    wait_cycles(20);
    @(cycle_done);
    cfg.tb_incr <= CORE_INCR_NOMINAL;
    wait_cycles(10);

    $display("active port behind the epoch refuses a step");
    state_drive[2]    = PORT_UP;
    wm_epoch_drive[2] = epoch_model - 1'b1;
    state_drive[5]    = PORT_DRAINING;
    wm_epoch_drive[5] = epoch_model;
    wait_cycles(3);
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b1);
    wait_cycles(4);
    state_drive[2] = PORT_ACTIVATING;
    wait_cycles(3);
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b0);
    finish_step();
    state_drive[2]    = PORT_UP;
    wm_epoch_drive[2] = epoch_model;
    wm_epoch_drive[5] = epoch_model - 1'b1;
    wait_cycles(3);
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b1);
    wait_cycles(4);
    wm_epoch_drive[5] = epoch_model;
    wait_cycles(3);
    request_step(1'b1, 48'd0, 30'd10, 16'd0, 1'b0);
    finish_step();
    state_drive[2] = PORT_DOWN;
    state_drive[5] = PORT_DOWN;

    $display("step record in the merge refuses a step");
    @(cycle_done);
    record_hold <= 1'b1;
    wait_cycles(3);
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b1);
    wait_cycles(4);
    fork
      request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b1);
      begin
        @(cycle_done);
        record_hold <= 1'b0;
      end
    join
    wait_cycles(4);
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b0);
    finish_step();

    $display("each step waits for the record of the one before");
    record_follow = 1'b1;
    for (int i = 0; i < 4; i++) begin
      request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b0);
      finish_step();
      check(master.step_record_pending, "step record flag follows the step");
      request_step(1'b1, 48'd0, 30'd7, 16'd0, 1'b1);
      wait_cycles($urandom_range(2, 30));
      request_step(1'b1, 48'd0, 30'd7, 16'd0, 1'b1);
      @(cycle_done);
      record_release <= 1'b1;
      @(cycle_done);
      record_release <= 1'b0;
      wait_cycles(1);
    end
    record_follow = 1'b0;
    request_step(1'b0, 48'd0, 30'd10, 16'd0, 1'b0);
    finish_step();

    $display("epoch wraps");
    for (int i = 0; i < 17; i++) begin
      request_step(1'b0, 48'd0, 30'd1, 16'd0, 1'b0);
      finish_step();
    end

    $display("pps in");
    for (int i = 0; i < 24; i++) begin
      pps_in_pulse($urandom_range(0, 1876171));
    end

    $display("core reset, then a step in the first cycle after it");
    @(cycle_done);
    rst_n <= 1'b0;
    wait_cycles(3);
    @(cycle_done);
    rst_n <= 1'b1;
    request_step(1'b0, 48'd0, 30'd999_999_990, 16'd0, 1'b0);
    finish_step();
    wait_cycles(20);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_timebase failed");
    $finish;
  end

endmodule
