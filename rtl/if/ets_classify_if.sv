// Port queue to classifier

interface ets_classify_if;
  import ets_pkg::*;

  // Oldest start token or tick not yet classified
  logic                              start_valid;
  ets_start_t                        start;
  logic             [REC_SLOT_W-1:0] start_slot;
  logic                              start_take;

  // Oldest end descriptor not yet classified
  logic                              end_valid;
  ets_end_t                          end_desc;
  logic             [REC_SLOT_W-1:0] end_slot;
  logic                              end_take;

  // Header line into the record buffer; accepted every cycle
  logic                              hdr_write;
  logic             [REC_SLOT_W-1:0] hdr_slot;
  ets_header_line_t                  hdr_line;

  // Unfinished record removed after an rx reset
  logic                              abort;
  logic             [REC_SLOT_W-1:0] abort_slot;

  modport queue(
      output start_valid,
      output start,
      output start_slot,
      input start_take,
      output end_valid,
      output end_desc,
      output end_slot,
      input end_take,
      input hdr_write,
      input hdr_slot,
      input hdr_line,
      output abort,
      output abort_slot
  );

  modport classifier(
      input start_valid,
      input start,
      input start_slot,
      output start_take,
      input end_valid,
      input end_desc,
      input end_slot,
      output end_take,
      output hdr_write,
      output hdr_slot,
      output hdr_line,
      input abort,
      input abort_slot
  );

endinterface
