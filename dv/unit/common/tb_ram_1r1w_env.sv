// Two-port RAM test environment

module tb_ram_1r1w_env #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;
  logic        [ WIDTH-1:0] model      [DEPTH];
  bit                       written    [DEPTH];
  bit                       check;
  logic        [ WIDTH-1:0] expected;
  int unsigned              collisions;

  ets_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Random writes and reads, often to the same address, each read checked
  // in the next cycle against the word before the write
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    check = 1'b0;
    expected = '0;
    collisions = 0;
    foreach (written[i]) written[i] = 1'b0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (check) begin
        if (rd_data !== expected) begin
          failed++;
          $display("ERROR: ram_1r1w %0dx%0d: read %0h, expected %0h", DEPTH, WIDTH, rd_data,
                   expected);
        end else begin
          passed++;
        end
      end
      wr_en   = ($urandom_range(1) == 0);
      rd_en   = ($urandom_range(2) != 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      check   = rd_en && written[rd_addr];
      if (check) begin
        expected = model[rd_addr];
        if (wr_en && (wr_addr == rd_addr)) collisions++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    $display("ram_1r1w %0dx%0d: %0d reads checked, %0d during a write of the same word", DEPTH,
             WIDTH, passed, collisions);
    done = 1'b1;
  end

endmodule
