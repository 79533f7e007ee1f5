// Cross-tap matcher

module ets_xtap
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ets_time_if.user          time_in,
    ets_xtap_if.matcher       xtap,
    ets_xtap_merge_if.matcher mrg,
    ets_regwin_if.unit        win,

    input  ets_port_state_e                 port_state[NUM_PORTS],
    output logic            [NUM_PORTS-1:0] untracked
);

  // Registers
  logic             [NUM_PAIRS-1:0] apply;
  ets_xtap_cfg_t                    shadow      [NUM_PAIRS];
  ets_xtap_cfg_t                    cfg         [NUM_PAIRS];
  ets_xtap_status_t                 status      [NUM_PAIRS];
  logic                             event_pulse;

  ets_xtap_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .win        (win),
      .apply      (apply),
      .shadow     (shadow),
      .status     (status),
      .event_pulse(event_pulse)
  );

  // Count the end descriptors and emitted records of each port, so the
  // n-th record the merge emits for a port is matched with its n-th frame
  logic [ORDINAL_W-1:0] end_count [NUM_PORTS];
  logic [ORDINAL_W-1:0] emit_count[NUM_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        end_count[p]  <= '0;
        emit_count[p] <= '0;
      end
    end else begin
      if (xtap.end_valid) end_count[xtap.end_port] <= end_count[xtap.end_port] + 1'b1;
      if (mrg.emit_valid) emit_count[mrg.emit_port] <= emit_count[mrg.emit_port] + 1'b1;
    end
  end

  // Pairs
  ets_xkey_t end_key;

  assign end_key.length    = xtap.end_length;
  assign end_key.signature = xtap.end_signature;
  logic      [NUM_PORTS-1:0] port_down;
  logic      [NUM_PAIRS-1:0] busy_next;
  logic      [NUM_PAIRS-1:0] applied;
  logic      [NUM_PAIRS-1:0] applied_next;
  logic      [NUM_PAIRS-1:0] verdict_next;
  logic      [NUM_PAIRS-1:0] result_valid;
  logic      [NUM_PAIRS-1:0] result_kind;
  logic      [ WINDOW_W-1:0] result_latency     [NUM_PAIRS];
  logic      [NUM_PAIRS-1:0] pair_untracked;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic      [   PORT_W-1:0] pair_untracked_port[NUM_PAIRS];
  // verilator lint_on UNUSEDSIGNAL
  logic      [NUM_PAIRS-1:0] untracked_next;
  logic      [   PORT_W-1:0] untracked_port_next[NUM_PAIRS];
  logic      [NUM_PAIRS-1:0] timeout_valid;
  logic      [NUM_PAIRS-1:0] timeout_take;
  logic      [   PORT_W-1:0] timeout_port       [NUM_PAIRS];
  logic      [  EPOCH_W-1:0] timeout_epoch      [NUM_PAIRS];
  ets_time_t                 timeout_ts         [NUM_PAIRS];
  logic      [    SEQ_W-1:0] timeout_seq        [NUM_PAIRS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_down
    assign port_down[p] = port_state[p] == PORT_DOWN;
  end

  for (genvar k = 0; k < NUM_PAIRS; k++) begin : g_pair
    ets_xtap_pair u_pair (
        .clk                (clk),
        .rst_n              (rst_n),
        .apply              (apply[k]),
        .apply_cfg          (shadow[k]),
        .cfg                (cfg[k]),
        .end_valid          (xtap.end_valid),
        .end_port           (xtap.end_port),
        .end_error          (xtap.end_error),
        .end_key            (end_key),
        .end_time           (xtap.end_key),
        .end_ordinal        (end_count[xtap.end_port]),
        .now                (time_in.now.ts),
        .source_settled     (xtap.settled[cfg[k].source].ts),
        .sink_settled       (xtap.settled[cfg[k].sink].ts),
        .sink_idle          (xtap.idle[cfg[k].sink]),
        .source_down        (port_down[cfg[k].source]),
        .sink_down          (port_down[cfg[k].sink]),
        .emit_valid         (mrg.emit_valid),
        .emit_port          (mrg.emit_port),
        .emit_ordinal       (emit_count[mrg.emit_port]),
        .emit_seq           (mrg.emit_seq),
        .busy_next          (busy_next[k]),
        .applied            (applied[k]),
        .applied_next       (applied_next[k]),
        .verdict_next       (verdict_next[k]),
        .result_valid       (result_valid[k]),
        .result_kind        (result_kind[k]),
        .result_latency     (result_latency[k]),
        .untracked          (pair_untracked[k]),
        .untracked_port     (pair_untracked_port[k]),
        .untracked_next     (untracked_next[k]),
        .untracked_port_next(untracked_port_next[k]),
        .timeout_valid      (timeout_valid[k]),
        .timeout_take       (timeout_take[k]),
        .timeout_port       (timeout_port[k]),
        .timeout_epoch      (timeout_epoch[k]),
        .timeout_ts         (timeout_ts[k]),
        .timeout_seq        (timeout_seq[k]),
        .status             (status[k])
    );
  end

  // Ports that share an active pair with each port, kept in flops so every
  // hold starts at flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) xtap.partners[p] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [NUM_PORTS-1:0] mask;
        mask = '0;
        for (int k = 0; k < NUM_PAIRS; k++) begin
          if (cfg[k].enable && (cfg[k].source != cfg[k].sink)
              && ((cfg[k].source == PORT_W'(p)) || (cfg[k].sink == PORT_W'(p)))) begin
            mask = mask | (NUM_PORTS'(1) << cfg[k].source) | (NUM_PORTS'(1) << cfg[k].sink);
          end
        end
        xtap.partners[p] <= mask;
      end
    end
  end

  // Hold the ports of a pair for 4 cycles after the grant cycle through
  // the pair's busy flag. The arbiter covers the grant cycle itself with
  // the partner masks. The masks trail a new setting by a cycle, so every
  // port is held for two cycles after an apply. The hold leaves a flop,
  // formed from the values that the busy flags, the port masks and the
  // apply flags take in the next cycle, so it reaches the arbiter with no
  // logic of this unit on the way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xtap.end_block <= '0;
    end else begin
      logic [NUM_PORTS-1:0] block;
      block = '0;
      for (int k = 0; k < NUM_PAIRS; k++) begin
        if (busy_next[k]) begin
          block = block | (NUM_PORTS'(1) << cfg[k].source) | (NUM_PORTS'(1) << cfg[k].sink);
        end
      end
      if ((|applied_next) || (|applied)) block = '1;
      xtap.end_block <= block;
    end
  end

  // Verdict of any pair, for the alarm, from one flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xtap.verdict <= 1'b0;
    end else begin
      xtap.verdict <= |verdict_next;
    end
  end

  // Result: the lowest pair with a violation gives the latency
  always_comb begin
    xtap.result = '0;
    for (int k = NUM_PAIRS - 1; k >= 0; k--) begin
      if (result_valid[k] && result_kind[k]) begin
        xtap.result.kind    = 1'b1;
        xtap.result.latency = result_latency[k];
      end
    end
  end

  // Untracked frames for statistics
  // Decode the pairs' next flags, so the statistics get one flop per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      untracked <= '0;
    end else begin
      logic [NUM_PORTS-1:0] ports;
      ports = '0;
      for (int k = 0; k < NUM_PAIRS; k++) begin
        if (untracked_next[k]) ports[untracked_port_next[k]] = 1'b1;
      end
      untracked <= ports;
    end
  end

  // Timeout records, taken round robin into one output register
  logic [PAIR_W-1:0] pointer;
  logic [PAIR_W-1:0] chosen;
  logic              found;
  logic              out_free;

  assign out_free = !mrg.record_valid || mrg.record_ready;

  always_comb begin
    chosen = pointer;
    found  = 1'b0;
    for (int i = NUM_PAIRS - 1; i >= 0; i--) begin
      if (timeout_valid[PAIR_W'(pointer+PAIR_W'(i))]) begin
        chosen = PAIR_W'(pointer + PAIR_W'(i));
        found  = 1'b1;
      end
    end
    timeout_take = '0;
    if (found && out_free) timeout_take[chosen] = 1'b1;
  end

  // Build the 64-byte violation record
  function automatic logic [LINE_W-1:0] timeout_record(
      input logic [PAIR_W-1:0] pair, input logic [PORT_W-1:0] port, input logic [EPOCH_W-1:0] epoch,
      input ets_time_t ts, input logic [SEQ_W-1:0] seq);
    ets_header_line_t line;
    line                            = '0;
    line.capture.word0.rec_type     = REC_VIOLATION;
    line.capture.word0.units        = UNITS_W'(2);
    line.capture.word0.port         = port;
    line.capture.word0.epoch        = epoch;
    line.capture.word0.violation    = 1'b1;
    line.capture.word0.seq          = seq;
    line.capture.sec                = ts.sec;
    line.capture.ns                 = ts.ns;
    line.capture.frac               = ts.frac;
    line.capture.kinds.xtap_timeout = 1'b1;
    line.detail.window_kind         = WIN_NONE;
    line.detail.entry               = GCL_IDX_W'(pair);
    return LINE_W'(line);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrg.record_valid <= 1'b0;
      pointer          <= '0;
    end else if (out_free) begin
      mrg.record_valid <= found;
      if (found) pointer <= chosen + 1'b1;
    end
  end

  // Hold the record and its port inverted. The library's flops have only an
  // inverted output, so each port then leaves its flop with no inverter.
  logic [LINE_W-1:0] record_line_n;
  logic [PORT_W-1:0] record_port_n;

  always_ff @(posedge clk) begin
    if (found && out_free) begin
      record_line_n <= ~timeout_record(
          chosen,
          timeout_port[chosen],
          timeout_epoch[chosen],
          timeout_ts[chosen],
          timeout_seq[chosen]
      );
      record_port_n <= ~timeout_port[chosen];
    end
  end

  assign mrg.record_line = ~record_line_n;
  assign mrg.record_port = ~record_port_n;

  // Interrupt on a new timeout record or an untracked frame
  logic [NUM_PAIRS-1:0] timeout_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_seen <= '0;
    end else begin
      timeout_seen <= timeout_valid;
    end
  end

  assign event_pulse = (|(timeout_valid & ~timeout_seen)) || (|pair_untracked);

endmodule
