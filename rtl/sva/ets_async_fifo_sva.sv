// Async FIFO checker

module ets_async_fifo_sva #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned STAGES = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_push,
    input logic [WIDTH-1:0] wr_data,
    input logic [PTR_W-1:0] wr_free,
    input logic             wr_ready,
    input logic             wr_clear,
    input logic             wr_accept,
    input logic [PTR_W-1:0] wr_gray,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_valid,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_pop,
    input logic             rd_ready,
    input logic             rd_clear,
    input logic             rd_accept,
    input logic [PTR_W-1:0] rd_gray,
    input logic [PTR_W-1:0] rd_peer_gray,
    input logic             rd_ack,
    input logic             rd_draining,
    input logic             rd_drain_final
);

  logic [ WIDTH-1:0] expected  [DEPTH];
  logic [ADDR_W-1:0] model_wr;
  logic [ADDR_W-1:0] model_rd;
  logic [       3:0] show_wait;

  // Push and pop rules
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_push |-> (wr_free != '0))
  else $error("push into a full or flushing FIFO");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_pop |-> rd_valid)
  else $error("pop from an empty or flushing FIFO");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_free <= PTR_W'(DEPTH))
  else $error("free count above depth");

  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) (wr_free != '0) |-> wr_ready)
  else $error("room shown while the write side is not ready");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid |-> rd_ready || rd_draining)
  else $error("data shown while the read side is neither ready nor draining");

  // Last cycle's pointers and pops, and whether the reset was already
  // sampled at the edge before. The reset trackers start cleared, so a
  // random start state before the first reset edge is not taken for one.
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;
  /* verilator lint_off PROCASSINIT */
  logic             wr_rst_q = 1'b0;
  logic             rd_rst_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic             rd_clear_q;
  logic             rd_accept_q;
  logic             rd_ack_q;

  always_ff @(posedge wr_clk) begin
    wr_gray_q <= wr_gray;
    wr_rst_q  <= !wr_rst_n;
  end

  always_ff @(posedge rd_clk) begin
    rd_gray_q   <= rd_gray;
    rd_rst_q    <= !rd_rst_n;
    rd_clear_q  <= rd_clear;
    rd_accept_q <= rd_accept;
    rd_ack_q    <= rd_ack;
  end

  // Pointers stand still from the first edge of their own reset on. The
  // last move may fall on that first edge, whose enable came from before.
  assert property (@(posedge wr_clk) !wr_rst_n && wr_rst_q |=> $isunknown(
      wr_gray_q
  ) || wr_gray == wr_gray_q)
  else $error("write pointer moved while its side was in reset");

  assert property (@(posedge rd_clk) !rd_rst_n && rd_rst_q |=> $isunknown(
      rd_gray_q
  ) || rd_gray == rd_gray_q)
  else $error("read pointer moved while its side was in reset");

  // A drain reads every word once: the read pointer moves exactly on a
  // pop, is never cleared, and the flush is acknowledged only when it has
  // reached the write pointer
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      !rd_clear_q && !rd_rst_q && !$isunknown(
      rd_gray_q
  ) |-> (rd_gray != rd_gray_q) == rd_accept_q)
  else $error("read pointer moved without a pop, or a pop was lost");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_draining |-> !rd_clear)
  else $error("read pointer cleared during a drain");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_draining && rd_ack && !rd_ack_q |-> rd_gray == rd_peer_gray && rd_drain_final)
  else $error("drain acknowledged before every word was read");

  // Gray pointers change one bit at a time, except when a flush clears them
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$past(
      wr_clear
  ) |-> $onehot0(
      wr_gray ^ $past(wr_gray)
  ))
  else $error("write pointer changed more than one bit");

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$past(
      rd_clear
  ) |-> $onehot0(
      rd_gray ^ $past(rd_gray)
  ))
  else $error("read pointer changed more than one bit");

  // Scoreboard: the words come out in the order they went in
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      model_wr <= '0;
    end else if (wr_accept) begin
      expected[model_wr] <= wr_data;
      model_wr <= model_wr + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      model_rd <= '0;
    end else if (rd_accept) begin
      model_rd <= model_rd + 1'b1;
    end
  end

  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_accept |-> (rd_data == expected[model_rd]))
  else $error("FIFO word out of order");

  // Count read edges in which a written word is not yet shown
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      show_wait <= '0;
    end else if ((model_wr != model_rd) && (rd_ready || rd_draining) && !rd_valid) begin
      show_wait <= show_wait + 1'b1;
    end else begin
      show_wait <= '0;
    end
  end

  // A written word is shown within the synchronizer delay
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) show_wait <= 4'(STAGES + 2))
  else $error("written word not shown in time");

endmodule
