// Register window forwarding

module ets_regs_window
  import ets_pkg::*;
  import ets_regs_map_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write from the front end
    input  logic                   write_fire,
    input  logic [AXIL_ADDR_W-1:0] write_addr,
    input  logic [     WORD_W-1:0] write_data,
    input  logic [     STRB_W-1:0] write_strb,
    output logic                   write_in_window,
    output logic                   write_hit,

    // Read from the front end, answered in the next cycle
    input  logic                   read_fire,
    input  logic [AXIL_ADDR_W-1:0] read_addr,
    output logic                   read_in_window,
    output logic                   late_pending,
    output logic                   late_ok,
    output logic [     WORD_W-1:0] late_data,

    output logic [NUM_WINDOWS-1:0] window_irq,

    // Units
    ets_regwin_if.regs stream_win,
    ets_regwin_if.regs xtap_win,
    ets_regwin_if.regs stats_win
);

  logic [WINDOW_INDEX_W-1:0] write_window;
  logic [WINDOW_INDEX_W-1:0] read_window;
  logic [   NUM_WINDOWS-1:0] window_write_hit;
  logic [   NUM_WINDOWS-1:0] window_read_hit;
  logic [        WORD_W-1:0] window_read_data [NUM_WINDOWS];
  logic                      read_hit;
  logic [WINDOW_INDEX_W-1:0] late_index;

  // Decode the window
  assign write_window    = write_addr[11:10];
  assign read_window     = read_addr[11:10];
  assign write_in_window = (write_addr[15:12] == WINDOW_AREA) && (write_window != 2'd3);
  assign read_in_window  = (read_addr[15:12] == WINDOW_AREA) && (read_window != 2'd3);

  // Select the addressed window's hits
  always_comb begin
    write_hit = 1'b0;
    read_hit  = 1'b0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (write_window == WINDOW_INDEX_W'(w)) begin
        write_hit = window_write_hit[w];
      end
      if (read_window == WINDOW_INDEX_W'(w)) begin
        read_hit = window_read_hit[w];
      end
    end
  end

  // Wait one cycle for the unit's read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_pending <= 1'b0;
      late_index   <= '0;
      late_ok      <= 1'b0;
    end else begin
      late_pending <= read_fire && read_in_window;
      if (read_fire && read_in_window) begin
        late_index <= read_window;
        late_ok    <= read_hit;
      end
    end
  end

  assign late_data = window_read_data[late_index];

  // Forward accesses to the stream table
  assign stream_win.write = write_fire && write_in_window && (write_window == WINDOW_STREAM)
                            && stream_win.write_hit;
  assign stream_win.write_addr = write_addr[9:0];
  assign stream_win.write_data = write_data;
  assign stream_win.write_strb = write_strb;
  assign stream_win.read = read_fire && read_in_window && (read_window == WINDOW_STREAM)
                           && stream_win.read_hit;
  assign stream_win.read_addr = read_addr[9:0];

  // Forward accesses to cross-tap matching
  assign xtap_win.write = write_fire && write_in_window && (write_window == WINDOW_XTAP)
                          && xtap_win.write_hit;
  assign xtap_win.write_addr = write_addr[9:0];
  assign xtap_win.write_data = write_data;
  assign xtap_win.write_strb = write_strb;
  assign xtap_win.read = read_fire && read_in_window && (read_window == WINDOW_XTAP)
                         && xtap_win.read_hit;
  assign xtap_win.read_addr = read_addr[9:0];

  // Forward accesses to statistics
  assign stats_win.write = write_fire && write_in_window && (write_window == WINDOW_STATS)
                           && stats_win.write_hit;
  assign stats_win.write_addr = write_addr[9:0];
  assign stats_win.write_data = write_data;
  assign stats_win.write_strb = write_strb;
  assign stats_win.read = read_fire && read_in_window && (read_window == WINDOW_STATS)
                          && stats_win.read_hit;
  assign stats_win.read_addr = read_addr[9:0];

  // Collect the answers
  assign window_write_hit = {stats_win.write_hit, xtap_win.write_hit, stream_win.write_hit};
  assign window_read_hit = {stats_win.read_hit, xtap_win.read_hit, stream_win.read_hit};
  assign window_irq = {stats_win.irq_event, xtap_win.irq_event, stream_win.irq_event};
  assign window_read_data[WINDOW_STREAM] = stream_win.read_data;
  assign window_read_data[WINDOW_XTAP] = xtap_win.read_data;
  assign window_read_data[WINDOW_STATS] = stats_win.read_data;

endmodule
