// Crossing write faults

// Makes a port abandon one frame at the crossing's write side, which a
// conforming front end never does. A test arms a port, and the next start
// token or end descriptor the front end pushes is kept out of its FIFO for
// that one rx cycle. The key items that follow a start token kept out go
// with it, because the port queue takes no key item without its token. The
// front end and its checker still see the pushes.
module ets_tb_crossing_fault;
  import ets_pkg::*;

  // Armed ports, the end descriptors let through before the one kept out,
  // and the writes kept out so far
  bit drop_start    [NUM_PORTS];
  bit drop_end      [NUM_PORTS];
  int ends_to_pass  [NUM_PORTS];
  int starts_dropped[NUM_PORTS];
  int ends_dropped  [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bit holding_start;
    bit holding_end;
    bit dropping_keys;

`ifndef ETS_GLS
    // Force the push low from the falling edge before the rising edge that
    // would take it to the falling edge after, so exactly one write is lost
    always @(negedge tb_top.rx_clk[p]) begin
      bit keep_out;
      ets_start_t item;
      keep_out = 0;
      item = tb_top.dut.wr[p].start;

      // Pick the start FIFO write to keep out at the next rising edge
      if (tb_top.dut.wr[p].start_push === 1'b1 && item.is_tick === 1'b0) begin
        if (dropping_keys && item.is_key === 1'b1) begin
          keep_out = 1;
          dropping_keys = item.key_late === 1'b1;
          $display("[%0t] fault: key item of port %0d kept off the crossing with its token", $time, p);
        end else if (drop_start[p] && item.is_key === 1'b0) begin
          keep_out = 1;
          dropping_keys = item.key_late === 1'b1;
          drop_start[p] = 0;
          starts_dropped[p]++;
          $display("[%0t] fault: start token of port %0d kept off the crossing", $time, p);
        end
      end
      if (keep_out && !holding_start) force tb_top.dut.g_port[p].u_cdc.u_start_fifo.wr_push = 1'b0;
      else if (!keep_out && holding_start) release tb_top.dut.g_port[p].u_cdc.u_start_fifo.wr_push;
      holding_start = keep_out;

      if (holding_end) begin
        release tb_top.dut.g_port[p].u_cdc.u_end_fifo.wr_push;
        holding_end = 0;
      end else if (drop_end[p] && tb_top.dut.wr[p].end_push === 1'b1 && ends_to_pass[p] > 0) begin
        ends_to_pass[p]--;
      end else if (drop_end[p] && tb_top.dut.wr[p].end_push === 1'b1) begin
        force tb_top.dut.g_port[p].u_cdc.u_end_fifo.wr_push = 1'b0;
        holding_end = 1;
        drop_end[p] = 0;
        ends_dropped[p]++;
        $display("[%0t] fault: end descriptor of port %0d kept off the crossing", $time, p);
      end
    end
`else
    // Refuse a fault on a netlist, which has no crossing of these names to force
    always @(negedge tb_top.rx_clk[p]) begin
      if (drop_start[p] || drop_end[p]) $error("crossing faults need the RTL, not a netlist");
    end
`endif
  end

endmodule

bind tb_top ets_tb_crossing_fault u_crossing_fault ();
