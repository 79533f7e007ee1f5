// CRC-32 over the low bytes of a word

module ets_rx_crc_step
  import ets_pkg::*;
  import ets_rx_pkg::*;
(
    input  logic [       31:0] crc_in,
    input  logic [XGMII_W-1:0] data,
    input  logic [COUNT_W-1:0] bytes,
    output logic [       31:0] crc_out
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Fold in one byte at a time, least significant bit first
  always_comb begin
    crc_out = crc_in;
    for (int lane = 0; lane < LANES; lane++) begin
      if (COUNT_W'(lane) < bytes) begin
        crc_out = crc_out ^ {24'h0, data[8*lane+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc_out = (crc_out >> 1) ^ (crc_out[0] ? POLY_REFLECTED : 32'h0);
        end
      end
    end
  end

endmodule
