// One-port RAM test environment

module tb_ram_sp_env #(
    parameter int unsigned WIDTH        = 64,
    parameter int unsigned DEPTH        = 256,
    parameter bit          INPUT_STAGE  = 1'b0,
    parameter bit          OUTPUT_STAGE = 1'b0,
    parameter int unsigned GROUP_MACROS = 8,
    parameter int unsigned OPS          = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LATENCY = 1 + int'(INPUT_STAGE) + int'(OUTPUT_STAGE);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model    [DEPTH];
  bit                written  [DEPTH];
  bit                check    [LATENCY];
  logic [ WIDTH-1:0] expected [LATENCY];

  ets_ram_sp #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .INPUT_STAGE (INPUT_STAGE),
      .OUTPUT_STAGE(OUTPUT_STAGE),
      .GROUP_MACROS(GROUP_MACROS)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Compare the read that was presented LATENCY cycles ago
  task automatic check_read();
    if (check[LATENCY-1]) begin
      if (rdata !== expected[LATENCY-1]) begin
        failed++;
        $display("ERROR: ram_sp %0dx%0d: read %0h, expected %0h", DEPTH, WIDTH, rdata,
                 expected[LATENCY-1]);
      end else begin
        passed++;
      end
    end
    for (int i = LATENCY - 1; i > 0; i--) begin
      check[i]    = check[i-1];
      expected[i] = expected[i-1];
    end
    check[0] = 1'b0;
  endtask

  // Random writes and reads, each read checked when its word is due
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    foreach (check[i]) check[i] = 1'b0;
    foreach (expected[i]) expected[i] = '0;
    foreach (written[i]) written[i] = 1'b0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_read();
      en    = ($urandom_range(3) != 0);
      we    = ($urandom_range(1) == 0);
      addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        check[0]    = 1'b1;
        expected[0] = model[addr];
      end
    end
    repeat (LATENCY) begin
      @(negedge clk);
      en = 1'b0;
      check_read();
    end
    $display("ram_sp %0dx%0d, latency %0d: %0d reads checked", DEPTH, WIDTH, LATENCY, passed);
    done = 1'b1;
  end

endmodule
