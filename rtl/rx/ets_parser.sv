// Header parser

module ets_parser
  import ets_pkg::*;
  import ets_rx_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
          ets_parse_if.parser parse
);

  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned PICK_W = 4;
  localparam int unsigned PIECES = 8;
  localparam int unsigned INDEX_W = 4;
  localparam logic [OFFSET_W-1:0] NEVER = '1;

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [15:0] TPID_LEGACY = 16'h9100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETHERTYPE_PTP = 16'h88F7;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [15:0] PTP_EVENT_PORT = 16'd319;

  // Take four bytes in wire order from the two-word window. A field that
  // ends in the current word starts at byte 5 to 15, so four start bits do.
  function automatic logic [31:0] pick(input logic [8*WINDOW_BYTES-1:0] window,
                                       input logic [PICK_W-1:0] start);
    logic [31:0] value;
    logic [PICK_W:0] first;
    first = {1'b0, start};
    for (int index = 0; index < 4; index++) begin
      value[31-8*index-:8] = window[8*(first+(PICK_W+1)'(index))+:8];
    end
    return value;
  endfunction

  function automatic logic is_tpid(input logic [15:0] value);
    return value == TPID_CTAG || value == TPID_STAG || value == TPID_LEGACY;
  endfunction

  // Hold the fields seen so far
  logic [INDEX_W-1:0] index_q;
  logic [XGMII_W-1:0] previous_q;
  logic tag1_q;
  logic tag2_q;
  logic [15:0] tci_q;
  logic [MAC_W-1:0] dmac_q;
  logic [15:0] ethertype_q;
  logic ethertype_seen_q;
  logic [7:0] head_q;
  logic head_seen_q;
  logic [15:0] fragment_q;
  logic [7:0] next_header_q;
  logic [7:0] protocol_q;
  logic [PIECES-1:0][31:0] piece_q;
  logic [PIECES-1:0] piece_seen_q;
  logic [31:0] ports_q;
  logic [7:0] message_q;
  logic message_seen_q;

  // Restart the fields at a frame start
  logic [INDEX_W-1:0] index;
  logic [XGMII_W-1:0] previous;
  logic tag1;
  logic tag2;
  logic [15:0] tci;
  logic [MAC_W-1:0] dmac;
  logic [15:0] ethertype;
  logic ethertype_seen;
  logic [7:0] head;
  logic head_seen;
  logic [15:0] fragment;
  logic [7:0] next_header;
  logic [7:0] protocol;
  logic [PIECES-1:0][31:0] piece;
  logic [PIECES-1:0] piece_seen;
  logic [31:0] ports;
  logic [7:0] message;
  logic message_seen;

  logic [8*WINDOW_BYTES-1:0] window;
  logic [OFFSET_W-1:0] covered;
  logic [OFFSET_W-1:0] window_base;
  logic [OFFSET_W-1:0] header;
  logic [OFFSET_W-1:0] transport;
  logic [OFFSET_W-1:0] need;
  logic [1:0] tags;
  logic is_ipv4;
  logic is_ipv6;
  logic whole_datagram;
  logic has_ports;
  logic [7:0] l4_protocol;

  // Test that a field ends in this word and inside the frame
  function automatic logic lands(input logic [OFFSET_W-1:0] start, input int unsigned size,
                                 input logic [INDEX_W-1:0] word_index,
                                 input logic [OFFSET_W-1:0] limit, input logic word_here);
    logic [OFFSET_W-1:0] last;
    last = (start + OFFSET_W'(size - 1)) >> 3;
    return word_here && (last == OFFSET_W'(word_index)) && (start + OFFSET_W'(size) <= limit);
  endfunction

  always_comb begin
    index = parse.entry.sof ? '0 : index_q;
    previous = parse.entry.sof ? '0 : previous_q;
    tag1 = parse.entry.sof ? 1'b0 : tag1_q;
    tag2 = parse.entry.sof ? 1'b0 : tag2_q;
    tci = parse.entry.sof ? '0 : tci_q;
    dmac = parse.entry.sof ? '0 : dmac_q;
    ethertype = parse.entry.sof ? '0 : ethertype_q;
    ethertype_seen = parse.entry.sof ? 1'b0 : ethertype_seen_q;
    head = parse.entry.sof ? '0 : head_q;
    head_seen = parse.entry.sof ? 1'b0 : head_seen_q;
    fragment = parse.entry.sof ? '0 : fragment_q;
    next_header = parse.entry.sof ? '0 : next_header_q;
    protocol = parse.entry.sof ? '0 : protocol_q;
    piece = parse.entry.sof ? '0 : piece_q;
    piece_seen = parse.entry.sof ? '0 : piece_seen_q;
    ports = parse.entry.sof ? '0 : ports_q;
    message = parse.entry.sof ? '0 : message_q;
    message_seen = parse.entry.sof ? 1'b0 : message_seen_q;

    window = {{(WINDOW_BYTES - 16) {8'h00}}, parse.entry.data, previous};
    window_base = OFFSET_W'({index, 3'b000});
    covered = window_base + OFFSET_W'(parse.entry.word ? parse.entry.bytes : '0);

    // Detect tags
    if (parse.entry.word && index == INDEX_W'(1) && covered >= OFFSET_W'(14)) begin
      tag1 = is_tpid(pick(window, PICK_W'(12)) [31:16]);
      if (tag1 && covered >= OFFSET_W'(16)) tci = pick(window, PICK_W'(14)) [31:16];
    end
    if (parse.entry.word && index == INDEX_W'(2) && covered >= OFFSET_W'(18)) begin
      tag2 = tag1 && is_tpid(pick(window, PICK_W'(8)) [31:16]);
    end
    tags   = {1'b0, tag1} + {1'b0, tag2};
    header = OFFSET_W'(14) + OFFSET_W'({tags, 2'b00});

    // Take the destination MAC
    if (parse.entry.word && index == '0 && covered >= OFFSET_W'(MAC_W / 8)) begin
      dmac = {pick(window, PICK_W'(8)), pick(window, PICK_W'(12)) [31:16]};
    end

    // Take the EtherType and first header byte
    if (lands(header - OFFSET_W'(2), 2, index, covered, parse.entry.word)) begin
      ethertype = pick(window, PICK_W'(header - OFFSET_W'(2) + OFFSET_W'(8) - window_base)) [31:16];
      ethertype_seen = 1'b1;
    end
    if (lands(header, 1, index, covered, parse.entry.word)) begin
      head = pick(window, PICK_W'(header + OFFSET_W'(8) - window_base)) [31:24];
      head_seen = 1'b1;
    end

    // Take the IP header fields
    if (lands(header + OFFSET_W'(6), 1, index, covered, parse.entry.word)) begin
      next_header = pick(window, PICK_W'(header + OFFSET_W'(14) - window_base)) [31:24];
    end
    if (lands(header + OFFSET_W'(6), 2, index, covered, parse.entry.word)) begin
      fragment = pick(window, PICK_W'(header + OFFSET_W'(14) - window_base)) [31:16];
    end
    if (lands(header + OFFSET_W'(9), 1, index, covered, parse.entry.word)) begin
      protocol = pick(window, PICK_W'(header + OFFSET_W'(17) - window_base)) [31:24];
    end
    for (int part = 0; part < PIECES; part++) begin
      if (lands(header + OFFSET_W'(8 + 4 * part), 4, index, covered, parse.entry.word)) begin
        piece[part] = pick(window, PICK_W'(header + OFFSET_W'(16 + 4 * part) - window_base));
        piece_seen[part] = 1'b1;
      end
    end

    is_ipv4 = ethertype_seen && ethertype == ETHERTYPE_IPV4 && head_seen &&
        head[7:4] == 4'd4 && head[3:0] >= 4'd5;
    is_ipv6 = ethertype_seen && ethertype == ETHERTYPE_IPV6 && head_seen && head[7:4] == 4'd6;
    whole_datagram = is_ipv6 || (!fragment[13] && fragment[12:0] == '0);
    l4_protocol = is_ipv4 ? protocol : next_header;
    has_ports = (is_ipv4 || is_ipv6) && whole_datagram &&
        (l4_protocol == PROTO_TCP || l4_protocol == PROTO_UDP);
    transport = is_ipv4 ? header + OFFSET_W'({head[3:0], 2'b00}) : header + OFFSET_W'(40);

    // Take ports and the PTP message type
    if (has_ports && lands(transport, 4, index, covered, parse.entry.word)) begin
      ports = pick(window, PICK_W'(transport + OFFSET_W'(8) - window_base));
    end
    if (has_ports && lands(transport + OFFSET_W'(8), 1, index, covered, parse.entry.word)) begin
      message = pick(window, PICK_W'(transport + OFFSET_W'(16) - window_base)) [31:24];
      message_seen = 1'b1;
    end

    // Find the last byte needed
    if (!ethertype_seen) begin
      need = NEVER;
    end else if (ethertype == ETHERTYPE_PTP) begin
      need = header + OFFSET_W'(1);
    end else if (ethertype == ETHERTYPE_IPV4 || ethertype == ETHERTYPE_IPV6) begin
      if (!head_seen || !(is_ipv4 || is_ipv6)) begin
        need = header + OFFSET_W'(1);
      end else if (has_ports) begin
        need = transport + ((l4_protocol == PROTO_UDP) ? OFFSET_W'(9) : OFFSET_W'(4));
      end else begin
        need = header + (is_ipv4 ? OFFSET_W'(20) : OFFSET_W'(40));
      end
    end else begin
      need = header;
    end

    // The outer tag ends at byte 15, and an untagged frame has its class
    // once the TPID position is seen
    parse.class_done = parse.entry.valid &&
        (parse.entry.eof || covered >= OFFSET_W'(16) || (covered >= OFFSET_W'(14) && !tag1));
    parse.done = parse.entry.valid && (parse.entry.eof || covered >= need);
    parse.tags_now = tags;
  end

  // Build the results
  always_comb begin
    parse.result = '0;
    parse.result.tags = tags;
    if (tag1) begin
      parse.result.pcp = tci[15:13];
      parse.result.vid = tci[VID_W-1:0];
    end else begin
      parse.result.pcp = parse.ctx.default_pcp;
    end
    parse.result.tclass = parse.ctx.pcp_class[CLASS_W*parse.result.pcp+:CLASS_W];
    parse.result.ptp = (ethertype_seen && ethertype == ETHERTYPE_PTP && head_seen &&
                        head[3:0] < 4'd4) ||
        (has_ports && l4_protocol == PROTO_UDP && ports[15:0] == PTP_EVENT_PORT &&
         message_seen && message[3:0] < 4'd4);
    parse.result.key.port = PORT_W'(PORT);
    if (parse.ctx.key_mode == MODE_L2) begin
      parse.result.key.kind = KEY_L2;
      parse.result.key.data = KEY_DATA_W'({dmac, parse.result.vid, parse.result.pcp});
    end else if (is_ipv4) begin
      parse.result.key.kind = KEY_IPV4;
      parse.result.key.data = {
        96'h0, piece[1], 96'h0, piece[2], l4_protocol, has_ports ? ports : 32'h0
      };
    end else if (is_ipv6) begin
      parse.result.key.kind = KEY_IPV6;
      // An address cut short by the frame end reads as zero
      parse.result.key.data = {
        piece_seen[3] ? {piece[0], piece[1], piece[2], piece[3]} : 128'h0,
        piece_seen[7] ? {piece[4], piece[5], piece[6], piece[7]} : 128'h0,
        l4_protocol,
        has_ports ? ports : 32'h0
      };
    end else begin
      parse.result.key.kind = KEY_NONE;
    end
  end

  // Store the fields
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index_q <= '0;
      tag1_q <= 1'b0;
      tag2_q <= 1'b0;
      ethertype_seen_q <= 1'b0;
      head_seen_q <= 1'b0;
      message_seen_q <= 1'b0;
      piece_seen_q <= '0;
    end else if (parse.entry.valid) begin
      if (parse.entry.word && index != '1) index_q <= index + INDEX_W'(1);
      else index_q <= index;
      tag1_q <= tag1;
      tag2_q <= tag2;
      ethertype_seen_q <= ethertype_seen;
      head_seen_q <= head_seen;
      message_seen_q <= message_seen;
      piece_seen_q <= piece_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (parse.entry.valid) begin
      previous_q <= parse.entry.word ? parse.entry.data : previous;
      tci_q <= tci;
      dmac_q <= dmac;
      ethertype_q <= ethertype;
      head_q <= head;
      fragment_q <= fragment;
      next_header_q <= next_header;
      protocol_q <= protocol;
      piece_q <= piece;
      ports_q <= ports;
      message_q <= message;
    end
  end

endmodule
