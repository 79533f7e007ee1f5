// One-port RAM wrapper

module ets_ram_sp #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef ETS_MACROS
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > FLOP_LIMIT;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam bit WIDE = WIDTH > 64;
    localparam int unsigned TILE_W = WIDE ? 256 : 64;
    localparam int unsigned TILE_D = 256;
    localparam int unsigned TILE_ADDR_W = 8;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = COLS * TILE_W;

    logic [FULL_W-1:0] wdata_wide;
    logic [FULL_W-1:0] rdata_row  [ROWS];
    logic [ ROW_W-1:0] row;
    logic [ ROW_W-1:0] row_q;

    // Split the address into tile row and word
    assign wdata_wide = FULL_W'(wdata);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic tile_en;
        assign tile_en = en && (row == ROW_W'(r));
        if (WIDE) begin : g_wide
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_wide[c*TILE_W+:TILE_W]),
              .rd_out (rdata_row[r][c*TILE_W+:TILE_W])
          );
        end else begin : g_narrow
          fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (tile_en),
              .we_in  (we),
              .addr_in(TILE_ADDR_W'(addr)),
              .wd_in  (wdata_wide[c*TILE_W+:TILE_W]),
              .rd_out (rdata_row[r][c*TILE_W+:TILE_W])
          );
        end
      end
    end

    assign rdata = rdata_row[row_q][WIDTH-1:0];

  end else begin : g_model
    logic [WIDTH-1:0] storage[DEPTH];

    // Write, or read one cycle later
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          storage[addr] <= wdata;
        end else begin
          rdata <= storage[addr];
        end
      end
    end
  end

endmodule
