// Random top-level tests

localparam int RANDOM_TRAFFIC_PS = 250_000_000;
localparam int RANDOM_ERROR_PERCENT = 10;

// Build one frame of the given length with a random header and a good FCS
function automatic ets_frame random_frame(int port, int length);
  ets_frame frame = new();
  byte unsigned bytes[$];
  logic [15:0] push_word;
  int header = $urandom_range(5);
  int tags = $urandom_range(3) == 0 ? 2 : $urandom_range(1);
  frame.port = port;
  frame.start_lane = $urandom_range(7);
  frame.idle_bytes = 5 + $urandom_range(35);

  // Take addresses, then zero to two tags
  bytes.push_back(8'h02);
  repeat (5) bytes.push_back(8'($urandom));
  bytes.push_back(8'h02);
  bytes.push_back(8'(port));
  repeat (4) bytes.push_back(8'($urandom));
  for (int t = 0; t < tags; t++) begin
    push_word = t == 0 && tags == 2 ? 16'h88A8 : 16'h8100;
    bytes.push_back(push_word[15:8]);
    bytes.push_back(push_word[7:0]);
    push_word = $urandom_range(16'hFFFF);
    bytes.push_back(push_word[15:8]);
    bytes.push_back(push_word[7:0]);
  end

  // Add a header of a random kind
  case (header)
    0, 1: begin
      int protocol = header == 0 ? 17 : 6;
      push_word = 16'h0800;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h45);
      repeat (5) bytes.push_back(8'($urandom));
      push_word = $urandom_range(3) == 0 ? 16'h2000 : 16'h0000;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h40);
      bytes.push_back(8'(protocol));
      repeat (10) bytes.push_back(8'($urandom));
      push_word = $urandom_range(1) ? 319 : $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      push_word = $urandom_range(1) ? 319 : $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      repeat (4) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(15)));
    end
    2: begin
      push_word = 16'h86DD;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'h60);
      repeat (5) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(1) ? 17 : 6));
      repeat (33) bytes.push_back(8'($urandom));
      push_word = 319;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      push_word = 319;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      repeat (4) bytes.push_back(8'($urandom));
      bytes.push_back(8'($urandom_range(15)));
    end
    3: begin
      push_word = 16'h88F7;
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
      bytes.push_back(8'($urandom_range(15)));
    end
    default: begin
      push_word = $urandom_range(16'hFFFF);
      bytes.push_back(push_word[15:8]);
      bytes.push_back(push_word[7:0]);
    end
  endcase

  // Fill to the length less the FCS and append it
  if (bytes.size() > length - 4) bytes = bytes[0:length-5];
  while (bytes.size() < length - 4) bytes.push_back(8'($urandom));
  ets_dpi_frame_clear();
  foreach (bytes[i]) ets_dpi_frame_push(bytes[i]);
  begin
    int unsigned fcs = ets_dpi_frame_fcs();
    for (int b = 0; b < 4; b++) bytes.push_back(8'(fcs >> (8 * b)));
  end
  frame.bytes = bytes;
  return frame;
endfunction

// Frame length: mostly short, some up to 1,518 bytes, a few jumbo frames
function automatic int random_length();
  int pick = $urandom_range(99);
  if (pick < 60) return 64 + $urandom_range(136);
  if (pick < 90) return 201 + $urandom_range(1317);
  return 1519 + $urandom_range(7481);
endfunction

int unsigned random_guard[NUM_PORTS][NUM_CLASSES];

// A random list for one port, loaded without waiting for the switch; new guard bands with the first
task automatic random_schedule(int port, ets_time_t change, output bit ok);
  logic [7:0] gates[$];
  int unsigned intervals[$];
  int unsigned cycle = 0;
  int length = 1 + $urandom_range(5);
  bit first = change == '0;
  ets_time_t zero = '0;
  for (int i = 0; i < length; i++) begin
    gates.push_back(8'($urandom));
    intervals.push_back(500 + $urandom_range(30_000));
    cycle += intervals[i];
  end

  // Clip or stretch the cycle against the list now and then
  case ($urandom_range(3))
    0: cycle = cycle - cycle / 4;
    1: cycle = cycle + 1_000 + $urandom_range(5_000);
    default: ;
  endcase
  $display("[%0t] port %0d: %0d entries, cycle %0d ns%s", $time, port, length, cycle,
           first ? "" : ", changed under traffic");
  load_schedule(port, gates, intervals, cycle, 1_000_000_000, zero, change, ok, 0);

  // Give the model the guard bands again, since a load clears them there
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (first) random_guard[port][c] = $urandom_range(3) == 0 ? 0 : $urandom_range(400);
    ets_dpi_check_cfg(port, pcs[port].byte_time, c, random_guard[port][c]);
  end
  if (!first) return;
  host.set(host.port_reg(port, "PORT_GUARD_01"),
           random_guard[port][0] | (random_guard[port][1] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_23"),
           random_guard[port][2] | (random_guard[port][3] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_45"),
           random_guard[port][4] | (random_guard[port][5] << 16), ok);
  host.set(host.port_reg(port, "PORT_GUARD_67"),
           random_guard[port][6] | (random_guard[port][7] << 16), ok);
  host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
endtask

// A random default PCP, class map and key mode, sent at a new activation
task automatic random_port_fields(int port, output bit ok);
  logic [23:0] pcp_class;
  for (int pcp = 0; pcp < 8; pcp++) pcp_class[3*pcp+:3] = 3'($urandom_range(7));
  parser_configure(port, $urandom_range(7), pcp_class, 1'($urandom_range(1)), ok);
endtask

// Eight ports at random rates, sizes, errors, schedules and host-memory timing
task automatic test_random();
  bit ok;
  logic [NUM_PORTS-1:0] gigabit = '0;
  logic [NUM_PORTS-1:0] scheduled = '0;
  int snap = 64 + $urandom_range(192);
  int frames_sent = 0;
  int errors_sent = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    gigabit[p] = $urandom_range(2) == 0;
    scheduled[p] = $urandom_range(4) != 0;
  end
  memory.delay_max_ps = longint'($urandom_range(1000)) * 1000;
  memory.aw_ready_percent = 30 + $urandom_range(70);
  memory.w_ready_percent = 30 + $urandom_range(70);
  $display("[%0t] random: 1 Gb/s ports %b, scheduled %b, snap %0d, responses up to %0d ns, ready %0d%% and %0d%%",
           $time, gigabit, scheduled, snap, memory.delay_max_ps / 1000, memory.aw_ready_percent,
           memory.w_ready_percent);
  bring_up(8'hFF, gigabit, snap, ok);
  if (!ok) return;
  for (int p = 0; p < NUM_PORTS; p++) begin
    random_port_fields(p, ok);
    expect_true(ok, $sformatf("port %0d: default PCP %0d, class map %06o", p,
                              board.default_pcp[p], board.pcp_class[p]));
    if (!ok) return;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!scheduled[p]) continue;
    random_schedule(p, '0, ok);
    if (!ok) return;
  end

  // Measure timestamps once the loops have run 50 us past lock
  repeat (26_650) @(posedge core_clk);
  foreach (board.check_time[p]) board.check_time[p] = 1;

  // Queue a traffic time's worth of frames on every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint budget_ps = RANDOM_TRAFFIC_PS;
    while (budget_ps > 0) begin
      ets_frame frame = random_frame(p, random_length());
      if ($urandom_range(99) < RANDOM_ERROR_PERCENT) begin
        case ($urandom_range(gigabit[p] ? 3 : 4))
          0: frame.error = ERR_BAD_CRC;
          1: frame.error = ERR_CODE;
          2: frame.error = ERR_RUNT;
          3: frame.error = ERR_NO_TERMINATE;
          default: frame.error = ERR_JABBER;
        endcase
        errors_sent++;
      end
      frame.index = frames_sent++;
      budget_ps -= longint'(frame.length() + 20 + frame.idle_bytes) * pcs[p].byte_time * 1000 / 65536;
      board.add(frame);
      pcs[p].to_send.put(frame);
    end
  end
  $display("[%0t] random: %0d frames queued, %0d with errors", $time, frames_sent, errors_sent);

  // Read the rings while the traffic runs, and change one port's list in the middle of it
  fork
    wait_sent(3_000_000, ok);
    drain_rings(3_000_000);
    begin
      int port = $urandom_range(NUM_PORTS - 1);
      bit change_ok;
      ets_time_t change;
      repeat (20_000 + $urandom_range(20_000)) @(posedge core_clk);
      if (scheduled[port]) begin
        change_ahead(20_000 + $urandom_range(50_000), change, change_ok);
        change.ns = change.ns + 30'($urandom_range(999));
        random_schedule(port, change, change_ok);
      end
    end
  join
  settle("random traffic on eight ports, every record against the model");
  $display("[%0t] random: %0d frames lost and counted", $time, board.frames_lost);
endtask

// Run the test called name if this group has it
task automatic run_tests_random(string name, inout bit found);
  found = 1'b1;
  case (name)
    "random": test_random();
    default: found = 1'b0;
  endcase
endtask
