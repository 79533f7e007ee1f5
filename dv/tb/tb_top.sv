// Top-level testbench

`timescale 1ps / 1ps

module tb_top;
  import ets_pkg::*;
  import ets_tb_pkg::*;

  localparam longint CAPTURE_BASE = 64'h0000_0001_0000_0000;
  localparam longint VIOLATION_BASE = 64'h0000_0002_0000_0000;
  localparam int CAPTURE_SIZE_LOG2 = 20;
  localparam int VIOLATION_SIZE_LOG2 = 16;
  localparam int ALARM_LIMIT_CYCLES = 64;

  // Change time of a commit that must be accepted, and the processing time it
  // allows for. A single commit takes about 2,630 core cycles (4.9 us).
  localparam int unsigned COMMIT_AHEAD_NS = CHANGE_LEAD_NS + 12_000;
  localparam int unsigned COMMIT_ALLOWANCE_NS = 8_000;
  localparam longint COMMIT_WRITE_NS = 200;

  // Clocks, resets and taps
  logic core_clk;
  logic core_rst_n;
  logic [NUM_PORTS-1:0] rx_clk;
  logic [NUM_PORTS-1:0] rx_rst_n;
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0][XGMII_W-1:0] rx_data;
  logic [NUM_PORTS-1:0][XGMII_CTRL_W-1:0] rx_ctrl;
  logic pps_in;
  logic pps_out;
  logic irq;
  logic [NUM_PORTS-1:0] alarm;
  localparam longint RX_PPM_TABLE[8] = '{-100, -61, -24, 0, 13, 42, 77, 100};
  longint rx_ppm[NUM_PORTS];
  bit rx_clock_stopped[NUM_PORTS];
  longint core_cycles;
  longint master_zero_ps;
  int master_zero_cycles;
  int jabber_limit = 9600;

  ets_tb_axil_if axil (.clk(core_clk));
  ets_tb_axi_if axi (.clk(core_clk));
  virtual ets_tb_rx_if rx[NUM_PORTS];

  assign axil.rst_n = core_rst_n;
  assign axi.rst_n  = core_rst_n;

  // Generate the core clock at 533 MHz without drift
  initial begin
    automatic longint edge_count = 0;
    core_clk = 1'b0;
    forever begin
      edge_count++;
      #((edge_count * CORE_HALF_PERIOD_AS + 500_000) / 1_000_000 - $time);
      core_clk = ~core_clk;
    end
  end

  always @(posedge core_clk) core_cycles <= core_cycles + 1;

  // Generate each receive clock at its own offset and phase
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    ets_tb_rx_if tap (.clk(rx_clk[p]));
    assign tap.rst_n   = rx_rst_n[p];
    assign rx_valid[p] = tap.valid;
    assign rx_data[p]  = tap.data;
    assign rx_ctrl[p]  = tap.ctrl;
    initial begin
      automatic longint half_fs;
      automatic longint start_fs = 500_000 + 811_000 * p;
      automatic longint edge_count = 0;
      rx[p] = tap;
      rx_ppm[p] = RX_PPM_TABLE[p];
      rx_clk[p] = 1'b0;
      forever begin
        half_fs = RX_HALF_PERIOD_FS + (RX_HALF_PERIOD_FS * rx_ppm[p]) / 1_000_000;
        #((start_fs + edge_count * half_fs + 500) / 1000 - $time);
        // Hold the clock low while stopped, then restart its edge count from now
        if (rx_clock_stopped[p] && rx_clk[p] == 1'b0) begin
          wait (!rx_clock_stopped[p]);
          start_fs = longint'($time) * 1000 + half_fs - edge_count * half_fs;
          continue;
        end
        rx_clk[p] = ~rx_clk[p];
        edge_count++;
      end
    end
  end

  // Block under test
  ets_top dut (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .rx_clk(rx_clk),
      .rx_rst_n(rx_rst_n),
      .rx_valid(rx_valid),
      .rx_data(rx_data),
      .rx_ctrl(rx_ctrl),
      .pps_in(pps_in),
      .pps_out(pps_out),
      .irq(irq),
      .alarm(alarm),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot(axi.awprot),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready)
  );

  // Test plan cover points
  ets_tb_cover tb_cover (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .rx_clk(rx_clk),
      .rx_rst_n(rx_rst_n),
      .rx_valid(rx_valid),
      .rx_data(rx_data),
      .rx_ctrl(rx_ctrl),
      .pps_in(pps_in),
      .pps_out(pps_out),
      .irq(irq),
      .alarm(alarm),
      .jabber_limit(jabber_limit),
      .axil(axil),
      .axi(axi)
  );

  // No output handshake while the core is in reset
  // Outputs are defined from the first clock edge with reset asserted on
  bit core_reset_seen;
  logic [7:0] handshake_outputs;
  always @(posedge core_clk) core_reset_seen <= core_reset_seen === 1'b1 || !core_rst_n;
  assign handshake_outputs = {
    axil.awready,
    axil.wready,
    axil.arready,
    axil.bvalid,
    axil.rvalid,
    axi.awvalid,
    axi.wvalid,
    axi.bready
  };

  // No output handshake while the core is in reset
  property quiet_in_reset;
    @(posedge core_clk) !core_rst_n && core_reset_seen === 1'b1 |-> handshake_outputs == '0;
  endproperty
  assert property (quiet_in_reset)
  else
    fail($sformatf(
         "AXI outputs high during core reset (awready wready arready bvalid rvalid awvalid wvalid bready): %b",
         $sampled(
             handshake_outputs
         )
         ));

  // Environment
  ets_pcs_model pcs[NUM_PORTS];
  ets_axil_driver bus;
  ets_regmap map;
  ets_host host;
  ets_axi_memory memory;
  ets_scoreboard board;
  ets_ring_reader capture_ring;
  ets_ring_reader violation_ring;
  string cases;
  string test_name;
  string dump_path;

  // Alarm latency per port, from the time each line rises
  longint alarm_rise_ps[NUM_PORTS];
  logic [NUM_PORTS-1:0] alarm_before;
  always @(alarm) begin
    for (int p = 0; p < NUM_PORTS; p++)
    if (alarm[p] === 1'b1 && alarm_before[p] !== 1'b1) alarm_rise_ps[p] = $time;
    alarm_before = alarm;
  end

  // Target 4 limit in ps. Clock edges are rounded to whole ps, so 64 core
  // periods are rounded up to the next ps.
  localparam longint CORE_PERIOD_AS = 2 * CORE_HALF_PERIOD_AS;
  localparam longint ALARM_LIMIT_PS = (ALARM_LIMIT_CYCLES * CORE_PERIOD_AS + 999_999) / 1_000_000;

  function automatic real alarm_cycles(longint latency_ps);
    return real'(latency_ps) * 1.0e6 / real'(CORE_PERIOD_AS);
  endfunction

  // Latency from the edge that sampled the last byte, or -1 without a rise
  function automatic longint alarm_latency_ps(int port, longint rise_before, longint last_sim_ps);
    return alarm_rise_ps[port] == rise_before ? -1 : alarm_rise_ps[port] - last_sim_ps;
  endfunction

  function automatic bit alarm_late(longint latency_ps);
    return latency_ps < 0 || latency_ps > ALARM_LIMIT_PS;
  endfunction

  function automatic string alarm_text(longint latency_ps);
    if (latency_ps < 0) return "no alarm";
    return $sformatf("alarm %.1f cycles (%0d ps)", alarm_cycles(latency_ps), latency_ps);
  endfunction

  // Resets
  task automatic reset_core(int cycles);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (cycles) @(posedge core_clk);
    core_rst_n <= 1'b1;

    // Master time is 0 when the released reset reaches the time base
    master_zero_ps = $time + longint'(master_zero_cycles) * 1876;
    foreach (pcs[p]) begin
      pcs[p].zero_ps = master_zero_ps;
      pcs[p].zero_known = 1;
    end
    capture_ring   = null;
    violation_ring = null;
  endtask

  task automatic reset_rx(int port, int cycles);
    @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b0;
    repeat (cycles) @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b1;
  endtask

  // Register setup
  task automatic configure_port(int port, bit gigabit, int snap, output bit ok);
    ok = 1;
    pcs[port].set_rate(gigabit);
    pcs[port].jabber_limit = jabber_limit;
    board.snap_len[port] = snap;
    board.byte_time[port] = pcs[port].byte_time;
    board.jabber_limit[port] = jabber_limit;
    board.default_pcp[port] = 0;
    board.pcp_class[port] = 24'o76543210;
    host.set(host.port_reg(port, "PORT_BYTE_TIME"), pcs[port].byte_time, ok);
    host.set(host.port_reg(port, "PORT_PHY_LATENCY"), pcs[port].phy_latency, ok);
    host.set(host.port_reg(port, "PORT_SNAP"), snap, ok);
    host.set(host.port_reg(port, "PORT_JABBER"), jabber_limit, ok);
    host.set(host.port_reg(port, "PORT_PCP_CLASS"), board.pcp_class[port], ok);
    host.set(host.port_reg(port, "PORT_CTRL"), 32'h1, ok);
    host.set(host.port_reg(port, "PORT_CMD"), 32'h1, ok);
  endtask

  // Loop settings as the specification recommends
  task automatic configure_sync(output bit ok);
    int unsigned sync_calibration;
    ok = 1;
    host.set("SYNC_GAINS", 32'd12 | (32'd18 << 8) | (32'd32 << 16), ok);
    host.set("SYNC_JAM", 32'h0040_0000, ok);
    host.set("SYNC_LOCK", 32'h0001_4000, ok);
    if (!$value$plusargs("SYNC_CAL=%d", sync_calibration)) sync_calibration = 2359;
    host.set("SYNC_CAL", sync_calibration, ok);
    host.set("SYNC_CMD", 32'h1, ok);
  endtask

  int capture_size_log2 = CAPTURE_SIZE_LOG2;
  int violation_size_log2 = VIOLATION_SIZE_LOG2;

  task automatic enable_rings(output bit ok);
    ok = 1;
    host.set("CAPTURE.RING_BASE_LO", CAPTURE_BASE[31:0], ok);
    host.set("CAPTURE.RING_BASE_HI", CAPTURE_BASE[63:32], ok);
    host.set("CAPTURE.RING_CTRL", 32'h1 | (32'(capture_size_log2) << 8), ok);
    host.set("CAPTURE.RING_TAIL", 0, ok);
    host.set("CAPTURE.RING_CMD", 32'h1, ok);
    host.set("VIOLATION.RING_BASE_LO", VIOLATION_BASE[31:0], ok);
    host.set("VIOLATION.RING_BASE_HI", VIOLATION_BASE[63:32], ok);
    host.set("VIOLATION.RING_CTRL", 32'h1 | (32'(violation_size_log2) << 8), ok);
    host.set("VIOLATION.RING_TAIL", 0, ok);
    host.set("VIOLATION.RING_CMD", 32'h1, ok);
    capture_ring   = new(memory, board, CAPTURE_BASE, capture_size_log2, 0);
    violation_ring = new(memory, board, VIOLATION_BASE, violation_size_log2, 1);
    if (dump_path != "") capture_ring.dump_file = $fopen(dump_path, "w");
    capture_ring.verbose = $test$plusargs("VERBOSE");
    violation_ring.verbose = capture_ring.verbose;
    board.next_seq = 0;
    board.sequence_gaps = 0;
    board.have_last_key = 0;
    board.clear_violation_drops();
  endtask

  // Wait for a port to be up with its loop locked
  task automatic wait_locked(int port, int timeout_cycles, output bit ok);
    logic [31:0] value;
    bit read_ok;
    longint start = core_cycles;
    ok = 0;
    while (core_cycles - start < timeout_cycles) begin
      host.read_reg(host.port_reg(port, "PORT_STATUS"), value, read_ok);
      if (!read_ok) return;
      if (value[1:0] == PORT_UP && value[4]) begin
        ok = 1;
        return;
      end
      repeat (200) @(posedge core_clk);
    end
  endtask

  // Bring the block up on a set of ports
  task automatic bring_up(logic [NUM_PORTS-1:0] ports, logic [NUM_PORTS-1:0] gigabit, int snap,
                          output bit ok);
    bit step_ok;
    configure_sync(ok);
    if (!ok) return;
    if (capture_ring == null) begin
      enable_rings(step_ok);
      ok &= step_ok;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p]) continue;
      configure_port(p, gigabit[p], snap, step_ok);
      ok &= step_ok;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p] || !ok) continue;
      wait_locked(p, 200_000, step_ok);
      expect_true(step_ok, $sformatf("port %0d is up and locked", p));
      ok &= step_ok;
    end
  endtask

  // Queue a traffic file's frames on a set of ports
  task automatic send_case(string name, logic [NUM_PORTS-1:0] ports, ets_error_e error = ERR_NONE,
                           int error_every = 0);
    ets_frame frames[$];
    void'(read_frames({cases, "/", name}, frames));
    foreach (frames[i]) begin
      if (!ports[frames[i].port]) continue;
      if (error_every > 0 && (i % error_every) == error_every - 1) frames[i].error = error;
      board.add(frames[i]);
      pcs[frames[i].port].to_send.put(frames[i]);
    end
  endtask

  task automatic wait_sent(int timeout_cycles, output bit ok);
    longint start = core_cycles;
    ok = 0;
    while (core_cycles - start < timeout_cycles) begin
      bit all_idle = 1;
      foreach (pcs[p]) all_idle &= pcs[p].idle();
      if (all_idle) begin
        ok = 1;
        repeat (20) @(posedge core_clk);
        return;
      end
      @(posedge core_clk);
    end
    fail("PCS models did not finish sending");
  endtask

  // Read the rings until every frame is accounted for or the time runs out
  task automatic drain_rings(int timeout_cycles);
    logic [31:0] head;
    bit ok;
    longint start = core_cycles;
    if (capture_ring == null) begin
      fail("rings are not enabled");
      return;
    end
    while (core_cycles - start < timeout_cycles) begin
      host.read_reg("CAPTURE.RING_HEAD", head, ok);
      if (!ok) return;
      if (capture_ring.verbose)
        $display(
            "[%0t] capture head %0d, %0d bursts, %0d responses",
            $time,
            head,
            memory.bursts,
            memory.responses
        );
      host.write_reg("CAPTURE.RING_TAIL", capture_ring.drain(head), ok);
      host.read_reg("VIOLATION.RING_HEAD", head, ok);
      if (!ok) return;
      host.write_reg("VIOLATION.RING_TAIL", violation_ring.drain(head), ok);
      if (board.outstanding() == 0) return;
      repeat (500) @(posedge core_clk);
    end
  endtask

  // Close a test: every frame is in the ring or counted
  task automatic settle(string what);
    drain_rings(400_000);
    board.finish();
    expect_true(board.outstanding() == 0 && board.mismatches == 0 && board.records_seen > 0,
                $sformatf(
                "%s: %0d records match the model, %0d frames unaccounted, %0d mismatches",
                what,
                board.records_seen,
                board.outstanding(),
                board.mismatches
                ));
  endtask

  // Register access right after reset, and the port quiet during it
  task automatic test_first_cycle_core();
    logic [31:0] value;
    logic [1:0] response;
    bit ok;
    $display("[%0t] core reset, then a register read in the first cycle after it", $time);
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (16) @(posedge core_clk);
    core_rst_n <= 1'b1;
    bus.read(16'(map.address("ID")), value, response, ok, 1'b1);
    expect_true(ok && response == 2'b00 && value == 32'h4554_534E, $sformatf(
                "ID read in the first cycle after core reset: %08h", value));
    host.write_reg("SCRATCH", 32'hA5C3_0F96, ok);
    host.read_reg("SCRATCH", value, ok);
    expect_true(ok && value == 32'hA5C3_0F96, "scratch register holds a write");
  endtask

  // Tests
  task automatic test_smoke();
    bit ok;
    test_first_cycle_core();
    bring_up(8'h01, 8'h00, 128, ok);
    if (!ok) return;
    send_case("smoke.frames", 8'h01);
    wait_sent(200_000, ok);
    settle("smoke, port 0");
  endtask

  task automatic test_one_port();
    bit ok;
    bring_up(8'h01, 8'h00, 256, ok);
    if (!ok) return;
    send_case("one_port.frames", 8'h01);
    wait_sent(400_000, ok);
    settle("one port end to end");
  endtask

  task automatic test_all_ports();
    bit ok;
    bring_up(8'hFF, 8'h30, 128, ok);
    if (!ok) return;
    send_case("all_ports.frames", 8'hFF);
    wait_sent(2_000_000, ok);
    settle("all eight ports, ports 4 and 5 at 1 Gb/s");
  endtask

  task automatic test_errors();
    bit ok;
    byte unsigned no_sfd_values[4] = '{PREAMBLE, 8'hD4, XGMII_TERMINATE, 8'h00};
    ets_frame frames[$];
    int sent_without_sfd = 0;
    bring_up(8'h1F, 8'h00, 128, ok);
    if (!ok) return;
    send_case("all_ports.frames", 8'h01, ERR_BAD_CRC, 3);
    send_case("all_ports.frames", 8'h02, ERR_CODE, 4);
    send_case("all_ports.frames", 8'h04, ERR_RUNT, 5);
    send_case("all_ports.frames", 8'h08, ERR_JABBER, 6);

    // Send every second frame of port 4 with a data byte other than 0xD5 in the SFD position
    void'(read_frames({cases, "/all_ports.frames"}, frames));
    foreach (frames[i]) begin
      if (frames[i].port != 4) continue;
      if ((i % 2) == 1) begin
        frames[i].error = ERR_NO_SFD;
        frames[i].no_sfd_value = no_sfd_values[sent_without_sfd%4];
        sent_without_sfd++;
      end
      board.add(frames[i]);
      pcs[4].to_send.put(frames[i]);
    end
    $display("[%0t] port 4: %0d frames without SFD", $time, sent_without_sfd);
    wait_sent(2_000_000, ok);
    settle("error frames: bad CRC, /E/, runt, jabber, no SFD");
  endtask

  task automatic test_target1();
    bit ok;
    for (int p = 0; p < NUM_PORTS; p++) pcs[p].phy_latency = 24'h00_0000;
    bring_up(8'hFF, 8'h00, 64, ok);
    if (!ok) return;
    $display("[%0t] locked; waiting 50 us before measuring", $time);
    repeat (26_650) @(posedge core_clk);
    foreach (board.check_time[p]) board.check_time[p] = 1;
    send_case("sfd_lanes.frames", 8'hFF);
    wait_sent(2_000_000, ok);
    settle("target 1: timestamps within 1.6 ns in every lane at -100 to +100 ppm");
  endtask

  task automatic test_target2();
    bit ok;
    int repeats;
    int delay_fixed = 0;
    void'($value$plusargs("FIXED_DELAY=%d", delay_fixed));
    memory.delay_max_ps = 1_000_000;
    memory.delay_fixed  = delay_fixed != 0;
    // The host reads the ring only at the end, so the ring holds all 200 us
    capture_size_log2 = 22;
    bring_up(8'hFF, 8'h00, 128, ok);
    if (!ok) return;
    if ($test$plusargs("ALL_VIOLATE")) begin
      for (int p = 0; p < NUM_PORTS; p++) load_closed_schedule(p, ok, 0);
      wait_switched(8'hFF);
    end

    // Take 200 us of back-to-back 64-byte frames: 84 byte times each
    repeats = 200_000_000 / (84 * 800) / 16 + 1;
    $display("[%0t] target 2: %0d frames per port, responses delayed %s1 us", $time, repeats * 16,
             delay_fixed != 0 ? "" : "up to ");
    for (int r = 0; r < repeats; r++) send_case("line_rate_64.frames", 8'hFF);
    wait_sent(2_000_000_000, ok);
    settle("target 2: eight ports at line rate with 64-byte frames");
    expect_true(board.frames_lost == 0, $sformatf("target 2: %0d frames dropped", board.frames_lost
                ));
  endtask

  task automatic test_alarm(bit gigabit);
    bit ok;
    longint worst[NUM_PORTS];
    int late = 0;
    // Close every gate of class 0 so each frame violates at its first bit
    bring_up(8'hFF, gigabit ? 8'hFF : 8'h00, 64, ok);
    if (!ok) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      load_closed_schedule(p, ok, 0);
      if (!ok) return;
    end
    wait_switched(8'hFF);
    begin
      ets_frame frames[$];
      void'(read_frames({cases, "/last_lane.frames"}, frames));
      foreach (frames[i]) begin
        int p = frames[i].port;
        longint latency_ps;
        longint rise_before = alarm_rise_ps[p];
        board.add(frames[i]);
        pcs[p].to_send.put(frames[i]);
        while (!frames[i].done) @(posedge core_clk);
        repeat (ALARM_LIMIT_CYCLES + 8) @(posedge core_clk);
        latency_ps = alarm_latency_ps(p, rise_before, frames[i].last_sim_ps);
        if (alarm_late(latency_ps)) begin
          late++;
          fail($sformatf("port %0d: %s after the last byte in lane %0d", p, alarm_text(latency_ps),
                         frames[i].last_lane));
        end
        if (latency_ps > worst[p]) worst[p] = latency_ps;
        clear_alarm(p);
      end
    end
    foreach (worst[p]) $display("port %0d: worst alarm latency %.1f core cycles", p, alarm_cycles(worst[p]));
    expect_true(late == 0, $sformatf(
                "target 4 at %s: alarm within 64 cycles (%0d ps), last byte in every lane",
                gigabit ? "1 Gb/s" : "10 Gb/s",
                ALARM_LIMIT_PS
                ));
  endtask

  task automatic clear_alarm(int port);
    bit ok;
    host.write_reg("ALARM_CLEAR", 32'(1 << port), ok);
  endtask

  // Master time through the capture command
  task automatic read_master_time(output ets_key_t now, output bit ok);
    logic [31:0] frac;
    logic [31:0] ns;
    logic [31:0] sec_low;
    logic [31:0] sec_high;
    ok = 1;
    host.set("TB_CMD", 32'h4, ok);
    host.read_reg("TB_CAPT_FRAC", frac, ok);
    host.read_reg("TB_CAPT_NS", ns, ok);
    host.read_reg("TB_CAPT_SEC_LO", sec_low, ok);
    host.read_reg("TB_CAPT_SEC_HI", sec_high, ok);
    now.ts.frac = frac[15:0];
    now.ts.ns   = ns[29:0];
    now.ts.sec  = {sec_high[15:0], sec_low};
    now.epoch   = sec_high[31:28];
  endtask

  // Step master time and wait for the result
  task automatic step_master(bit negative, ets_time_t magnitude, output logic [3:0] status,
                             output bit ok);
    logic [31:0] value;
    int polls = 0;
    ok = 1;
    host.set("TB_STEP_FRAC", 32'(magnitude.frac), ok);
    host.set("TB_STEP_NS", 32'(magnitude.ns) | (32'(negative) << 31), ok);
    host.set("TB_STEP_SEC_LO", magnitude.sec[31:0], ok);
    host.set("TB_STEP_SEC_HI", 32'(magnitude.sec[47:32]), ok);
    host.set("TB_CMD", 32'h2, ok);
    do begin
      host.read_reg("TB_STATUS", value, ok);
      polls++;
    end while (ok && value[4] && polls < 100);
    status = value[3:0];
    ok &= !value[4];
  endtask

  // Change time a margin ahead of master time, on a whole microsecond. Seconds
  // and ns are kept apart because master time may be stepped near 2^64 ns
  task automatic change_ahead(int unsigned margin_ns, output ets_time_t change, output bit ok);
    ets_key_t now;
    longint unsigned ns;
    read_master_time(now, ok);
    ns = (longint'(now.ts.ns) + margin_ns + 999) / 1000 * 1000;
    change = '0;
    change.sec = now.ts.sec + 48'(ns / 1_000_000_000);
    change.ns = 30'(ns % 1_000_000_000);
    if ($test$plusargs("VERBOSE"))
      $display(
          "[%0t] master time %0d.%09d epoch %0d, change time %0d.%09d",
          $time,
          now.ts.sec,
          now.ts.ns,
          now.epoch,
          change.sec,
          change.ns
      );
  endtask

  // Lead of a change time over a master time in ns, negative when it is past
  function automatic longint change_lead_ns(ets_time_t change, ets_key_t now);
    return (longint'(change.sec) - longint'(now.ts.sec)) * 1_000_000_000 + longint'(change.ns) - longint'(now.ts.ns);
  endfunction

  // Time a number of ns after another
  function automatic ets_time_t time_after(ets_time_t base, longint unsigned ns);
    ets_time_t result = base;
    longint unsigned total = longint'(base.ns) + ns;
    result.sec = base.sec + 48'(total / 1_000_000_000);
    result.ns = 30'(total % 1_000_000_000);
    return result;
  endfunction

  // Status that a commit must end with, from the master time read just before
  // its COMMIT write. A lead of CHANGE_LEAD_NS plus the allowance is accepted
  // however long the commit takes up to that allowance, and a lead below
  // CHANGE_LEAD_NS is refused. A lead in between cannot be predicted, and
  // neither can a change time within the write's own delay of the master time.
  function automatic int commit_expected(ets_time_t change, ets_key_t now,
                                         int unsigned allowance_ns = COMMIT_ALLOWANCE_NS);
    longint lead = change_lead_ns(change, now);
    if (lead < 0) return ST_CHANGE_PAST;
    if (lead < COMMIT_WRITE_NS) return -1;
    if (lead < longint'(CHANGE_LEAD_NS)) return ST_CHANGE_NEAR;
    if (lead >= longint'(CHANGE_LEAD_NS) + longint'(allowance_ns)) return ST_OK;
    return -1;
  endfunction

  // Wait until master time is a number of ns short of a change time
  task automatic wait_change_within(ets_time_t change, int unsigned ns);
    ets_key_t now;
    bit ok;
    longint wait_ns;
    read_master_time(now, ok);
    wait_ns = change_lead_ns(change, now) - longint'(ns);
    if (wait_ns > 0) repeat (wait_ns * 1_000_000_000 / CORE_PERIOD_AS) @(posedge core_clk);
  endtask

  // Commit a schedule; a zero change time means COMMIT_AHEAD_NS from now. With
  // wait_switch the task returns once the change has taken effect
  task automatic load_schedule(int port, logic [7:0] gates[$], int unsigned intervals[$],
                               int unsigned numerator, int unsigned denominator, ets_time_t base,
                               ets_time_t change, output bit ok, input bit wait_switch = 1);
    int unsigned cycle;
    logic [31:0] status;
    int polls = 0;
    ets_key_t now;
    int expected;
    ok = 1;
    if (change == '0) change_ahead(COMMIT_AHEAD_NS, change, ok);
    foreach (gates[i]) begin
      host.set(host.port_reg(port, "GCL_ENTRY"), 32'(i) | (32'(gates[i]) << 8), ok);
      host.set(host.port_reg(port, "GCL_INTERVAL"), intervals[i], ok);
      ets_dpi_gcl_entry(port, 1, i, gates[i], intervals[i]);
    end
    host.set(host.port_reg(port, "SCHED_BASE_FRAC"), 32'(base.frac), ok);
    host.set(host.port_reg(port, "SCHED_BASE_NS"), 32'(base.ns), ok);
    host.set(host.port_reg(port, "SCHED_BASE_SEC_LO"), base.sec[31:0], ok);
    host.set(host.port_reg(port, "SCHED_BASE_SEC_HI"), 32'(base.sec[47:32]), ok);
    host.set(host.port_reg(port, "SCHED_NUMERATOR"), numerator, ok);
    host.set(host.port_reg(port, "SCHED_DENOMINATOR"), denominator, ok);
    host.set(host.port_reg(port, "SCHED_CHANGE_FRAC"), 32'(change.frac), ok);
    host.set(host.port_reg(port, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
    host.set(host.port_reg(port, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
    host.set(host.port_reg(port, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
    host.set(host.port_reg(port, "SCHED_LENGTH"), gates.size(), ok);
    read_master_time(now, ok);
    expected = commit_expected(change, now);
    if (expected != ST_OK)
      fail($sformatf("port %0d commit: change time %0d ns ahead of the master time, not a sure acceptance", port,
                     change_lead_ns(change, now)));
    host.set(host.port_reg(port, "SCHED_CMD"), 32'h1, ok);
    do begin
      repeat (100) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
      polls++;
    end while (ok && status[4] && polls < 100);
    expect_true(ok && !status[4] && status[3:0] == ST_OK, $sformatf(
                "port %0d schedule commit %0d ns ahead: status %0d, busy %0b", port, change_lead_ns(change, now),
                status[3:0], status[4]));
    // Give the model only a commit the block took
    if (ok && !status[4] && status[3:0] == ST_OK && ets_dpi_cycle_status(numerator, denominator, cycle) == 0) begin
      void'(ets_dpi_gcl_commit(
          port,
          gates.size(),
          cycle,
          base.sec,
          base.ns,
          base.frac,
          change.sec,
          change.ns,
          change.frac
      ));
      for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(port, pcs[port].byte_time, c, 0);
    end

    // Wait for the switch
    polls = 0;
    while (wait_switch && ok && status[5] && polls < 1000) begin
      repeat (500) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
      polls++;
    end
    if (wait_switch) expect_true(ok && !status[5], $sformatf("port %0d schedule switched", port));
  endtask

  task automatic load_closed_schedule(int port, output bit ok, input bit wait_switch = 1);
    logic [7:0] gates[$] = '{8'hFE, 8'hFE};
    int unsigned intervals[$] = '{500, 500};
    ets_time_t zero = '0;
    load_schedule(port, gates, intervals, 1, 1_000_000, zero, zero, ok, wait_switch);
  endtask

  // Wait until the last change of every given port has taken effect. Ports
  // loaded one after another without a wait then switch within a few
  // commits' time of each other, rather than one change lead apart.
  task automatic wait_switched(logic [NUM_PORTS-1:0] ports);
    for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) wait_not_pending(p, 0);
  endtask

  task automatic test_guard_one_byte();
    bit ok;
    // Take a 10 us cycle with class 0 open for 2 us; the model says which frames miss the close
    logic [7:0] gates[$] = '{8'h01, 8'h00};
    int unsigned intervals[$] = '{2000, 8000};
    ets_time_t zero = '0;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    load_schedule(0, gates, intervals, 1, 100_000, zero, zero, ok);
    for (int c = 0; c < NUM_CLASSES; c++) ets_dpi_check_cfg(0, pcs[0].byte_time, c, 100);
    host.set(host.port_reg(0, "PORT_GUARD_01"), 32'd100 | (32'd100 << 16), ok);
    host.set(host.port_reg(0, "PORT_GUARD_23"), 32'd100 | (32'd100 << 16), ok);
    host.set(host.port_reg(0, "PORT_GUARD_45"), 32'd100 | (32'd100 << 16), ok);
    host.set(host.port_reg(0, "PORT_GUARD_67"), 32'd100 | (32'd100 << 16), ok);
    host.set(host.port_reg(0, "PORT_CMD"), 32'h1, ok);
    send_case("one_port.frames", 8'h01);
    wait_sent(400_000, ok);
    settle("guard band against the close, verdicts from the model");
  endtask

  task automatic test_step_backward();
    bit ok;
    bring_up(8'hFF, 8'h00, 64, ok);
    if (!ok) return;
    send_case("all_ports.frames", 8'hFF);
    repeat (5000) @(posedge core_clk);
    $display("[%0t] master time stepped back 20 ns under traffic", $time);
    begin
      ets_time_t offset = '0;
      logic [3:0] step_status;
      offset.ns = 20;
      step_master(1'b1, offset, step_status, ok);
      expect_true(ok && step_status == ST_OK, $sformatf(
                  "backward step accepted, status %0d", step_status));
    end
    wait_sent(2_000_000, ok);

    // Reset one rx domain after the step: the port must relock in the new epoch
    reset_rx(2, 8);
    wait_locked(2, 200_000, ok);
    expect_true(ok, "port 2 locks after an rx reset that follows a step");
    // Every port, port 2 included, now stamps in the new epoch
    send_case("all_ports.frames", 8'hFF);
    wait_sent(400_000, ok);
    settle("backward step of 20 ns under traffic");

    // Port 2's last end descriptor may still be in the crossing at its reset
    begin
      int queue_drops[NUM_PORTS] = '{default: 0};
      queue_drops[2] = DRAIN_UNCHECKED;
      identity_check("backward step and an rx reset of port 2", 8'hFF, queue_drops);
    end
    expect_true(capture_ring != null && capture_ring.steps == 1,
                "one step record in the capture ring");
  endtask

  task automatic test_cycle_333333();
    bit ok;
    logic [7:0] gates[$] = '{8'h0F, 8'hF0, 8'hFF};
    int unsigned intervals[$] = '{100_000, 200_000, 33_333};
    ets_time_t zero = '0;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;

    // Step master time to 2^64 ns less 400 us, so elapsed time nears the top of 72 bits
    begin
      ets_key_t now;
      ets_time_t offset = '0;
      logic [3:0] step_status;
      read_master_time(now, ok);
      offset.sec = 48'd18_446_744_073 - now.ts.sec;
      offset.ns  = 30'd709_151_616 - now.ts.ns;
      step_master(1'b0, offset, step_status, ok);
      expect_true(ok && step_status == ST_OK, $sformatf(
                  "forward step to 2^64 ns, status %0d", step_status));
    end
    load_schedule(0, gates, intervals, 333_333, 1_000_000_000, zero, zero, ok);
    send_case("one_port.frames", 8'h01);
    wait_sent(400_000, ok);
    settle("333,333 ns cycle with elapsed time near the top of its range");
  endtask

  // Port 0's list fills the cycle, port 3's sums past it and port 5's short of it
  task automatic test_boundary_sweep();
    bit ok;
    // Take a 1,000 ns cycle of eight 125 ns entries; every frame's Q, R and entry go to the model
    logic [7:0] gates[$] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80};
    int unsigned intervals[$] = '{125, 125, 125, 125, 125, 125, 125, 125};
    ets_time_t zero = '0;
    bring_up(8'h09, 8'h00, 64, ok);
    if (!ok) return;
    load_schedule(0, gates, intervals, 1, 1_000_000, zero, zero, ok);
    intervals = '{200, 200, 200, 200, 200, 200, 200, 200};
    load_schedule(3, gates, intervals, 1, 1_000_000, zero, zero, ok);
    intervals = '{100, 100, 100, 100, 100, 100, 100, 100};
    bring_up(8'h20, 8'h00, 64, ok);
    load_schedule(5, gates, intervals, 1, 1_000_000, zero, zero, ok);
    send_case("all_ports.frames", 8'h29);
    send_case("sfd_lanes.frames", 8'h09);
    wait_sent(2_000_000, ok);
    settle("phase and entry of every frame against a 125 ns entry grid");
  endtask

  task automatic test_change_mid_frame();
    bit ok;
    logic [7:0] first_gates[$] = '{8'h01, 8'h00};
    int unsigned first_intervals[$] = '{5_000, 5_000};
    logic [7:0] second_gates[$] = '{8'h00, 8'h01};
    int unsigned second_intervals[$] = '{3_000, 7_000};
    ets_time_t zero = '0;
    ets_time_t change;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    load_schedule(0, first_gates, first_intervals, 1, 100_000, zero, zero, ok);

    // Commit a change 700 ns into a cycle, and start long frames 40 us before it
    change_ahead(COMMIT_AHEAD_NS + 10_000, change, ok);
    change.ns = change.ns / 10_000 * 10_000 + 700;
    load_schedule(0, second_gates, second_intervals, 1, 100_000, zero, change, ok, 0);
    wait_change_within(change, 40_000);
    for (int r = 0; r < 4; r++) send_case("all_ports.frames", 8'h01);
    wait_sent(2_000_000, ok);
    settle("schedule change with frames across the change time");
  endtask

  // Fill a 4 KB ring while the host holds its tail, then let it drain. The
  // last frames carry the drop counts of everything lost while it was full
  task automatic test_ring_full();
    bit ok;
    logic [31:0] head;
    capture_size_log2 = 12;
    bring_up(8'h0F, 8'h00, 256, ok);
    if (!ok) return;
    send_case("all_ports.frames", 8'h0F);
    wait_sent(2_000_000, ok);
    host.read_reg("CAPTURE.RING_HEAD", head, ok);
    $display("[%0t] ring full: head at %0d bytes with the tail held at 0", $time, head);
    send_case("smoke.frames", 8'h0F);
    wait_sent(400_000, ok);
    drain_rings(40_000);

    // Send one short frame per port, which fits the drained ring whatever the drain rate
    begin
      ets_frame frames[$];
      void'(read_frames({cases, "/smoke.frames"}, frames));
      for (int p = 0; p < 4; p++) begin
        ets_frame frame = frames[0].copy();
        frame.port = p;
        board.add(frame);
        pcs[p].to_send.put(frame);
      end
    end
    wait_sent(400_000, ok);
    settle("capture ring full: lost frames counted in the next record");
    expect_true(board.frames_lost > 0, $sformatf(
                "ring full: %0d frames counted lost", board.frames_lost));
  endtask

  // Refused commits give the model's status code; accepted ones switch in turn
  task automatic commit_status(int unsigned numerator, int unsigned denominator, int length,
                               ets_time_t change, output logic [3:0] status);
    bit ok;
    logic [31:0] value;
    int polls = 0;
    host.set(host.port_reg(0, "GCL_ENTRY"), 32'hFF << 8, ok);
    host.set(host.port_reg(0, "GCL_INTERVAL"), 1000, ok);
    host.set(host.port_reg(0, "SCHED_NUMERATOR"), numerator, ok);
    host.set(host.port_reg(0, "SCHED_DENOMINATOR"), denominator, ok);
    host.set(host.port_reg(0, "SCHED_CHANGE_NS"), 32'(change.ns), ok);
    host.set(host.port_reg(0, "SCHED_CHANGE_SEC_LO"), change.sec[31:0], ok);
    host.set(host.port_reg(0, "SCHED_CHANGE_SEC_HI"), 32'(change.sec[47:32]), ok);
    host.set(host.port_reg(0, "SCHED_LENGTH"), length, ok);
    host.set(host.port_reg(0, "SCHED_CMD"), 1, ok);
    do begin
      repeat (100) @(posedge core_clk);
      host.read_reg(host.port_reg(0, "SCHED_STATUS"), value, ok);
      polls++;
    end while (ok && value[4] && polls < 200);
    if (ok && value[4]) fail($sformatf("schedule commit still busy after %0d cycles", polls * 100));
    status = ok ? value[3:0] : 4'hF;
  endtask

  // Wait until a committed change has taken effect, which can take one old cycle
  task automatic wait_not_pending(int port, longint unsigned old_cycle_ns);
    bit ok;
    logic [31:0] status;
    int polls = 0;
    int limit = int'((old_cycle_ns + COMMIT_AHEAD_NS + 60_000) / 900) + 10;
    do begin
      repeat (500) @(posedge core_clk);
      host.read_reg(host.port_reg(port, "SCHED_STATUS"), status, ok);
      polls++;
    end while (ok && status[5] && polls < limit);
    expect_true(ok && !status[5], $sformatf(
                "port %0d change took effect (status %08h)", port, status));
  endtask

  task automatic test_schedule_status();
    bit ok;
    logic [3:0] status;
    ets_time_t change;
    ets_time_t past = '0;
    longint unsigned old_cycle = 0;
    // Take 1 ns, 2 ns, 1,024 ns, 2^20 ns, 1 ms and 2^30 - 1 ns among the cycle times
    int unsigned numerators[$] = '{1, 1, 2, 0, 1, 1, 128, 1, 16_384, 1_073_741_823};
    int unsigned denominators[$] = '{
        0,
        3000,
        1,
        1,
        1_000_000_000,
        500_000_000,
        125_000_000,
        1_000,
        15_625_000,
        1_000_000_000
    };
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    past.ns = 1;

    // Check the refusals while nothing is pending, since the order of checks is not specified
    change_ahead(COMMIT_AHEAD_NS, change, ok);
    commit_status(1, 1_000_000, 0, change, status);
    expect_true(status == ST_LENGTH_RANGE, $sformatf("list length 0: status %0d", status));
    commit_status(1, 1_000_000, 257, change, status);
    expect_true(status == ST_LENGTH_RANGE, $sformatf("list length 257: status %0d", status));
    commit_status(1, 1_000_000, 1, past, status);
    expect_true(status == ST_CHANGE_PAST, $sformatf("change time in the past: status %0d", status));

    // Check every cycle time against the model, each change far enough ahead
    foreach (numerators[i]) begin
      int unsigned cycle;
      int expected = ets_dpi_cycle_status(numerators[i], denominators[i], cycle);
      change_ahead(COMMIT_AHEAD_NS, change, ok);
      commit_status(numerators[i], denominators[i], 1, change, status);
      expect_true(status == expected[3:0], $sformatf(
                  "commit of %0d/%0d s: status %0d, model %0d",
                  numerators[i],
                  denominators[i],
                  status,
                  expected
                  ));
      if (expected != 0 || i == numerators.size() - 1) continue;
      wait_not_pending(0, old_cycle);
      old_cycle = cycle;
    end

    // The last change is still pending, so one more commit is refused
    commit_status(1, 1_000_000, 1, change, status);
    expect_true(status == ST_PENDING, $sformatf(
                "commit while a change is pending: status %0d", status));
  endtask

  // A write error stops the capture ring and raises the interrupt
  task automatic test_write_error();
    bit ok;
    logic [31:0] status;
    memory.error_base = CAPTURE_BASE;
    memory.error_limit = CAPTURE_BASE + (64'd1 << capture_size_log2);
    memory.error_response = 2'b10;
    bring_up(8'h03, 8'h00, 128, ok);
    if (!ok) return;
    host.set("IRQ_ENABLE", 32'(1 << IRQ_CAPTURE_ERR), ok);
    send_case("all_ports.frames", 8'h03);
    wait_sent(2_000_000, ok);
    repeat (5000) @(posedge core_clk);
    host.read_reg("CAPTURE.RING_STATUS", status, ok);
    expect_true(memory.errors_sent == 1, $sformatf(
                "one SLVERR sent on the capture ring (%0d)", memory.errors_sent));
    expect_true(ok && irq === 1'b1, "interrupt raised after SLVERR");
    expect_true(ok && status[3:0] == ST_SLVERR, $sformatf(
                "capture ring status %0d after SLVERR", status[3:0]));
  endtask

  // A 1,518-byte frame stream at 1 Gb/s on port 0 with seven ports at line rate
  task automatic test_jumbo_1g();
    bit ok;
    int repeats = 60_000_000 / (84 * 800) / 16 + 1;
    memory.delay_max_ps = 1_000_000;
    bring_up(8'hFF, 8'h01, 128, ok);
    if (!ok) return;
    $display(
        "[%0t] 1,518-byte frames at 1 Gb/s on port 0, 64-byte frames at line rate on ports 1 to 7",
        $time);
    for (int r = 0; r < repeats; r++) send_case("line_rate_64.frames", 8'hFE);
    begin
      ets_frame frames[$];
      void'(read_frames({cases, "/one_port.frames"}, frames));
      foreach (frames[i]) begin
        if (frames[i].length() != 1518) continue;
        repeat (2) begin
          ets_frame copy = frames[i].copy();
          board.add(copy);
          pcs[0].to_send.put(copy);
        end
      end
    end
    wait_sent(2_000_000_000, ok);
    settle("DR-15: jumbo frames at 1 Gb/s beside seven ports at line rate");
    expect_true(board.frames_lost == 0, $sformatf("DR-15: %0d frames dropped", board.frames_lost));
  endtask

  // A backward step after a completed change must not reach the old list
  task automatic test_step_after_change();
    bit ok;
    logic [7:0] first_gates[$] = '{8'h01, 8'h00};
    int unsigned first_intervals[$] = '{5_000, 5_000};
    logic [7:0] second_gates[$] = '{8'h00, 8'hFF};
    int unsigned second_intervals[$] = '{2_000, 8_000};
    ets_time_t zero = '0;
    ets_key_t now;
    bring_up(8'h01, 8'h00, 64, ok);
    if (!ok) return;
    load_schedule(0, first_gates, first_intervals, 1, 100_000, zero, zero, ok);
    load_schedule(0, second_gates, second_intervals, 1, 100_000, zero, zero, ok);
    ets_dpi_sched_promote(0);

    // Start an admin write without a commit, then step back past the switch
    host.set(host.port_reg(0, "GCL_ENTRY"), 32'h0000_FF00, ok);
    host.set(host.port_reg(0, "GCL_INTERVAL"), 1_000, ok);
    read_master_time(now, ok);
    begin
      ets_time_t offset = '0;
      logic [3:0] step_status;
      offset.ns = 30'd60_000;
      step_master(1'b1, offset, step_status, ok);
      expect_true(ok && step_status == ST_OK, $sformatf(
                  "backward step of 60 us, status %0d", step_status));
    end
    send_case("one_port.frames", 8'h01);
    wait_sent(400_000, ok);
    settle("DR-11: frames after a backward step use the new list");
  endtask

  // Test groups, a file each
  `include "tests_stream.svh"
  `include "tests_xtap.svh"
  `include "tests_stats.svh"
  `include "tests_trigger.svh"
  `include "tests_rings.svh"
  `include "tests_time.svh"
  `include "tests_sched.svh"
  `include "tests_ports.svh"
  `include "tests_parser.svh"
  `include "tests_random.svh"
  `include "tests_review.svh"
  `include "tests_load.svh"
  `include "tests_drain.svh"
  `include "tests_spec.svh"
  `include "tests_trigger_trail.svh"
  `include "tests_boundary.svh"
  `include "tests_alarm.svh"
  `include "tests_defects.svh"
  `include "tests_alarm_edge.svh"
  `include "tests_lead.svh"
  `include "tests_late_key.svh"

  // Run the tests kept in this file
  task automatic run_tests_core(string name, inout bit found);
    found = 1'b1;
    case (name)
      "smoke": test_smoke();
      "one_port": test_one_port();
      "all_ports": test_all_ports();
      "errors": test_errors();
      "reset_core": test_reset_core_mid();
      "reset_rx": test_reset_rx_mid();
      "target1": test_target1();
      "target2": test_target2();
      "alarm_10g": test_alarm(1'b0);
      "alarm_1g": test_alarm(1'b1);
      "guard_one_byte": test_guard_one_byte();
      "step_backward": test_step_backward();
      "cycle_333333": test_cycle_333333();
      "boundary_sweep": test_boundary_sweep();
      "change_mid_frame": test_change_mid_frame();
      "ring_full": test_ring_full();
      "schedule_status": test_schedule_status();
      "write_error": test_write_error();
      "jumbo_1g": test_jumbo_1g();
      "step_after_change": test_step_after_change();
      default: found = 1'b0;
    endcase
  endtask

  // Each test group runs in a process of its own. Verilator inlines every
  // task a process calls into that process's one function, so with the
  // groups in one process the tests made a single function of over 20 MB
  // that no compiler could split. Here the groups compile side by side.
  localparam int TEST_GROUPS = 22;
  int group_asked = -1;
  bit group_answered;
  bit group_found;

  task automatic answer_group(bit found);
    group_found = found;
    group_answered = 1'b1;
  endtask

  // Offer the test to each group in turn until one has it
  task automatic run_group_test(string name, output bit found);
    found = 1'b0;
    for (int group = 0; group < TEST_GROUPS && !found; group++) begin
      group_answered = 1'b0;
      group_asked = group;
      wait (group_answered);
      found = group_found;
    end
    group_asked = -1;
  endtask

  initial begin
    bit found;
    wait (group_asked == 0);
    run_tests_core(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 1);
    run_tests_stream(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 2);
    run_tests_xtap(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 3);
    run_tests_stats(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 4);
    run_tests_trigger(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 5);
    run_tests_rings(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 6);
    run_tests_time(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 7);
    run_tests_sched(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 8);
    run_tests_ports(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 9);
    run_tests_parser(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 10);
    run_tests_random(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 11);
    run_tests_load(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 12);
    run_tests_review(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 13);
    run_tests_drain(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 14);
    run_tests_spec(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 15);
    run_tests_trigger_trail(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 16);
    run_tests_boundary(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 17);
    run_tests_alarm(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 18);
    run_tests_defects(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 19);
    run_tests_alarm_edge(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 20);
    run_tests_lead(test_name, found);
    answer_group(found);
  end

  initial begin
    bit found;
    wait (group_asked == 21);
    run_tests_late_key(test_name, found);
    answer_group(found);
  end

  // Test selection
  initial begin
    bit ok;
    bit found;
    string regmap_path;
    // Start with the resets high, so that asserting them is an edge
    core_rst_n = 1'b1;
    rx_rst_n   = '1;
    #100;
    core_rst_n = 1'b0;
    rx_rst_n = '0;
    pps_in = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("CASES=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("RING_DUMP=%s", dump_path)) dump_path = "";
    // Master time is 0 at edge 4 of the core reset's release
    if (!$value$plusargs("MASTER_ZERO_CYCLES=%d", master_zero_cycles)) master_zero_cycles = 4;
    void'($value$plusargs("RX_RESET_TAKE_EDGE=%d", rx_reset_take_edge));
    void'($value$plusargs("RX_RESET_RUN_EDGE=%d", rx_reset_run_edge));
    if (!$value$plusargs("REGMAP=%s", regmap_path)) regmap_path = "build/verif/regmap.txt";
    $display("[%0t] test %s", $time, test_name);

    bus = new(axil);
    bus.idle();
    map = new();
    void'(map.load(regmap_path));
    host   = new(bus, map);
    memory = new(axi);
    board  = new();
    ets_dpi_loss_reset();
    foreach (pcs[p]) begin
      pcs[p] = new(rx[p], p);
      pcs[p].phy_latency = 24'h00_0000;
    end
    fork
      memory.run();
    join_none
    foreach (pcs[p]) begin
      automatic int port = p;
      fork
        pcs[port].run();
      join_none
    end

    // Take every domain out of reset
    repeat (4) @(posedge rx_clk[0]);
    rx_rst_n = '1;
    reset_core(16);

    run_group_test(test_name, found);
    if (!found) fail($sformatf("unknown test %s", test_name));

    if (capture_ring != null && capture_ring.dump_file != 0) $fclose(capture_ring.dump_file);
    board.report();
    $display("AXI memory: %0d bursts, %0d beats, %0d responses, peak %0d outstanding",
             memory.bursts, memory.beats, memory.responses, memory.outstanding_peak);
    if (checks_passed + checks_failed == 0) fail("no check ran");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

  // Stop a hung run
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 3_000_000;
    wait (core_cycles > limit);
    fail($sformatf("watchdog: %0d core cycles", limit));
    board.report();
    $display("AXI memory: %0d bursts, %0d beats, %0d responses", memory.bursts, memory.beats,
             memory.responses);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $fatal(1, "watchdog expired in test %s", test_name);
  end

endmodule
