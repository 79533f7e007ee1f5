// Capture trigger

module ets_trigger
  import ets_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host settings and commands; the merge reads the kinds itself
    // verilator lint_off UNUSEDSIGNAL
    input  ets_trig_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          force_fire,
    input  logic          arm,
    output logic          armed,
    output logic          fired,

    // Records completed at the FIFO write side
    input logic written,
    input logic written_hit,

    // Records leaving the FIFO read side, passed or discarded
    input logic taken,
    input logic space_low,

    // Treatment of the oldest record
    output logic hold,
    output logic discard
);

  localparam int unsigned COUNT_W = 17;

  typedef enum logic [1:0] {
    TRIG_CONTINUOUS = 2'd0,
    TRIG_ARMED      = 2'd1,
    TRIG_RELEASE    = 2'd2,
    TRIG_STOPPED    = 2'd3
  } trig_state_e;

  trig_state_e               state;
  logic        [COUNT_W-1:0] written_count;
  logic        [COUNT_W-1:0] taken_count;
  logic        [COUNT_W-1:0] held;
  logic        [COUNT_W-1:0] release_end;
  logic                      fire;
  logic                      release_done;
  logic                      release_fresh;
  logic        [COUNT_W-1:0] release_limit;
  logic                      release_over;

  assign held = written_count - taken_count;

  // Fire on a selected kind or on the host's command
  assign fire = (state == TRIG_ARMED) && ((written && written_hit) || force_fire);
  assign release_done = (state == TRIG_RELEASE) && (taken_count == release_end);

  // Count records in and out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_count <= '0;
      taken_count   <= '0;
    end else begin
      written_count <= written_count + COUNT_W'(written);
      taken_count   <= taken_count + COUNT_W'(taken);
    end
  end

  // Keep at most N records ahead of the trigger record
  // The read side can trail the writes when the trigger fires, for example
  // behind a step record waiting for ring space. Records still to release
  // beyond N, the trigger record and M are discarded. The compare is made a
  // cycle ahead, so the first release cycle holds while it settles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_fresh <= 1'b0;
      release_limit <= '0;
      release_over  <= 1'b0;
    end else begin
      release_fresh <= fire;
      release_over  <= (release_end - taken_count - COUNT_W'(taken)) > release_limit;
      // A forced fire has no trigger record of its own
      if (fire) begin
        release_limit <= COUNT_W'(cfg.pre_count) + COUNT_W'(cfg.post_count)
            + COUNT_W'(written && written_hit);
      end
    end
  end

  // Step through the trigger states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TRIG_CONTINUOUS;
      release_end <= '0;
    end else if (!cfg.triggered_mode) begin
      state <= TRIG_CONTINUOUS;
    end else begin
      unique case (state)
        TRIG_CONTINUOUS: state <= TRIG_ARMED;
        TRIG_ARMED: begin
          if (fire) begin
            state <= TRIG_RELEASE;
            release_end <= written_count + COUNT_W'(written) + COUNT_W'(cfg.post_count);
          end
        end
        TRIG_RELEASE: begin
          if (release_done) begin
            state <= cfg.rearm ? TRIG_ARMED : TRIG_STOPPED;
          end
        end
        TRIG_STOPPED: begin
          if (arm) begin
            state <= TRIG_ARMED;
          end
        end
        default: state <= TRIG_CONTINUOUS;
      endcase
    end
  end

  // Hold up to the pre-trigger count, discarding the oldest beyond it
  always_comb begin
    hold = 1'b0;
    discard = 1'b0;
    unique case (state)
      TRIG_ARMED: begin
        if ((held > COUNT_W'(cfg.pre_count)) || space_low) begin
          discard = 1'b1;
        end else begin
          hold = 1'b1;
        end
      end
      TRIG_RELEASE: begin
        if (release_fresh) begin
          hold = 1'b1;
        end else if (release_over) begin
          discard = 1'b1;
        end else begin
          hold = release_done;
        end
      end
      TRIG_STOPPED: discard = 1'b1;
      default: ;
    endcase
  end

  assign armed = (state == TRIG_ARMED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fired <= 1'b0;
    end else begin
      fired <= fire;
    end
  end

endmodule
