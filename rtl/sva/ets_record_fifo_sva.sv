// Record FIFO checker

module ets_record_fifo_sva
  import ets_pkg::*;
#(
    parameter int unsigned DEPTH_UNITS = 1024
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] space,
    input logic        taken,
    input logic        discarded,
    input logic        out_valid,
    input logic        out_ready,
    input logic        out_first,
    input logic [63:0] out_word0,
    input logic        spare_valid
);

  // Only the type and sequence fields are checked
  // verilator lint_off UNUSEDSIGNAL
  ets_rec_word0_t             word0;
  // verilator lint_on UNUSEDSIGNAL
  logic                       have_seq;
  logic           [SEQ_W-1:0] last_seq;
  logic           [SEQ_W-1:0] seq_step;
  logic                       capture_first;

  assign word0 = ets_rec_word0_t'(out_word0);
  assign capture_first = out_valid && out_first && (word0.rec_type == REC_CAPTURE);
  assign seq_step = word0.seq - last_seq;

  // Remember the sequence number of the last capture record sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_seq <= 1'b0;
      last_seq <= '0;
    end else if (capture_first && out_ready) begin
      have_seq <= 1'b1;
      last_seq <= word0.seq;
    end
  end

  // Room never above the depth
  a_space_bound :
  assert property (@(posedge clk) disable iff (!rst_n) space <= 16'(DEPTH_UNITS));

  // A discard is one of the decisions on the head record
  a_discard_taken :
  assert property (@(posedge clk) disable iff (!rst_n) discarded |-> taken);

  // Output beat held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_word0
  ));

  // The spare fills only behind a stalled output beat
  a_spare_behind :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);

  a_spare_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !spare_valid ##1 spare_valid |-> $past(
      out_valid && !out_ready
  ));

  // Capture records leave in sequence order, none twice
  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_first && have_seq |-> seq_step != '0 && !seq_step[SEQ_W-1]);

endmodule
