// Sync bus unit test

module tb_sync_bus;

  localparam int unsigned ENVS = 3;

  timeunit 1ps; timeprecision 1ps;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic            [ENVS-1:0] done;
  int                         passed [ENVS];
  int                         failed [ENVS];
  logic                       clk;
  longint unsigned            cycles;

  // Core into receive clock, as for configuration and steps
  tb_sync_bus_env #(
      .SRC_HALF(938),
      .DST_HALF(3200),
      .NAME    ("fast source")
  ) u_env0 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  // Receive into core clock
  tb_sync_bus_env #(
      .SRC_HALF(3199),
      .DST_HALF(937),
      .NAME    ("slow source")
  ) u_env1 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // Nearly equal clocks
  tb_sync_bus_env #(
      .SRC_HALF(1000),
      .DST_HALF(1013),
      .NAME    ("close clocks")
  ) u_env2 (
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Count watchdog cycles
  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #(1000) clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Report
  initial begin
    int total_passed;
    int total_failed;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < ENVS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "sync bus test failed");
    end
    $finish;
  end

endmodule
