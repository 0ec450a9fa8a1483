// Refitted LLR of every bin from the bin counts

module ndb_est_llr
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              wide,
    input logic              nbr,
    input logic [ONES_W-1:0] zeros[NBR_TABLE_ENTRIES],
    input logic [ONES_W-1:0] ones [NBR_TABLE_ENTRIES],

    output logic                         done,
    output logic                         skip,
    output llr_t [NBR_TABLE_ENTRIES-1:0] entries,
    output logic [NBR_TABLE_ENTRIES-1:0] keep
);

  localparam int unsigned Bins = NBR_TABLE_ENTRIES;
  localparam int unsigned Logs = 2 * Bins + 2;
  localparam int unsigned CellsW = ONES_W + 1;
  localparam int unsigned IndexW = $clog2(Logs);
  localparam int unsigned BinIndexW = $clog2(Bins);
  localparam int unsigned LogW = $clog2(ONES_W) + LOG2_FRAC_W;
  localparam int unsigned DiffW = LogW + 3;
  localparam int unsigned ShiftW = LOG2_FRAC_W + REFIT_K_FRAC_W;
  localparam int unsigned ScaleW = $clog2(REFIT_K) + 2;
  localparam int unsigned ProductW = DiffW + ScaleW;
  localparam int unsigned N0Index = 2 * Bins;
  localparam logic signed [ScaleW-1:0] Scale = ScaleW'(REFIT_K);
  localparam logic signed [ProductW-1:0] Half = ProductW'(1) <<< (ShiftW - 1);
  localparam logic signed [ProductW-ShiftW-1:0] LlrHigh = (ProductW - ShiftW)'(LLR_MAX);
  localparam logic signed [ProductW-ShiftW-1:0] LlrLow = -(ProductW - ShiftW)'(LLR_MAX);

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_PAIRS  = 3'd1,
    PHASE_QUADS  = 3'd2,
    PHASE_OCTETS = 3'd3,
    PHASE_TOTALS = 3'd4,
    PHASE_LOGS   = 3'd5,
    PHASE_BINS   = 3'd6
  } phase_e;

  phase_e phase_q;
  logic nbr_q;
  logic wide_q;
  logic [BinIndexW-1:0] last_bin;
  logic [IndexW-1:0] last_log;

  // Totals
  logic [ONES_W-1:0] zero_pair_q[Bins/2];
  logic [ONES_W-1:0] one_pair_q[Bins/2];
  logic [ONES_W-1:0] zero_quad_q[Bins/4];
  logic [ONES_W-1:0] one_quad_q[Bins/4];
  logic [ONES_W-1:0] zero_octet_q[Bins/8];
  logic [ONES_W-1:0] one_octet_q[Bins/8];
  logic [ONES_W-1:0] total_zeros_q;
  logic [ONES_W-1:0] total_ones_q;
  logic [ONES_W-1:0] total_zeros;
  logic [ONES_W-1:0] total_ones;

  // Logarithms
  logic [IndexW-1:0] feed_index_q;
  logic [IndexW-1:0] feed_next;
  logic [IndexW-1:0] logs_seen_q;
  logic pick_valid_q;
  logic [ONES_W-1:0] pick_count_q;
  logic [IndexW-1:0] pick_tag_q;
  logic feed_valid_q;
  logic [ONES_W-1:0] feed_value_q;
  logic [IndexW-1:0] feed_tag_q;
  logic [ONES_W-1:0] feed_count;
  logic log_valid;
  logic [LogW-1:0] log_value;
  logic [IndexW-1:0] log_index;
  logic [LogW-1:0] zero_log_q[Bins];
  logic [LogW-1:0] one_log_q[Bins];
  logic [LogW-1:0] total_zero_log_q;
  logic [LogW-1:0] total_one_log_q;

  // Bin arithmetic
  logic [BinIndexW-1:0] bin_q;
  logic bins_running_q;
  logic select_valid_q;
  logic [BinIndexW-1:0] select_bin_q;
  logic [LogW-1:0] zero_select_q;
  logic [LogW-1:0] one_select_q;
  logic [ONES_W-1:0] zero_cells_q;
  logic [ONES_W-1:0] one_cells_q;
  logic diff_valid_q;
  logic [BinIndexW-1:0] diff_bin_q;
  logic signed [DiffW-1:0] diff_q;
  logic diff_keep_q;
  logic product_valid_q;
  logic [BinIndexW-1:0] product_bin_q;
  logic product_keep_q;
  logic signed [ProductW-1:0] product_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the LLR unit are rounded away
  logic signed [ProductW-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ProductW-ShiftW-1:0] scaled;

  // Entries of the table: 8 or 16 plain, 16 or 32 neighbor
  function automatic int unsigned table_size(input logic nbr_table, input logic wide_table);
    return nbr_table ? (wide_table ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES)
                     : (wide_table ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES);
  endfunction

  // Take the table kind at the start
  // Only the kind is held, because the low bits of the last indexes are the
  // same for every table size.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nbr_q  <= 1'b0;
      wide_q <= 1'b0;
    end else if (start) begin
      nbr_q  <= nbr;
      wide_q <= wide;
    end
  end

  assign last_bin = BinIndexW'(table_size(nbr_q, wide_q) - 1);
  assign last_log = IndexW'(2 * table_size(nbr_q, wide_q) + 1);

  // Step through the phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q        <= PHASE_IDLE;
      feed_index_q   <= '0;
      logs_seen_q    <= '0;
      pick_valid_q   <= 1'b0;
      bin_q          <= '0;
      bins_running_q <= 1'b0;
    end else begin
      pick_valid_q <= 1'b0;
      case (phase_q)
        PHASE_IDLE:   if (start) phase_q <= PHASE_PAIRS;
        PHASE_PAIRS:  phase_q <= PHASE_QUADS;
        PHASE_QUADS:  phase_q <= PHASE_OCTETS;
        PHASE_OCTETS: phase_q <= PHASE_TOTALS;
        PHASE_TOTALS: begin
          phase_q      <= skip ? PHASE_IDLE : PHASE_LOGS;
          feed_index_q <= '0;
          logs_seen_q  <= '0;
        end
        PHASE_LOGS: begin
          if (feed_index_q != IndexW'(Logs)) begin
            pick_valid_q <= 1'b1;
            feed_index_q <= feed_next;
          end
          if (log_valid) logs_seen_q <= logs_seen_q + 1'b1;
          if (log_valid && (logs_seen_q == last_log)) begin
            phase_q        <= PHASE_BINS;
            bin_q          <= '0;
            bins_running_q <= 1'b1;
          end
        end
        PHASE_BINS: begin
          if (bins_running_q) begin
            bin_q <= bin_q + 1'b1;
            if (bin_q == last_bin) bins_running_q <= 1'b0;
          end
          if (done) phase_q <= PHASE_IDLE;
        end
        default:      phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // Add the bins in pairs, quads and octets, then the octets
  always_ff @(posedge clk) begin
    for (int p = 0; p < Bins / 2; p++) begin
      zero_pair_q[p] <= zeros[2*p] + zeros[2*p+1];
      one_pair_q[p]  <= ones[2*p] + ones[2*p+1];
    end
    for (int q = 0; q < Bins / 4; q++) begin
      zero_quad_q[q] <= zero_pair_q[2*q] + zero_pair_q[2*q+1];
      one_quad_q[q]  <= one_pair_q[2*q] + one_pair_q[2*q+1];
    end
    for (int o = 0; o < Bins / 8; o++) begin
      zero_octet_q[o] <= zero_quad_q[2*o] + zero_quad_q[2*o+1];
      one_octet_q[o]  <= one_quad_q[2*o] + one_quad_q[2*o+1];
    end
  end

  always_comb begin
    total_zeros = '0;
    total_ones  = '0;
    for (int o = 0; o < Bins / 8; o++) begin
      total_zeros = total_zeros + zero_octet_q[o];
      total_ones  = total_ones + one_octet_q[o];
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_OCTETS) begin
      total_zeros_q <= total_zeros;
      total_ones_q  <= total_ones;
    end
  end

  // Too few zeros or ones leave the table as it is
  assign skip = (total_zeros_q < ONES_W'(REFIT_MIN_COUNT)) || (total_ones_q < ONES_W'(REFIT_MIN_COUNT));

  // Step over the entries above the table
  always_comb begin
    feed_next = feed_index_q + 1'b1;
    if (feed_index_q == IndexW'(last_bin)) feed_next = IndexW'(Bins);
    if (feed_index_q == IndexW'(Bins) + IndexW'(last_bin)) feed_next = IndexW'(N0Index);
  end

  // Feed each count plus one to the log unit
  always_comb begin
    if (feed_index_q < IndexW'(Bins)) feed_count = zeros[feed_index_q[BinIndexW-1:0]];
    else if (feed_index_q < IndexW'(N0Index)) feed_count = ones[feed_index_q[BinIndexW-1:0]];
    else if (feed_index_q == IndexW'(N0Index)) feed_count = total_zeros_q;
    else feed_count = total_ones_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) feed_valid_q <= 1'b0;
    else feed_valid_q <= pick_valid_q;
  end

  always_ff @(posedge clk) begin
    pick_count_q <= feed_count;
    pick_tag_q   <= feed_index_q;
    feed_value_q <= pick_count_q + 1'b1;
    feed_tag_q   <= pick_tag_q;
  end

  ndb_est_log2 #(
      .INDEX_W(IndexW)
  ) u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid_q),
      .in_value (feed_value_q),
      .in_index (feed_tag_q),
      .out_valid(log_valid),
      .out_log  (log_value),
      .out_index(log_index)
  );

  always_ff @(posedge clk) begin
    if (log_valid) begin
      if (log_index < IndexW'(Bins)) zero_log_q[log_index[BinIndexW-1:0]] <= log_value;
      else if (log_index < IndexW'(N0Index)) one_log_q[log_index[BinIndexW-1:0]] <= log_value;
      else if (log_index == IndexW'(N0Index)) total_zero_log_q <= log_value;
      else total_one_log_q <= log_value;
    end
  end

  // Pick the logs of one bin, then take their difference, D(b)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q  <= 1'b0;
      diff_valid_q    <= 1'b0;
      product_valid_q <= 1'b0;
      done            <= 1'b0;
    end else begin
      select_valid_q <= bins_running_q;
      diff_valid_q <= select_valid_q;
      product_valid_q <= diff_valid_q;
      done            <= ((phase_q == PHASE_TOTALS) && skip)
                         || (product_valid_q && (product_bin_q == last_bin));
    end
  end

  always_ff @(posedge clk) begin
    select_bin_q  <= bin_q;
    zero_select_q <= zero_log_q[bin_q];
    one_select_q  <= one_log_q[bin_q];
    zero_cells_q  <= zeros[bin_q];
    one_cells_q   <= ones[bin_q];
  end

  // A neighbor index with too few cells keeps the active entry
  always_ff @(posedge clk) begin
    diff_bin_q <= select_bin_q;
    diff_q <= DiffW'(zero_select_q) - DiffW'(one_select_q) - DiffW'(total_zero_log_q)
        + DiffW'(total_one_log_q);
    diff_keep_q <= nbr_q && ((CellsW'(zero_cells_q) + CellsW'(one_cells_q)) < CellsW'(NBR_MIN_CELLS));
  end

  // Scale by ln 2 / u
  always_ff @(posedge clk) begin
    product_bin_q  <= diff_bin_q;
    product_q      <= ProductW'(diff_q) * ProductW'(Scale);
    product_keep_q <= diff_keep_q;
  end

  // Round, then clamp to the LLR range
  assign rounded = (product_q + Half) >>> ShiftW;
  assign scaled  = rounded[ProductW-ShiftW-1:0];

  // Clear the table at the start, which leaves kept entries and those above the table at 0
  always_ff @(posedge clk) begin
    if (start) begin
      entries <= '0;
      keep    <= '0;
    end else if (product_valid_q) begin
      if (product_keep_q) keep[product_bin_q] <= 1'b1;
      else if (scaled > LlrHigh) entries[product_bin_q] <= llr_t'(LLR_MAX);
      else if (scaled < LlrLow) entries[product_bin_q] <= -llr_t'(LLR_MAX);
      else entries[product_bin_q] <= llr_t'(scaled);
    end
  end

endmodule
