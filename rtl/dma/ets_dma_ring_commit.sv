// Ring writer: responses, commit of head and events

module ets_dma_ring_commit
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host settings: the enable and count as registered by the ring, the
    // coalescing settings also as they enter it
    input logic        enable,
    input logic        restart,
    input logic [15:0] coalesce_count_q,
    input logic [15:0] coalesce_count,
    input logic [31:0] coalesce_timer,

    // Ring writer state
    input logic       quiet,
    input logic [4:0] outstanding,

    // Write response for this ring
    input logic                  b_valid,
    input logic [           1:0] b_resp,
    input logic [RING_PTR_W-1:0] b_end,
    input logic                  b_has_end,
    input logic [           7:0] b_records,

    output logic                  stopped,
    output logic                  stopped_next,
    output logic                  enabled,
    output logic                  restart_fire,
    output logic                  enable_rise,
    output logic [RING_PTR_W-1:0] head,

    output ets_ring_status_t status,
    output logic             event_pulse,
    output logic             error_pulse
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic               restart_pending;
  ets_status_e        error_status;

  // Coalescing
  logic        [15:0] commit_count;
  logic        [31:0] commit_timer;
  logic        [31:0] timer_step;
  logic               timer_fire_q;
  logic               count_on_q;
  logic               coalesce_off_q;

  //--------------------------------------------------------------------
  // Stop, restart and enable

  assign restart_fire = (restart || restart_pending) && stopped && outstanding == '0
      && !b_valid && quiet;
  // An enable also waits for the bursts issued before a disable, whose
  // responses would otherwise move the new head
  assign enable_rise = enable && !enabled && quiet && outstanding == '0 && !b_valid;

  always_comb begin
    stopped_next = stopped;
    if (b_valid && b_resp != RESP_OKAY) begin
      stopped_next = 1'b1;
    end
    if (restart_fire || enable_rise) begin
      stopped_next = 1'b0;
    end
  end

  //--------------------------------------------------------------------
  // Commit on OKAY in order; an error stops the ring

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      stopped <= 1'b0;
      restart_pending <= 1'b0;
      error_status <= ST_OK;
      enabled <= 1'b0;
      error_pulse <= 1'b0;
    end else begin
      error_pulse <= 1'b0;
      stopped <= stopped_next;
      if (!enable) begin
        enabled <= 1'b0;
      end else if (enable_rise) begin
        enabled <= 1'b1;
      end

      if (b_valid) begin
        if (b_resp == RESP_OKAY && !stopped) begin
          if (b_has_end) begin
            head <= b_end;
          end
        end else if (!stopped) begin
          error_pulse  <= 1'b1;
          error_status <= (b_resp == RESP_SLVERR) ? ST_SLVERR : ST_DECERR;
        end
      end

      // Restart a stopped ring once nothing is outstanding, from the
      // committed head. A restart of a running ring is dropped, or it
      // would undo the next error stop.
      if (restart && stopped) begin
        restart_pending <= 1'b1;
      end
      if (restart_fire || enable_rise) begin
        restart_pending <= 1'b0;
      end
      if (restart_fire) begin
        error_status <= ST_OK;
      end

      // A newly enabled ring starts at offset zero
      if (enable_rise) begin
        head <= '0;
        error_status <= ST_OK;
      end
    end
  end

  //--------------------------------------------------------------------
  // Coalesce commit events by count and by timer

  // Form the timer test a cycle ahead, from the settings as they enter
  // the ring, so the event waits on neither the increment nor the 32-bit
  // compare. The flags match the registered settings in every cycle,
  // reset included.
  assign timer_step = commit_timer + 1'b1;

  always_ff @(posedge clk) begin
    logic [15:0] count_next;
    logic        fire;
    if (!rst_n) begin
      commit_count   <= '0;
      commit_timer   <= '0;
      timer_fire_q   <= 1'b0;
      count_on_q     <= 1'b0;
      coalesce_off_q <= 1'b1;
      event_pulse    <= 1'b0;
    end else begin
      count_next = commit_count;
      if (b_valid && b_resp == RESP_OKAY && !stopped) begin
        count_next = commit_count + 16'(b_records);
      end
      fire = (count_next != '0)
          && ((count_on_q && count_next >= coalesce_count_q) || timer_fire_q || coalesce_off_q);

      count_on_q <= (coalesce_count != '0);
      coalesce_off_q <= (coalesce_count == '0) && (coalesce_timer == '0);

      event_pulse <= fire;
      if (fire) begin
        commit_count <= '0;
        commit_timer <= '0;
        timer_fire_q <= 1'b0;
      end else begin
        commit_count <= count_next;
        commit_timer <= (count_next != '0) ? timer_step : '0;
        timer_fire_q <= (count_next != '0) && (coalesce_timer != '0)
            && (timer_step >= coalesce_timer);
      end
    end
  end

  assign status.stopped = stopped;
  assign status.status = error_status;
  assign status.head = head;

endmodule
