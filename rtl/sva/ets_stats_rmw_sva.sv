// Statistics table update checker

module ets_stats_rmw_sva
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
    localparam int unsigned ROW_W    = DATA_W + TAGS
) (
    input logic clk,
    input logic rst_n,
    input logic phase,

    // Requests
    input logic                     req_valid,
    input logic [        IDX_W-1:0] req_index,
    input logic                     req_epoch,
    input logic                     req_clear,
    input logic [FIELDS*STEP_W-1:0] req_step,
    input logic [      GROUP_W-1:0] req_group,
    input logic                     copy_in,
    input logic                     fetch_valid,
    input logic [        IDX_W-1:0] fetch_index,

    // Pipeline
    input logic              valid_3,
    input logic              near_3,
    input logic              far_3,
    input logic              group_copy,
    input logic              valid_4,
    input logic [ ROW_W-1:0] result_row,
    input logic              copy_4,
    input logic [ IDX_W-1:0] copy_index_4,
    input logic [DATA_W-1:0] copy_data_4,
    input logic [DATA_W-1:0] fetch_data
);

  logic              expect_valid_3;
  logic              expect_known_3;
  logic              expect_group_copy_3;
  logic              expect_valid_4;
  logic              expect_known_4;
  logic [ IDX_W-1:0] expect_index_4;
  logic [ ROW_W-1:0] expect_row_4;
  logic              expect_copy_4;
  logic [DATA_W-1:0] expect_copy_data_4;
  logic              expect_fetch_3;
  logic              expect_fetch_known_3;
  logic [DATA_W-1:0] expect_fetch_data_3;

  ets_stats_rmw_shadow #(
      .ROWS    (ROWS),
      .FIELDS  (FIELDS),
      .FIELD_W (FIELD_W),
      .STEP_W  (STEP_W),
      .TAGS    (TAGS),
      .SATURATE(SATURATE)
  ) u_shadow (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_valid           (req_valid),
      .req_index           (req_index),
      .req_epoch           (req_epoch),
      .req_clear           (req_clear),
      .req_step            (req_step),
      .req_group           (req_group),
      .copy_in_3           (copy_in),
      .fetch_valid         (fetch_valid),
      .fetch_index         (fetch_index),
      .expect_valid_3      (expect_valid_3),
      .expect_known_3      (expect_known_3),
      .expect_group_copy_3 (expect_group_copy_3),
      .expect_valid_4      (expect_valid_4),
      .expect_known_4      (expect_known_4),
      .expect_index_4      (expect_index_4),
      .expect_row_4        (expect_row_4),
      .expect_copy_4       (expect_copy_4),
      .expect_copy_data_4  (expect_copy_data_4),
      .expect_fetch_3      (expect_fetch_3),
      .expect_fetch_known_3(expect_fetch_known_3),
      .expect_fetch_data_3 (expect_fetch_data_3)
  );

  // Updates read in the first cycle of a slot, snapshot reads in the second
  a_req_phase :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !phase);

  a_fetch_phase :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> phase);

  // Every update leaves stage 4 four cycles after it entered
  a_stage_4 :
  assert property (@(posedge clk) disable iff (!rst_n) valid_4 |-> expect_valid_4);

  a_stage_4_left :
  assert property (@(posedge clk) disable iff (!rst_n) expect_valid_4 |-> valid_4);

  // The result equals the reference applied one update at a time
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_4 && expect_known_4) |-> (result_row == expect_row_4));

  // A copy is made exactly when the reference makes one, with its value
  a_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_4 && expect_known_4) |-> (copy_4 == expect_copy_4));

  a_copy_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_4 |-> !copy_4);

  a_copy_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_4 && expect_known_4) |-> (copy_data_4 == expect_copy_data_4)
      && (copy_index_4 == expect_index_4));

  // The bins table copies a group exactly when the reference does
  if (TAGS > 1) begin : g_group
    a_group_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_3 && expect_known_3) |-> (group_copy == expect_group_copy_3));
  end

  // A snapshot read returns the reference snapshot
  a_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (expect_fetch_3 && expect_fetch_known_3) |-> (fetch_data == expect_fetch_data_3));

  // Both forwarding distances are taken
  c_near :
  cover property (@(posedge clk) disable iff (!rst_n) valid_3 && near_3);

  c_far :
  cover property (@(posedge clk) disable iff (!rst_n) valid_3 && far_3 && !near_3);

endmodule
