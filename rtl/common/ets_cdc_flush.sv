// Two-sided reset flush, one domain's half

module ets_cdc_flush #(
    parameter int unsigned PTR_W  = 1,
    parameter int unsigned STAGES = 2,
    // Read side of a FIFO that drains, rather than clears, the words of a
    // write side reset alone
    parameter bit          DRAIN  = 1'b0,
    // Write side of such a FIFO, which keeps its pointer over its own reset
    parameter bit          KEEP   = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             req,
    output logic             ack,
    output logic             alive,
    input  logic             peer_req,
    input  logic             peer_ack,
    input  logic             peer_alive,
    input  logic [PTR_W-1:0] peer_ptr,
    output logic [PTR_W-1:0] peer_ptr_sync,
    output logic             ready,
    output logic             clear,
    output logic             peer_reset,

    // Drain of the peer's words
    input  logic drain_release,
    output logic draining,
    output logic drain_final
);

  localparam int unsigned SETTLE_W = $clog2(STAGES + 2);
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = SETTLE_W'(STAGES + 1);

  typedef enum logic [1:0] {
    FLUSH_WAIT,
    FLUSH_REQUEST,
    FLUSH_RELEASE,
    FLUSH_DONE
  } flush_state_e;

  flush_state_e                state;
  logic         [SETTLE_W-1:0] settle;
  logic                        req_q;
  logic                        alive_q;
  logic                        ack_q;
  logic                        own_flush_q;
  logic                        peer_req_sync;
  logic                        peer_ack_sync;
  logic                        peer_alive_sync;
  logic                        drain_mode;

  // Synchronize peer levels
  ets_sync_bit #(
      .WIDTH (3),
      .STAGES(STAGES)
  ) u_sync_level (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({peer_req, peer_ack, peer_alive}),
      .q    ({peer_req_sync, peer_ack_sync, peer_alive_sync})
  );

  ets_sync_bit #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_sync_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peer_ptr),
      .q    (peer_ptr_sync)
  );

  // Own request: wait for fresh samples and an idle peer acknowledge, raise
  // the request, drop it once acknowledged, and finish when the
  // acknowledge falls. The request and alive levels that the peer
  // synchronizes are flops of their own, set and cleared on the same edges
  // as the state, so no decode of the state can glitch into the crossing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= FLUSH_WAIT;
      settle  <= '0;
      req_q   <= 1'b0;
      alive_q <= 1'b0;
    end else begin
      case (state)
        FLUSH_WAIT: begin
          if (settle != SETTLE_CYCLES) begin
            settle <= settle + 1'b1;
          end else if (!peer_ack_sync) begin
            state <= FLUSH_REQUEST;
            req_q <= 1'b1;
          end
        end
        FLUSH_REQUEST: begin
          if (peer_ack_sync) begin
            state   <= FLUSH_RELEASE;
            req_q   <= 1'b0;
            alive_q <= 1'b1;
          end
        end
        FLUSH_RELEASE: begin
          if (!peer_ack_sync) begin
            state <= FLUSH_DONE;
          end
        end
        default: begin
          state <= FLUSH_DONE;
        end
      endcase
    end
  end

  // Remember an own reset until the crossing runs again
  // A drain is only for a peer reset alone. After an own reset this side
  // clears like the peer, because the peer's words may be older than the
  // reset of the consumer behind this side.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_flush_q <= 1'b1;
    end else if (ready) begin
      own_flush_q <= 1'b0;
    end
  end

  assign drain_mode = DRAIN && !own_flush_q;

  // Answer a peer request
  // A clearing answer is held until the peer has dropped its request and
  // its pointer reads zero here, so no torn pointer is trusted once this
  // side runs again. A draining answer waits for the consumer's release
  // and is held only until the request falls, because the pointers stay.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else if (!drain_mode) begin
      ack_q <= peer_req_sync || (ack_q && (peer_ptr_sync != '0));
    end else begin
      ack_q <= peer_req_sync && (drain_release || ack_q);
    end
  end

  assign req = req_q;
  assign alive = alive_q;
  assign ack = ack_q;
  assign peer_reset = ack_q;

  // Run only when both handshakes are idle and the peer has finished its
  // own request. The alive level matters because a peer reset also drops
  // the peer acknowledge, which alone would look like a finished handshake.
  assign ready = (state == FLUSH_DONE) && !ack_q && !peer_req_sync && peer_alive_sync;

  // Keep reading the peer's words while it is reset alone, and tell the
  // consumer once the peer has requested, which it does only after its last
  // write has had time to settle here
  assign draining = drain_mode && !ready;
  assign drain_final = drain_mode && peer_req_sync;

  // Clear own pointers once the peer cannot be reading them. Until then
  // they hold, because the peer may still be trusting them. A draining
  // side never clears, and a keeping side clears only for a peer request.
  always_comb begin
    if (drain_mode) begin
      clear = 1'b0;
    end else if (KEEP) begin
      clear = !ready && (peer_req_sync || ack_q);
    end else begin
      clear = !ready && (peer_ack_sync || peer_req_sync || ack_q ||
                         (state == FLUSH_RELEASE) || (state == FLUSH_DONE));
    end
  end

endmodule
