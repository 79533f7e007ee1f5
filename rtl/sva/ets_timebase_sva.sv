// Time base checker

module ets_timebase_sva
  import ets_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tb_step,
    input logic                          tb_step_done,
    input ets_status_e                   tb_step_status,
    input logic                          step,
    input logic                          second,
    input logic        [    EPOCH_W-1:0] epoch,
    input logic        [      SEC_W-1:0] sec,
    input logic        [       NS_W-1:0] ns,
    input logic        [INCR_FRAC_W-1:0] frac,
    input logic        [     INCR_W-1:0] incr,
    input logic                          step_active,
    input logic                          any_behind,
    input logic                          pps_rise,
    input logic                          pps_event,
    input logic                          load,
    input logic        [      SEC_W-1:0] load_sec
);

  localparam int unsigned STEP_LATENCY = 10;
  localparam int unsigned PPS_LATENCY = 4;

  logic [SEC_W+NS_W+INCR_FRAC_W-1:0] count;
  logic                              run;

  assign count = {sec, ns, frac};

  // Wait one cycle out of reset before trusting $past
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Counter stays inside one second
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) ns < NS_W'(NS_PER_SEC));

  // Time never runs back without a step
  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n) run && !step |-> count >= $past(count));

  // Seconds pulse marks every change of the seconds count
  a_second :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> second == (sec != $past(sec)));

  // Load value settled for the counter's split increment
  a_load_held :
  assert property (@(posedge clk) disable iff (!rst_n) run && load |-> $stable(load_sec));

  // Epoch moves only with a step, by one
  a_epoch_steady :
  assert property (@(posedge clk) disable iff (!rst_n) run && !step |-> epoch == $past(epoch));

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> epoch == $past(epoch) + 1'b1);

  // Every request gets exactly one answer
  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) tb_step |-> ##[1:STEP_LATENCY] tb_step_done);

  a_refused_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tb_step && (step_active || any_behind) |=>
                   if (step) ##1 (tb_step_done && tb_step_status == ST_BUSY)
                   else (tb_step_done && tb_step_status == ST_BUSY));

  a_done_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) tb_step_done |-> step || $past(
      tb_step
  ) || $past(
      tb_step, 2
  ));

  a_step_reports_ok :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> tb_step_done && tb_step_status == ST_OK);

  // Rate holds while a step is computed
  a_rate_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) tb_step || step_active |=> incr == $past(
      incr
  ));

  // Every pps edge is stamped
  a_pps_stamped :
  assert property (@(posedge clk) disable iff (!rst_n) pps_rise |-> ##PPS_LATENCY pps_event);

  c_step :
  cover property (@(posedge clk) disable iff (!rst_n) step);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tb_step_done && tb_step_status == ST_BUSY);

endmodule
