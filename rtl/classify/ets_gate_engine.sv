// Gate engine

module ets_gate_engine
  import ets_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           ets_time_if.user                     time_in,
           ets_cfg_if.gate                      cfg,
           ets_phase_if.control                 ph,
           ets_gate_if.gate                     gt,
    input  ets_key_t                            watermark   [NUM_PORTS],
    input  ets_port_state_e                     port_state  [NUM_PORTS],
    input  logic                [NUM_BANKS-1:0] inflight    [NUM_PORTS],
    output ets_window_kind_e                    switch_kind [NUM_PORTS][NUM_CLASSES],
    output logic                [      REM_W:0] switch_close[NUM_PORTS][NUM_CLASSES]
);

  localparam int unsigned PAIR_W = PORT_W + 1;
  localparam int unsigned PAIRS = NUM_PORTS * NUM_BANKS;
  localparam int unsigned TAG_W = gt.TAG_W;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned META_W = SOURCE_W + TAG_W;
  localparam logic [SOURCE_W-1:0] SOURCE_FIRST = 2'd0;
  localparam logic [SOURCE_W-1:0] SOURCE_LAST = 2'd1;
  localparam logic [SOURCE_W-1:0] SOURCE_CONTROL = 2'd2;

  // Host lists, written into the admin bank of the port
  logic [        NUM_PORTS-1:0] admin_bank;
  logic                         raw_rd_en;
  logic [ PAIR_W+GCL_IDX_W-1:0] raw_rd_addr;
  logic [GATE_W+INTERVAL_W-1:0] raw_rd_data;

  ets_ram_1r1w #(
      .WIDTH(GATE_W + INTERVAL_W),
      .DEPTH(PAIRS * GCL_DEPTH)
  ) u_list (
      .clk    (clk),
      .wr_en  (cfg.gcl_write),
      .wr_addr({cfg.gcl_port, admin_bank[cfg.gcl_port], cfg.gcl_index}),
      .wr_data({cfg.gcl_gates, cfg.gcl_interval}),
      .rd_en  (raw_rd_en),
      .rd_addr(raw_rd_addr),
      .rd_data(raw_rd_data)
  );

  // Preprocessing
  logic                        prep_start;
  logic                        prep_abort;
  logic [          PAIR_W-1:0] prep_pair;
  logic [       GCL_LEN_W-1:0] prep_length;
  logic [         CYCLE_W-1:0] prep_cycle;
  logic                        prep_busy;
  logic                        prep_done;
  logic [       GCL_IDX_W-1:0] level_wr_en;
  logic [PAIR_W+GCL_IDX_W-1:0] level_wr_addr;
  logic [         CYCLE_W-1:0] level_wr_data;
  logic                        offset_wr_en;
  logic [PAIR_W+GCL_IDX_W-1:0] offset_wr_addr;
  logic [         CYCLE_W-1:0] offset_wr_data;
  logic                        class_wr_en;
  logic [  PAIR_W+CLASS_W-1:0] class_wr_addr;
  logic [       GCL_DEPTH-1:0] class_wr_data;
  logic                        pair_wr_en;
  logic [          PAIR_W-1:0] pair_wr_pair;
  logic [         CYCLE_W-1:0] pair_wr_cycle;
  logic [       GCL_LEN_W-1:0] pair_wr_reach;

  ets_gate_prep #(
      .PAIR_W(PAIR_W)
  ) u_prep (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (prep_start),
      .abort         (prep_abort),
      .start_pair    (prep_pair),
      .start_length  (prep_length),
      .start_cycle   (prep_cycle),
      .busy          (prep_busy),
      .done          (prep_done),
      .raw_rd_en     (raw_rd_en),
      .raw_rd_addr   (raw_rd_addr),
      .raw_rd_data   (raw_rd_data),
      .level_wr_en   (level_wr_en),
      .level_wr_addr (level_wr_addr),
      .level_wr_data (level_wr_data),
      .offset_wr_en  (offset_wr_en),
      .offset_wr_addr(offset_wr_addr),
      .offset_wr_data(offset_wr_data),
      .class_wr_en   (class_wr_en),
      .class_wr_addr (class_wr_addr),
      .class_wr_data (class_wr_data),
      .pair_wr_en    (pair_wr_en),
      .pair_wr_pair  (pair_wr_pair),
      .pair_wr_cycle (pair_wr_cycle),
      .pair_wr_reach (pair_wr_reach)
  );

  // Lookup select: first bit, then last bit, then the controller
  logic               search_valid;
  logic               search_ready;
  logic [ PAIR_W-1:0] search_pair;
  logic [CLASS_W-1:0] search_class;
  logic [CYCLE_W-1:0] search_point;
  logic               in_valid;
  logic [ META_W-1:0] in_meta;
  logic [ PAIR_W-1:0] in_pair;
  logic [CLASS_W-1:0] in_class;
  logic [CYCLE_W-1:0] in_point;

  // A last-bit lookup that meets a first-bit lookup waits in a one-entry
  // buffer. last_ready comes from a flop, so no input reaches it through logic.
  logic               held_valid;
  logic               held_next;
  logic               last_ready_q;
  logic               last_take;
  logic               last_enter;
  logic [ META_W-1:0] held_meta;
  logic [ PAIR_W-1:0] held_pair;
  logic [CLASS_W-1:0] held_class;
  logic [CYCLE_W-1:0] held_point;

  assign gt.last_ready = last_ready_q;
  assign last_take = gt.last_valid && last_ready_q;
  assign last_enter = !gt.first_valid && (held_valid || last_take);
  assign search_ready = !gt.first_valid && !held_valid && !last_take;

  always_comb begin
    held_next = held_valid;
    if (held_valid && !gt.first_valid) held_next = 1'b0;
    if (last_take && gt.first_valid) held_next = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid   <= 1'b0;
      last_ready_q <= 1'b0;
    end else begin
      held_valid   <= held_next;
      last_ready_q <= !held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (last_take && gt.first_valid) begin
      held_meta  <= {SOURCE_LAST, gt.last_tag};
      held_pair  <= {gt.last_port, gt.last_bank};
      held_class <= gt.last_class;
      held_point <= CYCLE_W'(gt.last_remainder >> ELAPSED_FRAC_W);
    end
  end

  always_comb begin
    in_valid = gt.first_valid || last_enter || search_valid;
    if (gt.first_valid) begin
      in_meta  = {SOURCE_FIRST, gt.first_tag};
      in_pair  = {gt.first_port, gt.first_bank};
      in_class = gt.first_class;
      in_point = CYCLE_W'(gt.first_remainder >> ELAPSED_FRAC_W);
    end else if (held_valid) begin
      in_meta  = held_meta;
      in_pair  = held_pair;
      in_class = held_class;
      in_point = held_point;
    end else if (last_take) begin
      in_meta  = {SOURCE_LAST, gt.last_tag};
      in_pair  = {gt.last_port, gt.last_bank};
      in_class = gt.last_class;
      in_point = CYCLE_W'(gt.last_remainder >> ELAPSED_FRAC_W);
    end else begin
      in_meta  = {SOURCE_CONTROL, TAG_W'(search_class)};
      in_pair  = search_pair;
      in_class = search_class;
      in_point = search_point;
    end
  end

  // Search
  logic                             out_valid;
  logic             [   META_W-1:0] out_meta;
  logic             [GCL_IDX_W-1:0] out_entry;
  logic                             out_gate;
  ets_window_kind_e                 out_kind;
  logic             [ WINDOW_W-1:0] out_open;
  logic             [ WINDOW_W-1:0] out_close;

  ets_gate_search #(
      .META_W(META_W),
      .PAIR_W(PAIR_W)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_meta        (in_meta),
      .in_pair        (in_pair),
      .in_class       (in_class),
      .in_point       (in_point),
      .level_wr_en    (level_wr_en),
      .level_wr_addr  (level_wr_addr),
      .level_wr_data  (level_wr_data),
      .offset_wr_en   (offset_wr_en),
      .offset_wr_addr (offset_wr_addr),
      .offset_wr_data (offset_wr_data),
      .offset_wr_cycle(prep_cycle),
      .class_wr_en    (class_wr_en),
      .class_wr_addr  (class_wr_addr),
      .class_wr_data  (class_wr_data),
      .pair_wr_en     (pair_wr_en),
      .pair_wr_pair   (pair_wr_pair),
      .pair_wr_cycle  (pair_wr_cycle),
      .pair_wr_reach  (pair_wr_reach),
      .out_valid      (out_valid),
      .out_meta       (out_meta),
      .out_entry      (out_entry),
      .out_gate       (out_gate),
      .out_kind       (out_kind),
      .out_open       (out_open),
      .out_close      (out_close)
  );

  logic [SOURCE_W-1:0] out_source;

  assign out_source = out_meta[META_W-1-:SOURCE_W];
  assign gt.result_valid = out_valid && (out_source != SOURCE_CONTROL);
  assign gt.result_last = (out_source == SOURCE_LAST);
  assign gt.result_tag = out_meta[TAG_W-1:0];
  assign gt.result_entry = out_entry;
  assign gt.result_gate = out_gate;
  assign gt.result_kind = out_kind;
  assign gt.result_open = out_open;
  assign gt.result_close = out_close;

  // Schedule controller
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the remainder of a control query is needed, and the controller takes
  // the time before a step from its own copy of the master time
  logic        [QUOT_W-1:0] unused_quotient;
  ets_offset_t              unused_step_offset;
  logic                     unused_second;
  logic                     unused_prep_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_quotient = ph.ctl_quotient;
  assign unused_step_offset = time_in.step_offset;
  assign unused_second = time_in.second;
  assign unused_prep_busy = prep_busy;

  ets_gate_control #(
      .PAIR_W(PAIR_W)
  ) u_control (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (time_in.now),
      .step               (time_in.step),
      .sched              (cfg.sched),
      .sched_commit       (cfg.sched_commit),
      .sched_status       (cfg.sched_status),
      .sched_event        (cfg.sched_event),
      .watermark          (watermark),
      .port_state         (port_state),
      .inflight           (inflight),
      .view               (gt.view),
      .admin_bank         (admin_bank),
      .switch_kind        (switch_kind),
      .switch_close       (switch_close),
      .prep_start         (prep_start),
      .prep_abort         (prep_abort),
      .prep_pair          (prep_pair),
      .prep_length        (prep_length),
      .prep_cycle         (prep_cycle),
      .prep_done          (prep_done),
      .ctl_valid          (ph.ctl_valid),
      .ctl_ready          (ph.ctl_ready),
      .ctl_port           (ph.ctl_port),
      .ctl_bank           (ph.ctl_bank),
      .ctl_elapsed        (ph.ctl_elapsed),
      .ctl_result_valid   (ph.ctl_result_valid),
      .ctl_remainder      (ph.ctl_remainder),
      .load_valid         (ph.load_valid),
      .load_ready         (ph.load_ready),
      .load_port          (ph.load_port),
      .load_bank          (ph.load_bank),
      .load_cycle         (ph.load_cycle),
      .load_done          (ph.load_done),
      .search_valid       (search_valid),
      .search_ready       (search_ready),
      .search_pair        (search_pair),
      .search_class       (search_class),
      .search_point       (search_point),
      .search_result_valid(out_valid && (out_source == SOURCE_CONTROL)),
      .search_result_class(out_meta[CLASS_W-1:0]),
      .search_result_kind (out_kind),
      .search_result_close(out_close)
  );

endmodule
