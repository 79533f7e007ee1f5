// Gate engine testbench

module tb_gate;
  import ets_pkg::*;

  import "DPI-C" function void gate_model_write(
    input int pair,
    input int index,
    input int gates,
    input int unsigned interval
  );
  import "DPI-C" function int gate_model_prepare(
    input int pair,
    input int length,
    input int unsigned cycle
  );
  import "DPI-C" function void gate_model_lookup(
    input int pair,
    input int cls,
    input int unsigned point,
    output int entry,
    output int gate,
    output int kind,
    output int open_time,
    output longint close_time
  );
  import "DPI-C" function int unsigned gate_model_cycle(
    input int unsigned numerator,
    input int unsigned denominator,
    output int whole
  );
  import "DPI-C" function void gate_model_switch(
    input int has_oper,
    input longint unsigned base_sec,
    input int unsigned base_ns,
    input int unsigned base_frac,
    input int unsigned cycle,
    input longint unsigned change_sec,
    input int unsigned change_ns,
    input int unsigned change_frac,
    output longint unsigned sec,
    output int unsigned ns,
    output int unsigned frac
  );
  import "DPI-C" function int gate_model_phase(
    input longint unsigned base_sec,
    input int unsigned base_ns,
    input int unsigned base_frac,
    input int unsigned cycle,
    input longint unsigned sec,
    input int unsigned ns,
    input int unsigned frac,
    output longint unsigned remainder
  );

  localparam int unsigned LATENCY = 14;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned BILLION = 1_000_000_000;
  localparam longint unsigned LEAD_NS = 64'(CHANGE_LEAD_NS);

  typedef struct {
    logic [7:0]      tag;
    int              pair;
    int              cls;
    logic [37:0]     remainder;
    int              entry;
    int              gate;
    int              kind;
    int              open_time;
    longint          close_time;
    longint unsigned issued;
  } expect_t;

  logic clk;
  logic rst_n;

  ets_time_if tm ();
  ets_cfg_if cfg ();
  ets_phase_if ph ();
  ets_gate_if gt ();

  ets_key_t                         watermark   [NUM_PORTS];
  ets_port_state_e                  port_state  [NUM_PORTS];
  logic             [NUM_BANKS-1:0] inflight    [NUM_PORTS];
  ets_window_kind_e                 switch_kind [NUM_PORTS] [NUM_CLASSES];
  logic             [      REM_W:0] switch_close[NUM_PORTS] [NUM_CLASSES];

  ets_phase u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .ph   (ph)
  );

  ets_gate_engine u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_in     (tm),
      .cfg         (cfg),
      .ph          (ph),
      .gt          (gt),
      .watermark   (watermark),
      .port_state  (port_state),
      .inflight    (inflight),
      .switch_kind (switch_kind),
      .switch_close(switch_close)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Test state
  int unsigned           passed;
  int unsigned           failed;
  longint unsigned       cycle_count;
  expect_t               first_queue  [          $];
  expect_t               last_queue   [          $];
  int unsigned           latency_min;
  int unsigned           latency_max;
  longint unsigned       result_count;
  logic            [7:0] first_tag;
  logic            [7:0] last_tag;
  logic                  admin_bank   [  NUM_PORTS];
  logic                  oper_valid   [  NUM_PORTS];
  logic                  oper_bank    [  NUM_PORTS];
  ets_time_t             oper_base    [  NUM_PORTS];
  int unsigned           oper_cycle   [  NUM_PORTS];
  ets_time_t             next_base    [  NUM_PORTS];
  int unsigned           next_cycle   [  NUM_PORTS];
  logic                  next_bank    [  NUM_PORTS];
  int unsigned           pair_cycle   [2*NUM_PORTS];
  logic            [7:0] list_gates   [  GCL_DEPTH];
  int unsigned           list_interval[  GCL_DEPTH];

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $error("FAIL %s", what);
    end
  endtask

  // Master time advances 2 ns a cycle, and a requested step lands in one
  // cycle. A held master lets a test set a lead exactly.
  logic   step_request;
  longint step_ns;
  logic   master_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      tm.now <= '{epoch: '0, ts: '{sec: 48'd0, ns: 30'd1000, frac: 16'd0}};
      tm.step <= 1'b0;
      tm.step_offset <= '0;
    end else if (step_request) begin
      tm.now.epoch <= tm.now.epoch + 1'b1;
      tm.now.ts <= at(64'(longint'(master_ns()) + 2 + step_ns));
      tm.step <= 1'b1;
      tm.step_offset <= '{
          negative: step_ns < 0,
          magnitude: at(64'(step_ns < 0 ? -step_ns : step_ns))
      };
    end else if (master_held) begin
      tm.step <= 1'b0;
    end else if (tm.now.ts.ns >= 30'(BILLION - 2)) begin
      tm.now.ts.ns <= tm.now.ts.ns + 30'd2 - 30'(BILLION);
      tm.now.ts.sec <= tm.now.ts.sec + 1'b1;
      tm.step <= 1'b0;
    end else begin
      tm.now.ts.ns <= tm.now.ts.ns + 30'd2;
      tm.step <= 1'b0;
    end
  end

  function automatic longint unsigned master_ns();
    return longint'(tm.now.ts.sec) * BILLION + longint'(tm.now.ts.ns);
  endfunction

  // Add a signed number of 2^-16 ns to a time
  function automatic ets_time_t time_plus(input ets_time_t base, input longint offset);
    logic [127:0] full;
    ets_time_t result;
    full = ((128'(base.sec) * BILLION + 128'(base.ns)) << 16) + 128'(base.frac) + 128'(offset);
    result.frac = full[15:0];
    result.ns = 30'((full >> 16) % BILLION);
    result.sec = 48'((full >> 16) / BILLION);
    return result;
  endfunction

  // Count preparations and reciprocal loads
  longint unsigned prep_count;
  longint unsigned load_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_count <= 0;
      load_count <= 0;
    end else begin
      if (u_dut.prep_start) prep_count <= prep_count + 1;
      if (ph.load_valid && ph.load_ready) load_count <= load_count + 1;
    end
  end

  // Step the master time by a signed number of ns
  task automatic step_master(input longint offset_ns);
    @(negedge clk);
    step_request = 1'b1;
    step_ns = offset_ns;
    @(negedge clk);
    step_request = 1'b0;
    $display("[%0d] master stepped by %0d ns into epoch %0d", cycle_count, offset_ns, tm.now.epoch);
  endtask

  // Lookup results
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
      if (gt.result_valid) begin
        if (gt.result_last ? last_queue.size() == 0 : first_queue.size() == 0) begin
          check(1'b0, "lookup result with nothing outstanding");
        end else begin
          item = gt.result_last ? last_queue.pop_front() : first_queue.pop_front();
          latency = int'(cycle_count - item.issued);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          result_count++;
          check(
              gt.result_tag == item.tag && int'(gt.result_entry) == item.entry &&
                  int'(gt.result_gate) == item.gate && int'(gt.result_kind) == item.kind &&
                  gt.result_open == item.open_time[31:0] &&
                  gt.result_close == item.close_time[31:0],
              $sformatf(
              "pair %0d class %0d point %0d: got entry %0d gate %0d kind %0d [%0d, %0d), expected entry %0d gate %0d kind %0d [%0d, %0d)",
              item.pair,
              item.cls,
              item.remainder >> 8,
              gt.result_entry,
              gt.result_gate,
              gt.result_kind,
              $signed(
                  gt.result_open
              ),
              gt.result_close,
              item.entry,
              item.gate,
              item.kind,
              item.open_time,
              item.close_time
              ));
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic expect_t predict(input int pair, input int cls, input logic [37:0] remainder,
                                      input logic [7:0] tag);
    expect_t item;
    item.pair = pair;
    item.cls = cls;
    item.remainder = remainder;
    item.tag = tag;
    item.issued = cycle_count;
    gate_model_lookup(pair, cls, 32'(remainder >> 8), item.entry, item.gate, item.kind,
                      item.open_time, item.close_time);
    return item;
  endfunction

  // Present one first-bit lookup, or a last-bit lookup in a free slot
  task automatic lookup(input int pair, input int cls, input logic [37:0] remainder,
                        input logic last);
    @(negedge clk);
    if (last) begin
      gt.last_valid = 1'b1;
      gt.last_port = pair[3:1];
      gt.last_bank = pair[0];
      gt.last_class = cls[2:0];
      gt.last_remainder = remainder;
      gt.last_tag = last_tag;
      last_queue.push_back(predict(pair, cls, remainder, last_tag));
      last_queue[$].issued = cycle_count;
      last_tag++;
      gt.first_valid = 1'b0;
    end else begin
      gt.first_valid = 1'b1;
      gt.first_port = pair[3:1];
      gt.first_bank = pair[0];
      gt.first_class = cls[2:0];
      gt.first_remainder = remainder;
      gt.first_tag = first_tag;
      first_queue.push_back(predict(pair, cls, remainder, first_tag));
      first_queue[$].issued = cycle_count;
      first_tag++;
      gt.last_valid = 1'b0;
    end
  endtask

  // Present a last-bit lookup beside a first-bit lookup, then first-bit
  // lookups alone for a few more cycles, while the last-bit lookup waits
  task automatic collide(input int pair, input int waits);
    @(negedge clk);
    check(gt.last_ready, "last-bit slot not offered before a collision");
    gt.first_valid = 1'b1;
    gt.first_port = pair[3:1];
    gt.first_bank = pair[0];
    gt.first_class = 3'($urandom_range(7, 0));
    gt.first_remainder = 38'($urandom());
    gt.first_tag = first_tag;
    first_queue.push_back(predict(pair, int'(gt.first_class), gt.first_remainder, first_tag));
    first_tag++;
    gt.last_valid = 1'b1;
    gt.last_port = pair[3:1];
    gt.last_bank = pair[0];
    gt.last_class = 3'($urandom_range(7, 0));
    gt.last_remainder = 38'($urandom());
    gt.last_tag = last_tag;
    last_queue.push_back(predict(pair, int'(gt.last_class), gt.last_remainder, last_tag));
    last_queue[$].issued = cycle_count + longint'(waits) + 1;
    last_tag++;
    for (int w = 0; w < waits; w++) begin
      @(negedge clk);
      check(!gt.last_ready, "last_ready high while a last-bit lookup waits");
      gt.last_valid = 1'b0;
      gt.first_class = 3'($urandom_range(7, 0));
      gt.first_remainder = 38'($urandom());
      gt.first_tag = first_tag;
      first_queue.push_back(predict(pair, int'(gt.first_class), gt.first_remainder, first_tag));
      first_tag++;
    end
    idle_lookups();
    check(!gt.last_ready, "last_ready high in the cycle the waiting lookup enters");
    @(negedge clk);
    check(gt.last_ready, "last_ready low after the waiting lookup entered");
  endtask

  task automatic idle_lookups();
    @(negedge clk);
    gt.first_valid = 1'b0;
    gt.last_valid  = 1'b0;
  endtask

  // Drive a classifier phase query in the same cycle as the lookup just presented
  task automatic phase_slot(input logic busy);
    ph.query_valid = busy;
    ph.query_port = 3'd3;
    ph.query_bank = oper_bank[3];
    ph.query_elapsed = {8'($urandom()), 32'($urandom()), 32'($urandom())};
    ph.query_tag = '0;
  endtask

  task automatic drain();
    idle_lookups();
    repeat (LATENCY + 4) @(negedge clk);
    check(first_queue.size() == 0 && last_queue.size() == 0, "lookups outstanding after drain");
  endtask

  // Write a list into the admin bank of a port
  task automatic write_list(input int port, input int length);
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cfg.gcl_write = 1'b1;
      cfg.gcl_port = port[2:0];
      cfg.gcl_index = i[7:0];
      cfg.gcl_gates = list_gates[i];
      cfg.gcl_interval = list_interval[i];
      gate_model_write(2 * port + int'(admin_bank[port]), i, int'(list_gates[i]), list_interval[i]);
    end
    @(negedge clk);
    cfg.gcl_write = 1'b0;
  endtask

  // Commit a schedule and check the status, switch time and switch windows
  task automatic commit(input int port, input ets_time_t base, input int unsigned numerator,
                        input int unsigned denominator, input ets_time_t change, input int length,
                        input ets_status_e expected, input string name);
    /* verilator lint_off UNUSEDSIGNAL */
    // The model returns the whole window, of which only kind and close are checked here
    int whole;
    int entry;
    int gate;
    int open_time;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned cycle;
    longint unsigned switch_sec;
    int unsigned switch_ns;
    int unsigned switch_frac;
    int new_pair;
    longint unsigned new_remainder;
    int kind;
    longint close_time;
    int started;
    longint unsigned start_cycle;
    logic held;

    @(negedge clk);
    cfg.sched[port] = '{
        base: base,
        numerator: numerator,
        denominator: denominator,
        change: change,
        length: GCL_LEN_W'(length)
    };
    cfg.sched_commit[port] = 1'b1;
    start_cycle = cycle_count;
    @(negedge clk);
    cfg.sched_commit[port] = 1'b0;
    check(gt.view[port].hold && gt.view[port].hold_from.ts == change, $sformatf(
          "%s: hold not raised at the change time", name));
    held = 1'b1;
    while (cfg.sched_status[port].busy) begin
      @(negedge clk);
      if (cfg.sched_status[port].busy && !gt.view[port].hold) held = 1'b0;
    end
    check(held || expected != ST_OK, $sformatf("%s: hold dropped during processing", name));
    check(!gt.view[port].hold, $sformatf("%s: hold not released", name));
    check(cfg.sched_status[port].status == expected, $sformatf(
          "%s: status %s, expected %s", name, cfg.sched_status[port].status.name(), expected.name()
          ));
    $display("[%0d] %s: status %s after %0d cycles", cycle_count, name,
             cfg.sched_status[port].status.name(), cycle_count - start_cycle);
    if (expected != ST_OK) return;

    cycle = gate_model_cycle(numerator, denominator, whole);
    new_pair = 2 * port + int'(admin_bank[port]);
    void'(gate_model_prepare(new_pair, length, cycle));
    pair_cycle[new_pair] = cycle;
    next_bank[port] = admin_bank[port];
    next_base[port] = base;
    next_cycle[port] = cycle;
    admin_bank[port] = !admin_bank[port];
    check(
        gt.view[port].next_valid && gt.view[port].next_cycle == CYCLE_W'(cycle) &&
            gt.view[port].next_base == base && !gt.view[port].switched,
        $sformatf("%s: next schedule not shown", name));
    check(cfg.sched_status[port].pending, $sformatf("%s: pending not shown", name));
    // The classifier takes the next bank as the one that is not the oper
    // bank, also for a port's first schedule
    check(gt.view[port].oper_bank != next_bank[port], $sformatf(
          "%s: next bank %0d shown as the oper bank", name, next_bank[port]));

    // Switch time
    gate_model_switch(int'(oper_valid[port]), 64'(oper_base[port].sec), 32'(oper_base[port].ns),
                      32'(oper_base[port].frac), oper_cycle[port], 64'(change.sec), 32'(change.ns),
                      32'(change.frac), switch_sec, switch_ns, switch_frac);
    check(
        64'(gt.view[port].t_switch.ts.sec) == switch_sec &&
            32'(gt.view[port].t_switch.ts.ns) == switch_ns &&
            32'(gt.view[port].t_switch.ts.frac) == switch_frac,
        $sformatf(
        "%s: switch time %0d.%09d+%0d, expected %0d.%09d+%0d",
        name,
        gt.view[port].t_switch.ts.sec,
        gt.view[port].t_switch.ts.ns,
        gt.view[port].t_switch.ts.frac,
        switch_sec,
        switch_ns,
        switch_frac
        ));

    // Window of every class in the new list at the switch
    started = gate_model_phase(
        64'(base.sec),
        32'(base.ns),
        32'(base.frac),
        cycle,
        switch_sec,
        switch_ns,
        switch_frac,
        new_remainder
    );
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (started == 0) begin
        check(switch_kind[port][c] == WIN_NONE, $sformatf(
              "%s: class %0d switch kind %s, expected none", name, c, switch_kind[port][c].name()));
      end else begin
        gate_model_lookup(new_pair, c, 32'(new_remainder >> 8), entry, gate, kind, open_time,
                          close_time);
        check(
            int'(switch_kind[port][c]) == kind &&
                (kind != int'(WIN_OPEN) ||
                 longint'(switch_close[port][c]) == close_time * 256 - longint'(new_remainder)),
            $sformatf(
            "%s: class %0d switch kind %s close %0d, expected kind %0d close %0d",
            name,
            c,
            switch_kind[port][c].name(),
            switch_close[port][c],
            kind,
            close_time * 256 - longint'(new_remainder)
            ));
      end
    end
  endtask

  // Move the watermark past the switch and check the latch
  task automatic latch(input logic [2:0] port, input string name);
    @(negedge clk);
    watermark[port] = gt.view[port].t_switch;
    @(negedge clk);
    @(negedge clk);
    check(
        !gt.view[port].next_valid && gt.view[port].switched && gt.view[port].oper_valid &&
            gt.view[port].oper_bank == next_bank[port] &&
            gt.view[port].oper_cycle == CYCLE_W'(next_cycle[port]) &&
            gt.view[port].oper_base == next_base[port] && cfg.sched_status[port].switched,
        $sformatf("%s: switch not latched", name));
    oper_valid[port] = 1'b1;
    oper_bank[port]  = next_bank[port];
    oper_base[port]  = next_base[port];
    oper_cycle[port] = next_cycle[port];
  endtask

  // Look up every class at every offset, one less and one more, and at random points
  task automatic sweep(input int pair, input int length, input int randoms, input string name);
    int unsigned offset;
    int unsigned cycle;
    int unsigned points[$];
    longint unsigned start_results;
    cycle  = pair_cycle[pair];
    offset = 0;
    points.push_back(0);
    points.push_back(cycle - 1);
    for (int i = 0; i < length && offset < cycle; i++) begin
      points.push_back(offset);
      if (offset > 0) points.push_back(offset - 1);
      if (offset + 1 < cycle) points.push_back(offset + 1);
      offset += list_interval[i];
    end
    for (int i = 0; i < randoms; i++) points.push_back($urandom_range(cycle - 1, 0));
    start_results = result_count;
    foreach (points[i]) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        lookup(pair, c, {points[i][29:0], 8'($urandom())}, 1'($urandom_range(3, 0) == 0));
      end
    end
    drain();
    $display("[%0d] %s: %0d lookups, %0d passed, %0d failed", cycle_count, name,
             result_count - start_results, passed, failed);
  endtask

  function automatic ets_time_t at(input longint unsigned ns);
    return '{sec: 48'(ns / BILLION), ns: 30'(ns % BILLION), frac: '0};
  endfunction

  // Fill the list buffers
  task automatic set_list(input int length, input int unsigned interval_max);
    for (int i = 0; i < GCL_DEPTH; i++) begin
      list_gates[i] = 8'($urandom());
      list_interval[i] = (i < length) ? $urandom_range(interval_max, 1) : 0;
    end
  endtask

  task automatic schedule(input int port, input int length, input int unsigned cycle,
                          input longint unsigned base_ns, input longint unsigned change_ns,
                          input string name);
    write_list(port, length);
    commit(port, at(base_ns), cycle, BILLION, at(change_ns), length, ST_OK, name);
    latch(port[2:0], name);
  endtask

  initial begin
    int pair;
    longint unsigned now_ns;
    int unsigned sum;

    passed = 0;
    failed = 0;
    result_count = 0;
    latency_min = '1;
    latency_max = 0;
    first_tag = '0;
    last_tag = 8'h80;
    step_request = 1'b0;
    master_held = 1'b0;
    step_ns = 0;
    inflight = '{default: '0};
    tm.second = 1'b0;
    ph.query_valid = 1'b0;
    gt.first_valid = 1'b0;
    gt.last_valid = 1'b0;
    cfg.gcl_write = 1'b0;
    cfg.sched_commit = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      watermark[p]  = '0;
      port_state[p] = PORT_UP;
      admin_bank[p] = 1'b0;
      oper_valid[p] = 1'b0;
      oper_bank[p]  = 1'b0;
      oper_base[p]  = '0;
      oper_cycle[p] = 1;
      cfg.sched[p]  = '0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released", cycle_count);

    // Every status code on port 1
    set_list(4, 100);
    write_list(1, 4);
    commit(1, at(0), 1, 0, at(1_000_000), 4, ST_ZERO_DENOM, "zero denominator");
    commit(1, at(0), 1, 3, at(1_000_000), 4, ST_NOT_WHOLE_NS, "one third second");
    commit(1, at(0), 2, 1, at(1_000_000), 4, ST_CYCLE_RANGE, "two seconds");
    commit(1, at(0), 0, 1, at(1_000_000), 4, ST_CYCLE_RANGE, "zero cycle");
    commit(1, at(0), 1, 1_000_000, at(1_000_000), 0, ST_LENGTH_RANGE, "length 0");
    commit(1, at(0), 1, 1_000_000, at(1_000_000), 257, ST_LENGTH_RANGE, "length 257");
    commit(1, at(0), 1, 1_000_000, at(10), 4, ST_CHANGE_PAST, "change in the past");
    commit(1, at(0), 1_000, 1, at(2_000_000), 4, ST_CYCLE_RANGE, "1000 seconds");
    commit(1, at(0), 1, 1_000_000, at(1_000_000), 4, ST_OK, "first schedule");
    commit(1, at(0), 1, 1_000_000, at(2_000_000), 4, ST_PENDING, "commit while pending");
    latch(1, "first schedule");
    sweep(2, 4, 20, "first schedule lookups");

    // Lists summing to less than, exactly and more than the cycle
    list_gates = '{default: 0};
    list_interval = '{default: 0};
    list_interval[0:3] = '{100, 200, 300, 50};
    list_gates[0:3] = '{8'h81, 8'h03, 8'h80, 8'h41};
    schedule(0, 4, 1000, 0, 1_000_000, "sum below cycle");
    sweep(0, 4, 50, "sum below cycle lookups");
    list_interval[0:3] = '{250, 250, 250, 250};
    list_gates[0:3] = '{8'h01, 8'h02, 8'h04, 8'h81};
    schedule(0, 4, 1000, 0, 3_000_000, "sum equal to cycle");
    sweep(1, 4, 50, "sum equal to cycle lookups");
    list_interval[0:4] = '{400, 400, 400, 400, 400};
    list_gates[0:4] = '{8'h0F, 8'hF0, 8'h3C, 8'hFF, 8'h00};
    schedule(0, 5, 1000, 0, 5_000_000, "sum above cycle");
    sweep(0, 5, 50, "sum above cycle lookups");

    // Always and never open classes, wrapping runs, zero-length entries
    list_interval[0:5] = '{10, 0, 20, 0, 30, 40};
    list_gates[0:5] = '{8'hA1, 8'h22, 8'hA3, 8'hA0, 8'hA5, 8'hA1};
    schedule(0, 6, 100, 0, 7_000_000, "zero-length entries");
    sweep(1, 6, 50, "zero-length entries lookups");

    // One entry
    list_interval[0] = 7;
    list_gates[0] = 8'h5A;
    schedule(0, 1, 7, 0, 9_000_000, "one entry");
    sweep(0, 1, 10, "one entry lookups");

    // Full random lists
    for (int round = 0; round < 4; round++) begin
      set_list(256, 1_000_000);
      sum = 0;
      for (int i = 0; i < 256; i++) sum += list_interval[i];
      schedule(3, 256, (round % 2 == 0) ? sum - 1_000_000 : sum + 5, longint'(round) * 1000,
               11_000_000 + longint'(round) * 2_000_000_000, $sformatf("random list %0d", round));
      sweep(6 + int'(oper_bank[3]), 256, 200, $sformatf("random list %0d lookups", round));
    end

    // Schedule change with an oper schedule, change time mid-cycle
    set_list(16, 10_000);
    schedule(4, 16, 100_000, 123, 20_000_000, "old schedule");
    set_list(12, 20_000);
    write_list(4, 12);
    commit(4, at(777), 150_000, BILLION, at(25_012_345), 12, ST_OK, "mid-cycle change");
    sweep(8 + int'(next_bank[4]), 12, 50, "new bank before the switch");
    latch(4, "mid-cycle change");

    // Case 4: class 7 always open in the old list, closed at the start of the new one
    list_interval[0:1] = '{600_000, 400_000};
    list_gates[0:1] = '{8'h80, 8'h81};
    schedule(5, 2, 1_000_000, 0, 2_000_000, "case 4 old list");
    list_interval[0:1] = '{100_000, 150_000};
    list_gates[0:1] = '{8'h01, 8'h80};
    write_list(5, 2);
    commit(5, at(0), 250_000, BILLION, at(4_500_000), 2, ST_OK, "case 4 new list");
    check(gt.view[5].t_switch.ts == at(5_000_000), "case 4: switch not at 5 ms");
    check(switch_kind[5][7] == WIN_CLOSED, "case 4: class 7 not closed at the switch");
    check(switch_kind[5][0] == WIN_OPEN && switch_close[5][0] == (REM_W + 1)'(100_000 * 256),
          "case 4: class 0 window at the switch");
    latch(5, "case 4 new list");

    // Reverse case: the new list opens class 7 at the switch for 150 us
    list_interval[0:1] = '{50_000, 200_000};
    list_gates[0:1] = '{8'h80, 8'h01};
    write_list(5, 2);
    commit(5, at(0), 250_000, BILLION, at(5_100_000), 2, ST_OK, "case 4 reverse");
    check(switch_kind[5][7] == WIN_OPEN, "case 4 reverse: class 7 not open at the switch");
    latch(5, "case 4 reverse");

    // A new base after the switch leaves the new list not yet begun
    set_list(3, 1000);
    write_list(5, 3);
    commit(5, at(900_000_000), 2_000, 1, at(6_000_000), 3, ST_CYCLE_RANGE, "cycle of 2 us in s");
    commit(5, at(900_000_000), 2, 1_000_000, at(6_000_000), 3, ST_OK, "new base later");
    latch(5, "new base later");

    // Change time a run beyond the lead, with the next old boundary 2 us later
    begin
      longint unsigned boundary_sec;
      int unsigned boundary_ns;
      /* verilator lint_off UNUSEDSIGNAL */
      // Whole-ns boundaries, so the fraction is always zero here
      int unsigned boundary_frac;
      /* verilator lint_on UNUSEDSIGNAL */
      longint unsigned boundary_at;
      now_ns = longint'(tm.now.ts.sec) * BILLION + longint'(tm.now.ts.ns);
      gate_model_switch(1, 64'(oper_base[4].sec), 32'(oper_base[4].ns), 32'(oper_base[4].frac),
                        oper_cycle[4], (now_ns + LEAD_NS + 20_000) / 64'(BILLION),
                        32'((now_ns + LEAD_NS + 20_000) % BILLION), 0, boundary_sec,
                        boundary_ns, boundary_frac);
      boundary_at = boundary_sec * BILLION + 64'(boundary_ns);
      set_list(8, 500);
      write_list(4, 8);
      while (master_ns() < boundary_at - LEAD_NS - 10_000) begin
        @(negedge clk);
      end
      now_ns = longint'(tm.now.ts.sec) * BILLION + longint'(tm.now.ts.ns);
    end
    commit(4, at(0), 2_000, BILLION, at(now_ns + LEAD_NS + 8_000), 8, ST_OK,
           "change time beyond the lead and the run");
    latch(4, "change time beyond the lead and the run");

    // Backward step after a completed change, with admin writes under lookups
    pair = 8 + int'(oper_bank[4]);
    watermark[4] = '{epoch: 4'd1, ts: at(10)};
    set_list(8, 300);
    fork
      write_list(4, 8);
      sweep(pair, 0, 200, "lookups during admin writes after a step");
    join
    check(gt.view[4].switched && gt.view[4].oper_bank == oper_bank[4] && !gt.view[4].next_valid,
          "backward step moved the bank");

    // Back-to-back first-bit lookups
    begin
      longint unsigned start_results;
      longint unsigned start_cycle;
      start_results = result_count;
      start_cycle   = cycle_count;
      for (int i = 0; i < 4000; i++) begin
        lookup(6 + int'(oper_bank[3]), $urandom_range(7, 0), 38'($urandom()), 1'b0);
      end
      drain();
      $display("[%0d] back to back: %0d lookups in %0d cycles", cycle_count,
               result_count - start_results, cycle_count - start_cycle);
    end

    // A switch time more than a second past a change time late in its second
    begin
      longint unsigned big;
      longint unsigned change_ns;
      big = (1 << 30) - 1;
      change_ns = 0;
      for (longint unsigned k = 1; k < 1000 && change_ns == 0; k++) begin
        if ((k * big + 1) % 64'(BILLION) >= 64'd926_258_178) change_ns = k * big + 1;
      end
      set_list(3, 400_000_000);
      schedule(7, 3, 32'(big), 0, 1_000_000, "cycle of 2^30 - 1 ns");
      set_list(4, 1000);
      write_list(7, 4);
      commit(7, at(0), 1_000, BILLION, at(change_ns), 4, ST_OK, "switch across two seconds");
      check(gt.view[7].t_switch.ts.sec == 48'((change_ns + big - 1) / BILLION),
            "switch time seconds");
    end

    latch(7, "switch across two seconds");

    // A port that is down switches on master time
    port_state[7] = PORT_DOWN;
    begin
      longint unsigned wait_start;
      set_list(4, 300);
      write_list(7, 4);
      now_ns = longint'(tm.now.ts.sec) * BILLION + longint'(tm.now.ts.ns);
      commit(7, at(0), 3_000, BILLION, at(now_ns + LEAD_NS + 20_000), 4, ST_OK,
             "down port change");
      wait_start = cycle_count;
      while (!gt.view[7].switched && cycle_count - wait_start < 1_000_000) @(negedge clk);
      check(gt.view[7].switched && !key_less(tm.now, gt.view[7].t_switch),
            "down port did not switch on master time");
      $display("[%0d] down port switched on master time", cycle_count);
    end
    port_state[7] = PORT_UP;

    // Fractional base and change times
    begin
      ets_time_t base_time;
      ets_time_t change_time;
      set_list(5, 20_000);
      base_time = at(345);
      base_time.frac = 16'h9A7F;
      write_list(2, 5);
      commit(2, base_time, 77_777, BILLION, at(30_000_000), 5, ST_OK, "fractional base");
      latch(2, "fractional base");
      set_list(5, 20_000);
      write_list(2, 5);
      change_time = at(30_500_001);
      change_time.frac = 16'h12C3;
      base_time.frac = 16'h0101;
      commit(2, base_time, 55_555, BILLION, change_time, 5, ST_OK, "fractional change");
      latch(2, "fractional change");
    end

    // A commit pulse while the port is busy is refused with ST_PENDING
    set_list(4, 200);
    write_list(1, 4);
    watermark[1] = tm.now;
    fork
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 4, ST_OK,
             "commit under a refused pulse");
      begin
        repeat (20) @(negedge clk);
        cfg.sched_commit[1] = 1'b1;
        @(negedge clk);
        cfg.sched_commit[1] = 1'b0;
        check(
            cfg.sched_event[1] && cfg.sched_status[1].status == ST_PENDING &&
                  cfg.sched_status[1].busy,
            "pulse while busy: no ST_PENDING event");
      end
    join
    latch(1, "commit under a refused pulse");

    // A pulse in the last cycle of a commit starts the next commit
    begin
      longint unsigned wait_start;
      @(negedge clk);
      cfg.sched[1] = '{
          base: at(0),
          numerator: 1,
          denominator: 0,
          change: at(master_ns() + 1_000_000),
          length: GCL_LEN_W'(4)
      };
      cfg.sched_commit[1] = 1'b1;
      @(negedge clk);
      cfg.sched_commit[1] = 1'b0;
      // A zero denominator is rejected in the third cycle after the pulse, so the
      // second pulse lands in that commit's last cycle
      repeat (2) @(negedge clk);
      cfg.sched[1].denominator = 1_000_000;
      cfg.sched[1].length = '0;
      cfg.sched_commit[1] = 1'b1;
      @(negedge clk);
      cfg.sched_commit[1] = 1'b0;
      check(
          cfg.sched_event[1] && cfg.sched_status[1].status == ST_ZERO_DENOM &&
                cfg.sched_status[1].busy,
          "pulse in the last cycle: first verdict or take missing");
      wait_start = cycle_count;
      while (cfg.sched_status[1].busy && cycle_count - wait_start < 1000) @(negedge clk);
      check(!cfg.sched_status[1].busy && cfg.sched_status[1].status == ST_LENGTH_RANGE,
            "pulse in the last cycle: second commit not processed");
      $display("[%0d] pulse in the last cycle of a commit: %s", cycle_count,
               cfg.sched_status[1].status.name());
    end

    // The old bank stays until no older frame of the port is in flight
    begin
      int old_pair;
      set_list(6, 900);
      write_list(1, 6);
      watermark[1] = tm.now;
      commit(1, at(0), 2, 1_000_000, at(master_ns() + 400_000), 6, ST_OK,
             "change with a frame in flight");
      inflight[1] = '1;
      latch(1, "change with a frame in flight");
      old_pair = 2 + int'(!oper_bank[1]);
      set_list(5, 300);
      write_list(1, 5);
      watermark[1] = tm.now;
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + 2_000_000), 5, ST_OK,
               "commit behind an older frame");
        begin
          sweep(old_pair, 0, 300, "old bank lookups while the next commit waits");
          check(cfg.sched_status[1].busy && gt.view[1].hold && gt.view[1].switched,
                "commit did not wait for the old bank");
          @(negedge clk);
          cfg.sched_commit[1] = 1'b1;
          @(negedge clk);
          cfg.sched_commit[1] = 1'b0;
          check(cfg.sched_event[1] && cfg.sched_status[1].status == ST_PENDING,
                "pulse while waiting for the old bank: no ST_PENDING event");
          // Frames of the new oper bank stay in flight and must not hold
          // the release
          inflight[1][!oper_bank[1]] = 1'b0;
        end
      join
      $display("[%0d] old bank released with frames of the oper bank still in flight",
               cycle_count);
      latch(1, "commit behind an older frame");
      inflight[1] = '0;
    end

    // A refused commit with new admin values leaves the commit in progress
    // on its own values, as the register block then holds the refused ones
    begin
      int old_pair;
      set_list(6, 900);
      write_list(1, 6);
      watermark[1] = tm.now;
      commit(1, at(0), 2, 1_000_000, at(master_ns() + 400_000), 6, ST_OK,
             "refused values: first change");
      inflight[1] = '1;
      latch(1, "refused values: first change");
      old_pair = 2 + int'(!oper_bank[1]);
      set_list(5, 300);
      write_list(1, 5);
      watermark[1] = tm.now;
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + 2_000_000), 5, ST_OK,
               "refused values: commit in progress");
        begin
          sweep(old_pair, 0, 100, "refused values: old bank lookups");
          check(cfg.sched_status[1].busy && gt.view[1].switched,
                "refused values: commit did not wait for the old bank");
          @(negedge clk);
          cfg.sched[1] = '{
              base: at(777),
              numerator: 3,
              denominator: 1_000_000,
              change: at(master_ns() + 5_000_000),
              length: GCL_LEN_W'(3)
          };
          cfg.sched_commit[1] = 1'b1;
          @(negedge clk);
          cfg.sched_commit[1] = 1'b0;
          check(cfg.sched_event[1] && cfg.sched_status[1].status == ST_PENDING,
                "refused values: no ST_PENDING event");
          inflight[1][!oper_bank[1]] = 1'b0;
        end
      join
      latch(1, "refused values: commit in progress");
      inflight[1] = '0;
    end

    // Steps while a change is pending
    begin
      ets_key_t switch_before;
      set_list(4, 250);
      write_list(1, 4);
      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 4, ST_OK,
             "forward step while pending");
      switch_before = gt.view[1].t_switch;
      step_master(100_000);
      @(negedge clk);
      check(
          gt.view[1].next_valid && gt.view[1].t_switch.ts == switch_before.ts &&
                gt.view[1].t_switch.epoch == tm.now.epoch,
          "forward step: switch time not moved into the new epoch");
      watermark[1] = tm.now;
      repeat (3) @(negedge clk);
      check(gt.view[1].next_valid && !gt.view[1].switched,
            "forward step: switched at the first watermark of the new epoch");
      latch(1, "forward step while pending");

      write_list(1, 4);

      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 4, ST_OK,
             "backward step while pending");
      switch_before = gt.view[1].t_switch;
      step_master(-100_000);
      @(negedge clk);
      check(gt.view[1].t_switch == ets_key_t'{epoch: tm.now.epoch, ts: switch_before.ts},
            "backward step: switch time not moved into the new epoch");
      watermark[1] = tm.now;
      repeat (3) @(negedge clk);
      check(gt.view[1].next_valid, "backward step: switched before the switch time");
      latch(1, "backward step while pending");

      // The master passed the switch time before the step, the watermark did not
      write_list(1, 4);
      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + LEAD_NS + 8_000), 4, ST_OK,
             "step after the master passed the switch");
      switch_before = gt.view[1].t_switch;
      watermark[1]  = '{epoch: tm.now.epoch, ts: at(master_ns() - 10_000)};
      while (key_less(tm.now, gt.view[1].t_switch)) @(negedge clk);
      repeat (10) @(negedge clk);
      check(gt.view[1].next_valid, "switched with the watermark behind");
      step_master(-50_000);
      @(negedge clk);
      check(gt.view[1].t_switch == switch_before && gt.view[1].next_valid,
            "passed switch time moved by the step");
      watermark[1] = tm.now;
      repeat (3) @(negedge clk);
      check(gt.view[1].switched && !gt.view[1].next_valid,
            "passed switch time: no switch at the first watermark of the new epoch");
      latch(1, "step after the master passed the switch");
    end

    // A commit picked in the cycle its port switches waits for the old bank
    begin
      set_list(4, 250);
      write_list(1, 4);
      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 500_000), 4, ST_OK, "change before a pick");
      inflight[1] = '1;
      write_list(1, 4);
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + 2_000_000), 4, ST_OK,
               "commit picked as its port switches");
        begin
          wait (cfg.sched_commit[1]);
          @(negedge clk);
          watermark[1] = gt.view[1].t_switch;
          @(negedge clk);
          check(gt.view[1].switched, "pick at the switch: switch not latched");
          oper_valid[1] = 1'b1;
          oper_bank[1]  = next_bank[1];
          oper_base[1]  = next_base[1];
          oper_cycle[1] = next_cycle[1];
          repeat (200) @(negedge clk);
          check(cfg.sched_status[1].busy && !ph.load_valid,
                "pick at the switch: commit went on while a frame was in flight");
          inflight[1] = '0;
        end
      join
      latch(1, "commit picked as its port switches");
    end

    // Steps while a commit waits for the old bank
    begin
      ets_time_t       hold_before;
      longint unsigned change_ns;
      set_list(4, 250);
      write_list(1, 4);
      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 500_000), 4, ST_OK, "change before a wait");
      inflight[1] = '1;
      latch(1, "change before a wait");
      write_list(1, 4);
      watermark[1] = tm.now;
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + 2_000_000), 4, ST_OK,
               "step while a commit waits");
        begin
          repeat (100) @(negedge clk);
          hold_before = gt.view[1].hold_from.ts;
          step_master(250_000);
          @(negedge clk);
          check(gt.view[1].hold && gt.view[1].hold_from == ets_key_t
'{epoch: tm.now.epoch, ts: hold_before},
                "step while waiting: hold time not moved into the new epoch");
          inflight[1] = '0;
        end
      join
      check(gt.view[1].t_switch.epoch == tm.now.epoch,
            "step while waiting: switch time not in the new epoch");
      inflight[1] = '1;
      latch(1, "step while a commit waits");

      // A forward step over the change time while the commit waits for the
      // old bank ends it at once
      write_list(1, 4);
      watermark[1] = tm.now;
      begin
        longint unsigned step_cycle;
        fork
          commit(1, at(0), 1, 1_000, at(master_ns() + LEAD_NS + 200_000), 4, ST_CHANGE_NEAR,
                 "step over the change time while waiting");
          begin
            repeat (100) @(negedge clk);
            step_cycle = cycle_count;
            step_master(1_000_000);
          end
        join
        check(cycle_count - step_cycle <= 10 && !gt.view[1].next_valid && gt.view[1].switched,
              "step over the change time: not ended within 10 cycles, or a schedule shown");
        $display("[%0d] step over the change time: ended %0d cycles after the step", cycle_count,
                 cycle_count - step_cycle);
      end

      // A forward step that leaves the change time ahead, but within the lead
      write_list(1, 4);
      watermark[1] = tm.now;
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + LEAD_NS + 200_000), 4,
               ST_CHANGE_NEAR, "step into the lead while waiting");
        begin
          repeat (100) @(negedge clk);
          step_master(250_000);
          @(negedge clk);
          check(key_less(tm.now, gt.view[1].hold_from),
                "step into the lead: change time not left ahead of the master");
        end
      join
      check(!gt.view[1].next_valid && !gt.view[1].hold, "step into the lead: schedule shown");

      // A backward step while waiting lengthens the lead
      write_list(1, 4);
      watermark[1] = tm.now;
      change_ns = master_ns() + LEAD_NS + 1_000;
      fork
        commit(1, at(0), 1, 1_000_000, at(change_ns), 4, ST_OK, "backward step while waiting");
        begin
          repeat (100) @(negedge clk);
          step_master(-100_000);
          // The lead of 1 us would have run out by now without the step
          repeat (1_000) @(negedge clk);
          check(cfg.sched_status[1].busy && gt.view[1].hold,
                "backward step while waiting: commit ended");
          inflight[1] = '0;
        end
      join
      check(gt.view[1].t_switch.epoch == tm.now.epoch && key_less(tm.now, gt.view[1].t_switch),
            "backward step while waiting: switch time not ahead in the new epoch");
      latch(1, "backward step while waiting");
      sweep(2 + int'(oper_bank[1]), 4, 20, "lookups after a backward step while waiting");

      // A step over the change time while the list is prepared
      set_list(5, 300);
      write_list(1, 5);
      watermark[1] = tm.now;
      fork
        commit(1, at(0), 1, 1_000_000, at(master_ns() + LEAD_NS + 300_000), 5,
               ST_CHANGE_NEAR, "step over the change time in preparation");
        begin
          repeat (500) @(negedge clk);
          check(u_dut.prep_busy, "step in preparation: list not under preparation");
          step_master(400_000);
        end
      join
      check(!u_dut.prep_busy && !gt.view[1].next_valid,
            "step in preparation: preparation left running or schedule shown");
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 5, ST_OK,
             "commit after a late refusal");
      latch(1, "commit after a late refusal");
      sweep(2 + int'(oper_bank[1]), 5, 50, "lookups after a late refusal");
    end

    // Seventeen backward steps across a pending change, one more than the
    // epochs, leave the switch time ahead, so every step carries it
    begin
      ets_time_t switch_at;
      logic      switch_kept;
      set_list(4, 250);
      write_list(1, 4);
      watermark[1] = tm.now;
      commit(1, at(0), 1, 1_000_000, at(master_ns() + 2_000_000), 4, ST_OK,
             "17 steps before the switch");
      switch_kept = 1'b1;
      for (int i = 0; i < 17; i++) begin
        switch_at = gt.view[1].t_switch.ts;
        step_master(-1_000);
        @(negedge clk);
        watermark[1] = tm.now;
        if (gt.view[1].t_switch != ets_key_t'{epoch: tm.now.epoch, ts: switch_at}) begin
          switch_kept = 1'b0;
        end
        repeat (2) @(negedge clk);
        if (!gt.view[1].next_valid) switch_kept = 1'b0;
      end
      check(switch_kept, "17 steps before the switch: switch time not carried, or switched early");
      inflight[1] = '1;
      latch(1, "17 steps before the switch");
      inflight[1] = '0;
      $display("[%0d] 17 steps before the switch: epoch %0d, switch latched", cycle_count,
               tm.now.epoch);
    end

    // Lead at the pulse, with the master held still a little less than the
    // lead before a second, so that the lead carries into the seconds
    begin
      ets_time_t       change_time;
      longint unsigned prep_before;
      longint unsigned load_before;
      set_list(4, 250);
      write_list(1, 4);
      watermark[1] = tm.now;
      step_master(longint'(BILLION) - longint'(master_ns() % 64'(BILLION)) - 40_000);
      master_held = 1'b1;
      @(negedge clk);
      prep_before = prep_count;
      load_before = load_count;
      change_time = time_plus(tm.now.ts, longint'(CHANGE_LEAD_NS) * 65536 - 1);
      commit(1, at(0), 1, 1_000_000, change_time, 4, ST_CHANGE_NEAR,
             "lead 2^-16 ns short at the pulse");
      check(prep_count == prep_before && load_count == load_before,
            "lead short at the pulse: list prepared or reciprocal loaded");
      commit(1, at(0), 2, 1, change_time, 4, ST_CYCLE_RANGE, "short lead and a cycle of 2 s");
      commit(1, at(0), 1, 1_000_000, at(10), 4, ST_CHANGE_PAST, "change time past at the pulse");
      change_time = time_plus(tm.now.ts, longint'(CHANGE_LEAD_NS) * 65536);
      check(change_time.sec == tm.now.ts.sec + 1, "lead at the pulse: lead does not cross a second");
      commit(1, at(0), 1, 1_000_000, change_time, 4, ST_OK, "lead exactly at the pulse");
      master_held = 1'b0;
      latch(1, "lead exactly at the pulse");
    end

    // The lead runs out while a commit waits behind another port's commit
    begin
      longint unsigned change_ns;
      longint unsigned out_ns;
      set_list(256, 5_000);
      write_list(0, 256);
      set_list(4, 250);
      write_list(2, 4);
      watermark[0] = tm.now;
      watermark[2] = tm.now;
      fork
        commit(0, at(0), 2, 1_000, at(master_ns() + 1_000_000), 256, ST_OK,
               "commit ahead of a short lead");
        begin
          repeat (20) @(negedge clk);
          change_ns = master_ns() + 2 + LEAD_NS + 1_000;
          out_ns = change_ns - LEAD_NS;
          commit(2, at(0), 1, 1_000_000, at(change_ns), 4, ST_CHANGE_NEAR,
                 "lead runs out behind another port");
          check(cfg.sched_status[0].busy, "lead behind another port: other commit not running");
          check(master_ns() >= out_ns && master_ns() - out_ns <= 20,
                $sformatf("lead behind another port: ended %0d ns after the lead ran out",
                          longint'(master_ns()) - longint'(out_ns)));
          $display("[%0d] lead behind another port: ended %0d ns after the lead ran out",
                   cycle_count, longint'(master_ns()) - longint'(out_ns));
        end
      join
      latch(0, "commit ahead of a short lead");
      commit(2, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 4, ST_OK,
             "commit after a lead ran out");
      latch(2, "commit after a lead ran out");
      sweep(4 + int'(oper_bank[2]), 4, 20, "lookups after a lead ran out");
    end

    // The lead runs out while a commit waits for its old bank
    begin
      longint unsigned change_ns;
      longint unsigned out_ns;
      set_list(4, 250);
      write_list(2, 4);
      watermark[2] = tm.now;
      commit(2, at(0), 1, 1_000_000, at(master_ns() + 500_000), 4, ST_OK, "change before a lead");
      inflight[2] = '1;
      latch(2, "change before a lead");
      write_list(2, 4);
      change_ns = master_ns() + 2 + LEAD_NS + 1_000;
      out_ns = change_ns - LEAD_NS;
      commit(2, at(0), 1, 1_000_000, at(change_ns), 4, ST_CHANGE_NEAR,
             "lead runs out waiting for the old bank");
      check(master_ns() >= out_ns && master_ns() - out_ns <= 20 && gt.view[2].switched,
            $sformatf("lead waiting for the old bank: ended %0d ns after the lead ran out",
                      longint'(master_ns()) - longint'(out_ns)));
      inflight[2] = '0;
      commit(2, at(0), 1, 1_000_000, at(master_ns() + 1_000_000), 4, ST_OK,
             "commit after waiting out a lead");
      latch(2, "commit after waiting out a lead");
      sweep(4 + int'(oper_bank[2]), 4, 20, "lookups after waiting out a lead");
    end

    // The lead runs out at every point of a commit's run
    begin
      longint unsigned change_ns;
      longint signed   late;
      longint signed   late_most;
      longint signed   hold_late;
      int unsigned     near_count;
      int unsigned     ok_count;
      ets_status_e     status;
      late_most  = 0;
      near_count = 0;
      ok_count   = 0;
      set_list(256, 5_000);
      for (int extra = 20; extra <= 5_500; extra += (extra < 4_500 ? 500 : 20)) begin
        write_list(3, 256);
        watermark[3] = tm.now;
        @(negedge clk);
        change_ns = master_ns() + 2 + LEAD_NS + longint'(extra);
        cfg.sched[3] = '{
            base: at(0),
            numerator: 2,
            denominator: 1_000,
            change: at(change_ns),
            length: GCL_LEN_W'(256)
        };
        cfg.sched_commit[3] = 1'b1;
        @(negedge clk);
        cfg.sched_commit[3] = 1'b0;
        hold_late = -1;
        while (cfg.sched_status[3].busy) begin
          @(negedge clk);
          if (!gt.view[3].hold && hold_late < 0) begin
            hold_late = longint'(master_ns()) - longint'(change_ns - LEAD_NS);
          end
        end
        status = cfg.sched_status[3].status;
        late = longint'(master_ns()) - longint'(change_ns - LEAD_NS);
        if (status == ST_OK) begin
          ok_count++;
          check(late <= 16, $sformatf("lead %0d ns over: shown %0d ns after the lead ran out",
                                      extra, late));
          void'(gate_model_prepare(6 + int'(admin_bank[3]), 256, 2_000_000));
          pair_cycle[6+int'(admin_bank[3])] = 2_000_000;
          next_bank[3] = admin_bank[3];
          next_base[3] = at(0);
          next_cycle[3] = 2_000_000;
          admin_bank[3] = !admin_bank[3];
          latch(3, $sformatf("lead %0d ns over", extra));
        end else begin
          near_count++;
          check(status == ST_CHANGE_NEAR && late >= 0 && !gt.view[3].next_valid,
                $sformatf("lead %0d ns over: status %s %0d ns after the lead ran out", extra,
                          status.name(), late));
          check(hold_late >= 0 && hold_late <= 16, $sformatf(
                "lead %0d ns over: hold fell %0d ns after the lead ran out", extra, hold_late));
          if (extra > 200 && late > late_most) late_most = late;
          $display("[%0d] lead %0d ns over: hold fell %0d ns and the commit ended %0d ns after the lead ran out",
                   cycle_count, extra, hold_late, late);
        end
      end
      check(near_count > 0 && ok_count > 0, "lead sweep: one outcome never seen");
      $display("[%0d] lead sweep: %0d refused, %0d accepted, refused at most %0d ns late",
               cycle_count, near_count, ok_count, late_most);
      sweep(6 + int'(oper_bank[3]), 256, 100, "lookups after the lead sweep");
    end

    // A saturated classifier delays the controller, which finishes once slots free up
    set_list(4, 2_000);
    write_list(0, 4);
    fork
      commit(0, at(0), 8_000, BILLION, at(master_ns() + 4_000_000), 4, ST_OK,
             "commit under a saturated classifier");
      begin
        longint unsigned free_start;
        for (int i = 0; i < 20_000; i++) begin
          lookup(6 + int'(oper_bank[3]), $urandom_range(7, 0), 38'($urandom()), 1'b0);
          phase_slot(1'b1);
        end
        check(cfg.sched_status[0].busy, "commit finished with no free slot");
        free_start = cycle_count;
        while (cfg.sched_status[0].busy) begin
          if ($urandom_range(99, 0) < 45) begin
            lookup(6 + int'(oper_bank[3]), $urandom_range(7, 0), 38'($urandom()), 1'b0);
            phase_slot(1'b1);
          end else begin
            idle_lookups();
            phase_slot(1'b0);
          end
        end
        phase_slot(1'b0);
        drain();
        $display("[%0d] commit finished %0d cycles after the load fell to 45 percent", cycle_count,
                 cycle_count - free_start);
      end
    join
    latch(0, "commit under a saturated classifier");

    // Reset in the middle of a commit and of lookups
    set_list(6, 1000);
    write_list(2, 6);
    @(negedge clk);
    cfg.sched[2] = '{
        base: at(0),
        numerator: 5_000,
        denominator: BILLION,
        change: at(64'd3_000_000_000),
        length: GCL_LEN_W'(6)
    };
    cfg.sched_commit[2] = 1'b1;
    @(negedge clk);
    cfg.sched_commit[2] = 1'b0;
    for (int i = 0; i < 300; i++) begin
      lookup(6 + int'(oper_bank[3]), $urandom_range(7, 0), 38'($urandom()), 1'($urandom_range(1, 0
             )));
    end
    idle_lookups();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    first_queue.delete();
    last_queue.delete();
    check(
        !gt.result_valid && !cfg.sched_status[2].busy && !gt.view[2].hold &&
            !gt.view[3].oper_valid && !gt.view[3].next_valid && !ph.load_valid &&
            !ph.ctl_valid,
        "outputs not idle in reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      admin_bank[p] = 1'b0;
      oper_valid[p] = 1'b0;
      oper_bank[p]  = 1'b0;
      oper_base[p]  = '0;
      oper_cycle[p] = 1;
      watermark[p]  = '0;
    end
    rst_n = 1'b1;
    $display("[%0d] reset released in mid-commit", cycle_count);
    set_list(5, 400);
    write_list(6, 5);
    commit(6, at(0), 1_000, BILLION, at(5_000_000), 5, ST_OK, "commit after reset");
    latch(6, "commit after reset");
    sweep(12, 5, 50, "lookups after reset");

    // Last-bit lookups beside first-bit lookups wait for a free cycle
    $display("[%0d] last-bit lookups beside first-bit lookups", cycle_count);
    for (int waits = 0; waits < 4; waits++) collide(12, waits);
    for (int i = 0; i < 40; i++) begin
      lookup(12, $urandom_range(7, 0), 38'($urandom()), 1'($urandom_range(1, 0)));
    end
    collide(12, 2);
    drain();

    // The checker's pattern: a first-bit or a last-bit lookup in a cycle,
    // never both, so a last-bit lookup never waits. A saturated classifier
    // delays a commit, which finishes once slots free up.
    $display("[%0d] first-bit and last-bit lookups in turn, beside a commit", cycle_count);
    set_list(4, 2_000);
    write_list(0, 4);
    fork
      commit(0, at(0), 8_000, BILLION, at(master_ns() + 4_000_000), 4, ST_OK,
             "commit beside first-bit and last-bit lookups");
      begin
        int   last_lookups;
        int   last_not_ready;
        logic last;
        last_lookups   = 0;
        last_not_ready = 0;
        for (int i = 0; i < 2_000; i++) begin
          last = 1'($urandom_range(1, 0));
          if (last && !gt.last_ready) last_not_ready++;
          last_lookups += int'(last);
          lookup(12, $urandom_range(7, 0), 38'($urandom()), last);
          phase_slot(1'b1);
        end
        check(cfg.sched_status[0].busy, "commit finished with no free slot");
        while (cfg.sched_status[0].busy) begin
          if ($urandom_range(99, 0) < 45) begin
            last = 1'($urandom_range(1, 0));
            if (last && !gt.last_ready) last_not_ready++;
            last_lookups += int'(last);
            lookup(12, $urandom_range(7, 0), 38'($urandom()), last);
            phase_slot(1'b1);
          end else begin
            idle_lookups();
            phase_slot(1'b0);
          end
        end
        phase_slot(1'b0);
        drain();
        check(last_not_ready == 0, "last_ready low for a last-bit lookup in a free cycle");
        $display("[%0d] %0d last-bit lookups, %0d met last_ready low", cycle_count, last_lookups,
                 last_not_ready);
      end
    join
    latch(0, "commit beside first-bit and last-bit lookups");

    $display("latency: min %0d, max %0d cycles", latency_min, latency_max);
    check(latency_min == latency_max, "latency is not fixed");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gate failed");
    $finish;
  end

endmodule
