// Stream verdict testbench

module tb_stream_verdict;
  import ets_pkg::*;
  import ets_checker_pkg::*;

  import "DPI-C" function void stream_model_verdict(
    input longint remainder,
    input int cycle,
    input int offset,
    input int length,
    input int shift,
    output int early,
    output int late,
    output int bin
  );

  localparam int unsigned PHASE_LATENCY = 9;
  localparam int unsigned CYCLE_AT = 3;
  localparam int unsigned LOOKUP_AT = 5;
  localparam int unsigned REMAINDER_AT = 10 + PHASE_LATENCY;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned FRAMES = 200_000;

  typedef struct {
    bit                     valid;
    logic [PORT_W-1:0]      port;
    logic [CTX_IDX_W-1:0]   index;
    bit                     hit;
    logic [STREAM_ID_W-1:0] id;
    int unsigned            offset;
    int unsigned            length;
    int unsigned            shift;
    int unsigned            cycle;
    longint unsigned        remainder;
  } frame_t;

  logic clk;
  logic rst_n;

  logic                                   start_grant;
  logic                  [    PORT_W-1:0] start_port;
  logic                  [ CTX_IDX_W-1:0] start_index;
  logic                                   lookup_hit;
  logic                  [STREAM_ID_W-1:0] lookup_id;
  logic                  [   WINDOW_W-1:0] lookup_offset;
  logic                  [   WINDOW_W-1:0] lookup_length;
  logic                  [            4:0] lookup_bin_shift;
  logic                  [    CYCLE_W-1:0] cycle;
  logic                  [      REM_W-1:0] remainder;

  // Keep the late key path idle; test-checker and the top-level late key
  // tests run it
  logic                                   key_grant = 1'b0;
  logic                  [    PORT_W-1:0] key_port = '0;
  logic                  [ CTX_IDX_W-1:0] key_index = '0;
  logic                  [    CYCLE_W-1:0] context_cycle[NUM_PORTS][CTX_DEPTH] = '{default: '0};
  logic                  [      REM_W-1:0] context_remainder[NUM_PORTS][CTX_DEPTH] = '{default: '0};
  logic                                   stream_key;
  logic                                   stream_write;
  logic                  [    PORT_W-1:0] stream_port;
  logic                  [ CTX_IDX_W-1:0] stream_index;
  ets_ctx_stream_t                        stream;

  ets_checker_stream #(
      .PHASE_LATENCY(PHASE_LATENCY)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_grant     (start_grant),
      .start_port      (start_port),
      .start_index     (start_index),
      .key_grant        (key_grant),
      .key_port         (key_port),
      .key_index        (key_index),
      .context_cycle    (context_cycle),
      .context_remainder(context_remainder),
      .lookup_hit      (lookup_hit),
      .lookup_id       (lookup_id),
      .lookup_offset   (lookup_offset),
      .lookup_length   (lookup_length),
      .lookup_bin_shift(lookup_bin_shift),
      .cycle           (cycle),
      .remainder       (remainder),
      .stream_write    (stream_write),
      .stream_port     (stream_port),
      .stream_index    (stream_index),
      .stream          (stream),
      .stream_key      (stream_key)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  frame_t          history     [HISTORY];
  frame_t          expected    [$];
  longint unsigned cycle_count;
  int unsigned     issued;
  int unsigned     passed;
  int unsigned     failed;
  int unsigned     early_count;
  int unsigned     late_count;
  int unsigned     inside_count;
  int unsigned     latency;
  longint unsigned issued_at   [$];

  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("FAIL %s", what);
    end
  endtask

  // Cycle times: small, powers of two, odd and near the top of the range
  function automatic int unsigned random_cycle();
    case ($urandom_range(5, 0))
      0: return $urandom_range(16, 1);
      1: return 1 << $urandom_range(29, 0);
      2: return CYCLE_MAX - $urandom_range(3, 0);
      3: return 333_333;
      4: return $urandom_range(1_000_000, 1);
      default: return $urandom_range(CYCLE_MAX, 1);
    endcase
  endfunction

  // A frame placed on a window edge, half-way point or anywhere
  function automatic frame_t random_frame();
    frame_t f;
    longint unsigned span;
    longint unsigned start;
    longint unsigned d;
    f.valid = 1'b1;
    f.port = PORT_W'($urandom());
    f.index = CTX_IDX_W'($urandom());
    f.hit = $urandom_range(7, 0) != 0;
    f.id = STREAM_ID_W'($urandom());
    f.cycle = random_cycle();
    f.shift = $urandom_range(31, 0);
    span = 256 * longint'(f.cycle);
    case ($urandom_range(3, 0))
      0: f.offset = $urandom();
      1: f.offset = f.cycle - 1;
      2: f.offset = f.cycle + $urandom_range(3, 0);
      default: f.offset = $urandom_range(f.cycle - 1, 0);
    endcase
    case ($urandom_range(4, 0))
      0: f.length = 0;
      1: f.length = f.cycle - $urandom_range(1, 0);
      2: f.length = $urandom();
      default: f.length = $urandom_range(f.cycle, 0);
    endcase
    case ($urandom_range(5, 0))
      0: d = 256 * longint'(f.length);
      1: d = 256 * longint'(f.length) - 1;
      2: d = (256 * (longint'(f.cycle) + longint'(f.length))) / 2;
      3: d = (256 * (longint'(f.cycle) + longint'(f.length)) + 1) / 2 - 1;
      4: d = 0;
      default: d = {$urandom(), $urandom()};
    endcase
    d = d % span;
    start = 256 * longint'(f.offset % f.cycle);
    f.remainder = (d + start) % span;
    return f;
  endfunction

  // Drive each input in the cycle the unit expects it
  always @(negedge clk) begin
    frame_t f;
    frame_t at_cycle;
    frame_t at_lookup;
    frame_t at_remainder;
    if (rst_n && issued < FRAMES && $urandom_range(3, 0) != 0) begin
      f = random_frame();
      issued++;
      expected.push_back(f);
      issued_at.push_back(cycle_count);
    end else begin
      f = '{default: 0};
    end
    history[cycle_count%HISTORY] = f;
    start_grant = f.valid;
    start_port = f.port;
    start_index = f.index;
    at_cycle = history[(cycle_count+HISTORY-CYCLE_AT)%HISTORY];
    at_lookup = history[(cycle_count+HISTORY-LOOKUP_AT)%HISTORY];
    at_remainder = history[(cycle_count+HISTORY-REMAINDER_AT)%HISTORY];
    cycle = CYCLE_W'(at_cycle.cycle);
    lookup_hit = at_lookup.hit;
    lookup_id = at_lookup.id;
    lookup_offset = at_lookup.offset;
    lookup_length = at_lookup.length;
    lookup_bin_shift = 5'(at_lookup.shift);
    remainder = REM_W'(at_remainder.remainder);
  end

  // Compare every context write with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count = 0;
    end else begin
      if (stream_write) begin
        frame_t f;
        int early;
        int late;
        int bin;
        if (expected.size() == 0) begin
          check(1'b0, "context write with no frame");
        end else begin
          f = expected.pop_front();
          latency = int'(cycle_count - issued_at.pop_front());
          stream_model_verdict(f.remainder, int'(f.cycle), int'(f.offset), int'(f.length),
                               int'(f.shift), early, late, bin);
          if (!f.hit) begin
            early = 0;
            late = 0;
            bin = 0;
          end
          early_count += early;
          late_count += late;
          inside_count += int'(f.hit && !early && !late);
          check(stream_port == f.port && stream_index == f.index, "context port and index");
          check(stream.hit == f.hit && stream.id == (f.hit ? f.id : '0), "hit and id");
          check(stream.early == early[0] && stream.late == late[0] && stream.bin == 5'(bin),
                $sformatf(
                "C %0d offset %0d length %0d R %0d shift %0d: early %0d late %0d bin %0d, model %0d %0d %0d",
                f.cycle, f.offset, f.length, f.remainder, f.shift, stream.early, stream.late,
                stream.bin, early, late, bin));
        end
      end
      cycle_count++;
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    issued = 0;
    early_count = 0;
    late_count = 0;
    inside_count = 0;
    foreach (history[i]) history[i] = '{default: 0};
    rst_n = 1'b0;
    start_grant = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("case: %0d random frames on window edges, half-way points and cycle ends", FRAMES);
    while (issued < FRAMES || expected.size() != 0) begin
      @(posedge clk);
      if (cycle_count > 10 * FRAMES) $fatal(1, "watchdog: %0d cycles", cycle_count);
    end
    $display("[%0d] %0d in window, %0d early, %0d late, context write %0d cycles after the grant",
             cycle_count, inside_count, early_count, late_count, latency);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("stream verdict testbench failed");
    $finish;
  end

endmodule
