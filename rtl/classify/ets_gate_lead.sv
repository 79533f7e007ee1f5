// Change lead check

module ets_gate_lead
  import ets_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  ets_key_t                 now,
    input  ets_key_t                 hold_from[NUM_PORTS],
    input  logic     [NUM_PORTS-1:0] take,
    output logic     [NUM_PORTS-1:0] near
);

  localparam int unsigned NSF_W = NS_W + FRAC_W;
  localparam logic [NSF_W:0] SECOND_NSF = (NSF_W + 1)'(NS_PER_SEC) << FRAC_W;
  localparam logic [NSF_W:0] LEAD_NSF = (NSF_W + 1)'(CHANGE_LEAD_NS) << FRAC_W;
  localparam logic [NSF_W:0] WRAP_NSF = SECOND_NSF - LEAD_NSF;
  localparam logic [EPOCH_W-1:0] HALF_EPOCHS = EPOCH_W'(1) << (EPOCH_W - 1);

  // Register the master time, so that the add starts from a flop
  ets_key_t master;

  always_ff @(posedge clk) master <= now;

  // Add the lead to the master time, with and without the carry into seconds
  logic [    NSF_W:0] master_nsf;
  logic [  NSF_W-1:0] plain_1;
  logic [    NSF_W:0] wrapped_1;
  logic [  SEC_W-1:0] sec_1;
  logic [EPOCH_W-1:0] epoch_1;

  assign master_nsf = {1'b0, master.ts.ns, master.ts.frac};

  always_ff @(posedge clk) begin
    plain_1   <= NSF_W'(master_nsf + LEAD_NSF);
    wrapped_1 <= master_nsf - WRAP_NSF;
    sec_1     <= master.ts.sec;
    epoch_1   <= master.epoch;
  end

  // Pick the sum that stays inside the second
  logic     carry_1;
  ets_key_t ahead;

  assign carry_1 = !wrapped_1[NSF_W];

  always_ff @(posedge clk) begin
    ahead.epoch <= epoch_1;
    ahead.ts.sec <= sec_1 + SEC_W'(carry_1);
    {ahead.ts.ns, ahead.ts.frac} <= carry_1 ? wrapped_1[NSF_W-1:0] : plain_1;
  end

  // Compare each port's change time with the master time plus the lead
  logic [NUM_PORTS-1:0] epoch_equal;
  logic [NUM_PORTS-1:0] epoch_before;
  logic [NUM_PORTS-1:0] sec_less;
  logic [NUM_PORTS-1:0] sec_equal;
  logic [NUM_PORTS-1:0] nsf_less;
  logic [NUM_PORTS-1:0] take_1;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      epoch_equal[p] <= hold_from[p].epoch == ahead.epoch;
      epoch_before[p] <= EPOCH_W'(ahead.epoch - hold_from[p].epoch) < HALF_EPOCHS;
      sec_less[p] <= hold_from[p].ts.sec < ahead.ts.sec;
      sec_equal[p] <= hold_from[p].ts.sec == ahead.ts.sec;
      nsf_less[p] <= {hold_from[p].ts.ns, hold_from[p].ts.frac} < {ahead.ts.ns, ahead.ts.frac};
    end
  end

  // The compare flags of the two cycles after a take still hold the
  // previous change time, so they are masked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_1 <= '0;
      near   <= '0;
    end else begin
      take_1 <= take;
      for (int p = 0; p < NUM_PORTS; p++) begin
        near[p] <= !take[p] && !take_1[p] &&
            (epoch_equal[p] ? (sec_less[p] || (sec_equal[p] && nsf_less[p])) : epoch_before[p]);
      end
    end
  end

endmodule
