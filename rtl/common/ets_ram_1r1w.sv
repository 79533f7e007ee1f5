// Two-port RAM wrapper, one write and one read port

module ets_ram_1r1w #(
    parameter  int unsigned WIDTH        = 64,
    parameter  int unsigned DEPTH        = 256,
    parameter  bit          INPUT_STAGE  = 1'b0,
    parameter  bit          OUTPUT_STAGE = 1'b0,
    parameter  int unsigned GROUP_MACROS = 8,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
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

  // Read data of the array, before the optional output register
  logic [WIDTH-1:0] array_rdata;

  // A write lands INPUT_STAGE cycles after it is presented, and a read
  // returns its word 1 + INPUT_STAGE + OUTPUT_STAGE cycles after it is
  // presented. A read of the address written in the same cycle, both as
  // seen at the array, returns the old word, so callers that need the new
  // word forward it themselves. The stage registers carry no reset because
  // they copy the caller's enables, which are low through reset.
  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_D = 128;
    localparam int unsigned TILE_ADDR_W = 7;
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = COLS * TILE_W;
    localparam int unsigned GROUP_ROWS = (GROUP_MACROS > COLS) ? GROUP_MACROS / COLS : 1;
    localparam int unsigned GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

    logic [     FULL_W-1:0] wr_data_wide;
    logic [     FULL_W-1:0] rd_data_row  [  ROWS];
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [       ROWS-1:0] wr_row_en;
    logic [       ROWS-1:0] rd_row_en;
    logic [       ROWS-1:0] tile_wen;
    logic [       ROWS-1:0] tile_ren;
    logic [TILE_ADDR_W-1:0] tile_waddr   [GROUPS];
    logic [TILE_ADDR_W-1:0] tile_raddr   [GROUPS];
    logic [     FULL_W-1:0] tile_wdata   [GROUPS];
    logic [      ROW_W-1:0] macro_row;
    logic                   macro_read;
    logic [      ROW_W-1:0] rd_row_q;

    // Split the addresses into tile row and word
    assign wr_data_wide = FULL_W'(wr_data);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Decode the row enables
    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        wr_row_en[r] = wr_en && (wr_row == ROW_W'(r));
        rd_row_en[r] = rd_en && (rd_row == ROW_W'(r));
      end
    end

    if (INPUT_STAGE) begin : g_input_stage
      // Register the inputs once per group of macros. The keep attribute
      // holds the copies apart, because synthesis would otherwise join
      // equal registers into one net across every macro.
      logic [ROW_W-1:0] rd_row_s;
      logic             rd_en_s;

      always_ff @(posedge clk) begin
        tile_wen <= wr_row_en;
        tile_ren <= rd_row_en;
        rd_row_s <= rd_row;
        rd_en_s  <= rd_en;
      end

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        (* keep *)logic [TILE_ADDR_W-1:0] waddr_s;
        (* keep *)logic [TILE_ADDR_W-1:0] raddr_s;
        (* keep *)logic [     FULL_W-1:0] wdata_s;

        always_ff @(posedge clk) begin
          waddr_s <= TILE_ADDR_W'(wr_addr);
          raddr_s <= TILE_ADDR_W'(rd_addr);
          wdata_s <= wr_data_wide;
        end

        assign tile_waddr[g] = waddr_s;
        assign tile_raddr[g] = raddr_s;
        assign tile_wdata[g] = wdata_s;
      end

      assign macro_row  = rd_row_s;
      assign macro_read = rd_en_s;
    end else begin : g_input_direct
      assign tile_wen = wr_row_en;
      assign tile_ren = rd_row_en;
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        assign tile_waddr[g] = TILE_ADDR_W'(wr_addr);
        assign tile_raddr[g] = TILE_ADDR_W'(rd_addr);
        assign tile_wdata[g] = wr_data_wide;
      end
      assign macro_row  = rd_row;
      assign macro_read = rd_en;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (macro_read) begin
        rd_row_q <= macro_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int unsigned GROUP = r / GROUP_ROWS;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk),
            .wen_in   (tile_wen[r]),
            .waddr_in (tile_waddr[GROUP]),
            .wdata_in (tile_wdata[GROUP][c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (tile_ren[r]),
            .raddr_in (tile_raddr[GROUP]),
            .rdata_out(rd_data_row[r][c*TILE_W+:TILE_W])
        );
      end
    end

    assign array_rdata = rd_data_row[rd_row_q][WIDTH-1:0];

  end else begin : g_model
    logic [ WIDTH-1:0] storage     [DEPTH];
    logic              array_wen;
    logic [ADDR_W-1:0] array_waddr;
    logic [ WIDTH-1:0] array_wdata;
    logic              array_ren;
    logic [ADDR_W-1:0] array_raddr;

    if (INPUT_STAGE) begin : g_input_stage
      always_ff @(posedge clk) begin
        array_wen   <= wr_en;
        array_waddr <= wr_addr;
        array_wdata <= wr_data;
        array_ren   <= rd_en;
        array_raddr <= rd_addr;
      end
    end else begin : g_input_direct
      assign array_wen   = wr_en;
      assign array_waddr = wr_addr;
      assign array_wdata = wr_data;
      assign array_ren   = rd_en;
      assign array_raddr = rd_addr;
    end

    // Write
    always_ff @(posedge clk) begin
      if (array_wen) begin
        storage[array_waddr] <= array_wdata;
      end
    end

    // Read one cycle later
    always_ff @(posedge clk) begin
      if (array_ren) begin
        array_rdata <= storage[array_raddr];
      end
    end
  end

  // Register the read mux output
  if (OUTPUT_STAGE) begin : g_output_stage
    always_ff @(posedge clk) begin
      rd_data <= array_rdata;
    end
  end else begin : g_output_direct
    assign rd_data = array_rdata;
  end

endmodule
