// Gate bank ownership proof harness

module ets_gate_bank_formal
  import ets_pkg::*;
#(
    parameter int unsigned SLOTS = 3
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the classifier and the host
    input logic             take,
    input logic             choose_next,
    input logic [SLOTS-1:0] retire_pick,
    input logic [SLOTS-1:0] drop_pick,
    input logic             commit,
    input logic             latch
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned CLAIM_AGE = 4;
  localparam int unsigned SAMPLE_AGE = 2;

  // Frames of port 0: age 0 is free, 1 to 4 between grant and bank choice,
  // 5 held in the chosen bank until retired or dropped
  logic [AGE_W-1:0] age      [SLOTS];
  logic [SLOTS-1:0] bank;
  logic [SLOTS-1:0] free;
  logic [SLOTS-1:0] held;

  // Schedule state of port 0, as the gate engine keeps it
  logic             oper_bank;
  logic             next_valid;
  logic             release_wait;
  logic             write_ok;

  // Counts under proof
  logic [COUNT_W-1:0] count   [NUM_PORTS][NUM_BANKS];
  logic [NUM_BANKS-1:0] inflight  [NUM_PORTS];
  logic [NUM_PORTS-1:0] choosing;
  logic               claim_valid;
  logic               claim_bank;
  logic               retire_valid;
  logic               retire_bank;
  logic [NUM_PORTS-1:0] drop;
  logic [NUM_PORTS-1:0] drop_bank;

  logic reset_seen;

  // Start in reset, then stay out of it
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
    else assume (rst_n);
  end

  // Decode the slots
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      free[i] = age[i] == '0;
      held[i] = age[i] == AGE_W'(CLAIM_AGE + 1);
    end
  end

  // Keep the choices legal: one take a cycle into a free slot, one retire
  // and one drop a cycle of held frames, never the same frame, and a commit
  // only into a free admin bank
  always_comb begin
    if (reset_seen && rst_n) begin
      assume (!take || free != '0);
      assume ((retire_pick & (retire_pick - 1'b1)) == '0);
      assume ((drop_pick & (drop_pick - 1'b1)) == '0);
      assume ((retire_pick & drop_pick) == '0);
      assume ((retire_pick & ~held) == '0);
      assume ((drop_pick & ~held) == '0);
      assume (!commit || write_ok);
      assume (!latch || next_valid);
    end
  end

  // Advance the frames. A frame samples the view two cycles after its
  // grant and claims its bank two cycles later, as the checker does.
  logic [SLOTS-1:0] taken;

  always_comb begin
    taken = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (take && free[i]) taken = SLOTS'(1) << i;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) age[i] <= '0;
      bank <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (taken[i]) age[i] <= AGE_W'(1);
        else if (retire_pick[i] || drop_pick[i]) age[i] <= '0;
        else if (!free[i] && !held[i]) age[i] <= age[i] + 1'b1;
        if (age[i] == AGE_W'(SAMPLE_AGE)) begin
          bank[i] <= (next_valid && choose_next) ? !oper_bank : oper_bank;
        end
      end
    end
  end

  // Schedule: a commit fills the next bank, a latch switches to it, and the
  // old bank is released once inflight is low
  assign write_ok = !next_valid && !release_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oper_bank    <= 1'b0;
      next_valid   <= 1'b0;
      release_wait <= 1'b0;
    end else begin
      if (commit) next_valid <= 1'b1;
      if (latch) begin
        next_valid <= 1'b0;
        oper_bank  <= !oper_bank;
      end
      if (latch) release_wait <= 1'b1;
      else if (!inflight[0][!oper_bank]) release_wait <= 1'b0;
    end
  end

  // Checker events of port 0
  always_comb begin
    choosing = '0;
    claim_valid = 1'b0;
    claim_bank = 1'b0;
    retire_valid = 1'b0;
    retire_bank = 1'b0;
    drop = '0;
    drop_bank = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!free[i] && !held[i]) choosing[0] = 1'b1;
      if (age[i] == AGE_W'(CLAIM_AGE)) begin
        claim_valid = 1'b1;
        claim_bank  = bank[i];
      end
      if (retire_pick[i]) begin
        retire_valid = 1'b1;
        retire_bank  = bank[i];
      end
      if (drop_pick[i]) begin
        drop[0]      = 1'b1;
        drop_bank[0] = bank[i];
      end
    end
  end

  ets_checker_bank #(
      .COUNT_W(COUNT_W)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .choosing    (choosing),
      .claim_valid (claim_valid),
      .claim_port  ('0),
      .claim_bank  (claim_bank),
      .retire_valid(retire_valid),
      .retire_port ('0),
      .retire_bank (retire_bank),
      .drop        (drop),
      .drop_bank   (drop_bank),
      .count       (count),
      .inflight    (inflight)
  );

  // Properties
  logic [COUNT_W-1:0] held_in[NUM_BANKS];

  always_comb begin
    held_in[0] = '0;
    held_in[1] = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (held[i]) held_in[bank[i]] = held_in[bank[i]] + 1'b1;
    end
  end

  // Fold the per-slot and per-port facts into one bit each
  logic owned;
  logic others_idle;

  always_comb begin
    owned = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      if ((held[i] || age[i] > AGE_W'(SAMPLE_AGE)) && write_ok && bank[i] != oper_bank) begin
        owned = 1'b0;
      end
    end
    others_idle = 1'b1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (count[p][0] != '0 || count[p][1] != '0 || inflight[p] != '0) others_idle = 1'b0;
    end
  end

  always_comb begin
    if (reset_seen && rst_n) begin
      // No host or commit write into a bank that a frame past its view
      // sample may read
      a_owned : assert (owned);

      // Every held frame is counted in its bank, and nothing else is
      a_count_0 : assert (count[0][0] == held_in[0]);
      a_count_1 : assert (count[0][1] == held_in[1]);

      // Ports without frames count nothing
      a_others_idle : assert (others_idle);
    end
  end

endmodule
