// Refitted LLR table from the estimator
interface ndb_refit_if;
  import ndb_pkg::*;

  logic                                 valid;
  logic                                 ready;
  logic         [            DIE_W-1:0] die;
  page_type_e                           page_type;
  cell_type_e                           cell_type;
  sense_count_e                         sense;
  // A table of sense count 1 to 3 fills entries 0 to 7, and entries 8 to 15 are 0
  llr_t         [LLR_TABLE_ENTRIES-1:0] entries;

  modport estimator(output valid, die, page_type, cell_type, sense, entries, input ready);
  modport mapper(input valid, die, page_type, cell_type, sense, entries, output ready);
endinterface
