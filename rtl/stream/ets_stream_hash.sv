// Stream key hash of both ways

module ets_stream_hash
  import ets_pkg::*;
  import ets_stream_pkg::*;
#(
    parameter int unsigned INDEX_W = 10
) (
    input  ets_stream_key_t               key,
    output logic            [INDEX_W-1:0] index[WAYS]
);

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    for (genvar i = 0; i < INDEX_W; i++) begin : g_bit
      localparam logic [STREAM_KEY_W-1:0] MASK = hash_mask(w, i);
      assign index[w][i] = ^(key & MASK);
    end
  end

endmodule
