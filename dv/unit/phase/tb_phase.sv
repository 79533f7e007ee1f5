// Cycle-phase unit testbench

module tb_phase;
  import ets_pkg::*;

  import "DPI-C" function void ets_phase_model(
    input longint unsigned elapsed_high,
    input longint unsigned elapsed_low,
    input int unsigned cycle,
    output longint unsigned quotient,
    output longint unsigned remainder
  );

  import "DPI-C" function void ets_phase_recip_model(
    input int unsigned cycle,
    output int unsigned recip_high,
    output longint unsigned recip_low
  );

  localparam int unsigned PAIRS = NUM_PORTS * NUM_BANKS;
  localparam int unsigned LATENCY_TARGET = 14;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  typedef enum int unsigned {
    MODE_FULL,
    MODE_SPREAD,
    MODE_NEAR_TOP,
    MODE_MULTIPLE,
    MODE_MULTIPLE_MINUS_ONE,
    MODE_MULTIPLE_LAST,
    MODE_SMALL
  } elapsed_mode_e;

  typedef struct {
    logic [7:0]      tag;
    longint unsigned quotient;
    longint unsigned remainder;
    longint unsigned issued;
    logic [71:0]     elapsed;
    int unsigned     cycle;
  } expect_t;

  logic clk;
  logic rst_n;

  ets_phase_if ph ();

  ets_phase u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ph   (ph)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Test state
  int unsigned           pair_cycle         [PAIRS];
  logic                  pair_busy          [PAIRS];
  int unsigned           pair_controls      [PAIRS];
  logic            [3:0] control_pairs      [    $];
  expect_t               query_queue        [    $];
  expect_t               control_queue      [    $];
  int unsigned           passed;
  int unsigned           failed;
  longint unsigned       cycle_count;
  longint unsigned       result_count;
  longint unsigned       control_count;
  longint unsigned       first_result_cycle;
  longint unsigned       last_result_cycle;
  longint unsigned       window_results;
  int unsigned           latency_min;
  int unsigned           latency_max;
  int unsigned           query_percent;
  int unsigned           control_percent;
  int                    only_pair;
  elapsed_mode_e         mode;
  logic                  mode_mixed;
  logic            [3:0] load_pair;
  int unsigned           load_cycle_value;
  logic                  load_finished;
  logic            [7:0] next_tag;

  // Report a check
  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("FAIL %s", what);
    end
  endtask

  // Draw a 64-bit random value
  function automatic longint unsigned random64();
    return {$urandom(), $urandom()};
  endfunction

  // Build an elapsed time for a cycle
  function automatic logic [71:0] make_elapsed(input elapsed_mode_e kind, input int unsigned cycle);
    logic [71:0] value;
    longint unsigned limit;
    longint unsigned multiple;
    int unsigned bits;
    limit = 64'hFFFF_FFFF_FFFF_FFFF / 64'(cycle);
    multiple = random64() % (limit + 1);
    unique case (kind)
      MODE_FULL: value = {8'($urandom()), random64()};
      MODE_SPREAD: begin
        bits  = $urandom_range(72, 1);
        value = {8'($urandom()), random64()};
        value = value & ((72'd1 << bits) - 72'd1);
      end
      MODE_NEAR_TOP: value = ~72'd0 - 72'($urandom_range(1 << 20, 0));
      MODE_MULTIPLE: value = 72'(multiple * 64'(cycle)) << 8;
      MODE_MULTIPLE_MINUS_ONE: begin
        value = 72'(multiple * 64'(cycle)) << 8;
        if (value == '0) value = 72'(cycle) << 8;
        value = value - 72'd1;
      end
      MODE_MULTIPLE_LAST: begin
        value = (72'(multiple * 64'(cycle)) << 8) + 72'($urandom_range(255, 0));
      end
      default: value = 72'($urandom_range(1 << 16, 0));
    endcase
    return value;
  endfunction

  // Expected result from the reference model
  function automatic expect_t predict(input logic [71:0] elapsed, input int unsigned cycle,
                                      input logic [7:0] tag);
    expect_t item;
    ets_phase_model(64'(elapsed[71:64]), elapsed[63:0], cycle, item.quotient, item.remainder);
    item.tag = tag;
    item.issued = cycle_count;
    item.elapsed = elapsed;
    item.cycle = cycle;
    return item;
  endfunction

  // Watchdog and monitor
  // The monitor updates shared test state at once, so it uses blocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= 0;
    end else begin
      expect_t item;
      int unsigned latency;
      cycle_count <= cycle_count + 1;
      if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle_count);

      if (ph.result_valid) begin
        if (query_queue.size() == 0) begin
          check(1'b0, "result with no query outstanding");
        end else begin
          item = query_queue.pop_front();
          latency = int'(cycle_count - item.issued);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          result_count++;
          if (window_results == 0) first_result_cycle = cycle_count;
          last_result_cycle = cycle_count;
          window_results++;
          check(
              ph.result_tag == item.tag && ph.result_quotient == item.quotient &&
                  64'(ph.result_remainder) == item.remainder,
              $sformatf(
              "E=%0h C=%0d: got q=%0h r=%0h tag=%0h, expected q=%0h r=%0h tag=%0h",
              item.elapsed,
              item.cycle,
              ph.result_quotient,
              ph.result_remainder,
              ph.result_tag,
              item.quotient,
              item.remainder,
              item.tag
              ));
        end
      end

      if (ph.ctl_result_valid) begin
        if (control_queue.size() == 0) begin
          check(1'b0, "control result with no control query outstanding");
        end else begin
          item = control_queue.pop_front();
          pair_controls[control_pairs.pop_front()]--;
          control_count++;
          check(ph.ctl_quotient == item.quotient && 64'(ph.ctl_remainder) == item.remainder,
                $sformatf(
                "control E=%0h C=%0d: got q=%0h r=%0h, expected q=%0h r=%0h",
                item.elapsed,
                item.cycle,
                ph.ctl_quotient,
                ph.ctl_remainder,
                item.quotient,
                item.remainder
                ));
        end
      end

      if (ph.load_done) begin
        int unsigned recip_high;
        longint unsigned recip_low;
        ets_phase_recip_model(load_cycle_value, recip_high, recip_low);
        check(recip_high <= 1, "reciprocal model above 2^64");
        pair_cycle[load_pair] = load_cycle_value;
        check(u_dut.table_recip[load_pair] == {recip_high[0], recip_low}, $sformatf(
              "reciprocal of %0d: got %0h, expected %0h",
              load_cycle_value,
              u_dut.table_recip[load_pair],
              {
                recip_high[0], recip_low
              }
              ));
        load_finished = 1'b1;
        pair_busy[load_pair] = 1'b0;
      end

      if (ph.query_valid) begin
        query_queue.push_back(
            predict(ph.query_elapsed, pair_cycle[{ph.query_port, ph.query_bank}], ph.query_tag));
      end
      if (ph.ctl_valid && ph.ctl_ready) begin
        control_pairs.push_back({ph.ctl_port, ph.ctl_bank});
        control_queue.push_back(predict(ph.ctl_elapsed, pair_cycle[{ph.ctl_port, ph.ctl_bank}], 8'd0
                                ));
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Pick a pair that is not being loaded
  function automatic logic [3:0] pick_pair();
    logic [3:0] pair;
    if (only_pair >= 0) return 4'(only_pair);
    do pair = 4'($urandom_range(PAIRS - 1, 0)); while (pair_busy[pair]);
    return pair;
  endfunction

  function automatic elapsed_mode_e pick_mode();
    if (!mode_mixed) return mode;
    return elapsed_mode_e'($urandom_range(6, 0));
  endfunction

  // Query and control drivers, changed on the falling edge
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (!rst_n) begin
      ph.query_valid <= 1'b0;
      ph.ctl_valid   <= 1'b0;
    end else begin
      logic [3:0] pair;
      if (ph.ctl_valid && ph.ctl_ready) ph.ctl_valid = 1'b0;
      if ($urandom_range(99, 0) < query_percent) begin
        pair = pick_pair();
        ph.query_valid = 1'b1;
        ph.query_port = pair[3:1];
        ph.query_bank = pair[0];
        ph.query_elapsed = make_elapsed(pick_mode(), pair_cycle[pair]);
        ph.query_tag = next_tag;
        next_tag++;
      end else begin
        ph.query_valid   = 1'b0;
        ph.query_elapsed = 'x;
      end
      if (!ph.ctl_valid && $urandom_range(99, 0) < control_percent) begin
        pair = pick_pair();
        ph.ctl_valid = 1'b1;
        pair_controls[pair]++;
        ph.ctl_port = pair[3:1];
        ph.ctl_bank = pair[0];
        ph.ctl_elapsed = make_elapsed(pick_mode(), pair_cycle[pair]);
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Start a load and optionally wait for it. The load waits for the pair's
  // control queries, as the schedule controller does, because a held control
  // query reads the table when it is issued.
  task automatic load(input logic [3:0] pair, input int unsigned cycle, input logic wait_done);
    pair_busy[pair] = 1'b1;
    @(negedge clk);
    while (!ph.load_ready || pair_controls[pair] != 0) @(negedge clk);
    load_pair = pair;
    load_cycle_value = cycle;
    load_finished = 1'b0;
    ph.load_valid = 1'b1;
    ph.load_port = pair[3:1];
    ph.load_bank = pair[0];
    ph.load_cycle = cycle[CYCLE_W-1:0];
    @(negedge clk);
    ph.load_valid = 1'b0;
    if (wait_done) wait (load_finished);
  endtask

  // Let every query in flight come back
  task automatic drain();
    query_percent   = 0;
    control_percent = 0;
    repeat (LATENCY_TARGET + 4) @(negedge clk);
    check(query_queue.size() == 0 && control_queue.size() == 0 && !ph.ctl_valid,
          "results outstanding after drain");
  endtask

  // Run queries for a number of cycles
  task automatic run(input string name, input int unsigned cycles, input int unsigned percent,
                     input int unsigned control, input elapsed_mode_e kind, input logic mixed);
    longint unsigned start_results;
    longint unsigned start_control;
    longint unsigned start_cycle;
    start_results = result_count;
    start_control = control_count;
    start_cycle = cycle_count;
    window_results = 0;
    mode = kind;
    mode_mixed = mixed;
    query_percent = percent;
    control_percent = control;
    repeat (cycles) @(negedge clk);
    drain();
    $display("[%0d] %s: %0d queries, %0d control queries in %0d cycles, %0d passed, %0d failed",
             cycle_count, name, result_count - start_results, control_count - start_control,
             cycle_count - start_cycle, passed, failed);
    if (percent == 100 && window_results != 0) begin
      $display("[%0d] %s: throughput %0d results in %0d cycles", cycle_count, name, window_results,
               last_result_cycle - first_result_cycle + 1);
      check(window_results == last_result_cycle - first_result_cycle + 1,
            "gap in back-to-back results");
    end
  endtask

  int unsigned directed_cycles[PAIRS] = '{
      1,
      2,
      3,
      1024,
      1 << 20,
      (1 << 30) - 1,
      333_333,
      1 << 29,
      (1 << 29) + 1,
      1000,
      125_000,
      1_000_000_000,
      7,
      32'h2AAA_AAAA,
      500_000,
      (1 << 30) - 3
  };

  initial begin
    longint unsigned load_start;
    longint unsigned load_cycles_max;
    int unsigned     bits;
    int unsigned     cycle;

    passed = 0;
    failed = 0;
    result_count = 0;
    control_count = 0;
    latency_min = '1;
    latency_max = 0;
    query_percent = 0;
    control_percent = 0;
    only_pair = -1;
    next_tag = '0;
    mode = MODE_FULL;
    mode_mixed = 1'b0;
    load_finished = 1'b0;
    load_pair = 0;
    load_cycle_value = 1;
    load_cycles_max = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_cycle[pair] = 1;
      pair_busy[pair] = 1'b0;
      pair_controls[pair] = 0;
    end
    ph.query_valid = 1'b0;
    ph.ctl_valid = 1'b0;
    ph.load_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released", cycle_count);

    // Queries before any load use a 1 ns cycle
    run("defaults", 500, 100, 0, MODE_FULL, 1'b1);

    // Directed cycle times, one per pair
    for (int pair = 0; pair < PAIRS; pair++) begin
      load_start = cycle_count;
      load(4'(pair), directed_cycles[pair], 1'b1);
      if (cycle_count - load_start > load_cycles_max) load_cycles_max = cycle_count - load_start;
    end
    $display("[%0d] directed loads done, longest %0d cycles", cycle_count, load_cycles_max);

    run("full range", 4000, 100, 0, MODE_FULL, 1'b0);
    run("spread", 4000, 100, 0, MODE_SPREAD, 1'b0);
    run("near 2^72", 4000, 100, 0, MODE_NEAR_TOP, 1'b0);
    run("exact multiples", 4000, 100, 0, MODE_MULTIPLE, 1'b0);
    run("multiples minus one", 4000, 100, 0, MODE_MULTIPLE_MINUS_ONE, 1'b0);
    run("multiples plus fraction", 4000, 100, 0, MODE_MULTIPLE_LAST, 1'b0);
    run("small", 2000, 100, 0, MODE_SMALL, 1'b0);

    // 333,333 ns near the top of the range
    only_pair = 6;
    run("333333 ns near 2^72", 2000, 100, 0, MODE_NEAR_TOP, 1'b0);
    run("333333 ns multiples", 2000, 100, 0, MODE_MULTIPLE_MINUS_ONE, 1'b1);
    only_pair = -1;

    // Throughput with a query every cycle and control queries waiting
    run("back to back", 20000, 100, 50, MODE_FULL, 1'b1);

    // Control queries in free slots
    run("control in free slots", 20000, 60, 80, MODE_FULL, 1'b1);

    // Loads while queries run on other pairs
    for (int round = 0; round < 60; round++) begin
      unique case (round % 4)
        0: cycle = $urandom_range((1 << 30) - 1, 1);
        1: begin
          bits  = $urandom_range(30, 1);
          cycle = (1 << (bits - 1)) | ($urandom() & ((1 << (bits - 1)) - 1));
        end
        2: cycle = 1 << $urandom_range(29, 0);
        default: cycle = (1 << $urandom_range(30, 1)) - 1;
      endcase
      mode_mixed = 1'b1;
      query_percent = 90;
      control_percent = 30;
      load_start = cycle_count;
      load(4'($urandom_range(PAIRS - 1, 0)), cycle, 1'b1);
      if (cycle_count - load_start > load_cycles_max) load_cycles_max = cycle_count - load_start;
      repeat (50) @(negedge clk);
    end
    drain();
    $display("[%0d] loads under traffic: %0d passed, %0d failed, longest load %0d cycles",
             cycle_count, passed, failed, load_cycles_max);

    run("random cycles", 8000, 100, 20, MODE_FULL, 1'b1);

    // Both ends of every seed interval, with queries on the other pairs
    for (int index = 0; index < 512; index++) begin
      cycle = ((256 + index / 2) << 21) - (index % 2);
      if (index % 2 == 1) cycle += 1 << 21;
      mode_mixed = 1'b1;
      query_percent = 50;
      control_percent = 20;
      load_start = cycle_count;
      load(4'(index % PAIRS), cycle, 1'b1);
      if (cycle_count - load_start > load_cycles_max) load_cycles_max = cycle_count - load_start;
    end
    drain();
    $display("[%0d] seed intervals: %0d passed, %0d failed, longest load %0d cycles", cycle_count,
             passed, failed, load_cycles_max);

    // Reset in mid-load and mid-traffic, then a load and queries at once
    mode_mixed = 1'b1;
    query_percent = 90;
    control_percent = 30;
    load(4'd3, 123_457, 1'b0);
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    query_percent = 0;
    control_percent = 0;
    repeat (3) @(negedge clk);
    query_queue.delete();
    control_queue.delete();
    control_pairs.delete();
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_cycle[pair] = 1;
      pair_busy[pair] = 1'b0;
      pair_controls[pair] = 0;
    end
    check(!ph.result_valid && !ph.ctl_result_valid && !ph.load_done && ph.load_ready,
          "outputs not idle in reset");
    rst_n = 1'b1;
    $display("[%0d] reset released under traffic", cycle_count);
    fork
      load(4'd5, 999_999_937, 1'b1);
      run("after reset", 3000, 80, 30, MODE_FULL, 1'b1);
    join

    // Latency and throughput
    $display("latency: min %0d, max %0d cycles (target %0d)", latency_min, latency_max,
             LATENCY_TARGET);
    check(latency_min == latency_max, "latency is not fixed");
    check(latency_max <= LATENCY_TARGET, "latency above target");
    $display("queries checked: %0d, control queries checked: %0d", result_count, control_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_phase failed");
    $finish;
  end

endmodule
