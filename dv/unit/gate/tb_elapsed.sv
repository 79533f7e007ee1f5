// Elapsed-time converter testbench

module tb_elapsed;
  import ets_pkg::*;

  localparam int unsigned LATENCY = 7;
  localparam int unsigned RANDOM_VECTORS = 200_000;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_VECTORS + 10_000;

  import "DPI-C" function void elapsed_model(
    input longint unsigned minuend_sec,
    input int unsigned minuend_ns,
    input int unsigned minuend_frac,
    input longint unsigned subtrahend_sec,
    input int unsigned subtrahend_ns,
    input int unsigned subtrahend_frac,
    output int negative,
    output int overflow,
    output longint unsigned magnitude_high,
    output longint unsigned magnitude_low
  );

  typedef struct {
    longint unsigned      due;
    logic                 negative;
    logic                 overflow;
    logic [ELAPSED_W-1:0] magnitude;
  } expect_t;

  logic                      clk;
  ets_time_t                 minuend;
  ets_time_t                 subtrahend;
  logic                      negative;
  logic                      overflow;
  logic      [ELAPSED_W-1:0] magnitude;

  ets_elapsed u_dut (
      .clk       (clk),
      .minuend   (minuend),
      .subtrahend(subtrahend),
      .negative  (negative),
      .overflow  (overflow),
      .magnitude (magnitude)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle_count;
  expect_t         pending     [$];
  int unsigned     negatives;
  int unsigned     overflows;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle_count);
  end

  function automatic expect_t predict(input ets_time_t a, input ets_time_t b);
    expect_t         item;
    int              model_negative;
    int              model_overflow;
    longint unsigned high;
    longint unsigned low;
    elapsed_model(64'(a.sec), 32'(a.ns), 32'(a.frac), 64'(b.sec), 32'(b.ns), 32'(b.frac),
                  model_negative, model_overflow, high, low);
    item.negative  = (model_negative != 0);
    item.overflow  = (model_overflow != 0);
    item.magnitude = {high[ELAPSED_W-65:0], low};
    if (high >> (ELAPSED_W - 64) != 0) $fatal(1, "model magnitude above %0d bits", ELAPSED_W);
    return item;
  endfunction

  function automatic ets_time_t random_time(input int mode);
    ets_time_t value;
    value.sec  = {16'($urandom()), $urandom()};
    value.ns   = NS_W'($urandom_range(NS_PER_SEC - 1, 0));
    value.frac = FRAC_W'($urandom());
    unique case (mode)
      0: ;
      1: value.sec = SEC_W'($urandom_range(3, 0));
      2: value = '{sec: '1, ns: NS_W'(NS_PER_SEC - 1), frac: '1};
      3: value = '{sec: '0, ns: '0, frac: FRAC_W'($urandom_range(2, 0))};
      4: value.sec = SEC_W'($urandom_range(15, 0)) << $urandom_range(44, 0);
      5: value.ns = NS_W'($urandom());
      default: ;
    endcase
    return value;
  endfunction

  // Present one pair; the result is checked LATENCY cycles later
  task automatic present(input ets_time_t a, input ets_time_t b);
    @(negedge clk);
    minuend = a;
    subtrahend = b;
    pending.push_back(predict(a, b));
    pending[$].due = cycle_count + longint'(LATENCY);
  endtask

  // Compare every result with the model, LATENCY cycles after its pair. The
  // monitor updates the shared counts at once, so it uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (pending.size() > 0 && pending[0].due == cycle_count) begin
      expect_t item;
      item = pending.pop_front();
      if (negative === item.negative && overflow === item.overflow &&
          magnitude === item.magnitude) begin
        passed++;
        negatives += int'(item.negative);
        overflows += int'(item.overflow);
      end else begin
        failed++;
        if (failed <= 10) begin
          $error("got %b %b %h, expected %b %b %h", negative, overflow, magnitude, item.negative,
                 item.overflow, item.magnitude);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    ets_time_t a;
    ets_time_t b;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    negatives = 0;
    overflows = 0;
    minuend = '0;
    subtrahend = '0;

    // Directed pairs: equal times, one unit of 2^-16 ns either way, a whole
    // second either way, the extremes of the format
    $display("[%0d] directed pairs", cycle_count);
    present('0, '0);
    present('{sec: 0, ns: 0, frac: 1}, '0);
    present('0, '{sec: 0, ns: 0, frac: 1});
    present('{sec: 1, ns: 0, frac: 0}, '{sec: 0, ns: NS_W'(NS_PER_SEC - 1), frac: '1});
    present('{sec: 0, ns: NS_W'(NS_PER_SEC - 1), frac: '1}, '{sec: 1, ns: 0, frac: 0});
    present('{sec: '1, ns: NS_W'(NS_PER_SEC - 1), frac: '1}, '0);
    present('0, '{sec: '1, ns: NS_W'(NS_PER_SEC - 1), frac: '1});
    present('{sec: 5, ns: 512, frac: 0}, '{sec: 5, ns: 0, frac: 0});
    present('{sec: 5, ns: 0, frac: 0}, '{sec: 5, ns: 512, frac: 0});
    present('{sec: 4, ns: 512, frac: 0}, '{sec: 5, ns: 0, frac: 0});

    // Random pairs, many of them close to each other
    $display("[%0d] random pairs", cycle_count);
    for (int i = 0; i < RANDOM_VECTORS; i++) begin
      a = random_time($urandom_range(7, 0));
      b = random_time($urandom_range(7, 0));
      unique case ($urandom_range(
          5, 0
      ))
        0: b = a;
        1: b.sec = a.sec;
        2: begin
          b = a;
          b.sec = a.sec + SEC_W'($urandom_range(4, 0)) - SEC_W'(2);
          b.ns = a.ns + NS_W'($urandom_range(2047, 0) * 512) - NS_W'(1024 * 512);
        end
        default: ;
      endcase
      present(a, b);
      if (i % 50_000 == 0)
        $display("[%0d] %0d pairs, %0d passed, %0d failed", cycle_count, i, passed, failed);
    end
    repeat (LATENCY + 2) @(negedge clk);
    if (pending.size() != 0) begin
      failed++;
      $error("%0d results never checked", pending.size());
    end

    $display("negative results %0d, out of range %0d", negatives, overflows);
    if (negatives == 0 || overflows == 0) begin
      failed++;
      $error("random pairs missed negative or out-of-range results");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_elapsed failed");
    $finish;
  end

endmodule
