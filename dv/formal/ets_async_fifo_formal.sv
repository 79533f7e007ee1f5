// Asynchronous FIFO proof harness

module ets_async_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned STAGES = 2,
    parameter int unsigned SHOW_BOUND = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 2
) (
    input logic               wr_clk,
    input logic               wr_rst_n,
    input logic               wr_push,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_clk,
    input logic               rd_rst_n,
    input logic               rd_pop,
    input logic [COUNT_W-1:0] tracked_choice
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;

  logic [  PTR_W-1:0] wr_free;
  logic               wr_ready;
  logic               wr_peer_reset;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic               rd_ready;
  logic               rd_peer_reset;

  // Tracked-entry state
  logic               wr_reset_seen;
  logic               rd_reset_seen;
  logic [COUNT_W-1:0] pushed;
  logic [COUNT_W-1:0] popped;
  logic [COUNT_W-1:0] tracked;
  logic               tracked_in;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] used;
  logic [        3:0] waiting;
  logic               push_taken;
  logic               pop_taken;

  // The FIFO under test clears on every reset and never drains
  /* verilator lint_off UNUSEDSIGNAL */
  logic               rd_draining;
  logic               rd_drain_final;
  /* verilator lint_on UNUSEDSIGNAL */

  ets_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wr_clk          (wr_clk),
      .wr_rst_n        (wr_rst_n),
      .wr_push         (wr_push),
      .wr_data         (wr_data),
      .wr_free         (wr_free),
      .wr_ready        (wr_ready),
      .wr_peer_reset   (wr_peer_reset),
      .rd_clk          (rd_clk),
      .rd_rst_n        (rd_rst_n),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_pop          (rd_pop),
      .rd_ready        (rd_ready),
      .rd_peer_reset   (rd_peer_reset),
      .rd_drain_release(1'b0),
      .rd_draining     (rd_draining),
      .rd_drain_final  (rd_drain_final)
  );

  // Reset each side once at the start
  initial wr_reset_seen = 1'b0;
  initial rd_reset_seen = 1'b0;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) wr_reset_seen <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) rd_reset_seen <= 1'b1;
  end

  always_comb begin
    assume (wr_rst_n == wr_reset_seen);
    assume (rd_rst_n == rd_reset_seen);
  end

  // Push and pop at any time, so a push into a full FIFO must be refused
  assign push_taken = wr_push && (wr_free != '0);
  assign pop_taken  = rd_pop && rd_valid;

  // Count accepted words on each side and keep the tracked one
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      pushed <= '0;
      tracked <= tracked_choice;
      tracked_in <= 1'b0;
    end else if (push_taken) begin
      pushed <= pushed + 1'b1;
      if (pushed == tracked) begin
        tracked_in   <= 1'b1;
        tracked_data <= wr_data;
      end
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      popped  <= '0;
      waiting <= '0;
    end else begin
      if (pop_taken) begin
        popped <= popped + 1'b1;
      end
      if (used != '0 && rd_ready && !rd_valid) begin
        waiting <= waiting + 1'b1;
      end else begin
        waiting <= '0;
      end
    end
  end

  assign used = pushed - popped;

  // Nothing duplicated or reordered, occupancy within depth, and a
  // written word shown within the bound of read clock edges
  always_comb begin
    if (wr_reset_seen && rd_reset_seen) begin
      a_occupancy : assert (used <= COUNT_W'(DEPTH));
      a_free : assert (COUNT_W'(wr_free) <= COUNT_W'(DEPTH) - used);
      a_no_phantom : assert (!rd_valid || used != '0);
      if (rd_valid && tracked_in && popped == tracked) begin
        a_tracked : assert (rd_data == tracked_data);
      end
      a_shown : assert (waiting <= 4'(SHOW_BOUND));
    end
  end

  // Strengthening invariants for the proof by induction. Each is asserted
  // as well, so the induction may assume it. Ghost flags follow every
  // synchronizer stage: whether it has sampled since its own reset (taken),
  // after the peer's reset (fresh) and after the peer's first pointer clear
  // (post). Before its reset and before its first clear a side's flops hold
  // still, so the harness keeps those values to compare stale samples with.
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned REQ_BIT = 2;
  localparam int unsigned ACK_BIT = 1;
  localparam int unsigned ALIVE_BIT = 0;

  function automatic logic [PTR_W-1:0] bin_of(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] result;
    result[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ gray[i];
    end
    return result;
  endfunction

  function automatic logic [PTR_W-1:0] gray_of(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  logic             wr_cleared;
  logic             rd_cleared;
  logic [PTR_W-1:0] push_ptr;
  logic [PTR_W-1:0] pop_ptr;
  logic [      1:0] rd_sample_fresh;
  logic [      1:0] wr_sample_fresh;
  logic [      1:0] rd_sample_clean;
  logic [      1:0] wr_sample_clean;
  logic             wr_free_clean;
  logic             wr_started;
  logic             rd_started;
  logic [      1:0] wr_sample_post;
  logic [      1:0] rd_sample_post;
  logic [PTR_W-1:0] wr_preclear_q;
  logic [PTR_W-1:0] rd_preclear_q;
  logic [PTR_W-1:0] wr_preclear;
  logic [PTR_W-1:0] rd_preclear;
  logic [      1:0] wr_sample_taken;
  logic [      1:0] rd_sample_taken;
  logic [      2:0] wr_frozen_level;
  logic [      2:0] rd_frozen_level;
  logic [PTR_W-1:0] wr_frozen_gray;
  logic [PTR_W-1:0] rd_frozen_gray;
  logic [      2:0] wr_level_q;
  logic [      2:0] rd_level_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;

  // Keep each side's levels and pointer from before its reset, which its
  // peer may still hold in its synchronizers
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_level_q <= {u_fifo.u_wr_flush.req_q, u_fifo.u_wr_flush.ack_q, u_fifo.u_wr_flush.alive_q};
      wr_gray_q  <= u_fifo.wr_gray;
    end
  end

  // Keep each side's pointer from before its first clear
  always_ff @(posedge wr_clk) begin
    if (!wr_cleared) wr_preclear_q <= u_fifo.wr_gray;
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_cleared) rd_preclear_q <= u_fifo.rd_gray;
  end

  // A sample is clean when it was taken after the peer's clear, or while
  // the peer had not moved and its pointer read zero
  for (genvar i = 0; i < 2; i++) begin : g_clean
    assign wr_sample_clean[i] = wr_sample_post[i] || (wr_sample_fresh[i] && !rd_started
        && (u_fifo.u_wr_flush.u_sync_ptr.stage[i] == '0));
    assign rd_sample_clean[i] = rd_sample_post[i] || (rd_sample_fresh[i] && !wr_started
        && (u_fifo.u_rd_flush.u_sync_ptr.stage[i] == '0));
  end

  assign wr_preclear = wr_cleared ? wr_preclear_q : u_fifo.wr_gray;
  assign rd_preclear = rd_cleared ? rd_preclear_q : u_fifo.rd_gray;

  assign wr_frozen_level = wr_reset_seen ? wr_level_q
      : {u_fifo.u_wr_flush.req_q, u_fifo.u_wr_flush.ack_q, u_fifo.u_wr_flush.alive_q};
  assign wr_frozen_gray = wr_reset_seen ? wr_gray_q : u_fifo.wr_gray;
  assign rd_frozen_level = rd_reset_seen ? rd_level_q
      : {u_fifo.u_rd_flush.req_q, u_fifo.u_rd_flush.ack_q, u_fifo.u_rd_flush.alive_q};
  assign rd_frozen_gray = rd_reset_seen ? rd_gray_q : u_fifo.rd_gray;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_level_q <= {u_fifo.u_rd_flush.req_q, u_fifo.u_rd_flush.ack_q, u_fifo.u_rd_flush.alive_q};
      rd_gray_q  <= u_fifo.rd_gray;
    end
  end

  initial wr_cleared = 1'b0;
  initial rd_cleared = 1'b0;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_cleared      <= 1'b0;
      wr_sample_fresh <= '0;
      wr_free_clean   <= 1'b0;
      wr_started      <= 1'b0;
      wr_sample_taken <= '0;
      wr_sample_post  <= '0;
    end else begin
      if (u_fifo.wr_clear) wr_cleared <= 1'b1;
      if (push_taken) wr_started <= 1'b1;
      wr_sample_fresh <= {wr_sample_fresh[0], rd_reset_seen};
      wr_sample_taken <= {wr_sample_taken[0], 1'b1};
      wr_sample_post  <= {wr_sample_post[0], rd_reset_seen && rd_cleared};
      wr_free_clean   <= wr_sample_clean[1] && (u_fifo.wr_bin == push_ptr);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_cleared      <= 1'b0;
      rd_sample_fresh <= '0;
      rd_started      <= 1'b0;
      rd_sample_taken <= '0;
      rd_sample_post  <= '0;
    end else begin
      if (u_fifo.rd_clear) rd_cleared <= 1'b1;
      if (pop_taken) rd_started <= 1'b1;
      rd_sample_fresh <= {rd_sample_fresh[0], wr_reset_seen};
      rd_sample_taken <= {rd_sample_taken[0], 1'b1};
      rd_sample_post  <= {rd_sample_post[0], wr_reset_seen && wr_cleared};
    end
  end

  // Pointers as the harness counts them, and the synchronized samples
  logic [  PTR_W-1:0] rd_seen       [2];
  logic [  PTR_W-1:0] wr_seen       [2];
  logic [  PTR_W-1:0] rd_ahead      [2];
  logic [  PTR_W-1:0] wr_behind     [2];
  logic [  PTR_W-1:0] wr_lag        [2];
  logic [  PTR_W-1:0] queued;
  logic [        2:0] rd_level      [2];
  logic [        2:0] wr_level      [2];
  logic [COUNT_W-1:0] tracked_ahead;

  assign push_ptr = pushed[PTR_W-1:0];
  assign pop_ptr  = popped[PTR_W-1:0];

  for (genvar i = 0; i < 2; i++) begin : g_stage
    assign rd_seen[i]   = bin_of(u_fifo.u_rd_flush.u_sync_ptr.stage[i]);
    assign wr_seen[i]   = bin_of(u_fifo.u_wr_flush.u_sync_ptr.stage[i]);
    assign rd_ahead[i]  = rd_seen[i] - pop_ptr;
    assign wr_behind[i] = push_ptr - wr_seen[i];
    assign wr_lag[i]    = pop_ptr - wr_seen[i];
    assign rd_level[i]  = u_fifo.u_rd_flush.u_sync_level.stage[i];
    assign wr_level[i]  = u_fifo.u_wr_flush.u_sync_level.stage[i];
  end

  assign tracked_ahead = tracked - popped;
  assign queued        = push_ptr - pop_ptr;

  always_comb begin
    // Each side alone: pointers follow the counts once cleared, nothing
    // moves before, and the flush outputs match the flush state
    if (wr_reset_seen) begin
      if (wr_cleared) begin
        i_wr_bin : assert (u_fifo.wr_bin == push_ptr);
        i_wr_gray : assert (u_fifo.wr_gray == gray_of(push_ptr));
      end else begin
        i_wr_idle : assert (pushed == '0);
      end
      i_wr_req : assert (u_fifo.u_wr_flush.req_q == (u_fifo.u_wr_flush.state == 2'd1));
      i_wr_alive : assert (u_fifo.u_wr_flush.alive_q == (u_fifo.u_wr_flush.state[1]));
      if (u_fifo.u_wr_flush.alive_q) i_wr_alive_cleared : assert (wr_cleared);
      if (wr_started) i_wr_stays : assert (wr_ready);
      if (u_fifo.u_wr_flush.ack_q) i_wr_ack_cleared : assert (wr_cleared);
      if (pushed != '0) i_wr_count_own : assert (wr_started);
      if (u_fifo.u_wr_flush.state == 2'd3) i_wr_done_fresh : assert (wr_sample_fresh == 2'b11);
    end
    if (rd_reset_seen) begin
      if (rd_cleared) begin
        i_rd_bin : assert (u_fifo.rd_bin == pop_ptr);
        i_rd_gray : assert (u_fifo.rd_gray == gray_of(pop_ptr));
      end else begin
        i_rd_idle : assert (popped == '0);
      end
      i_rd_req : assert (u_fifo.u_rd_flush.req_q == (u_fifo.u_rd_flush.state == 2'd1));
      i_rd_alive : assert (u_fifo.u_rd_flush.alive_q == (u_fifo.u_rd_flush.state[1]));
      if (u_fifo.u_rd_flush.alive_q) i_rd_alive_cleared : assert (rd_cleared);
      if (rd_started) i_rd_stays : assert (rd_ready);
      if (u_fifo.u_rd_flush.ack_q) i_rd_ack_cleared : assert (rd_cleared);
      if (popped != '0) i_rd_count_own : assert (rd_started);
      if (u_fifo.u_rd_flush.state == 2'd3) i_rd_done_fresh : assert (rd_sample_fresh == 2'b11);

      // A written word reaches the read side two read edges after it waits
      i_waiting : assert (waiting <= 4'd2);
      if (waiting != '0) begin
        i_waiting_1 :
        assert (rd_ready && (u_fifo.u_rd_flush.u_sync_ptr.stage[0] != u_fifo.rd_gray));
      end
      if (waiting == 4'd2) begin
        i_waiting_2 : assert (u_fifo.u_rd_flush.u_sync_ptr.stage[1] != u_fifo.rd_gray);
      end
    end

    // A side's samples are its reset value, or the peer's values from
    // before the peer's reset, until they are fresh
    if (rd_reset_seen) begin
      if (rd_sample_post[1]) i_rd_post_order : assert (rd_sample_post[0]);
      if (rd_sample_post[0]) i_rd_post_source : assert (wr_cleared);
      if (rd_sample_fresh != '0) i_rd_fresh_peer : assert (wr_reset_seen);
      i_rd_clean_fresh : assert ((rd_sample_clean & ~rd_sample_fresh) == '0);
      if (rd_sample_fresh[0]) i_rd_fresh_taken_0 : assert (rd_sample_taken[0]);
      if (rd_sample_fresh[1]) i_rd_fresh_taken_1 : assert (rd_sample_taken[1]);
      if (rd_sample_taken[1]) i_rd_taken_order : assert (rd_sample_taken[0]);
      if (rd_sample_fresh[0] && !rd_sample_post[0]) begin
        i_rd_before_clear_0 : assert (u_fifo.u_rd_flush.u_sync_ptr.stage[0] == wr_preclear);
      end
      if (rd_sample_post[0]) i_rd_post_0 : assert (rd_sample_fresh[0]);
      if (rd_sample_fresh[1] && !rd_sample_post[1]) begin
        i_rd_before_clear_1 : assert (u_fifo.u_rd_flush.u_sync_ptr.stage[1] == wr_preclear);
      end
      if (rd_sample_post[1]) i_rd_post_1 : assert (rd_sample_fresh[1]);
      i_rd_settle :
      assert (rd_sample_taken == {(u_fifo.u_rd_flush.settle >= 2'd2), (u_fifo.u_rd_flush.settle >= 2'd1)});
      if (u_fifo.u_rd_flush.state != 2'd0) i_rd_settled : assert (u_fifo.u_rd_flush.settle == 2'd3);
      if (u_fifo.u_rd_flush.state[1]) i_rd_alive_fresh : assert (rd_sample_fresh == 2'b11);
      if ((u_fifo.u_rd_flush.state == 2'd1) && !rd_sample_fresh[1]) begin
        i_rd_request_stale : assert (!wr_frozen_level[ACK_BIT]);
      end
      if (!rd_sample_taken[0]) begin
        i_rd_unsampled_0 :
        assert ((rd_level[0] == '0) && (u_fifo.u_rd_flush.u_sync_ptr.stage[0] == '0));
      end
      if (!rd_sample_taken[1]) begin
        i_rd_unsampled_1 :
        assert ((rd_level[1] == '0) && (u_fifo.u_rd_flush.u_sync_ptr.stage[1] == '0));
      end
      if (rd_sample_taken[0] && !rd_sample_fresh[0]) begin
        i_rd_stale_0 :
        assert ((rd_level[0] == wr_frozen_level)
                               && (u_fifo.u_rd_flush.u_sync_ptr.stage[0] == wr_frozen_gray));
      end
      if (rd_sample_taken[1] && !rd_sample_fresh[1]) begin
        i_rd_stale_1 :
        assert ((rd_level[1] == wr_frozen_level)
                               && (u_fifo.u_rd_flush.u_sync_ptr.stage[1] == wr_frozen_gray));
      end
    end
    if (wr_reset_seen) begin
      if (wr_sample_post[1]) i_wr_post_order : assert (wr_sample_post[0]);
      if (wr_sample_post[0]) i_wr_post_source : assert (rd_cleared);
      if (wr_sample_fresh != '0) i_wr_fresh_peer : assert (rd_reset_seen);
      i_wr_clean_fresh : assert ((wr_sample_clean & ~wr_sample_fresh) == '0);
      if (wr_free_clean) i_wr_free_fresh : assert (wr_sample_fresh[1]);
      if (wr_sample_fresh[0]) i_wr_fresh_taken_0 : assert (wr_sample_taken[0]);
      if (wr_sample_fresh[1]) i_wr_fresh_taken_1 : assert (wr_sample_taken[1]);
      if (wr_sample_taken[1]) i_wr_taken_order : assert (wr_sample_taken[0]);
      if (wr_sample_fresh[0] && !wr_sample_post[0]) begin
        i_wr_before_clear_0 : assert (u_fifo.u_wr_flush.u_sync_ptr.stage[0] == rd_preclear);
      end
      if (wr_sample_post[0]) i_wr_post_0 : assert (wr_sample_fresh[0]);
      if (wr_sample_fresh[1] && !wr_sample_post[1]) begin
        i_wr_before_clear_1 : assert (u_fifo.u_wr_flush.u_sync_ptr.stage[1] == rd_preclear);
      end
      if (wr_sample_post[1]) i_wr_post_1 : assert (wr_sample_fresh[1]);
      i_wr_settle :
      assert (wr_sample_taken == {(u_fifo.u_wr_flush.settle >= 2'd2), (u_fifo.u_wr_flush.settle >= 2'd1)});
      if (u_fifo.u_wr_flush.state != 2'd0) i_wr_settled : assert (u_fifo.u_wr_flush.settle == 2'd3);
      if (u_fifo.u_wr_flush.state[1]) i_wr_alive_fresh : assert (wr_sample_fresh == 2'b11);
      if ((u_fifo.u_wr_flush.state == 2'd1) && !wr_sample_fresh[1]) begin
        i_wr_request_stale : assert (!rd_frozen_level[ACK_BIT]);
      end
      if (!wr_sample_taken[0]) begin
        i_wr_unsampled_0 :
        assert ((wr_level[0] == '0) && (u_fifo.u_wr_flush.u_sync_ptr.stage[0] == '0));
      end
      if (!wr_sample_taken[1]) begin
        i_wr_unsampled_1 :
        assert ((wr_level[1] == '0) && (u_fifo.u_wr_flush.u_sync_ptr.stage[1] == '0));
      end
      if (wr_sample_taken[0] && !wr_sample_fresh[0]) begin
        i_wr_stale_0 :
        assert ((wr_level[0] == rd_frozen_level)
                               && (u_fifo.u_wr_flush.u_sync_ptr.stage[0] == rd_frozen_gray));
      end
      if (wr_sample_taken[1] && !wr_sample_fresh[1]) begin
        i_wr_stale_1 :
        assert ((wr_level[1] == rd_frozen_level)
                               && (u_fifo.u_wr_flush.u_sync_ptr.stage[1] == rd_frozen_gray));
      end
    end

    // A side whose peer has not left reset cannot finish its handshake,
    // because the peer's flops hold still until its first edge
    if (wr_reset_seen && !rd_reset_seen) begin
      i_wr_waits : assert (!u_fifo.u_wr_flush.alive_q && (pushed == '0) && !wr_ready);
    end
    if (rd_reset_seen && !wr_reset_seen) begin
      i_rd_waits : assert (!u_fifo.u_rd_flush.alive_q && (popped == '0) && !rd_ready);
    end

    if (wr_reset_seen && rd_reset_seen) begin
      // Samples of a peer that is alive come after its clear and its request
      if (rd_sample_fresh[0] && rd_level[0][ALIVE_BIT]) begin
        i_rd_level_alive_0 : assert (rd_sample_post[0] && !rd_level[0][REQ_BIT]);
      end
      if (rd_sample_fresh[1] && rd_level[1][ALIVE_BIT]) begin
        i_rd_level_alive_1 : assert (rd_sample_post[1] && !rd_level[1][REQ_BIT]);
      end
      if (wr_sample_fresh[0] && wr_level[0][ALIVE_BIT]) begin
        i_wr_level_alive_0 : assert (wr_sample_post[0] && !wr_level[0][REQ_BIT]);
      end
      if (wr_sample_fresh[1] && wr_level[1][ALIVE_BIT]) begin
        i_wr_level_alive_1 : assert (wr_sample_post[1] && !wr_level[1][REQ_BIT]);
      end
      if (rd_sample_fresh[1] && rd_level[1][ALIVE_BIT])
        i_rd_level_order : assert (rd_level[0][ALIVE_BIT]);
      if (wr_sample_fresh[1] && wr_level[1][ALIVE_BIT])
        i_wr_level_order : assert (wr_level[0][ALIVE_BIT]);
      if (rd_sample_fresh[0] && rd_level[0][ALIVE_BIT])
        i_rd_level_source : assert (u_fifo.u_wr_flush.alive_q);
      if (wr_sample_fresh[0] && wr_level[0][ALIVE_BIT])
        i_wr_level_source : assert (u_fifo.u_rd_flush.alive_q);
      if (rd_sample_fresh[1]) i_rd_fresh_order : assert (rd_sample_fresh[0]);
      if (wr_sample_fresh[1]) i_wr_fresh_order : assert (wr_sample_fresh[0]);

      // Samples taken after the clear lie in order between the pointers
      if (rd_sample_clean[0]) begin
        i_rd_seen_0 : assert (rd_ahead[0] <= queued);
      end
      if (rd_sample_clean[1]) begin
        i_rd_seen_1_alone : assert (rd_ahead[1] <= queued);
      end
      if (rd_sample_clean == 2'b11) begin
        i_rd_seen_1 : assert (rd_ahead[1] <= rd_ahead[0]);
      end
      if (wr_sample_clean[0]) begin
        i_wr_seen_0 : assert ((int'(wr_lag[0]) + int'(queued)) <= int'(DEPTH));
      end
      if (!rd_started && wr_sample_clean[0]) i_wr_seen_idle_0 : assert (wr_lag[0] == '0);
      if (!rd_started && wr_sample_clean[1]) i_wr_seen_idle_1 : assert (wr_lag[1] == '0);
      if (!wr_started && rd_sample_clean[0]) i_rd_seen_idle_0 : assert (rd_ahead[0] == '0);
      if (!wr_started && rd_sample_clean[1]) i_rd_seen_idle_1 : assert (rd_ahead[1] == '0);
      if (wr_sample_clean[1]) begin
        i_wr_seen_1_alone : assert ((int'(wr_lag[1]) + int'(queued)) <= int'(DEPTH));
      end
      if (wr_sample_clean == 2'b11) begin
        i_wr_seen_1 :
        assert ((wr_lag[0] <= wr_lag[1]) && ((int'(wr_lag[1]) + int'(queued)) <= int'(DEPTH)));
      end

      if (wr_free_clean) begin
        i_wr_free : assert ((int'(wr_behind[1]) + int'(u_fifo.wr_free_q)) <= int'(DEPTH));
      end

      // An acknowledge rises only together with a clear of the side that
      // gives it, so a sample that shows it was taken after that clear. A
      // side that has been acknowledged holds only such samples.
      if (rd_sample_fresh[0] && rd_level[0][ACK_BIT]) i_rd_ack_post_0 : assert (rd_sample_post[0]);
      if (rd_sample_fresh[1] && rd_level[1][ACK_BIT]) i_rd_ack_post_1 : assert (rd_sample_post[1]);
      if (wr_sample_fresh[0] && wr_level[0][ACK_BIT]) i_wr_ack_post_0 : assert (wr_sample_post[0]);
      if (wr_sample_fresh[1] && wr_level[1][ACK_BIT]) i_wr_ack_post_1 : assert (wr_sample_post[1]);
      if (u_fifo.u_rd_flush.alive_q) i_rd_alive_post : assert (rd_sample_post == 2'b11);
      if (u_fifo.u_wr_flush.alive_q) i_wr_alive_post : assert (wr_sample_post == 2'b11);

      // Words move only once both sides have been through their handshake
      if (pushed != '0) i_wr_count : assert (wr_started);
      if (popped != '0) i_rd_count : assert (rd_started);
      if (rd_started) i_rd_stays_peer : assert (wr_started);
      if (pushed != '0 || wr_ready) begin
        i_wr_moved :
        assert ((u_fifo.u_wr_flush.state == 2'd3) && u_fifo.u_rd_flush.alive_q && rd_cleared);
      end
      if (popped != '0 || rd_ready) begin
        i_rd_moved :
        assert ((u_fifo.u_rd_flush.state == 2'd3) && u_fifo.u_wr_flush.alive_q && wr_cleared);
      end

      // Running sides have clean samples and a safe free count
      if (wr_ready) begin
        i_wr_ready : assert (wr_cleared && wr_sample_clean[1] && wr_free_clean);
      end
      if (rd_ready) begin
        i_rd_ready : assert (rd_cleared && rd_sample_clean[1]);
      end

      // The tracked word sits in storage while it is queued
      if (tracked_ahead < used) begin
        i_tracked : assert (tracked_in && (u_fifo.storage[tracked[ADDR_W-1:0]] == tracked_data));
      end

    end
  end

endmodule
