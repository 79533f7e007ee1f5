// Record queue keys

module ets_port_queue_keys
  import ets_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Write of a newly allocated slot
    input  logic                      write,
    input  logic     [REC_SLOT_W-1:0] write_slot,
    input  ets_key_t                  write_key,
    input  logic                      write_flag,
    // Head slot and its removal
    input  logic     [REC_SLOT_W-1:0] head_slot,
    input  logic                      pop,
    // Keys of the head slot and the one after it
    output ets_key_t                  head_key,
    output logic                      head_flag,
    output ets_key_t                  next_key
);

  localparam int unsigned ENTRY_W = KEY_W + 1;

  typedef logic [ENTRY_W-1:0] entry_t;

  logic   [REC_SLOT_W-1:0] head_slot_d;
  logic   [REC_SLOT_W-1:0] read_slot;
  entry_t                  write_entry;
  entry_t                  ram_rdata;
  entry_t                  read_bypass_q;
  logic                    read_bypass_valid_q;
  entry_t                  read_entry;

  entry_t                  head_q;
  entry_t                  next_q;
  entry_t                  third_q;
  entry_t                  head_d;
  entry_t                  next_d;
  entry_t                  third_d;

  assign write_entry = {write_flag, write_key};

  // Read the slot that becomes third after a pop
  // The RAM is read every cycle three slots past the head of the coming
  // cycle, so a pop always finds its new third entry waiting.
  assign head_slot_d = head_slot + REC_SLOT_W'(pop);
  assign read_slot   = head_slot_d + REC_SLOT_W'(3);

  ets_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(REC_QUEUE_DEPTH)
  ) u_key_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_slot),
      .wr_data(write_entry),
      .rd_en  (1'b1),
      .rd_addr(read_slot),
      .rd_data(ram_rdata)
  );

  // Bypass a write to the slot being read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bypass_valid_q <= 1'b0;
      read_bypass_q       <= '0;
    end else begin
      read_bypass_valid_q <= write && (write_slot == read_slot);
      read_bypass_q       <= write_entry;
    end
  end

  assign read_entry = read_bypass_valid_q ? read_bypass_q : ram_rdata;

  // Shift on pop and forward this cycle's write
  always_comb begin
    head_d  = pop ? next_q : head_q;
    next_d  = pop ? third_q : next_q;
    third_d = pop ? read_entry : third_q;
    if (write && write_slot == head_slot_d) begin
      head_d = write_entry;
    end
    if (write && write_slot == head_slot_d + REC_SLOT_W'(1)) begin
      next_d = write_entry;
    end
    if (write && write_slot == head_slot_d + REC_SLOT_W'(2)) begin
      third_d = write_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      next_q  <= '0;
      third_q <= '0;
    end else begin
      head_q  <= head_d;
      next_q  <= next_d;
      third_q <= third_d;
    end
  end

  assign head_key  = ets_key_t'(head_q[KEY_W-1:0]);
  assign head_flag = head_q[KEY_W];
  assign next_key  = ets_key_t'(next_q[KEY_W-1:0]);

endmodule
