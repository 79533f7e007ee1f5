// Two-port RAM wrapper, one write and one read port

module ets_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef ETS_MACROS
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > FLOP_LIMIT;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // A read of the address written in the same cycle returns the old word.
  // Callers that need the new word forward it themselves.
  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_D = 128;
    localparam int unsigned TILE_ADDR_W = 7;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = COLS * TILE_W;

    logic [FULL_W-1:0] wr_data_wide;
    logic [FULL_W-1:0] rd_data_row  [ROWS];
    logic [ ROW_W-1:0] wr_row;
    logic [ ROW_W-1:0] rd_row;
    logic [ ROW_W-1:0] rd_row_q;

    // Split the addresses into tile row and word
    assign wr_data_wide = FULL_W'(wr_data);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(r))),
            .waddr_in (TILE_ADDR_W'(wr_addr)),
            .wdata_in (wr_data_wide[c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(r))),
            .raddr_in (TILE_ADDR_W'(rd_addr)),
            .rdata_out(rd_data_row[r][c*TILE_W+:TILE_W])
        );
      end
    end

    assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];

  end else begin : g_model
    logic [WIDTH-1:0] storage[DEPTH];

    // Write
    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage[wr_addr] <= wr_data;
      end
    end

    // Read one cycle later
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= storage[rd_addr];
      end
    end
  end

endmodule
