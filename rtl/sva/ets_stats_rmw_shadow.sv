// Statistics table reference, one update at a time

module ets_stats_rmw_shadow
  import ets_stats_pkg::*;
#(
    parameter  int unsigned ROWS     = 64,
    parameter  int unsigned FIELDS   = 4,
    parameter  int unsigned FIELD_W  = 64,
    parameter  int unsigned STEP_W   = 32,
    parameter  int unsigned TAGS     = 1,
    parameter  bit          SATURATE = 1'b0,
    localparam int unsigned IDX_W    = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned DATA_W   = FIELDS * FIELD_W,
    localparam int unsigned TAG_W    = (TAGS > 0) ? TAGS : 1,
    localparam int unsigned ROW_W    = DATA_W + TAGS
) (
    input logic clk,
    input logic rst_n,

    // Requests as the table takes them
    input logic                     req_valid,
    input logic [        IDX_W-1:0] req_index,
    input logic                     req_epoch,
    input logic                     req_clear,
    input logic [FIELDS*STEP_W-1:0] req_step,
    input logic [      GROUP_W-1:0] req_group,
    input logic                     copy_in_3,
    input logic                     fetch_valid,
    input logic [        IDX_W-1:0] fetch_index,

    // Expected group copy in stage 3
    output logic expect_valid_3,
    output logic expect_known_3,
    output logic expect_group_copy_3,

    // Expected result and copy in stage 4
    output logic              expect_valid_4,
    output logic              expect_known_4,
    output logic [ IDX_W-1:0] expect_index_4,
    output logic [ ROW_W-1:0] expect_row_4,
    output logic              expect_copy_4,
    output logic [DATA_W-1:0] expect_copy_data_4,

    // Expected snapshot read, three cycles after the request
    output logic              expect_fetch_3,
    output logic              expect_fetch_known_3,
    output logic [DATA_W-1:0] expect_fetch_data_3
);

  localparam int unsigned DEPTH = 4;

  logic [ ROW_W-1:0] live       [ROWS];
  logic              live_known [ROWS];
  logic [DATA_W-1:0] snapshot   [ROWS];
  logic              snap_known [ROWS];

  // Apply one update to the reference row
  logic [ ROW_W-1:0] old_row;
  logic [ ROW_W-1:0] new_row;
  logic [ TAG_W-1:0] old_tags;
  logic [ TAG_W-1:0] new_tags;
  logic              old_known;
  logic              own_copy;
  logic              group_copy;

  always_comb begin
    old_row   = req_clear ? '0 : live[req_index];
    old_known = req_clear || live_known[req_index];
    old_tags  = '0;
    if (TAGS > 0) begin
      old_tags = TAG_W'(old_row >> DATA_W);
    end
    new_row = '0;
    for (int f = 0; f < FIELDS; f++) begin
      logic [FIELD_W-1:0] field;
      field = old_row[f*FIELD_W+:FIELD_W];
      if (SATURATE && (&field)) begin
        new_row[f*FIELD_W+:FIELD_W] = field;
      end else begin
        new_row[f*FIELD_W+:FIELD_W] = field + FIELD_W'(req_step[f*STEP_W+:STEP_W]);
      end
    end
    new_tags = old_tags;
    if (TAGS > 0) begin
      for (int i = 0; i < TAG_W; i++) begin
        if (req_clear || (i == 0) || ((TAGS > 1) && (i == 1 + int'(req_group)))) begin
          new_tags[i] = req_epoch;
        end
      end
      new_row = new_row | (ROW_W'(new_tags) << DATA_W);
    end
    own_copy = req_clear;
    if (TAGS > 0) begin
      own_copy = req_clear || (old_tags[0] != req_epoch);
    end
    group_copy = 1'b0;
    if (TAGS > 1) begin
      group_copy = req_clear || (old_tags[1+req_group] != req_epoch);
    end
  end

  // Take the outside copy decision of a table without tags in stage 3
  logic copy_in_late;

  always_ff @(posedge clk) begin
    copy_in_late <= copy_in_3;
  end

  // Pipeline of expectations, one entry per stage
  logic              valid_s      [DEPTH];
  logic              known_s      [DEPTH];
  logic [ IDX_W-1:0] index_s      [DEPTH];
  logic [ ROW_W-1:0] row_s        [DEPTH];
  logic              copy_s       [DEPTH];
  logic              group_s      [DEPTH];
  logic [DATA_W-1:0] copy_data_s  [DEPTH];
  logic              fetch_s      [    3];
  logic              fetch_known_s[    3];
  logic [DATA_W-1:0] fetch_data_s [    3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        live_known[r] <= 1'b0;
        snap_known[r] <= 1'b0;
      end
      for (int s = 0; s < DEPTH; s++) begin
        valid_s[s] <= 1'b0;
      end
      for (int s = 0; s < 3; s++) begin
        fetch_s[s] <= 1'b0;
      end
    end else begin
      if (req_valid) begin
        live[req_index]       <= new_row;
        live_known[req_index] <= old_known;
      end
      valid_s[0] <= req_valid;
      for (int s = 1; s < DEPTH; s++) begin
        valid_s[s] <= valid_s[s-1];
      end

      // Copies land in the reference snapshot as the table presents them
      if (valid_s[3] && expect_copy_4) begin
        snapshot[index_s[3]]   <= copy_data_s[3];
        snap_known[index_s[3]] <= known_s[3];
      end

      fetch_s[0] <= fetch_valid;
      fetch_s[1] <= fetch_s[0];
      fetch_s[2] <= fetch_s[1];
    end
  end

  always_ff @(posedge clk) begin
    known_s[0]     <= old_known;
    index_s[0]     <= req_index;
    row_s[0]       <= new_row;
    copy_s[0]      <= own_copy;
    group_s[0]     <= group_copy;
    copy_data_s[0] <= old_row[DATA_W-1:0];
    for (int s = 1; s < DEPTH; s++) begin
      known_s[s]     <= known_s[s-1];
      index_s[s]     <= index_s[s-1];
      row_s[s]       <= row_s[s-1];
      copy_s[s]      <= copy_s[s-1];
      group_s[s]     <= group_s[s-1];
      copy_data_s[s] <= copy_data_s[s-1];
    end
    fetch_known_s[0] <= snap_known[fetch_index];
    fetch_data_s[0]  <= snapshot[fetch_index];
    fetch_known_s[1] <= fetch_known_s[0];
    fetch_data_s[1]  <= fetch_data_s[0];
    fetch_known_s[2] <= fetch_known_s[1];
    fetch_data_s[2]  <= fetch_data_s[1];
  end

  assign expect_valid_3       = valid_s[2];
  assign expect_known_3       = known_s[2];
  assign expect_group_copy_3  = group_s[2];
  assign expect_valid_4       = valid_s[3];
  assign expect_known_4       = known_s[3];
  assign expect_index_4       = index_s[3];
  assign expect_row_4         = row_s[3];
  assign expect_copy_4        = copy_s[3] || ((TAGS == 0) && copy_in_late);
  assign expect_copy_data_4   = copy_data_s[3];
  assign expect_fetch_3       = fetch_s[2];
  assign expect_fetch_known_3 = fetch_known_s[2];
  assign expect_fetch_data_3  = fetch_data_s[2];

endmodule
