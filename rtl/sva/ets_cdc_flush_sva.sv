// Reset flush checker

module ets_cdc_flush_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state,
    input logic       req,
    input logic       alive,
    input logic       ack,
    input logic       peer_ack_sync,
    input logic       ready
);

  localparam logic [1:0] STATE_REQUEST = 2'd1;
  localparam logic [1:0] STATE_RELEASE = 2'd2;
  localparam logic [1:0] STATE_DONE = 2'd3;

  // Crossing levels follow the state
  assert property (@(posedge clk) disable iff (!rst_n) req == (state == STATE_REQUEST))
  else $error("flush request flop out of step with its state");

  assert property (@(posedge clk) disable iff (!rst_n)
      alive == (state == STATE_RELEASE || state == STATE_DONE))
  else $error("flush alive flop out of step with its state");

  assert property (@(posedge clk) disable iff (!rst_n) !(req && alive))
  else $error("flush request and alive high together");

  // Handshake order
  assert property (@(posedge clk) disable iff (!rst_n) $rose(req) |-> !$past(peer_ack_sync))
  else $error("flush request raised while the peer still acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(req) |-> $past(peer_ack_sync))
  else $error("flush request dropped before the peer acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n) ready |-> alive && !req && !ack)
  else $error("flush ready during a handshake");

endmodule
