// Frame check, snap and descriptors

module ets_rx_capture
  import ets_pkg::*;
  import ets_rx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,
    input  ets_rx_entry_t                      entry,
    input  logic                               end_alone,
    input  logic                               settled,
    input  logic                 [XGMII_W-1:0] carry,
    input  logic                 [COUNT_W-1:0] carry_bytes,
    input  logic                               code_seen,
           ets_parse_if.frontend               parse,
    output logic                               data_push,
    output logic                 [XGMII_W-1:0] data,
    output logic                               start_push,
    output ets_start_t                         start,
    output logic                               start_spare,
    input  logic                               start_room,
    output logic                               start_optional,
    output logic                               end_push,
    output ets_end_t                           end_desc,
    output logic                               end_word,
    output logic                               retire
);

  localparam int unsigned POS_W = LEN_W + 2;

  // Clamp a byte offset within a word to 0..8
  function automatic logic [COUNT_W-1:0] lane_of(input logic signed [POS_W-1:0] offset);
    if (offset < 0) return '0;
    if (offset > POS_W'(LANES)) return COUNT_W'(LANES);
    return COUNT_W'(offset);
  endfunction

  ets_rx_ctx_t                  frame_q;
  logic        [WORD_IDX_W-1:0] index_q;
  logic        [          31:0] crc_q;
  logic        [          31:0] sig_q;
  logic        [   XGMII_W-1:0] hold_q;
  logic                         hold_valid_q;
  logic                         token_sent_q;
  logic                         key_owed_q;
  logic                         early_sent_q;

  ets_rx_ctx_t                  frame;
  logic        [WORD_IDX_W-1:0] index;
  logic        [          31:0] crc_base;
  logic        [          31:0] sig_base;
  logic                         hold_valid;
  logic                         token_sent;
  logic                         key_owed;

  logic        [          31:0] crc_word;
  logic        [          31:0] crc_next;
  logic signed [     POS_W-1:0] word_start;
  logic signed [     POS_W-1:0] sig_start;
  logic signed [     POS_W-1:0] sig_end;
  logic        [   COUNT_W-1:0] held_lo;
  logic        [   COUNT_W-1:0] held_hi;
  logic        [   COUNT_W-1:0] held_bytes;
  logic        [   COUNT_W-1:0] last_lo;
  logic        [   COUNT_W-1:0] last_hi;
  logic        [   COUNT_W-1:0] last_bytes;
  logic        [          31:0] sig_held;
  logic        [          31:0] sig_next;
  logic        [          31:0] sig_held_q;
  logic        [   XGMII_W-1:0] last_data_q;
  logic        [   COUNT_W-1:0] last_lo_q;
  logic        [   COUNT_W-1:0] last_bytes_q;
  logic        [          31:0] sig_last;
  logic                         push_word;
  logic        [   XGMII_W-1:0] snap_mask;
  logic signed [     POS_W-1:0] snap_room;

  ets_end_t                     end_d;
  logic                         token_push;
  logic                         key_push;
  logic                         key_early;
  ets_end_t                     end_q;
  logic                         end_extra_q;
  logic                         end_valid_q;
  ets_end_t                     end_out;

  // Restart the frame state at its first entry
  always_comb begin
    frame = entry.sof ? entry.ctx : frame_q;
    index = entry.sof ? '0 : index_q;
    crc_base = entry.sof ? CRC_INIT : crc_q;
    sig_base = entry.sof ? CRC_INIT : sig_q;
    hold_valid = entry.sof ? 1'b0 : hold_valid_q;
    token_sent = entry.sof ? 1'b0 : token_sent_q;
    key_owed = entry.sof ? 1'b0 : key_owed_q;
  end

  // Show the parser the carried bytes as the frame's last word, with valid
  // low, while the realignment is settled. A key item sent with the
  // prepared end descriptor then takes the frame's final fields. The select
  // comes from flops, so only the parser's input pays for it.
  always_comb begin
    parse.entry = entry;
    if (settled) begin
      parse.entry = '0;
      parse.entry.word = (carry_bytes != '0);
      parse.entry.data = carry;
      parse.entry.bytes = carry_bytes;
      parse.entry.eof = 1'b1;
    end
  end

  assign parse.ctx = frame;

  // Check the FCS
  ets_rx_crc_step u_crc_fcs (
      .crc_in (crc_base),
      .data   (entry.data),
      .bytes  (entry.word ? entry.bytes : '0),
      .crc_out(crc_word)
  );

  assign crc_next = crc_word;

  // Bound the signature in the held and last words
  always_comb begin
    word_start = $signed(POS_W'({index, 3'b000}));
    sig_start = POS_W'(12) + POS_W'({parse.tags_now, 2'b00});
    sig_end = entry.eof ? $signed(POS_W'(entry.length)) - POS_W'(4) : POS_W'(1 << LEN_W);

    held_lo = lane_of(sig_start - word_start + POS_W'(LANES));
    held_hi = lane_of(sig_end - word_start + POS_W'(LANES));
    held_bytes = (hold_valid && held_hi > held_lo) ? held_hi - held_lo : '0;

    last_lo = lane_of(sig_start - word_start);
    last_hi = lane_of(sig_end - word_start);
    last_bytes = (entry.eof && entry.word && last_hi > last_lo) ? last_hi - last_lo : '0;
  end

  ets_rx_crc_step u_crc_held (
      .crc_in (sig_base),
      .data   (hold_q >> (8 * held_lo)),
      .bytes  (held_bytes),
      .crc_out(sig_held)
  );

  // Only the last word of a frame adds bytes after the held word, and the
  // next frame restarts from CRC_INIT, so the running signature needs the
  // held step alone. The last step runs a cycle later, beside the drop
  // count of the end descriptor, which costs the descriptor no cycle.
  assign sig_next = (entry.word || entry.eof) ? sig_held : sig_base;

  always_ff @(posedge clk) begin
    sig_held_q <= sig_held;
    last_data_q <= entry.data;
    last_lo_q <= last_lo;
    last_bytes_q <= last_bytes;
  end

  ets_rx_crc_step u_crc_last (
      .crc_in (sig_held_q),
      .data   (last_data_q >> (8 * last_lo_q)),
      .bytes  (last_bytes_q),
      .crc_out(sig_last)
  );

  // Apply the snap length
  always_comb begin
    snap_room = $signed(POS_W'(frame.snap)) - word_start;
    for (int lane = 0; lane < LANES; lane++) begin
      snap_mask[8*lane+:8] = (POS_W'(lane) < snap_room) ? 8'hFF : 8'h00;
    end
    push_word = entry.valid && entry.word && frame.accept && snap_room > 0;
  end

  // Build the end descriptor
  always_comb begin
    end_d = '0;
    end_d.length = entry.length;
    end_d.captured = (entry.length > LEN_W'(frame.snap)) ? frame.snap : SNAP_W'(entry.length);
    end_d.errors.crc = (crc_next != CRC_RESIDUE);
    end_d.errors.runt = (entry.length < LEN_W'(MIN_FRAME));
    end_d.errors.jabber = entry.jabber;
    end_d.errors.code = entry.code;
    end_d.errors.no_sfd = frame.no_sfd;
    end_d.drops = frame.drops;
    end_d.sig_length = entry.length - LEN_W'({parse.tags_now, 2'b00});
  end

  // Prepare the end descriptor as if the frame ended with the bytes taken
  // so far, the realignment's carried bytes included. A /T/ alone in the
  // next word then sends it from flops in its own rx cycle, together with
  // the carried word, rather than after the end entry has passed the
  // realignment. This matters at 1 Gb/s, where the next word comes ten
  // cycles later.
  logic signed [  POS_W-1:0] spec_start;
  logic signed [  POS_W-1:0] spec_end;
  logic signed [  POS_W-1:0] spec_room;
  logic        [COUNT_W-1:0] spec_held_lo;
  logic        [COUNT_W-1:0] spec_held_hi;
  logic        [COUNT_W-1:0] spec_held_bytes;
  logic        [COUNT_W-1:0] spec_last_lo;
  logic        [COUNT_W-1:0] spec_last_hi;
  logic        [COUNT_W-1:0] spec_last_bytes;
  logic        [       31:0] spec_sig_held;
  logic        [       31:0] spec_crc;
  logic        [       31:0] spec_sig;
  logic        [  LEN_W-1:0] spec_length;
  logic        [XGMII_W-1:0] spec_mask;
  ets_end_t                  spec_d;
  ets_end_t                  spec_q;
  logic        [       31:0] spec_sig_held_q;
  logic        [XGMII_W-1:0] spec_last_data_q;
  logic        [COUNT_W-1:0] spec_last_bytes_q;
  logic                      spec_push_q;
  logic        [XGMII_W-1:0] spec_data_q;
  logic                      spec_ready_q;
  logic                      send_early;

  // Bound the signature in the held word and the carried one
  always_comb begin
    spec_length = LEN_W'({index_q, 3'b000}) + LEN_W'(carry_bytes);
    spec_start = $signed(POS_W'({index_q, 3'b000}));
    spec_end = $signed(POS_W'(spec_length)) - POS_W'(4);
    spec_held_lo = lane_of(sig_start - spec_start + POS_W'(LANES));
    spec_held_hi = lane_of(spec_end - spec_start + POS_W'(LANES));
    spec_held_bytes = (hold_valid_q && spec_held_hi > spec_held_lo) ? spec_held_hi - spec_held_lo :
        '0;
    spec_last_lo = lane_of(sig_start - spec_start);
    spec_last_hi = lane_of(spec_end - spec_start);
    spec_last_bytes = (carry_bytes != '0 && spec_last_hi > spec_last_lo) ?
        spec_last_hi - spec_last_lo : '0;
    spec_room = $signed(POS_W'(frame_q.snap)) - spec_start;
    for (int lane = 0; lane < LANES; lane++) begin
      spec_mask[8*lane+:8] = (POS_W'(lane) < spec_room) ? 8'hFF : 8'h00;
    end
  end

  ets_rx_crc_step u_crc_spec (
      .crc_in (sig_q),
      .data   (hold_q >> (8 * spec_held_lo)),
      .bytes  (spec_held_bytes),
      .crc_out(spec_sig_held)
  );

  // Check the FCS over the carried bytes
  ets_rx_crc_step u_crc_spec_fcs (
      .crc_in (crc_q),
      .data   (carry),
      .bytes  (carry_bytes),
      .crc_out(spec_crc)
  );

  always_comb begin
    spec_d = '0;
    spec_d.length = spec_length;
    spec_d.captured = (spec_length > LEN_W'(frame_q.snap)) ? frame_q.snap : SNAP_W'(spec_length);
    spec_d.errors.crc = (spec_crc != CRC_RESIDUE);
    spec_d.errors.runt = (spec_length < LEN_W'(MIN_FRAME));
    spec_d.errors.no_sfd = frame_q.no_sfd;
    spec_d.drops = frame_q.drops;
    if (frame_q.drops_extra && frame_q.drops != '1) spec_d.drops = frame_q.drops + DROP_W'(1);
    spec_d.sig_length = spec_length - LEN_W'({parse.tags_now, 2'b00});
  end

  // Register the prepared descriptor. Its last signature step runs in the
  // sending cycle, as the end entry's does.
  always_ff @(posedge clk) begin
    spec_q <= spec_d;
    spec_sig_held_q <= spec_sig_held;
    spec_last_data_q <= carry >> (8 * spec_last_lo);
    spec_last_bytes_q <= spec_last_bytes;
    spec_push_q <= (carry_bytes != '0) && (spec_room > 0);
    spec_data_q <= carry & spec_mask;
  end

  ets_rx_crc_step u_crc_spec_last (
      .crc_in (spec_sig_held_q),
      .data   (spec_last_data_q),
      .bytes  (spec_last_bytes_q),
      .crc_out(spec_sig)
  );

  // The prepared descriptor holds only after a cycle in which no entry
  // arrived and the realignment took no word, so its flops saw the state
  // that still stands. The realignment must hold nothing but carried bytes.
  assign send_early = end_alone && settled && spec_ready_q && !entry.valid && frame_q.accept &&
      token_sent_q && !early_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      spec_ready_q <= 1'b0;
      early_sent_q <= 1'b0;
    end else begin
      spec_ready_q <= !entry.valid && settled;
      if (send_early) begin
        early_sent_q <= 1'b1;
      end else if (entry.valid && entry.eof) begin
        early_sent_q <= 1'b0;
      end
    end
  end

  // Store the frame state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frame_q <= '0;
      index_q <= '0;
      hold_valid_q <= 1'b0;
      token_sent_q <= 1'b0;
      key_owed_q <= 1'b0;
    end else if (entry.valid) begin
      frame_q <= frame;
      index_q <= entry.word ? index + WORD_IDX_W'(1) : index;
      hold_valid_q <= entry.word ? 1'b1 : hold_valid;
      token_sent_q <= token_sent || token_push;
      key_owed_q <= (key_owed && !key_push) || (token_push && !parse.done);
    end else if (key_early) begin
      key_owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (entry.valid) begin
      crc_q <= crc_next;
      sig_q <= sig_next;
      if (entry.word) hold_q <= entry.data;
    end
  end

  // Register the pushes
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      data_push <= 1'b0;
      end_valid_q <= 1'b0;
      end_push <= 1'b0;
      end_word <= 1'b0;
      retire <= 1'b0;
    end else begin
      // The carried word of a frame whose prepared descriptor went out was
      // pushed with it, so its end entry pushes nothing
      data_push <= (push_word && !(entry.eof && early_sent_q)) || (send_early && spec_push_q);
      end_word <= send_early && spec_push_q;
      end_valid_q <= entry.valid && entry.eof && frame.accept && !early_sent_q;
      end_push <= end_valid_q || send_early;
      retire <= entry.valid && entry.eof;
    end
  end

  // Add a start cancelled in the frame's own SFD word, saturating
  always_comb begin
    end_out = end_q;
    end_out.signature = ~sig_last;
    if (end_extra_q && end_q.drops != '1) end_out.drops = end_q.drops + DROP_W'(1);
  end

  always_ff @(posedge clk) begin
    data <= send_early ? spec_data_q : entry.data & snap_mask;
    end_q <= end_d;
    end_extra_q <= frame.drops_extra;
    if (send_early) begin
      end_desc <= spec_q;
      end_desc.errors.code <= code_seen;
      end_desc.signature <= ~spec_sig;
    end else begin
      end_desc <= end_out;
    end
  end

  // Write the start token at the outer tag
  // The key, tag count and PTP flag may still be open then. The token is
  // then marked key_late, and one key item follows once they are final, or
  // with the end descriptor at the latest.
  assign token_push = entry.valid && frame.accept && !token_sent && parse.class_done;
  assign key_push   = entry.valid && frame.accept && key_owed && parse.done;
  assign key_early  = send_early && key_owed_q;

  // Write a provisional key item in the first settled cycle after a word,
  // while the key is owed and differs from the last one written. The
  // parser then shows the key as if the frame ended with that word, so a
  // frame that does end there repeats it in its final item. The item has
  // no reservation and is simply skipped when the start FIFO is short.
  typedef struct packed {
    logic [1:0]      tags;
    logic            ptp;
    ets_stream_key_t key;
  } key_view_t;

  key_view_t key_now;
  key_view_t provisional_q;
  logic      provisional_sent_q;
  logic      word_open_q;
  logic      key_final;
  logic      key_repeats;
  logic      provisional_push;

  assign key_now.tags = parse.result.tags;
  assign key_now.ptp = parse.result.ptp;
  assign key_now.key = parse.result.key;
  assign key_repeats = provisional_sent_q && key_now == provisional_q;
  assign key_final = key_push || key_early;
  assign provisional_push = settled && word_open_q && key_owed_q && !key_early &&
      !key_repeats && start_room;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_open_q <= 1'b0;
      provisional_sent_q <= 1'b0;
    end else begin
      if (entry.valid) word_open_q <= 1'b1;
      else if (settled) word_open_q <= 1'b0;
      if (entry.valid && entry.sof) provisional_sent_q <= 1'b0;
      else if (provisional_push) provisional_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (provisional_push) provisional_q <= key_now;
  end

  // Build the token or key item. The two differ only in fields that the
  // parser has early, so the late key goes to the start flop unselected.
  always_comb begin
    start = '0;
    start.is_key = !token_push;
    start.key_late = token_push ? !parse.done : !key_final;
    start.key_same = key_final && key_repeats;
    start.epoch = frame.epoch;
    start.ts = frame.ts;
    if (token_push) begin
      start.unlocked = frame.unlocked;
      start.tclass = parse.result.tclass;
      start.pcp = parse.result.pcp;
      start.vid = parse.result.vid;
    end
    start.tags = parse.result.tags;
    start.ptp  = parse.result.ptp;
    start.key  = parse.result.key;
  end

  // Registered by the front end together with its ticks. A token that is
  // not key_late returns the entry reserved for its key item.
  assign start_push     = token_push || key_final || provisional_push;
  assign start_spare    = token_push && parse.done;
  assign start_optional = provisional_push;

endmodule
