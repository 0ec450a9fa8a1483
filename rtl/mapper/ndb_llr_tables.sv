// LLR table store

module ndb_llr_tables
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_DIES    = MAX_DIES,
    localparam int unsigned TableIndexW = 8
) (
    input logic clk,
    input logic rst_n,

    ndb_tbl_if.mapper   tbl,
    ndb_refit_if.mapper refit,

    // Defaults written
    output logic init_done,

    // Active table read at the start of a pass
    input  logic                         fetch_valid,
    output logic                         fetch_ready,
    input  logic [      TableIndexW-1:0] fetch_table,
    output logic                         fetch_rsp_valid,
    output llr_t [LLR_TABLE_ENTRIES-1:0] fetch_entries,
    output logic                         fetch_error,

    // Stored CRC mismatch on a register access
    output logic table_error
);

  localparam int unsigned Tables = NUM_DIES * PAGE_TYPES * MAX_LEVELS;
  localparam int unsigned AddrW = $clog2(Tables);
  localparam int unsigned EntriesW = LLR_TABLE_ENTRIES * LLR_W;
  localparam int unsigned ImageW = LLR_TABLE_ENTRIES * 8;
  localparam int unsigned WordW = EntriesW + CRC_W;
  localparam int unsigned CommitDepth = 4;
  localparam int unsigned EntriesPerReg = LLR_TABLE_ENTRIES / 2;

  typedef llr_t [LLR_TABLE_ENTRIES-1:0] table_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_COMMIT,
    OP_REFIT,
    OP_FETCH,
    OP_FW_READ,
    OP_FW_WRITE
  } op_e;

  // Default table of a sense count, entry index {soft2, soft1, hard}
  function automatic table_t default_table(input logic [1:0] phase);
    table_t entries;
    for (int e = 0; e < LLR_TABLE_ENTRIES; e++) begin
      int magnitude;
      case (phase)
        2'd0: magnitude = 8;
        2'd1: magnitude = (((e >> 1) & 3) != 0) ? 11 : 2;
        default: begin
          case ((e >> 1) & 3)
            0: magnitude = 2;
            1: magnitude = 7;
            default: magnitude = 15;
          endcase
        end
      endcase
      entries[e] = ((e & 1) != 0) ? llr_t'(-magnitude) : llr_t'(magnitude);
    end
    return entries;
  endfunction

  // Byte e of the CRC image holds entry e
  function automatic logic [ImageW-1:0] image(input table_t entries);
    logic [ImageW-1:0] bytes;
    for (int e = 0; e < LLR_TABLE_ENTRIES; e++) bytes[8*e+:8] = {3'b000, entries[e]};
    return bytes;
  endfunction

  function automatic llr_t clamp(input llr_t value);
    return (value == llr_t'(-16)) ? llr_t'(-15) : value;
  endfunction

  // Reset walk
  logic                               walking_q;
  logic   [                AddrW-1:0] walk_ptr_q;
  logic   [                      1:0] walk_phase_q;
  logic                               walk_write_q;
  logic   [                AddrW-1:0] walk_addr_q;
  table_t                             walk_entries_q;

  // Commits queue behind each other
  logic                               commit_push;
  logic                               commit_pop;
  logic                               commit_empty;
  logic   [          TableIndexW-1:0] commit_head;

  // Engine
  op_e                                op_q;
  logic   [                      1:0] step_q;
  logic                               idle;
  logic   [          TableIndexW-1:0] op_table_q;
  logic                               op_in_range_q;
  logic                               fw_word_q;
  logic   [           APB_DATA_W-1:0] fw_wdata_q;
  table_t                             refit_entries_q;
  logic                               fw_pending_q;
  logic                               fw_write_q;
  logic   [          TableIndexW-1:0] fw_table_q;
  logic                               refit_take;
  logic                               fetch_take;
  logic                               fw_take;
  logic                               commit_take;

  // RAM ports
  logic                               shadow_en;
  logic                               shadow_we;
  logic   [                AddrW-1:0] shadow_addr;
  logic   [                WordW-1:0] shadow_wdata;
  logic   [                WordW-1:0] shadow_rdata;
  logic                               active_en;
  logic                               active_we;
  logic   [                AddrW-1:0] active_addr;
  logic   [                WordW-1:0] active_wdata;
  logic   [                WordW-1:0] active_rdata;

  // CRC units
  logic                               write_crc_in;
  table_t                             write_crc_entries;
  crc_t                               write_crc;
  logic                               check_crc_in;
  logic   [                WordW-1:0] check_word;
  logic   [                WordW-1:0] check_word_q;
  crc_t                               check_crc;
  table_t                             merged_q;
  logic                               merged_bad_q;
  logic                               rsp_valid_q;
  logic   [           APB_DATA_W-1:0] rsp_rdata_q;
  logic                               fetch_rsp_q;
  logic                               table_error_q;
  logic                               fw_check_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Commits arrive at register-bus pace, far below one each two cycles
  logic                               commit_full;
  logic                               commit_almost_full;
  logic   [$clog2(CommitDepth+1)-1:0] commit_count;
  // The CRC units follow the engine steps exactly
  logic                               write_crc_valid;
  logic                               check_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Indexes past the table count are refused before any access uses them
  function automatic logic [AddrW-1:0] address(input logic [TableIndexW-1:0] index);
    return AddrW'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk every table after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q    <= 1'b1;
      walk_ptr_q   <= '0;
      walk_phase_q <= '0;
      walk_write_q <= 1'b0;
    end else begin
      walk_write_q <= walking_q;
      if (walking_q) begin
        walk_ptr_q   <= walk_ptr_q + 1'b1;
        walk_phase_q <= (walk_phase_q == 2'd2) ? 2'd0 : walk_phase_q + 1'b1;
        if (walk_ptr_q == AddrW'(Tables - 1)) walking_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    walk_addr_q    <= walk_ptr_q;
    walk_entries_q <= default_table(walk_phase_q);
  end

  assign init_done   = !walking_q && !walk_write_q && rst_n;

  // Queue commits, which come without a ready
  assign commit_push = tbl.commit_valid && rst_n;

  ndb_fifo #(
      .WIDTH(TableIndexW),
      .DEPTH(CommitDepth)
  ) u_commits (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (commit_push),
      .push_data  (tbl.commit_table),
      .full       (commit_full),
      .almost_full(commit_almost_full),
      .pop        (commit_pop),
      .pop_data   (commit_head),
      .empty      (commit_empty),
      .count      (commit_count)
  );

  // Pick the next operation: commits, then refits, then pass reads, then registers
  assign idle = (op_q == OP_NONE) && init_done;
  assign commit_take = idle && !commit_empty;
  assign refit_take = idle && commit_empty && refit.valid;
  assign fetch_take = idle && commit_empty && !refit.valid && fetch_valid;
  assign fw_take = idle && commit_empty && !refit.valid && !fetch_valid && fw_pending_q;
  assign commit_pop = commit_take;

  assign refit.ready = refit_take;
  assign fetch_ready = fetch_take;

  // Take one register access at a time
  assign tbl.req_ready = init_done && !fw_pending_q && (op_q != OP_FW_READ) && (op_q != OP_FW_WRITE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_pending_q <= 1'b0;
    end else if (tbl.req_valid && tbl.req_ready) begin
      fw_pending_q <= 1'b1;
    end else if (fw_take) begin
      fw_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl.req_valid && tbl.req_ready) begin
      fw_write_q <= tbl.req_write;
      fw_table_q <= tbl.req_table;
      fw_word_q  <= tbl.req_word;
      fw_wdata_q <= tbl.req_wdata;
    end
  end

  // Step the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q   <= OP_NONE;
      step_q <= '0;
    end else if (op_q == OP_NONE) begin
      step_q <= '0;
      if (commit_take) op_q <= OP_COMMIT;
      else if (refit_take) op_q <= OP_REFIT;
      else if (fetch_take) op_q <= OP_FETCH;
      else if (fw_take) op_q <= fw_write_q ? OP_FW_WRITE : OP_FW_READ;
    end else begin
      step_q <= step_q + 1'b1;
      if ((op_q == OP_FW_WRITE) ? (step_q == 2'd1) : (step_q == 2'd0)) op_q <= OP_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (op_q == OP_NONE) begin
      if (commit_take) op_table_q <= commit_head;
      else if (refit_take) begin
        op_table_q <= TableIndexW'((TableIndexW'(refit.die) << 3) + TableIndexW'(refit.die)
                    + (TableIndexW'(refit.page_type) << 1) + TableIndexW'(refit.page_type)
                    + TableIndexW'(refit.sense) - 1'b1);
      end else if (fetch_take) op_table_q <= fetch_table;
      else op_table_q <= fw_table_q;
    end
    if (refit_take) begin
      for (int e = 0; e < LLR_TABLE_ENTRIES; e++) refit_entries_q[e] <= clamp(refit.entries[e]);
    end
  end

  assign op_in_range_q = (int'(op_table_q) < Tables);

  // Shadow port: walk, commit read, register read and write-back
  always_comb begin
    shadow_en    = 1'b0;
    shadow_we    = 1'b0;
    shadow_addr  = address(op_table_q);
    shadow_wdata = {write_crc ^ (merged_bad_q ? '1 : '0), merged_q};
    if (walk_write_q) begin
      shadow_en    = 1'b1;
      shadow_we    = 1'b1;
      shadow_addr  = walk_addr_q;
      shadow_wdata = {write_crc, walk_entries_q};
    end else if (commit_take) begin
      shadow_en   = (int'(commit_head) < Tables);
      shadow_addr = address(commit_head);
    end else if (fw_take) begin
      shadow_en   = (int'(fw_table_q) < Tables);
      shadow_addr = address(fw_table_q);
    end else if ((op_q == OP_FW_WRITE) && (step_q == 2'd1)) begin
      shadow_en = op_in_range_q;
      shadow_we = 1'b1;
    end
  end

  // Active port: walk, commit write, refit write, pass read
  always_comb begin
    active_en    = 1'b0;
    active_we    = 1'b0;
    active_addr  = address(op_table_q);
    active_wdata = shadow_rdata;
    if (walk_write_q) begin
      active_en    = 1'b1;
      active_we    = 1'b1;
      active_addr  = walk_addr_q;
      active_wdata = {write_crc, walk_entries_q};
    end else if (op_q == OP_COMMIT) begin
      active_en = op_in_range_q;
      active_we = 1'b1;
    end else if (op_q == OP_REFIT) begin
      active_en    = op_in_range_q;
      active_we    = 1'b1;
      active_wdata = {write_crc, refit_entries_q};
    end else if (fetch_take) begin
      active_en   = (int'(fetch_table) < Tables);
      active_addr = address(fetch_table);
    end
  end

  ndb_ram_sp #(
      .WIDTH(WordW),
      .DEPTH(Tables)
  ) u_shadow (
      .clk  (clk),
      .en   (shadow_en),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(shadow_wdata),
      .rdata(shadow_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(WordW),
      .DEPTH(Tables)
  ) u_active (
      .clk  (clk),
      .en   (active_en),
      .we   (active_we),
      .addr (active_addr),
      .wdata(active_wdata),
      .rdata(active_rdata)
  );

  // Make the CRC of a word about to be written
  always_comb begin
    write_crc_in      = walking_q;
    write_crc_entries = default_table(walk_phase_q);
    if (!walking_q) begin
      write_crc_in      = refit_take || ((op_q == OP_FW_WRITE) && (step_q == 2'd0));
      write_crc_entries = '0;
      if (refit_take) begin
        for (int e = 0; e < LLR_TABLE_ENTRIES; e++) write_crc_entries[e] = clamp(refit.entries[e]);
      end else begin
        write_crc_entries = shadow_rdata[EntriesW-1:0];
        for (int e = 0; e < EntriesPerReg; e++) begin
          write_crc_entries[EntriesPerReg*fw_word_q+e] = clamp(fw_wdata_q[8*e+:LLR_W]);
        end
      end
    end
  end

  ndb_crc32c_word #(
      .DATA_W(ImageW),
      .STAGES(1)
  ) u_write_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_crc_in),
      .in_data  (image(write_crc_entries)),
      .out_valid(write_crc_valid),
      .out_crc  (write_crc)
  );

  always_ff @(posedge clk) begin
    merged_q <= write_crc_entries;
  end

  // Check the stored CRC of every word read
  always_comb begin
    check_crc_in = (op_q == OP_FETCH) || (op_q == OP_FW_READ) || ((op_q == OP_FW_WRITE) && (step_q == 2'd0));
    check_word = (op_q == OP_FETCH) ? active_rdata : shadow_rdata;
  end

  ndb_crc32c_word #(
      .DATA_W(ImageW),
      .STAGES(1)
  ) u_check_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_crc_in),
      .in_data  (image(check_word[EntriesW-1:0])),
      .out_valid(check_crc_valid),
      .out_crc  (check_crc)
  );

  always_ff @(posedge clk) begin
    check_word_q <= check_word;
  end

  // A write-back over a word that failed its check keeps a failing CRC
  always_comb begin
    merged_bad_q = (check_crc != check_word_q[WordW-1:EntriesW]);
  end

  // Answer register accesses and pass reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q   <= 1'b0;
      fetch_rsp_q   <= 1'b0;
      table_error_q <= 1'b0;
      fw_check_q    <= 1'b0;
    end else begin
      rsp_valid_q   <= ((op_q == OP_FW_READ) && (step_q == 2'd0)) || ((op_q == OP_FW_WRITE) && (step_q == 2'd1));
      fetch_rsp_q <= (op_q == OP_FETCH);
      fw_check_q    <= op_in_range_q && ((op_q == OP_FW_READ) || ((op_q == OP_FW_WRITE) && (step_q == 2'd0)));
      table_error_q <= fw_check_q && merged_bad_q;
    end
  end

  always_ff @(posedge clk) begin
    rsp_rdata_q <= '0;
    if (op_in_range_q) begin
      for (int e = 0; e < EntriesPerReg; e++) begin
        rsp_rdata_q[8*e+:LLR_W] <= shadow_rdata[LLR_W*(EntriesPerReg*fw_word_q+e)+:LLR_W];
      end
    end
  end

  assign tbl.rsp_valid   = rsp_valid_q && rst_n;
  assign tbl.rsp_rdata   = rsp_rdata_q;
  assign fetch_rsp_valid = fetch_rsp_q && rst_n;
  assign fetch_entries   = check_word_q[EntriesW-1:0];
  assign fetch_error     = merged_bad_q || !op_in_range_q;
  assign table_error     = table_error_q;

endmodule
