// Async FIFO unit test

module tb_async_fifo;

  localparam int unsigned ENVS = 4;

  timeunit 1ps; timeprecision 1ps;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic            [ENVS-1:0] done;
  int                         passed [ENVS];
  int                         failed [ENVS];
  logic                       clk;
  longint unsigned            cycles;

  // Start FIFO and data FIFO pairings, receive clock into core clock
  tb_async_fifo_env #(
      .DEPTH  (8),
      .WR_HALF(3200),
      .RD_HALF(938),
      .NAME   ("depth 8, slow write")
  ) u_env0 (
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_async_fifo_env #(
      .DEPTH  (64),
      .WR_HALF(3201),
      .RD_HALF(937),
      .NAME   ("depth 64, slow write")
  ) u_env1 (
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // Reverse ratio and nearly equal clocks
  tb_async_fifo_env #(
      .DEPTH  (16),
      .WR_HALF(938),
      .RD_HALF(3199),
      .NAME   ("depth 16, slow read")
  ) u_env2 (
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  tb_async_fifo_env #(
      .DEPTH  (4),
      .WR_HALF(1000),
      .RD_HALF(1013),
      .NAME   ("depth 4, close clocks")
  ) u_env3 (
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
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
      $fatal(1, "async FIFO test failed");
    end
    $finish;
  end

endmodule
