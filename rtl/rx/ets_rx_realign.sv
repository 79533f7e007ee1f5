// Byte realignment to lane 0

module ets_rx_realign
  import ets_pkg::*;
  import ets_rx_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    // SFD lane and flag are consumed by the timestamp and admission stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  ets_rx_word_t                word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ets_rx_ctx_t                 ctx,
    output ets_rx_entry_t               entry,
    output logic                        overflow,
    output logic          [XGMII_W-1:0] carry,
    output logic          [COUNT_W-1:0] carry_bytes,
    output logic                        settled
);

  localparam int unsigned PAIR_W = 2 * XGMII_W;

  logic          [XGMII_W-1:0] carry_q;
  logic          [COUNT_W-1:0] carry_bytes_q;
  logic                        sof_pending_q;
  ets_rx_ctx_t                 ctx_q;
  ets_rx_entry_t               skid_q;

  logic                        old_close;
  logic                        new_frame;
  logic          [XGMII_W-1:0] lane_mask;
  logic          [XGMII_W-1:0] fresh;
  logic          [ PAIR_W-1:0] joined;
  logic          [COUNT_W-1:0] fresh_bytes;
  logic          [  COUNT_W:0] total;
  logic          [XGMII_W-1:0] carry_d;
  logic          [COUNT_W-1:0] carry_bytes_d;
  logic                        sof_pending_d;
  logic                        sof_now;
  ets_rx_ctx_t                 ctx_now;
  ets_rx_entry_t               first;
  ets_rx_entry_t               second;

  // Split the word between the closing frame and a new one
  assign old_close = word.valid && word.close && (word.close_first || !word.sfd);
  assign new_frame = word.valid && word.sfd;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask[8*lane+:8] = (COUNT_W'(lane) >= word.lo && COUNT_W'(lane) < word.hi) ? 8'hFF : 8'h00;
    end
  end

  always_comb begin
    first = '0;
    second = '0;
    carry_d = carry_q;
    carry_bytes_d = carry_bytes_q;
    sof_pending_d = sof_pending_q;
    sof_now = sof_pending_q;
    ctx_now = ctx_q;
    fresh = '0;
    fresh_bytes = '0;
    joined = '0;
    total = '0;

    if (word.valid) begin
      // Start the new frame first unless the old one closes here
      if (new_frame && !old_close) begin
        carry_d = '0;
        carry_bytes_d = '0;
        sof_now = 1'b1;
        ctx_now = ctx;
      end

      // Append this word's bytes to the carried ones
      fresh = (word.data & lane_mask) >> (8 * word.lo);
      fresh_bytes = (word.hi > word.lo) ? word.hi - word.lo : '0;
      joined = {{XGMII_W{1'b0}}, carry_d} | ({{XGMII_W{1'b0}}, fresh} << (8 * carry_bytes_d));
      total = {1'b0, carry_bytes_d} + {1'b0, fresh_bytes};

      if (total >= (COUNT_W + 1)'(LANES)) begin
        first.valid = 1'b1;
        first.word = 1'b1;
        first.data = joined[XGMII_W-1:0];
        first.bytes = COUNT_W'(LANES);
        carry_d = joined[PAIR_W-1:XGMII_W];
        carry_bytes_d = COUNT_W'(total - (COUNT_W + 1)'(LANES));
      end else begin
        carry_d = joined[XGMII_W-1:0];
        carry_bytes_d = COUNT_W'(total);
      end

      // Flush the remainder at the close
      if (word.close) begin
        if (carry_bytes_d != 0 || !first.valid) begin
          second.valid = 1'b1;
          second.word = (carry_bytes_d != 0);
          second.data = carry_d;
          second.bytes = carry_bytes_d;
          second.eof = 1'b1;
          second.length = word.length;
          second.code = word.code;
          second.jabber = word.jabber;
        end else begin
          first.eof = 1'b1;
          first.length = word.length;
          first.code = word.code;
          first.jabber = word.jabber;
        end
        carry_d = '0;
        carry_bytes_d = '0;
      end

      // Mark the first entry of the frame
      if (first.valid) begin
        first.sof = sof_now;
        first.ctx = ctx_now;
        if (second.valid) begin
          second.ctx = ctx_now;
        end
      end else if (second.valid) begin
        second.sof = sof_now;
        second.ctx = ctx_now;
        first = second;
        second = '0;
      end
      sof_pending_d = sof_now && !first.valid;

      // Start empty a frame whose SFD follows the close
      if (new_frame && old_close) begin
        carry_d = '0;
        carry_bytes_d = '0;
        sof_pending_d = 1'b1;
      end
    end
  end

  // Keep a second entry in the skid register
  assign entry = skid_q.valid ? skid_q : first;
  assign overflow = skid_q.valid && second.valid;

  // Show the carried bytes, and whether nothing else is held back: no
  // second entry and no start waiting for its first entry
  assign carry = carry_q;
  assign carry_bytes = carry_bytes_q;
  assign settled = !skid_q.valid && !sof_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      carry_q <= '0;
      carry_bytes_q <= '0;
      sof_pending_q <= 1'b0;
      skid_q <= '0;
    end else begin
      carry_q <= carry_d;
      carry_bytes_q <= carry_bytes_d;
      sof_pending_q <= sof_pending_d;
      skid_q <= skid_q.valid ? first : second;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (new_frame) begin
      ctx_q <= ctx;
    end
  end

endmodule
