// Stream table checker

module ets_stream_table_sva
  import ets_pkg::*;
  import ets_stream_pkg::*;
#(
    parameter int unsigned LATENCY = 5,
    parameter int unsigned TAG_W   = 8,
    parameter int unsigned INDEX_W = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          lookup_valid,
    input logic            [  TAG_W-1:0] lookup_tag,
    input logic                          result_valid,
    input logic            [  TAG_W-1:0] result_tag,
    input logic                          cmd_valid,
    input ets_stream_op_e                cmd_op,
    input logic                          busy,
    input logic                          done,
    input ets_status_e                   done_status,
    input logic                          read_valid,
    input logic            [  SLOTS-1:0] slot_writes,
    input logic                          sweep_active,
    input logic                          sweep_write,
    input logic            [INDEX_W-1:0] sweep_index,
    input logic                          write_grant,
    input logic            [ SLOT_W-1:0] write_slot,
    input logic            [INDEX_W-1:0] write_index,
    input logic                          write_valid,
    input ets_stream_key_t               write_key
);

  // Free cycles for commands
  // The table runs command reads and writes only in cycles without a
  // lookup, so the checker must leave one in every 33 cycles.
  localparam int unsigned MAX_LOOKUP_RUN = 32;

  logic [5:0] lookup_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_run_q <= '0;
    end else if (!lookup_valid) begin
      lookup_run_q <= '0;
    end else if (lookup_run_q != '1) begin
      lookup_run_q <= lookup_run_q + 1'b1;
    end
  end

  a_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> 32'(lookup_run_q) < MAX_LOOKUP_RUN);

  // Lookup latency and tag
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##LATENCY (result_valid && result_tag == $past(
      lookup_tag, LATENCY
  )));

  a_result_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(
      lookup_valid, LATENCY
  ));

  // A command write is one entry, in a cycle with no table read
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_write |-> $onehot0(slot_writes));

  a_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|slot_writes && !sweep_write) |-> !read_valid);

  a_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ((|slot_writes && !sweep_write) == $past(
      write_grant
  )));

  // The write data holds for the cycle of the write
  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_grant |=> $stable(
      write_valid
  ) && $stable(
      write_key
  ));

  // Busy from a command's start until its end
  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !busy ##1 busy);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  // Writes of each command: none for a read or a failure, one for a delete,
  // one for an insert, or two when it moved a stream
  int unsigned    writes;
  ets_stream_op_e op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes <= 0;
      op     <= OP_NONE;
    end else begin
      if (cmd_valid) begin
        writes <= 0;
        op     <= cmd_op;
      end else if (write_grant) begin
        writes <= writes + 1;
      end
    end
  end

  a_command_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> ((done_status != ST_OK || op == OP_READ_KEY || op == OP_READ_ID) ? writes == 0
               : (op == OP_DELETE ? writes == 1 : (writes == 1 || writes == 2))));

  // No two valid entries share a key, but for a moved stream between its copy
  // and the reuse of its old slot. The shadow keeps the key of every slot.
  // verilator lint_off BLKSEQ
  string place_key  [int];
  int    key_count  [string];
  int    duplicates;
  int    place;
  string text;

  always @(posedge clk) begin
    if (!rst_n) begin
      place_key.delete();
      key_count.delete();
      duplicates = 0;
    end else if (sweep_active) begin
      for (int s = 0; s < SLOTS; s++) begin
        place = s * (1 << INDEX_W) + int'(sweep_index);
        if (place_key.exists(place)) begin
          text = place_key[place];
          key_count[text] = key_count[text] - 1;
          if (key_count[text] == 1) duplicates = duplicates - 1;
          place_key.delete(place);
        end
      end
    end else if (write_grant) begin
      place = int'(write_slot) * (1 << INDEX_W) + int'(write_index);
      if (place_key.exists(place)) begin
        text = place_key[place];
        key_count[text] = key_count[text] - 1;
        if (key_count[text] == 1) duplicates = duplicates - 1;
        place_key.delete(place);
      end
      if (write_valid) begin
        text = $sformatf("%h", write_key);
        place_key[place] = text;
        if (!key_count.exists(text)) key_count[text] = 0;
        key_count[text] = key_count[text] + 1;
        if (key_count[text] == 2) duplicates = duplicates + 1;
      end
    end
  end
  // verilator lint_on BLKSEQ

  a_no_duplicate_key :
  assert property (@(posedge clk) disable iff (!rst_n) duplicates <= (busy ? 1 : 0));

endmodule
