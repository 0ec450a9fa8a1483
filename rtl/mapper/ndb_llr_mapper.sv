// LLR mapper

module ndb_llr_mapper
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_DIES = MAX_DIES
) (
    input logic clk,
    input logic rst_n,

           ndb_map_if.mapper     map,
           ndb_pbuf_rd_if.reader pbuf,
           ndb_llr_wr_if.writer  llr_wr,
           ndb_tbl_if.mapper     tbl,
           ndb_refit_if.mapper   refit,
    output events_t              events
);

  localparam int unsigned Slots = 2;
  localparam int unsigned StoreIndexW = $clog2(NUM_DIES * PAGE_KINDS * SHORT_TABLE_SENSES);
  localparam int unsigned TlcWideTables = NUM_DIES * PAGE_TYPES;
  localparam int unsigned TlcShortTables = TlcWideTables * SHORT_TABLE_SENSES;
  localparam int unsigned LastColumn = LLR_WORDS - 1;
  localparam int unsigned IndexW = $clog2(NBR_TABLE_ENTRIES);

  typedef llr_t [NBR_TABLE_ENTRIES-1:0] table_t;

  // One column on its way from the plane buffers to the LLR bank
  typedef struct packed {
    logic       valid;
    logic       read;
    logic       slot;
    logic       last;
    word_addr_t addr;
  } col_rec_t;

  // Pass slots
  logic                                           slot_busy_q       [Slots];
  job_id_t                                        slot_job_q        [Slots];
  core_id_t                                       slot_core_q       [Slots];
  bank_id_t                                       slot_bank_q       [Slots];
  logic       [ MAX_PLANES-1:0]                   slot_levels_q     [Slots];
  pbuf_id_t   [ MAX_PLANES-1:0]                   slot_pbuf_q       [Slots];
  logic                                           slot_wide_q       [Slots];
  logic                                           slot_nbr_q        [Slots];
  logic       [StoreIndexW-1:0]                   slot_table_q      [Slots];
  logic                                           slot_fetched_q    [Slots];
  logic                                           slot_ready_q      [Slots];
  table_t                                         slot_entries_q    [Slots];
  logic                                           slot_error_q      [Slots];
  logic       [StoreIndexW-1:0]                   cmd_table;
  logic       [StoreIndexW-1:0]                   cmd_plain_table;
  logic       [StoreIndexW-1:0]                   cmd_nbr_table;
  logic                                           load_ptr_q;
  logic                                           fetch_ptr_q;
  logic                                           fetch_slot_q;
  logic                                           issue_ptr_q;
  word_addr_t                                     column_q;
  logic                                           init_done;

  // Table store
  logic                                           fetch_valid;
  logic                                           fetch_ready;
  logic                                           fetch_rsp_valid;
  table_t                                         fetch_entries;
  logic                                           fetch_error;
  logic                                           table_error;

  // Column pipeline
  col_rec_t                                       issue_rec;
  col_rec_t                                       rec_q             [  1:6];
  table_t                                         pass_entries_q;
  logic       [ MAX_PLANES-1:0]                   pass_levels_q;
  logic                                           pass_nbr_short_q;
  logic                                           pass_nbr_wide_q;
  logic       [ MAX_PLANES-1:0][PLANE_WORD_W-1:0] planes;
  logic       [     IndexW-1:0]                   lane_index        [LANES];
  logic       [ LLR_WORD_W-1:0]                   llr_word;
  logic       [ LLR_WORD_W-1:0]                   llr_q             [  4:6];
  logic       [ MAX_PLANES-1:0]                   plane_check_valid;
  crc_t       [ MAX_PLANES-1:0]                   plane_crc;
  crc_t       [ MAX_PLANES-1:0]                   stored_crc_q      [  4:5];
  logic       [ MAX_PLANES-1:0]                   levels_q          [  4:5];
  logic                                           plane_bad;
  logic                                           llr_crc_valid;
  crc_t                                           llr_crc;
  logic                                           write_ok;
  logic                                           done_q;
  job_id_t                                        done_job_q;
  core_id_t                                       done_core_q;
  bank_id_t                                       done_bank_q;
  logic                                           done_error_q;
  logic                                           mapper_error_q;
  logic                                           tables_error_q;

  // Short table t = (die * pages + page type) * 3 + sense count - 1, wide
  // table w = die * pages + page type, with 3 pages on a TLC die and 4 on a
  // QLC die; the store keeps the QLC tables of each size behind the TLC ones
  function automatic logic [StoreIndexW-1:0] table_of(
      input cell_type_e cell_type, input logic [DIE_W-1:0] die, input page_type_e page,
      input sense_count_e sense);
    logic                   qlc;
    logic [StoreIndexW-1:0] die_page;
    logic [StoreIndexW-1:0] short_base;
    logic [StoreIndexW-1:0] wide_base;
    qlc = (cell_type == CELL_QLC);
    die_page = qlc ? (StoreIndexW'(die) << 2) + StoreIndexW'(page)
             : (StoreIndexW'(die) << 1) + StoreIndexW'(die) + StoreIndexW'(page);
    short_base = qlc ? StoreIndexW'(TlcShortTables) : '0;
    wide_base = qlc ? StoreIndexW'(TlcWideTables) : '0;
    if (sense == SENSE_SOFT4) return wide_base + die_page;
    return short_base + (die_page << 1) + die_page + StoreIndexW'(sense) - 1'b1;
  endfunction

  // Neighbor table n = die * page kinds + page kind, of either size
  function automatic logic [StoreIndexW-1:0] nbr_table_of(
      input cell_type_e cell_type, input logic [DIE_W-1:0] die, input page_type_e page);
    return StoreIndexW'(die) * StoreIndexW'(PAGE_KINDS) + StoreIndexW'(page_kind(cell_type, page));
  endfunction

  ndb_llr_tables #(
      .NUM_DIES(NUM_DIES)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tbl            (tbl),
      .refit          (refit),
      .init_done      (init_done),
      .fetch_valid    (fetch_valid),
      .fetch_ready    (fetch_ready),
      .fetch_wide     (slot_wide_q[fetch_ptr_q]),
      .fetch_nbr      (slot_nbr_q[fetch_ptr_q]),
      .fetch_table    (slot_table_q[fetch_ptr_q]),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_entries  (fetch_entries),
      .fetch_error    (fetch_error),
      .table_error    (table_error)
  );

  // Name the table of a command by its cell type, or its neighbor table
  assign cmd_plain_table = table_of(map.cmd_cell, map.cmd_die, map.cmd_page_type, map.cmd_sense);
  assign cmd_nbr_table = nbr_table_of(map.cmd_cell, map.cmd_die, map.cmd_page_type);
  assign cmd_table = map.cmd_nbr ? cmd_nbr_table : cmd_plain_table;

  // Accept a command into a free slot, also while the other pass runs
  assign map.cmd_ready = init_done && !slot_busy_q[load_ptr_q] && rst_n;

  // Read each pass's table once, in command order
  assign fetch_valid = slot_busy_q[fetch_ptr_q] && !slot_fetched_q[fetch_ptr_q];

  // Issue one column a cycle; after an error close the pass with an empty record
  always_comb begin
    issue_rec      = '0;
    issue_rec.slot = issue_ptr_q;
    issue_rec.addr = column_q;
    if (slot_busy_q[issue_ptr_q] && slot_ready_q[issue_ptr_q]) begin
      issue_rec.valid = 1'b1;
      if (slot_error_q[issue_ptr_q]) begin
        issue_rec.last = 1'b1;
      end else begin
        issue_rec.read = 1'b1;
        issue_rec.last = (column_q == word_addr_t'(LastColumn));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_ptr_q   <= 1'b0;
      fetch_ptr_q  <= 1'b0;
      fetch_slot_q <= 1'b0;
      issue_ptr_q  <= 1'b0;
      column_q     <= '0;
      for (int s = 0; s < Slots; s++) begin
        slot_busy_q[s]    <= 1'b0;
        slot_fetched_q[s] <= 1'b0;
        slot_ready_q[s]   <= 1'b0;
        slot_error_q[s]   <= 1'b0;
      end
    end else begin
      // Load
      if (map.cmd_valid && map.cmd_ready) begin
        slot_busy_q[load_ptr_q]    <= 1'b1;
        slot_fetched_q[load_ptr_q] <= 1'b0;
        slot_ready_q[load_ptr_q]   <= 1'b0;
        slot_error_q[load_ptr_q]   <= 1'b0;
        load_ptr_q                 <= !load_ptr_q;
      end

      // Table read
      if (fetch_valid && fetch_ready) begin
        slot_fetched_q[fetch_ptr_q] <= 1'b1;
        fetch_slot_q                <= fetch_ptr_q;
        fetch_ptr_q                 <= !fetch_ptr_q;
      end
      if (fetch_rsp_valid) begin
        slot_ready_q[fetch_slot_q] <= 1'b1;
        if (fetch_error) slot_error_q[fetch_slot_q] <= 1'b1;
      end

      // Column issue
      if (issue_rec.valid) begin
        if (issue_rec.last) begin
          column_q    <= '0;
          issue_ptr_q <= !issue_ptr_q;
          slot_ready_q[issue_ptr_q] <= 1'b0;
        end else begin
          column_q <= column_q + 1'b1;
        end
      end

      // Plane word failed its check
      if (rec_q[5].valid && rec_q[5].read && plane_bad) slot_error_q[rec_q[5].slot] <= 1'b1;

      // Pass finished
      if (rec_q[6].valid && rec_q[6].last) slot_busy_q[rec_q[6].slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (map.cmd_valid && map.cmd_ready) begin
      slot_job_q[load_ptr_q]    <= map.cmd_job;
      slot_core_q[load_ptr_q]   <= map.cmd_core;
      slot_bank_q[load_ptr_q]   <= map.cmd_bank;
      slot_levels_q[load_ptr_q] <= round_planes(map.cmd_sense, map.cmd_nbr);
      slot_pbuf_q[load_ptr_q]   <= map.cmd_pbuf;
      slot_wide_q[load_ptr_q]   <= (map.cmd_sense == SENSE_SOFT4);
      slot_nbr_q[load_ptr_q]    <= map.cmd_nbr;
      slot_table_q[load_ptr_q]  <= cmd_table;
    end
    if (fetch_rsp_valid) slot_entries_q[fetch_slot_q] <= fetch_entries;
  end

  // Request the plane words of the column
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pbuf.req_valid <= 1'b0;
    end else begin
      pbuf.req_valid <= issue_rec.valid && issue_rec.read;
    end
  end

  always_ff @(posedge clk) begin
    pbuf.req_level_en <= slot_levels_q[issue_ptr_q];
    pbuf.req_pbuf     <= slot_pbuf_q[issue_ptr_q];
    pbuf.req_addr     <= column_q;
  end

  // Follow each column down the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= 6; k++) rec_q[k] <= '0;
    end else begin
      rec_q[1] <= issue_rec;
      for (int k = 2; k <= 6; k++) rec_q[k] <= rec_q[k-1];
    end
  end

  // Register the pass's table beside the column, one cycle before its planes
  always_ff @(posedge clk) begin
    pass_entries_q   <= slot_entries_q[rec_q[2].slot];
    pass_levels_q    <= slot_levels_q[rec_q[2].slot];
    pass_nbr_short_q <= slot_nbr_q[rec_q[2].slot] && !slot_wide_q[rec_q[2].slot];
    pass_nbr_wide_q  <= slot_nbr_q[rec_q[2].slot] && slot_wide_q[rec_q[2].slot];
  end

  // Map every lane through the pass's table, a neighbor table by class XOR
  // parity above the bin
  assign planes = pbuf.rsp_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [BIN_W-1:0] bin;
      logic             flip;
      bin = {planes[3][lane], planes[2][lane], planes[1][lane], planes[0][lane]}
          & {pass_levels_q[MAX_LEVELS-1:1], 1'b1};
      flip = planes[PLANE_NEIGHBOR][lane] ^ planes[PLANE_PARITY][lane];
      lane_index[lane] = {
        flip && pass_nbr_wide_q, bin[BIN_W-1] || (flip && pass_nbr_short_q), bin[BIN_W-2:0]
      };
      llr_word[LLR_W*lane+:LLR_W] = pass_entries_q[lane_index[lane]];
    end
  end

  always_ff @(posedge clk) begin
    llr_q[4]        <= llr_word;
    llr_q[5]        <= llr_q[4];
    llr_q[6]        <= llr_q[5];
    stored_crc_q[4] <= pbuf.rsp_crc;
    stored_crc_q[5] <= stored_crc_q[4];
    levels_q[4]     <= pass_levels_q;
    levels_q[5]     <= levels_q[4];
  end

  // Check each plane word against its stored CRC
  for (genvar l = 0; l < MAX_PLANES; l++) begin : g_plane_check
    ndb_crc32c_word #(
        .DATA_W(PLANE_WORD_W),
        .STAGES(2)
    ) u_crc (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pbuf.rsp_valid),
        .in_data  (planes[l]),
        .out_valid(plane_check_valid[l]),
        .out_crc  (plane_crc[l])
    );
  end

  always_comb begin
    plane_bad = 1'b0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      if (levels_q[5][l] && (plane_crc[l] != stored_crc_q[5][l])) plane_bad = 1'b1;
    end
  end

  // Protect the LLR word
  ndb_crc32c_word #(
      .DATA_W(LLR_WORD_W),
      .STAGES(2)
  ) u_llr_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_q[4].valid && rec_q[4].read),
      .in_data  (llr_q[4]),
      .out_valid(llr_crc_valid),
      .out_crc  (llr_crc)
  );

  // Write the column unless its pass has failed
  assign write_ok = rec_q[6].valid && rec_q[6].read && !slot_error_q[rec_q[6].slot];

  assign llr_wr.valid = write_ok && rst_n;
  assign llr_wr.core = slot_core_q[rec_q[6].slot];
  assign llr_wr.bank = slot_bank_q[rec_q[6].slot];
  assign llr_wr.addr = rec_q[6].addr;
  assign llr_wr.data = llr_q[6];
  assign llr_wr.crc = llr_crc;

  // Report the pass once its last word is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q         <= 1'b0;
      mapper_error_q <= 1'b0;
      tables_error_q <= 1'b0;
    end else begin
      done_q <= rec_q[6].valid && rec_q[6].last;
      mapper_error_q <= rec_q[5].valid && rec_q[5].read && plane_bad && !slot_error_q[rec_q[5].slot];
      tables_error_q <= (fetch_rsp_valid && fetch_error) || table_error;
    end
  end

  always_ff @(posedge clk) begin
    done_job_q   <= slot_job_q[rec_q[6].slot];
    done_core_q  <= slot_core_q[rec_q[6].slot];
    done_bank_q  <= slot_bank_q[rec_q[6].slot];
    done_error_q <= slot_error_q[rec_q[6].slot];
  end

  assign map.done_valid    = done_q && rst_n;
  assign map.done_job      = done_job_q;
  assign map.done_core     = done_core_q;
  assign map.done_bank     = done_bank_q;
  assign map.done_dp_error = done_error_q;

  always_comb begin
    events                         = '0;
    events.dp_error[DP_SRC_MAPPER] = mapper_error_q;
    events.dp_error[DP_SRC_TABLES] = tables_error_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The CRC units run in step with the column records
  logic [MAX_PLANES-1:0] unused_plane_check_valid;
  logic                  unused_llr_crc_valid;
  assign unused_plane_check_valid = plane_check_valid;
  assign unused_llr_crc_valid     = llr_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
