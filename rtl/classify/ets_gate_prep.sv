// Gate list preprocessing

module ets_gate_prep
  import ets_pkg::*;
#(
    parameter int unsigned PAIR_W = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         abort,
    input  logic [           PAIR_W-1:0] start_pair,
    input  logic [        GCL_LEN_W-1:0] start_length,
    input  logic [          CYCLE_W-1:0] start_cycle,
    output logic                         busy,
    output logic                         done,
    output logic                         raw_rd_en,
    output logic [ PAIR_W+GCL_IDX_W-1:0] raw_rd_addr,
    input  logic [GATE_W+INTERVAL_W-1:0] raw_rd_data,
    output logic [        GCL_IDX_W-1:0] level_wr_en,
    output logic [ PAIR_W+GCL_IDX_W-1:0] level_wr_addr,
    output logic [          CYCLE_W-1:0] level_wr_data,
    output logic                         offset_wr_en,
    output logic [ PAIR_W+GCL_IDX_W-1:0] offset_wr_addr,
    output logic [          CYCLE_W-1:0] offset_wr_data,
    output logic                         class_wr_en,
    output logic [   PAIR_W+CLASS_W-1:0] class_wr_addr,
    output logic [        GCL_DEPTH-1:0] class_wr_data,
    output logic                         pair_wr_en,
    output logic [           PAIR_W-1:0] pair_wr_pair,
    output logic [          CYCLE_W-1:0] pair_wr_cycle,
    output logic [        GCL_LEN_W-1:0] pair_wr_reach
);

  localparam int unsigned SUM_W = INTERVAL_W + 1;
  localparam logic [CYCLE_W-1:0] UNREACHABLE = '1;

  typedef enum logic [1:0] {
    IDLE,
    OFFSETS,
    CLASSES,
    FINISH
  } state_e;

  state_e                 state;
  logic   [   PAIR_W-1:0] pair;
  logic   [GCL_LEN_W-1:0] length;
  logic   [  CYCLE_W-1:0] cycle;
  logic   [GCL_IDX_W-1:0] issue_index;
  logic   [GCL_IDX_W-1:0] issue_next;
  (* keep *)
  logic   [GCL_IDX_W-1:0] read_index;
  logic                   issue_active;
  logic                   entry_valid;
  logic   [GCL_IDX_W-1:0] entry_index;
  logic   [  CLASS_W-1:0] class_index;
  logic   [    SUM_W-1:0] running;
  logic   [GCL_LEN_W-1:0] reach;
  logic   [GCL_DEPTH-1:0] zero_length;
  logic   [GCL_DEPTH-2:0] vector;
  logic                   later_bit;

  assign busy = (state != IDLE);
  assign raw_rd_en = issue_active;
  assign raw_rd_addr = {pair, read_index};

  // Entry under processing
  logic [    GATE_W-1:0] entry_gates;
  logic [INTERVAL_W-1:0] entry_interval;
  logic                  reachable;
  logic                  last_issue;

  assign {entry_gates, entry_interval} = raw_rd_data;
  assign reachable = ({1'b0, entry_index} < length) && (running < SUM_W'(cycle));
  assign last_issue = (state == OFFSETS) ? (issue_index == '1) : (issue_index == '0);

  // Level of an index is seven less its trailing zeros
  logic [GCL_IDX_W-1:0] level_select;

  always_comb begin
    level_select = '0;
    for (int b = GCL_IDX_W - 1; b >= 0; b--) begin
      if (entry_index[b]) level_select = GCL_IDX_W'(1) << (GCL_IDX_W - 1 - b);
    end
  end

  // A zero-length entry takes the gate bit of the entry after it, so runs
  // never split at an instant
  logic class_bit;
  logic entry_reachable;
  logic entry_zero;

  always_comb begin
    entry_reachable = ({1'b0, entry_index} < reach);
    entry_zero = zero_length[entry_index] && ({1'b0, entry_index} != reach - 1'b1);
    if (!entry_reachable) begin
      class_bit = 1'b0;
    end else if (entry_zero) begin
      class_bit = later_bit;
    end else begin
      class_bit = entry_gates[class_index];
    end
  end

  // Next index to issue
  always_comb begin
    issue_next = issue_index;
    unique case (state)
      IDLE: begin
        if (start) issue_next = '0;
      end
      OFFSETS: begin
        if (issue_active) issue_next = issue_index + 1'b1;
        else if (!entry_valid) issue_next = '1;
      end
      CLASSES: begin
        if (issue_active) issue_next = issue_index - 1'b1;
        else if (!entry_valid) issue_next = '1;
      end
      default: ;
    endcase
  end

  // Copy the index for the list RAM
  // The read address reaches a macro in every row of the list, so it comes
  // from a copy that nothing else loads, and the counter keeps its own short
  // net. The keep attribute holds the copy apart, because synthesis would
  // otherwise join equal registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_index <= '0;
      read_index  <= '0;
    end else begin
      issue_index <= issue_next;
      read_index  <= issue_next;
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      issue_active <= 1'b0;
      entry_valid <= 1'b0;
      entry_index <= '0;
      class_index <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      entry_valid <= issue_active;
      entry_index <= issue_index;
      unique case (state)
        IDLE: begin
          if (start) begin
            state <= OFFSETS;
            issue_active <= 1'b1;
          end
        end
        OFFSETS: begin
          if (issue_active) begin
            if (last_issue) issue_active <= 1'b0;
          end else if (!entry_valid) begin
            state <= CLASSES;
            class_index <= '0;
            issue_active <= 1'b1;
          end
        end
        CLASSES: begin
          if (issue_active) begin
            if (last_issue) issue_active <= 1'b0;
          end else if (!entry_valid) begin
            if (class_index == CLASS_W'(NUM_CLASSES - 1)) begin
              state <= FINISH;
            end else begin
              class_index  <= class_index + 1'b1;
              issue_active <= 1'b1;
            end
          end
        end
        FINISH: begin
          state <= IDLE;
          done  <= 1'b1;
        end
        default: state <= IDLE;
      endcase

      // Stop a list whose commit was ended
      if (abort) begin
        state <= IDLE;
        issue_active <= 1'b0;
        done <= 1'b0;
      end
    end
  end

  // Running offset and reachable count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      reach <= '0;
      later_bit <= 1'b0;
    end else if (state == IDLE) begin
      running <= '0;
      reach <= '0;
      later_bit <= 1'b0;
    end else if (state == OFFSETS && entry_valid) begin
      if (running < SUM_W'(cycle)) running <= running + SUM_W'(entry_interval);
      if (reachable) reach <= reach + 1'b1;
    end else if (state == CLASSES && entry_valid) begin
      later_bit <= class_bit;
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE && start) begin
      pair   <= start_pair;
      length <= start_length;
      cycle  <= start_cycle;
    end
    if (state == OFFSETS && entry_valid) begin
      zero_length[entry_index] <= reachable && (entry_interval == '0);
    end
    if (state == CLASSES && entry_valid) begin
      vector <= {vector[GCL_DEPTH-3:0], class_bit};
    end
  end

  // Table writes
  logic [CYCLE_W-1:0] offset_value;

  assign offset_value = reachable ? running[CYCLE_W-1:0] : UNREACHABLE;

  always_comb begin
    level_wr_en = (state == OFFSETS && entry_valid) ? level_select : '0;
    level_wr_addr = {pair, entry_index};
    level_wr_data = offset_value;
    offset_wr_en = (state == OFFSETS) && entry_valid;
    offset_wr_addr = {pair, entry_index};
    offset_wr_data = offset_value;
    class_wr_en = (state == CLASSES) && entry_valid && (entry_index == '0);
    class_wr_addr = {pair, class_index};
    class_wr_data = {vector, class_bit};
    pair_wr_en = (state == FINISH);
    pair_wr_pair = pair;
    pair_wr_cycle = cycle;
    pair_wr_reach = reach;
  end

endmodule
