// Stream table commands

module ets_stream_command
  import ets_pkg::*;
  import ets_stream_pkg::*;
#(
    parameter  int unsigned STREAMS = NUM_STREAMS,
    localparam int unsigned BUCKETS = STREAMS / BUCKET_ENTRIES,
    localparam int unsigned INDEX_W = $clog2(BUCKETS)
) (
    input logic clk,
    input logic rst_n,

    // Commands from the register window
    input  logic                            cmd_valid,
    input  ets_stream_op_e                  cmd_op,
    input  ets_stream_entry_t               cmd_entry,
    output logic                            busy,
    output logic                            done,
    output ets_status_e                     done_status,
    output ets_stream_entry_t               read_back,
    output logic              [COUNT_W-1:0] count,

    // Table reads through the lookup pipeline
    output logic                             read_request,
    output logic               [INDEX_W-1:0] read_index  [WAYS],
    output ets_stream_key_t                  read_key,
    output logic               [ SLOT_W-1:0] read_select,
    input  logic                             read_accept,
    input  logic                             read_done,
    input  logic                             read_hit,
    input  logic               [ SLOT_W-1:0] read_slot,
    input  logic               [  SLOTS-1:0] read_valids,
    input  ets_stream_entry_t                read_entry,
    input  ets_stream_window_t               read_window,

    // Table writes, one entry each
    output logic                            write_request,
    output logic              [ SLOT_W-1:0] write_slot,
    output logic              [INDEX_W-1:0] write_index,
    output ets_stream_entry_t               write_entry,
    input  logic                            write_grant,

    // Clearing after reset
    output logic               sweep_active,
    output logic [INDEX_W-1:0] sweep_index
);

  // Place of each stream id, four ids to a word. The id RAM covers every
  // id of STREAM_ID_W bits, also where the table holds fewer streams, so
  // two entries never share an id place.
  localparam int unsigned ID_LANES = 4;
  localparam int unsigned ID_WORDS = (1 << STREAM_ID_W) / ID_LANES;
  localparam int unsigned ID_ADDR_W = $clog2(ID_WORDS);
  localparam int unsigned PLACE_W = 1 + SLOT_W + INDEX_W;
  localparam int unsigned ID_WORD_W = ID_LANES * PLACE_W;

  // The clear after reset passes every bucket and every id word
  localparam int unsigned CLEAR_WORDS = (ID_WORDS > BUCKETS) ? ID_WORDS : BUCKETS;
  localparam int unsigned CLEAR_W = $clog2(CLEAR_WORDS);

  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic [INDEX_W-1:0] bucket;
  } ets_stream_place_t;

  typedef enum logic [3:0] {
    ST_SWEEP,
    ST_IDLE,
    ST_ID_CHECK,
    ST_HASH,
    ST_READ,
    ST_HASH_OCCUPANT,
    ST_WRITE,
    ST_ID_READ,
    ST_ID_WRITE
  } ets_stream_state_e;

  typedef enum logic [1:0] {
    READ_CANDIDATES,
    READ_OCCUPANT,
    READ_ALTERNATE,
    READ_ENTRY
  } ets_stream_read_e;

  typedef enum logic [1:0] {
    WRITE_NEW,
    WRITE_COPY,
    WRITE_CLEAR
  } ets_stream_write_e;

  ets_stream_state_e                   state;
  logic              [    CLEAR_W-1:0] clear_index;
  ets_stream_read_e                    read_purpose;
  ets_stream_write_e                   write_purpose;
  ets_stream_op_e                      op;
  ets_stream_entry_t                   entry;
  ets_stream_entry_t                   occupant;
  logic              [     SLOT_W-1:0] mover;
  logic              [    INDEX_W-1:0] candidate     [WAYS];
  logic              [    INDEX_W-1:0] alternate;
  ets_stream_place_t                   new_place;
  logic              [STREAM_ID_W-1:0] update_id;
  ets_stream_place_t                   update_place;

  // Id RAM, private to the commands
  logic                                id_en;
  logic                                id_we;
  logic              [  ID_ADDR_W-1:0] id_addr;
  logic              [  ID_WORD_W-1:0] id_wdata;
  logic              [  ID_WORD_W-1:0] id_rdata;
  logic              [STREAM_ID_W-1:0] id_of;
  ets_stream_place_t                   id_lane;

  function automatic logic [ID_ADDR_W-1:0] id_word(input logic [STREAM_ID_W-1:0] id);
    return ID_ADDR_W'(id >> 2);
  endfunction

  function automatic logic [1:0] id_lane_of(input logic [1:0] id_low);
    return id_low;
  endfunction

  ets_ram_sp #(
      .WIDTH(ID_WORD_W),
      .DEPTH(ID_WORDS)
  ) u_id_ram (
      .clk  (clk),
      .en   (id_en),
      .we   (id_we),
      .addr (id_addr),
      .wdata(id_wdata),
      .rdata(id_rdata)
  );

  // Choose the id a state works on
  assign id_of = (state == ST_IDLE) ? cmd_entry.window.id
      : ((state == ST_ID_CHECK) ? entry.window.id : update_id);
  assign id_lane = id_rdata[id_lane_of(id_of[1:0])*PLACE_W+:PLACE_W];

  always_comb begin
    id_en    = 1'b0;
    id_we    = 1'b0;
    id_addr  = id_word(id_of);
    id_wdata = id_rdata;
    id_wdata[id_lane_of(id_of[1:0])*PLACE_W+:PLACE_W] = update_place;
    case (state)
      ST_SWEEP: begin
        id_en    = 1'b1;
        id_we    = 1'b1;
        id_addr  = ID_ADDR_W'(clear_index);
        id_wdata = '0;
      end
      ST_IDLE: id_en = cmd_valid && (cmd_op == OP_INSERT || cmd_op == OP_READ_ID);
      ST_ID_READ: id_en = 1'b1;
      ST_ID_WRITE: begin
        id_en = 1'b1;
        id_we = 1'b1;
      end
      default: ;
    endcase
  end

  // Hash the new key, or the occupant that may move, from a flop of its own
  logic            [INDEX_W-1:0] hash_index[WAYS];
  ets_stream_key_t               hash_key;

  ets_stream_hash #(
      .INDEX_W(INDEX_W)
  ) u_hash (
      .key  (hash_key),
      .index(hash_index)
  );

  function automatic logic way_of(input logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1];
  endfunction

  // Lowest free slot of a set
  function automatic logic [SLOT_W-1:0] lowest_free(input logic [SLOTS-1:0] valids);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!valids[s]) slot = SLOT_W'(s);
    end
    return slot;
  endfunction

  logic                      other_way;
  logic [BUCKET_ENTRIES-1:0] other_valids;
  logic [       ENTRY_W-1:0] other_free;

  assign other_way    = !mover[SLOT_W-1];
  assign other_valids = read_valids[other_way*BUCKET_ENTRIES+:BUCKET_ENTRIES];

  always_comb begin
    other_free = '0;
    for (int e = BUCKET_ENTRIES - 1; e >= 0; e--) begin
      if (!other_valids[e]) other_free = ENTRY_W'(e);
    end
  end

  assign busy         = (state != ST_IDLE);
  assign sweep_active = (state == ST_SWEEP);
  assign sweep_index  = INDEX_W'(clear_index);

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_SWEEP;
      clear_index   <= '0;
      read_request  <= 1'b0;
      write_request <= 1'b0;
      done          <= 1'b0;
      done_status   <= ST_OK;
      count         <= '0;
      read_back     <= '0;
      write_entry   <= '0;
      read_purpose  <= READ_CANDIDATES;
      write_purpose <= WRITE_NEW;
      mover         <= '0;
      op            <= OP_NONE;
    end else begin
      done <= 1'b0;
      if (read_accept) read_request <= 1'b0;
      if (write_grant) write_request <= 1'b0;

      case (state)
        ST_SWEEP: begin
          clear_index <= clear_index + 1'b1;
          if (clear_index == CLEAR_W'(CLEAR_WORDS - 1)) state <= ST_IDLE;
        end

        ST_IDLE: begin
          if (cmd_valid) begin
            op <= cmd_op;
            if (cmd_op == OP_INSERT || cmd_op == OP_READ_ID) state <= ST_ID_CHECK;
            else state <= ST_HASH;
          end
        end

        // The id's place is in id_rdata
        ST_ID_CHECK: begin
          if (op == OP_INSERT) begin
            if (id_lane.valid) begin
              done        <= 1'b1;
              done_status <= ST_DUPLICATE;
              state       <= ST_IDLE;
            end else begin
              state <= ST_HASH;
            end
          end else if (!id_lane.valid) begin
            done        <= 1'b1;
            done_status <= ST_NOT_FOUND;
            state       <= ST_IDLE;
          end else begin
            for (int w = 0; w < WAYS; w++) read_index[w] <= id_lane.bucket;
            read_select  <= id_lane.slot;
            read_purpose <= READ_ENTRY;
            read_request <= 1'b1;
            state        <= ST_READ;
          end
        end

        ST_HASH: begin
          candidate    <= hash_index;
          read_index   <= hash_index;
          read_key     <= entry.key;
          read_purpose <= READ_CANDIDATES;
          read_request <= 1'b1;
          state        <= ST_READ;
        end

        ST_READ: begin
          if (read_done) begin
            case (read_purpose)
              READ_CANDIDATES: begin
                if (op == OP_INSERT && read_hit) begin
                  done        <= 1'b1;
                  done_status <= ST_DUPLICATE;
                  state       <= ST_IDLE;
                end else if (op == OP_INSERT && !(&read_valids)) begin
                  write_slot <= lowest_free(read_valids);
                  write_index <= candidate[way_of(lowest_free(read_valids))];
                  write_entry <= entry;
                  write_purpose <= WRITE_NEW;
                  write_request <= 1'b1;
                  new_place <= '{
                      valid: 1'b1,
                      slot: lowest_free(read_valids),
                      bucket: candidate[way_of(lowest_free(read_valids))]
                  };
                  state <= ST_WRITE;
                end else if (op == OP_INSERT) begin
                  mover        <= '0;
                  read_select  <= '0;
                  read_index   <= candidate;
                  read_purpose <= READ_OCCUPANT;
                  read_request <= 1'b1;
                end else if (!read_hit) begin
                  done        <= 1'b1;
                  done_status <= ST_NOT_FOUND;
                  state       <= ST_IDLE;
                end else if (op == OP_DELETE) begin
                  write_slot    <= read_slot;
                  write_index   <= candidate[way_of(read_slot)];
                  write_entry   <= '0;
                  write_purpose <= WRITE_CLEAR;
                  write_request <= 1'b1;
                  update_id     <= read_window.id;
                  state         <= ST_WRITE;
                end else begin
                  read_back   <= '{valid: 1'b1, key: entry.key, window: read_window};
                  done        <= 1'b1;
                  done_status <= ST_OK;
                  state       <= ST_IDLE;
                end
              end

              READ_OCCUPANT: begin
                occupant <= read_entry;
                state    <= ST_HASH_OCCUPANT;
              end

              // A free entry in the occupant's other bucket takes its copy
              READ_ALTERNATE: begin
                if (!(&other_valids)) begin
                  write_slot    <= {other_way, other_free};
                  write_index   <= alternate;
                  write_entry   <= occupant;
                  write_purpose <= WRITE_COPY;
                  write_request <= 1'b1;
                  state         <= ST_WRITE;
                end else if (mover == SLOT_W'(SLOTS - 1)) begin
                  done        <= 1'b1;
                  done_status <= ST_TABLE_FULL;
                  state       <= ST_IDLE;
                end else begin
                  mover        <= mover + 1'b1;
                  read_select  <= mover + 1'b1;
                  read_index   <= candidate;
                  read_purpose <= READ_OCCUPANT;
                  read_request <= 1'b1;
                end
              end

              default: begin
                read_back   <= read_entry;
                done        <= 1'b1;
                done_status <= ST_OK;
                state       <= ST_IDLE;
              end
            endcase
          end
        end

        ST_HASH_OCCUPANT: begin
          alternate <= hash_index[other_way];
          for (int w = 0; w < WAYS; w++) read_index[w] <= hash_index[other_way];
          read_purpose <= READ_ALTERNATE;
          read_request <= 1'b1;
          state        <= ST_READ;
        end

        // Record the new place of the id written
        ST_WRITE: begin
          if (write_grant) begin
            case (write_purpose)
              WRITE_NEW: begin
                update_id    <= entry.window.id;
                update_place <= new_place;
              end
              WRITE_COPY: begin
                update_id    <= occupant.window.id;
                update_place <= '{valid: 1'b1, slot: write_slot, bucket: write_index};
              end
              default: update_place <= '0;
            endcase
            state <= ST_ID_READ;
          end
        end

        ST_ID_READ: state <= ST_ID_WRITE;

        // The moved stream's old slot now takes the new one
        ST_ID_WRITE: begin
          case (write_purpose)
            WRITE_COPY: begin
              write_slot    <= mover;
              write_index   <= candidate[way_of(mover)];
              write_entry   <= entry;
              write_purpose <= WRITE_NEW;
              write_request <= 1'b1;
              new_place     <= '{valid: 1'b1, slot: mover, bucket: candidate[way_of(mover)]};
              state         <= ST_WRITE;
            end
            WRITE_NEW: begin
              count       <= count + 1'b1;
              done        <= 1'b1;
              done_status <= ST_OK;
              state       <= ST_IDLE;
            end
            default: begin
              count       <= count - 1'b1;
              done        <= 1'b1;
              done_status <= ST_OK;
              state       <= ST_IDLE;
            end
          endcase
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Command operands
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && cmd_valid) begin
      entry <= cmd_entry;
    end
    if (state == ST_IDLE && cmd_valid) begin
      hash_key <= cmd_entry.key;
    end else if (state == ST_READ && read_done && read_purpose == READ_OCCUPANT) begin
      hash_key <= read_entry.key;
    end
  end

endmodule
