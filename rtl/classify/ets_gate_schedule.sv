// Per-port schedule state

module ets_gate_schedule
  import ets_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  ets_key_t                          now,
    input  ets_key_t                          prev_now,
    input  logic                              step,
    input  ets_sched_admin_t                  sched           [  NUM_PORTS],
    input  logic              [NUM_PORTS-1:0] sched_commit,
    output ets_sched_status_t                 sched_status    [  NUM_PORTS],
    output logic              [NUM_PORTS-1:0] sched_event,
    input  ets_key_t                          watermark       [  NUM_PORTS],
    input  ets_port_state_e                   port_state      [  NUM_PORTS],
    input  logic              [NUM_BANKS-1:0] inflight        [  NUM_PORTS],
    output ets_sched_view_t                   view            [  NUM_PORTS],
    output logic              [NUM_PORTS-1:0] admin_bank,
    output ets_window_kind_e                  switch_kind     [  NUM_PORTS][NUM_CLASSES],
    output logic              [      REM_W:0] switch_close    [  NUM_PORTS][NUM_CLASSES],
    // Steps of the commit sequencer
    input  logic                              pick,
    input  logic              [   PORT_W-1:0] chosen,
    input  logic                              recheck,
    input  logic                              flip,
    input  logic                              settle,
    input  logic                              commit,
    input  logic                              reject,
    input  logic              [NUM_PORTS-1:0] running_port,
    // Commit under processing
    input  logic              [   PORT_W-1:0] port,
    input  logic                              bank,
    input  ets_status_e                       code,
    input  ets_key_t                          switch_candidate,
    input  ets_time_t                         admin_base,
    input  logic              [  CYCLE_W-1:0] cycle,
    input  ets_window_kind_e                  kind_result     [NUM_CLASSES],
    input  logic              [      REM_W:0] close_result    [NUM_CLASSES],
    // Port state read by the sequencer
    output logic              [NUM_PORTS-1:0] take,
    output logic              [NUM_PORTS-1:0] request,
    output logic              [NUM_PORTS-1:0] release_wait,
    output logic              [NUM_PORTS-1:0] oper_valid,
    output logic              [NUM_PORTS-1:0] oper_bank,
    output ets_time_t                         oper_base       [  NUM_PORTS],
    output logic              [  CYCLE_W-1:0] oper_cycle      [  NUM_PORTS],
    output logic              [NUM_PORTS-1:0] next_valid,
    output logic              [NUM_PORTS-1:0] past_at_pulse,
    output ets_key_t                          hold_from       [  NUM_PORTS],
    output logic              [NUM_PORTS-1:0] short_lead
);

  logic        [NUM_PORTS-1:0] next_bank;
  ets_time_t                   next_base    [NUM_PORTS];
  logic        [  CYCLE_W-1:0] next_cycle   [NUM_PORTS];
  ets_key_t                    t_switch     [NUM_PORTS];
  ets_key_t                    switch_key;
  logic        [NUM_PORTS-1:0] switched;
  logic        [NUM_PORTS-1:0] hold;
  ets_status_e                 status       [NUM_PORTS];

  // Hold the state shown in the views inverted, so that each flop's
  // inverting output drives the view port with no inverter after it. The
  // internal loads delayed that inverter past the port budget.
  logic        [NUM_PORTS-1:0] oper_valid_n;
  logic        [NUM_PORTS-1:0] oper_bank_n;
  ets_time_t                   oper_base_n  [NUM_PORTS];
  logic        [  CYCLE_W-1:0] oper_cycle_n [NUM_PORTS];
  logic        [NUM_PORTS-1:0] next_valid_n;
  ets_time_t                   next_base_n  [NUM_PORTS];
  logic        [  CYCLE_W-1:0] next_cycle_n [NUM_PORTS];
  ets_key_t                    t_switch_n   [NUM_PORTS];
  logic        [NUM_PORTS-1:0] switched_n;
  logic        [NUM_PORTS-1:0] hold_n;
  ets_key_t                    hold_from_n  [NUM_PORTS];

  assign oper_valid = ~oper_valid_n;
  assign oper_bank  = ~oper_bank_n;
  assign next_valid = ~next_valid_n;
  assign switched   = ~switched_n;
  assign hold       = ~hold_n;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      oper_base[p]  = ~oper_base_n[p];
      oper_cycle[p] = ~oper_cycle_n[p];
      next_base[p]  = ~next_base_n[p];
      next_cycle[p] = ~next_cycle_n[p];
      t_switch[p]   = ~t_switch_n[p];
      hold_from[p]  = ~hold_from_n[p];
    end
  end

  // A time that the master had not reached before a step keeps its value and
  // moves into the new epoch, because schedules are anchored to master time.
  // A time already reached stays behind, so it counts as passed. A time that
  // was already behind is moved up to the start of the old epoch, which it
  // still precedes. Every kept time is then at most one epoch behind the
  // master, so the modular epoch compare holds for any number of steps.
  function automatic ets_key_t carry_key(input ets_key_t key, input logic stepped,
                                         input ets_key_t earlier, input logic [EPOCH_W-1:0] epoch);
    ets_key_t moved;
    moved = key;
    if (stepped) begin
      if (key_less(earlier, key)) begin
        moved.epoch = epoch;
      end else if (key.epoch != earlier.epoch) begin
        moved = '{epoch: earlier.epoch, ts: '0};
      end
    end
    return moved;
  endfunction

  // Carry the switch time across a step taken while it was worked out
  always_ff @(posedge clk) begin
    if (settle) begin
      switch_key <= carry_key(switch_candidate, step, prev_now, now.epoch);
    end
  end

  logic [NUM_PORTS-1:0] reached;
  logic [NUM_PORTS-1:0] finishing;
  logic [NUM_PORTS-1:0] expire;
  logic [NUM_PORTS-1:0] busy;
  logic [NUM_PORTS-1:0] refuse;
  logic [NUM_PORTS-1:0] latch;
  logic [NUM_PORTS-1:0] near;
  logic [NUM_PORTS-1:0] short_seen;

  // Lead of each change time over the master time
  ets_gate_lead u_lead (
      .clk      (clk),
      .rst_n    (rst_n),
      .now      (now),
      .hold_from(hold_from),
      .take     (take),
      .near     (near)
  );

  // Keep a short lead for the rest of the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_seen <= '0;
    end else begin
      short_seen <= (short_seen | near) & ~take;
    end
  end

  assign short_lead = short_seen | near;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_state[p] == PORT_DOWN) begin
        reached[p] = !key_less(now, t_switch[p]);
      end else begin
        reached[p] = !key_less(watermark[p], t_switch[p]);
      end
    end
  end

  // A pulse in the last cycle of a running commit, or of a waiting commit
  // whose lead ran out, starts the next one
  assign finishing = (commit || reject) ? running_port : '0;
  assign expire = request & short_lead & ~running_port;
  assign busy = (request & ~expire) | (running_port & ~finishing);
  assign take = sched_commit & ~busy;
  assign refuse = sched_commit & busy;
  assign latch = next_valid & reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
      oper_valid_n <= '1;
      oper_bank_n <= '1;
      next_valid_n <= '1;
      next_bank <= '0;
      switched_n <= '1;
      hold_n <= '1;
      release_wait <= '0;
      admin_bank <= '0;
      sched_event <= '0;
      for (int p = 0; p < NUM_PORTS; p++) status[p] <= ST_OK;
    end else begin
      sched_event <= '0;

      // Finish the running commit. A port that switched in the cycle it was
      // picked goes back to wait for its old bank.
      if (pick) request[chosen] <= 1'b0;
      if (recheck) request[port] <= 1'b1;
      if (flip) admin_bank[port] <= !admin_bank[port];
      if (reject) admin_bank[port] <= bank;
      if (commit) begin
        next_valid_n[port] <= 1'b0;
        next_bank[port] <= bank;
        // Without an oper schedule the oper bank is free, so it is moved to
        // the other bank, because the classifier takes the next bank as the
        // one that is not the oper bank
        if (!oper_valid[port]) oper_bank_n[port] <= bank;
        switched_n[port] <= 1'b1;
        hold_n[port] <= 1'b1;
        status[port] <= ST_OK;
        sched_event[port] <= 1'b1;
      end
      if (reject) begin
        hold_n[port] <= 1'b1;
        sched_event[port] <= 1'b1;
        status[port] <= code;
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        // Release the hold of a commit whose lead ran out at once, because
        // the commit will not show. A running one ends once nothing of it is
        // outstanding, and a waiting one ends here.
        if (short_lead[p]) hold_n[p] <= 1'b1;
        if (expire[p]) begin
          request[p] <= 1'b0;
          status[p] <= past_at_pulse[p] ? ST_CHANGE_PAST : ST_CHANGE_NEAR;
          sched_event[p] <= 1'b1;
        end

        // Take a commit, or refuse it while the port is busy
        if (take[p]) begin
          request[p] <= 1'b1;
          hold_n[p]  <= 1'b0;
        end
        if (refuse[p]) begin
          status[p] <= ST_PENDING;
          sched_event[p] <= 1'b1;
        end

        // Latch the switch once the port's time has passed it
        if (latch[p]) begin
          next_valid_n[p] <= 1'b1;
          oper_valid_n[p] <= 1'b0;
          oper_bank_n[p]  <= !next_bank[p];
          switched_n[p]   <= 1'b0;
          sched_event[p]  <= 1'b1;
        end

        // Free the old bank once no frame of the port may read it
        if (latch[p]) begin
          release_wait[p] <= 1'b1;
        end else if (!inflight[p][!oper_bank[p]]) begin
          release_wait[p] <= 1'b0;
        end
      end
    end
  end

  // Views are reset so that no unknown time reaches the classifier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        past_at_pulse[p] <= 1'b0;
        hold_from_n[p] <= '1;
        oper_base_n[p] <= '1;
        oper_cycle_n[p] <= '1;
        next_base_n[p] <= '1;
        next_cycle_n[p] <= '1;
        t_switch_n[p] <= '1;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          switch_kind[p][c]  <= WIN_NONE;
          switch_close[p][c] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Hold from the change time, carried across steps. The change time
        // is compared with the master time of the pulse here, before any
        // step can move it.
        if (take[p]) begin
          hold_from_n[p]   <= ~ets_key_t'{epoch: now.epoch, ts: sched[p].change};
          past_at_pulse[p] <= key_less('{epoch: now.epoch, ts: sched[p].change}, now);
        end else begin
          hold_from_n[p] <= ~carry_key(hold_from[p], step, prev_now, now.epoch);
        end

        // Carry a pending switch time across steps
        if (commit && port == PORT_W'(p)) begin
          t_switch_n[p] <= ~carry_key(switch_key, step, prev_now, now.epoch);
        end else if (next_valid[p]) begin
          t_switch_n[p] <= ~carry_key(t_switch[p], step, prev_now, now.epoch);
        end

        if (latch[p]) begin
          oper_base_n[p]  <= next_base_n[p];
          oper_cycle_n[p] <= next_cycle_n[p];
        end
      end
      if (commit) begin
        next_base_n[port]  <= ~admin_base;
        next_cycle_n[port] <= ~cycle;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          switch_kind[port][c]  <= kind_result[c];
          switch_close[port][c] <= close_result[c];
        end
      end
    end
  end

  // Views and status
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      view[p].oper_valid = oper_valid[p];
      view[p].oper_bank = oper_bank[p];
      view[p].oper_base = oper_base[p];
      view[p].oper_cycle = oper_cycle[p];
      view[p].next_valid = next_valid[p];
      view[p].next_base = next_base[p];
      view[p].next_cycle = next_cycle[p];
      view[p].t_switch = t_switch[p];
      view[p].switched = switched[p];
      view[p].hold = hold[p];
      view[p].hold_from = hold_from[p];
      sched_status[p].status = status[p];
      sched_status[p].busy = request[p] || running_port[p];
      sched_status[p].pending = next_valid[p];
      sched_status[p].switched = switched[p];
      sched_status[p].oper_valid = oper_valid[p];
      sched_status[p].oper_bank = oper_bank[p];
      sched_status[p].oper_cycle = oper_cycle[p];
    end
  end

endmodule
