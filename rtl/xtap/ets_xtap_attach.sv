// Cross-tap sequence numbers of ring entries

module ets_xtap_attach
  import ets_pkg::*;
  import ets_xtap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Ring ends
    input logic [RING_POS_W-1:0] head_pos,
    input logic [RING_POS_W-1:0] tail_pos,

    // Ordinal of each entry, written with the entry at the tail index
    input logic [RING_IDX_W-1:0] write_index,
    input logic                  insert,
    input logic [ ORDINAL_W-1:0] insert_ordinal,

    // Capture records of the source port as the merge emits them
    input logic                 emit_valid,
    input logic [ORDINAL_W-1:0] emit_ordinal,
    input logic [    SEQ_W-1:0] emit_seq,

    // Sequence number of the head entry
    output logic             head_seq_valid,
    output logic [SEQ_W-1:0] head_seq,

    // Bound assertions
    output logic                  emit_overflow,
    output logic                  emit_skipped,
    output logic [RING_POS_W-1:0] attach_pos
);

  localparam int unsigned EMIT_DEPTH = 4;
  localparam int unsigned EMIT_PTR_W = 3;

  typedef struct packed {
    logic [ORDINAL_W-1:0] ordinal;
    logic [SEQ_W-1:0]     seq;
  } ets_emit_t;

  // Emissions wait in a small FIFO
  ets_emit_t                  emit_fifo  [EMIT_DEPTH];
  logic      [EMIT_PTR_W-1:0] emit_write;
  logic      [EMIT_PTR_W-1:0] emit_read;
  logic                       emit_pop;
  logic                       emit_ready;
  ets_emit_t                  emit_front;

  assign emit_ready    = emit_write != emit_read;
  assign emit_front    = emit_fifo[emit_read[EMIT_PTR_W-2:0]];
  assign emit_overflow = emit_valid && (emit_write - emit_read == EMIT_PTR_W'(EMIT_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emit_write <= '0;
      emit_read  <= '0;
    end else begin
      if (emit_valid && !emit_overflow) emit_write <= emit_write + 1'b1;
      if (emit_pop) emit_read <= emit_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid)
      emit_fifo[emit_write[EMIT_PTR_W-2:0]] <= '{ordinal: emit_ordinal, seq: emit_seq};
  end

  // Ordinals and sequence numbers by ring index
  logic                 ordinal_read;
  logic [ORDINAL_W-1:0] ordinal_data;
  logic                 seq_write;
  logic                 seq_read;
  logic [    SEQ_W-1:0] seq_data;

  ets_ram_1r1w #(
      .WIDTH(ORDINAL_W),
      .DEPTH(RING_DEPTH)
  ) u_ordinals (
      .clk    (clk),
      .wr_en  (insert),
      .wr_addr(write_index),
      .wr_data(insert_ordinal),
      .rd_en  (ordinal_read),
      .rd_addr(attach_pos[RING_IDX_W-1:0]),
      .rd_data(ordinal_data)
  );

  ets_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(RING_DEPTH)
  ) u_seqs (
      .clk    (clk),
      .wr_en  (seq_write),
      .wr_addr(attach_pos[RING_IDX_W-1:0]),
      .wr_data(emit_front.seq),
      .rd_en  (seq_read),
      .rd_addr(head_pos[RING_IDX_W-1:0]),
      .rd_data(seq_data)
  );

  // Attach pointer: never behind the head, and the entry under it waits
  // for its ordinal to be read
  logic        [RING_POS_W-1:0] behind;
  logic                         attach_behind;
  logic                         attach_empty;
  logic                         ordinal_pending;
  logic                         ordinal_ready;
  logic                         advance;
  logic signed [ ORDINAL_W-1:0] ordinal_diff;

  assign behind        = head_pos - attach_pos;
  assign attach_behind = (behind != '0) && (behind < RING_POS_W'(RING_DEPTH));
  assign attach_empty  = attach_pos == tail_pos;
  assign ordinal_ready = ordinal_pending && !attach_behind;
  assign ordinal_read  = !attach_behind && !attach_empty && !ordinal_pending && !advance;
  assign ordinal_diff  = $signed(emit_front.ordinal - ordinal_data);

  always_comb begin
    emit_pop     = 1'b0;
    seq_write    = 1'b0;
    advance      = 1'b0;
    emit_skipped = 1'b0;
    if (emit_ready && !attach_behind) begin
      if (attach_empty) begin
        emit_pop = 1'b1;
      end else if (ordinal_ready) begin
        if (ordinal_diff == 0) begin
          emit_pop  = 1'b1;
          seq_write = 1'b1;
          advance   = 1'b1;
        end else if (ordinal_diff < 0) begin
          emit_pop = 1'b1;
        end else begin
          advance      = 1'b1;
          emit_skipped = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attach_pos      <= '0;
      ordinal_pending <= 1'b0;
    end else if (flush) begin
      attach_pos      <= tail_pos;
      ordinal_pending <= 1'b0;
    end else if (attach_behind) begin
      attach_pos      <= head_pos;
      ordinal_pending <= 1'b0;
    end else if (advance) begin
      attach_pos      <= attach_pos + 1'b1;
      ordinal_pending <= 1'b0;
    end else if (ordinal_read) begin
      ordinal_pending <= 1'b1;
    end
  end

  // Head sequence number, read once the head is attached
  logic [RING_POS_W-1:0] attached;
  logic                  head_attached;
  logic [RING_POS_W-1:0] seq_pos;
  logic                  seq_pending;

  assign attached      = attach_pos - head_pos;
  assign head_attached = !attach_behind && (attached != '0);
  assign seq_read      = head_attached && !head_seq_valid && !seq_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (seq_pos != head_pos)) begin
      head_seq_valid <= 1'b0;
      seq_pending    <= 1'b0;
    end else if (seq_pending) begin
      head_seq_valid <= 1'b1;
      seq_pending    <= 1'b0;
    end else if (seq_read) begin
      seq_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_pos <= '0;
    end else begin
      seq_pos <= head_pos;
    end
    if (seq_pending) head_seq <= seq_data;
  end

endmodule
