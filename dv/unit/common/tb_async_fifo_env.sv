// Async FIFO test environment, one clock pairing

module tb_async_fifo_env #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WR_HALF = 3200,
    parameter int unsigned RD_HALF = 938,
    parameter int unsigned WORDS = 4000,
    parameter int unsigned RESETS = 80,
    parameter string NAME = "env"
) (
    output logic done,
    output int   passed,
    output int   failed
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned WIDTH = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  typedef struct {
    logic [WIDTH-1:0] value;
    bit               lossable;
  } entry_t;

  logic                    wr_clk;
  logic                    rd_clk;
  logic                    wr_rst_n;
  logic                    rd_rst_n;
  logic                    wr_push;
  logic        [WIDTH-1:0] wr_data;
  logic        [PTR_W-1:0] wr_free;
  logic                    wr_ready;
  logic                    wr_peer_reset;
  logic                    rd_valid;
  logic        [WIDTH-1:0] rd_data;
  logic                    rd_pop;
  logic                    rd_ready;
  logic                    rd_peer_reset;

  entry_t                  model              [$];
  logic        [WIDTH-1:0] next_value;
  int unsigned             push_rate;
  int unsigned             pop_rate;
  bit                      writer_on;
  bit                      reader_on;
  bit                      first_push_armed;
  bit                      first_push_flushed;
  logic        [WIDTH-1:0] first_push_value;
  bit                      first_push_seen;
  int unsigned             delivered;
  int unsigned             lost;
  bit                      saw_wr_peer_reset;
  bit                      saw_rd_peer_reset;

  // The FIFO under test clears on every reset and never drains
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    rd_draining;
  logic                    rd_drain_final;
  /* verilator lint_on UNUSEDSIGNAL */

  ets_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk          (wr_clk),
      .wr_rst_n        (wr_rst_n),
      .wr_push         (wr_push),
      .wr_data         (wr_data),
      .wr_free         (wr_free),
      .wr_ready        (wr_ready),
      .wr_peer_reset   (wr_peer_reset),
      .rd_clk          (rd_clk),
      .rd_rst_n        (rd_rst_n),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_pop          (rd_pop),
      .rd_ready        (rd_ready),
      .rd_peer_reset   (rd_peer_reset),
      .rd_drain_release(1'b0),
      .rd_draining     (rd_draining),
      .rd_drain_final  (rd_drain_final)
  );

  // Run unrelated clocks
  initial begin
    wr_clk = 1'b0;
    #(WR_HALF / 3);
    forever #(WR_HALF) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    forever #(RD_HALF) rd_clk = !rd_clk;
  end

  function automatic void pass();
    passed++;
  endfunction

  function automatic void fail(input string message);
    failed++;
    $display("ERROR: %s: %s at %0t", NAME, message, $time);
  endfunction

  // Drive pushes between edges
  always @(negedge wr_clk) begin
    wr_push <= 1'b0;
    if (first_push_armed && !wr_ready) begin
      first_push_flushed <= 1'b1;
    end
    if (first_push_armed && first_push_flushed && wr_ready) begin
      if (wr_free == '0) begin
        fail("no room shown in the first ready cycle");
      end else begin
        wr_push <= 1'b1;
        wr_data <= next_value;
        first_push_value <= next_value;
        first_push_armed <= 1'b0;
        first_push_flushed <= 1'b0;
      end
    end else if (writer_on && (wr_free != '0) && ($urandom_range(99) < push_rate)) begin
      wr_push <= 1'b1;
      wr_data <= next_value;
    end
  end

  // Record accepted words, and mark the queue lossable while writes are held off
  always @(posedge wr_clk) begin
    if (!wr_ready) begin
      foreach (model[i]) model[i].lossable = 1'b1;
    end
    if (wr_push && (wr_free != '0)) begin
      model.push_back('{value: wr_data, lossable: 1'b0});
      next_value = next_value + 1;
    end
  end

  // Note each side seeing the other side's reset
  always @(posedge wr_clk) begin
    if (wr_peer_reset) saw_wr_peer_reset = 1'b1;
  end

  always @(posedge rd_clk) begin
    if (rd_peer_reset) saw_rd_peer_reset = 1'b1;
  end

  // Drive pops between edges
  always @(negedge rd_clk) begin
    rd_pop <= reader_on && rd_valid && ($urandom_range(99) < pop_rate);
  end

  // Check every popped word against the model
  always @(posedge rd_clk) begin
    if (rd_pop && rd_valid) begin
      while ((model.size() > 0) && (model[0].value != rd_data) && model[0].lossable) begin
        void'(model.pop_front());
        lost++;
      end
      if ((model.size() > 0) && (model[0].value == rd_data)) begin
        void'(model.pop_front());
        delivered++;
        pass();
        if (rd_data == first_push_value) begin
          first_push_seen = 1'b1;
        end
      end else begin
        fail($sformatf("word %0h was never pushed or is out of order", rd_data));
      end
    end
  end

  task automatic wait_wr(input int unsigned cycles);
    repeat (cycles) @(posedge wr_clk);
  endtask

  task automatic wait_rd(input int unsigned cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  // Apply a reset of one side, synchronous to its clock
  task automatic reset_write(input int unsigned cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    wait_wr(cycles);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read(input int unsigned cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    wait_rd(cycles);
    rd_rst_n <= 1'b1;
  endtask

  task automatic wait_both_ready();
    while (!(wr_ready && rd_ready)) begin
      @(posedge rd_clk);
    end
  endtask

  // After a flush with nothing pushed, both sides must be empty
  task automatic check_empty(input string where);
    wait_both_ready();
    wait_rd(8);
    wait_wr(5);
    if (rd_valid) fail({where, ": read side not empty after the flush"});
    else pass();
    if (wr_free != PTR_W'(DEPTH)) fail({where, ": write side not empty after the flush"});
    else pass();
    while ((model.size() > 0) && model[0].lossable) begin
      void'(model.pop_front());
      lost++;
    end
  endtask

  // The word pushed in the first ready cycle is the first one out
  task automatic check_first_push(input string where);
    int unsigned timeout;
    first_push_seen = 1'b0;
    wait_both_ready();
    // Nothing from before the flush may appear once both sides are ready
    while ((model.size() > 0) && model[0].lossable) begin
      void'(model.pop_front());
      lost++;
    end
    reader_on = 1'b1;
    pop_rate  = 100;
    timeout   = 0;
    while (!first_push_seen && (timeout < 200)) begin
      @(posedge rd_clk);
      timeout++;
    end
    if (!first_push_seen) fail({where, ": word pushed in the first ready cycle was not delivered"});
    else pass();
  endtask

  // Drain what is left and check nothing is missing
  task automatic drain(input string where);
    writer_on = 1'b0;
    reader_on = 1'b1;
    pop_rate  = 100;
    wait_wr(4);
    wait_rd(4 * DEPTH + 40);
    if (rd_valid) fail({where, ": FIFO did not drain"});
    else pass();
    while ((model.size() > 0) && model[0].lossable) begin
      void'(model.pop_front());
      lost++;
    end
    if (model.size() != 0)
      fail($sformatf("%s: %0d words pushed but never delivered", where, model.size()));
    else pass();
  endtask

  // Sequence
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_push = 1'b0;
    wr_data = '0;
    rd_pop = 1'b0;
    next_value = 64'h1;
    push_rate = 50;
    pop_rate = 50;
    writer_on = 1'b0;
    reader_on = 1'b0;
    first_push_armed = 1'b0;
    first_push_flushed = 1'b0;
    first_push_value = '0;
    first_push_seen = 1'b0;
    delivered = 0;
    lost = 0;

    // Leave reset
    wait_wr(4);
    wait_rd(4);
    fork
      begin
        @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end
      begin
        @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
    join
    first_push_armed = 1'b1;
    check_first_push("start");
    check_empty("start");

    // Random rates, no resets
    $display("%s: random traffic, %0d words", NAME, WORDS);
    writer_on = 1'b1;
    reader_on = 1'b1;
    while (delivered < WORDS) begin
      push_rate = $urandom_range(100, 5);
      pop_rate  = $urandom_range(100, 5);
      wait_rd($urandom_range(200, 10));
    end
    drain("random");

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
          (which == 0) ? "write" : ((which == 1) ? "read" : "both"),
          length,
          quiet ? ", quiet" : ""
      );
      $display("%s: %s", NAME, where);
      saw_wr_peer_reset = 1'b0;
      saw_rd_peer_reset = 1'b0;
      writer_on = 1'b1;
      reader_on = 1'b1;
      push_rate = $urandom_range(100, 30);
      pop_rate = $urandom_range(100, 10);
      wait_rd($urandom_range(120, 20));
      if (quiet) begin
        writer_on = 1'b0;
      end
      case (which)
        0: reset_write(length);
        1: reset_read(length);
        default: begin
          // Overlap the two resets with their own lengths and a random start
          fork
            reset_write(length);
            begin
              wait_rd($urandom_range(6));
              reset_read($urandom_range(12, 1));
            end
          join
        end
      endcase

      // Arm the first access only once both resets have been applied, so
      // that a later reset cannot flush it
      if (quiet) begin
        first_push_armed = 1'b1;
      end
      if (quiet) begin
        reader_on = 1'b0;
        wait (!first_push_armed);
        wait_wr(1);
        check_first_push(where);
        check_empty(where);
      end else begin
        wait_both_ready();
        wait_rd($urandom_range(200, 20));
        drain(where);
      end
      if ((which != 1) && !saw_rd_peer_reset)
        fail({where, ": read side did not see the write reset"});
      else pass();
      if ((which != 0) && !saw_wr_peer_reset)
        fail({where, ": write side did not see the read reset"});
      else pass();
    end

    drain("end");
    $display("%s: %0d words delivered, %0d lost to resets", NAME, delivered, lost);
    done = 1'b1;
  end

endmodule
