// Ring losses per port

module ets_dma_ring_losses
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Failed or late write responses
    input logic                 response_lost,
    input logic [   DROP_W-1:0] b_lost       [NUM_PORTS],
    input logic [NUM_PORTS-1:0] b_disc,

    // Record dropped at the input
    input logic              drop_counted,
    input logic [PORT_W-1:0] last_port,
    input logic [DROP_W-1:0] drop_cost,
    input logic              last_disc,

    // Buffers a stopped ring gives up
    input logic [          1:0] give_up,
    input logic [   DROP_W-1:0] buf_lost[2][NUM_PORTS],
    input logic [NUM_PORTS-1:0] buf_disc[2],

    // Records of each port in the failed burst and in the buffers
    input logic [7:0] b_counts[NUM_PORTS],
    input logic [7:0] buf_counts[2][NUM_PORTS],

    // First beat of a record taking what is pending
    input logic              take,
    input logic [PORT_W-1:0] take_port,

    output logic [   DROP_W-1:0] pending     [NUM_PORTS],
    output logic [NUM_PORTS-1:0] pending_disc,

    // Records lost, for the statistics
    output logic [STATS_EVENT_W-1:0] lost_records[NUM_PORTS]
);

  logic [   DROP_W-1:0] added           [NUM_PORTS];
  logic [NUM_PORTS-1:0] added_disc;
  logic [   DROP_W-1:0] added_q         [NUM_PORTS];
  logic [NUM_PORTS-1:0] added_disc_q;
  logic [   DROP_W-1:0] given_up        [NUM_PORTS];
  logic [NUM_PORTS-1:0] given_up_disc;
  logic [   DROP_W-1:0] given_up_q      [NUM_PORTS];
  logic [NUM_PORTS-1:0] given_up_disc_q;

  //--------------------------------------------------------------------
  // Losses for each port's next record: bursts that failed or came back
  // after the stop, records accepted while stopped, and buffers a stopped
  // ring gives up. They are summed into registers first and reach the
  // pending count a cycle later. A first beat takes what was pending.

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      added[p] = '0;
      added_disc[p] = 1'b0;
      given_up[p] = '0;
      given_up_disc[p] = 1'b0;
      if (response_lost) begin
        added[p] = b_lost[p];
        added_disc[p] = b_disc[p];
      end
      if (drop_counted && last_port == PORT_W'(p)) begin
        added[p] = added[p] + drop_cost;
        added_disc[p] = added_disc[p] || last_disc;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (give_up[b]) begin
          given_up[p] = given_up[p] + buf_lost[b][p];
          given_up_disc[p] = given_up_disc[p] || buf_disc[b][p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        added_q[p] <= '0;
        given_up_q[p] <= '0;
        pending[p] <= '0;
      end
      added_disc_q <= '0;
      given_up_disc_q <= '0;
      pending_disc <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        added_q[p] <= added[p];
        added_disc_q[p] <= added_disc[p];
        given_up_q[p] <= given_up[p];
        given_up_disc_q[p] <= given_up_disc[p];
        if (take && take_port == PORT_W'(p)) begin
          pending[p] <= added_q[p] + given_up_q[p];
          pending_disc[p] <= added_disc_q[p] || given_up_disc_q[p];
        end else begin
          pending[p] <= pending[p] + added_q[p] + given_up_q[p];
          pending_disc[p] <= pending_disc[p] || added_disc_q[p] || given_up_disc_q[p];
        end
      end
    end
  end

  // Count the records lost with a failed burst, a record dropped at the
  // input and the buffers given up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        lost_records[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        lost_records[p] <= STATS_EVENT_W'(response_lost ? b_counts[p] : 8'd0)
            + STATS_EVENT_W'(drop_counted && last_port == PORT_W'(p))
            + STATS_EVENT_W'(give_up[0] ? buf_counts[0][p] : 8'd0)
            + STATS_EVENT_W'(give_up[1] ? buf_counts[1][p] : 8'd0);
      end
    end
  end

endmodule
