// Stream id testbench of a small table

module tb_stream_ids;
  import ets_pkg::*;
  import ets_stream_pkg::*;

  localparam int unsigned STREAMS = 256;
  localparam int unsigned COMMAND_TIMEOUT = 20_000;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  // Register word offsets in the window
  localparam logic [9:0] A_KEY = 10'h000;
  localparam logic [9:0] A_KEY_CTRL = 10'h028;
  localparam logic [9:0] A_ID = 10'h02C;
  localparam logic [9:0] A_OFFSET = 10'h030;
  localparam logic [9:0] A_LENGTH = 10'h034;
  localparam logic [9:0] A_BIN_SHIFT = 10'h038;
  localparam logic [9:0] A_CMD = 10'h03C;
  localparam logic [9:0] A_STATUS = 10'h040;
  localparam logic [9:0] A_COUNT = 10'h044;
  localparam logic [9:0] A_RD_KEY = 10'h080;
  localparam logic [9:0] A_RD_ID = 10'h0AC;
  localparam logic [9:0] A_RD_OFFSET = 10'h0B0;

  logic clk;
  logic rst_n;

  ets_stream_if lk ();
  ets_regwin_if win ();

  ets_stream_table #(
      .STREAMS(STREAMS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .lookup(lk),
      .win   (win)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle_count;

  // Count cycles and stop a hung run
  initial begin
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count > WATCHDOG_CYCLES) begin
        $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    end
  end

  // Report a check
  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // An L2 key of port 0 built from a number
  function automatic ets_stream_key_t l2_key(input int unsigned number);
    ets_stream_key_t key;
    key.kind = KEY_L2;
    key.port = '0;
    key.data = KEY_DATA_W'({32'h0200_5E00, 32'(number) * 32'h9E37_79B9});
    return key;
  endfunction

  // Register window accesses
  task automatic reg_write(input logic [9:0] addr, input logic [31:0] data);
    @(negedge clk);
    win.write = 1'b1;
    win.write_addr = addr;
    win.write_data = data;
    win.write_strb = 4'hF;
    @(negedge clk);
    win.write = 1'b0;
    check(win.write_hit, $sformatf("write hit at %03h", addr));
  endtask

  task automatic reg_read(input logic [9:0] addr, output logic [31:0] data);
    @(negedge clk);
    win.read = 1'b1;
    win.read_addr = addr;
    @(negedge clk);
    win.read = 1'b0;
    check(win.read_hit, $sformatf("read hit at %03h", addr));
    data = win.read_data;
  endtask

  // Run one command on a key and id, and return its status
  task automatic command(input ets_stream_op_e op, input ets_stream_key_t key,
                         input int unsigned id, output ets_status_e status);
    logic [31:0] value;
    int unsigned waited;
    for (int w = 0; w < 10; w++) reg_write(A_KEY + 10'(4 * w), 32'(key.data >> (32 * w)));
    reg_write(A_KEY_CTRL, {25'd0, 3'(key.port), 2'd0, key.kind});
    reg_write(A_ID, id);
    reg_write(A_OFFSET, 1000 + id);
    reg_write(A_LENGTH, 500);
    reg_write(A_BIN_SHIFT, 4);
    reg_write(A_CMD, 32'(op));
    waited = 0;
    do begin
      reg_read(A_STATUS, value);
      waited += 2;
    end while (value[4] && waited < COMMAND_TIMEOUT);
    check(!value[4], $sformatf("command %0d done within %0d cycles", op, COMMAND_TIMEOUT));
    status = ets_status_e'(value[3:0]);
  endtask

  task automatic insert_expect(input ets_stream_key_t key, input int unsigned id,
                               input ets_status_e expected);
    ets_status_e status;
    command(OP_INSERT, key, id, status);
    $display("[%0d] insert id %0d: status %0d", cycle_count, id, status);
    check(status == expected, $sformatf(
          "insert id %0d status %0d, expected %0d", id, status, expected));
  endtask

  // Read an entry back by its id and check its key and fields
  task automatic read_id_expect(input ets_stream_key_t key, input int unsigned id,
                                input bit present);
    ets_status_e status;
    logic [31:0] value;
    command(OP_READ_ID, key, id, status);
    $display("[%0d] read id %0d: status %0d", cycle_count, id, status);
    check(status == (present ? ST_OK : ST_NOT_FOUND), $sformatf(
          "read id %0d status %0d, expected present %0d", id, status, present));
    if (present && status == ST_OK) begin
      reg_read(A_RD_ID, value);
      check(value == 32'(id), $sformatf("read-back id %0d, expected %0d", value, id));
      reg_read(A_RD_KEY, value);
      check(value == 32'(key.data), $sformatf("read-back key word 0 of id %0d", id));
      reg_read(A_RD_OFFSET, value);
      check(value == 1000 + id, $sformatf("read-back offset of id %0d", id));
    end
  endtask

  // Look a key up as a frame would, and check the id returned
  task automatic lookup_expect(input ets_stream_key_t key, input int unsigned id);
    int unsigned waited;
    @(negedge clk);
    lk.lookup_valid = 1'b1;
    lk.lookup_key   = key;
    lk.lookup_tag   = 8'h5A;
    @(negedge clk);
    lk.lookup_valid = 1'b0;
    waited = 0;
    while (!lk.result_valid && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(lk.result_valid && lk.result_tag == 8'h5A, "lookup answered");
    check(lk.result_hit && lk.result_id == STREAM_ID_W'(id), $sformatf(
          "lookup hit %0d id %0d, expected id %0d", lk.result_hit, lk.result_id, id));
    check(lk.result_offset == 1000 + id && lk.result_length == 500 && lk.result_bin_shift == 4,
          $sformatf("lookup window of id %0d", id));
  endtask

  initial begin
    ets_stream_key_t key_44;
    ets_stream_key_t key_300;
    ets_stream_key_t key_top;
    ets_stream_key_t key_other;
    logic [31:0] value;
    ets_status_e status;

    passed = 0;
    failed = 0;
    win.write = 1'b0;
    win.read = 1'b0;
    win.write_addr = '0;
    win.read_addr = '0;
    win.write_data = '0;
    win.write_strb = '0;
    lk.lookup_valid = 1'b0;
    lk.lookup_key = '0;
    lk.lookup_tag = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Wait for the clear after reset
    do begin
      repeat (64) @(posedge clk);
      reg_read(A_STATUS, value);
    end while (value[4] && cycle_count < 20_000);
    $display("[%0d] table of %0d streams ready", cycle_count, STREAMS);

    key_44 = l2_key(1);
    key_300 = l2_key(2);
    key_top = l2_key(3);
    key_other = l2_key(4);

    $display("case: ids 44, 300 and 4095 in a table of %0d streams are three ids", STREAMS);
    insert_expect(key_44, 44, ST_OK);
    insert_expect(key_300, 300, ST_OK);
    insert_expect(key_top, 4095, ST_OK);
    read_id_expect(key_44, 44, 1'b1);
    read_id_expect(key_300, 300, 1'b1);
    read_id_expect(key_top, 4095, 1'b1);
    read_id_expect(key_other, 556, 1'b0);
    lookup_expect(key_44, 44);
    lookup_expect(key_300, 300);
    lookup_expect(key_top, 4095);
    reg_read(A_COUNT, value);
    check(value == 3, $sformatf("count %0d, expected 3", value));

    $display("case: an id in use is refused, and free again after its delete");
    insert_expect(key_other, 300, ST_DUPLICATE);
    command(OP_DELETE, key_44, 44, status);
    check(status == ST_OK, $sformatf("delete id 44 status %0d", status));
    read_id_expect(key_44, 44, 1'b0);
    read_id_expect(key_300, 300, 1'b1);
    insert_expect(key_other, 44, ST_OK);
    read_id_expect(key_other, 44, 1'b1);
    lookup_expect(key_300, 300);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("stream id testbench failed");
    $finish;
  end

endmodule
