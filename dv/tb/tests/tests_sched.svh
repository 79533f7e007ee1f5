// Schedule tests

// Commit port p's admin values and wait for the controller's answer
task automatic sched_commit(int port, int unsigned numerator, int unsigned denominator,
                            int length, ets_time_t change, output logic [31:0] status,
                            input bit wait_done = 1);
  bit ok;
  int polls = 0;
  host.set(host.port_reg(port, "GCL_ENTRY"), 32'hFF << 8, ok);
  host.set(host.port_reg(port, "GCL_INTERVAL"), 1000, ok);
  host.set(host.port_reg(port, "SCHED_NUMERATOR"), numerator, ok);
  host.set(host.port_reg(port, "SCHED_DENOMINATOR"), denominator, ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
  host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
  host.set(host.port_reg(port, "SCHED_LENGTH"), length, ok);
  host.set(host.port_reg(port, "SCHED_CMD"), 1, ok);
  if (!wait_done) return;
  do begin
    repeat (50) @(posedge core_clk);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    polls++;
  end while (ok && status[4] && polls < 400);
  if (!ok || status[4]) fail($sformatf("port %0d commit still busy after %0d polls", port, polls));
endtask

// Change time a margin ahead of the model's master time
function automatic ets_time_t sched_change_in(longint margin_ns);
  ets_time_t margin = '0;
  margin.sec = 48'(margin_ns / 1_000_000_000);
  margin.ns  = 30'(margin_ns % 1_000_000_000);
  return time_plus(time_model_now(), margin);
endfunction

// Every status code of the schedule controller, on every port but port 0
task automatic test_sched_codes();
  bit ok;
  logic [31:0] status;
  logic [31:0] value;
  ets_time_t past = '0;
  int unsigned cycle;
  int unsigned oper_cycle[NUM_PORTS];
  ets_dpi_master_reset();
  host.set("IRQ_ENABLE", 32'(1 << IRQ_SCHED), ok);
  past.ns = 30'd1;
  repeat (2000) @(posedge core_clk);

  for (int port = 1; port < NUM_PORTS; port++) begin
    int unsigned numerator = port;
    int unsigned denominator = 1_000_000;
    int expected;
    $display("[%0t] port %0d: every commit status code", $time, port);

    // Refuse before any schedule: the first failing check in order wins
    sched_commit(port, 1, 0, 0, past, status);
    expect_true(status[3:0] == ST_ZERO_DENOM, $sformatf(
                "port %0d: zero denominator, length 0, change past: status %0d", port, status[3:0]));
    sched_commit(port, 1, 3_000 + port, 1, sched_change_in(20_000), status);
    expected = ets_dpi_cycle_status(1, 3_000 + port, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_NOT_WHOLE_NS, $sformatf(
                "port %0d: 1/%0d s: status %0d, model %0d", port, 3_000 + port, status[3:0],
                expected));
    sched_commit(port, 0, 1, 300, past, status);
    expected = ets_dpi_cycle_status(0, 1, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_CYCLE_RANGE, $sformatf(
                "port %0d: zero cycle and length 300: status %0d, model %0d", port, status[3:0],
                expected));
    sched_commit(port, 2, 1, 1, sched_change_in(20_000), status);
    expected = ets_dpi_cycle_status(2, 1, cycle);
    expect_true(status[3:0] == 4'(expected) && expected == ST_CYCLE_RANGE, $sformatf(
                "port %0d: 2 s cycle: status %0d, model %0d", port, status[3:0], expected));
    sched_commit(port, numerator, denominator, 257, past, status);
    expect_true(status[3:0] == ST_LENGTH_RANGE, $sformatf(
                "port %0d: length 257 with the change past: status %0d", port, status[3:0]));
    sched_commit(port, numerator, denominator, 1, past, status);
    expect_true(status[3:0] == ST_CHANGE_PAST, $sformatf(
                "port %0d: change time in the past: status %0d", port, status[3:0]));
    expect_true(!status[7], $sformatf("port %0d: no oper schedule after refusals", port));

    // Accept one, and refuse a pulse while it runs and a commit while it is pending
    sched_commit(port, numerator, denominator, 1, sched_change_in(30_000), status, 0);
    host.set(host.port_reg(port, "SCHED_CMD"), 1, ok);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), value, ok);
    expect_true(ok && value[3:0] == ST_PENDING && value[4], $sformatf(
                "port %0d: commit pulse while busy: status %0d, busy %0b", port, value[3:0],
                value[4]));
    do begin
      repeat (50) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    end while (ok && status[4]);
    expected = ets_dpi_cycle_status(numerator, denominator, cycle);
    oper_cycle[port] = cycle;
    expect_true(status[3:0] == ST_OK && expected == 0 && status[5], $sformatf(
                "port %0d: running commit reports its own status %0d, pending %0b", port,
                status[3:0], status[5]));
    sched_commit(port, 0, 0, 0, past, status);
    expect_true(status[3:0] == ST_PENDING && status[5], $sformatf(
                "port %0d: commit while a change is pending (and every other check failing): status %0d",
                port, status[3:0]));

    // Wait for the switch, then read the oper cycle
    wait_not_pending(port, 0);
    host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
    host.read_reg(host.port_reg(port, "SCHED_OPER_CYCLE"), value, ok);
    expect_true(ok && status[6] && status[7] && value[29:0] == oper_cycle[port], $sformatf(
                "port %0d: switched, oper valid, oper cycle %0d ns, model %0d", port, value[29:0],
                oper_cycle[port]));
    host.read_reg("PORT_EVENTS", value, ok);
    expect_true(ok && value[8+port], $sformatf("port %0d: schedule event in PORT_EVENTS %08h",
                                               port, value));
    host.write_reg("PORT_EVENTS", 32'(1 << (8 + port)), ok);
  end

  // Step twice after the change time has passed and before the commit ends
  begin
    ets_time_t offset = '0;
    logic [3:0] step_status;
    offset.ns = 30'd100;
    $display("[%0t] port 3: two steps after the change time while the commit runs", $time);
    host.read_reg(host.port_reg(3, "SCHED_STATUS"), value, ok);
    sched_commit(3, 1, 2_000, 1, sched_change_in(600), status, 0);
    repeat (500) @(posedge core_clk);
    time_step(1'b0, offset, step_status, ok);
    expect_true(ok && step_status == ST_OK, $sformatf("first step, status %0d", step_status));
    repeat (50) @(posedge core_clk);
    time_step(1'b0, offset, step_status, ok);
    expect_true(ok && step_status == ST_OK, $sformatf("second step, status %0d", step_status));
    do begin
      repeat (50) @(posedge core_clk);
      host.read_reg(host.port_reg(3, "SCHED_STATUS"), status, ok);
    end while (ok && status[4]);
    expect_true(status[3:0] == ST_BUSY && !status[5], $sformatf(
                "port 3: commit across two steps after its change time: status %0d, pending %0b",
                status[3:0], status[5]));
    host.read_reg(host.port_reg(3, "SCHED_OPER_CYCLE"), value, ok);
    expect_true(ok && value[29:0] == oper_cycle[3], $sformatf(
                "port 3: oper cycle still %0d ns after the refusal", value[29:0]));
  end
  host.read_reg("IRQ_RAW", value, ok);
  expect_true(ok && value[IRQ_SCHED] && irq === 1'b1, $sformatf(
              "schedule interrupt raised (raw %03h)", value));
endtask

// A change on port 2 while the other seven ports carry traffic
task automatic test_sched_change_traffic();
  bit ok;
  logic [7:0] gates[$] = '{8'h0F, 8'hF0, 8'hFF, 8'h00};
  int unsigned intervals[$] = '{3_000, 2_500, 4_000, 500};
  logic [7:0] new_gates[$] = '{8'hAA, 8'h55, 8'hFF};
  int unsigned new_intervals[$] = '{1_700, 2_900, 2_400};
  ets_time_t zero = '0;
  ets_time_t change;
  ets_dpi_master_reset();
  bring_up(8'hFF, 8'h30, 64, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) begin
    load_schedule(p, gates, intervals, 1, 100_000, zero, zero, ok);
    for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(p, pcs[p].byte_time, c, 40 * c);
    host.set(host.port_reg(p, "PORT_GUARD_01"), 32'd0 | (32'd40 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_23"), 32'd80 | (32'd120 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_45"), 32'd160 | (32'd200 << 16), ok);
    host.set(host.port_reg(p, "PORT_GUARD_67"), 32'd240 | (32'd280 << 16), ok);
    host.set(host.port_reg(p, "PORT_CMD"), 32'h1, ok);
  end
  for (int r = 0; r < 3; r++) send_case("all_ports.frames", 8'hFF);
  repeat (4000) @(posedge core_clk);

  // Commit port 2's change 30 us ahead in mid-traffic, with traffic on port 2 as well
  $display("[%0t] port 2: schedule change under traffic on the other seven ports", $time);
  change_ahead(30_000, change, ok);
  change.ns = change.ns + 30'd1_234;
  load_schedule(2, new_gates, new_intervals, 1, 100_000, zero, change, ok, 0);
  for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(2, pcs[2].byte_time, c, 40 * c);
  send_case("all_ports.frames", 8'h04);
  send_case("all_ports.frames", 8'h04);
  wait_sent(4_000_000, ok);
  wait_not_pending(2, 10_000);
  settle("schedule change on port 2 beside seven ports of traffic");
endtask

// Run the test called name if this group has it
task automatic run_tests_sched(string name, inout bit found);
  found = 1'b1;
  case (name)
    "sched_codes": test_sched_codes();
    "sched_change_traffic": test_sched_change_traffic();
    default: found = 1'b0;
  endcase
endtask
