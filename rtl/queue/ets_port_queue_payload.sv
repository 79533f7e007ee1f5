// Port queue payload engine

module ets_port_queue_payload
  import ets_pkg::*;
#(
    parameter int unsigned RES_W = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Port state
    input  logic                          force_words,
    input  logic                          is_up,
    input  logic                          open_any,
    input  logic                          discard_mode,
    input  logic     [         RES_W-1:0] reserve,
    input  logic     [        DROP_W-1:0] pending_drops,
    input  logic     [REC_BUF_ADDR_W-1:0] end_line,
    // End descriptor and data FIFOs
    input  logic                          end_valid,
    input  ets_end_t                      end_desc,
    input  logic                          data_valid,
    input  logic     [       XGMII_W-1:0] data,
    output logic                          data_pop,
    // Descriptor in work
    output logic                          engine_busy,
    output logic                          engine_stalled,
    output logic                          engine_done,
    output logic                          finish_accept,
    output logic                          finish_discard,
    output ets_end_t                      desc,
    output logic     [        DROP_W-1:0] drops_sum,
    output logic     [        DROP_W-1:0] drops_plus,
    output logic     [         RES_W-1:0] end_lines,
    // Hand-over of the finished descriptor
    input  logic                          offer_full,
    input  logic                          start_taken,
    // Payload line write into the record buffer
    input  logic                          header_write,
    output logic                          payload_valid,
    output logic                          payload_valid_next,
    output logic                          payload_write,
    output logic     [REC_BUF_ADDR_W-1:0] payload_addr,
    output logic     [        LINE_W-1:0] payload_data,
    output logic                          record_copied
);

  localparam int unsigned WORDS_W = 7;
  localparam int unsigned CAPTURED_W = SNAP_W + 1;
  localparam int unsigned DROP_HALF_W = DROP_W / 2;
  localparam int unsigned WORDS_PER_LINE = LINE_W / XGMII_W;

  // End stage
  logic                          engine_busy_q;
  logic                          engine_load_q;
  logic                          engine_accept_q;
  ets_end_t                      desc_q;
  logic                          engine_carry_q;
  logic     [     DROP_HALF_W:0] drops_low_q;
  logic     [     DROP_HALF_W:0] drops_low_plus_q;
  logic     [          DROP_W:0] drops_sum_q;
  logic     [          DROP_W:0] drops_plus_q;
  logic     [         RES_W-1:0] end_lines_q;
  logic     [       WORDS_W-1:0] end_words_q;
  logic     [       WORDS_W-1:0] end_kept_q;
  logic     [REC_BUF_ADDR_W-1:0] end_first_line_q;

  // Copy stage
  logic                          copy_busy_q;
  logic                          copy_accept_q;
  logic     [       WORDS_W-1:0] words_left_q;
  logic     [       WORDS_W-1:0] words_kept_q;
  logic     [WORDS_PER_LINE-1:0] word_onehot_q;
  logic     [WORDS_PER_LINE-1:0] word_below_q;
  logic     [REC_BUF_ADDR_W-1:0] line_addr_q;
  logic     [REC_BUF_ADDR_W-1:0] line_addr_next_q;
  logic     [        LINE_W-1:0] line_q;
  logic                          payload_valid_q;
  logic     [REC_BUF_ADDR_W-1:0] payload_addr_q;
  logic     [        LINE_W-1:0] payload_data_q;
  logic                          record_copied_q;

  logic                          engine_begin;
  logic     [       WORDS_W-1:0] engine_words;
  logic     [       WORDS_W-1:0] engine_kept;
  logic     [       WORDS_W-1:0] reserved_words;
  logic     [    CAPTURED_W-1:0] captured_wide;
  logic                          copy_start;
  logic                          copy_end;
  logic                          word_take;
  logic                          word_pop;
  logic                          fetch_more;
  logic                          fetch_req;
  logic                          fetched;
  logic                          fetched_q;
  logic     [       WORDS_W-1:0] fetch_left_q;
  logic                          hold_valid_q;
  logic     [       XGMII_W-1:0] hold_data_q;
  logic                          word_last;
  logic                          line_full;
  logic     [     DROP_HALF_W:0] drops_low;
  logic     [     DROP_HALF_W:0] drops_low_plus;
  logic     [     DROP_HALF_W:0] drops_high;
  logic     [     DROP_HALF_W:0] drops_high_plus;
  logic     [          DROP_W:0] drops_sum_now;
  logic     [          DROP_W:0] drops_plus_now;
  logic     [         RES_W-1:0] end_lines_full;
  logic     [         RES_W-1:0] end_lines_kept;

  // Start the end stage on the descriptor at the head
  assign captured_wide = CAPTURED_W'(desc_q.captured);
  assign engine_words = WORDS_W'((captured_wide + CAPTURED_W'(WORDS_PER_LINE - 1)) >> 3);
  assign reserved_words = WORDS_W'(reserve - RES_W'(1)) << 3;
  assign engine_kept = (engine_words > reserved_words) ? reserved_words : engine_words;
  assign engine_begin = !engine_busy_q && end_valid &&
      ((is_up && open_any) || discard_mode || force_words);

  // Finish the descriptor ahead of its payload copy
  // The end offer goes to the classifier in the cycle that adds the high
  // half of the loss count, and the copy stage takes the frame's words
  // afterwards. The
  // record shows ready only once its payload and its header line are both
  // written, so the copy is off the alarm path. A descriptor waits for the
  // copy stage to empty, because the data FIFO carries no frame boundaries
  // and the words of one frame must all be taken before the next.
  // A finished record is also held until the classifier has taken its start
  // token, so an end descriptor never overtakes its own start.
  assign engine_done = engine_busy_q && !engine_load_q && !copy_busy_q &&
      (!engine_accept_q || !is_up || (!offer_full && start_taken));
  assign finish_accept = engine_done && engine_accept_q && is_up;
  assign finish_discard = engine_done && !finish_accept;
  assign copy_start = engine_done;

  assign end_lines_full = RES_W'(1) + RES_W'((captured_wide + CAPTURED_W'(LINE_BYTES - 1)) >> 6);

  assign end_lines_kept = (end_lines_full > reserve) ? reserve : end_lines_full;

  // Add the pending loss to the descriptor, saturating, over two cycles
  // The pending count changes only when a descriptor finishes, so it holds
  // while this one is loaded. The sum plus one is what a discarded record
  // leaves pending. The high halves go straight to the finish in their own
  // cycle, and are kept for a finish that waits.
  assign drops_low = (DROP_HALF_W + 1)'(desc_q.drops[DROP_HALF_W-1:0]) +
      (DROP_HALF_W + 1)'(pending_drops[DROP_HALF_W-1:0]);
  assign drops_low_plus = (DROP_HALF_W + 1)'(desc_q.drops[DROP_HALF_W-1:0]) +
      (DROP_HALF_W + 1)'(pending_drops[DROP_HALF_W-1:0]) + (DROP_HALF_W + 1)'(1);
  assign drops_high = (DROP_HALF_W + 1)'(desc_q.drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(pending_drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(drops_low_q[DROP_HALF_W]);
  assign drops_high_plus = (DROP_HALF_W + 1)'(desc_q.drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(pending_drops[DROP_W-1:DROP_HALF_W]) +
      (DROP_HALF_W + 1)'(drops_low_plus_q[DROP_HALF_W]);
  assign drops_sum_now = engine_carry_q ? {drops_high, drops_low_q[DROP_HALF_W-1:0]} : drops_sum_q;
  assign drops_plus_now = engine_carry_q ? {drops_high_plus, drops_low_plus_q[DROP_HALF_W-1:0]} :
      drops_plus_q;
  assign drops_sum = drops_sum_now[DROP_W] ? '1 : drops_sum_now[DROP_W-1:0];
  assign drops_plus = drops_plus_now[DROP_W] ? '1 : drops_plus_now[DROP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_busy_q    <= 1'b0;
      engine_load_q    <= 1'b0;
      engine_carry_q   <= 1'b0;
      engine_accept_q  <= 1'b0;
      drops_low_q      <= '0;
      drops_low_plus_q <= '0;
      drops_sum_q      <= '0;
      drops_plus_q     <= '0;
      end_lines_q      <= '0;
      end_words_q      <= '0;
      end_kept_q       <= '0;
      end_first_line_q <= '0;
    end else begin
      // Take a descriptor
      if (engine_begin) begin
        engine_busy_q   <= 1'b1;
        engine_load_q   <= 1'b1;
        engine_accept_q <= is_up;
      end

      // Size the record from the held descriptor, and add the low halves
      // of the loss count
      if (engine_load_q) begin
        engine_load_q    <= 1'b0;
        engine_carry_q   <= 1'b1;
        end_words_q      <= engine_words;
        end_kept_q       <= engine_kept;
        end_first_line_q <= end_line + REC_BUF_ADDR_W'(1);
        drops_low_q      <= drops_low;
        drops_low_plus_q <= drops_low_plus;
        end_lines_q      <= end_lines_kept;
      end

      // Add the high halves, keeping the carry out for the saturation
      if (engine_carry_q) begin
        engine_carry_q <= 1'b0;
        drops_sum_q    <= drops_sum_now;
        drops_plus_q   <= drops_plus_now;
      end

      // Release the descriptor to the copy stage
      if (engine_done) begin
        engine_busy_q <= 1'b0;
      end
    end
  end

  // Hold the descriptor at the FIFO head while the end stage is idle, so
  // the one it takes is held from then on
  always_ff @(posedge clk) begin
    if (!engine_busy_q) begin
      desc_q <= end_desc;
    end
  end

  // Copy the finished frame's words
  assign line_full = word_onehot_q[WORDS_PER_LINE-1];
  assign word_last = (words_left_q == WORDS_W'(1));
  assign word_take = copy_busy_q && words_left_q != '0 &&
      !(payload_valid_q && (line_full || word_last));
  assign word_pop = word_take && hold_valid_q;
  assign copy_end = copy_busy_q && words_left_q == '0 && (!payload_valid_q || payload_write);

  // Fetch words into a holding register ahead of the packing
  // The FIFO's valid then reaches only the holding register and one flag.
  // A fetch is counted a cycle late, and the request allows for it.
  assign fetch_more = (fetch_left_q != '0) && !(fetch_left_q == WORDS_W'(1) && fetched_q);
  assign fetch_req = copy_busy_q && fetch_more && (!hold_valid_q || word_pop);
  // A forced flush runs descriptors short of data words to their end, with
  // whatever the FIFO still holds, so each is counted like a discard
  assign fetched = fetch_req && (data_valid || force_words);
  assign data_pop = fetch_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      fetched_q    <= 1'b0;
      fetch_left_q <= '0;
    end else begin
      hold_valid_q <= fetched || (hold_valid_q && !word_pop);
      fetched_q    <= fetched;
      if (copy_start) begin
        fetch_left_q <= end_words_q;
      end else if (fetched_q) begin
        fetch_left_q <= fetch_left_q - WORDS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_req) begin
      hold_data_q <= data;
    end
  end

  // A record finished while the port was up keeps its copy when the port
  // goes down, because it drains to the merge
  assign payload_write = payload_valid_q && !header_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_busy_q      <= 1'b0;
      copy_accept_q    <= 1'b0;
      record_copied_q  <= 1'b0;
      words_left_q     <= '0;
      words_kept_q     <= '0;
      word_onehot_q    <= WORDS_PER_LINE'(1);
      word_below_q     <= '0;
      line_addr_q      <= '0;
      line_addr_next_q <= '0;
      payload_valid_q  <= 1'b0;
    end else begin
      record_copied_q <= copy_end && copy_accept_q;

      // Load the copy from the finished descriptor
      if (copy_start) begin
        copy_busy_q      <= 1'b1;
        copy_accept_q    <= finish_accept;
        words_left_q     <= end_words_q;
        words_kept_q     <= finish_accept ? end_kept_q : '0;
        word_onehot_q    <= WORDS_PER_LINE'(1);
        word_below_q     <= '0;
        line_addr_q      <= end_first_line_q;
        line_addr_next_q <= end_first_line_q + REC_BUF_ADDR_W'(1);
      end

      // Count a popped word
      if (word_pop) begin
        words_left_q <= words_left_q - WORDS_W'(1);
        if (words_kept_q != '0) begin
          words_kept_q <= words_kept_q - WORDS_W'(1);
        end
        if (line_full || word_last) begin
          payload_valid_q <= copy_accept_q && words_kept_q != '0;
          line_addr_q <= line_addr_next_q;
          line_addr_next_q <= line_addr_next_q + REC_BUF_ADDR_W'(1);
          word_onehot_q <= WORDS_PER_LINE'(1);
          word_below_q <= '0;
        end else begin
          word_onehot_q <= word_onehot_q << 1;
          word_below_q  <= {word_below_q[WORDS_PER_LINE-2:0], 1'b1};
        end
      end

      // Retire the line write
      if (payload_write) begin
        payload_valid_q <= 1'b0;
      end

      // Release the copy stage
      if (copy_end) begin
        copy_busy_q <= 1'b0;
      end
    end
  end

  // Pack the held word into the line without waiting for its valid
  // The index moves only on a pop, so a word written while the holding
  // register is empty is written over by the real one. Lanes past a
  // frame's last word are cleared in its last line.
  always_ff @(posedge clk) begin
    if (word_take) begin
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        if (word_onehot_q[word]) begin
          line_q[word*XGMII_W+:XGMII_W] <= hold_data_q;
        end
      end
      if (line_full || word_last) begin
        payload_addr_q <= line_addr_q;
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          if (word_below_q[word]) begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= line_q[word*XGMII_W+:XGMII_W];
          end else if (word_onehot_q[word]) begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= hold_data_q;
          end else begin
            payload_data_q[word*XGMII_W+:XGMII_W] <= '0;
          end
        end
      end
    end
  end

  // Show the engine to the port control. A descriptor in the end stage
  // waits only for the copy, so the copy alone can stall for words.
  assign engine_busy = engine_busy_q || copy_busy_q;
  assign engine_stalled = copy_busy_q && words_left_q != '0 && !hold_valid_q && !data_valid &&
      !force_words;
  assign desc = desc_q;
  assign end_lines = end_lines_q;
  assign payload_valid = payload_valid_q;
  assign record_copied = record_copied_q;

  // Give the line write of the next cycle, for the registered read grant
  always_comb begin
    payload_valid_next = payload_valid_q;
    if (word_pop && (line_full || word_last)) begin
      payload_valid_next = copy_accept_q && words_kept_q != '0;
    end
    if (payload_write) begin
      payload_valid_next = 1'b0;
    end
  end
  assign payload_addr = payload_addr_q;
  assign payload_data = payload_data_q;

endmodule
