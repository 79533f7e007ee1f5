// Slave counter in a receive domain

module ets_sync_slave
  import ets_pkg::*;
#(
    parameter int unsigned GEN_W = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                msg_valid,
    input  logic                                msg_adjust,
    input  logic                  [EPOCH_W-1:0] msg_epoch,
    input  logic                  [  GEN_W-1:0] msg_gen,
    input  ets_offset_t                         msg_offset,
    input  logic                  [ INCR_W-1:0] msg_incr,
    input  logic                                locked,
    output logic                                sample_send,
    input  logic                                sample_busy,
    output ets_key_t                            sample_key,
    output logic                  [  GEN_W-1:0] sample_gen,
    output logic                                beat,
           ets_slave_time_if.sync               slave
);

  localparam int unsigned LEAD_LOG2 = 3;
  localparam int unsigned CAPTURE_AT = 1;
  localparam int unsigned LOAD_AT = CAPTURE_AT + (1 << LEAD_LOG2) - 2;
  localparam int unsigned APPLY_AT = LOAD_AT + 1;
  localparam int unsigned ADJUST_STAGES = APPLY_AT + 2;
  localparam int unsigned BLOCK_LSB = 10;

  // Sequence an adjust
  logic        [ADJUST_STAGES-1:0] adjust_stage;
  logic                            adjust_busy;
  logic                            adjust_start;
  ets_offset_t                     adjust_offset;
  logic        [      EPOCH_W-1:0] adjust_epoch;
  logic        [        GEN_W-1:0] adjust_gen;

  assign adjust_busy  = |adjust_stage;
  assign adjust_start = msg_valid & msg_adjust & ~adjust_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adjust_stage <= '0;
    end else begin
      adjust_stage <= {adjust_stage[ADJUST_STAGES-2:0], adjust_start};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adjust_offset <= '0;
      adjust_epoch  <= '0;
      adjust_gen    <= '0;
    end else if (adjust_start) begin
      adjust_offset <= msg_offset;
      adjust_epoch  <= msg_epoch;
      adjust_gen    <= msg_gen;
    end
  end

  // Take the rate, held while an adjust is in flight so the lead term stays exact
  logic [INCR_W-1:0] incr_target;
  logic [INCR_W-1:0] incr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incr_target <= RX_INCR_NOMINAL;
      incr        <= RX_INCR_NOMINAL;
    end else begin
      if (msg_valid) begin
        incr_target <= msg_incr;
      end
      if (!adjust_busy && !adjust_start) begin
        incr <= incr_target;
      end
    end
  end

  // Count
  logic                   load;
  logic [      SEC_W-1:0] load_sec;
  logic [       NS_W-1:0] load_ns;
  logic [INCR_FRAC_W-1:0] load_frac;
  logic [      SEC_W-1:0] sec;
  logic [       NS_W-1:0] ns;
  logic [INCR_FRAC_W-1:0] frac;
  // verilator lint_off UNUSEDSIGNAL
  // The slave has no use for the second pulse.
  logic                   sec_changed;
  // verilator lint_on UNUSEDSIGNAL

  ets_time_counter #(
      .LEAD_LOG2 (LEAD_LOG2),
      .RESET_INCR(RX_INCR_NOMINAL)
  ) u_counter (
      .clk        (clk),
      .rst_n      (rst_n),
      .incr       (incr),
      .load       (load),
      .load_sec   (load_sec),
      .load_ns    (load_ns),
      .load_frac  (load_frac),
      .sec        (sec),
      .ns         (ns),
      .frac       (frac),
      .sec_changed(sec_changed)
  );

  // Add the offset to the slave time
  logic                   sum_valid;
  logic [      SEC_W-1:0] sum_sec;
  logic [       NS_W-1:0] sum_ns;
  logic [INCR_FRAC_W-1:0] sum_frac;
  logic                   sum_underflow;

  ets_time_add #(
      .A_FRAC_W(INCR_FRAC_W)
  ) u_adjust_add (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (adjust_stage[CAPTURE_AT]),
      .a_sec        (sec),
      .a_ns         (ns),
      .a_frac       (frac),
      .offset       (adjust_offset),
      .out_valid    (sum_valid),
      .out_sec      (sum_sec),
      .out_ns       (sum_ns),
      .out_frac     (sum_frac),
      .out_underflow(sum_underflow)
  );

  // Clamp a result below zero to zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_sec  <= '0;
      load_ns   <= '0;
      load_frac <= '0;
    end else if (sum_valid) begin
      load_sec  <= sum_underflow ? '0 : sum_sec;
      load_ns   <= sum_underflow ? '0 : sum_ns;
      load_frac <= sum_underflow ? '0 : sum_frac;
    end
  end

  assign load = adjust_stage[LOAD_AT];

  // Change epoch and generation with the loaded time
  logic [EPOCH_W-1:0] epoch;
  logic [  GEN_W-1:0] gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
      gen   <= '0;
    end else if (adjust_stage[APPLY_AT]) begin
      epoch <= adjust_epoch;
      gen   <= adjust_gen;
    end
  end

  // Sample every 1,024 ns block of slave time
  logic [NS_W-BLOCK_LSB-1:0] block_prev;
  logic                      block_flip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_prev <= '0;
    end else begin
      block_prev <= ns[NS_W-1:BLOCK_LSB];
    end
  end

  assign block_flip         = ns[NS_W-1:BLOCK_LSB] != block_prev;

  // Send the time of the flip, which the crossing holds until the core has
  // taken it. A flip that finds the crossing busy is skipped.
  assign sample_send        = block_flip & ~sample_busy;
  assign sample_key.epoch   = epoch;
  assign sample_key.ts.sec  = sec;
  assign sample_key.ts.ns   = ns;
  assign sample_key.ts.frac = frac[INCR_FRAC_W-1-:FRAC_W];
  assign sample_gen         = gen;

  // Beat on every edge, so the core sees this clock run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 1'b0;
    end else begin
      beat <= ~beat;
    end
  end

  // Bring the lock state over
  logic locked_sync;

  ets_sync_bit u_locked_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (locked),
      .q    (locked_sync)
  );

  assign slave.now.epoch   = epoch;
  assign slave.now.ts.sec  = sec;
  assign slave.now.ts.ns   = ns;
  assign slave.now.ts.frac = frac[INCR_FRAC_W-1-:FRAC_W];
  assign slave.incr        = incr;
  assign slave.unlocked    = ~locked_sync;

endmodule
