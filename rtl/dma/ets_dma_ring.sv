// Ring writer: burst assembly and ring pointers

module ets_dma_ring
  import ets_pkg::*;
#(
    parameter int unsigned FLUSH_FLOOR = 64,
    parameter int unsigned FLUSH_FLOOR_LOADED = 256
) (
    input logic clk,
    input logic rst_n,

    // Host settings
    input  ets_ring_cfg_t    cfg,
    input  logic             restart,
    output ets_ring_status_t status,
    output logic             event_pulse,
    output logic             error_pulse,

    // Records from the FIFO
    ets_record_if.sink rec,

    // Burst ready for the address channel
    output logic                  burst_valid,
    input  logic                  burst_take,
    output logic [AXI_ADDR_W-1:0] burst_addr,
    output logic [           4:0] burst_beats,
    output logic                  burst_buf,
    output logic [           3:0] burst_first_beat,
    output logic [RING_PTR_W-1:0] burst_end,
    output logic                  burst_has_end,
    output logic                  burst_mask_first,
    output logic [    DROP_W-1:0] burst_lost      [NUM_PORTS],
    output logic [ NUM_PORTS-1:0] burst_disc,
    output logic [           7:0] burst_records,
    input  logic                  loaded,
    input  logic [           4:0] outstanding,

    // Data read by the write channel
    input  logic              w_rd_en,
    input  logic [       4:0] w_rd_addr,
    output logic [LINE_W-1:0] w_rd_data,
    input  logic              w_done,
    input  logic              w_done_buf,

    // Write response for this ring
    input logic                  b_valid,
    input logic [           1:0] b_resp,
    input logic [RING_PTR_W-1:0] b_end,
    input logic                  b_has_end,
    input logic [    DROP_W-1:0] b_lost   [NUM_PORTS],
    input logic [ NUM_PORTS-1:0] b_disc,
    input logic [           7:0] b_records
);

  localparam int unsigned UNIT_W = LINE_W / 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    BUF_FILL   = 2'd0,
    BUF_QUEUED = 2'd1,
    BUF_SEND   = 2'd2
  } buf_state_e;

  // Ring positions in bytes
  logic           [RING_PTR_W-1:0] mask;
  logic           [RING_PTR_W-1:0] size;
  logic           [RING_PTR_W-1:0] position;
  logic           [RING_PTR_W-1:0] head;
  logic           [RING_PTR_W-1:0] distance;
  logic           [RING_PTR_W-1:0] free_bytes;
  logic                            stopped;
  logic                            restart_pending;
  logic                            enabled_q;
  ets_status_e                     error_status;

  // Burst buffers
  buf_state_e                      buf_state       [        2];
  logic                            fill_buf;
  logic                            issue_buf;
  logic           [RING_PTR_W-1:0] buf_start       [        2];
  logic           [RING_PTR_W-1:0] buf_end         [        2];
  logic           [RING_PTR_W-1:0] buf_rec_end     [        2];
  logic                            buf_has_end     [        2];
  logic                            buf_mask_first  [        2];
  logic           [    DROP_W-1:0] buf_lost        [        2] [NUM_PORTS];
  logic           [ NUM_PORTS-1:0] buf_disc        [        2];
  logic           [           7:0] buf_records     [        2];
  logic                            buf_dirty;

  // Half beat waiting for its upper unit
  logic           [    UNIT_W-1:0] half_data;
  logic           [           3:0] slot;
  logic                            half;

  // Staging writes
  logic                            stage_we;
  logic           [           4:0] stage_addr;
  logic           [    LINE_W-1:0] stage_data;

  // Record in progress
  logic                            accept;
  logic                            other_free;
  logic                            running;
  // verilator lint_off UNUSEDSIGNAL
  ets_rec_word0_t                  pad;
  // verilator lint_on UNUSEDSIGNAL
  logic                            would_close;
  logic                            close;
  logic                            flush;
  logic                            flush_pad;
  logic           [          31:0] idle_count;
  logic           [          31:0] flush_limit;
  logic           [    DROP_W-1:0] rec_lost;
  logic                            rec_disc;
  logic           [    PORT_W-1:0] rec_port;
  logic                            rec_counted;
  logic                            drop_mode;

  // Losses carried into each port's next record
  logic           [    DROP_W-1:0] pending         [NUM_PORTS];
  logic           [ NUM_PORTS-1:0] pending_disc;
  logic           [    LINE_W-1:0] patched_data;
  logic                            patch;

  // Coalescing
  logic           [          15:0] commit_count;
  logic           [          31:0] commit_timer;

  assign size = RING_PTR_W'(1) << cfg.size_log2;
  assign mask = size - 1'b1;
  assign slot = position[9:6];
  assign half = position[5];

  //--------------------------------------------------------------------
  // Free space for the fit check at the FIFO read side. A record is
  // accepted only if its end, rounded up to a whole beat, stays below
  // the tail, so the idle pad never reaches unread data. A half beat
  // is counted as if its pad were already written, because the pad can
  // be added in the same cycle as the read side checks the next record.

  assign distance = (cfg.tail - position) & mask;
  always_ff @(posedge clk) begin
    // verilator lint_off UNUSEDSIGNAL
    logic [RING_PTR_W-1:0] room;
    // verilator lint_on UNUSEDSIGNAL
    logic [RING_PTR_W-1:0] room_beats;
    room = (distance == '0) ? size : distance;
    room_beats = {room[RING_PTR_W-1:6], 6'd0};
    if (!rst_n) begin
      free_bytes <= '0;
    end else if (half) begin
      free_bytes <= (room_beats >= RING_PTR_W'(64)) ? room_beats - RING_PTR_W'(64) : '0;
    end else begin
      free_bytes <= {room[RING_PTR_W-1:6] - (room[5] ? 26'd0 : 26'd1), 6'd0};
    end
  end

  assign rec.free_bytes = free_bytes;
  assign rec.stopped = stopped || !cfg.enable;

  //--------------------------------------------------------------------
  // Accept beats while the buffer being filled is free

  assign drop_mode = stopped || !cfg.enable;
  // A beat that closes the buffer waits until the other buffer is free,
  // because closing hands the bookkeeping over to it
  assign other_free = (buf_state[!fill_buf] == BUF_FILL);
  assign would_close = (slot == 4'hF) && (half || rec.units == UNITS_W'(2));
  assign rec.ready = running && (drop_mode
      || (buf_state[fill_buf] == BUF_FILL && !flush && (other_free || !would_close)));

  // Take no beat while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end
  assign accept = rec.valid && rec.ready;

  // Add this ring's own losses to the first beat of a port's record
  always_comb begin
    ets_capture_hdr_t header;
    header = ets_capture_hdr_t'(rec.data[UNIT_W-1:0]);
    patch = rec.first && (header.word0.rec_type == REC_CAPTURE
        || header.word0.rec_type == REC_VIOLATION);
    patched_data = rec.data;
    if (patch) begin
      header.drops = header.drops + pending[rec.port];
      header.word0.discontinuity = header.word0.discontinuity || pending_disc[rec.port];
      patched_data[UNIT_W-1:0] = header;
    end
  end

  // Pad record
  always_comb begin
    pad = '0;
    pad.rec_type = REC_PAD;
    pad.units = UNITS_W'(1);
  end

  // Place units at the ring position
  always_comb begin
    stage_we   = 1'b0;
    stage_addr = {fill_buf, slot};
    stage_data = '0;
    if (accept && !drop_mode) begin
      if (!half && rec.units == UNITS_W'(2)) begin
        stage_we   = 1'b1;
        stage_data = patched_data;
      end else if (half) begin
        stage_we   = 1'b1;
        stage_data = {patched_data[UNIT_W-1:0], half_data};
      end
    end else if (flush_pad) begin
      stage_we   = 1'b1;
      stage_data = {UNIT_W'(pad), half_data};
    end
  end

  // A beat written into the last slot of a 1 KB block closes the burst
  assign close = stage_we && (slot == 4'hF);

  // Flush a partial burst after the idle time, with a floor
  assign flush_limit = (32'(cfg.flush_timeout) > (loaded ? FLUSH_FLOOR_LOADED : FLUSH_FLOOR))
      ? 32'(cfg.flush_timeout) : (loaded ? FLUSH_FLOOR_LOADED : FLUSH_FLOOR);
  assign flush = !drop_mode && buf_dirty && !rec.valid && (idle_count >= flush_limit)
      && (buf_state[fill_buf] == BUF_FILL) && other_free;
  assign flush_pad = flush && half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (accept || flush || !buf_dirty) begin
      idle_count <= '0;
    end else begin
      idle_count <= idle_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !drop_mode) begin
      if (!half && rec.units == UNITS_W'(1)) begin
        half_data <= patched_data[UNIT_W-1:0];
      end else if (half && rec.units == UNITS_W'(2)) begin
        half_data <= patched_data[LINE_W-1:UNIT_W];
      end
    end
  end

  ets_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(32)
  ) u_stage (
      .clk    (clk),
      .wr_en  (stage_we),
      .wr_addr(stage_addr),
      .wr_data(stage_data),
      .rd_en  (w_rd_en),
      .rd_addr(w_rd_addr),
      .rd_data(w_rd_data)
  );

  //--------------------------------------------------------------------
  // Record bookkeeping: what each record would cost if its burst failed

  always_ff @(posedge clk) begin
    if (accept && rec.first) begin
      // verilator lint_off UNUSEDSIGNAL
      ets_capture_hdr_t header;
      // verilator lint_on UNUSEDSIGNAL
      // A record dropped while stopped leaves the pending count in place,
      // so it owes only its own drops
      header = ets_capture_hdr_t'(drop_mode ? rec.data[UNIT_W-1:0] : patched_data[UNIT_W-1:0]);
      rec_counted <= patch;
      rec_port <= rec.port;
      rec_lost <= header.drops + 1'b1;
      rec_disc <= header.word0.discontinuity;
    end
  end

  //--------------------------------------------------------------------
  // Ring position, buffers and response handling

  always_ff @(posedge clk) begin
    logic                              last_counted;
    logic             [    PORT_W-1:0] last_port;
    logic             [    DROP_W-1:0] last_lost;
    logic                              last_disc;
    logic             [RING_PTR_W-1:0] next_position;
    logic                              last_in_next;
    logic                              target_buf;
    logic             [RING_PTR_W-1:0] boundary;
    // verilator lint_off UNUSEDSIGNAL
    ets_capture_hdr_t                  first_header;
    // verilator lint_on UNUSEDSIGNAL

    if (!rst_n) begin
      position <= '0;
      head <= '0;
      stopped <= 1'b0;
      restart_pending <= 1'b0;
      error_status <= ST_OK;
      enabled_q <= 1'b0;
      fill_buf <= 1'b0;
      issue_buf <= 1'b0;
      buf_dirty <= 1'b0;
      error_pulse <= 1'b0;
      for (int unsigned b = 0; b < 2; b++) begin
        buf_state[b] <= BUF_FILL;
        buf_start[b] <= '0;
        buf_end[b] <= '0;
        buf_rec_end[b] <= '0;
        buf_has_end[b] <= 1'b0;
        buf_mask_first[b] <= 1'b0;
        buf_records[b] <= '0;
        buf_disc[b] <= '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          buf_lost[b][p] <= '0;
        end
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        pending[p] <= '0;
      end
      pending_disc <= '0;
    end else begin
      error_pulse <= 1'b0;
      enabled_q   <= cfg.enable;

      // Values of a record that ends with this beat
      last_counted = accept && rec.last && (rec.first ? patch : rec_counted);
      last_port = rec.first ? rec.port : rec_port;
      first_header = ets_capture_hdr_t'(drop_mode ? rec.data[UNIT_W-1:0]
          : patched_data[UNIT_W-1:0]);
      last_lost = rec.first ? first_header.drops + 1'b1 : rec_lost;
      last_disc = rec.first ? first_header.word0.discontinuity : rec_disc;


      // Advance the position
      next_position = position;
      if (accept && !drop_mode) begin
        next_position = (position + (RING_PTR_W'(rec.units) << 5)) & mask;
      end else if (flush_pad) begin
        next_position = (position + RING_PTR_W'(32)) & mask;
      end
      position <= next_position;
      boundary = close ? {next_position[RING_PTR_W-1:10], 10'd0} : next_position;

      // The last unit of a two-unit beat at a closing slot lands in the next burst
      last_in_next = close && half && accept && rec.units == UNITS_W'(2);
      target_buf = last_in_next ? !fill_buf : fill_buf;

      if (accept && !drop_mode) begin
        buf_dirty <= 1'b1;
      end

      // The head only ever moves to the end of a whole record
      if (accept && rec.last && !drop_mode) begin
        buf_rec_end[target_buf] <= next_position;
        buf_has_end[target_buf] <= 1'b1;
      end
      if (flush_pad) begin
        buf_rec_end[fill_buf] <= next_position;
        buf_has_end[fill_buf] <= 1'b1;
      end
      if (last_counted && !drop_mode) begin
        buf_records[target_buf] <= buf_records[target_buf] + 1'b1;
        buf_lost[target_buf][last_port] <= buf_lost[target_buf][last_port] + last_lost;
        if (last_disc) begin
          buf_disc[target_buf][last_port] <= 1'b1;
        end
      end


      // Close the buffer on a full block or a flush
      if ((close || flush) && !drop_mode) begin
        buf_state[fill_buf] <= BUF_QUEUED;
        buf_end[fill_buf] <= boundary;
        buf_start[!fill_buf] <= boundary;
        fill_buf <= !fill_buf;
        buf_dirty <= last_in_next;
        buf_has_end[!fill_buf] <= last_in_next && rec.last;
        buf_mask_first[!fill_buf] <= 1'b0;
        buf_rec_end[!fill_buf] <= next_position;
        if (!last_in_next) begin
          buf_records[!fill_buf] <= '0;
          buf_disc[!fill_buf] <= '0;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            buf_lost[!fill_buf][p] <= '0;
          end
        end else begin
          buf_records[!fill_buf] <= 8'(last_counted);
          buf_disc[!fill_buf] <= '0;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            buf_lost[!fill_buf][p] <= (last_counted && last_port == PORT_W'(p)) ? last_lost : '0;
          end
          if (last_counted && last_disc) begin
            buf_disc[!fill_buf][last_port] <= 1'b1;
          end
        end
      end

      // Address channel took a burst
      if (burst_take) begin
        buf_state[issue_buf] <= BUF_SEND;
        issue_buf <= !issue_buf;
      end

      // Write channel finished a burst
      if (w_done) begin
        buf_state[w_done_buf] <= BUF_FILL;
      end

      // Commit on OKAY in order; an error stops the ring
      if (b_valid) begin
        if (b_resp == RESP_OKAY && !stopped) begin
          if (b_has_end) begin
            head <= b_end;
          end
        end else begin
          if (!stopped) begin
            stopped <= 1'b1;
            error_pulse <= 1'b1;
            error_status <= (b_resp == RESP_SLVERR) ? ST_SLVERR : ST_DECERR;
          end
        end
      end

      // Losses for each port's next record: bursts that failed or came
      // back after the stop, buffers a stopped ring gives up, and records
      // accepted while stopped. A first beat takes what was there.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        logic [DROP_W-1:0] added;
        logic              added_disc;
        added = '0;
        added_disc = 1'b0;
        if (b_valid && (b_resp != RESP_OKAY || stopped)) begin
          added = added + b_lost[p];
          added_disc = added_disc || b_disc[p];
        end
        if (stopped) begin
          for (int unsigned b = 0; b < 2; b++) begin
            if (buf_state[b] == BUF_QUEUED || (buf_state[b] == BUF_FILL && 1'(b) == fill_buf)) begin
              added = added + buf_lost[b][p];
              added_disc = added_disc || buf_disc[b][p];
            end
          end
        end
        if (last_counted && drop_mode && last_port == PORT_W'(p)) begin
          added = added + last_lost;
          added_disc = added_disc || last_disc;
        end
        if (accept && patch && !drop_mode && rec.port == PORT_W'(p)) begin
          pending[p] <= added;
          pending_disc[p] <= added_disc;
        end else begin
          pending[p] <= pending[p] + added;
          pending_disc[p] <= pending_disc[p] || added_disc;
        end
      end

      // A stopped ring gives up its unissued buffers
      if (stopped) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (buf_state[b] != BUF_SEND) begin
            buf_state[b] <= BUF_FILL;
            buf_records[b] <= '0;
            buf_disc[b] <= '0;
            for (int unsigned p = 0; p < NUM_PORTS; p++) begin
              buf_lost[b][p] <= '0;
            end
          end
        end
        buf_dirty <= 1'b0;
      end

      // Restart once nothing is outstanding, from the committed head
      if (restart) begin
        restart_pending <= 1'b1;
      end
      if ((restart || restart_pending) && stopped && outstanding == '0 && !b_valid) begin
        stopped <= 1'b0;
        restart_pending <= 1'b0;
        error_status <= ST_OK;
        // A head inside a beat resumes with the committed lower half
        // masked, because that unit is no longer held here
        position <= head;
        buf_start[0] <= {head[RING_PTR_W-1:6], 6'd0};
        buf_mask_first[0] <= head[5];
        buf_dirty <= 1'b0;
        for (int unsigned b = 0; b < 2; b++) begin
          buf_records[b] <= '0;
          buf_disc[b] <= '0;
          buf_has_end[b] <= 1'b0;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            buf_lost[b][p] <= '0;
          end
        end
        fill_buf  <= 1'b0;
        issue_buf <= 1'b0;
      end

      // A newly enabled ring starts at offset zero
      if (cfg.enable && !enabled_q) begin
        position <= '0;
        head <= '0;
        buf_start[0] <= '0;
        buf_mask_first[0] <= 1'b0;
        fill_buf <= 1'b0;
        issue_buf <= 1'b0;
        stopped <= 1'b0;
        error_status <= ST_OK;
      end
    end
  end

  //--------------------------------------------------------------------
  // Offer the oldest closed buffer. The base is aligned to the ring size,
  // so the address needs no adder.

  assign burst_valid = (buf_state[issue_buf] == BUF_QUEUED) && !stopped;
  assign burst_buf = issue_buf;
  assign burst_first_beat = buf_start[issue_buf][9:6];
  assign burst_addr = cfg.base | AXI_ADDR_W'(buf_start[issue_buf]);
  assign burst_end = buf_rec_end[issue_buf];
  assign burst_has_end = buf_has_end[issue_buf];
  assign burst_mask_first = buf_mask_first[issue_buf];
  assign burst_beats = 5'(((buf_end[issue_buf] - buf_start[issue_buf]) & mask) >> 6);
  assign burst_lost = buf_lost[issue_buf];
  assign burst_disc = buf_disc[issue_buf];
  assign burst_records = buf_records[issue_buf];

  //--------------------------------------------------------------------
  // Coalesce commit events by count and by timer

  always_ff @(posedge clk) begin
    logic [15:0] count_next;
    if (!rst_n) begin
      commit_count <= '0;
      commit_timer <= '0;
      event_pulse  <= 1'b0;
    end else begin
      count_next = commit_count;
      if (b_valid && b_resp == RESP_OKAY && !stopped) begin
        count_next = commit_count + 16'(b_records);
      end
      event_pulse <= 1'b0;
      if (count_next != '0 && ((cfg.coalesce_count != '0 && count_next >= cfg.coalesce_count)
          || (cfg.coalesce_timer != '0 && commit_timer >= cfg.coalesce_timer)
          || (cfg.coalesce_count == '0 && cfg.coalesce_timer == '0))) begin
        event_pulse  <= 1'b1;
        commit_count <= '0;
        commit_timer <= '0;
      end else begin
        commit_count <= count_next;
        commit_timer <= (count_next != '0) ? commit_timer + 1'b1 : '0;
      end
    end
  end

  assign status.stopped = stopped;
  assign status.status = error_status;
  assign status.head = head;

endmodule
