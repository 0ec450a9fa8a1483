// Retry table store

module ndb_regs_retry
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, one entry at a time
    input  logic                              write,
    input  page_kind_t                        kind,
    input  logic          [RETRY_INDEX_W-1:0] entry,
    input  read_offsets_t                     wdata,
    output read_offsets_t                     rdata,

    // Table reads for the estimator and the sequencer
    ndb_retry_if.regs retry
);

  read_offsets_t                       offsets       [PAGE_KINDS][RETRY_ENTRIES];
  retry_key_t                          keys          [PAGE_KINDS][RETRY_ENTRIES];
  threshold_mask_t                     write_mask;
  read_offsets_t                       write_offsets;
  retry_key_t                          write_key;
  retry_key_t      [RETRY_ENTRIES-1:0] kind_keys;
  read_offsets_t                       read_offsets;

  // Drop the thresholds that the written kind does not have
  assign write_mask = threshold_mask(kind);

  always_comb begin
    for (int threshold = 0; threshold < THRESHOLDS; threshold++) begin
      write_offsets[threshold] = write_mask[threshold] ? wdata[threshold] : '0;
    end
  end

  assign write_key = retry_key(write_offsets);

  // Store the present thresholds of every entry and its key
  for (genvar page = 0; page < PAGE_KINDS; page++) begin : g_kind
    localparam threshold_mask_t Mask = threshold_mask(page_kind_t'(page));

    for (genvar index = 0; index < RETRY_ENTRIES; index++) begin : g_entry
      localparam read_offsets_t ResetOffsets = retry_reset(page_kind_t'(page), index);
      localparam retry_key_t ResetKey = retry_key(ResetOffsets);

      logic       hit;
      retry_key_t key_q;

      assign hit = write && (int'(kind) == page) && (int'(entry) == index);

      for (genvar threshold = 0; threshold < THRESHOLDS; threshold++) begin : g_threshold
        if (Mask[threshold]) begin : g_present
          read_offset_t offset_q;

          always_ff @(posedge clk) begin
            if (!rst_n) offset_q <= ResetOffsets[threshold];
            else if (hit) offset_q <= write_offsets[threshold];
          end

          assign offsets[page][index][threshold] = offset_q;
        end else begin : g_absent
          assign offsets[page][index][threshold] = '0;
        end
      end

      // Write the key in the same cycle as its entry
      always_ff @(posedge clk) begin
        if (!rst_n) key_q <= ResetKey;
        else if (hit) key_q <= write_key;
      end

      assign keys[page][index] = key_q;
    end
  end

  // Select the register read, zero past the last kind
  always_comb begin
    rdata = '0;
    for (int page = 0; page < PAGE_KINDS; page++) begin
      if (int'(kind) == page) rdata = offsets[page][entry];
    end
  end

  // Select the keys of one kind and one entry for the estimator
  always_comb begin
    kind_keys    = '0;
    read_offsets = '0;
    for (int page = 0; page < PAGE_KINDS; page++) begin
      if (int'(retry.key_kind) == page) begin
        for (int index = 0; index < RETRY_ENTRIES; index++) kind_keys[index] = keys[page][index];
      end
      if (int'(retry.rd_kind) == page) read_offsets = offsets[page][retry.rd_entry];
    end
  end

  assign retry.keys       = kind_keys;
  assign retry.rd_offsets = read_offsets;

  // Present entry 0 of every kind
  for (genvar page = 0; page < PAGE_KINDS; page++) begin : g_first
    assign retry.first[page] = offsets[page][0];
  end

endmodule
