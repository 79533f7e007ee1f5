// Statistics table update pipeline

module ets_stats_rmw
  import ets_stats_pkg::*;
#(
    parameter  int unsigned ROWS         = 64,
    parameter  int unsigned FIELDS       = 4,
    parameter  int unsigned FIELD_W      = 64,
    parameter  int unsigned STEP_W       = 32,
    parameter  int unsigned TAGS         = 1,
    parameter  bit          SATURATE     = 1'b0,
    parameter  int unsigned GROUP_MACROS = 8,
    localparam int unsigned IDX_W        = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned DATA_W       = FIELDS * FIELD_W
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    // Update, in cycles with phase low
    input logic                     req_valid,
    input logic [        IDX_W-1:0] req_index,
    input logic                     req_epoch,
    input logic                     req_clear,
    input logic [FIELDS*STEP_W-1:0] req_step,
    input logic [      GROUP_W-1:0] req_group,

    // Copy decisions shared with a table that keeps no tags of its own
    input  logic copy_in,
    output logic group_copy,

    // Snapshot bank read, in cycles with phase high, data three cycles later
    input  logic              fetch_valid,
    input  logic [ IDX_W-1:0] fetch_index,
    output logic [DATA_W-1:0] fetch_data
);

  localparam int unsigned TAG_W = (TAGS > 0) ? TAGS : 1;
  localparam int unsigned ROW_W = DATA_W + TAGS;
  localparam int unsigned LOW_W = FIELD_W / 2;
  localparam int unsigned HIGH_W = FIELD_W - LOW_W;

  // Stage 1: the read address is in the RAM's input stage
  logic                     valid_1;
  logic [        IDX_W-1:0] index_1;
  logic                     epoch_1;
  logic                     clear_1;
  logic [FIELDS*STEP_W-1:0] step_1;
  logic [      GROUP_W-1:0] group_1;

  // Stage 2: the RAM reads, and the forwarding compares are made
  logic                     valid_2;
  logic [        IDX_W-1:0] index_2;
  logic                     epoch_2;
  logic                     clear_2;
  logic [FIELDS*STEP_W-1:0] step_2;
  logic [      GROUP_W-1:0] group_2;

  // Stage 3: operand select, tag compare and low halves
  logic                     valid_3;
  logic [        IDX_W-1:0] index_3;
  logic                     epoch_3;
  logic                     clear_3;
  logic [FIELDS*STEP_W-1:0] step_3;
  logic [      GROUP_W-1:0] group_3;
  logic                     near_3;
  logic                     far_3;
  logic [        ROW_W-1:0] live_rdata;
  logic [        ROW_W-1:0] operand;
  logic [        TAG_W-1:0] operand_tags;
  logic [        TAG_W-1:0] new_tags;
  logic                     copy;

  // Stage 4: high halves, and the copy into the snapshot bank
  logic                     valid_4;
  logic [        IDX_W-1:0] index_4;
  logic [       FIELDS-1:0] carry_4;
  logic [       FIELDS-1:0] full_4;
  logic [ FIELDS*LOW_W-1:0] low_4;
  logic [FIELDS*HIGH_W-1:0] high_4;
  logic [        TAG_W-1:0] tags_4;
  logic                     copy_4;
  logic [        IDX_W-1:0] copy_index_4;
  logic [       DATA_W-1:0] copy_data_4;
  logic [       DATA_W-1:0] result;
  logic [        ROW_W-1:0] result_row;

  // Results of the two previous slots; the newer one is written this slot
  logic                     near_valid;
  logic [        IDX_W-1:0] near_index;
  logic [        ROW_W-1:0] near_row;
  logic [        ROW_W-1:0] far_row;

  // Live bank: reads with phase low, writes with phase high
  logic                     live_write;

  assign live_write = near_valid && phase;

  ets_ram_sp #(
      .WIDTH       (ROW_W),
      .DEPTH       (ROWS),
      .INPUT_STAGE (1'b1),
      .OUTPUT_STAGE(1'b1),
      .GROUP_MACROS(GROUP_MACROS)
  ) u_live (
      .clk  (clk),
      .en   (req_valid || live_write),
      .we   (live_write),
      .addr (live_write ? near_index : req_index),
      .wdata(near_row),
      .rdata(live_rdata)
  );

  // Snapshot bank: copies with phase low, host reads with phase high
  ets_ram_sp #(
      .WIDTH       (DATA_W),
      .DEPTH       (ROWS),
      .INPUT_STAGE (1'b1),
      .OUTPUT_STAGE(1'b1),
      .GROUP_MACROS(GROUP_MACROS)
  ) u_snapshot (
      .clk  (clk),
      .en   (fetch_valid || copy_4),
      .we   (copy_4),
      .addr (copy_4 ? copy_index_4 : fetch_index),
      .wdata(copy_data_4),
      .rdata(fetch_data)
  );

  // Stages 1 and 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
    end else begin
      valid_1 <= req_valid;
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    index_1 <= req_index;
    epoch_1 <= req_epoch;
    clear_1 <= req_clear;
    step_1  <= req_step;
    group_1 <= req_group;
    index_2 <= index_1;
    epoch_2 <= epoch_1;
    clear_2 <= clear_1;
    step_2  <= step_1;
    group_2 <= group_1;
  end

  // Stage 3 inputs. The slot before is in stage 4 and the one before that
  // sits in the near result, so both compares are known a cycle early. The
  // slot before that wrote the row before this read reached the RAM.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
      near_3  <= 1'b0;
      far_3   <= 1'b0;
    end else begin
      valid_3 <= valid_2;
      near_3  <= valid_2 && valid_4 && (index_4 == index_2);
      far_3   <= valid_2 && near_valid && (near_index == index_2);
    end
  end

  always_ff @(posedge clk) begin
    index_3 <= index_2;
    epoch_3 <= epoch_2;
    clear_3 <= clear_2;
    step_3  <= step_2;
    group_3 <= group_2;
  end

  // Pick the newest value of the row
  always_comb begin
    if (clear_3) begin
      operand = '0;
    end else if (near_3) begin
      operand = near_row;
    end else if (far_3) begin
      operand = far_row;
    end else begin
      operand = live_rdata;
    end
  end

  // Tags: a copy is due when the row's tag differs from the update's epoch
  if (TAGS > 0) begin : g_tags
    logic [TAG_W-1:0] touched;

    assign operand_tags = operand[DATA_W+:TAGS];
    assign copy = clear_3 || (operand_tags[0] != epoch_3);

    if (TAGS > 1) begin : g_group
      assign touched = TAG_W'(1) | (TAG_W'(2) << group_3);
      assign group_copy = valid_3 && (clear_3 || (operand_tags[1+group_3] != epoch_3));
    end else begin : g_own
      assign touched = TAG_W'(1);
      assign group_copy = 1'b0;
    end

    always_comb begin
      for (int i = 0; i < TAG_W; i++) begin
        new_tags[i] = (clear_3 || touched[i]) ? epoch_3 : operand_tags[i];
      end
    end
  end else begin : g_no_tags
    assign operand_tags = '0;
    assign new_tags = '0;
    assign copy = clear_3 || copy_in;
    assign group_copy = 1'b0;
  end

  // Stage 4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
      copy_4  <= 1'b0;
    end else begin
      valid_4 <= valid_3;
      copy_4  <= valid_3 && copy;
    end
  end

  always_ff @(posedge clk) begin
    index_4      <= index_3;
    tags_4       <= new_tags;
    copy_index_4 <= index_3;
    copy_data_4  <= operand[DATA_W-1:0];
    for (int f = 0; f < FIELDS; f++) begin
      {carry_4[f], low_4[f*LOW_W+:LOW_W]} <= (LOW_W + 1)'(operand[f*FIELD_W+:LOW_W])
                                          + (LOW_W + 1)'(step_3[f*STEP_W+:STEP_W]);
      high_4[f*HIGH_W+:HIGH_W] <= operand[f*FIELD_W+LOW_W+:HIGH_W];
      full_4[f] <= SATURATE && (&operand[f*FIELD_W+:FIELD_W]);
    end
  end

  // Finish the sum; a saturating field that was full stays full
  always_comb begin
    result = '0;
    for (int f = 0; f < FIELDS; f++) begin
      if (full_4[f]) begin
        result[f*FIELD_W+:FIELD_W] = '1;
      end else begin
        result[f*FIELD_W+:FIELD_W] = {
          high_4[f*HIGH_W+:HIGH_W] + HIGH_W'(carry_4[f]), low_4[f*LOW_W+:LOW_W]
        };
      end
    end
  end

  if (TAGS > 0) begin : g_result_tags
    assign result_row = {tags_4, result};
  end else begin : g_result_plain
    assign result_row = result;
  end

  // Results move on once per slot, after stage 4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_valid <= 1'b0;
    end else if (!phase) begin
      near_valid <= valid_4;
    end
  end

  always_ff @(posedge clk) begin
    if (!phase) begin
      near_index <= index_4;
      near_row   <= result_row;
      far_row    <= near_row;
    end
  end

  // Only the bins table takes its copies from outside
  logic unused_inputs;

  assign unused_inputs = ^{copy_in, group_3, epoch_3, tags_4, operand_tags};

endmodule
