// Retry table reads: a page kind's keys, one chosen entry and every entry 0
interface ndb_retry_if;
  import ndb_pkg::*;

  // Keys of the entries of one page kind, all at once
  page_kind_t                                  key_kind;
  retry_key_t    [RETRY_ENTRIES-1:0]           keys;

  // One entry, read after the choice
  page_kind_t                                  rd_kind;
  logic          [RETRY_INDEX_W-1:0]           rd_entry;
  read_offsets_t                               rd_offsets;

  // Entry 0 of every page kind, for first reads and member reads
  read_offsets_t [   PAGE_KINDS-1:0]           first;

  modport regs(input key_kind, rd_kind, rd_entry, output keys, rd_offsets, first);
  modport est(output key_kind, rd_kind, rd_entry, input keys, rd_offsets);
  modport seq(input first);
endinterface
