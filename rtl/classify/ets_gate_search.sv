// Gate list search pipeline

module ets_gate_search
  import ets_pkg::*;
#(
    parameter int unsigned META_W = 10,
    parameter int unsigned PAIR_W = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    in_valid,
    input  logic             [          META_W-1:0] in_meta,
    input  logic             [          PAIR_W-1:0] in_pair,
    input  logic             [         CLASS_W-1:0] in_class,
    input  logic             [         CYCLE_W-1:0] in_point,
    input  logic             [       GCL_IDX_W-1:0] level_wr_en,
    input  logic             [PAIR_W+GCL_IDX_W-1:0] level_wr_addr,
    input  logic             [         CYCLE_W-1:0] level_wr_data,
    input  logic                                    offset_wr_en,
    input  logic             [PAIR_W+GCL_IDX_W-1:0] offset_wr_addr,
    input  logic             [         CYCLE_W-1:0] offset_wr_data,
    input  logic             [         CYCLE_W-1:0] offset_wr_cycle,
    input  logic                                    class_wr_en,
    input  logic             [  PAIR_W+CLASS_W-1:0] class_wr_addr,
    input  logic             [       GCL_DEPTH-1:0] class_wr_data,
    input  logic                                    pair_wr_en,
    input  logic             [          PAIR_W-1:0] pair_wr_pair,
    input  logic             [         CYCLE_W-1:0] pair_wr_cycle,
    input  logic             [       GCL_LEN_W-1:0] pair_wr_reach,
    output logic                                    out_valid,
    output logic             [          META_W-1:0] out_meta,
    output logic             [       GCL_IDX_W-1:0] out_entry,
    output logic                                    out_gate,
    output ets_window_kind_e                        out_kind,
    output logic             [        WINDOW_W-1:0] out_open,
    output logic             [        WINDOW_W-1:0] out_close
);

  localparam int unsigned LEVELS = GCL_IDX_W;
  localparam int unsigned PAIRS = 1 << PAIR_W;
  localparam int unsigned STAGES = LEVELS + 1;

  // Level search stages
  logic                 stage_valid[STAGES];
  logic [   META_W-1:0] stage_meta [STAGES];
  logic [   PAIR_W-1:0] stage_pair [STAGES];
  logic [  CLASS_W-1:0] stage_class[STAGES];
  logic [  CYCLE_W-1:0] stage_point[STAGES];
  logic [GCL_IDX_W-1:0] stage_index[STAGES];
  logic [GCL_IDX_W-1:0] resolved   [STAGES];
  logic [  CYCLE_W-1:0] level_data [LEVELS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) stage_valid[s] <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
      for (int s = 1; s < STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_meta[0]  <= in_meta;
    stage_pair[0]  <= in_pair;
    stage_class[0] <= in_class;
    stage_point[0] <= in_point;
    stage_index[0] <= '0;
    for (int s = 1; s < STAGES; s++) begin
      stage_meta[s]  <= stage_meta[s-1];
      stage_pair[s]  <= stage_pair[s-1];
      stage_class[s] <= stage_class[s-1];
      stage_point[s] <= stage_point[s-1];
      stage_index[s] <= resolved[s-1];
    end
  end

  // Decide one index bit per level, highest first
  always_comb begin
    resolved[0] = stage_index[0];
    for (int s = 1; s < STAGES; s++) begin
      resolved[s] = stage_index[s];
      resolved[s][LEVELS-s] = (level_data[s-1] <= stage_point[s]);
    end
  end

  // Level RAMs, level k holds the offsets of indices with 7 - k trailing zeros
  for (genvar k = 0; k < LEVELS; k++) begin : g_level
    localparam int unsigned LEVEL_ADDR_W = PAIR_W + k;
    logic [LEVEL_ADDR_W-1:0] read_addr;
    logic [LEVEL_ADDR_W-1:0] write_addr;

    if (k == 0) begin : g_root
      assign read_addr = stage_pair[0];
    end else begin : g_inner
      assign read_addr = {stage_pair[k], resolved[k][LEVELS-1-:k]};
    end
    assign write_addr = LEVEL_ADDR_W'(level_wr_addr >> (LEVELS - k));

    ets_ram_1r1w #(
        .WIDTH(CYCLE_W),
        .DEPTH(PAIRS << k)
    ) u_level (
        .clk    (clk),
        .wr_en  (level_wr_en[k]),
        .wr_addr(write_addr),
        .wr_data(level_wr_data),
        .rd_en  (stage_valid[k]),
        .rd_addr(read_addr),
        .rd_data(level_data[k])
    );
  end

  // Class gate vectors, read alongside the last level
  logic [GCL_DEPTH-1:0] class_vector;

  ets_ram_1r1w #(
      .WIDTH(GCL_DEPTH),
      .DEPTH(PAIRS * NUM_CLASSES)
  ) u_class (
      .clk    (clk),
      .wr_en  (class_wr_en),
      .wr_addr(class_wr_addr),
      .wr_data(class_wr_data),
      .rd_en  (stage_valid[LEVELS]),
      .rd_addr({stage_pair[LEVELS], stage_class[LEVELS]}),
      .rd_data(class_vector)
  );

  // Cycle time and reachable length of every pair
  logic [  CYCLE_W-1:0] pair_cycle[PAIRS];
  logic [GCL_LEN_W-1:0] pair_reach[PAIRS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_cycle[p] <= '0;
        pair_reach[p] <= GCL_LEN_W'(1);
      end
    end else if (pair_wr_en) begin
      pair_cycle[pair_wr_pair] <= pair_wr_cycle;
      pair_reach[pair_wr_pair] <= pair_wr_reach;
    end
  end

  // Find the gate bit and the run of equal bits
  logic                 gate_valid;
  logic [   META_W-1:0] gate_meta;
  logic [   PAIR_W-1:0] gate_pair;
  logic [GCL_IDX_W-1:0] gate_entry;
  logic [  CYCLE_W-1:0] gate_cycle;
  logic [GCL_IDX_W-1:0] gate_reach_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_valid <= 1'b0;
    end else begin
      gate_valid <= stage_valid[LEVELS];
    end
  end

  always_ff @(posedge clk) begin
    gate_meta <= stage_meta[LEVELS];
    gate_pair <= stage_pair[LEVELS];
    gate_entry <= resolved[LEVELS];
    gate_cycle <= pair_cycle[stage_pair[LEVELS]];
    gate_reach_last <= GCL_IDX_W'(pair_reach[stage_pair[LEVELS]] - 1'b1);
  end

  logic                 gate_bit;
  logic [GCL_DEPTH-1:0] reach_mask;
  logic [GCL_DEPTH-1:0] same_mask;

  always_comb begin
    gate_bit = class_vector[gate_entry];
    for (int i = 0; i < GCL_DEPTH; i++) reach_mask[i] = (GCL_IDX_W'(i) <= gate_reach_last);
    same_mask = (gate_bit ? class_vector : ~class_vector) & reach_mask;
  end

  logic                 run_valid;
  logic [   META_W-1:0] run_meta;
  logic [   PAIR_W-1:0] run_pair;
  logic [GCL_IDX_W-1:0] run_entry;
  logic [  CYCLE_W-1:0] run_cycle;
  logic [GCL_IDX_W-1:0] run_reach_last;
  logic                 run_gate;
  logic [GCL_DEPTH-1:0] run_same;
  logic [GCL_DEPTH-1:0] run_reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_valid <= 1'b0;
    end else begin
      run_valid <= gate_valid;
    end
  end

  always_ff @(posedge clk) begin
    run_meta <= gate_meta;
    run_pair <= gate_pair;
    run_entry <= gate_entry;
    run_cycle <= gate_cycle;
    run_reach_last <= gate_reach_last;
    run_gate <= gate_bit;
    run_same <= same_mask;
    run_reach <= reach_mask;
  end

  // Encode the run ends
  function automatic logic [GCL_IDX_W-1:0] lowest(input logic [GCL_DEPTH-1:0] bits);
    lowest = '0;
    for (int i = GCL_DEPTH - 1; i >= 0; i--) begin
      if (bits[i]) lowest = GCL_IDX_W'(i);
    end
  endfunction

  function automatic logic [GCL_IDX_W-1:0] highest(input logic [GCL_DEPTH-1:0] bits);
    highest = '0;
    for (int i = 0; i < GCL_DEPTH; i++) begin
      if (bits[i]) highest = GCL_IDX_W'(i);
    end
  endfunction

  logic [GCL_DEPTH-1:0] boundary;
  logic [GCL_DEPTH-1:0] above_entry;
  logic [GCL_DEPTH-1:0] below_entry;

  always_comb begin
    boundary = ~run_same & run_reach;
    for (int i = 0; i < GCL_DEPTH; i++) begin
      above_entry[i] = (GCL_IDX_W'(i) > run_entry);
      below_entry[i] = (GCL_IDX_W'(i) < run_entry);
    end
  end

  logic                 edge_valid;
  logic [   META_W-1:0] edge_meta;
  logic [   PAIR_W-1:0] edge_pair;
  logic [GCL_IDX_W-1:0] edge_entry;
  logic [  CYCLE_W-1:0] edge_cycle;
  logic                 edge_gate;
  logic                 edge_whole;
  logic                 edge_end_near;
  logic [GCL_IDX_W-1:0] edge_end_near_index;
  logic [GCL_IDX_W-1:0] edge_end_wrap_index;
  logic                 edge_start_near;
  logic [GCL_IDX_W-1:0] edge_start_near_index;
  logic [GCL_IDX_W-1:0] edge_start_wrap_index;
  logic                 edge_head_same;
  logic                 edge_tail_same;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_valid <= 1'b0;
    end else begin
      edge_valid <= run_valid;
    end
  end

  always_ff @(posedge clk) begin
    edge_meta <= run_meta;
    edge_pair <= run_pair;
    edge_entry <= run_entry;
    edge_cycle <= run_cycle;
    edge_gate <= run_gate;
    edge_whole <= (boundary == '0);
    edge_end_near <= |(boundary & above_entry);
    edge_end_near_index <= lowest(boundary & above_entry);
    edge_end_wrap_index <= lowest(boundary);
    edge_start_near <= |(boundary & below_entry);
    edge_start_near_index <= highest(boundary & below_entry) + 1'b1;
    edge_start_wrap_index <= highest(boundary) + 1'b1;
    edge_head_same <= run_same[0];
    edge_tail_same <= run_same[run_reach_last];
  end

  // Pick the run ends and read their offsets
  logic                 pick_valid;
  logic [   META_W-1:0] pick_meta;
  logic [GCL_IDX_W-1:0] pick_entry;
  logic [  CYCLE_W-1:0] pick_cycle;
  logic                 pick_gate;
  logic                 pick_whole;
  logic                 pick_start_back;
  logic                 pick_start_offset;
  logic                 pick_end_wrap;
  logic                 pick_end_offset;
  logic [GCL_IDX_W-1:0] start_index;
  logic [GCL_IDX_W-1:0] end_index;

  always_comb begin
    if (edge_start_near) begin
      start_index = edge_start_near_index;
    end else if (edge_tail_same) begin
      start_index = edge_start_wrap_index;
    end else begin
      start_index = '0;
    end
    end_index = edge_end_near ? edge_end_near_index : edge_end_wrap_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= edge_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_meta <= edge_meta;
    pick_entry <= edge_entry;
    pick_cycle <= edge_cycle;
    pick_gate <= edge_gate;
    pick_whole <= edge_whole;
    pick_start_back <= !edge_whole && !edge_start_near && edge_tail_same;
    pick_start_offset <= !edge_whole && (edge_start_near || !edge_tail_same);
    pick_end_wrap <= !edge_whole && !edge_end_near && edge_head_same;
    pick_end_offset <= !edge_whole && edge_end_near;
  end

  // Write the offsets a cycle late, each beside its run end placed in the
  // previous cycle (start copy) or the next one (end copy). The read then
  // only selects, because a sum after the macros' row select missed the clock.
  localparam int unsigned PLACED_W = WINDOW_W + CYCLE_W;

  logic                        placed_wr_en;
  logic [PAIR_W+GCL_IDX_W-1:0] placed_wr_addr;
  logic [         CYCLE_W-1:0] placed_wr_offset;
  logic [         CYCLE_W-1:0] placed_wr_cycle;
  logic [        WINDOW_W-1:0] offset_before;
  logic [        WINDOW_W-1:0] offset_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed_wr_en <= 1'b0;
    end else begin
      placed_wr_en <= offset_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    placed_wr_addr   <= offset_wr_addr;
    placed_wr_offset <= offset_wr_data;
    placed_wr_cycle  <= offset_wr_cycle;
  end

  assign offset_before = WINDOW_W'(placed_wr_offset) - WINDOW_W'(placed_wr_cycle);
  assign offset_after  = WINDOW_W'(placed_wr_offset) + WINDOW_W'(placed_wr_cycle);

  // Two copies of the offsets, so both run ends are read in one cycle
  logic [WINDOW_W-1:0] start_before;
  logic [ CYCLE_W-1:0] start_offset;
  logic [WINDOW_W-1:0] end_after;
  logic [ CYCLE_W-1:0] end_offset;

  ets_ram_1r1w #(
      .WIDTH(PLACED_W),
      .DEPTH(PAIRS * GCL_DEPTH)
  ) u_offset_start (
      .clk    (clk),
      .wr_en  (placed_wr_en),
      .wr_addr(placed_wr_addr),
      .wr_data({offset_before, placed_wr_offset}),
      .rd_en  (edge_valid),
      .rd_addr({edge_pair, start_index}),
      .rd_data({start_before, start_offset})
  );

  ets_ram_1r1w #(
      .WIDTH(PLACED_W),
      .DEPTH(PAIRS * GCL_DEPTH)
  ) u_offset_end (
      .clk    (clk),
      .wr_en  (placed_wr_en),
      .wr_addr(placed_wr_addr),
      .wr_data({offset_after, placed_wr_offset}),
      .rd_en  (edge_valid),
      .rd_addr({edge_pair, end_index}),
      .rd_data({end_after, end_offset})
  );

  // Place the window in the query's cycle
  logic [WINDOW_W-1:0] open_time;
  logic [WINDOW_W-1:0] close_time;

  always_comb begin
    if (pick_start_back) begin
      open_time = start_before;
    end else if (pick_start_offset) begin
      open_time = WINDOW_W'(start_offset);
    end else begin
      open_time = '0;
    end
    if (pick_end_wrap) begin
      close_time = end_after;
    end else if (pick_end_offset) begin
      close_time = WINDOW_W'(end_offset);
    end else begin
      close_time = WINDOW_W'(pick_cycle);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= pick_valid;
    end
  end

  // Hold the results inverted, so that each flop's inverting output drives
  // its port with no inverter after it. The gate bit and the kind's low bit
  // carry one flag in opposite senses, and keep holds their flops apart, so
  // that each port gets a flop of its own.
  logic [                  META_W-1:0] meta_n;
  logic [               GCL_IDX_W-1:0] entry_n;
  (* keep *)
  logic                                gate_n;
  (* keep *)
  logic [$bits(ets_window_kind_e)-1:0] kind_n;
  logic [                WINDOW_W-1:0] open_n;
  logic [                WINDOW_W-1:0] close_n;

  assign out_meta  = ~meta_n;
  assign out_entry = ~entry_n;
  assign out_gate  = !gate_n;
  assign out_kind  = ets_window_kind_e'(~kind_n);
  assign out_open  = ~open_n;
  assign out_close = ~close_n;

  always_ff @(posedge clk) begin
    meta_n  <= ~pick_meta;
    entry_n <= ~pick_entry;
    gate_n  <= !pick_gate;
    if (!pick_gate) begin
      kind_n <= ~WIN_CLOSED;
    end else begin
      kind_n <= pick_whole ? ~WIN_ALWAYS_OPEN : ~WIN_OPEN;
    end
    open_n  <= ~open_time;
    close_n <= ~close_time;
  end

endmodule
