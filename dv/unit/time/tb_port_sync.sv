// Port synchronizer testbench

`timescale 1ps / 1fs

module tb_port_sync;
  import ets_pkg::*;

  localparam int unsigned NUM_SYNC = 6;
  localparam realtime CORE_PERIOD = 1876.172;
  localparam realtime RX_NOMINAL = 6400.0;
  localparam int unsigned STEP_LATENCY = 10;
  localparam real TARGET_NS = 1.6;
  localparam real AIM_NS = 0.5;
  localparam realtime SETTLE_AFTER_LOCK = 50_000_000.0;
  localparam realtime MEASURE_TIME = 100_000_000.0;
  localparam realtime RELOCK_MEASURE_TIME = 30_000_000.0;
  localparam realtime LOCK_TIMEOUT = 250_000_000.0;
  localparam realtime EPOCH_TIMEOUT = 300_000.0;
  localparam realtime SYNC_TIMEOUT = 5_000_000.0;
  localparam longint unsigned WATCHDOG_CYCLES = 1_500_000;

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
  import "DPI-C" function real tm_error(
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac16,
    input real fraction,
    input longint unsigned incr
  );

  // Generate the core clock and receive clocks, each with its own offset and phase
  real                    ppm        [NUM_SYNC];
  realtime                rx_phase   [NUM_SYNC];

  logic                   core_clk;
  logic                   core_rst_n;
  logic    [NUM_SYNC-1:0] rx_clk;
  logic    [NUM_SYNC-1:0] rx_rst_n;
  bit      [NUM_SYNC-1:0] rx_run;
  logic                   pps_out;
  bit                     clocks_set;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = ~core_clk;
  end

  for (genvar i = 0; i < NUM_SYNC; i++) begin : g_rx_clock
    initial begin
      rx_clk[i] = 1'b0;
      wait (clocks_set);
      #(rx_phase[i] + 1.0);
      forever begin
        #(RX_NOMINAL * (1.0 + ppm[i] * 1.0e-6) / 2.0);
        rx_clk[i] = rx_run[i] ? ~rx_clk[i] : 1'b0;
      end
    end
  end

  // Run the real time base as master
  ets_cfg_if cfg ();
  ets_time_if master ();
  ets_merge_port_if port_if[NUM_PORTS] ();

  // No merge here, so no step record ever waits
  assign master.step_record_pending = 1'b0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_if[p].state     = PORT_DOWN;
    assign port_if[p].watermark = '0;
  end

  ets_timebase u_timebase (
      .clk     (core_clk),
      .rst_n   (core_rst_n),
      .pps_in  (1'b0),
      .pps_out (pps_out),
      .cfg     (cfg),
      .master  (master),
      .port_obs(port_if)
  );

  // Instantiate the synchronizers under test
  ets_port_cfg_t                port_cfg [NUM_SYNC];
  ets_sync_cfg_t                sync_cfg;
  logic          [NUM_SYNC-1:0] locked;
  logic          [NUM_SYNC-1:0] synced;

  ets_slave_time_if slave[NUM_SYNC] ();
  ets_key_t slave_now     [NUM_SYNC];
  logic     slave_unlocked[NUM_SYNC];

  for (genvar i = 0; i < NUM_SYNC; i++) begin : g_sync
    ets_port_sync #(
        .PORT(i)
    ) u_sync (
        .core_clk        (core_clk),
        .core_rst_n      (core_rst_n),
        .rx_clk          (rx_clk[i]),
        .rx_rst_n        (rx_rst_n[i]),
        .rx_rst_n_capture(rx_rst_n[i]),
        .master          (master),
        .cfg             (port_cfg[i]),
        .sync_cfg        (sync_cfg),
        .locked          (locked[i]),
        .synced          (synced[i]),
        .slave           (slave[i])
    );
    assign slave_now[i]      = slave[i].now;
    assign slave_unlocked[i] = slave[i].unlocked;
    logic unused_incr;
    assign unused_incr = ^slave[i].incr;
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
      $error("%0t: %s", $realtime, what);
    end
  endfunction

  // Advance the reference master time at every falling edge, for the cycle
  // that began at the rising edge
  logic        [EPOCH_W-1:0] epoch_model;
  logic        [ INCR_W-1:0] incr_model;
  logic        [ INCR_W-1:0] incr_next;
  int                        rate_at;
  realtime                   model_edge;
  int                        step_at;
  ets_offset_t               step_offset_model;
  bit                        master_checks;
  event                      cycle_done;

  initial
    forever begin
      @(negedge core_clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $error("watchdog: %0d cycles", cycle);
        $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
      end
      if (!core_rst_n) begin
        tm_reset();
        epoch_model = '0;
        step_at = -1;
      end else begin
        if (rate_at == int'(cycle)) incr_model = incr_next;
        tm_advance(64'(incr_model));
        if (step_at == int'(cycle)) begin
          tm_step(int'(step_offset_model.negative), 64'(step_offset_model.magnitude.sec),
                  32'(step_offset_model.magnitude.ns), 32'(step_offset_model.magnitude.frac),
                  64'(incr_model) * 8);
          epoch_model = epoch_model + 1'b1;
        end
      end
      model_edge = $realtime - CORE_PERIOD / 2;
      if (master_checks) begin
        if (64'(master.now.ts.sec) != tm_sec() || 32'(master.now.ts.ns) != tm_ns()
          || 32'(master.now.ts.frac) != tm_frac16() || master.now.epoch != epoch_model) begin
          check(1'b0, "master time differs from the reference");
        end
      end
      ->cycle_done;
    end

  // Measure the slave error at every rx edge
  bit     measure     [NUM_SYNC];
  real    worst_error [NUM_SYNC];
  real    sum_error   [NUM_SYNC];
  longint error_count [NUM_SYNC];
  real    last_error  [NUM_SYNC];
  bit     tracking_bad[NUM_SYNC];

  for (genvar i = 0; i < NUM_SYNC; i++) begin : g_measure
    initial
      forever begin
        realtime edge_time;
        real     error_ns;
        @(posedge rx_clk[i]);
        edge_time = $realtime;
        #1;
        if (rx_rst_n[i] && core_rst_n) begin
          error_ns = tm_error(
              64'(slave_now[i].ts.sec),
              32'(slave_now[i].ts.ns),
              32'(slave_now[i].ts.frac),
              (edge_time - model_edge) / CORE_PERIOD,
              64'(incr_model)
          );
          last_error[i] = error_ns;
          if (measure[i] && slave_now[i].epoch == epoch_model) begin
            if (error_ns < 0.0) error_ns = -error_ns;
            if (error_ns > worst_error[i]) worst_error[i] = error_ns;
            sum_error[i] += last_error[i];
            error_count[i]++;
            if (error_ns > TARGET_NS) tracking_bad[i] = 1'b1;
          end
        end
      end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(cycle_done);
  endtask

  task automatic wait_time(input realtime t);
    realtime end_time;
    end_time = $realtime + t;
    while ($realtime < end_time) @(cycle_done);
  endtask

  task automatic start_measure(input int i);
    measure[i]      = 1'b1;
    worst_error[i]  = 0.0;
    sum_error[i]    = 0.0;
    error_count[i]  = 0;
    tracking_bad[i] = 1'b0;
  endtask

  task automatic report_measure(input int i, input string what, input bit enforce = 1'b1);
    real mean;
    measure[i] = 1'b0;
    mean = (error_count[i] > 0) ? sum_error[i] / real'(error_count[i]) : 0.0;
    $display(
        "  port %0d (%0.0f ppm) %s: worst |slave - master| %0.3f ns, mean %0.3f ns over %0d rx edges%s",
        i, ppm[i], what, worst_error[i], mean, error_count[i],
        (worst_error[i] > AIM_NS) ? " (above the 0.5 ns aim)" : "");
    check(error_count[i] > 1000, $sformatf("port %0d measured too few edges", i));
    if (enforce) begin
      check(!tracking_bad[i] && worst_error[i] <= TARGET_NS, $sformatf(
            "port %0d worst error %0.3f ns over %0.1f ns", i, worst_error[i], TARGET_NS));
    end
  endtask

  // Wait for lock on the given ports; returns the lock time of each
  task automatic wait_lock(input logic [NUM_SYNC-1:0] which, input realtime from,
                           output realtime lock_time[NUM_SYNC]);
    realtime deadline;
    logic [NUM_SYNC-1:0] seen;
    seen = '0;
    deadline = $realtime + LOCK_TIMEOUT;
    while (((seen & which) != which) && $realtime < deadline) begin
      @(cycle_done);
      for (int i = 0; i < NUM_SYNC; i++) begin
        if (which[i] && !seen[i] && locked[i]) begin
          seen[i] = 1'b1;
          lock_time[i] = $realtime - from;
        end
      end
    end
    for (int i = 0; i < NUM_SYNC; i++) begin
      if (which[i]) begin
        check(seen[i], $sformatf("port %0d did not lock", i));
        if (seen[i]) begin
          $display("  port %0d (%0.0f ppm) locked after %0.1f us", i, ppm[i], lock_time[i] / 1.0e6);
          check(synced[i], $sformatf("port %0d locked but not synced", i));
          check(slave_now[i].epoch == epoch_model, $sformatf(
                "port %0d slave epoch %0d, master %0d", i, slave_now[i].epoch, epoch_model));
        end
      end
    end
  endtask

  // Step through the time base and wait for every slave to take the new epoch
  task automatic master_step(input bit negative, input logic [SEC_W-1:0] sec,
                             input logic [NS_W-1:0] ns, input logic [FRAC_W-1:0] frac16);
    ets_offset_t offset;
    realtime step_time;
    logic [NUM_SYNC-1:0] done;
    logic [NUM_SYNC-1:0] lock_kept;
    offset.negative       = negative;
    offset.magnitude.sec  = sec;
    offset.magnitude.ns   = ns;
    offset.magnitude.frac = frac16;
    @(cycle_done);
    cfg.tb_step_offset <= offset;
    cfg.tb_step        <= 1'b1;
    step_at           = int'(cycle) + STEP_LATENCY;
    step_offset_model = offset;
    @(cycle_done);
    cfg.tb_step <= 1'b0;
    wait_cycles(STEP_LATENCY);
    check(cfg.tb_step_status == ST_OK, "step accepted");
    step_time = $realtime;
    done = '0;
    lock_kept = locked;
    while (done != '1 && $realtime < step_time + EPOCH_TIMEOUT) begin
      @(cycle_done);
      lock_kept &= locked;
      for (int i = 0; i < NUM_SYNC; i++) begin
        if (!done[i] && slave_now[i].epoch == epoch_model) begin
          done[i] = 1'b1;
          $display("  port %0d took epoch %0d %0.1f ns after the master", i, epoch_model,
                   ($realtime - step_time) / 1000.0);
        end
      end
    end
    check(done == '1, "every slave took the step epoch");
    wait_time(20_000_000.0);
    lock_kept &= locked;
    check(lock_kept == '1, "lock held across the step");
  endtask

  task automatic core_reset();
    @(cycle_done);
    core_rst_n <= 1'b0;
    master_checks = 1'b0;
    wait_cycles(20);
    @(cycle_done);
    core_rst_n <= 1'b1;
    master_checks = 1'b1;
  endtask

  initial begin
    realtime lock_time[NUM_SYNC];
    realtime release_time;
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    step_at = -1;
    master_checks = 1'b0;
    ppm[0] = -100.0;
    ppm[1] = 0.0;
    ppm[2] = 100.0;
    ppm[3] = -100.0;
    ppm[4] = 55.0;
    ppm[5] = 100.0;
    rx_phase[0] = 1234.5;
    rx_phase[1] = 3310.0;
    rx_phase[2] = 87.25;
    rx_phase[3] = 4999.9;
    rx_phase[4] = 2024.0;
    rx_phase[5] = 6100.3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Other seeds draw the last three ports' offsets and phases
    if (seed != 1) begin
      for (int i = 3; i < NUM_SYNC; i++) begin
        ppm[i] = real'($urandom_range(0, 2000)) / 10.0 - 100.0;
        rx_phase[i] = real'($urandom_range(0, 639_999)) / 100.0;
      end
    end
    rx_run = '1;
    clocks_set = 1'b1;
    for (int i = 0; i < NUM_SYNC; i++) begin
      measure[i] = 1'b0;
      worst_error[i] = 0.0;
      last_error[i] = 0.0;
    end
    core_rst_n = 1'b0;
    rx_rst_n = '0;
    cfg.tb_incr = CORE_INCR_NOMINAL;
    incr_model = CORE_INCR_NOMINAL;
    incr_next = CORE_INCR_NOMINAL;
    rate_at = -1;
    cfg.tb_step = 1'b0;
    cfg.tb_step_offset = '0;
    cfg.tb_capture = 1'b0;
    cfg.tb_pps_width = NS_W'(100);
    for (int i = 0; i < NUM_SYNC; i++) begin
      port_cfg[i] = '0;
      port_cfg[i].rx_incr = RX_INCR_NOMINAL;
    end
    sync_cfg.kp_shift = 5'd12;
    sync_cfg.ki_shift = 5'd18;
    sync_cfg.jam_threshold = 32'd64 << 16;
    sync_cfg.lock_threshold = 32'd5 << 14;
    sync_cfg.lock_count = 8'd32;
    sync_cfg.calibration = 16'd2359;

    $display("acquire: six ports between -100 and +100 ppm at different phases");
    wait_cycles(10);
    @(cycle_done);
    core_rst_n <= 1'b1;
    @(cycle_done);
    master_checks = 1'b1;
    for (int i = 0; i < NUM_SYNC; i++) begin
      wait_time(100_000.0);
      rx_rst_n[i] = 1'b1;
    end
    release_time = $realtime;
    wait_lock('1, release_time, lock_time);

    $display("settle: the first 50 us after lock, reported only");
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    wait_time(SETTLE_AFTER_LOCK);
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "settling", 1'b0);
    $display("track: 50 us after lock, then %0.0f us measured", MEASURE_TIME / 1.0e6);
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    wait_time(MEASURE_TIME);
    for (int i = 0; i < NUM_SYNC; i++) begin
      report_measure(i, "locked");
      check(slave_unlocked[i] == 1'b0, $sformatf("port %0d slave flag says unlocked", i));
    end

    $display("master rate 10 ppm up, then back, while locked");
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    set_master_rate(CORE_INCR_NOMINAL + INCR_W'(80_573));
    wait_time(MEASURE_TIME);
    set_master_rate(CORE_INCR_NOMINAL);
    wait_time(MEASURE_TIME);
    for (int i = 0; i < NUM_SYNC; i++) begin
      report_measure(i, "across the rate changes");
      check(locked[i], $sformatf("port %0d kept lock across the rate changes", i));
    end

    $display("small backward step of 20 ns");
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    master_step(1'b1, 48'd0, 30'd20, 16'd0);
    $display("large forward step of 2 s and 500,000,123.5 ns");
    master_step(1'b0, 48'd2, 30'd500_000_123, 16'h8000);
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "across the steps");

    $display("rx reset of port 1 alone after the steps");
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    measure[1] = 1'b0;
    @(posedge rx_clk[1]);
    rx_rst_n[1] <= 1'b0;
    repeat (10) @(posedge rx_clk[1]);
    rx_rst_n[1] <= 1'b1;
    @(posedge rx_clk[1]);
    #1;
    check(
        slave_unlocked[1] && slave_now[1].epoch == '0 && slave_now[1].ts.sec == '0
          && slave_now[1].ts.ns < 30'd16,
        "port 1 slave restarts from zero, unlocked, in its first cycle after reset");
    wait_cycles(8);
    check(!synced[1] && !locked[1], "port 1 not synced while its rx side restarts");
    release_time = $realtime;
    while (!synced[1] && $realtime < release_time + SYNC_TIMEOUT) @(cycle_done);
    check(synced[1] && slave_now[1].epoch == epoch_model, "port 1 synced in the master epoch");
    $display("  port 1 synced %0.2f us after its rx reset", ($realtime - release_time) / 1.0e6);
    wait_lock(NUM_SYNC'(1) << 1, release_time, lock_time);
    wait_time(SETTLE_AFTER_LOCK);
    start_measure(1);
    wait_time(RELOCK_MEASURE_TIME);
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "after port 1 rx reset");

    $display("core reset alone after the steps, then a step in its first cycle");
    core_reset();
    check(synced == '0 && locked == '0, "no port synced right after the core reset");
    master_step_unchecked();
    check(epoch_model == 4'd1, "master at epoch 1 after the reset and one step");
    release_time = $realtime;
    wait_lock('1, release_time, lock_time);
    wait_time(SETTLE_AFTER_LOCK);
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    wait_time(RELOCK_MEASURE_TIME);
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "after the core reset");

    $display("track across a second boundary");
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    master_step(1'b0, 48'd0, NS_W'(999_960_000 - tm_ns()), 16'd0);
    wait_time(60_000_000.0);
    check(tm_ns() < 100_000_000, "master crossed into the next second");
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "across a second boundary");

    // The time base refuses a request in the cycle after its step pulse, so
    // the requests are 12 cycles apart, the closest it takes
    $display("three steps 12 cycles apart, the third replacing the unsent second");
    fork
      master_step_unchecked();
      begin
        wait_cycles(12);
        master_step_unchecked();
      end
      begin
        wait_cycles(24);
        master_step_unchecked();
      end
    join
    check(epoch_model == 4'd5, "master took all three steps");
    wait_cycles(2);
    check(locked == '0, "every port dropped lock on the lost step");
    release_time = $realtime;
    wait_lock('1, release_time, lock_time);
    wait_time(SETTLE_AFTER_LOCK);
    for (int i = 0; i < NUM_SYNC; i++) start_measure(i);
    wait_time(RELOCK_MEASURE_TIME);
    for (int i = 0; i < NUM_SYNC; i++) report_measure(i, "after the lost step");

    $display("port 0 loses its first jam after an rx reset");
    @(posedge rx_clk[0]);
    rx_rst_n[0] <= 1'b0;
    repeat (10) @(posedge rx_clk[0]);
    rx_rst_n[0] <= 1'b1;
    force g_sync[0].u_sync.u_slave.adjust_start = 1'b0;
    wait_time(3_000_000.0);
    check(!synced[0], "port 0 not synced while its jam is lost");
    release g_sync[0].u_sync.u_slave.adjust_start;
    release_time = $realtime;
    wait_lock(NUM_SYNC'(1), release_time, lock_time);

    $display("ports 4 and 5 rates pushed 2 percent off both ways, beyond the loop's range");
    port_cfg[4].rx_incr = RX_INCR_NOMINAL - (INCR_W'(1) << 29);
    port_cfg[5].rx_incr = RX_INCR_NOMINAL + (INCR_W'(1) << 29);
    begin
      logic [1:0] jam_seen;
      realtime end_time;
      jam_seen = '0;
      end_time = $realtime + 20_000_000.0;
      while ($realtime < end_time) begin
        @(cycle_done);
        if (!synced[4]) jam_seen[0] = 1'b1;
        if (!synced[5]) jam_seen[1] = 1'b1;
      end
      check(jam_seen == 2'b11 && !locked[4] && !locked[5],
            "ports 4 and 5 jammed under the rate error");
    end
    port_cfg[4].rx_incr = RX_INCR_NOMINAL;
    port_cfg[5].rx_incr = RX_INCR_NOMINAL;
    release_time = $realtime;
    wait_lock(NUM_SYNC'(3) << 4, release_time, lock_time);
    wait_time(SETTLE_AFTER_LOCK);
    start_measure(4);
    start_measure(5);
    wait_time(RELOCK_MEASURE_TIME);
    report_measure(4, "after the rate error");
    report_measure(5, "after the rate error");

    $display("ports 4 and 5 rates pushed 3,662 ppm off both ways, past the integrator clamp");
    clamp_run();

    $display("step while port 2 rx side is in reset");
    @(posedge rx_clk[2]);
    rx_rst_n[2] <= 1'b0;
    master_step_unchecked();
    repeat (20) @(posedge rx_clk[2]);
    rx_rst_n[2] <= 1'b1;
    release_time = $realtime;
    wait_lock(NUM_SYNC'(1) << 2, release_time, lock_time);

    $display("rx clock of port 3 stops for 20 us, its reset high, and runs again");
    rx_clock_stop(3, 20_000_000.0);
    $display("rx clock of port 3 stops for 300 ns, its reset high, and runs again");
    rx_clock_stop(3, 300_000.0);
    $display("port 3 sends no sample for 4 us while its clock runs");
    samples_stop(3, 4_000_000.0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_port_sync failed");
    $finish;
  end

  // Change the master rate; it is first added three cycles later
  task automatic set_master_rate(input logic [INCR_W-1:0] incr);
    @(cycle_done);
    cfg.tb_incr <= incr;
    incr_next = incr;
    rate_at   = int'(cycle) + 3;
  endtask

  // Drive ports 4 and 5 past the integrator clamp and back. The clamp is
  // 2^-6 ns per receive cycle (2,441 ppm of 6.4 ns). An offset of 3 * 2^-7 ns
  // per cycle (3,662 ppm) needs half the clamp again from the proportional
  // term, which holds the slave with a standing error while unlocked.
  localparam logic signed [39:0] INTEGRAL_LIMIT = 40'sd1 <<< 34;
  localparam realtime CLAMP_TIME = 300_000_000.0;

  task automatic clamp_run();
    logic signed [39:0] integral[2];
    logic [1:0] reached;
    logic [1:0] over;
    logic [1:0] sync_lost;
    real worst_standing[2];
    realtime end_time;
    realtime release_time;
    realtime lock_time[NUM_SYNC];
    port_cfg[4].rx_incr = RX_INCR_NOMINAL - (INCR_W'(3) << 25);
    port_cfg[5].rx_incr = RX_INCR_NOMINAL + (INCR_W'(3) << 25);
    reached = '0;
    over = '0;
    sync_lost = '0;
    worst_standing[0] = 0.0;
    worst_standing[1] = 0.0;
    end_time = $realtime + CLAMP_TIME;
    while ($realtime < end_time) begin
      @(cycle_done);
      integral[0] = g_sync[4].u_sync.u_loop.integral;
      integral[1] = g_sync[5].u_sync.u_loop.integral;
      if (integral[0] == INTEGRAL_LIMIT) reached[0] = 1'b1;
      if (integral[1] == -INTEGRAL_LIMIT) reached[1] = 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (integral[k] > INTEGRAL_LIMIT || integral[k] < -INTEGRAL_LIMIT) over[k] = 1'b1;
        if (!synced[4+k]) sync_lost[k] = 1'b1;
        if (reached[k] && ((last_error[4+k] < 0.0 ? -last_error[4+k] : last_error[4+k])
                           > worst_standing[k])) begin
          worst_standing[k] = last_error[4+k] < 0.0 ? -last_error[4+k] : last_error[4+k];
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      $display("  port %0d: integrator %s the clamp, worst error there %0.3f ns, %s", 4 + k,
               reached[k] ? "reached" : "did not reach", worst_standing[k],
               sync_lost[k] ? "jammed" : "never jammed");
    end
    check(reached == 2'b11, "integrators of ports 4 and 5 reached the clamp, + and -");
    check(over == 2'b00, "integrators of ports 4 and 5 stayed within the clamp");
    check(locked[4] == 1'b0 && locked[5] == 1'b0, "ports 4 and 5 unlocked at the clamp");
    check(sync_lost == 2'b00, "ports 4 and 5 held without a jam at the clamp");

    // Return to nominal and leave the clamp without a jam
    port_cfg[4].rx_incr = RX_INCR_NOMINAL;
    port_cfg[5].rx_incr = RX_INCR_NOMINAL;
    release_time = $realtime;
    wait_lock(NUM_SYNC'(3) << 4, release_time, lock_time);
    check(g_sync[4].u_sync.u_loop.integral < INTEGRAL_LIMIT
            && g_sync[5].u_sync.u_loop.integral > -INTEGRAL_LIMIT,
          "ports 4 and 5 left the clamp");
    wait_time(SETTLE_AFTER_LOCK);
    start_measure(4);
    start_measure(5);
    wait_time(RELOCK_MEASURE_TIME);
    report_measure(4, "after the clamp");
    report_measure(5, "after the clamp");
  endtask

  // Error of a slave against the master time now, not at its last edge, so
  // a stopped slave shows how far it has fallen behind
  function automatic real slave_error_now(input int i);
    return tm_error(64'(slave_now[i].ts.sec), 32'(slave_now[i].ts.ns), 32'(slave_now[i].ts.frac),
                    ($realtime - model_edge) / CORE_PERIOD, 64'(incr_model));
  endfunction

  // Count the cycles in which a port shows synced while its slave is off
  // the master by more than the jam threshold and one receive period
  localparam real SYNCED_BOUND_NS = 64.0 + 6.4;

  int unsigned far_synced[NUM_SYNC];
  bit          watch_far [NUM_SYNC];

  for (genvar i = 0; i < NUM_SYNC; i++) begin : g_far
    initial begin
      far_synced[i] = 0;
      forever begin
        real error_ns;
        @(cycle_done);
        if (watch_far[i] && synced[i]) begin
          error_ns = slave_error_now(i);
          if (error_ns < 0.0) error_ns = -error_ns;
          if (error_ns > SYNCED_BOUND_NS || slave_now[i].epoch != epoch_model) far_synced[i]++;
        end
      end
    end
  end

  // Stop a receive clock low with its reset high, run it again, and check
  // that synced falls within the stop bound and rises only once the slave
  // is back at the master
  localparam longint unsigned STOP_DROP_CYCLES = 16;

  task automatic rx_clock_stop(input int i, input realtime length);
    longint unsigned stop_cycle;
    longint unsigned drop_cycle;
    longint unsigned restart_cycle;
    realtime restart_time;
    realtime lock_time[NUM_SYNC];
    bit dropped;
    check(synced[i] && locked[i], $sformatf("port %0d locked before its clock stops", i));
    watch_far[i] = 1'b1;
    far_synced[i] = 0;
    @(negedge rx_clk[i]);
    rx_run[i] = 1'b0;
    stop_cycle = cycle;
    dropped = 1'b0;
    drop_cycle = 0;
    while (!dropped && cycle < stop_cycle + 2000) begin
      @(cycle_done);
      if (!synced[i] && !locked[i]) begin
        dropped = 1'b1;
        drop_cycle = cycle;
      end
    end
    check(dropped && drop_cycle - stop_cycle <= STOP_DROP_CYCLES, $sformatf(
          "port %0d drops synced and locked within %0d cycles of the stop", i, STOP_DROP_CYCLES));
    if (dropped) begin
      $display("  port %0d dropped synced %0d cycles after its clock stopped", i,
               drop_cycle - stop_cycle);
    end
    wait_time(length);
    rx_run[i] = 1'b1;
    @(posedge rx_clk[i]);
    restart_cycle = cycle;
    restart_time = $realtime;
    while (!synced[i] && $realtime < restart_time + SYNC_TIMEOUT) @(cycle_done);
    check(synced[i], $sformatf("port %0d synced again after its clock runs", i));
    $display("  port %0d synced %0.2f us (%0d cycles) after its clock runs again", i,
             ($realtime - restart_time) / 1.0e6, cycle - restart_cycle);
    wait_lock(NUM_SYNC'(1) << i, restart_time, lock_time);
    watch_far[i] = 1'b0;
    check(far_synced[i] == 0, $sformatf(
          "port %0d never synced while its slave was %0.1f ns or more off the master (%0d cycles)",
          i, SYNCED_BOUND_NS, far_synced[i]));
  endtask

  // Hold back the samples of port 3's running slave, which must cost synced
  // after the sample bound, and let the port acquire again
  localparam longint unsigned SAMPLE_DROP_CYCLES = 1100;

  task automatic samples_stop(input int i, input realtime length);
    longint unsigned hold_cycle;
    longint unsigned drop_cycle;
    realtime release_time;
    realtime lock_time[NUM_SYNC];
    bit dropped;
    if (i != 3) $fatal(1, "samples_stop holds back port 3 only");
    check(synced[i] && locked[i], $sformatf("port %0d locked before its samples stop", i));
    @(cycle_done);
    force g_sync[3].u_sync.u_slave.sample_send = 1'b0;
    hold_cycle = cycle;
    dropped = 1'b0;
    drop_cycle = 0;
    while (!dropped && cycle < hold_cycle + 2 * SAMPLE_DROP_CYCLES) begin
      @(cycle_done);
      if (!synced[i]) begin
        dropped = 1'b1;
        drop_cycle = cycle;
      end
    end
    check(dropped && drop_cycle - hold_cycle <= SAMPLE_DROP_CYCLES, $sformatf(
          "port %0d drops synced within %0d cycles of its last sample", i, SAMPLE_DROP_CYCLES));
    if (dropped) begin
      $display("  port %0d dropped synced %0d cycles after its samples stopped", i,
               drop_cycle - hold_cycle);
    end
    wait_time(length);
    release g_sync[3].u_sync.u_slave.sample_send;
    release_time = $realtime;
    wait_lock(NUM_SYNC'(1) << i, release_time, lock_time);
  endtask

  // Step without waiting for the slaves
  task automatic master_step_unchecked();
    ets_offset_t offset;
    offset = '0;
    offset.magnitude.ns = 30'd1_000;
    @(cycle_done);
    cfg.tb_step_offset <= offset;
    cfg.tb_step        <= 1'b1;
    step_at           = int'(cycle) + STEP_LATENCY;
    step_offset_model = offset;
    @(cycle_done);
    cfg.tb_step <= 1'b0;
    wait_cycles(STEP_LATENCY);
  endtask

endmodule
