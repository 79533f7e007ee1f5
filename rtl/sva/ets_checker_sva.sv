// Checker bound assertions

module ets_checker_sva
  import ets_pkg::*;
  import ets_checker_pkg::*;
#(
    parameter int unsigned PHASE_LATENCY = 9,
    parameter int unsigned GATE_LATENCY  = 14
) (
    input logic clk,
    input logic rst_n,

    // Arbiter
    input logic     [ NUM_PORTS-1:0] start_valid,
    input logic     [ NUM_PORTS-1:0] start_is_tick,
    input ets_key_t                  start_key    [NUM_PORTS],
    input logic     [ NUM_PORTS-1:0] end_valid,
    input logic     [REC_SLOT_W-1:0] end_slot     [NUM_PORTS],

    // Stream lookups, and key items that found no token or context
    input logic                     lookup_valid,
    input logic     [NUM_PORTS-1:0] key_orphan,
    input logic     [NUM_PORTS-1:0] start_take,
    input logic     [NUM_PORTS-1:0] end_take,
    input logic     [NUM_PORTS-1:0] hold,
    input ets_key_t                 hold_from   [NUM_PORTS],

    // Contexts
    input logic     [NUM_PORTS-1:0] context_room,
    input logic     [NUM_PORTS-1:0] head_ready,
    input ets_ctx_t                 head        [NUM_PORTS],
    input logic     [  CTX_IDX_W:0] context_used[NUM_PORTS],

    // Headers and alarms
    input logic [ NUM_PORTS-1:0] hdr_write,
    input logic [REC_SLOT_W-1:0] hdr_slot   [NUM_PORTS],
    input logic [ NUM_PORTS-1:0] violation,
    input logic [ NUM_PORTS-1:0] end_offer,
    input logic [ NUM_PORTS-1:0] end_offer_ready,
    input logic [ NUM_PORTS-1:0] end_offer_error,
    input logic [ NUM_PORTS-1:0] early_error,
    input logic [ NUM_PORTS-1:0] alarm,
    input logic [ NUM_PORTS-1:0] alarm_clear,

    // Phase and gate slots
    input logic             phase_query_valid,
    input logic [TAG_W-1:0] phase_query_tag,
    input logic             phase_result_valid,
    input logic [TAG_W-1:0] phase_result_tag,
    input logic             first_valid,
    input logic [TAG_W-1:0] first_tag,
    input logic             start_query_valid,
    input logic             last_query_valid,
    input logic             last_valid,
    input logic             last_ready,
    input logic [TAG_W-1:0] last_tag,
    input logic             gate_result_valid,
    input logic             gate_result_last,
    input logic [TAG_W-1:0] gate_result_tag,

    // Frames in flight per bank
    input logic [NUM_PORTS-1:0] choosing,
    input logic [          5:0] bank_count       [NUM_PORTS][NUM_BANKS],
    input logic [NUM_PORTS-1:0] last_pending,
    input logic [NUM_PORTS-1:0] context_drop,
    input logic [NUM_PORTS-1:0] context_drop_bank,
    input logic [NUM_PORTS-1:0] context_busy,
    input logic [   PORT_W-1:0] phase_query_port,
    input logic                 phase_query_bank,
    input logic [   PORT_W-1:0] first_port,
    input logic                 first_bank,
    input logic [   PORT_W-1:0] last_port,
    input logic                 last_bank,

    // Switch limits owed to contexts, and commits waiting for them
    input logic            [  CTX_DEPTH-1:0] context_waiting[NUM_PORTS],
    input logic            [  NUM_PORTS-1:0] switch_requests,
    input logic            [  NUM_PORTS-1:0] head_owed,
    input ets_ctx_first_t                    head_first     [NUM_PORTS],
    input ets_sched_view_t                   view           [NUM_PORTS],
    input ets_end_t                          end_desc       [NUM_PORTS],
    input logic            [BYTE_TIME_W-1:0] byte_time      [NUM_PORTS],

    // End descriptor to the cross-tap matcher, and the live values
    input logic                  end_grant,
    input logic                  xtap_end_valid,
    input logic     [PORT_W-1:0] xtap_end_port,
    input logic     [PORT_W-1:0] take_port,
    input logic     [ SIG_W-1:0] xtap_end_signature,
    input logic     [ LEN_W-1:0] xtap_end_length,
    input logic                  xtap_end_error,
    input ets_key_t              xtap_end_key,
    input logic     [ SIG_W-1:0] live_signature,
    input logic     [ LEN_W-1:0] live_length,
    input logic                  live_error,
    input ets_key_t              live_key,

    // Outputs held in flops of their own, and the twin flops read inside
    input logic     [    TAG_W-1:0] phase_tag_twin,
    input logic     [    TAG_W-1:0] first_tag_twin,
    input logic     [    TAG_W-1:0] last_tag_twin,
    input logic     [    TAG_W-1:0] stream_tag,
    input logic     [    TAG_W-1:0] stream_tag_twin,
    input logic                     lookup_valid_twin,
    input logic                     first_valid_twin,
    input logic                     last_valid_twin,
    input logic     [NUM_PORTS-1:0] alarm_state,
    input logic     [NUM_PORTS-1:0] alarm_twin,
    input ets_key_t                 classified       [NUM_PORTS],
    input ets_key_t                 classified_twin  [NUM_PORTS]
);

  // End path, the cross-tap match and the last-bit result
  localparam int unsigned HEADER_LATENCY = 14 + PHASE_LATENCY + GATE_LATENCY;

  // A commit's limits are written within 26 cycles of its service, and
  // commits of all eight ports may wait for one another
  localparam int unsigned SWITCH_BOUND = NUM_PORTS * 26 + 4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count failures, so a testbench can add them to its own result
  int unsigned failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("checker assertion %s failed", name);
  endfunction

  // Time in 1/65536 ns
  function automatic logic [127:0] time_units(ets_time_t value);
    return ((128'(value.sec) * 128'(NS_PER_SEC) + 128'(value.ns)) << FRAC_W) + 128'(value.frac);
  endfunction

  // Every phase query and lookup reads a bank that holds its frame
  a_bank_phase :
  assert property (phase_query_valid |-> bank_count[phase_query_port][phase_query_bank] != '0)
  else fail("a_bank_phase");

  a_bank_first :
  assert property (first_valid |-> bank_count[first_port][first_bank] != '0)
  else fail("a_bank_first");

  a_bank_last :
  assert property (last_valid |-> bank_count[last_port][last_bank] != '0)
  else fail("a_bank_last");

  // The matcher gets every granted end descriptor, from flops that equal
  // the port taken and its live offer and context
  a_xtap_grant :
  assert property (xtap_end_valid == end_grant)
  else fail("a_xtap_grant");

  a_xtap_copy :
  assert property (end_grant |-> xtap_end_port == take_port && xtap_end_signature == live_signature
                   && xtap_end_length == live_length && xtap_end_error == live_error
                   && xtap_end_key == live_key)
  else fail("a_xtap_copy");

  // Every output held in a flop of its own shows its twin's value
  a_output_twins :
  assert property (phase_query_tag == phase_tag_twin && first_tag == first_tag_twin
                   && last_tag == last_tag_twin && stream_tag == stream_tag_twin
                   && lookup_valid == lookup_valid_twin && first_valid == first_valid_twin
                   && last_valid == last_valid_twin && alarm_state == alarm_twin)
  else fail("a_output_twins");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_classified_twin
    a_classified_twin :
    assert property (classified[p] == classified_twin[p])
    else fail("a_classified_twin");
  end

  // No more stream lookups in a row than the table allows
  int unsigned lookup_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !lookup_valid) begin
      lookup_run <= 0;
    end else begin
      lookup_run <= lookup_run + 1;
    end
  end

  a_lookup_run :
  assert property (lookup_run <= LOOKUP_RUN)
  else fail("a_lookup_run");

  // A key item always finds its token or its context
  a_key_orphan :
  assert property (key_orphan == '0)
  else fail("a_key_orphan");

  // One grant a cycle
  a_one_take :
  assert property ($onehot0({start_take, end_take}))
  else fail("a_one_take");


  // Phase results and first-bit lookups return at their fixed latency
  logic [PHASE_LATENCY-1:0] phase_asked;
  logic [        TAG_W-1:0] phase_tags  [PHASE_LATENCY];
  logic [ GATE_LATENCY-1:0] gate_asked;
  logic [        TAG_W-1:0] gate_tags   [ GATE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_asked <= '0;
      gate_asked  <= '0;
    end else begin
      phase_asked <= {phase_asked[PHASE_LATENCY-2:0], phase_query_valid};
      gate_asked  <= {gate_asked[GATE_LATENCY-2:0], first_valid};
    end
    phase_tags[0] <= phase_query_tag;
    gate_tags[0]  <= first_tag;
    for (int i = 1; i < PHASE_LATENCY; i++) phase_tags[i] <= phase_tags[i-1];
    for (int i = 1; i < GATE_LATENCY; i++) gate_tags[i] <= gate_tags[i-1];
  end

  a_phase_latency :
  assert property (phase_result_valid == phase_asked[PHASE_LATENCY-1])
  else fail("a_phase_latency");

  a_phase_tag :
  assert property (phase_result_valid |-> phase_result_tag == phase_tags[PHASE_LATENCY-1])
  else fail("a_phase_tag");

  a_gate_latency :
  assert property ((gate_result_valid && !gate_result_last) == gate_asked[GATE_LATENCY-1])
  else fail("a_gate_latency");

  a_gate_tag :
  assert property (gate_asked[GATE_LATENCY-1] |-> gate_result_tag == gate_tags[GATE_LATENCY-1])
  else fail("a_gate_tag");

  // Last-bit queries and lookups never meet first-bit ones, so a last-bit
  // lookup never waits in the gate engine and returns at the fixed latency
  a_query_apart :
  assert property (!(start_query_valid && last_query_valid))
  else fail("a_query_apart");

  a_lookup_apart :
  assert property (!(first_valid && last_valid))
  else fail("a_lookup_apart");

  a_last_ready :
  assert property (last_valid |-> last_ready)
  else fail("a_last_ready");

  logic [GATE_LATENCY-1:0] last_asked;
  logic [       TAG_W-1:0] last_tags  [GATE_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_asked <= '0;
    end else begin
      last_asked <= {last_asked[GATE_LATENCY-2:0], last_valid};
    end
    last_tags[0] <= last_tag;
    for (int i = 1; i < GATE_LATENCY; i++) last_tags[i] <= last_tags[i-1];
  end

  a_last_latency :
  assert property ((gate_result_valid && gate_result_last) == last_asked[GATE_LATENCY-1])
  else fail("a_last_latency");

  a_last_tag :
  assert property (last_asked[GATE_LATENCY-1] |-> gate_result_tag == last_tags[GATE_LATENCY-1])
  else fail("a_last_tag");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [REC_SLOT_W-1:0] port_end_slot;

    assign port_end_slot = end_slot[p];

    // Takes only of heads seen two cycles earlier, where the decision
    // registered them. The head is hidden once its own removal follows it,
    // and a take already on its way still goes.
    a_start_take :
    assert property (start_take[p] |-> $past(start_valid[p], 2))
    else fail("a_start_take");

    c_start_hidden :
    cover property (start_take[p] && !start_valid[p]);

    a_end_take :
    assert property (end_take[p] |-> end_valid[p] && head_ready[p])
    else fail("a_end_take");

    // No start token stamped at or after the time of a hold is taken
    // while the hold is up
    a_hold :
    assert property (start_take[p] && !start_is_tick[p] && hold[p] |-> key_less(
        start_key[p], hold_from[p]
    ))
    else fail("a_hold");

    // Contexts never overflow
    a_context_room :
    assert property (start_take[p] && !start_is_tick[p] |-> context_room[p])
    else fail("a_context_room");

    a_context_bound :
    assert property (context_used[p] <= (CTX_IDX_W + 1)'(CTX_DEPTH))
    else fail("a_context_bound");

    // A frame leaves its bank only while counted there, and a port with no
    // frame between grant and last-bit result counts none. This covers the
    // frames removed by a removal item, whose contexts drop once complete.
    a_bank_drop :
    assert property (context_drop[p] |-> bank_count[p][context_drop_bank[p]] != '0)
    else fail("a_bank_drop");

    a_bank_idle :
    assert property (context_used[p] == '0 && !last_pending[p] && !choosing[p]
                     |-> bank_count[p][0] == '0 && bank_count[p][1] == '0)
    else fail("a_bank_idle");

    a_bank_busy :
    assert property (context_busy[p] |-> choosing[p] || bank_count[p][0] != '0
                     || bank_count[p][1] != '0)
    else fail("a_bank_busy");

    // An end descriptor meets its own frame's context
    a_end_slot :
    assert property (end_take[p] |-> end_slot[p] == head[p].start.slot)
    else fail("a_end_slot");

    // Switch limits owed to a port's contexts arrive within the bound,
    // and its commit is served within it
    int unsigned owed_age;
    int unsigned request_age;

    always_ff @(posedge clk) begin
      if (!rst_n || context_waiting[p] == '0) begin
        owed_age <= 0;
      end else begin
        owed_age <= owed_age + 1;
      end
      if (!rst_n || !switch_requests[p]) begin
        request_age <= 0;
      end else begin
        request_age <= request_age + 1;
      end
    end

    a_switch_owed :
    assert property (owed_age <= SWITCH_BOUND)
    else fail("a_switch_owed");

    a_switch_request :
    assert property (request_age <= SWITCH_BOUND)
    else fail("a_switch_request");

    // An end descriptor taken while its context is still owed a limit
    // keeps the ordinary guard compare, so its frame and guard band must end
    // by T_switch. Only a first bit in the epoch of T_switch is checked.
    logic             reach_checked;
    logic     [127:0] reach_end;
    logic     [127:0] reach_switch;
    ets_key_t         reach_first;

    always_comb begin
      reach_first = head_first[p].key;
      reach_switch = time_units(view[p].t_switch.ts);
      reach_end = time_units(reach_first.ts) + (128'(end_desc[p].length) + 128'(8)) *
          128'(byte_time[p]) + (128'(head_first[p].guard) << FRAC_W);
      reach_checked = head_owed[p] && view[p].next_valid
                    && reach_first.epoch == view[p].t_switch.epoch
                    && time_units(reach_first.ts) < reach_switch;
    end

    a_switch_reach :
    assert property (end_take[p] && reach_checked |-> reach_end <= reach_switch)
    else fail("a_switch_reach");

    c_switch_owed_take :
    cover property (end_take[p] && head_owed[p]);

    // One header line per end descriptor, at a fixed latency
    logic [HEADER_LATENCY-1:0] taken;
    logic [    REC_SLOT_W-1:0] taken_slot[HEADER_LATENCY];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken <= '0;
      end else begin
        taken <= {taken[HEADER_LATENCY-2:0], end_take[p]};
      end
      taken_slot[0] <= port_end_slot;
      for (int i = 1; i < HEADER_LATENCY; i++) taken_slot[i] <= taken_slot[i-1];
    end

    a_header :
    assert property (hdr_write[p] == taken[HEADER_LATENCY-1])
    else fail("a_header");

    a_header_slot :
    assert property (hdr_write[p] |-> hdr_slot[p] == taken_slot[HEADER_LATENCY-1])
    else fail("a_header_slot");

    // Early write two cycles after the first offer of an end descriptor
    // with error flags, and at no other time
    logic offer_held;
    logic first_error_offer;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offer_held        <= 1'b0;
        first_error_offer <= 1'b0;
      end else begin
        offer_held        <= end_offer[p] && !end_offer_ready[p];
        first_error_offer <= end_offer[p] && !offer_held && end_offer_error[p];
      end
    end

    a_early_error :
    assert property (early_error[p] == first_error_offer)
    else fail("a_early_error");

    // Alarm rises after a violation or an early write, and only then, and
    // drops on a clear
    a_alarm_rise :
    assert property (violation[p] || early_error[p] |=> alarm[p])
    else fail("a_alarm_rise");

    a_alarm_cause :
    assert property ($rose(alarm[p]) |-> $past(violation[p] || early_error[p]))
    else fail("a_alarm_cause");

    a_alarm_clear :
    assert property (alarm_clear[p] && !violation[p] && !early_error[p] |=> !alarm[p])
    else fail("a_alarm_clear");

  end

endmodule
