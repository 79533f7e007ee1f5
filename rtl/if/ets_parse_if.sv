// Front end to parser

interface ets_parse_if;
  import ets_pkg::*;
  import ets_rx_pkg::*;

  // Realigned entry and the settings of its frame. The parser reads only
  // the word and a few frame settings of these records.
  /* verilator lint_off UNUSEDSIGNAL */
  ets_rx_entry_t           entry;
  ets_rx_ctx_t             ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Class and outer tag final, and every result final
  logic                    class_done;
  logic                    done;
  logic              [1:0] tags_now;
  ets_parse_result_t       result;

  modport frontend(
      output entry,
      output ctx,
      input class_done,
      input done,
      input tags_now,
      input result
  );

  modport parser(
      input entry,
      input ctx,
      output class_done,
      output done,
      output tags_now,
      output result
  );

endinterface
