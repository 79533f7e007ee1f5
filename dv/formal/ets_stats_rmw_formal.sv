// Statistics read-modify-write proof harness

module ets_stats_rmw_formal
  import ets_stats_pkg::*;
#(
    parameter  int unsigned TAGS     = 3,
    parameter  bit          SATURATE = 1'b0,
    parameter  int unsigned FIELD_W  = 2,
    parameter  int unsigned STEP_W   = 1,
    parameter  int unsigned ROWS     = 4,
    localparam int unsigned IDX_W    = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the statistics unit
    input logic               req_valid,
    input logic [  IDX_W-1:0] req_index,
    input logic               req_epoch,
    input logic               req_clear,
    input logic [ STEP_W-1:0] req_step,
    input logic [GROUP_W-1:0] req_group,
    input logic               copy_in,
    input logic               fetch_valid,
    input logic [  IDX_W-1:0] fetch_index
);

  localparam int unsigned FIELDS = 1;
  localparam int unsigned DATA_W = FIELDS * FIELD_W;
  localparam int unsigned ROW_W = DATA_W + TAGS;

  logic              reset_seen;
  logic              phase;
  logic              group_copy;
  logic [DATA_W-1:0] fetch_data;

  // Start in reset; later resets may come at any time
  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // Slot phase as the statistics unit runs it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
    end
  end

  // Updates in the first cycle of a slot, snapshot reads in the second, and
  // group tags that the row holds
  always_comb begin
    assume (!req_valid || !phase);
    assume (!fetch_valid || phase);
    if (TAGS > 1) begin
      assume (32'(req_group) < TAGS - 1);
    end
  end

  ets_stats_rmw #(
      .ROWS    (ROWS),
      .FIELDS  (FIELDS),
      .FIELD_W (FIELD_W),
      .STEP_W  (STEP_W),
      .TAGS    (TAGS),
      .SATURATE(SATURATE)
  ) u_rmw (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .req_valid  (req_valid),
      .req_index  (req_index),
      .req_epoch  (req_epoch),
      .req_clear  (req_clear),
      .req_step   (req_step),
      .req_group  (req_group),
      .copy_in    (copy_in),
      .group_copy (group_copy),
      .fetch_valid(fetch_valid),
      .fetch_index(fetch_index),
      .fetch_data (fetch_data)
  );

  // Reference, one update at a time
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

  // Compare each stage with the reference
  always_comb begin
    if (reset_seen && rst_n) begin
      a_stage_4 : assert (u_rmw.valid_4 == expect_valid_4);
      a_copy_idle : assert (u_rmw.valid_4 || !u_rmw.copy_4);
      if (u_rmw.valid_4 && expect_known_4) begin
        a_result : assert (u_rmw.result_row == expect_row_4);
        a_copy : assert (u_rmw.copy_4 == expect_copy_4);
      end
      if (u_rmw.copy_4 && expect_known_4) begin
        a_copy_data : assert (u_rmw.copy_data_4 == expect_copy_data_4);
        a_copy_index : assert (u_rmw.copy_index_4 == expect_index_4);
      end
      if ((TAGS > 1) && u_rmw.valid_3 && expect_known_3) begin
        a_group_copy : assert (group_copy == expect_group_copy_3);
      end
      if (expect_fetch_3 && expect_fetch_known_3) begin
        a_fetch : assert (fetch_data == expect_fetch_data_3);
      end
    end
  end

endmodule
