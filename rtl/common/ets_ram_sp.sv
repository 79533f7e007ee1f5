// One-port RAM wrapper

module ets_ram_sp #(
    parameter  int unsigned WIDTH        = 64,
    parameter  int unsigned DEPTH        = 256,
    parameter  bit          INPUT_STAGE  = 1'b0,
    parameter  bit          OUTPUT_STAGE = 1'b0,
    parameter  int unsigned GROUP_MACROS = 8,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // Read data of the array, before the optional output register
  logic [WIDTH-1:0] array_rdata;

  // A write lands INPUT_STAGE cycles after it is presented, and a read
  // returns its word 1 + INPUT_STAGE + OUTPUT_STAGE cycles after it is
  // presented. The stage registers carry no reset because they copy the
  // caller's enable, which is low through reset.
  if (USE_MACRO) begin : g_macro
    localparam bit WIDE = WIDTH > 64;
    localparam int unsigned TILE_W = WIDE ? 256 : 64;
    localparam int unsigned TILE_D = 256;
    localparam int unsigned TILE_ADDR_W = 8;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = COLS * TILE_W;
    localparam int unsigned GROUP_ROWS = (GROUP_MACROS > COLS) ? GROUP_MACROS / COLS : 1;
    localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

    logic [     FULL_W-1:0] wdata_wide;
    logic [     FULL_W-1:0] rdata_row  [  ROWS];
    logic [      ROW_W-1:0] row;
    logic [       ROWS-1:0] row_en;
    logic [       ROWS-1:0] tile_en;
    logic [TILE_ADDR_W-1:0] tile_addr  [GROUPS];
    logic                   tile_we    [GROUPS];
    logic [     FULL_W-1:0] tile_wdata [GROUPS];
    logic [      ROW_W-1:0] macro_row;
    logic                   macro_read;
    logic [      ROW_W-1:0] row_q;

    // Split the address into tile row and word
    assign wdata_wide = FULL_W'(wdata);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // Decode the row enables
    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        row_en[r] = en && (row == ROW_W'(r));
      end
    end

    if (INPUT_STAGE) begin : g_input_stage
      // Register the inputs once per group of macros. The keep attribute
      // holds the copies apart, because synthesis would otherwise join
      // equal registers into one net across every macro.
      logic [ROW_W-1:0] row_s;
      logic             read_s;

      always_ff @(posedge clk) begin
        tile_en <= row_en;
        row_s   <= row;
        read_s  <= en && !we;
      end

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        (* keep *)logic [TILE_ADDR_W-1:0] addr_s;
        (* keep *)logic                   we_s;
        (* keep *)logic [     FULL_W-1:0] wdata_s;

        always_ff @(posedge clk) begin
          addr_s  <= TILE_ADDR_W'(addr);
          we_s    <= we;
          wdata_s <= wdata_wide;
        end

        assign tile_addr[g]  = addr_s;
        assign tile_we[g]    = we_s;
        assign tile_wdata[g] = wdata_s;
      end

      assign macro_row  = row_s;
      assign macro_read = read_s;
    end else begin : g_input_direct
      assign tile_en = row_en;
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign tile_addr[g]  = TILE_ADDR_W'(addr);
        assign tile_we[g]    = we;
        assign tile_wdata[g] = wdata_wide;
      end
      assign macro_row  = row;
      assign macro_read = en && !we;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (macro_read) begin
        row_q <= macro_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int unsigned GROUP = r / GROUP_ROWS;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (WIDE) begin : g_wide
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[GROUP]),
              .addr_in(tile_addr[GROUP]),
              .wd_in  (tile_wdata[GROUP][c*TILE_W+:TILE_W]),
              .rd_out (rdata_row[r][c*TILE_W+:TILE_W])
          );
        end else begin : g_narrow
          fakeram_256x64 u_tile (
              .clk    (clk),
              .ce_in  (tile_en[r]),
              .we_in  (tile_we[GROUP]),
              .addr_in(tile_addr[GROUP]),
              .wd_in  (tile_wdata[GROUP][c*TILE_W+:TILE_W]),
              .rd_out (rdata_row[r][c*TILE_W+:TILE_W])
          );
        end
      end
    end

    assign array_rdata = rdata_row[row_q][WIDTH-1:0];

  end else begin : g_model
    logic [ WIDTH-1:0] storage     [DEPTH];
    logic              array_en;
    logic              array_we;
    logic [ADDR_W-1:0] array_addr;
    logic [ WIDTH-1:0] array_wdata;

    if (INPUT_STAGE) begin : g_input_stage
      always_ff @(posedge clk) begin
        array_en    <= en;
        array_we    <= we;
        array_addr  <= addr;
        array_wdata <= wdata;
      end
    end else begin : g_input_direct
      assign array_en    = en;
      assign array_we    = we;
      assign array_addr  = addr;
      assign array_wdata = wdata;
    end

    // Write, or read one cycle later
    always_ff @(posedge clk) begin
      if (array_en) begin
        if (array_we) begin
          storage[array_addr] <= array_wdata;
        end else begin
          array_rdata <= storage[array_addr];
        end
      end
    end
  end

  // Register the read mux output
  if (OUTPUT_STAGE) begin : g_output_stage
    always_ff @(posedge clk) begin
      rdata <= array_rdata;
    end
  end else begin : g_output_direct
    assign rdata = array_rdata;
  end

endmodule
