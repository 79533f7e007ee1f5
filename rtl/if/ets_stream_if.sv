// Stream table lookups

interface ets_stream_if;
  import ets_pkg::*;

  localparam int unsigned TAG_W = 8;

  // Lookups, one per cycle
  logic                              lookup_valid;
  ets_stream_key_t                   lookup_key;
  logic            [      TAG_W-1:0] lookup_tag;

  logic                              result_valid;
  logic            [      TAG_W-1:0] result_tag;
  logic                              result_hit;
  logic            [STREAM_ID_W-1:0] result_id;
  logic            [   WINDOW_W-1:0] result_offset;
  logic            [   WINDOW_W-1:0] result_length;
  logic            [            4:0] result_bin_shift;

  modport table_side(
      input lookup_valid,
      input lookup_key,
      input lookup_tag,
      output result_valid,
      output result_tag,
      output result_hit,
      output result_id,
      output result_offset,
      output result_length,
      output result_bin_shift
  );

  modport classifier(
      output lookup_valid,
      output lookup_key,
      output lookup_tag,
      input result_valid,
      input result_tag,
      input result_hit,
      input result_id,
      input result_offset,
      input result_length,
      input result_bin_shift
  );

endinterface
