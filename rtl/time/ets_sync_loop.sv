// Core side of a port synchronizer

module ets_sync_loop
  import ets_pkg::*;
#(
    parameter int unsigned GEN_W = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
           ets_time_if.user               master,
    input  logic            [ INCR_W-1:0] rx_incr,
    input  ets_sync_cfg_t                 sync_cfg,
    input  logic                          rx_rst_n_capture,
    input  logic                          rx_beat,
    input  logic                          link_ready,
    input  logic                          sample_valid,
    input  ets_key_t                      sample_key,
    input  logic            [  GEN_W-1:0] sample_gen,
    output logic                          msg_send,
    output logic                          msg_adjust,
    output logic            [EPOCH_W-1:0] msg_epoch,
    output logic            [  GEN_W-1:0] msg_gen,
    output ets_offset_t                   msg_offset,
    output logic            [ INCR_W-1:0] msg_incr,
    input  logic                          msg_busy,
    output logic                          locked,
    output logic                          synced
);

  localparam int unsigned ERR_W = 32;
  localparam int unsigned SMALL_NS_W = 14;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned ACC_GUARD_W = 8;
  localparam int unsigned WIDE_W = ERR_W + 24;
  localparam int unsigned CORR_W = 32;
  localparam int unsigned ARM_CYCLES = 4;
  localparam int unsigned WATCHDOG = 8;
  localparam int unsigned ADJUST_GAP = 128;
  localparam int unsigned ACQ_KP_DROP = 2;
  localparam int unsigned ACQ_KI_DROP = 4;
  localparam int unsigned ADD_LATENCY = 3;
  localparam int unsigned LOW_W = ACC_W / 2;

  // A running receive clock changes the beat every 3.4 core cycles, and
  // the synchronizer adds one more, so 8 still cycles (15 ns) mean it has
  // stopped. Samples come every 1,024 ns of slave time, at most about
  // 610 cycles apart even at the loop's widest rate and after an adjust,
  // so 1,024 cycles (1.92 us) without one mean the slave has stopped
  // sending.
  localparam int unsigned STOP_CYCLES = 8;
  localparam int unsigned SAMPLE_TIMEOUT = 1024;

  // Limit the integrator and phase term, well above 100 ppm of 6.4 ns
  localparam logic signed [ACC_W-1:0] ACC_LIMIT = ACC_W'(64'sd1 <<< 34);
  localparam logic signed [ACC_W-1:0] INC_LIMIT = ACC_W'(64'sd1 <<< 34);
  localparam logic signed [CORR_W-1:0] PHASE_LIMIT = CORR_W'(64'sd1 <<< 28);

  typedef enum logic [1:0] {
    ACT_NONE    = 2'd0,
    ACT_DISCARD = 2'd1,
    ACT_JAM     = 2'd2,
    ACT_TRACK   = 2'd3
  } action_e;

  // Watch the receive domain reset
  logic rx_down;
  logic rx_alive;

  ets_sync_bit u_rx_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_rst_n_capture),
      .q    (rx_alive)
  );

  // Treat the receive side as down from the capturing flop of its reset, which
  // comes early enough to mask the toggle reset, until the bus has flushed
  // both halves
  assign rx_down = ~rx_alive | ~link_ready;

  // Arm after a reset of the receive side
  logic [$clog2(ARM_CYCLES+1)-1:0] arm_count;
  logic                            armed;
  logic                            qualify_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_count <= '0;
      qualify_q <= 1'b0;
    end else begin
      if (rx_down) begin
        arm_count <= '0;
      end else if (!armed) begin
        arm_count <= arm_count + 1'b1;
      end
      qualify_q <= armed & ~rx_down;
    end
  end

  assign armed = arm_count == ($clog2(ARM_CYCLES + 1))'(ARM_CYCLES);

  // Watch the receive clock through its beat
  logic                             beat_sync;
  logic                             beat_prev;
  logic [$clog2(STOP_CYCLES+1)-1:0] still_count;
  logic                             rx_stopped;

  ets_sync_bit u_beat_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_beat),
      .q    (beat_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_prev   <= 1'b0;
      still_count <= '0;
    end else begin
      beat_prev <= beat_sync;
      if (beat_sync != beat_prev) begin
        still_count <= '0;
      end else if (!rx_stopped) begin
        still_count <= still_count + 1'b1;
      end
    end
  end

  assign rx_stopped = still_count == ($clog2(STOP_CYCLES + 1))'(STOP_CYCLES);

  // Pair the sample with master time at its capture
  // The crossing presents the sample one cycle after it captured it, so the
  // sample pairs with the master time and the arming of the cycle before.
  // The calibration counts on this timing: the capture comes two
  // synchronizer stages after the toggle of the receive side.
  logic                 c1_valid;
  ets_key_t             c1_master;
  ets_key_t             c1_slave;
  logic     [GEN_W-1:0] c1_gen;

  // Keep this copy of master time in the port. Synthesis of the whole
  // would otherwise join the equal copies of all ports and of the time base
  // into one register that drives every port's subtractors across the die.
  (* keep *)ets_key_t             master_before;

  always_ff @(posedge clk) begin
    master_before <= master.now;
  end

  assign c1_valid  = sample_valid & qualify_q;
  assign c1_master = master_before;
  assign c1_slave  = sample_key;
  assign c1_gen    = sample_gen;

  // Spoil a pair when the master steps after pairing
  logic [ADD_LATENCY+4:0] spoiled;

  // Spoil it too when the receive clock stops, because a jam from a pair of
  // before the stop would be stale when the clock runs again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spoiled <= '0;
    end else begin
      spoiled <= {spoiled[ADD_LATENCY+3:0], 1'b0} | {(ADD_LATENCY + 5) {master.step | rx_stopped}};
    end
  end

  // Subtract both ways and keep the one that does not underflow
  ets_offset_t              slave_as_offset;
  ets_offset_t              master_as_offset;
  logic                     ahead_valid;
  logic                     behind_valid;
  logic        [ SEC_W-1:0] ahead_sec;
  logic        [  NS_W-1:0] ahead_ns;
  logic        [FRAC_W-1:0] ahead_frac;
  logic                     ahead_underflow;
  logic        [ SEC_W-1:0] behind_sec;
  logic        [  NS_W-1:0] behind_ns;
  logic        [FRAC_W-1:0] behind_frac;
  // verilator lint_off UNUSEDSIGNAL
  // One underflow flag picks the direction, and the other is its complement.
  logic                     behind_underflow;
  // verilator lint_on UNUSEDSIGNAL

  assign slave_as_offset  = '{negative: 1'b1, magnitude: c1_slave.ts};
  assign master_as_offset = '{negative: 1'b1, magnitude: c1_master.ts};

  ets_time_add #(
      .A_FRAC_W     (FRAC_W),
      .KEEP_OPERANDS(1'b1)
  ) u_master_minus_slave (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (c1_valid),
      .a_sec        (c1_master.ts.sec),
      .a_ns         (c1_master.ts.ns),
      .a_frac       (c1_master.ts.frac),
      .offset       (slave_as_offset),
      .out_valid    (ahead_valid),
      .out_sec      (ahead_sec),
      .out_ns       (ahead_ns),
      .out_frac     (ahead_frac),
      .out_underflow(ahead_underflow)
  );

  ets_time_add #(
      .A_FRAC_W     (FRAC_W),
      .KEEP_OPERANDS(1'b1)
  ) u_slave_minus_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (c1_valid),
      .a_sec        (c1_slave.ts.sec),
      .a_ns         (c1_slave.ts.ns),
      .a_frac       (c1_slave.ts.frac),
      .offset       (master_as_offset),
      .out_valid    (behind_valid),
      .out_sec      (behind_sec),
      .out_ns       (behind_ns),
      .out_frac     (behind_frac),
      .out_underflow(behind_underflow)
  );

  // Carry the pair's epochs and generation along the adders
  logic [EPOCH_W-1:0] pair_master_epoch[ADD_LATENCY];
  logic [EPOCH_W-1:0] pair_slave_epoch [ADD_LATENCY];
  logic [  GEN_W-1:0] pair_gen         [ADD_LATENCY];

  always_ff @(posedge clk) begin
    pair_master_epoch[0] <= c1_master.epoch;
    pair_slave_epoch[0]  <= c1_slave.epoch;
    pair_gen[0]          <= c1_gen;
    for (int i = 1; i < ADD_LATENCY; i++) begin
      pair_master_epoch[i] <= pair_master_epoch[i-1];
      pair_slave_epoch[i]  <= pair_slave_epoch[i-1];
      pair_gen[i]          <= pair_gen[i-1];
    end
  end

  // Register the difference and its small form
  logic                      c4_valid;
  ets_offset_t               c4_diff;
  logic                      c4_large;
  logic        [  ERR_W-1:0] c4_small;
  logic        [EPOCH_W-1:0] c4_master_epoch;
  logic        [EPOCH_W-1:0] c4_slave_epoch;
  logic        [  GEN_W-1:0] c4_gen;

  ets_offset_t               diff;

  always_comb begin
    if (ahead_underflow) begin
      diff.negative       = 1'b1;
      diff.magnitude.sec  = behind_sec;
      diff.magnitude.ns   = behind_ns;
      diff.magnitude.frac = behind_frac;
    end else begin
      diff.negative       = 1'b0;
      diff.magnitude.sec  = ahead_sec;
      diff.magnitude.ns   = ahead_ns;
      diff.magnitude.frac = ahead_frac;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c4_valid <= 1'b0;
    end else begin
      c4_valid <= ahead_valid & behind_valid;
    end
  end

  always_ff @(posedge clk) begin
    c4_diff         <= diff;
    c4_large        <= (diff.magnitude.sec != '0) || (diff.magnitude.ns[NS_W-1:SMALL_NS_W] != '0);
    c4_small        <= {2'b00, diff.magnitude.ns[SMALL_NS_W-1:0], diff.magnitude.frac};
    c4_master_epoch <= pair_master_epoch[ADD_LATENCY-1];
    c4_slave_epoch  <= pair_slave_epoch[ADD_LATENCY-1];
    c4_gen          <= pair_gen[ADD_LATENCY-1];
  end

  // Remove the calibration (ns with 8 fraction bits)
  logic                      c5_valid;
  logic signed [  ERR_W-1:0] c5_error;
  ets_offset_t               c5_diff;
  logic                      c5_large;
  logic        [EPOCH_W-1:0] c5_master_epoch;
  logic        [EPOCH_W-1:0] c5_slave_epoch;
  logic        [  GEN_W-1:0] c5_gen;

  logic signed [  ERR_W-1:0] signed_small;

  assign signed_small = c4_diff.negative ? -$signed(c4_small) : $signed(c4_small);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c5_valid <= 1'b0;
    end else begin
      c5_valid <= c4_valid;
    end
  end

  always_ff @(posedge clk) begin
    c5_error        <= signed_small - $signed({8'd0, sync_cfg.calibration, 8'd0});
    c5_diff         <= c4_diff;
    c5_large        <= c4_large;
    c5_master_epoch <= c4_master_epoch;
    c5_slave_epoch  <= c4_slave_epoch;
    c5_gen          <= c4_gen;
  end

  // Take the magnitude for the threshold compares
  logic                      c6_valid;
  logic signed [  ERR_W-1:0] c6_error;
  logic        [  ERR_W-1:0] c6_magnitude;
  ets_offset_t               c6_diff;
  logic                      c6_large;
  logic        [EPOCH_W-1:0] c6_master_epoch;
  logic        [EPOCH_W-1:0] c6_slave_epoch;
  logic        [  GEN_W-1:0] c6_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c6_valid <= 1'b0;
    end else begin
      c6_valid <= c5_valid;
    end
  end

  always_ff @(posedge clk) begin
    c6_error        <= c5_error;
    c6_magnitude    <= c5_error[ERR_W-1] ? ERR_W'(-c5_error) : ERR_W'(c5_error);
    c6_diff         <= c5_diff;
    c6_large        <= c5_large;
    c6_master_epoch <= c5_master_epoch;
    c6_slave_epoch  <= c5_slave_epoch;
    c6_gen          <= c5_gen;
  end

  logic over_jam;
  logic under_lock;

  assign over_jam   = c6_large || (c6_magnitude > sync_cfg.jam_threshold);
  assign under_lock = c6_magnitude < sync_cfg.lock_threshold;

  // Hold messages until the bus is free
  logic                                       jam_pending;
  ets_offset_t                                jam_pending_offset;
  logic        [                 EPOCH_W-1:0] jam_pending_epoch;
  logic        [                   GEN_W-1:0] jam_pending_gen;
  logic                                       step_pending;
  ets_offset_t                                step_pending_offset;
  logic        [                 EPOCH_W-1:0] step_pending_epoch;
  logic        [                   GEN_W-1:0] step_pending_gen;
  logic                                       rate_pending;
  logic        [                  INCR_W-1:0] rate_incr;
  logic        [    $clog2(ADJUST_GAP+1)-1:0] gap_count;
  logic                                       gap_clear;
  logic                                       send_jam;
  logic                                       send_step;
  logic                                       send_rate;
  logic                                       step_overrun;

  // Watch the samples
  logic        [$clog2(SAMPLE_TIMEOUT+1)-1:0] sample_age;
  logic                                       samples_late;
  logic                                       tracking_lost;

  // Decide on each pair
  logic        [                   GEN_W-1:0] expected_gen;
  logic                                       jammed;
  logic                                       jam_in_flight;
  logic        [        $clog2(WATCHDOG)-1:0] discard_count;
  logic        [                         8:0] good_count;
  logic                                       settled;
  action_e                                    action;
  logic                                       pair_ok;

  assign pair_ok = c6_valid && !spoiled[ADD_LATENCY+4] && !rx_down;

  always_comb begin
    action = ACT_NONE;
    if (pair_ok) begin
      if (!jammed && !jam_in_flight) begin
        action = gap_clear ? ACT_JAM : ACT_DISCARD;
      end else if (c6_gen != expected_gen) begin
        action = ACT_DISCARD;
      end else if ((c6_slave_epoch != c6_master_epoch) || over_jam) begin
        action = ACT_JAM;
      end else begin
        action = ACT_TRACK;
      end
    end
  end

  // Jam by the measured error, or by the raw difference when it is large
  ets_offset_t jam_offset;

  always_comb begin
    if (c6_large) begin
      jam_offset = c6_diff;
    end else begin
      jam_offset.negative       = c6_error[ERR_W-1];
      jam_offset.magnitude.sec  = '0;
      jam_offset.magnitude.ns   = NS_W'(c6_magnitude[ERR_W-1:FRAC_W]);
      jam_offset.magnitude.frac = c6_magnitude[FRAC_W-1:0];
    end
  end

  assign gap_clear    = gap_count == '0;
  assign send_jam     = jam_pending && !msg_busy && gap_clear;
  assign send_step    = step_pending && !jam_pending && !msg_busy && gap_clear;
  assign send_rate    = rate_pending && !jam_pending && !step_pending && !msg_busy;
  assign step_overrun = master.step && step_pending && !send_step && (action != ACT_JAM);

  // Age the last sample, from the last adjust sent at the latest
  always_ff @(posedge clk) begin
    if (!rst_n || rx_down || sample_valid || send_jam || send_step) begin
      sample_age <= '0;
    end else if (!samples_late) begin
      sample_age <= sample_age + 1'b1;
    end
  end

  assign samples_late  = sample_age == ($clog2(SAMPLE_TIMEOUT + 1))'(SAMPLE_TIMEOUT);

  // The slave no longer follows the master when its clock stops or its
  // samples stop coming. It falls behind by the length of the stop, so it
  // is acquired again from a jam, like after a reset.
  assign tracking_lost = rx_stopped | samples_late;

  // Track generations and acquisition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_gen  <= '0;
      jammed        <= 1'b0;
      jam_in_flight <= 1'b0;
      discard_count <= '0;
      synced        <= 1'b0;
    end else if (rx_down) begin
      jammed        <= 1'b0;
      jam_in_flight <= 1'b0;
      discard_count <= '0;
      synced        <= 1'b0;
      if (master.step) begin
        expected_gen <= expected_gen + 1'b1;
      end
    end else begin
      if (action == ACT_JAM) begin
        expected_gen  <= expected_gen + 1'b1 + GEN_W'(master.step);
        jam_in_flight <= 1'b1;
        discard_count <= '0;
        synced        <= 1'b0;
      end else begin
        if (master.step) begin
          expected_gen <= expected_gen + 1'b1;
        end
        if (action == ACT_DISCARD) begin
          if (discard_count == ($clog2(WATCHDOG))'(WATCHDOG - 1)) begin
            jammed        <= 1'b0;
            jam_in_flight <= 1'b0;
            discard_count <= '0;
            synced        <= 1'b0;
          end else begin
            discard_count <= discard_count + 1'b1;
          end
        end else if (action == ACT_TRACK) begin
          discard_count <= '0;
          if (jam_in_flight) begin
            jammed        <= 1'b1;
            jam_in_flight <= 1'b0;
          end
          synced <= jammed | jam_in_flight;
        end
      end

      // A step replaced before it was sent is lost, so force a jam
      if (step_overrun || tracking_lost) begin
        jammed        <= 1'b0;
        jam_in_flight <= 1'b0;
        synced        <= 1'b0;
      end
    end
  end

  // Queue jams and steps, with a gap between adjusts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jam_pending         <= 1'b0;
      jam_pending_offset  <= '0;
      jam_pending_epoch   <= '0;
      jam_pending_gen     <= '0;
      step_pending        <= 1'b0;
      step_pending_offset <= '0;
      step_pending_epoch  <= '0;
      step_pending_gen    <= '0;
      gap_count           <= '0;
    end else if (rx_down) begin
      jam_pending  <= 1'b0;
      step_pending <= 1'b0;
      gap_count    <= '0;
    end else begin
      if (send_jam || send_step) begin
        gap_count <= ($clog2(ADJUST_GAP + 1))'(ADJUST_GAP);
      end else if (!gap_clear) begin
        gap_count <= gap_count - 1'b1;
      end

      if (action == ACT_JAM) begin
        jam_pending        <= 1'b1;
        jam_pending_offset <= jam_offset;
        jam_pending_epoch  <= c6_master_epoch;
        jam_pending_gen    <= expected_gen + 1'b1;
      end else if (send_jam) begin
        jam_pending <= 1'b0;
      end

      // Drop a waiting step when a jam is decided, because the jam's pair already saw it
      if (master.step) begin
        step_pending        <= 1'b1;
        step_pending_offset <= master.step_offset;
        step_pending_epoch  <= master.now.epoch;
        step_pending_gen    <= (action == ACT_JAM) ? expected_gen + GEN_W'(2) : expected_gen + 1'b1;
      end else if (action == ACT_JAM || send_step) begin
        step_pending <= 1'b0;
      end
    end
  end

  // Filter the error, with faster gains until locked
  logic        [       4:0] kp_shift;
  logic        [       4:0] ki_shift;
  logic signed [WIDE_W-1:0] wide_error;
  logic signed [WIDE_W-1:0] integral_step_wide;
  logic signed [WIDE_W-1:0] phase_wide;
  logic signed [ ACC_W-1:0] integral_step;
  logic signed [CORR_W-1:0] phase_term;
  logic                     t1_valid;
  logic signed [ ACC_W-1:0] t1_integral_step;
  logic signed [CORR_W-1:0] t1_phase;
  logic signed [ ACC_W-1:0] integral;
  logic signed [ ACC_W+1:0] t1_step_over;
  logic signed [ ACC_W+1:0] t1_step_under;
  logic                     t2_valid;
  logic signed [CORR_W-1:0] t2_phase;
  logic                     t3_valid;
  logic signed [CORR_W-1:0] t3_phase;

  assign kp_shift = settled ? sync_cfg.kp_shift
                  : (sync_cfg.kp_shift > 5'(ACQ_KP_DROP) ? sync_cfg.kp_shift - 5'(ACQ_KP_DROP) : 5'd0);
  assign ki_shift = settled ? sync_cfg.ki_shift
                  : (sync_cfg.ki_shift > 5'(ACQ_KI_DROP) ? sync_cfg.ki_shift - 5'(ACQ_KI_DROP) : 5'd0);

  assign wide_error = WIDE_W'(c6_error) <<< 24;
  assign integral_step_wide = wide_error >>> ki_shift;
  assign phase_wide = (WIDE_W'(c6_error) <<< 16) >>> kp_shift;

  always_comb begin
    if (integral_step_wide > WIDE_W'(INC_LIMIT)) begin
      integral_step = INC_LIMIT;
    end else if (integral_step_wide < -WIDE_W'(INC_LIMIT)) begin
      integral_step = -INC_LIMIT;
    end else begin
      integral_step = ACC_W'(integral_step_wide);
    end
    if (phase_wide > WIDE_W'(PHASE_LIMIT)) begin
      phase_term = PHASE_LIMIT;
    end else if (phase_wide < -WIDE_W'(PHASE_LIMIT)) begin
      phase_term = -PHASE_LIMIT;
    end else begin
      phase_term = CORR_W'(phase_wide);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
    end else begin
      t1_valid <= action == ACT_TRACK;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid;
    end
  end

  // Register the step with the limits already taken off, so the two
  // saturation tests are sums beside the integrator's own sum and not
  // compares behind it
  always_ff @(posedge clk) begin
    t1_integral_step <= integral_step;
    t1_step_over     <= {{2{integral_step[ACC_W-1]}}, integral_step} - (ACC_W + 2)'(ACC_LIMIT) -
        (ACC_W + 2)'(1);
    t1_step_under <= {{2{integral_step[ACC_W-1]}}, integral_step} + (ACC_W + 2)'(ACC_LIMIT);
    t1_phase <= phase_term;
  end

  // Add the low half of the integrator and of both saturation tests
  logic [        LOW_W:0] low_sum;
  logic [        LOW_W:0] low_over;
  logic [        LOW_W:0] low_under;
  logic [      LOW_W-1:0] t2_low_sum;
  logic                   t2_sum_carry;
  logic                   t2_over_carry;
  logic                   t2_under_carry;
  logic [ACC_W-LOW_W-1:0] t2_step_high;
  logic [ACC_W+1-LOW_W:0] t2_over_high;
  logic [ACC_W+1-LOW_W:0] t2_under_high;

  assign low_sum   = {1'b0, integral[LOW_W-1:0]} + {1'b0, t1_integral_step[LOW_W-1:0]};
  assign low_over  = {1'b0, integral[LOW_W-1:0]} + {1'b0, t1_step_over[LOW_W-1:0]};
  assign low_under = {1'b0, integral[LOW_W-1:0]} + {1'b0, t1_step_under[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    t2_low_sum     <= low_sum[LOW_W-1:0];
    t2_sum_carry   <= low_sum[LOW_W];
    t2_over_carry  <= low_over[LOW_W];
    t2_under_carry <= low_under[LOW_W];
    t2_step_high   <= t1_integral_step[ACC_W-1:LOW_W];
    t2_over_high   <= t1_step_over[ACC_W+1:LOW_W];
    t2_under_high  <= t1_step_under[ACC_W+1:LOW_W];
    t2_phase       <= t1_phase;
  end

  // Add the high halves a cycle later. Pairs arrive many cycles apart, so
  // the integrator holds still between its two halves.
  logic [ACC_W-LOW_W-1:0] high_sum;
  logic [ACC_W+1-LOW_W:0] over_test;
  logic [ACC_W+1-LOW_W:0] under_test;
  logic [ACC_W+1-LOW_W:0] integral_high;

  assign integral_high = {{2{integral[ACC_W-1]}}, integral[ACC_W-1:LOW_W]};
  assign high_sum = integral[ACC_W-1:LOW_W] + t2_step_high + (ACC_W - LOW_W)'(t2_sum_carry);
  assign over_test = integral_high + t2_over_high + (ACC_W + 2 - LOW_W)'(t2_over_carry);
  assign under_test = integral_high + t2_under_high + (ACC_W + 2 - LOW_W)'(t2_under_carry);

  // Saturate the integrator: above the limit when the sum less the limit
  // and one is not negative, below minus the limit when the sum plus the
  // limit is negative
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integral <= '0;
    end else if (t2_valid) begin
      if (!over_test[ACC_W+1-LOW_W]) begin
        integral <= ACC_LIMIT;
      end else if (under_test[ACC_W+1-LOW_W]) begin
        integral <= -ACC_LIMIT;
      end else begin
        integral <= {high_sum, t2_low_sum};
      end
    end
  end

  always_ff @(posedge clk) begin
    t3_phase <= t2_phase;
  end

  // Sum the rate word from the integrator and the phase term in one add.
  // Both terms stay far inside 33 bits, so this equals adding their
  // 33-bit sum.
  logic [INCR_W-1:0] integral_term;
  logic [INCR_W-1:0] phase_incr;

  assign integral_term = INCR_W'(integral >>> ACC_GUARD_W);
  assign phase_incr    = INCR_W'(t3_phase);

  // Form the rate word for the slave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_pending <= 1'b0;
      rate_incr    <= RX_INCR_NOMINAL;
    end else begin
      if (t3_valid) begin
        rate_pending <= 1'b1;
        rate_incr    <= rx_incr + integral_term + phase_incr;
      end else if (send_rate) begin
        rate_pending <= 1'b0;
      end
    end
  end

  // Pick the message
  always_comb begin
    msg_send   = send_jam | send_step | send_rate;
    msg_adjust = send_jam | send_step;
    msg_epoch  = send_jam ? jam_pending_epoch : step_pending_epoch;
    msg_gen    = send_jam ? jam_pending_gen : step_pending_gen;
    msg_offset = send_jam ? jam_pending_offset : step_pending_offset;
    msg_incr   = rate_incr;
  end

  // Settle after lock_count tracked pairs under the lock threshold, and lock after
  // as many more at the slow gains. The second window lets the phase left over from
  // the fast gains decay before lock is reported.
  assign settled = good_count >= {1'b0, sync_cfg.lock_count};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_count <= '0;
      locked     <= 1'b0;
    end else if (rx_down || step_overrun || tracking_lost || action == ACT_JAM) begin
      good_count <= '0;
      locked     <= 1'b0;
    end else if (action == ACT_DISCARD && discard_count == ($clog2(WATCHDOG))'(WATCHDOG - 1)) begin
      good_count <= '0;
      locked     <= 1'b0;
    end else if (action == ACT_TRACK) begin
      if (!under_lock) begin
        good_count <= '0;
        locked     <= 1'b0;
      end else if (good_count >= {sync_cfg.lock_count, 1'b0}) begin
        locked <= synced;
      end else begin
        good_count <= good_count + 1'b1;
      end
    end
  end

endmodule
