// Sync bus test environment, one clock pairing

module tb_sync_bus_env #(
    parameter int unsigned SRC_HALF = 938,
    parameter int unsigned DST_HALF = 3200,
    parameter int unsigned VALUES = 600,
    parameter int unsigned RESETS = 80,
    parameter string NAME = "env"
) (
    output logic done,
    output int   passed,
    output int   failed
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned WIDTH = 48;

  typedef struct {
    logic [WIDTH-1:0] value;
    bit               lossable;
  } entry_t;

  logic                    src_clk;
  logic                    dst_clk;
  logic                    src_rst_n;
  logic                    dst_rst_n;
  logic                    src_send;
  logic        [WIDTH-1:0] src_data;
  logic                    src_busy;
  logic                    src_done;
  logic                    src_ready;
  logic                    src_peer_reset;
  logic                    dst_valid;
  logic        [WIDTH-1:0] dst_data;
  logic                    dst_ready;
  logic                    dst_peer_reset;

  entry_t                  model              [$];
  logic        [WIDTH-1:0] next_value;
  int unsigned             send_rate;
  bit                      sender_on;
  bit                      first_send_armed;
  bit                      first_send_flushed;
  logic        [WIDTH-1:0] first_send_value;
  bit                      first_send_seen;
  int unsigned             sent;
  int unsigned             delivered;
  int unsigned             completed;
  int unsigned             completed_at_first;
  int unsigned             lost;
  bit                      saw_src_peer_reset;
  bit                      saw_dst_peer_reset;

  ets_sync_bus #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk       (src_clk),
      .src_rst_n     (src_rst_n),
      .src_send      (src_send),
      .src_data      (src_data),
      .src_busy      (src_busy),
      .src_done      (src_done),
      .src_ready     (src_ready),
      .src_peer_reset(src_peer_reset),
      .dst_clk       (dst_clk),
      .dst_rst_n     (dst_rst_n),
      .dst_valid     (dst_valid),
      .dst_data      (dst_data),
      .dst_ready     (dst_ready),
      .dst_peer_reset(dst_peer_reset)
  );

  // Run unrelated clocks
  initial begin
    src_clk = 1'b0;
    #(SRC_HALF / 3);
    forever #(SRC_HALF) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    forever #(DST_HALF) dst_clk = !dst_clk;
  end

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(input string message);
    failed++;
    $display("ERROR: %s: %s at %0t", NAME, message, $time);
  endfunction

  // Drive sends between edges
  always @(negedge src_clk) begin
    src_send <= 1'b0;
    if (first_send_armed && !src_ready) begin
      first_send_flushed <= 1'b1;
    end
    if (first_send_armed && first_send_flushed && src_ready) begin
      if (src_busy) begin
        fail("busy in the first ready cycle");
      end else begin
        src_send <= 1'b1;
        src_data <= next_value;
        first_send_value <= next_value;
        first_send_armed <= 1'b0;
        first_send_flushed <= 1'b0;
      end
    end else if (sender_on && !src_busy && ($urandom_range(99) < send_rate)) begin
      src_send <= 1'b1;
      src_data <= next_value;
    end
  end

  // Record accepted values, and mark the queue lossable while sends are held off
  always @(posedge src_clk) begin
    if (!src_ready) begin
      foreach (model[i]) model[i].lossable = 1'b1;
    end
    if (src_send && !src_busy) begin
      model.push_back('{value: src_data, lossable: 1'b0});
      next_value = next_value + 1;
      sent++;
      if (src_data == first_send_value) begin
        completed_at_first = completed;
      end
    end
    if (src_done && src_rst_n) begin
      completed++;
    end
  end

  // Note each side seeing the other side's reset
  always @(posedge src_clk) begin
    if (src_peer_reset) saw_src_peer_reset = 1'b1;
  end

  always @(posedge dst_clk) begin
    if (dst_peer_reset) saw_dst_peer_reset = 1'b1;
  end

  // Check every value taken by the destination
  always @(posedge dst_clk) begin
    if (dst_valid && dst_rst_n) begin
      while ((model.size() > 0) && (model[0].value != dst_data) && model[0].lossable) begin
        void'(model.pop_front());
        lost++;
      end
      if ((model.size() > 0) && (model[0].value == dst_data)) begin
        void'(model.pop_front());
        delivered++;
        pass();
        if (dst_data == first_send_value) begin
          first_send_seen = 1'b1;
        end
      end else begin
        fail($sformatf("value %0h was never sent or is out of order", dst_data));
      end
    end
  end

  task automatic wait_src(input int unsigned cycles);
    repeat (cycles) @(posedge src_clk);
  endtask

  task automatic wait_dst(input int unsigned cycles);
    repeat (cycles) @(posedge dst_clk);
  endtask

  // Apply a reset of one side, synchronous to its clock
  task automatic reset_src(input int unsigned cycles);
    @(posedge src_clk);
    src_rst_n <= 1'b0;
    wait_src(cycles);
    src_rst_n <= 1'b1;
  endtask

  task automatic reset_dst(input int unsigned cycles);
    @(posedge dst_clk);
    dst_rst_n <= 1'b0;
    wait_dst(cycles);
    dst_rst_n <= 1'b1;
  endtask

  task automatic wait_both_ready();
    while (!(src_ready && dst_ready)) begin
      @(posedge dst_clk);
    end
  endtask

  task automatic drop_lossable();
    while ((model.size() > 0) && model[0].lossable) begin
      void'(model.pop_front());
      lost++;
    end
  endtask

  // The value sent in the first ready cycle arrives, completes, and nothing else follows
  task automatic check_first_send(input string where);
    int unsigned timeout;
    first_send_seen = 1'b0;
    wait (!first_send_armed);
    wait_both_ready();
    drop_lossable();
    timeout = 0;
    while (!first_send_seen && (timeout < 100)) begin
      @(posedge dst_clk);
      timeout++;
    end
    if (!first_send_seen) fail({where, ": value sent in the first ready cycle was not delivered"});
    else pass();
    wait_src(8);
    if (completed != completed_at_first + 1)
      fail($sformatf(
           "%s: %0d completions for the first value", where, completed - completed_at_first));
    else pass();
    wait_dst(20);
    if (model.size() != 0) fail({where, ": values left over after the flush"});
    else pass();
  endtask

  // Let everything arrive and compare counts
  task automatic drain(input string where, input bit exact);
    sender_on = 1'b0;
    wait_src(10);
    wait_dst(20);
    wait_src(10);
    drop_lossable();
    if (model.size() != 0)
      fail($sformatf("%s: %0d values sent but never delivered", where, model.size()));
    else pass();
    if (src_busy) fail({where, ": still busy after the drain"});
    else pass();
    if (exact) begin
      if ((completed != sent) || (delivered != sent)) begin
        fail($sformatf(
             "%s: %0d sent, %0d delivered, %0d completed", where, sent, delivered, completed));
      end else begin
        pass();
      end
    end
  endtask

  // Sequence
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    src_send = 1'b0;
    src_data = '0;
    next_value = 48'h1;
    send_rate = 50;
    sender_on = 1'b0;
    first_send_armed = 1'b0;
    first_send_flushed = 1'b0;
    first_send_value = '0;
    first_send_seen = 1'b0;
    sent = 0;
    delivered = 0;
    completed = 0;
    completed_at_first = 0;
    lost = 0;

    // Leave reset
    wait_src(4);
    wait_dst(4);
    first_send_armed = 1'b1;
    fork
      begin
        @(posedge src_clk);
        src_rst_n <= 1'b1;
      end
      begin
        @(posedge dst_clk);
        dst_rst_n <= 1'b1;
      end
    join
    check_first_send("start");

    // Random rates, no resets
    $display("%s: random sends, %0d values", NAME, VALUES);
    sender_on = 1'b1;
    while (delivered < VALUES) begin
      send_rate = $urandom_range(100, 5);
      wait_dst($urandom_range(100, 10));
    end
    drain("random", 1'b1);

    // Resets of each side alone and together in mid-traffic
    for (int round = 0; round < RESETS; round++) begin
      int unsigned which;
      int unsigned length;
      bit          quiet;
      string       where;
      which = $urandom_range(2);
      length = $urandom_range(12, 1);
      quiet = (round % 2) == 1;
      where = $sformatf(
          "reset %0d (%s, %0d cycles%s)",
          round,
          (which == 0) ? "source" : ((which == 1) ? "destination" : "both"),
          length,
          quiet ? ", quiet" : ""
      );
      $display("%s: %s", NAME, where);
      saw_src_peer_reset = 1'b0;
      saw_dst_peer_reset = 1'b0;
      sender_on = 1'b1;
      send_rate = $urandom_range(100, 30);
      wait_dst($urandom_range(60, 5));
      if (quiet) begin
        sender_on = 1'b0;
      end
      case (which)
        0: reset_src(length);
        1: reset_dst(length);
        default: begin
          // Overlap the two resets with their own lengths and a random start
          fork
            reset_src(length);
            begin
              wait_dst($urandom_range(6));
              reset_dst($urandom_range(12, 1));
            end
          join
        end
      endcase

      // Arm the first access only once both resets have been applied, so
      // that a later reset cannot flush it
      if (quiet) begin
        first_send_armed = 1'b1;
      end
      if (quiet) begin
        check_first_send(where);
      end else begin
        wait_both_ready();
        wait_dst($urandom_range(60, 5));
        drain(where, 1'b0);
      end
      if ((which != 1) && !saw_dst_peer_reset)
        fail({where, ": destination did not see the source reset"});
      else pass();
      if ((which != 0) && !saw_src_peer_reset)
        fail({where, ": source did not see the destination reset"});
      else pass();
    end

    $display("%s: %0d values delivered, %0d lost to resets", NAME, delivered, lost);
    done = 1'b1;
  end

endmodule
