// Test plan cover points

// The monitors keep per-word state in blocking assignments, as testbench processes
/* verilator lint_off BLKSEQ */

module ets_tb_cover
  import ets_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic [NUM_PORTS-1:0] rx_clk,
    input logic [NUM_PORTS-1:0] rx_rst_n,
    input logic [NUM_PORTS-1:0] rx_valid,
    input logic [NUM_PORTS-1:0][XGMII_W-1:0] rx_data,
    input logic [NUM_PORTS-1:0][XGMII_CTRL_W-1:0] rx_ctrl,
    input logic pps_in,
    input logic pps_out,
    input logic irq,
    input logic [NUM_PORTS-1:0] alarm,
    input int jabber_limit,
    ets_tb_axil_if axil,
    ets_tb_axi_if axi
);
  localparam int LANES = XGMII_W / 8;
  localparam int CLOCK_STOP_CYCLES = 2000;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam int PREAMBLE_BYTES = 8;

  // Events seen on any tap, each bit sticky for the rest of the run
  typedef enum int {
    TAP_FRAME_10G,
    TAP_FRAME_1G,
    TAP_LENGTH_64,
    TAP_LENGTH_65,
    TAP_LENGTH_127,
    TAP_LENGTH_128,
    TAP_LENGTH_129,
    TAP_LENGTH_256,
    TAP_LENGTH_512,
    TAP_LENGTH_1518,
    TAP_JUMBO_10G,
    TAP_JUMBO_1G,
    TAP_RUNT,
    TAP_JABBER,
    TAP_CODE_ERROR,
    TAP_NO_TERMINATE,
    TAP_RESET_IN_FRAME,
    TAP_WORD_AFTER_RESET,
    TAP_EVENTS
  } tap_event_e;

  logic [NUM_PORTS-1:0][TAP_EVENTS-1:0] tap_seen;
  logic [NUM_PORTS-1:0][LANES-1:0] sfd_lane_seen;
  logic [NUM_PORTS-1:0][LANES-1:0] last_lane_10g_seen;
  logic [NUM_PORTS-1:0][LANES-1:0] last_lane_1g_seen;
  logic [NUM_PORTS-1:0] frame_seen;
  logic [TAP_EVENTS-1:0] tap_any;
  logic [TAP_EVENTS-1:0] tap_any_before;
  logic [TAP_EVENTS-1:0] tap_first;
  logic [LANES-1:0] last_lane_10g_any;
  logic [LANES-1:0] last_lane_1g_any;

  // Follow every tap in its own clock domain
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tap
    bit in_frame;
    bit slow;
    bit reset_before;
    longint unsigned position;
    longint unsigned start_position;
    bit [TAP_EVENTS-1:0] seen;
    bit [LANES-1:0] sfd_lane;
    bit [LANES-1:0] last_lane_10g;
    bit [LANES-1:0] last_lane_1g;
    bit frame;

    assign tap_seen[p] = seen;
    assign sfd_lane_seen[p] = sfd_lane;
    assign last_lane_10g_seen[p] = last_lane_10g;
    assign last_lane_1g_seen[p] = last_lane_1g;
    assign frame_seen[p] = frame;

    always @(posedge rx_clk[p]) begin
      automatic longint unsigned length;

      // Mark a frame cut by a reset of the receive domain
      if (rx_rst_n[p] !== 1'b1) begin
        if (in_frame) seen[TAP_RESET_IN_FRAME] = 1'b1;
        in_frame = 0;
        reset_before = 1;
      end else begin
        if (reset_before && rx_valid[p] === 1'b1) seen[TAP_WORD_AFTER_RESET] = 1'b1;
        reset_before = 0;
        if (rx_valid[p] !== 1'b1) begin
          if (in_frame) slow = 1;
        end else begin

          // Walk the lanes in byte order
          for (int lane = 0; lane < LANES; lane++) begin
            if (rx_ctrl[p][lane] === 1'b1) begin
              case (rx_data[p][8*lane+:8])
                XGMII_START: begin
                  if (in_frame) seen[TAP_NO_TERMINATE] = 1'b1;
                  in_frame = 1;
                  slow = 0;
                  start_position = position + lane;
                  sfd_lane[(lane+PREAMBLE_BYTES-1)%LANES] = 1'b1;
                end
                XGMII_TERMINATE:
                if (in_frame) begin
                  in_frame = 0;
                  length = position + lane - start_position - PREAMBLE_BYTES;
                  frame = 1'b1;
                  if (slow) begin
                    seen[TAP_FRAME_1G] = 1'b1;
                    last_lane_1g[(lane+LANES-1)%LANES] = 1'b1;
                    if (length > 1518 && length <= jabber_limit) seen[TAP_JUMBO_1G] = 1'b1;
                  end else begin
                    seen[TAP_FRAME_10G] = 1'b1;
                    last_lane_10g[(lane+LANES-1)%LANES] = 1'b1;
                    if (length > 1518 && length <= jabber_limit) seen[TAP_JUMBO_10G] = 1'b1;
                  end
                  case (length)
                    64: seen[TAP_LENGTH_64] = 1'b1;
                    65: seen[TAP_LENGTH_65] = 1'b1;
                    127: seen[TAP_LENGTH_127] = 1'b1;
                    128: seen[TAP_LENGTH_128] = 1'b1;
                    129: seen[TAP_LENGTH_129] = 1'b1;
                    256: seen[TAP_LENGTH_256] = 1'b1;
                    512: seen[TAP_LENGTH_512] = 1'b1;
                    1518: seen[TAP_LENGTH_1518] = 1'b1;
                    default: ;
                  endcase
                  if (length < 64) seen[TAP_RUNT] = 1'b1;
                  if (length > jabber_limit) seen[TAP_JABBER] = 1'b1;
                end
                XGMII_ERROR: if (in_frame) seen[TAP_CODE_ERROR] = 1'b1;
                default: ;
              endcase
            end
          end
          position += LANES;
        end
      end
    end
  end

  // Combine the taps
  always_comb begin
    tap_any = '0;
    last_lane_10g_any = '0;
    last_lane_1g_any = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      tap_any |= tap_seen[p];
      last_lane_10g_any |= last_lane_10g_seen[p];
      last_lane_1g_any |= last_lane_1g_seen[p];
    end
  end

  // Cover every record that a ring reader hands over
  bit epoch_top;

  function automatic void note_record(logic [255:0] first);
    ets_capture_hdr_t header = ets_capture_hdr_t'(first);
    ets_rec_word0_t word0 = header.word0;
    bit capture = word0.rec_type == REC_CAPTURE;
    bit keyed = capture || word0.rec_type == REC_STEP;

    c_record_capture : cover (capture);
    c_record_violation : cover (word0.rec_type == REC_VIOLATION);
    c_record_step : cover (word0.rec_type == REC_STEP);
    c_record_pad : cover (word0.rec_type == REC_PAD);
    c_record_drops : cover (capture && header.drops != 0);
    c_record_discontinuity : cover (capture && word0.discontinuity);
    c_record_truncated : cover (capture && word0.truncated);
    c_record_whole : cover (capture && !word0.truncated);
    c_error_crc : cover (capture && word0.errors.crc);
    c_error_runt : cover (capture && word0.errors.runt);
    c_error_jabber : cover (capture && word0.errors.jabber);
    c_error_code : cover (capture && word0.errors.code);
    c_error_no_sfd : cover (capture && word0.errors.no_sfd);
    c_kind_gate_closed : cover (capture && header.kinds.gate_closed);
    c_kind_guard : cover (capture && header.kinds.guard);
    c_kind_stream_early : cover (capture && header.kinds.stream_early);
    c_kind_stream_late : cover (capture && header.kinds.stream_late);
    c_kind_xtap_latency : cover (capture && header.kinds.xtap_latency);
    c_kind_xtap_timeout : cover (word0.rec_type == REC_VIOLATION && header.kinds.xtap_timeout);
    c_kind_frame_error : cover (capture && header.kinds.frame_error);
    c_stream_hit : cover (capture && header.stream_hit);
    c_unscheduled : cover (capture && header.unscheduled);
    c_tags_0 : cover (capture && header.tags == 2'd0);
    c_tags_1 : cover (capture && header.tags == 2'd1);
    c_tags_2 : cover (capture && header.tags == 2'd2);
    c_ptp : cover (capture && header.ptp);
    c_new_epoch : cover (keyed && word0.epoch != 0);
    c_epoch_wrap : cover (keyed && word0.epoch == 0 && epoch_top);

    if (keyed && word0.epoch == {EPOCH_W{1'b1}}) epoch_top = 1;
  endfunction

  // Take the records every cycle and once more at the end, because a test
  // can finish in the cycle in which it drains a ring
  always @(posedge core_clk) begin
    foreach (ets_tb_pkg::cover_records[i]) note_record(ets_tb_pkg::cover_records[i]);
    ets_tb_pkg::cover_records.delete();
  end

  final begin
    foreach (ets_tb_pkg::cover_records[i]) note_record(ets_tb_pkg::cover_records[i]);
  end

  // Find the cycle in which each sticky event first shows
  always @(posedge core_clk) begin
    tap_any_before <= tap_any;
  end
  assign tap_first = tap_any & ~tap_any_before;

  // Cover the traffic on the taps
  c_frame_10g : cover property (@(posedge core_clk) tap_first[TAP_FRAME_10G]);
  c_frame_1g : cover property (@(posedge core_clk) tap_first[TAP_FRAME_1G]);
  c_length_64 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_64]);
  c_length_65 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_65]);
  c_length_127 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_127]);
  c_length_128 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_128]);
  c_length_129 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_129]);
  c_length_256 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_256]);
  c_length_512 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_512]);
  c_length_1518 : cover property (@(posedge core_clk) tap_first[TAP_LENGTH_1518]);
  c_jumbo_10g : cover property (@(posedge core_clk) tap_first[TAP_JUMBO_10G]);
  c_jumbo_1g : cover property (@(posedge core_clk) tap_first[TAP_JUMBO_1G]);
  c_runt : cover property (@(posedge core_clk) tap_first[TAP_RUNT]);
  c_jabber : cover property (@(posedge core_clk) tap_first[TAP_JABBER]);
  c_code_error : cover property (@(posedge core_clk) tap_first[TAP_CODE_ERROR]);
  c_no_terminate : cover property (@(posedge core_clk) tap_first[TAP_NO_TERMINATE]);
  c_rx_reset_in_frame : cover property (@(posedge core_clk) tap_first[TAP_RESET_IN_FRAME]);
  c_rx_word_after_reset : cover property (@(posedge core_clk) tap_first[TAP_WORD_AFTER_RESET]);

  // Cover the last byte in every lane at each rate
  ets_tb_cover_lanes #(
      .INDEX(NUM_PORTS)
  ) u_last_10g (
      .clk (core_clk),
      .seen(last_lane_10g_any)
  );

  ets_tb_cover_lanes #(
      .INDEX(NUM_PORTS + 1)
  ) u_last_1g (
      .clk (core_clk),
      .seen(last_lane_1g_any)
  );

  // Cover every port, its alarm and every SFD lane on it
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    ets_tb_cover_port #(
        .PORT(p)
    ) u_port (
        .clk(core_clk),
        .frame_seen(frame_seen[p]),
        .alarm(alarm[p])
    );

    ets_tb_cover_lanes #(
        .INDEX(p)
    ) u_sfd (
        .clk (core_clk),
        .seen(sfd_lane_seen[p])
    );
  end

  // Follow the host bus, the write bursts and the receive clocks
  logic core_rst_n_before;
  logic axil_awvalid_before;
  logic axil_wvalid_before;
  logic irq_before;
  logic pps_in_before;
  logic pps_out_before;
  int outstanding;
  logic [NUM_PORTS-1:0] rx_clk_before;
  int rx_clk_idle[NUM_PORTS];
  logic rx_clock_stopped;

  always @(posedge core_clk) begin
    core_rst_n_before <= core_rst_n;
    axil_awvalid_before <= axil.awvalid;
    axil_wvalid_before <= axil.wvalid;
    irq_before <= irq;
    pps_in_before <= pps_in;
    pps_out_before <= pps_out;
    if (core_rst_n !== 1'b1) outstanding <= 0;
    else
      outstanding <= outstanding + int'(axi.awvalid === 1'b1 && axi.awready === 1'b1)
          - int'(axi.bvalid === 1'b1 && axi.bready === 1'b1);
    rx_clk_before <= rx_clk;
    rx_clock_stopped <= 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_clk_idle[p] <= rx_clk[p] !== rx_clk_before[p] ? 0 : rx_clk_idle[p] + 1;
      if (rx_clk_idle[p] == CLOCK_STOP_CYCLES) rx_clock_stopped <= 1'b1;
    end
  end

  // Cover the host bus
  c_axil_aw_first : cover property (@(posedge core_clk)
    axil.awvalid === 1'b1 && !axil_awvalid_before && axil.wvalid !== 1'b1);
  c_axil_w_first : cover property (@(posedge core_clk)
    axil.wvalid === 1'b1 && !axil_wvalid_before && axil.awvalid !== 1'b1);
  c_axil_together : cover property (@(posedge core_clk)
    axil.awvalid === 1'b1 && axil.wvalid === 1'b1 && !axil_awvalid_before && !axil_wvalid_before);
  c_axil_after_core_reset : cover property (@(posedge core_clk)
    core_rst_n === 1'b1 && core_rst_n_before === 1'b0 && (axil.arvalid === 1'b1 || axil.awvalid === 1'b1));

  // Cover the write bursts and their responses
  c_bursts_outstanding_16 : cover property (@(posedge core_clk) outstanding == MAX_OUTSTANDING);
  c_core_reset_bursts_outstanding : cover property (@(posedge core_clk)
    core_rst_n !== 1'b1 && core_rst_n_before === 1'b1 && outstanding > 0);
  c_bresp_slverr : cover property (@(posedge core_clk)
    axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bresp === 2'b10);
  c_bresp_decerr : cover property (@(posedge core_clk)
    axi.bvalid === 1'b1 && axi.bready === 1'b1 && axi.bresp === 2'b11);

  // Cover the interrupt, the pulses and a stopped receive clock
  c_irq : cover property (@(posedge core_clk) irq === 1'b1 && irq_before === 1'b0);
  c_pps_in : cover property (@(posedge core_clk) pps_in === 1'b1 && pps_in_before === 1'b0);
  c_pps_out : cover property (@(posedge core_clk) pps_out === 1'b1 && pps_out_before === 1'b0);
  c_rx_clock_stop : cover property (@(posedge core_clk) rx_clock_stopped);

endmodule
