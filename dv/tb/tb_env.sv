// Testbench models against independent checkers

`timescale 1ps / 1ps

module tb_env;
  import ets_pkg::*;
  import ets_tb_pkg::*;

  localparam int ENV_PORTS = 2;
  localparam int REG_COUNT = 16;

  logic core_clk;
  logic core_rst_n;
  logic [ENV_PORTS-1:0] rx_clk;
  longint rx_ppm[ENV_PORTS] = '{37, -81};
  longint core_cycles;

  virtual ets_tb_rx_if rx[ENV_PORTS];
  for (genvar p = 0; p < ENV_PORTS; p++) begin : g_port
    ets_tb_rx_if tap (.clk(rx_clk[p]));
    initial rx[p] = tap;
  end
  ets_tb_axil_if axil (.clk(core_clk));
  ets_tb_axi_if axi (.clk(core_clk));

  assign axil.rst_n = core_rst_n;
  assign axi.rst_n  = core_rst_n;

  // Generate the core clock without drift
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

  // Generate each receive clock at its own offset
  for (genvar p = 0; p < ENV_PORTS; p++) begin : g_rx_clock
    initial begin
      automatic longint half_fs = RX_HALF_PERIOD_FS + (RX_HALF_PERIOD_FS * rx_ppm[p]) / 1_000_000;
      automatic longint start_fs = 1_000_000 + 777_000 * p;
      automatic longint edge_count = 0;
      rx_clk[p] = 1'b0;
      forever begin
        #((start_fs + edge_count * half_fs + 500) / 1000 - $time);
        rx_clk[p] = ~rx_clk[p];
        edge_count++;
      end
    end
  end

  // Decode the taps independently of the PCS model
  typedef struct {
    byte unsigned bytes[$];
    longint sfd_time;
    int sfd_lane;
  } decoded_t;

  decoded_t decoded[ENV_PORTS][$];

  for (genvar p = 0; p < ENV_PORTS; p++) begin : g_monitor
    initial begin
      automatic int state = 0;
      automatic int preamble = 0;
      decoded_t current;
      forever begin
        @(posedge rx_clk[p]);
        if (g_port[p].tap.rst_n && g_port[p].tap.valid) begin
          for (int lane = 0; lane < 8; lane++) begin
            automatic logic [7:0] value = g_port[p].tap.data[8*lane+:8];
            automatic logic is_ctrl = g_port[p].tap.ctrl[lane];
            case (state)
              0:
              if (is_ctrl && value == 8'hFB) begin
                state = 1;
                preamble = 0;
              end
              1:
              if (!is_ctrl && value == 8'h55 && preamble < 6) preamble++;
              else if (!is_ctrl && value == 8'hD5 && preamble == 6) begin
                state = 2;
                current.bytes.delete();
                current.sfd_time = $time;
                current.sfd_lane = lane;
              end else state = 0;
              2:
              if (is_ctrl && value == 8'hFD) begin
                decoded[p].push_back(current);
                state = 0;
              end else if (is_ctrl) begin
                state = 0;
              end else current.bytes.push_back(value);
              default: state = 0;
            endcase
          end
        end
      end
    end
  end

  // Register slave with random ready timing and either channel first
  logic [31:0] registers[REG_COUNT];
  logic aw_held;
  logic w_held;
  logic [15:0] aw_address;
  logic [31:0] w_data;
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      axil.awready <= 1'b0;
      axil.wready <= 1'b0;
      axil.bvalid <= 1'b0;
      axil.arready <= 1'b0;
      axil.rvalid <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
    end else begin
      if (axil.awvalid && axil.awready) begin
        aw_held <= 1'b1;
        aw_address <= axil.awaddr;
      end
      if (axil.wvalid && axil.wready) begin
        w_held <= 1'b1;
        w_data <= axil.wdata;
      end
      axil.awready <= !aw_held && !(axil.awvalid && axil.awready) && ($urandom_range(3) != 0);
      axil.wready  <= !w_held && !(axil.wvalid && axil.wready) && ($urandom_range(3) != 0);
      if (aw_held && w_held && !axil.bvalid) begin
        registers[aw_address[5:2]] <= w_data;
        axil.bvalid <= 1'b1;
        axil.bresp <= 2'b00;
        aw_held <= 1'b0;
        w_held <= 1'b0;
      end else if (axil.bvalid && axil.bready) axil.bvalid <= 1'b0;
      if (axil.arvalid && axil.arready) begin
        axil.rvalid  <= 1'b1;
        axil.rdata   <= registers[axil.araddr[5:2]];
        axil.rresp   <= 2'b00;
        axil.arready <= 1'b0;
      end else begin
        if (axil.rvalid && axil.rready) axil.rvalid <= 1'b0;
        axil.arready <= !axil.rvalid && ($urandom_range(2) != 0);
      end
    end
  end

  // Write master that stands in for the DMA
  int master_bursts;
  // Look at ready on the falling edge, where it is stable, so the handshake
  // seen here is the one taken at the next rising edge
  task automatic master_burst(input logic [63:0] address, input int beats,
                              input byte unsigned seed);
    bit accepted = 0;
    @(posedge core_clk);
    axi.awid <= AXI_ID;
    axi.awaddr <= address;
    axi.awlen <= 8'(beats - 1);
    axi.awsize <= 3'd6;
    axi.awburst <= 2'b01;
    axi.awvalid <= 1'b1;
    while (!accepted) begin
      @(negedge core_clk);
      accepted = axi.awready;
      @(posedge core_clk);
    end
    axi.awvalid <= 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      logic [511:0] data;
      for (int b = 0; b < 64; b++) data[8*b+:8] = 8'(seed + beat * 64 + b);
      axi.wdata  <= data;
      axi.wstrb  <= '1;
      axi.wlast  <= beat == beats - 1;
      axi.wvalid <= 1'b1;
      accepted = 0;
      while (!accepted) begin
        @(negedge core_clk);
        accepted = axi.wready;
        @(posedge core_clk);
      end
    end
    axi.wvalid <= 1'b0;
    master_bursts++;
  endtask

  int b_seen;
  int b_errors;
  longint b_time[$];
  always @(posedge core_clk) begin
    if (core_rst_n && axi.bvalid && axi.bready) begin
      b_seen <= b_seen + 1;
      b_time.push_back($time);
      if (axi.bresp != 2'b00) b_errors <= b_errors + 1;
    end
  end

  // Test sequence
  ets_pcs_model pcs[ENV_PORTS];
  ets_axil_driver host;
  ets_axi_memory memory;

  task automatic check_pcs(int p, ets_frame frames[$]);
    int count = 0;
    int bad = 0;
    longint worst_arrival_error = 0;
    ets_frame frame;
    while (pcs[p].sent.try_get(
        frame
    )) begin
      decoded_t seen;
      real arrival_ns;
      real model_ns;
      if (decoded[p].size() == 0) begin
        bad++;
        continue;
      end
      seen = decoded[p].pop_front();
      if (seen.bytes != frame.bytes || seen.sfd_lane != frame.sfd_lane ||
          seen.sfd_time - pcs[p].zero_ps != frame.sfd_edge_ps) begin
        bad++;
        $display("port %0d frame %0d: monitor lane %0d at %0t, model lane %0d at %0d", p,
                 frame.index, seen.sfd_lane, seen.sfd_time, frame.sfd_lane, frame.sfd_edge_ps);
      end

      // Recompute the arrival time in floating point
      arrival_ns = (seen.sfd_time - pcs[p].zero_ps) / 1000.0 + seen.sfd_lane * (pcs[p].byte_time / 65536.0) -
          pcs[p].phy_latency / 65536.0;
      model_ns = frame.arrival_sec * 1.0e9 + frame.arrival_ns + frame.arrival_frac / 65536.0;
      if ((arrival_ns - model_ns) > 0.001 || (model_ns - arrival_ns) > 0.001) begin
        bad++;
        $display("port %0d frame %0d: arrival %f ns, model %f ns", p, frame.index, arrival_ns,
                 model_ns);
      end
      count++;
    end
    expect_true(bad == 0 && count == frames.size() && decoded[p].size() == 0, $sformatf(
                "PCS port %0d (%s): %0d frames decoded, SFD lanes, edges and arrival times agree",
                p,
                pcs[p].gigabit ? "1 Gb/s" : "10 Gb/s",
                count
                ));
  endtask

  initial begin
    ets_frame frames[$];
    ets_frame lanes[$];
    int lane_seen[8];
    logic [31:0] value;
    logic [1:0] response;
    bit ok;
    string cases;

    #0;
    if (!$value$plusargs("CASES=%s", cases)) cases = "dv/tests/cases";
    core_rst_n = 1'b0;
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    axi.bready  <= 1'b0;
    rx[0].rst_n = 1'b0;
    rx[1].rst_n = 1'b0;
    host = new(axil);
    host.idle();
    memory = new(axi);
    pcs[0] = new(rx[0], 0);
    pcs[1] = new(rx[1], 1);
    pcs[1].set_rate(1'b1);
    pcs[0].phy_latency = 24'h01_8000;
    fork
      pcs[0].run();
      pcs[1].run();
      memory.run();
    join_none

    repeat (20) @(posedge core_clk);
    foreach (pcs[p]) begin
      pcs[p].zero_ps = $time;
      pcs[p].zero_known = 1;
    end
    rx[0].rst_n = 1'b1;
    rx[1].rst_n = 1'b1;

    // Check the PCS model against the decoder at both rates
    $display("[%0t] PCS model: SFD in every lane at 10 Gb/s and 1 Gb/s", $time);
    void'(read_frames({cases, "/sfd_lanes.frames"}, frames));
    foreach (frames[i]) begin
      if (frames[i].port == 0) pcs[0].to_send.put(frames[i]);
      if (frames[i].port == 1 && frames[i].index % 4 == 0) pcs[1].to_send.put(frames[i].copy());
    end
    frames = frames.find(f) with (f.port == 0);
    while (!(pcs[0].idle() && pcs[1].idle())) @(posedge core_clk);
    repeat (40) @(posedge rx_clk[1]);
    begin
      ets_frame port1[$];
      ets_frame all  [$];
      void'(read_frames({cases, "/sfd_lanes.frames"}, all));
      port1 = all.find(f) with (f.port == 1 && f.index % 4 == 0);
      check_pcs(0, frames);
      check_pcs(1, port1);
    end

    // Check the SFD lane spread
    foreach (frames[i]) lane_seen[frames[i].sfd_lane]++;
    begin
      automatic bit every = 1;
      foreach (lane_seen[l]) every &= lane_seen[l] > 0;
      expect_true(every, "PCS model: every lane carried an SFD");
    end

    // Check a frame cut by an rx reset is reported cut
    begin
      automatic ets_frame long_frame = frames[0].copy();
      ets_frame got;
      repeat (1400) long_frame.bytes.push_back(8'hA5);
      pcs[0].to_send.put(long_frame);
      repeat (30) @(posedge rx_clk[0]);
      rx[0].rst_n <= 1'b0;
      repeat (4) @(posedge rx_clk[0]);
      rx[0].rst_n <= 1'b1;
      got = null;
      void'(pcs[0].sent.try_get(got));
      expect_true(got == long_frame && got.cut && !got.done,
                  "PCS model: frame cut by an rx reset is marked cut");
      decoded[0].delete();
    end

    // Check AXI4-Lite writes in each channel order
    core_rst_n = 1'b1;
    begin
      automatic int bad = 0;
      for (int i = 0; i < 48; i++) begin
        automatic ets_axil_order_e order = ets_axil_order_e'(i % 3);
        host.write(16'(4 * (i % REG_COUNT)), 32'hC0DE_0000 + i, order, response, ok);
        if (!ok || response != 2'b00) bad++;
        host.read(16'(4 * (i % REG_COUNT)), value, response, ok);
        if (!ok || value != 32'hC0DE_0000 + i) bad++;
      end
      expect_true(bad == 0, "AXI4-Lite driver: 48 writes (AW first, W first, together) read back");
    end

    // Access in the first cycle after reset
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    repeat (5) @(posedge core_clk);
    core_rst_n <= 1'b1;
    host.write(16'h0010, 32'h1234_5678, ORDER_TOGETHER, response, ok, 1'b1);
    host.read(16'h0010, value, response, ok);
    expect_true(ok && value == 32'h1234_5678,
                "AXI4-Lite driver: access in the first cycle after reset");

    // Check the memory model with a fixed 1 us response delay
    axi.bready <= 1'b1;
    memory.delay_max_ps = 1_000_000;
    memory.delay_fixed = 1;
    memory.aw_ready_percent = 70;
    memory.w_ready_percent = 60;
    memory.error_burst = 5;
    begin
      automatic longint started = $time;
      for (int i = 0; i < 12; i++) master_burst(64'h1_0000 + 1024 * i, i == 11 ? 3 : 16, 8'(i));
      wait (b_seen == 12);
      expect_true($time - started >= 1_000_000 && b_errors == 1 && memory.protocol_errors == 0,
                  $sformatf(
                  "AXI memory: 12 bursts answered after 1 us, %0d SLVERR, %0d protocol errors",
                  b_errors,
                  memory.protocol_errors
                  ));
      begin
        automatic int bad = 0;
        for (int i = 0; i < 12; i++)
        for (int beat = 0; beat < (i == 11 ? 3 : 16); beat++)
        for (int b = 0; b < 64; b += 17)
        if (memory.read_byte(64'h1_0000 + 1024 * i + 64 * beat + b) != 8'(i + beat * 64 + b)) bad++;
        expect_true(bad == 0, "AXI memory: every beat stored");
      end
      expect_true(memory.outstanding_peak >= 2, $sformatf(
                  "AXI memory: %0d responses outstanding at peak", memory.outstanding_peak));
    end

    // Check memory survives a core reset in mid-burst
    memory.delay_fixed  = 0;
    memory.delay_max_ps = 200_000;
    memory.error_burst  = -1;
    fork
      master_burst(64'h2_0000, 16, 8'h40);
    join_none
    repeat (6) @(posedge core_clk);
    disable fork;
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    core_rst_n  <= 1'b0;
    repeat (4) @(posedge core_clk);
    core_rst_n <= 1'b1;
    expect_true(memory.read_byte(64'h1_0000 + 5) == 8'd5 && memory.protocol_errors == 0,
                "AXI memory: contents kept across a core reset");

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "environment check failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    int limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400_000;
    wait (core_cycles > limit);
    $display("watchdog: %0d core cycles (bursts %0d, responses seen %0d, master bursts %0d)",
             limit, memory.bursts, b_seen, master_bursts);
    $display("%0d passed, %0d failed", checks_passed, checks_failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
