// Gate engine checker

module ets_gate_sva
  import ets_pkg::*;
#(
    parameter int unsigned TAG_W   = 8,
    parameter int unsigned LATENCY = 14
) (
    input logic                              clk,
    input logic                              rst_n,
    input ets_key_t                          now,
    input logic                              step,
    input logic                              first_valid,
    input logic                              last_valid,
    input logic                              last_ready,
    input logic                              last_enter,
    input logic                              held_valid,
    input logic              [    TAG_W-1:0] enter_tag,
    input logic                              result_valid,
    input logic                              result_last,
    input logic              [    TAG_W-1:0] result_tag,
    input ets_window_kind_e                  result_kind,
    input logic              [ WINDOW_W-1:0] result_open,
    input logic              [ WINDOW_W-1:0] result_close,
    input logic                              search_valid,
    input logic                              search_ready,
    input logic              [NUM_PORTS-1:0] sched_commit,
    input ets_sched_status_t                 sched_status  [NUM_PORTS],
    input logic              [NUM_PORTS-1:0] sched_event,
    input ets_sched_view_t                   view          [NUM_PORTS],
    input logic              [NUM_BANKS-1:0] inflight      [NUM_PORTS],
    input logic              [GCL_IDX_W-1:0] level_wr_en,
    input logic              [   PORT_W-1:0] level_wr_port,
    input logic                              offset_wr_en,
    input logic              [   PORT_W-1:0] offset_wr_port,
    input logic                              class_wr_en,
    input logic              [   PORT_W-1:0] class_wr_port,
    input logic                              load_valid,
    input logic              [   PORT_W-1:0] load_port
);

  // Tags and presence of every lookup, kept until its result
  logic [TAG_W-1:0] tag_pipe   [LATENCY];
  logic [LATENCY-1:0] taken_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_pipe <= '0;
    end else begin
      taken_pipe <= {taken_pipe[LATENCY-2:0], first_valid || last_enter};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= enter_tag;
    for (int stage = 1; stage < LATENCY; stage++) tag_pipe[stage] <= tag_pipe[stage-1];
  end

  // Per-port state as bit vectors
  logic [NUM_PORTS-1:0] busy;
  logic [NUM_PORTS-1:0] hold;
  logic [NUM_PORTS-1:0] next_valid;
  logic [NUM_PORTS-1:0] switched;
  logic [NUM_PORTS-1:0] oper_bank;
  logic [NUM_PORTS-1:0] switch_in_order;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy[p] = sched_status[p].busy;
      hold[p] = view[p].hold;
      next_valid[p] = view[p].next_valid;
      switched[p] = view[p].switched;
      oper_bank[p] = view[p].oper_bank;
      switch_in_order[p] = !key_less(view[p].t_switch, view[p].hold_from);
    end
  end

  logic     [NUM_PORTS-1:0] next_valid_before;
  logic     [NUM_PORTS-1:0] switched_before;
  logic     [NUM_PORTS-1:0] oper_bank_before;
  logic     [NUM_PORTS-1:0] hold_before;
  ets_key_t                 now_before;

  always_ff @(posedge clk) begin
    next_valid_before <= next_valid;
    hold_before       <= hold;
    switched_before   <= switched;
    oper_bank_before  <= oper_bank;
    now_before        <= now;
  end

  // Keep pending times within one epoch of the master
  function automatic logic epoch_near(input logic [EPOCH_W-1:0] epoch,
                                      input logic [EPOCH_W-1:0] master_epoch);
    return epoch == master_epoch || epoch == master_epoch - EPOCH_W'(1);
  endfunction

  // Lead of a change time over the master time, in 2^-16 ns. Six cycles of
  // master time separate the last lead check from the show, which the
  // slack covers at any rate adjust.
  localparam int unsigned LEAD_SLACK_NS = 16;

  function automatic logic signed [127:0] lead_of(input ets_time_t change, input ets_time_t master);
    logic signed [127:0] change_full;
    logic signed [127:0] master_full;
    change_full = ((128'(change.sec) * NS_PER_SEC + 128'(change.ns)) << FRAC_W) + 128'(change.frac);
    master_full = ((128'(master.sec) * NS_PER_SEC + 128'(master.ns)) << FRAC_W) + 128'(master.frac);
    return change_full - master_full;
  endfunction

  localparam logic signed [127:0] LEAD_LEAST = 128'(CHANGE_LEAD_NS - LEAD_SLACK_NS) << FRAC_W;

  logic [NUM_PORTS-1:0] shown_with_lead;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      shown_with_lead[p] = view[p].hold_from.epoch == now_before.epoch &&
          lead_of(view[p].hold_from.ts, now_before.ts) >= LEAD_LEAST;
    end
  end

  // Pending switch times that a step leaves ahead of the master
  logic     [NUM_PORTS-1:0] switch_ahead;
  ets_key_t                 switch_carried[NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      switch_ahead[p] = step && next_valid[p] && next_valid_before[p] &&
          key_less(now_before, view[p].t_switch);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      switch_carried[p] <= '{epoch: now.epoch, ts: view[p].t_switch.ts};
    end
  end

  // Old bank of each port in use from the latch until no frame is in flight
  logic [NUM_PORTS-1:0] just_latched;
  logic [NUM_PORTS-1:0] old_in_use;
  logic [NUM_PORTS-1:0] old_in_use_q;
  logic [NUM_PORTS-1:0] table_write;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      just_latched[p] = next_valid_before[p] && !next_valid[p] && switched[p];
      old_in_use[p] = just_latched[p] || old_in_use_q[p];
      table_write[p] =
          ((level_wr_en != '0) && level_wr_port == PORT_W'(p)) ||
          (offset_wr_en && offset_wr_port == PORT_W'(p)) ||
          (class_wr_en && class_wr_port == PORT_W'(p)) ||
          (load_valid && load_port == PORT_W'(p));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_in_use_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        old_in_use_q[p] <= old_in_use[p] && inflight[p][!view[p].oper_bank];
      end
    end
  end

  a_first_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid |-> ##LATENCY (result_valid && !result_last &&
                                 result_tag == tag_pipe[LATENCY-1]))
  else $error("first-bit result missing or out of order");

  a_last_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_enter |-> ##LATENCY (result_valid && result_last &&
                                result_tag == tag_pipe[LATENCY-1]))
  else $error("last-bit result missing or out of order");

  a_result_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> taken_pipe[LATENCY-1])
  else $error("result without a lookup");

  // last_ready rises one cycle after reset ends
  logic out_of_reset;

  always_ff @(posedge clk) out_of_reset <= rst_n;

  a_last_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !last_ready)
  else $error("last-bit slot offered while a last-bit lookup waits");

  a_last_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) (out_of_reset && !held_valid) |-> last_ready)
  else $error("last-bit slot withheld with no last-bit lookup waiting");

  a_last_enter :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_valid && last_ready && !first_valid) |-> last_enter)
  else $error("last-bit lookup in a free cycle did not enter the search");

  a_last_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_valid && last_ready && first_valid) |=> held_valid)
  else $error("last-bit lookup beside a first-bit lookup was not kept");

  a_held_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid && !first_valid) |-> last_enter ##1 !held_valid)
  else $error("waiting last-bit lookup did not take the free cycle");

  a_last_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_valid && last_enter))
  else $error("last-bit lookup entered beside a first-bit lookup");

  a_control_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (search_valid && search_ready) |-> (!first_valid && !last_enter &&
                                          !(last_valid && last_ready)))
  else $error("controller lookup took a classifier slot");

  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid && result_kind == WIN_OPEN) |-> $signed(
      result_open
  ) < $signed(
      result_close
  ))
  else $error("open window does not close after it opens");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_hold_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) hold[p] |-> busy[p])
    else $error("port %0d hold without a busy commit", p);

    a_shown_was_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_valid[p] && !next_valid_before[p]) |-> hold_before[p])
    else $error("port %0d commit shown after its hold fell", p);

    a_refused_event :
    assert property (@(posedge clk) disable iff (!rst_n) (sched_commit[p] && busy[p]) |=> sched_event[p])
    else $error("port %0d commit while busy left no event", p);

    a_old_bank_kept :
    assert property (@(posedge clk) disable iff (!rst_n) old_in_use[p] |-> !table_write[p])
    else $error("port %0d tables written while an older frame is in flight", p);

    a_step_carries_switch :
    assert property (@(posedge clk) disable iff (!rst_n)
        switch_ahead[p] |=> view[p].t_switch == switch_carried[p])
    else $error("port %0d pending switch time not carried into the new epoch", p);

    a_switch_time_near :
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_valid[p] && next_valid_before[p]) |->
        epoch_near(
        view[p].t_switch.epoch, now_before.epoch
    ))
    else $error("port %0d pending switch time more than one epoch behind the master", p);

    a_hold_time_near :
    assert property (@(posedge clk) disable iff (!rst_n) (hold[p] && hold_before[p]) |-> epoch_near(
        view[p].hold_from.epoch, now_before.epoch
    ))
    else $error("port %0d hold time more than one epoch behind the master", p);

    a_commit_taken :
    assert property (@(posedge clk) disable iff (!rst_n) (sched_commit[p] && !busy[p]) |=> busy[p])
    else $error("port %0d commit not taken", p);

    a_pending_not_switched :
    assert property (@(posedge clk) disable iff (!rst_n) next_valid[p] |-> !switched[p])
    else $error("port %0d switched while a change is pending", p);

    a_shown_has_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_valid[p] && !next_valid_before[p]) |-> shown_with_lead[p])
    else $error("port %0d commit shown with its change time less than the lead ahead", p);

    a_refused_shows_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_valid[p] && !next_valid_before[p]) |-> sched_status[p].status == ST_OK)
    else $error("port %0d next schedule shown by a refused commit", p);

    a_near_ends_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sched_status[p].status == ST_CHANGE_NEAR && sched_event[p] && !$past(
        sched_commit[p]
    )) |-> !busy[p] && !hold[p])
    else $error("port %0d commit refused for its lead left busy or hold", p);

    a_switch_after_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        (next_valid[p] && !next_valid_before[p]) |-> switch_in_order[p])
    else $error("port %0d switch time before its change time", p);

    a_switch_keeps_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (switched[p] && switched_before[p]) |-> oper_bank[p] == oper_bank_before[p])
    else $error("port %0d oper bank moved after the switch latched", p);
  end

endmodule
