// Cross-tap matcher boundary assertions

module ets_xtap_grant_sva
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 end_valid,
    input logic [   PORT_W-1:0] end_port,
    input logic [NUM_PORTS-1:0] end_block,
    input logic [NUM_PORTS-1:0] partners           [NUM_PORTS],
    input logic                 record_valid,
    input logic                 record_ready,
    input logic [   LINE_W-1:0] record_line,
    input logic [NUM_PAIRS-1:0] pair_untracked,
    input logic [   PORT_W-1:0] pair_untracked_port[NUM_PAIRS],
    input logic [NUM_PORTS-1:0] untracked
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("ets_xtap_grant_sva: %s", name);
  endfunction

  // An end descriptor is granted only after a cycle without its block,
  // whose grant-cycle part the arbiter forms from the partner masks
  logic [NUM_PORTS-1:0] block_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_seen <= '0;
    end else begin
      block_seen <= end_block | (end_valid ? partners[end_port] : '0);
    end
  end

  a_block :
  assert property (end_valid |-> !block_seen[end_port])
  else fail("end descriptor granted on a blocked port");

  // Timeout records hold until taken
  a_record_hold :
  assert property (record_valid && !record_ready |=> record_valid && $stable(record_line))
  else fail("timeout record changed before it was taken");

  // Untracked events of every pair come from the one end descriptor granted
  // XTAP_LATENCY cycles earlier, so the join marks that port once
  for (genvar k = 0; k < NUM_PAIRS; k++) begin : g_pair
    a_untracked_frame :
    assert property (pair_untracked[k] |-> $past(
        end_valid, XTAP_LATENCY
    ) && (pair_untracked_port[k] == $past(
        end_port, XTAP_LATENCY
    )))
    else fail("untracked event of a pair not from the frame granted at its latency");
  end

  a_untracked_join :
  assert property (untracked == ((|pair_untracked) ? (NUM_PORTS'(1) << $past(
      end_port, XTAP_LATENCY
  )) : '0))
  else fail("untracked ports differ from the frame granted at the pairs' latency");

endmodule
