// RAM wrapper unit test

module tb_ram;

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ENVS = 8;
  localparam longint unsigned WATCHDOG_CYCLES = 100_000;

  logic                       clk;
  longint unsigned            cycles;
  logic            [ENVS-1:0] done;
  int                         passed [ENVS];
  int                         failed [ENVS];

  // Record buffer size, an odd size past the flop limit, and flops
  tb_ram_sp_env #(
      .WIDTH(512),
      .DEPTH(512)
  ) u_sp_record (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_ram_sp_env #(
      .WIDTH(40),
      .DEPTH(600)
  ) u_sp_narrow (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  tb_ram_sp_env #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Several rows and groups of macros behind both registered stages, and
  // wide words with one row per group behind the input stage alone
  tb_ram_sp_env #(
      .WIDTH       (64),
      .DEPTH       (1024),
      .INPUT_STAGE (1'b1),
      .OUTPUT_STAGE(1'b1),
      .GROUP_MACROS(2)
  ) u_sp_groups (
      .clk   (clk),
      .done  (done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );

  tb_ram_sp_env #(
      .WIDTH       (512),
      .DEPTH       (768),
      .INPUT_STAGE (1'b1),
      .GROUP_MACROS(2)
  ) u_sp_wide_groups (
      .clk   (clk),
      .done  (done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );

  // Record queue size, an odd size past the flop limit, and flops
  tb_ram_1r1w_env #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_1r1w_queue (
      .clk   (clk),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  tb_ram_1r1w_env #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_1r1w_odd (
      .clk   (clk),
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  tb_ram_1r1w_env #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_1r1w_flops (
      .clk   (clk),
      .done  (done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );

  // Run the clock and the watchdog
  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #(938) clk = !clk;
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
`ifdef ETS_MACROS
    $display("RAM wrappers on macro models");
`else
    $display("RAM wrappers on behavioural models");
`endif
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < ENVS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "RAM test failed");
    end
    $finish;
  end

endmodule
