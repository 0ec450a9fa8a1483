// Retry table store checker

module ndb_regs_retry_checker
  import ndb_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input read_offsets_t                     offsets   [PAGE_KINDS][RETRY_ENTRIES],
    input retry_key_t                        keys      [PAGE_KINDS][RETRY_ENTRIES],
    input page_kind_t                        kind,
    input read_offsets_t                     rdata,
    input page_kind_t                        key_kind,
    input retry_key_t    [RETRY_ENTRIES-1:0] kind_keys,
    input page_kind_t                        rd_kind,
    input logic          [RETRY_INDEX_W-1:0] rd_entry,
    input read_offsets_t                     rd_offsets,
    input read_offsets_t [   PAGE_KINDS-1:0] first
);

  // Bytes of thresholds that a kind does not have, as a bit mask
  function automatic read_offsets_t absent_bytes(input page_kind_t page);
    read_offsets_t   bytes;
    threshold_mask_t mask;
    mask = threshold_mask(page);
    for (int threshold = 0; threshold < THRESHOLDS; threshold++) begin
      bytes[threshold] = mask[threshold] ? '0 : '1;
    end
    return bytes;
  endfunction

  // Every stored key is the key of its stored entry
  for (genvar page = 0; page < PAGE_KINDS; page++) begin : g_kind
    localparam read_offsets_t Absent = absent_bytes(page_kind_t'(page));

    retry_key_t [RETRY_ENTRIES-1:0] stored_keys;

    for (genvar index = 0; index < RETRY_ENTRIES; index++) begin : g_entry
      read_offsets_t stored;
      retry_key_t    stored_key;

      assign stored             = offsets[page][index];
      assign stored_key         = keys[page][index];
      assign stored_keys[index] = keys[page][index];

      assert property (@(posedge clk) disable iff (!rst_n) stored_key == retry_key(stored))
      else
        $error(
            "ndb_regs: key %0d of kind %0d entry %0d is not the key of its offsets 0x%08h",
            stored_key,
            page,
            index,
            stored
        );

      assert property (@(posedge clk) disable iff (!rst_n) (stored & Absent) == '0)
      else $error("ndb_regs: kind %0d entry %0d holds an absent threshold", page, index);
    end

    assert property (@(posedge clk) disable iff (!rst_n) (first[page] & Absent) == '0)
    else $error("ndb_regs: entry 0 of kind %0d shows an absent threshold", page);

    assert property (@(posedge clk) disable iff (!rst_n) first[page] == offsets[page][0])
    else $error("ndb_regs: entry 0 of kind %0d not presented", page);

    // The port shows the stored keys and offsets of the kind it names
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(key_kind) == page |-> kind_keys == stored_keys)
    else $error("ndb_regs: keys of kind %0d not presented", page);

    assert property (@(posedge clk) disable iff (!rst_n)
        int'(rd_kind) == page |-> rd_offsets == offsets[page][rd_entry])
    else $error("ndb_regs: kind %0d entry %0d not presented", page, rd_entry);
  end

  // Absent thresholds read 0 on the register bus and the table port
  assert property (@(posedge clk) disable iff (!rst_n) (rdata & absent_bytes(kind)) == '0)
  else $error("ndb_regs: register read shows an absent threshold of kind %0d", kind);

  assert property (@(posedge clk) disable iff (!rst_n) (rd_offsets & absent_bytes(rd_kind)) == '0)
  else $error("ndb_regs: table read shows an absent threshold of kind %0d", rd_kind);

  // Kinds past the table read 0
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rd_kind) >= PAGE_KINDS |-> rd_offsets == '0)
  else $error("ndb_regs: table read of kind %0d past the table", rd_kind);

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(key_kind) >= PAGE_KINDS |-> kind_keys == '0)
  else $error("ndb_regs: keys of kind %0d past the table", key_kind);

endmodule
