// Cycle-phase unit

module ets_phase
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ets_phase_if.phase ph
);

  localparam int unsigned PAIRS = NUM_PORTS * NUM_BANKS;
  localparam int unsigned PAIR_W = PORT_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned TAG_W = ph.TAG_W;
  localparam int unsigned META_W = TAG_W + 1;
  localparam logic [RECIP_W-1:0] RECIP_ONE = {1'b1, {QUOT_W{1'b0}}};

  // Reciprocal loads
  logic               store_valid;
  logic [ PAIR_W-1:0] store_pair;
  logic [RECIP_W-1:0] store_recip;
  logic [CYCLE_W-1:0] store_cycle;
  logic [SHIFT_W-1:0] store_shift;

  ets_phase_recip #(
      .PAIR_W (PAIR_W),
      .SHIFT_W(SHIFT_W)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_valid (ph.load_valid),
      .load_ready (ph.load_ready),
      .load_pair  ({ph.load_port, ph.load_bank}),
      .load_cycle (ph.load_cycle),
      .store_valid(store_valid),
      .store_pair (store_pair),
      .store_recip(store_recip),
      .store_cycle(store_cycle),
      .store_shift(store_shift)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ph.load_done <= 1'b0;
    end else begin
      ph.load_done <= store_valid;
    end
  end

  // Reciprocal table, a 1 ns cycle until the first load
  logic [RECIP_W-1:0] table_recip[PAIRS];
  logic [CYCLE_W-1:0] table_cycle[PAIRS];
  logic [SHIFT_W-1:0] table_shift[PAIRS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        table_recip[pair] <= RECIP_ONE;
        table_cycle[pair] <= CYCLE_W'(1);
        table_shift[pair] <= '0;
      end
    end else if (store_valid) begin
      table_recip[store_pair] <= store_recip;
      table_cycle[store_pair] <= store_cycle;
      table_shift[store_pair] <= store_shift;
    end
  end

  // Take a control query in a free slot, or hold it until one comes. The
  // ready comes from the hold flop alone, to keep the classifier's query
  // off the controller's handshake.
  logic                 ctl_held;
  logic [   PAIR_W-1:0] ctl_held_pair;
  logic [ELAPSED_W-1:0] ctl_held_elapsed;
  logic                 ctl_take;
  logic                 ctl_issue;

  assign ph.ctl_ready = !ctl_held;
  assign ctl_take = ph.ctl_valid && !ctl_held;
  assign ctl_issue = (ctl_held || ph.ctl_valid) && !ph.query_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_held <= 1'b0;
    end else if (ctl_take && ph.query_valid) begin
      ctl_held <= 1'b1;
    end else if (ctl_issue) begin
      ctl_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_take) begin
      ctl_held_pair <= {ph.ctl_port, ph.ctl_bank};
      ctl_held_elapsed <= ph.ctl_elapsed;
    end
  end

  // Issue a classifier query, or else the held or new control query
  logic                 in_valid;
  logic                 in_ctl;
  logic [   PAIR_W-1:0] in_pair;
  logic [ELAPSED_W-1:0] in_elapsed;
  logic [    TAG_W-1:0] in_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_ctl   <= 1'b0;
    end else begin
      in_valid <= ph.query_valid || ctl_issue;
      in_ctl   <= ctl_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ph.query_valid) begin
      in_pair <= {ph.query_port, ph.query_bank};
      in_elapsed <= ph.query_elapsed;
      in_tag <= ph.query_tag;
    end else if (ctl_held) begin
      in_pair <= ctl_held_pair;
      in_elapsed <= ctl_held_elapsed;
      in_tag <= '0;
    end else begin
      in_pair <= {ph.ctl_port, ph.ctl_bank};
      in_elapsed <= ph.ctl_elapsed;
      in_tag <= '0;
    end
  end

  // Read the pair's reciprocal
  logic                      read_valid;
  logic [        META_W-1:0] read_meta;
  logic [        QUOT_W-1:0] read_dividend;
  logic [ELAPSED_FRAC_W-1:0] read_frac;
  logic [       RECIP_W-1:0] read_recip;
  logic [       CYCLE_W-1:0] read_cycle;
  logic [       SHIFT_W-1:0] read_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_meta <= {in_ctl, in_tag};
    read_dividend <= in_elapsed[ELAPSED_W-1:ELAPSED_FRAC_W];
    read_frac <= in_elapsed[ELAPSED_FRAC_W-1:0];
    read_recip <= table_recip[in_pair];
    read_cycle <= table_cycle[in_pair];
    read_shift <= table_shift[in_pair];
  end

  // Quotient and remainder
  logic              out_valid;
  logic [META_W-1:0] out_meta;
  logic [QUOT_W-1:0] out_quotient;
  logic [ REM_W-1:0] out_remainder;

  ets_phase_divide #(
      .META_W (META_W),
      .SHIFT_W(SHIFT_W)
  ) u_divide (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (read_valid),
      .in_meta      (read_meta),
      .in_dividend  (read_dividend),
      .in_frac      (read_frac),
      .in_recip     (read_recip),
      .in_cycle     (read_cycle),
      .in_shift     (read_shift),
      .out_valid    (out_valid),
      .out_meta     (out_meta),
      .out_quotient (out_quotient),
      .out_remainder(out_remainder)
  );

  assign ph.result_valid = out_valid && !out_meta[TAG_W];
  assign ph.result_tag = out_meta[TAG_W-1:0];
  assign ph.result_quotient = out_quotient;
  assign ph.result_remainder = out_remainder;
  assign ph.ctl_result_valid = out_valid && out_meta[TAG_W];
  assign ph.ctl_quotient = out_quotient;
  assign ph.ctl_remainder = out_remainder;

endmodule
