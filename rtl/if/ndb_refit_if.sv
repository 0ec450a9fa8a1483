// Refitted LLR table from the estimator
interface ndb_refit_if;
  import ndb_pkg::*;

  logic                                 valid;
  logic                                 ready;
  logic         [            DIE_W-1:0] die;
  page_type_e                           page_type;
  cell_type_e                           cell_type;
  sense_count_e                         sense;
  // A plain table of sense count 1 to 3 fills entries 0 to 7, of sense
  // count 4 entries 0 to 15, a neighbor table 16 or 32. Entries above the
  // table are 0.
  logic                                 nbr;
  llr_t         [NBR_TABLE_ENTRIES-1:0] entries;
  // Neighbor entries that keep the active table's value
  logic         [NBR_TABLE_ENTRIES-1:0] keep;
  // With ready: the refit wrote nothing, because a kept entry's active table
  // failed its CRC
  logic                                 refused;

  modport estimator(
      output valid, die, page_type, cell_type, sense, nbr, entries, keep,
      input ready, refused
  );
  modport mapper(
      input valid, die, page_type, cell_type, sense, nbr, entries, keep,
      output ready, refused
  );
endinterface
